// Request path scoreboard: once, unchanged, in order per row, error exactly
// for the table groups, and translations checked against the model
module rhm_tb_reqsb
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_tb_pkg::*;
  import rhm_model_dpi::*;
#(
  parameter bit QUAR_EN = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,

  input logic req_valid_i,
  input logic req_ready_i,
  input req_t req_i,

  input logic     out_valid_i,
  input logic     out_ready_i,
  input req_out_t out_i
);

  typedef struct {
    req_t req;
    longint unsigned accepted;
    longint unsigned seq;
  } entry_t;

  entry_t by_row[longint unsigned][$];
  entry_t in_order[$];
  longint unsigned seq;
  bit out_busy_q;
  longint unsigned presented;
  longint unsigned last_handshake = 0;
  longint unsigned max_latency;
  longint unsigned latency_sum;
  longint unsigned errors_flagged;
  longint unsigned last_stall = 0;
  longint unsigned lat_excluded = 0;
  longint unsigned lat_behind = 0;
  longint unsigned last_slow_leave[longint unsigned];
  longint unsigned data_value = 0;

  initial begin
    seq = 0;
    out_busy_q = 1'b0;
    max_latency = 0;
    latency_sum = 0;
    errors_flagged = 0;
  end

  function automatic longint unsigned row_key(input rank_t rank, input bg_t bg, input ba_t ba,
                                              input row_t row);
    return longint'(bank_index(rank, bg, ba)) * ROWS_PER_BANK + row;
  endfunction

  // The transfer on the device at its translated location: a write stores a
  // fresh value, a read must find the host line's latest value
  function automatic void perform(input req_t host, input req_out_t out);
    longint unsigned device_key;
    longint unsigned host_key;
    logic [LINE_BITS-1:0] found;
    device_key = line_key_of(out.rank, out.bg, out.ba, out.row, out.col);
    host_key = line_key_of(host.rank, host.bg, host.ba, host.row, host.col);
    if (host.write) begin
      logic [LINE_BITS-1:0] value;
      data_value++;
      value = {LINE_BITS / 128{data_value, host_key}};
      dram_data[device_key] = value;
      host_data[host_key] = value;
      data_writes++;
      return;
    end
    if (!host_data.exists(host_key) && !host_data_complete) return;
    found = dram_data.exists(device_key) ? dram_data[device_key] : '0;
    data_reads_checked++;
    if (found != (host_data.exists(host_key) ? host_data[host_key] : '0)) begin
      fail_once("data", $sformatf("read of row %0d/%0d/%0d/%0d col %0d at %0d/%0d/%0d/%0d found %s, not the latest write %s",
                        host.rank, host.bg, host.ba, host.row, host.col, out.rank, out.bg,
                        out.ba, out.row, data_name(found), host_data.exists(host_key) ?
                        data_name(host_data[host_key]) : "(none)"));
    end
  endfunction

  // A written value names its write number and line
  function automatic string data_name(input logic [LINE_BITS-1:0] value);
    if (value == '0) return "zero";
    return $sformatf("write %0d of line %h", value[127:64], value[63:0]);
  endfunction

  // Latency of a request that left while req_ready_i stayed high
  function automatic void measure_latency(input entry_t e, input longint unsigned shown);
    longint unsigned latency;
    if (last_stall >= e.accepted) begin
      lat_excluded++;
      return;
    end
    latency = shown - e.accepted;
    if (latency == 1) lat_one++;
    else if (latency <= 3) lat_two_three++;
    else lat_more++;

    // A slow request accepted while an earlier slow one of its row was still
    // inside may have hit in the cache and parked behind it
    if (latency > 3) begin
      longint unsigned key;
      key = row_key(e.req.rank, e.req.bg, e.req.ba, e.req.row);
      if (last_slow_leave.exists(key) && last_slow_leave[key] >= e.accepted) lat_behind++;
      last_slow_leave[key] = cycle;
    end
    if (rhm_model_ptr_was_away(int'(e.req.rank), int'(e.req.bg), int'(e.req.ba), int'(e.req.row))) begin
      lat_away++;
    end else if (latency > 1) begin
      lat_home_slow++;
    end
  endfunction

  function automatic int unsigned inside_count();
    return in_order.size();
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      // Requests inside the block are lost in a reset of the block
      stat_lost_in_reset += in_order.size();
      in_order.delete();
      by_row.delete();
      foreach (tags_inside[t]) tags_inside[t] = 0;
      out_busy_q = 1'b0;
    end else begin
      // First cycle a request is shown on the output
      if (out_valid_i && !out_busy_q) presented = cycle;

      if (out_valid_i && out_ready_i) begin
        longint unsigned key;
        entry_t e;
        bit expect_error;
        key = row_key(out_i.rank, out_i.bg, out_i.ba, out_i.row);
        stat_req_out++;
        if (!QUAR_EN) begin
          if (in_order.size() == 0) begin
            fail($sformatf("request tag %0d left the block but none was inside", out_i.tag));
          end else begin
            e = in_order.pop_front();
            if (e.req != req_t'(out_i >> 1)) begin
              fail($sformatf("request out of order or changed: expected %p, got %p", e.req,
                             out_i));
            end
            // One cycle after acceptance, or right after the request ahead of it left
            if (presented != ((e.accepted > last_handshake) ? e.accepted : last_handshake) + 1) begin
              fail($sformatf("request tag %0d shown %0d cycles after acceptance and %0d after the one ahead left, expected 1",
                             out_i.tag, presented - e.accepted, presented - last_handshake));
            end
            key = row_key(e.req.rank, e.req.bg, e.req.ba, e.req.row);
            if (by_row.exists(key) && by_row[key].size() != 0) void'(by_row[key].pop_front());
          end
        end else begin
          // With the quarantine the row may change, so match by tag
          int found;
          found = -1;
          foreach (in_order[i]) begin
            if (in_order[i].req.tag == out_i.tag) begin
              found = i;
              break;
            end
          end
          if (found < 0) begin
            fail($sformatf("request tag %0d left the block but was not inside", out_i.tag));
          end else begin
            e = in_order[found];
            in_order.delete(found);
            key = row_key(e.req.rank, e.req.bg, e.req.ba, e.req.row);
            if (by_row[key].size() == 0 || by_row[key][0].seq != e.seq) begin
              fail($sformatf("request tag %0d overtook an earlier request to its row", out_i.tag));
            end else begin
              void'(by_row[key].pop_front());
            end
            if (out_i.col != e.req.col || out_i.write != e.req.write) begin
              fail($sformatf("request tag %0d changed its column or direction", out_i.tag));
            end
          end
        end

        if (e.req.row == out_i.row || QUAR_EN) begin
          expect_error = is_table_row(e.req.row) ||
              (QUAR_EN && e.req.row >= QUAR_BASE_DEFAULT);
          if (out_i.error) errors_flagged++;
          if (QUAR_EN && out_i.error && !expect_error && ptr_loss_allowed) begin
            ptr_loss_requests++;
          end else if (out_i.error != expect_error) begin
            fail_once("error flag", $sformatf("request to row %0d left with error %0b, expected %0b", e.req.row,
                           out_i.error, expect_error));
          end
          if (out_i.error && {out_i.rank, out_i.bg, out_i.ba, out_i.row} !=
              {e.req.rank, e.req.bg, e.req.ba, e.req.row}) begin
            fail_once("error translated", $sformatf("request to row %0d left with error set, translated to row %0d",
                                   e.req.row, out_i.row));
          end
          if (!out_i.error &&
              rhm_model_remap_check(int'(e.req.rank), int'(e.req.bg), int'(e.req.ba),
                                    int'(e.req.row), int'(out_i.rank), int'(out_i.bg),
                                    int'(out_i.ba), int'(out_i.row)) != 0) begin
            fail($sformatf("request to row %0d translated to row %0d against the model",
                           e.req.row, out_i.row));
          end
          if (!out_i.error) perform(e.req, out_i);
          if (QUAR_EN && lat_measure) measure_latency(e, presented);
        end
        if (tags_inside[e.req.tag] != 0) tags_inside[e.req.tag]--;
        last_handshake = cycle;
        if (presented - e.accepted > max_latency) max_latency = presented - e.accepted;
        latency_sum += presented - e.accepted;
      end

      if (req_valid_i && req_ready_i) begin
        entry_t e;
        e.req = req_i;
        e.accepted = cycle;
        e.seq = seq++;
        in_order.push_back(e);
        by_row[row_key(req_i.rank, req_i.bg, req_i.ba, req_i.row)].push_back(e);
        tags_inside[req_i.tag]++;
        stat_req_in++;
      end

      out_busy_q = out_valid_i && !out_ready_i;
      if (out_valid_i && !out_ready_i) last_stall = cycle;
    end
  end

endmodule
