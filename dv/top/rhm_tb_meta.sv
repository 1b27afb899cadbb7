// Controller front end on the metadata port: line store, latency, error injection
module rhm_tb_meta
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_tb_pkg::*;
  import rhm_model_dpi::*;
(
  input logic clk_i,
  input logic dut_rst_ni,

  input  logic      meta_req_valid_i,
  output logic      meta_req_ready_o,
  input  meta_req_t meta_req_i,
  output logic      meta_rsp_valid_o,
  input  logic      meta_rsp_ready_i,
  output meta_rsp_t meta_rsp_o,
  output logic      meta_idle_o
);

  typedef struct {
    meta_req_t req;
    int unsigned act_id;
    bit act_needed;
    longint unsigned accepted;
    longint unsigned earliest;
    fault_e fault;
    bit late;
    bit timed_out;
    logic [LINE_BITS-1:0] rdata;
  } entry_t;

  entry_t held[$];
  fault_e fault_q[$];
  int unsigned unknown_tag_pending = 0;
  int unsigned write_timeout_pending = 0;
  longint unsigned write_timeouts;

  // Pointer lines that answer every read with a fault until they are written
  fault_e bad_line[longint unsigned];
  longint unsigned bad_line_reads;
  longint unsigned ptr_entries_written;

  // Lines whose responses are held back while they are listed, and the cycle
  // of the last request to each line and of its last response
  bit hold_line[longint unsigned];
  longint unsigned line_req_at[longint unsigned];
  longint unsigned line_rsp_at[longint unsigned];

  // Steps of the quarantine's moves as the front end sees them: row bursts
  // accepted (copy read, copy write) and pointer entries landed (RPT, FPT)
  longint unsigned copy_reads;
  longint unsigned copy_writes;
  longint unsigned rpt_landed;
  longint unsigned fpt_landed;
  longint unsigned rpt_new_writes;

  // Where the last copy read went, and the home row that the last RPT entry
  // landed with valid set names
  int unsigned copy_read_bank;
  int unsigned copy_read_row;
  int unsigned rpt_home_bank;
  int unsigned rpt_home_row;

  int unsigned next_act_id = 0;
  bit burst_open[NUM_BANKS];
  int unsigned burst_act[NUM_BANKS];

  // RCT lines whose counts the block loses, and when it gives up on them
  typedef struct {
    line_addr_t addr;
    longint unsigned at;
  } lost_t;
  lost_t lost_q[$];
  longint unsigned lines_lost;

  // Reset bookkeeping for the rule that nothing is issued before idle
  bit wait_idle = 1'b0;
  longint unsigned late_rsp;

  // Pointer reads that the block gave up on, by the primary line of their
  // pair. The block loses a pointer line whose two copies both time out, so
  // a loss report is taken as owed once a pair has timed out.
  longint unsigned ptr_read_timeout_at[longint unsigned];
  longint unsigned ptr_pair_timeouts = 0;
  longint unsigned ptr_pair_timeout_at = 0;
  longint unsigned unknown_sent;
  longint unsigned fault_count[7];
  int unsigned tag_reuse;

  initial begin
    meta_req_ready_o = 1'b0;
    meta_rsp_valid_o = 1'b0;
    meta_rsp_o = '0;
    meta_idle_o = 1'b1;
  end

  function automatic longint unsigned line_key(input line_addr_t addr);
    return longint'(addr);
  endfunction

  function automatic bit in_region(input line_addr_t addr);
    if (is_table_row(addr.row)) return 1'b1;
    return HAS_QUAR && addr.row >= QUAR_BASE_DEFAULT && addr.row < table_base;
  endfunction

  function automatic bit is_rct_row(input int unsigned row);
    return is_table_row(row) && row - table_base >= RCT_ROW_OFFSET &&
        row - table_base < RCT_ROW_OFFSET + RCT_DRAM_ROWS;
  endfunction

  // Table row offsets of the pointer lines: FPT, FPT mirror, RPT, RPT mirror
  function automatic int ptr_kind(input int unsigned row);
    int unsigned offset;
    if (!HAS_QUAR || !is_table_row(row)) return -1;
    offset = row - table_base;
    if (offset >= FPT_ROW_OFFSET && offset < FPT_ROW_OFFSET + FPT_DRAM_ROWS) return 0;
    if (offset >= FPT_MIRROR_ROW_OFFSET && offset < FPT_MIRROR_ROW_OFFSET + FPT_DRAM_ROWS) return 1;
    if (offset >= RPT_ROW_OFFSET && offset < RPT_ROW_OFFSET + RPT_DRAM_ROWS) return 2;
    if (offset >= RPT_MIRROR_ROW_OFFSET && offset < RPT_MIRROR_ROW_OFFSET + RPT_DRAM_ROWS) return 3;
    return -1;
  endfunction

  // Primary line of a pointer line's pair
  function automatic longint unsigned ptr_pair_key(input line_addr_t addr, input int kind);
    bank_t bank;
    int unsigned offset;
    bank = bank_of(addr.rank, addr.bg, addr.ba);
    offset = addr.row - table_base;
    if (kind == 1) begin
      bank = partner_bank(bank);
      offset = offset - FPT_MIRROR_ROW_OFFSET + FPT_ROW_OFFSET;
    end else if (kind == 3) begin
      bank = partner_bank(bank);
      offset = offset - RPT_MIRROR_ROW_OFFSET + RPT_ROW_OFFSET;
    end
    return (longint'(bank) << 40) | (longint'(offset) << 20) | longint'(addr.col);
  endfunction

  // Home row of entry k of an FPT line, and slot of entry k of an RPT line
  function automatic row_addr_t fpt_home(input line_addr_t addr, input bit mirror,
                                         input int unsigned k);
    bank_t bank;
    row_t row;
    bank = bank_of(addr.rank, addr.bg, addr.ba);
    if (mirror) bank = partner_bank(bank);
    row = row_t'(((addr.row - table_base - (mirror ? FPT_MIRROR_ROW_OFFSET : FPT_ROW_OFFSET)) <<
                  PTR_PER_ROW_W) | (32'(addr.col) << PTR_PER_LINE_W) | k);
    return row_addr_t'({bank, row});
  endfunction

  function automatic int unsigned rpt_slot(input line_addr_t addr, input bit mirror,
                                           input int unsigned k);
    bank_t bank;
    bank = bank_of(addr.rank, addr.bg, addr.ba);
    if (mirror) bank = partner_bank(bank);
    return (32'(addr.col) << (BANK_W + PTR_PER_LINE_W)) | (k << BANK_W) | bank;
  endfunction

  // Every whole entry of a pointer line write goes to the model as it lands.
  // The encoding back through the package helpers guards the decoding above.
  function automatic void ptr_write_landed(input meta_req_t req);
    int kind;
    kind = ptr_kind(req.addr.row);
    if (kind < 0) return;
    for (int unsigned k = 0; k < PTR_PER_LINE; k++) begin
      logic [3:0] mask;
      logic [31:0] value;
      mask = req.mask[4*k+:4];
      value = req.data[32*k+:32];
      if (mask == 4'b0000) continue;
      if (mask != 4'b1111) begin
        fail($sformatf("pointer entry %0d of line %h written with byte mask %b", k, req.addr, mask));
        continue;
      end
      ptr_entries_written++;
      if (trace_quar && value != '0) begin
        $display("cycle %0d: %s entry %0d of line %h landed: %h", cycle,
                 kind < 2 ? "FPT" : "RPT", k, req.addr, value);
      end
      if (kind < 2) fpt_landed++;
      else rpt_landed++;
      if (kind < 2) begin
        row_addr_t home;
        fpt_entry_t entry;
        home = fpt_home(req.addr, kind == 1, k);
        entry = fpt_entry_t'(value);
        if (fpt_line(bank_of(home.rank, home.bg, home.ba), home.row, kind == 1, row_t'(table_base)) !=
            req.addr) begin
          $fatal(1, "FPT line decoding disagrees with fpt_line for line %h", req.addr);
        end
        rhm_model_fpt_write(int'(home.rank), int'(home.bg), int'(home.ba), int'(home.row),
                            kind == 1, int'(entry.valid), int'(entry.slot));
      end else begin
        int unsigned slot;
        rpt_entry_t entry;
        slot = rpt_slot(req.addr, kind == 3, k);
        entry = rpt_entry_t'(value);
        if (slot >= 2 * SLOTS_PER_HALF) continue;
        if (rpt_line(slot_t'(slot), kind == 3, row_t'(table_base)) != req.addr) begin
          $fatal(1, "RPT line decoding disagrees with rpt_line for line %h", req.addr);
        end
        rhm_model_rpt_write(int'(slot), kind == 3, int'(entry.valid), int'(entry.home.rank),
                            int'(entry.home.bg), int'(entry.home.ba), int'(entry.home.row));
        if (entry.valid) begin
          rpt_home_bank = bank_index(entry.home.rank, entry.home.bg, entry.home.ba);
          rpt_home_row = entry.home.row;
        end
      end
    end
  endfunction

  // Fresh DRAM: the pointer lines hold random values, which only a cold start
  // clears, and the model learns them as a start's writes
  function automatic void scramble_pointer_tables();
    line_addr_t addr;
    meta_req_t req;
    if (!HAS_QUAR) return;
    rhm_model_ptr_start(0);
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned offset = FPT_ROW_OFFSET; offset < TABLE_ROWS_USED; offset++) begin
        for (int unsigned c = 0; c < LINES_PER_ROW; c++) begin
          addr = line_addr_t'({bank_t'(b), row_t'(table_base + offset), col_t'(c)});
          req = '0;
          req.op = META_WR;
          req.addr = addr;
          req.mask = '1;
          for (int unsigned w = 0; w < LINE_BITS / 32; w++) req.data[32*w+:32] = $urandom;
          dram_data[line_key(addr)] = req.data;
          ptr_write_landed(req);
        end
      end
    end
  endfunction

  // A pointer line answers reads with a fault until it is written
  function automatic void make_line_bad(input line_addr_t addr, input fault_e fault);
    bad_line[line_key(addr)] = fault;
  endfunction

  // Force a class on the next RCT reads
  function automatic void inject(input fault_e fault, input int unsigned count);
    repeat (count) begin
      if (fault == FAULT_UNKNOWN_TAG) unknown_tag_pending++;
      else fault_q.push_back(fault);
    end
  endfunction

  // Poison every line of a row, as the device does to a flipped victim
  function automatic void poison_row(input int unsigned bank, input int unsigned row);
    line_addr_t addr;
    addr.rank = rank_t'(rank_of_bank(bank));
    addr.bg = bg_t'(bg_of_bank(bank));
    addr.ba = ba_t'(ba_of_bank(bank));
    addr.row = row_t'(row);
    for (int unsigned c = 0; c < LINES_PER_ROW; c++) begin
      addr.col = col_t'(c);
      dram_poison[line_key(addr)] = 1'b1;
    end
  endfunction

  // The block replaces every count of a failed RCT read by T_H - 1, so the
  // model's rows of that line are raised the same way
  function automatic void report_lost(input line_addr_t addr);
    int unsigned first;
    if (!is_rct_row(addr.row)) return;
    first = (addr.row - table_base - RCT_ROW_OFFSET) * (ROW_BYTES * 8 / COUNT_W) +
        addr.col * RCT_ROWS_PER_LINE;
    lines_lost++;
    for (int unsigned k = 0; k < RCT_ROWS_PER_LINE; k++) begin
      if (first + k < ROWS_PER_BANK) begin
        rhm_model_row_lost(int'(addr.rank), int'(addr.bg), int'(addr.ba), int'(first + k));
      end
    end
  endfunction

  // Power-up of the front end, for a cold reset
  function automatic void cold_start();
    held.delete();
    fault_q.delete();
    lost_q.delete();
    ptr_read_timeout_at.delete();
    meta_act_q.delete();
    meta_act_done.delete();
    dram_data.delete();
    dram_poison.delete();
    host_data.delete();
    host_data_complete = 1'b1;
    bad_line.delete();
    hold_line.delete();
    unknown_tag_pending = 0;
    write_timeout_pending = 0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) burst_open[b] = 1'b0;
  endfunction

  function automatic bit tag_held(input logic [META_TAG_W-1:0] tag, input bit late_only);
    foreach (held[i]) begin
      if (held[i].req.tag == tag && (!late_only || held[i].late)) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i) begin
    longint unsigned now;
    bit rsp_valid_next;
    now = cycle + 1;

    while (poison_q.size() != 0) begin
      int unsigned flat;
      flat = poison_q.pop_front();
      poison_row(flat / ROWS_PER_BANK, flat % ROWS_PER_BANK);
    end

    for (int i = lost_q.size() - 1; i >= 0; i--) begin
      if (lost_q[i].at <= now) begin
        report_lost(lost_q[i].addr);
        lost_q.delete(i);
      end
    end

    // Reads still unanswered at the block's time-out. The block's count may
    // start a cycle or two from ours, so a read answered at the very edge is
    // taken as timed out too.
    if (knobs.meta_timeout != 0) begin
      foreach (held[i]) begin
        int kind;
        longint unsigned pair;
        if (held[i].timed_out || held[i].req.op != META_RD ||
            now + 2 < held[i].accepted + knobs.meta_timeout) continue;
        held[i].timed_out = 1'b1;
        kind = ptr_kind(held[i].req.addr.row);
        if (kind < 0) continue;
        pair = ptr_pair_key(held[i].req.addr, kind) | (longint'(kind % 2) << 60);
        ptr_read_timeout_at[pair] = now;
        pair = pair ^ (longint'(1) << 60);
        if (ptr_read_timeout_at.exists(pair) &&
            now - ptr_read_timeout_at[pair] <= 4 * knobs.meta_timeout) begin
          ptr_pair_timeouts++;
          ptr_pair_timeout_at = now;
        end
      end
    end

    // Reset of the block alone: it must issue nothing until idle is seen
    if (!dut_rst_ni) wait_idle = 1'b1;
    if (dut_rst_ni && wait_idle && meta_idle_o) wait_idle = 1'b0;

    // Requests
    if (meta_req_valid_i && meta_req_ready_o) begin
      entry_t e;
      int unsigned bank;
      longint unsigned key_in;
      stat_meta_req++;
      if (wait_idle) fail("metadata request issued after reset before meta_idle_i was high");
      // Only the quarantine's copies, which are row bursts, reach home rows
      if (!in_region(meta_req_i.addr) && !(HAS_QUAR && meta_req_i.burst != BURST_NONE)) begin
        fail($sformatf("metadata request outside the reserved region: row %0d",
                       meta_req_i.addr.row));
      end
      foreach (held[i]) begin
        if (held[i].req.addr == meta_req_i.addr) begin
          fail($sformatf("two metadata requests to line %h", meta_req_i.addr));
        end
        if (held[i].req.tag == meta_req_i.tag) begin
          if (held[i].late) begin
            // The old request timed out in the block; its late answer can no
            // longer be told apart, so it is never delivered
            tag_reuse++;
            held.delete(i);
            break;
          end
          fail($sformatf("metadata tag %0d reused while outstanding", meta_req_i.tag));
        end
      end
      bank = bank_index(meta_req_i.addr.rank, meta_req_i.addr.bg, meta_req_i.addr.ba);
      // RPT writes that name a home row, as a move's new entry does; a clear
      // writes the entry with valid low
      if (meta_req_i.op == META_WR && ptr_kind(meta_req_i.addr.row) >= 2) begin
        for (int unsigned k = 0; k < PTR_PER_LINE; k++) begin
          rpt_entry_t entry;
          entry = rpt_entry_t'(meta_req_i.data[32*k+:32]);
          if (meta_req_i.mask[4*k+:4] == 4'b1111 && entry.valid) begin
            rpt_new_writes++;
            break;
          end
        end
      end
      if (meta_req_i.burst == BURST_FIRST && !is_table_row(meta_req_i.addr.row)) begin
        if (meta_req_i.op == META_RD) begin
          copy_reads++;
          copy_read_bank = bank;
          copy_read_row = meta_req_i.addr.row;
        end else begin
          copy_writes++;
        end
        if (trace_quar) begin
          $display("cycle %0d: copy %s of bank %0d row %0d", cycle,
                   meta_req_i.op == META_RD ? "read" : "write", bank, meta_req_i.addr.row);
        end
      end
      e.req = meta_req_i;
      e.accepted = now;
      e.earliest = now + urange(knobs.meta_lat_min, knobs.meta_lat_max);
      e.fault = FAULT_NONE;
      e.late = 1'b0;
      e.timed_out = 1'b0;
      e.act_needed = 1'b1;
      if (meta_req_i.burst == BURST_NEXT || meta_req_i.burst == BURST_LAST) begin
        if (burst_open[bank]) begin
          e.act_needed = 1'b0;
          e.act_id = burst_act[bank];
        end
      end
      if (e.act_needed) begin
        meta_act_t a;
        a.id = next_act_id++;
        a.bank = bank;
        a.row = meta_req_i.addr.row;
        a.hold = (meta_req_i.burst == BURST_FIRST) ? 2 * LINES_PER_ROW + 8 : 4;
        a.burst = meta_req_i.burst == BURST_FIRST;
        a.asked = now;
        meta_act_q.push_back(a);
        e.act_id = a.id;
      end
      burst_open[bank] = meta_req_i.burst == BURST_FIRST || meta_req_i.burst == BURST_NEXT;
      burst_act[bank] = e.act_id;
      // A read is performed when it is accepted, after every request-path
      // transfer accepted earlier, so that a later transfer is never copied
      key_in = line_key(meta_req_i.addr);
      line_req_at[key_in] = now;
      e.rdata = dram_data.exists(key_in) ? dram_data[key_in] : '0;
      if (meta_req_i.op == META_RD && bad_line.exists(key_in)) begin
        e.fault = bad_line[key_in];
        bad_line_reads++;
      end
      if (meta_req_i.op == META_RD && is_rct_row(meta_req_i.addr.row) && fault_q.size() != 0) begin
        e.fault = fault_q.pop_front();
        fault_count[e.fault]++;
      end
      if (meta_req_i.op == META_WR && is_rct_row(meta_req_i.addr.row) &&
          write_timeout_pending != 0) begin
        // The write lands only when its late acknowledgement is sent
        write_timeout_pending--;
        write_timeouts++;
        e.fault = FAULT_TIMEOUT;
      end
      held.push_back(e);
    end

    // Response handshake of the cycle that ended
    rsp_valid_next = meta_rsp_valid_o && !meta_rsp_ready_i;

    // Next response
    if (!rsp_valid_next) begin
      int pick;
      int ready_count;
      meta_rsp_t rsp;
      bit send;
      send = 1'b0;
      pick = -1;
      ready_count = 0;
      foreach (held[i]) begin
        if (now >= held[i].earliest && meta_act_done.exists(held[i].act_id) &&
            now >= meta_act_done[held[i].act_id] + 4 &&
            !hold_line.exists(line_key(held[i].req.addr))) begin
          ready_count++;
          if ($urandom % ready_count == 0) pick = i;
        end
      end
      if (unknown_tag_pending != 0 && chance(5)) begin
        logic [META_TAG_W-1:0] tag;
        tag = META_TAG_W'($urandom);
        if (!tag_held(tag, 1'b0) && !(meta_req_valid_i && meta_req_i.tag == tag)) begin
          rsp.tag = tag;
          rsp.data = {LINE_BYTES{8'hA5}};
          rsp.status = RSP_OK;
          unknown_tag_pending--;
          unknown_sent++;
          send = 1'b1;
        end
      end
      if (!send && pick >= 0 && !chance(knobs.meta_rsp_bp_percent)) begin
        entry_t e;
        longint unsigned key;
        e = held[pick];
        key = line_key(e.req.addr);
        if (e.fault == FAULT_TIMEOUT && !e.late) begin
          // Withhold the answer past the block's time-out, then send it late
          lost_t lost;
          lost.addr = e.req.addr;
          lost.at = e.accepted + knobs.meta_timeout;
          if (e.req.op == META_RD) lost_q.push_back(lost);
          held[pick].late = 1'b1;
          held[pick].earliest = now + 2 * knobs.meta_timeout + urange(0, 64);
        end else begin
          held.delete(pick);
          line_rsp_at[key] = now;
          rsp.tag = e.req.tag;
          rsp.status = RSP_OK;
          if (e.late) late_rsp++;
          if (e.req.op == META_WR) begin
            if (!dram_data.exists(key)) dram_data[key] = '0;
            for (int unsigned k = 0; k < LINE_BYTES; k++) begin
              if (e.req.mask[k]) dram_data[key][8*k+:8] = e.req.data[8*k+:8];
            end
            dram_poison[key] = e.req.poison;
            if (bad_line.exists(key)) bad_line.delete(key);
            ptr_write_landed(e.req);
            rsp.data = '0;
          end else begin
            rsp.data = e.rdata;
            if (dram_poison.exists(key) && dram_poison[key]) rsp.status = RSP_POISONED;
          end
          if (e.req.op == META_RD && !e.late && is_rct_row(e.req.addr.row) &&
              (rsp.status == RSP_POISONED || e.fault == FAULT_UNCORR ||
               e.fault == FAULT_POISONED || e.fault == FAULT_OUT_OF_RANGE)) begin
            report_lost(e.req.addr);
          end
          case (e.fault)
            FAULT_CORRECTED: rsp.status = RSP_CORRECTED;
            FAULT_UNCORR: rsp.status = RSP_UNCORR;
            FAULT_POISONED: rsp.status = RSP_POISONED;
            FAULT_OUT_OF_RANGE: rsp.data = {LINE_BYTES{8'hFF}};
            default: ;
          endcase
          send = 1'b1;
        end
      end
      if (send) begin
        rsp_valid_next = 1'b1;
        meta_rsp_o <= rsp;
      end
    end
    meta_rsp_valid_o <= rsp_valid_next;

    meta_req_ready_o <= !chance(knobs.meta_bp_percent);
    meta_idle_o <= held.size() == 0 && !rsp_valid_next;
  end

  // Nothing held and no response on the port
  function automatic bit quiet();
    return held.size() == 0 && !meta_rsp_valid_o;
  endfunction

endmodule
