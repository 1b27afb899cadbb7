// Epoch, refresh and fail-safe tracking
//
// Every REF outside self-refresh adds one to the counter of each bank it
// covers, and an epoch ends once every bank has reached refs_per_epoch since
// the last boundary. Each rank also has a postponement monitor against tREFI
// and self-refresh and power-down levels. The fail-safe level is set by reset
// and by every loss report, and clears at the second boundary after the last
// of them, or at cold boot when no loss has been seen since reset. The
// tracker drops its seen state when the level rises. In fail-safe mode REFs
// are not counted while the row-count cache scrubs for the last boundary, so
// that no boundary can overrun that scrub.
`include "rhm_assert.svh"

module rhm_epoch
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        obs_valid_i,
    input  obs_t        obs_i,
    input  static_cfg_t cfg_i,
    input  logic        cold_boot_exit_i,
    input  loss_vec_t   loss_i,
    input  logic        cache_scrub_i,
    output epoch_info_t epoch_o,
    output err_vec_t    err_o,
    output stat_vec_t   stat_o
);

  localparam int unsigned INTERVAL_W = 5;

  typedef logic [REF_CNT_W-1:0] ref_cnt_t;
  typedef logic [TREFI_W-1:0] trefi_t;
  typedef logic [INTERVAL_W-1:0] interval_t;

  // Command decode
  logic is_ref;
  logic is_refab;
  logic [NUM_RANKS-1:0] rank_hit;
  logic [NUM_BANKS-1:0] ref_hit;

  assign is_refab = obs_valid_i && (obs_i.cmd == CMD_REFAB);
  assign is_ref   = obs_valid_i && ((obs_i.cmd == CMD_REFAB) || (obs_i.cmd == CMD_REFSB));

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      rank_hit[rank] = (NUM_RANKS == 1) || (32'(obs_i.rank) == rank);
    end
  end

  // A REF counts for a bank when it covers it and the rank is not in self-refresh
  logic [NUM_RANKS-1:0] self_refresh_q;
  logic [NUM_RANKS-1:0] power_down_q;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      ref_hit[bank] = is_ref && rank_hit[bank/BANKS_PER_RANK] &&
          !self_refresh_q[bank/BANKS_PER_RANK] &&
          (is_refab || (ba_t'(bank % BANKS_PER_GROUP) == obs_i.ba));
    end
  end

  // Self-refresh and power-down levels
  logic [NUM_RANKS-1:0] self_refresh_d;
  logic [NUM_RANKS-1:0] power_down_d;

  always_comb begin
    self_refresh_d = self_refresh_q;
    power_down_d   = power_down_q;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      if (obs_valid_i && rank_hit[rank]) begin
        case (obs_i.cmd)
          CMD_SRE: self_refresh_d[rank] = 1'b1;
          CMD_SRX: self_refresh_d[rank] = 1'b0;
          CMD_PDE: power_down_d[rank] = 1'b1;
          CMD_PDX: power_down_d[rank] = 1'b0;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      self_refresh_q <= '0;
      power_down_q   <= '0;
    end else begin
      self_refresh_q <= self_refresh_d;
      power_down_q   <= power_down_d;
    end
  end

  // Target count, held so that the bank counters compare against a flop.
  // A value of zero is taken as one.
  ref_cnt_t refs_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refs_last_q <= ref_cnt_t'(REFS_PER_EPOCH_DEFAULT - 1);
    end else if (cfg_i.refs_per_epoch == '0) begin
      refs_last_q <= '0;
    end else begin
      refs_last_q <= cfg_i.refs_per_epoch - 1'b1;
    end
  end

  // Per-bank REF counters. A bank stops counting once it has reached the
  // target, and every counter restarts in the boundary cycle, which itself
  // counts for the new epoch.
  ref_cnt_t [NUM_BANKS-1:0] ref_count_d, ref_count_q;
  logic [NUM_BANKS-1:0] reached_d, reached_q;
  logic boundary_d, boundary_q;
  epoch_t epoch_q;
  logic failsafe_q;

  // Cache scrub hold. A REF counted in cycle t can end the epoch in cycle
  // t+2, and the cache reports an overrun of its scrub in cycle t+3. In
  // fail-safe mode that report would drop the seen state again, so there we
  // count no REF from a boundary cycle until the scrub pass it started has
  // ended. The scrub level comes through a flop and rises three cycles after
  // the boundary, and the boundary history covers the cycles in between.
  logic cache_scrub_q;
  logic [1:0] boundary_hist_q;
  logic ref_hold;
  logic [NUM_BANKS-1:0] ref_counted;

  assign ref_hold = failsafe_q && (cache_scrub_q || boundary_q || (|boundary_hist_q));
  assign ref_counted = ref_hit & ~{NUM_BANKS{ref_hold}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_scrub_q <= 1'b0;
      boundary_hist_q <= '0;
    end else begin
      cache_scrub_q <= cache_scrub_i;
      boundary_hist_q <= {boundary_hist_q[0], boundary_q};
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      ref_count_d[bank] = ref_count_q[bank];
      reached_d[bank]   = reached_q[bank];
      if (boundary_q) begin
        ref_count_d[bank] = ref_cnt_t'(ref_counted[bank]);
        reached_d[bank]   = ref_counted[bank] && (refs_last_q == '0);
      end else if (ref_counted[bank] && !reached_q[bank]) begin
        ref_count_d[bank] = ref_count_q[bank] + 1'b1;
        reached_d[bank]   = ref_count_q[bank] >= refs_last_q;
      end
    end
  end

  assign boundary_d = (&reached_q) && !boundary_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
      reached_q <= '0;
      boundary_q <= 1'b0;
      epoch_q <= '0;
    end else begin
      ref_count_q <= ref_count_d;
      reached_q   <= reached_d;
      boundary_q  <= boundary_d;
      if (boundary_d) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  // Postponement monitor. The timer of a rank restarts at each REF of the
  // rank and is held at zero in self-refresh and while the block is
  // disabled. It counts whole tREFI intervals and the cycles into the current
  // one, which avoids a multiply by postpone_max + 1.
  trefi_t [NUM_RANKS-1:0] sub_count_q;
  interval_t [NUM_RANKS-1:0] intervals_q;
  logic [NUM_RANKS-1:0] postpone_flagged_q;
  logic [NUM_RANKS-1:0] postpone_err;
  interval_t interval_limit;
  logic monitor_on;

  assign interval_limit = interval_t'(cfg_i.postpone_max) + 1'b1;
  assign monitor_on = cfg_i.enable && (cfg_i.trefi != '0);

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      postpone_err[rank] = monitor_on && !self_refresh_q[rank] && !postpone_flagged_q[rank] &&
          (intervals_q[rank] == interval_limit) && (sub_count_q[rank] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_count_q <= '0;
      intervals_q <= '0;
      postpone_flagged_q <= '0;
    end else begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        if ((is_ref && rank_hit[rank]) || !monitor_on || self_refresh_q[rank]) begin
          sub_count_q[rank] <= '0;
          intervals_q[rank] <= '0;
          postpone_flagged_q[rank] <= 1'b0;
        end else begin
          if (sub_count_q[rank] == cfg_i.trefi - 1'b1) begin
            sub_count_q[rank] <= '0;
            if (intervals_q[rank] != '1) begin
              intervals_q[rank] <= intervals_q[rank] + 1'b1;
            end
          end else begin
            sub_count_q[rank] <= sub_count_q[rank] + 1'b1;
          end
          if (postpone_err[rank]) begin
            postpone_flagged_q[rank] <= 1'b1;
          end
        end
      end
    end
  end

  // Fail-safe state
  logic any_loss;
  logic reset_only_q;
  logic boundary_seen_q;
  logic started_q;

  assign any_loss = |loss_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failsafe_q <= 1'b1;
      reset_only_q <= 1'b1;
      boundary_seen_q <= 1'b0;
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (any_loss) begin
        failsafe_q <= 1'b1;
        reset_only_q <= 1'b0;
        boundary_seen_q <= 1'b0;
      end else if (failsafe_q && boundary_q) begin
        if (boundary_seen_q) begin
          failsafe_q <= 1'b0;
        end
        boundary_seen_q <= 1'b1;
      end else if (failsafe_q && reset_only_q && cold_boot_exit_i) begin
        failsafe_q <= 1'b0;
      end
    end
  end

  // Seen-state drop. Rows counted since the last drop hold counts that a
  // later loss in fail-safe mode leaves intact, and dropping them again would
  // start the victim-refresh chains over through rows already mitigated. A
  // late cache scrub drops them again only when the level rose after the
  // completing REF was counted and the drop of that entry came before the
  // boundary, which a loss in the counting cycle itself does. Cached counts
  // of any row may then alias the new epoch.
  logic seen_drop;
  logic failsafe_entry_q;
  logic entry_prev_q;

  assign seen_drop = (any_loss && !failsafe_q) ||
      (loss_i[LOSS_RCC] && !failsafe_entry_q && !entry_prev_q);

  // Reports
  logic postpone_err_q;
  logic failsafe_err_q;
  logic failsafe_stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      postpone_err_q   <= 1'b0;
      failsafe_err_q   <= 1'b0;
      failsafe_stat_q  <= 1'b0;
      failsafe_entry_q <= 1'b0;
      entry_prev_q     <= 1'b0;
    end else begin
      postpone_err_q   <= |postpone_err;
      failsafe_err_q   <= any_loss;
      failsafe_stat_q  <= any_loss || !started_q;
      failsafe_entry_q <= seen_drop || !started_q;
      entry_prev_q     <= failsafe_entry_q;
    end
  end

  always_comb begin
    err_o = '0;
    err_o[ERR_REF_POSTPONE] = postpone_err_q;
    err_o[ERR_FAILSAFE] = failsafe_err_q;
    stat_o = '0;
    stat_o[STAT_FAILSAFE] = failsafe_stat_q;
    stat_o[STAT_EPOCH] = boundary_q;
  end

  always_comb begin
    epoch_o = '0;
    epoch_o.epoch = epoch_q;
    epoch_o.boundary = boundary_q;
    epoch_o.failsafe = failsafe_q;
    epoch_o.failsafe_entry = failsafe_entry_q;
    epoch_o.self_refresh = self_refresh_q;
    epoch_o.power_down = power_down_q;
  end

  logic unused_cfg;
  assign unused_cfg = ^{obs_i.src, obs_i.bg, obs_i.row, cfg_i.fgr, cfg_i.meta_timeout, cfg_i.table_base, cfg_i.quar_base,
                        cfg_i.swizzle};

  // Invariants
  `RHM_ASSERT_KNOWN(ObsValidKnown, obs_valid_i)
  `RHM_ASSERT_KNOWN(LossKnown, loss_i)
  `RHM_ASSERT_KNOWN(EpochKnown, epoch_o)
  `RHM_ASSERT(BoundaryOneCycle, boundary_q |=> !boundary_q)
  `RHM_ASSERT(EpochStepsAtBoundary, $changed(epoch_q) |-> boundary_q)
  `RHM_ASSERT_IMPLY(BoundaryAfterRef, boundary_q, $past(|ref_hit, EPOCH_LATENCY))
  `RHM_ASSERT(LossEntersFailsafe, any_loss |=> failsafe_q)
  `RHM_ASSERT_IMPLY(EntryDropsSeen, failsafe_q && !$past(failsafe_q), failsafe_entry_q)
  `RHM_ASSERT_IMPLY(DropOnlyOnEntryOrCacheLoss, failsafe_entry_q && started_q && $past(started_q),
                    !$past(failsafe_q) || $past(loss_i[LOSS_RCC]))
  `RHM_ASSERT_IMPLY(ColdBootOnlyAfterReset, $fell(failsafe_q) && !$past(boundary_q),
                    $past(reset_only_q))

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    `RHM_ASSERT_IMPLY(ReachedHasCount, reached_q[bank], ref_count_q[bank] != '0)
  end
  `RHM_ASSERT_INIT(IntervalWidth, (1 << INTERVAL_W) > 16)

endmodule
