// Drain scan position of the migration engine
//
// We walk the RPT lines of a draining half, column by column and bank by bank
// within a column. A line that names a row stays the position, so that it is
// read again after the return; an empty line moves the scan on.
`include "rhm_assert.svh"

module rhm_quar_drain
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_quar_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input half_e [1:0] half_i,
    input logic        cur_i,

    // Sequencer
    output logic  pick_o,
    input  logic  start_i,
    output slot_t line_slot_o,
    input  logic  read_done_i,
    input  logic  read_lost_i,
    input  line_t line_i,

    // Outcome of a read
    output logic      found_o,
    output slot_t     return_slot_o,
    output row_addr_t return_row_o,
    output logic      half_o,
    output logic      end_o,
    output logic      lost_o
);

  logic half_q;
  logic active_q;
  rpt_col_t col_q;
  bank_t bank_q;
  logic half_next;
  logic last;
  entry_idx_t entry;
  rpt_entry_t found_rpt;

  assign pick_o = half_i[!cur_i] == HALF_DRAIN || half_i[cur_i] == HALF_DRAIN;
  assign half_next = active_q ? half_q : ((half_i[!cur_i] == HALF_DRAIN) ? !cur_i : cur_i);
  assign line_slot_o = rpt_slot(col_q, '0, bank_q);
  assign last = bank_q == bank_t'(NUM_BANKS - 1) &&
      col_q == (half_q ? rpt_col_t'(RPT_COLS - 1) : rpt_col_t'(COLS_PER_HALF - 1));

  // First valid entry of the line
  always_comb begin
    found_o = 1'b0;
    entry   = '0;
    for (int k = PTR_PER_LINE - 1; k >= 0; k--) begin
      if (line_i[k*ENTRY_W+ENTRY_W-1]) begin
        found_o = 1'b1;
        entry   = entry_idx_t'(k);
      end
    end
  end

  assign found_rpt = rpt_entry_t'(line_entry(line_i, entry));
  assign return_slot_o = rpt_slot(col_q, entry, bank_q);
  assign return_row_o = found_rpt.home;
  assign half_o = half_q;
  assign end_o = read_done_i && !read_lost_i && !found_o && last;
  assign lost_o = read_done_i && read_lost_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q   <= 1'b0;
      active_q <= 1'b0;
      col_q    <= '0;
      bank_q   <= '0;
    end else begin
      if (start_i && !active_q) begin
        active_q <= 1'b1;
        half_q   <= half_next;
        col_q    <= half_next ? rpt_col_t'(COLS_PER_HALF) : '0;
        bank_q   <= '0;
      end
      if (read_done_i && !(found_o && !read_lost_i)) begin
        if (read_lost_i || last) begin
          active_q <= 1'b0;
        end else if (bank_q == bank_t'(NUM_BANKS - 1)) begin
          bank_q <= '0;
          col_q  <= col_q + 1'b1;
        end else begin
          bank_q <= bank_q + 1'b1;
        end
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^found_rpt;

  `RHM_ASSERT_IMPLY(read_while_active, read_done_i, active_q)
  `RHM_ASSERT_IMPLY(scan_in_half, active_q, (col_q >= rpt_col_t'(COLS_PER_HALF)) == half_q)

endmodule
