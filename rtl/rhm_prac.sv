// PRAC alert back-off and RFM injection
//
// A rising alert opens a window in which ACTs stay allowed, then stops ACTs on
// every bank, injects the programmed number of RFMab to each rank and releases
// a rank once that many RFMab of it have been seen. rhm_prac_count keeps the
// rolling per-bank counts that request RFMs at RAAIMT, stop a bank near RAAMMT
// and ask for proactive RFMs. RFMs of every reason and the refresh-row
// injections of rhm_vref leave through one output register, RFMs first, but
// never two RFMs in a row while a refresh-row injection waits.
`include "rhm_assert.svh"

module rhm_prac
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  static_cfg_t                 cfg_i,
    input  prac_cfg_t                   prac_cfg_i,
    input  logic                        alert_i,
    input  logic                        obs_valid_i,
    input  obs_t                        obs_i,
    input  logic                        vref_inj_valid_i,
    output logic                        vref_inj_ready_o,
    input  inj_t                        vref_inj_i,
    output logic                        inj_valid_o,
    input  logic                        inj_ready_i,
    output inj_t                        inj_o,
    output logic        [NUM_BANKS-1:0] act_stop_o,
    output logic        [NUM_BANKS-1:0] prac_hold_o,
    output err_vec_t                    err_o,
    output stat_vec_t                   stat_o
);

  // ACTs of one rank that can still be seen after the one that reaches the
  // stop level: the stop shows three cycles after the ACT is on obs_i, the
  // scheduler may react L_ALLOW cycles late, and ACTs of a rank are at least
  // two cycles apart
  localparam int unsigned STOP_DELAY = 3;
  localparam int unsigned STOP_MARGIN = (STOP_DELAY - 1 + L_ALLOW) / 2;
  localparam int unsigned ALERT_RFM_MAX = 4;
  localparam int unsigned ALERT_RFM_W = $clog2(ALERT_RFM_MAX + 1);
  localparam int unsigned OWN_RFM_W = 4;

  typedef logic [ALERT_RFM_W-1:0] alert_rfm_t;
  typedef logic [OWN_RFM_W-1:0] own_rfm_t;

  typedef enum logic [1:0] {
    ALERT_IDLE,
    ALERT_WINDOW,
    ALERT_STOP
  } alert_state_e;

  typedef enum logic [1:0] {
    WHY_ALERT,
    WHY_FIXED,
    WHY_RAA,
    WHY_PRO
  } reason_e;

  // Modes and levels, registered from the static configuration. The levels
  // pass a second register in rhm_prac_count, which forms their bounds from
  // this one.
  logic enable_q;
  logic alert_on_q;
  logic raa_on_q;
  logic pro_on_q;
  logic fixed_on_q;
  raa_t raaimt_q;
  raa_t excess_q;
  raa_t stop_level_q;
  raa_t pro_level_q;
  alert_rfm_t alert_rfms_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      alert_on_q <= 1'b0;
      raa_on_q <= 1'b0;
      pro_on_q <= 1'b0;
      fixed_on_q <= 1'b0;
      raaimt_q <= '0;
      excess_q <= '0;
      stop_level_q <= '1;
      pro_level_q <= '0;
      alert_rfms_q <= alert_rfm_t'(1);
    end else begin
      enable_q <= cfg_i.enable;
      alert_on_q <= cfg_i.enable && prac_cfg_i.alert_en;
      raa_on_q <= cfg_i.enable && prac_cfg_i.raa_en;
      pro_on_q <= cfg_i.enable && prac_cfg_i.pro_en;
      fixed_on_q <= cfg_i.enable && prac_cfg_i.fixed_en;
      raaimt_q <= prac_cfg_i.raaimt;
      excess_q <= (prac_cfg_i.raammt > prac_cfg_i.raaimt) ?
          prac_cfg_i.raammt - prac_cfg_i.raaimt : '0;
      stop_level_q <= (prac_cfg_i.raammt > raa_t'(STOP_MARGIN)) ?
          prac_cfg_i.raammt - raa_t'(STOP_MARGIN) : raa_t'(1);
      pro_level_q <= prac_cfg_i.pro_level;
      case (prac_cfg_i.rfm_per_alert)
        RFM_PER_ALERT_2: alert_rfms_q <= alert_rfm_t'(2);
        RFM_PER_ALERT_4: alert_rfms_q <= alert_rfm_t'(4);
        default: alert_rfms_q <= alert_rfm_t'(1);
      endcase
    end
  end

  // Alert synchronizer and edge
  logic alert_sync;
  logic alert_prev_q;
  logic alert_rise;

  rhm_sync_2ff u_alert_sync (
      .clk_i,
      .rst_ni,
      .d_i(alert_i),
      .q_o(alert_sync)
  );

  // The previous level counts only while the block watches the alert. An
  // alert that is already high when the block is enabled is taken as a rise,
  // because the device still waits for its back-off.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alert_prev_q <= 1'b0;
    end else begin
      alert_prev_q <= alert_on_q && alert_sync;
    end
  end

  assign alert_rise = alert_on_q && alert_sync && !alert_prev_q;

  // Stuck alert, reported once per high level
  logic [15:0] stuck_count_q;
  logic stuck_q;
  logic stuck_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_count_q <= '0;
      stuck_q <= 1'b0;
      stuck_pulse_q <= 1'b0;
    end else begin
      stuck_pulse_q <= 1'b0;
      if (!alert_on_q || !alert_sync) begin
        stuck_count_q <= '0;
        stuck_q <= 1'b0;
      end else if (!stuck_q) begin
        stuck_count_q <= stuck_count_q + 1'b1;
        if (stuck_count_q == prac_cfg_i.alert_stuck) begin
          stuck_q <= 1'b1;
          stuck_pulse_q <= 1'b1;
        end
      end
    end
  end

  // Back-off. A rise during a back-off is kept and starts the next one.
  alert_state_e alert_state_q;
  logic [7:0] window_q;
  logic alert_pending_q;
  logic [NUM_RANKS-1:0] alert_stop_q;
  logic [NUM_RANKS-1:0] alert_stop_d;
  alert_rfm_t [NUM_RANKS-1:0] owed_q;
  alert_rfm_t [NUM_RANKS-1:0] to_inject_q;
  logic [NUM_RANKS-1:0] rfmab_seen;
  logic [NUM_RANKS-1:0] alert_take;
  logic window_done;

  assign window_done = (alert_state_q == ALERT_WINDOW) && (window_q == prac_cfg_i.alert_window);

  // Both outcomes of an injection in this cycle are formed ahead, because
  // the take follows inj_ready_i, which arrives late from the scheduler
  alert_rfm_t [NUM_RANKS-1:0] owed_next;
  (* keep *)alert_rfm_t [NUM_RANKS-1:0] inject_kept;
  (* keep *)alert_rfm_t [NUM_RANKS-1:0] inject_taken;

  always_comb begin
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
      alert_rfm_t left_taken;
      owed_next[rank] = owed_q[rank];
      if (rfmab_seen[rank] && (owed_q[rank] != '0)) begin
        owed_next[rank] = owed_q[rank] - 1'b1;
      end
      left_taken = to_inject_q[rank] - 1'b1;
      inject_kept[rank] = (to_inject_q[rank] > owed_next[rank]) ? owed_next[rank] : to_inject_q[rank];
      inject_taken[rank] = (left_taken > owed_next[rank]) ? owed_next[rank] : left_taken;
    end
  end

  always_comb begin
    alert_stop_d = alert_stop_q;
    if (!alert_on_q) begin
      alert_stop_d = '0;
    end else if (window_done) begin
      alert_stop_d = '1;
    end else begin
      for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
        if (rfmab_seen[rank] && (owed_q[rank] == alert_rfm_t'(1))) begin
          alert_stop_d[rank] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alert_state_q <= ALERT_IDLE;
      window_q <= '0;
      alert_pending_q <= 1'b0;
      alert_stop_q <= '0;
      owed_q <= '0;
      to_inject_q <= '0;
    end else if (!alert_on_q) begin
      alert_state_q <= ALERT_IDLE;
      window_q <= '0;
      alert_pending_q <= 1'b0;
      alert_stop_q <= '0;
      owed_q <= '0;
      to_inject_q <= '0;
    end else begin
      alert_stop_q <= alert_stop_d;
      case (alert_state_q)
        ALERT_IDLE: begin
          if (alert_rise || alert_pending_q) begin
            alert_state_q   <= ALERT_WINDOW;
            alert_pending_q <= 1'b0;
          end
          window_q <= '0;
        end
        ALERT_WINDOW: begin
          if (alert_rise) alert_pending_q <= 1'b1;
          window_q <= window_q + 1'b1;
          if (window_done) begin
            alert_state_q <= ALERT_STOP;
            owed_q <= {NUM_RANKS{alert_rfms_q}};
            to_inject_q <= {NUM_RANKS{alert_rfms_q}};
          end
        end
        default: begin
          if (alert_rise) alert_pending_q <= 1'b1;
          // An RFMab the scheduler issued itself also counts, so we never
          // inject more than the rank still owes
          for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
            owed_q[rank] <= owed_next[rank];
            to_inject_q[rank] <= alert_take[rank] ? inject_taken[rank] : inject_kept[rank];
          end
          if (alert_stop_d == '0) begin
            alert_state_q <= ALERT_IDLE;
          end
        end
      endcase
    end
  end

  // Fixed interval, one RFMab per rank each time the timer wraps
  logic [15:0] fixed_count_q;
  logic [NUM_RANKS-1:0] fixed_due_q;
  logic [NUM_RANKS-1:0] fixed_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fixed_count_q <= '0;
      fixed_due_q   <= '0;
    end else if (!fixed_on_q) begin
      fixed_count_q <= '0;
      fixed_due_q   <= '0;
    end else begin
      if (fixed_count_q == prac_cfg_i.fixed_interval - 1'b1) begin
        fixed_count_q <= '0;
        fixed_due_q   <= '1;
      end else begin
        fixed_count_q <= fixed_count_q + 1'b1;
        fixed_due_q   <= fixed_due_q & ~fixed_take;
      end
    end
  end

  // Rolling counters
  logic [NUM_BANKS-1:0] stop;
  logic [NUM_RANKS-1:0] raa_req;
  logic [NUM_RANKS-1:0] pro_req;
  logic [NUM_RANKS-1:0] rank_idle;
  logic [NUM_RANKS-1:0] own_rfm_seen;

  rhm_prac_count u_count (
      .clk_i,
      .rst_ni,
      .credit_en_i   (enable_q),
      .raa_en_i      (raa_on_q),
      .pro_en_i      (pro_on_q),
      .raaimt_i      (raaimt_q),
      .excess_i      (excess_q),
      .stop_level_i  (stop_level_q),
      .pro_level_i   (pro_level_q),
      .obs_valid_i,
      .obs_i,
      .hold_rank_i   (alert_stop_d),
      .stop_o        (stop),
      .raa_req_o     (raa_req),
      .pro_req_o     (pro_req),
      .idle_o        (rank_idle),
      .rfmab_seen_o  (rfmab_seen),
      .own_rfm_seen_o(own_rfm_seen)
  );

  assign act_stop_o  = stop;
  assign prac_hold_o = stop;

  // RFMs injected and not yet seen, per rank. A rolling-count or proactive
  // RFM waits until the rank has none, so one request is served once.
  own_rfm_t [NUM_RANKS-1:0] own_rfm_q;
  logic [NUM_RANKS-1:0] rfm_take;

  // The late take only selects between the two counts. They are kept apart,
  // or synthesis folds the take into the adders behind inj_ready_i.
  (* keep *)own_rfm_t [NUM_RANKS-1:0] own_rfm_kept;
  (* keep *)own_rfm_t [NUM_RANKS-1:0] own_rfm_taken;

  always_comb begin
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
      own_rfm_kept[rank]  = own_rfm_q[rank];
      own_rfm_taken[rank] = own_rfm_q[rank];
      if (own_rfm_seen[rank] && (own_rfm_q[rank] != '0)) begin
        own_rfm_kept[rank] = own_rfm_q[rank] - 1'b1;
      end
      if (!own_rfm_seen[rank] && (own_rfm_q[rank] != '1)) begin
        own_rfm_taken[rank] = own_rfm_q[rank] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_rfm_q <= '0;
    end else begin
      for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
        own_rfm_q[rank] <= rfm_take[rank] ? own_rfm_taken[rank] : own_rfm_kept[rank];
      end
    end
  end

  // RFM requests per rank, by priority: alert, fixed interval, rolling count,
  // proactive on an idle rank
  logic [NUM_RANKS-1:0] rank_wants;
  reason_e [NUM_RANKS-1:0] rank_reason;

  always_comb begin
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
      logic quiet;
      quiet = own_rfm_q[rank] == '0;
      rank_wants[rank] = 1'b1;
      if (to_inject_q[rank] != '0) begin
        rank_reason[rank] = WHY_ALERT;
      end else if (fixed_due_q[rank]) begin
        rank_reason[rank] = WHY_FIXED;
      end else if (raa_req[rank] && quiet) begin
        rank_reason[rank] = WHY_RAA;
      end else begin
        rank_reason[rank] = WHY_PRO;
        rank_wants[rank]  = pro_req[rank] && rank_idle[rank] && quiet;
      end
    end
  end

  // Output register. Ranks take turns. An RFM goes ahead of a waiting
  // refresh-row injection unless the last load was an RFM, so a run of RFMs
  // (fixed-interval ones at a short interval, say) cannot hold it for long.
  logic inj_valid_q;
  inj_t inj_q;
  logic load;
  logic rfm_load;
  logic rfm_yields;
  logic rfm_last_q;
  rank_t rfm_rank;
  rank_t turn_q;
  reason_e rfm_reason;

  assign load = !inj_valid_q || inj_ready_i;
  assign rfm_yields = rfm_last_q && vref_inj_valid_i;

  always_comb begin
    rfm_load = 1'b0;
    rfm_rank = turn_q;
    for (int unsigned step = NUM_RANKS; step > 0; step--) begin
      logic [RANK_W:0] candidate;
      candidate = {1'b0, turn_q} + (RANK_W + 1)'(step - 1);
      if (candidate >= (RANK_W + 1)'(NUM_RANKS)) begin
        candidate = candidate - (RANK_W + 1)'(NUM_RANKS);
      end
      if (rank_wants[candidate[RANK_W-1:0]]) begin
        rfm_load = load && !rfm_yields;
        rfm_rank = candidate[RANK_W-1:0];
      end
    end
    rfm_reason = rank_reason[rfm_rank];

    rfm_take   = '0;
    alert_take = '0;
    fixed_take = '0;
    if (rfm_load) begin
      rfm_take[rfm_rank]   = 1'b1;
      alert_take[rfm_rank] = rfm_reason == WHY_ALERT;
      fixed_take[rfm_rank] = rfm_reason == WHY_FIXED;
    end
  end

  assign vref_inj_ready_o = load && !rfm_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_valid_q <= 1'b0;
      turn_q <= '0;
      rfm_last_q <= 1'b0;
    end else if (load) begin
      inj_valid_q <= rfm_load || vref_inj_valid_i;
      if (rfm_load || vref_inj_valid_i) begin
        rfm_last_q <= rfm_load;
      end
      if (rfm_load) begin
        turn_q <= (rfm_rank == rank_t'(NUM_RANKS - 1)) ? '0 : rfm_rank + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      if (rfm_load) begin
        inj_q <= '{kind: INJ_RFMAB, rank: rfm_rank, bg: '0, ba: '0, row: '0};
      end else begin
        inj_q <= vref_inj_i;
      end
    end
  end

  assign inj_valid_o = inj_valid_q;
  assign inj_o = inj_q;

  // Errors and statistics
  stat_vec_t stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q <= '0;
      stat_q[STAT_ALERT] <= alert_rise;
      stat_q[STAT_RFM_ALERT] <= rfm_load && (rfm_reason == WHY_ALERT);
      stat_q[STAT_RFM_FIXED] <= rfm_load && (rfm_reason == WHY_FIXED);
      stat_q[STAT_RFM_RAA] <= rfm_load && (rfm_reason == WHY_RAA);
      stat_q[STAT_RFM_PRO] <= rfm_load && (rfm_reason == WHY_PRO);
    end
  end

  always_comb begin
    err_o = '0;
    err_o[ERR_ALERT_STUCK] = stuck_pulse_q;
  end

  assign stat_o = stat_q;

  // Only the enable of the static configuration is used
  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

  // Assertions
  `RHM_ASSERT_HANDSHAKE(inj_hs, inj_valid_o, inj_ready_i, inj_o)
  `RHM_ASSERT_HANDSHAKE(vref_hs, vref_inj_valid_i, vref_inj_ready_o, vref_inj_i)
  `RHM_ASSERT_KNOWN(InjValidKnown, inj_valid_o)
  `RHM_ASSERT_KNOWN(StopKnown, act_stop_o)
  `RHM_ASSERT(StopOffWithoutModes, !(alert_on_q || raa_on_q) |=> (act_stop_o == '0))
  `RHM_ASSERT(NoRfmWithoutModes, !(alert_on_q || raa_on_q || pro_on_q || fixed_on_q) |-> !rfm_load)
  `RHM_ASSERT_IMPLY(RfmOnlyInStop, alert_take != '0, alert_state_q == ALERT_STOP)
  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank_check
    `RHM_ASSERT(OwnRfmBounded, own_rfm_q[rank] != '1)
    `RHM_ASSERT_IMPLY(InjectNoMoreThanOwed, alert_stop_q[rank], to_inject_q[rank] <= owed_q[rank])
  end

  // At most one RFM is loaded while a refresh-row injection waits
  logic rfm_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rfm_ahead_q <= 1'b0;
    end else if (!vref_inj_valid_i || vref_inj_ready_o) begin
      rfm_ahead_q <= 1'b0;
    end else if (rfm_load) begin
      rfm_ahead_q <= 1'b1;
    end
  end

  `RHM_ASSERT(OneRfmAhead, rfm_ahead_q && vref_inj_valid_i |-> !rfm_load)
  `RHM_ASSERT_INIT(StopMarginFits, STOP_MARGIN < RAAMMT_DEFAULT)

endmodule
