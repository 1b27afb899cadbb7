// Rolling activation counters of rhm_prac
//
// The observed stream is decoded into per-bank ACT and coverage vectors in one
// register, and every bank's rolling count then takes its ACT or its REF/RFM
// credit in the next, all 64 in parallel, so a REFab or RFMab credits its 32
// banks at once. The stop, RFM request and proactive flags are compared on the
// new count and registered with it. After reset a bank's count is unknown
// and taken as RAAMMT plus the ACTs seen since, until its first credit. We also
// track open banks and low-power state per rank, to find the idle ranks that
// take proactive RFMs.
`include "rhm_assert.svh"

module rhm_prac_count
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Modes, and levels registered by the parent, static while enabled.
    // excess_i is RAAMMT - RAAIMT, or 0 below.
    input logic credit_en_i,
    input logic raa_en_i,
    input logic pro_en_i,
    input raa_t raaimt_i,
    input raa_t excess_i,
    input raa_t stop_level_i,
    input raa_t pro_level_i,

    // Registered observed stream
    input logic obs_valid_i,
    input obs_t obs_i,

    // Alert stop, per rank, in the cycle it is decided
    input logic [NUM_RANKS-1:0] hold_rank_i,

    output logic [NUM_BANKS-1:0] stop_o,
    output logic [NUM_RANKS-1:0] raa_req_o,
    output logic [NUM_RANKS-1:0] pro_req_o,
    output logic [NUM_RANKS-1:0] idle_o,
    output logic [NUM_RANKS-1:0] rfmab_seen_o,
    output logic [NUM_RANKS-1:0] own_rfm_seen_o
);

  // Decode
  logic [NUM_BANKS-1:0] act_q;
  logic [NUM_BANKS-1:0] cover_q;
  logic [NUM_BANKS-1:0] close_q;
  logic [NUM_RANKS-1:0] rfmab_q;
  logic [NUM_RANKS-1:0] own_rfm_q;
  logic [NUM_RANKS-1:0] refresh_q;
  logic [NUM_RANKS-1:0] rank_act_q;
  logic [NUM_RANKS-1:0] sleep_q;
  logic [NUM_RANKS-1:0] wake_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q <= '0;
      cover_q <= '0;
      close_q <= '0;
      rfmab_q <= '0;
      own_rfm_q <= '0;
      refresh_q <= '0;
      rank_act_q <= '0;
      sleep_q <= '0;
      wake_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        bank_addr_t addr;
        logic rank_hit;
        logic same_bank;
        addr = bank_addr_t'(bank_t'(bank));
        rank_hit = obs_valid_i && (obs_i.rank == addr.rank);
        same_bank = rank_hit && (obs_i.ba == addr.ba);
        act_q[bank] <= same_bank && (obs_i.bg == addr.bg) && (obs_i.cmd == CMD_ACT);
        cover_q[bank] <= (rank_hit && (obs_i.cmd inside {CMD_REFAB, CMD_RFMAB})) ||
            (same_bank && (obs_i.cmd inside {CMD_REFSB, CMD_RFMSB}));
        close_q[bank] <= (rank_hit && (obs_i.cmd inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB})) ||
            (same_bank && (obs_i.bg == addr.bg) && (obs_i.cmd == CMD_PRE));
      end
      for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
        logic rank_hit;
        rank_hit = obs_valid_i && (obs_i.rank == rank_t'(rank));
        rfmab_q[rank] <= rank_hit && (obs_i.cmd == CMD_RFMAB);
        own_rfm_q[rank] <= rank_hit && (obs_i.cmd inside {CMD_RFMAB, CMD_RFMSB}) &&
            (obs_i.src == SRC_INJECT);
        refresh_q[rank] <= rank_hit && (obs_i.cmd inside {CMD_REFAB, CMD_REFSB});
        rank_act_q[rank] <= rank_hit && (obs_i.cmd == CMD_ACT);
        sleep_q[rank] <= rank_hit && (obs_i.cmd inside {CMD_SRE, CMD_PDE});
        wake_q[rank] <= rank_hit && (obs_i.cmd inside {CMD_SRX, CMD_PDX});
      end
    end
  end

  // Levels, registered here because every bank compares with them. They are
  // static while enabled, so this second register only delays a change made
  // while the block is disabled.
  raa_t raaimt_q;
  raa_t excess_q;
  raa_t stop_level_q;
  raa_t pro_level_q;

  // Each level is also kept as the bounds that the current count must reach
  // for the new count to reach the level, one per kind of update, so that
  // every bank compares its current count while the new one is added up
  typedef struct packed {
    logic           raised_any;
    raa_t           raised_min;
    logic [RAA_W:0] credit_min;
    logic           zero;
    raa_t           act_min;
  } bound_t;

  function automatic bound_t bound_of(input raa_t level, input raa_t raaimt, input raa_t excess);
    bound_t bound;
    bound.raised_any = level <= excess;
    bound.raised_min = level - excess;
    bound.credit_min = {1'b0, level} + {1'b0, raaimt};
    bound.zero = level == '0;
    bound.act_min = level - 1'b1;
    return bound;
  endfunction

  bound_t imt_bound_q;
  bound_t stop_bound_q;
  bound_t pro_bound_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raaimt_q     <= '0;
      excess_q     <= '0;
      stop_level_q <= '1;
      pro_level_q  <= '0;
      imt_bound_q  <= bound_of('0, '0, '0);
      stop_bound_q <= bound_of('1, '0, '0);
      pro_bound_q  <= bound_of('0, '0, '0);
    end else begin
      raaimt_q     <= raaimt_i;
      excess_q     <= excess_i;
      stop_level_q <= stop_level_i;
      pro_level_q  <= pro_level_i;
      imt_bound_q  <= bound_of(raaimt_i, raaimt_i, excess_i);
      stop_bound_q <= bound_of(stop_level_i, raaimt_i, excess_i);
      pro_bound_q  <= bound_of(pro_level_i, raaimt_i, excess_i);
    end
  end

  // New count at or above a level: by the kind of update, from the current
  // count
  function automatic logic reaches(input bound_t bound, input raa_t level, input raa_t raa,
                                   input logic raise, input logic credit, input logic act);
    if (raise) begin
      return bound.raised_any || (raa >= bound.raised_min);
    end else if (credit) begin
      return bound.zero || ({1'b0, raa} >= bound.credit_min);
    end else if (act) begin
      return bound.zero || (raa >= bound.act_min);
    end
    return raa >= level;
  endfunction

  // Rolling counts. ACTs count from reset release, enabled or not, and a
  // credit is taken only while the block is enabled, because only then are
  // the levels known to be programmed. A credit saturates at 0 and an ACT at
  // the top.
  raa_t [NUM_BANKS-1:0] raa_q;
  logic [NUM_BANKS-1:0] known_q;
  logic [NUM_BANKS-1:0] stop_q;
  logic [NUM_BANKS-1:0] req_q;
  logic [NUM_BANKS-1:0] pro_q;

  // Counts after each kind of update, formed ahead of the pick by the enable
  // and the decoded command. They are kept apart, or synthesis folds the pick
  // into the adders' operands.
  (* keep *)raa_t [NUM_BANKS-1:0] raa_raised;
  (* keep *)raa_t [NUM_BANKS-1:0] raa_credited;
  (* keep *)raa_t [NUM_BANKS-1:0] raa_stepped;

  always_comb begin
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      logic [RAA_W:0] raised;
      raised = {1'b0, raa_q[bank]} + {1'b0, excess_q};
      raa_raised[bank] = raised[RAA_W] ? '1 : raised[RAA_W-1:0];
      raa_credited[bank] = (raa_q[bank] > raaimt_q) ? raa_q[bank] - raaimt_q : '0;
      raa_stepped[bank] = raa_q[bank] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raa_q   <= '0;
      known_q <= '0;
      stop_q  <= '0;
      req_q   <= '0;
      pro_q   <= '0;
    end else begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        raa_t raa_d;
        logic known_d;
        logic raise;
        logic credit;
        logic act;
        logic imt_reached;
        logic stop_reached;
        logic pro_reached;
        raa_d   = raa_q[bank];
        known_d = known_q[bank];
        raise   = cover_q[bank] && credit_en_i && !known_q[bank];
        credit  = cover_q[bank] && credit_en_i && known_q[bank];
        act     = !(cover_q[bank] && credit_en_i) && act_q[bank] && (raa_q[bank] != '1);

        // An unknown bank stood at RAAMMT before the ACTs it has counted, so
        // its first credit leaves RAAMMT - RAAIMT more than those ACTs
        if (cover_q[bank] && credit_en_i) begin
          known_d = 1'b1;
          raa_d   = known_q[bank] ? raa_credited[bank] : raa_raised[bank];
        end else if (act_q[bank] && (raa_q[bank] != '1)) begin
          raa_d = raa_stepped[bank];
        end

        imt_reached  = reaches(imt_bound_q, raaimt_q, raa_q[bank], raise, credit, act);
        stop_reached = reaches(stop_bound_q, stop_level_q, raa_q[bank], raise, credit, act);
        pro_reached  = reaches(pro_bound_q, pro_level_q, raa_q[bank], raise, credit, act);

        raa_q[bank] <= raa_d;
        known_q[bank] <= known_d;
        stop_q[bank] <= (raa_en_i && (!known_d || stop_reached)) || hold_rank_i[bank/BANKS_PER_RANK];
        req_q[bank] <= raa_en_i && (!known_d || imt_reached || stop_reached);
        pro_q[bank] <= pro_en_i && (!known_d || pro_reached);
      end
    end
  end

  assign stop_o = stop_q;

  // Per-rank requests and idle ranks. An injected RFM is reported two
  // registers after its decode, together with the requests that include its
  // credit, so the parent never sees a request that the RFM already served.
  logic [NUM_BANKS-1:0] open_q;
  logic [NUM_RANKS-1:0] asleep_q;
  logic [NUM_RANKS-1:0] after_ref_q;
  logic [NUM_RANKS-1:0] raa_req_q;
  logic [NUM_RANKS-1:0] pro_req_q;
  logic [NUM_RANKS-1:0] idle_q;
  logic [NUM_RANKS-1:0] rfmab_seen_q;
  logic [NUM_RANKS-1:0] own_delay_q;
  logic [NUM_RANKS-1:0] own_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      asleep_q <= '0;
      after_ref_q <= '0;
      raa_req_q <= '0;
      pro_req_q <= '0;
      idle_q <= '0;
      rfmab_seen_q <= '0;
      own_delay_q <= '0;
      own_seen_q <= '0;
    end else begin
      open_q <= (open_q & ~close_q) | act_q;
      rfmab_seen_q <= rfmab_q;
      own_delay_q <= own_rfm_q;
      own_seen_q <= own_delay_q;
      for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
        if (sleep_q[rank]) begin
          asleep_q[rank] <= 1'b1;
        end else if (wake_q[rank]) begin
          asleep_q[rank] <= 1'b0;
        end
        if (refresh_q[rank]) begin
          after_ref_q[rank] <= 1'b1;
        end else if (rank_act_q[rank]) begin
          after_ref_q[rank] <= 1'b0;
        end
        raa_req_q[rank] <= |req_q[rank*BANKS_PER_RANK+:BANKS_PER_RANK];
        pro_req_q[rank] <= |pro_q[rank*BANKS_PER_RANK+:BANKS_PER_RANK];
        idle_q[rank] <= !asleep_q[rank] &&
            (after_ref_q[rank] || (open_q[rank*BANKS_PER_RANK+:BANKS_PER_RANK] == '0));
      end
    end
  end

  assign raa_req_o = raa_req_q;
  assign pro_req_o = pro_req_q;
  assign idle_o = idle_q;
  assign rfmab_seen_o = rfmab_seen_q;
  assign own_rfm_seen_o = own_seen_q;

  // Only commands and banks matter here
  logic unused_row;

  assign unused_row = ^obs_i.row;

  // Assertions
  `RHM_ASSERT_ONEHOT0(OneAct, act_q)
  `RHM_ASSERT_IMPLY(KnownOnlyByCredit, (known_q & ~$past(known_q)) != '0, $past(credit_en_i))
  `RHM_ASSERT_IMPLY(StopNeedsMode, stop_q != '0, $past(raa_en_i) || ($past(hold_rank_i) != '0))
  `RHM_ASSERT_KNOWN(StopKnown, stop_o)

  `RHM_ASSERT(ImtBoundCurrent, imt_bound_q == bound_of(raaimt_q, raaimt_q, excess_q))
  `RHM_ASSERT(StopBoundCurrent, stop_bound_q == bound_of(stop_level_q, raaimt_q, excess_q))
  `RHM_ASSERT(ProBoundCurrent, pro_bound_q == bound_of(pro_level_q, raaimt_q, excess_q))

endmodule
