// Count events and unresolved ACTs of one rank
//
// Events from S2 wait in a FIFO for rhm_mitq. Each bank's unresolved count
// goes up for every accepted GCT operation and down by the ACTs of each
// accepted event and of dropped operations and miss entries.
`include "rhm_assert.svh"

module rhm_rcc_count
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_rcc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Events from S2
    input  logic                          evt_valid_i,
    input  rcc_evt_t                      evt_i,
    output logic     [RCC_EVT_USED_W-1:0] evt_used_o,

    // Count events
    output logic     cnt_valid_o,
    input  logic     cnt_ready_i,
    output cnt_evt_t cnt_o,

    // ACTs taken on and resolved
    input  logic                        accept_valid_i,
    input  rbank_t                      accept_bank_i,
    input  logic                        resolve_valid_i,
    input  rbank_t                      resolve_bank_i,
    input  logic                        drop_valid_i,
    input  rbank_t                      drop_bank_i,
    input  count_t                      drop_acts_i,
    output unres_t [BANKS_PER_RANK-1:0] unres_o
);

  localparam int unsigned UNRES_CALC_W = COUNT_W + 3;
  localparam logic [UNRES_CALC_W-1:0] UNRES_MAX = UNRES_CALC_W'((1 << UNRES_W) - 1);

  rcc_evt_t evt_out;
  logic evt_push_ready;
  logic evt_pop;

  rhm_fifo #(
      .WIDTH($bits(rcc_evt_t)),
      .DEPTH(RCC_EVT_DEPTH)
  ) u_evt (
      .clk_i,
      .rst_ni,
      .flush_i    (1'b0),
      .in_valid_i (evt_valid_i),
      .in_ready_o (evt_push_ready),
      .in_data_i  (evt_i),
      .out_valid_o(cnt_valid_o),
      .out_ready_i(cnt_ready_i),
      .out_data_o (evt_out),
      .count_o    (evt_used_o)
  );

  assign cnt_o   = evt_out.evt;
  assign evt_pop = cnt_valid_o && cnt_ready_i;

  unres_t [BANKS_PER_RANK-1:0] unres_q;
  logic [BANKS_PER_RANK-1:0] unres_over;
  logic [BANKS_PER_RANK-1:0] unres_under;
  unres_t [BANKS_PER_RANK-1:0] unres_d;

  // Every term of the count comes from flops. An accepted operation is held
  // for one cycle in pend_q and added at the output, so the ACT is never
  // missing from unres_o. An accepted event is taken off one cycle late, which
  // only overstates the count for that cycle.
  logic [BANKS_PER_RANK-1:0] pend_q;
  logic pop_q;
  rbank_t pop_bank_q;
  count_t pop_acts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q <= 1'b0;
    end else begin
      pop_q <= evt_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    pop_bank_q <= evt_out.evt.bank[RBANK_W-1:0];
    pop_acts_q <= evt_out.acts;
  end

  always_comb begin
    for (int b = 0; b < BANKS_PER_RANK; b++) begin
      logic [UNRES_CALC_W-1:0] down;
      logic [UNRES_CALC_W+1:0] next;
      down = '0;
      if (resolve_valid_i && 32'(resolve_bank_i) == b) begin
        down = down + 1'b1;
      end
      if (drop_valid_i && 32'(drop_bank_i) == b) begin
        down = down + UNRES_CALC_W'(drop_acts_i);
      end
      if (pop_q && 32'(pop_bank_q) == b) begin
        down = down + UNRES_CALC_W'(pop_acts_q);
      end
      next = (UNRES_CALC_W + 2)'(unres_q[b]) + (UNRES_CALC_W + 2)'(pend_q[b]) -
          (UNRES_CALC_W + 2)'(down);
      unres_under[b] = next[UNRES_CALC_W+1];
      unres_over[b] = !unres_under[b] && (next[UNRES_CALC_W:0] >= (UNRES_CALC_W + 1)'(UNRES_MAX));
      if (unres_under[b]) begin
        unres_d[b] = '0;
      end else if (unres_over[b]) begin
        unres_d[b] = unres_t'(UNRES_MAX - 1'b1);
      end else begin
        unres_d[b] = unres_t'(next);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unres_q <= '0;
      pend_q  <= '0;
    end else begin
      unres_q <= unres_d;
      for (int b = 0; b < BANKS_PER_RANK; b++) begin
        pend_q[b] <= accept_valid_i && 32'(accept_bank_i) == b;
      end
    end
  end

  // unres_q stays below the maximum, so the sum always fits
  always_comb begin
    for (int b = 0; b < BANKS_PER_RANK; b++) begin
      unres_o[b] = unres_q[b] + unres_t'(pend_q[b]);
    end
  end

  `RHM_ASSERT_HANDSHAKE(CntHandshake, cnt_valid_o, cnt_ready_i, cnt_o)
  `RHM_ASSERT_IMPLY(EventHasRoom, evt_valid_i, evt_push_ready)
  `RHM_ASSERT(UnresNoUnderflow, unres_under == '0)
  `RHM_ASSERT(UnresNoOverflow, unres_over == '0)
  `RHM_ASSERT_KNOWN(CntValidKnown, cnt_valid_o)

endmodule
