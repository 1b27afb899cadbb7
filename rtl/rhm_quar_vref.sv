// Victim-refresh output of the migration engine: its own jobs first, then
// the jobs of rhm_mitq that pass through
`include "rhm_assert.svh"

module rhm_quar_vref
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic alive_i,

    // Own job, one per move
    input  logic     own_push_i,
    input  mit_job_t own_i,
    output logic     own_busy_o,

    input  logic     mitq_valid_i,
    output logic     mitq_ready_o,
    input  mit_job_t mitq_i,

    output logic     vref_valid_o,
    input  logic     vref_ready_i,
    output mit_job_t vref_o
);

  logic own_valid_q;
  mit_job_t own_q;
  logic vref_valid_q;
  mit_job_t vref_q;
  logic vref_free;

  assign vref_free = !vref_valid_q || vref_ready_i;
  assign mitq_ready_o = alive_i && vref_free && !own_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_valid_q  <= 1'b0;
      own_q        <= '0;
      vref_valid_q <= 1'b0;
      vref_q       <= '0;
    end else begin
      if (vref_free) begin
        vref_valid_q <= own_valid_q || (mitq_valid_i && mitq_ready_o);
        vref_q       <= own_valid_q ? own_q : mitq_i;
        if (own_valid_q) begin
          own_valid_q <= 1'b0;
        end
      end
      if (own_push_i) begin
        own_valid_q <= 1'b1;
        own_q       <= own_i;
        own_q.kind  <= MIT_VREF;
      end
    end
  end

  assign own_busy_o = own_valid_q;
  assign vref_valid_o = vref_valid_q;
  assign vref_o = vref_q;

  `RHM_ASSERT_HANDSHAKE(vref_hs, vref_valid_o, vref_ready_i, vref_o)
  `RHM_ASSERT(own_vref_kind, !own_valid_q || own_q.kind == MIT_VREF)
  `RHM_ASSERT_IMPLY(push_when_free, own_push_i, !own_valid_q)

endmodule
