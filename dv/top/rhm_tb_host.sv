// Host request generator: directed requests first, then background traffic
module rhm_tb_host
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_tb_pkg::*;
(
  input logic clk_i,

  output logic req_valid_o,
  input  logic req_ready_i,
  output req_t req_o
);

  logic [REQ_TAG_W-1:0] next_tag;
  bit enabled = 1'b0;

  initial begin
    req_valid_o = 1'b0;
    req_o = '0;
    next_tag = '0;
  end

  function automatic req_t random_req();
    int unsigned bank;
    int unsigned row;
    bank = $urandom % NUM_BANKS;
    if (knobs.traffic == TRAFFIC_HOT && hot_groups.size() != 0) begin
      hot_group_t hot;
      hot = hot_groups[$urandom % hot_groups.size()];
      bank = hot.bank;
      row = hot.group * GROUP_ROWS + ($urandom % knobs.hot_rows_per_group);
    end else if (chance(knobs.reserved_percent)) begin
      row = table_base + ($urandom % TABLE_ROWS);
    end else begin
      row = $urandom % host_row_limit();
    end
    return make_req(bank, row, $urandom % knobs.col_limit, chance(knobs.write_percent));
  endfunction

  always @(posedge clk_i) begin
    bit load;
    req_t req;
    load = !req_valid_o || req_ready_i;
    if (load) begin
      bit have;
      have = 1'b0;
      if (enabled && tags_inside[next_tag] == 0) begin
        if (host_q.size() != 0) begin
          req = host_q.pop_front();
          have = 1'b1;
        end else if (knobs.traffic != TRAFFIC_NONE && chance(knobs.traffic_percent)) begin
          req = random_req();
          have = 1'b1;
        end
      end
      if (have) begin
        req.tag = next_tag;
        next_tag <= next_tag + 1'b1;
        req_o <= req;
      end
      req_valid_o <= have;
    end
  end

endmodule
