// Job and repair registers of the migration engine, one entry each
`include "rhm_assert.svh"

module rhm_quar_intake
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic alive_i,
    input row_t quar_base_i,
    input row_t table_base_i,

    // Jobs from rhm_mitq
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  mit_job_t job_i,
    output logic     job_in_o,
    input  logic     job_out_i,
    output logic     job_valid_o,
    output mit_job_t job_o,
    output logic     job_slot_o,
    output slot_t    job_slot_index_o,

    // Repairs from rhm_remap
    input  logic        repair_valid_i,
    output logic        repair_ready_o,
    input  ptr_repair_t repair_i,
    input  logic        repair_out_i,
    output logic        repair_valid_o,
    output ptr_repair_t repair_o,
    output logic        repair_rpt_o
);

  // Job: a row inside the region is a slot
  logic job_valid_q;
  row_t slot_row_offset;

  assign job_ready_o = alive_i && !job_valid_q;
  assign job_in_o = job_valid_i && job_ready_o;
  assign slot_row_offset = job_i.row - quar_base_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q      <= 1'b0;
      job_o            <= '0;
      job_slot_o       <= 1'b0;
      job_slot_index_o <= '0;
    end else begin
      if (job_out_i) begin
        job_valid_q <= 1'b0;
      end
      if (job_in_o) begin
        job_valid_q      <= 1'b1;
        job_o            <= job_i;
        job_slot_o       <= job_i.row >= quar_base_i && slot_row_offset < row_t'(SLOT_ROWS);
        job_slot_index_o <= slot_t'({slot_row_offset[SLOT_W-BANK_W-1:0], job_i.bank});
      end
    end
  end

  assign job_valid_o = job_valid_q;

  // Repair. The RPT rows follow the FPT rows, and the first of them is kept in
  // a register because the table base is static.
  row_t rpt_base_q;
  logic repair_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_base_q <= '0;
    end else begin
      rpt_base_q <= table_base_i + row_t'(RPT_ROW_OFFSET);
    end
  end

  assign repair_ready_o = alive_i && !repair_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_valid_q <= 1'b0;
      repair_o       <= '0;
      repair_rpt_o   <= 1'b0;
    end else begin
      if (repair_out_i) begin
        repair_valid_q <= 1'b0;
      end
      if (repair_valid_i && repair_ready_o) begin
        repair_valid_q <= 1'b1;
        repair_o       <= repair_i;
        repair_rpt_o   <= repair_i.good_line.row >= rpt_base_q;
      end
    end
  end

  assign repair_valid_o = repair_valid_q;

  `RHM_ASSERT_HANDSHAKE(job_in_hs, job_valid_i, job_ready_o, job_i)
  `RHM_ASSERT_IMPLY(job_out_full, job_out_i, job_valid_q)
  `RHM_ASSERT_IMPLY(repair_out_full, repair_out_i, repair_valid_q)

endmodule
