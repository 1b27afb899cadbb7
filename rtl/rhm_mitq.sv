// Mitigation queue, dispatch and ACT throttle
//
// Count events enter one per cycle, are reduced when they were counted before
// a decrement still in flight, and update their bank's slots in one shared
// pipeline (rhm_mitq_slots, rhm_mitq_update), which also recomputes that
// bank's registered summary (rhm_mitq_summary). A registered two-level
// round-robin tree over the summaries dispatches due rows first and then
// proactive ones after a REF, one job in flight per bank. Each dispatch sends
// the job, a decrement to the tracker and a log entry.
`include "rhm_assert.svh"

module rhm_mitq
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_mitq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Observed commands
    input logic obs_valid_i,
    input obs_t obs_i,

    // Epoch and thresholds
    input epoch_info_t epoch_i,
    input thr_t        thr_i,

    // Count events
    input  logic     [NUM_CNT_SRC-1:0] cnt_valid_i,
    output logic     [NUM_CNT_SRC-1:0] cnt_ready_o,
    input  cnt_evt_t [NUM_CNT_SRC-1:0] cnt_i,

    // Decrements
    output logic dec_rcc_valid_o,
    input  logic dec_rcc_ready_i,
    output dec_t dec_rcc_o,
    output logic dec_gct_valid_o,
    input  logic dec_gct_ready_i,
    output dec_t dec_gct_o,

    // Victim refresh jobs
    output logic     vref_job_valid_o,
    input  logic     vref_job_ready_i,
    output mit_job_t vref_job_o,
    input  logic     vref_done_valid_i,
    input  job_id_t  vref_done_id_i,

    // Quarantine jobs
    output logic     quar_job_valid_o,
    input  logic     quar_job_ready_i,
    input  logic     quar_job_take_i,
    output mit_job_t quar_job_o,
    input  logic     quar_done_valid_i,
    input  job_id_t  quar_done_id_i,

    // Throttle inputs and output
    input  unres_t [NUM_BANKS-1:0] unres_gct_i,
    input  unres_t [NUM_BANKS-1:0] unres_rcc_i,
    input  logic   [NUM_RANKS-1:0] fifo_hold_i,
    input  logic   [NUM_BANKS-1:0] prac_hold_i,
    output logic   [NUM_BANKS-1:0] act_allow_o,

    // Due table-row query
    input  logic      due_query_valid_i,
    input  row_addr_t due_query_i,
    output logic      due_hit_o,

    // Event log and reports
    output logic      log_valid_o,
    output log_evt_t  log_o,
    output loss_vec_t loss_o,
    output err_vec_t  err_o,
    output stat_vec_t stat_o
);

  localparam int unsigned GROUP_BANKS = NUM_BANKS < 8 ? NUM_BANKS : 8;
  localparam int unsigned GROUPS = NUM_BANKS / GROUP_BANKS;
  localparam int unsigned MEMBER_W = clog2_min1(GROUP_BANKS);
  localparam int unsigned GROUP_SEL_W = clog2_min1(GROUPS);
  localparam int unsigned SRC_W = clog2_min1(NUM_CNT_SRC);
  localparam int unsigned BANK_INDEX_W = clog2_min1(NUM_BANKS);

  typedef logic [BANK_INDEX_W-1:0] bank_index_t;
  typedef logic [GROUP_SEL_W-1:0] group_t;
  typedef logic [SRC_W-1:0] src_t;

  typedef struct packed {
    logic   valid;
    logic   proactive;
    bank_t  bank;
    row_t   row;
    count_t count;
    epoch_t epoch;
    logic   table_row;
  } job_entry_t;

  // Thresholds. The proactive limit and the throttle limit are registered off
  // the input, so they follow a boundary one cycle late: proactive dispatch
  // waits out that cycle and every bank holds in it.
  count_t threshold_prev_q;
  count_t n_pro_q;
  limit_t limit;
  limit_t limit_q;
  logic boundary_q;
  epoch_t epoch_q;
  logic [3:0] blast_acts;

  assign blast_acts = thr_i.blast2 ? 4'd4 : 4'd2;
  assign limit = $signed(
      {3'b000, thr_i.slack}
  ) + LIMIT_W'(1) - LIMIT_W'(WINDOW_ACTS) - $signed(
      {7'b0, blast_acts}
  ) - LIMIT_W'(MIGRATION_ACTS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_prev_q <= '0;
    end else if (epoch_i.boundary) begin
      threshold_prev_q <= thr_i.t_h;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      n_pro_q    <= '0;
      boundary_q <= 1'b0;
      epoch_q    <= '0;
      limit_q    <= '0;
    end else begin
      n_pro_q    <= (thr_i.n_pro > count_t'(thr_i.slack)) ? thr_i.n_pro : count_t'(thr_i.slack);
      boundary_q <= epoch_i.boundary;
      epoch_q    <= epoch_i.epoch;
      limit_q    <= limit;
    end
  end

  // No input is taken while in reset
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  // Intake: round robin over the count sources
  logic [NUM_CNT_SRC-1:0] grant;
  logic intake_any;
  src_t intake_src;
  src_t src_pointer_q;
  logic stage0_valid_q;
  stage_evt_t stage0_q;
  logic stage0_free;
  logic stage1_free;
  stage_evt_t intake;
  cnt_evt_t picked;

  always_comb begin
    intake_any = 1'b0;
    intake_src = '0;
    for (int step = NUM_CNT_SRC - 1; step >= 0; step--) begin
      if (cnt_valid_i[(32'(src_pointer_q)+step)%NUM_CNT_SRC]) begin
        intake_any = 1'b1;
        intake_src = src_t'((32'(src_pointer_q) + step) % NUM_CNT_SRC);
      end
    end
    grant = '0;
    grant[intake_src] = intake_any && stage0_free && out_of_reset_q;
  end

  assign cnt_ready_o = grant;
  assign picked = cnt_i[intake_src];

  // Threshold of every source, ahead of the arbiter. The epoch is compared
  // with the registered one, which differs from the input only in a boundary
  // cycle: then an event of the epoch just ended still takes the threshold on
  // thr_i, which changes in the next cycle.
  count_t [NUM_CNT_SRC-1:0] src_threshold;
  epoch_t epoch_next;

  assign epoch_next = epoch_q + epoch_t'(1);

  always_comb begin
    for (int src = 0; src < NUM_CNT_SRC; src++) begin
      src_threshold[src] = (cnt_i[src].epoch == epoch_q || cnt_i[src].epoch == epoch_next) ?
          thr_i.t_h : threshold_prev_q;
    end
  end

  always_comb begin
    intake.bank = picked.bank;
    intake.row = picked.row;
    intake.count = picked.count;
    intake.epoch = picked.epoch;
    intake.table_row = picked.table_row;
    intake.threshold = src_threshold[intake_src];
    intake.floor = '0;
  end

  // Start value of the event in the first register
  acc_t stage0_floor;

  always_comb begin
    stage0_floor = '0;
    if (stage0_q.count >= stage0_q.threshold) begin
      stage0_floor = acc_t'(stage0_q.count - stage0_q.threshold) + acc_t'(1);
    end
  end

  // Reduction against jobs in flight. Every job's difference is formed beside
  // its compare, and at most one job matches, so the result is an OR.
  job_entry_t [JOB_SLOTS-1:0] job_q;
  stage_evt_t reduced;
  logic reduced_drop;
  logic [JOB_SLOTS-1:0] job_hit;
  logic [JOB_SLOTS-1:0][COUNT_W:0] job_left;

  always_comb begin
    reduced = stage0_q;
    reduced.floor = stage0_floor;
    reduced.count = '0;
    reduced_drop = 1'b0;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      job_hit[slot] = job_q[slot].valid && job_q[slot].bank == stage0_q.bank &&
          job_q[slot].row == stage0_q.row && job_q[slot].epoch == stage0_q.epoch;
      job_left[slot] = {1'b0, stage0_q.count} - {1'b0, job_q[slot].count};
      if (job_hit[slot]) begin
        reduced.count = reduced.count | job_left[slot][COUNT_W-1:0];
        reduced_drop  = reduced_drop | job_left[slot][COUNT_W];
      end
    end
    if (job_hit == '0) begin
      reduced.count = stage0_q.count;
    end
  end

  // Update pipeline. The operation register holds one bank: the event from
  // the first register, or the removal of the slot dispatched two cycles
  // earlier when no event of that bank has removed it. The RAM word of the
  // next operation's bank is read one cycle ahead.
  logic op_valid_q;
  logic op_event_q;
  stage_evt_t op_q;
  logic [NUM_BANKS-1:0] op_hot_q;
  logic remove_valid_q;
  logic remove_issued_q;
  removal_t remove_q;
  logic op_remove;
  logic op_stall;
  logic op_commit;
  logic op_hold;
  logic insert_removal;
  logic read_any;
  bank_t read_bank;
  slot_entry_t [CAPACITY-1:0] bank_slot;
  slot_entry_t [CAPACITY-1:0] bank_slot_next;
  logic [NUM_BANKS-1:0][CAPACITY-1:0] slot_due;
  logic query_slot_hit;

  assign op_remove = remove_valid_q && remove_q.bank == op_q.bank;
  assign op_commit = op_valid_q && !op_stall;
  assign op_hold = op_valid_q && op_stall;
  assign insert_removal = !op_hold && remove_valid_q && !remove_issued_q &&
      !(op_commit && op_remove);
  assign stage1_free = !op_hold && !insert_removal;
  assign stage0_free = !stage0_valid_q || stage1_free;

  always_comb begin
    read_any  = 1'b0;
    read_bank = stage0_q.bank;
    if (op_hold) begin
      read_any  = 1'b1;
      read_bank = op_q.bank;
    end else if (insert_removal) begin
      read_any  = 1'b1;
      read_bank = remove_q.bank;
    end else if (stage0_valid_q && !reduced_drop) begin
      read_any = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_pointer_q  <= '0;
      stage0_valid_q <= 1'b0;
      stage0_q       <= '0;
      op_valid_q     <= 1'b0;
      op_event_q     <= 1'b0;
      op_q           <= '0;
      op_hot_q       <= '0;
    end else begin
      if (|grant) begin
        src_pointer_q <= src_t'((32'(intake_src) + 1) % NUM_CNT_SRC);
      end
      if (stage0_free) begin
        stage0_valid_q <= |grant;
        stage0_q       <= intake;
      end
      if (!op_hold) begin
        op_valid_q <= read_any;
        op_event_q <= !insert_removal;
        op_q       <= reduced;
        if (insert_removal) begin
          op_q.bank <= remove_q.bank;
        end
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          op_hot_q[bank] <= read_bank == bank_t'(bank);
        end
      end
    end
  end

  rhm_mitq_slots u_slots (
      .clk_i,
      .rst_ni,
      .read_i      (read_any),
      .read_bank_i (read_bank),
      .op_valid_i  (op_valid_q),
      .op_bank_i   (op_q.bank),
      .op_hot_i    (op_valid_q ? op_hot_q : '0),
      .slot_o      (bank_slot),
      .write_i     (op_commit),
      .slot_i      (bank_slot_next),
      .boundary_i  (boundary_q),
      .slot_due_o  (slot_due),
      .query_bank_i(bank_of(due_query_i.rank, due_query_i.bg, due_query_i.ba)),
      .query_row_i (due_query_i.row),
      .query_hit_o (query_slot_hit)
  );

  rhm_mitq_update u_update (
      .clk_i,
      .rst_ni,
      .slot_i         (bank_slot),
      .slot_o         (bank_slot_next),
      .evt_valid_i    (op_valid_q && op_event_q),
      .evt_row_i      (op_q.row),
      .evt_count_i    (op_q.count),
      .evt_epoch_i    (op_q.epoch),
      .evt_table_i    (op_q.table_row),
      .evt_threshold_i(op_q.threshold),
      .evt_floor_i    (op_q.floor),
      .evt_stall_o    (op_stall),
      .remove_valid_i (op_valid_q && op_remove),
      .remove_i       (remove_q),
      .boundary_i     (boundary_q),
      .epoch_i        (epoch_q)
  );

  summary_t [NUM_BANKS-1:0] summary;
  logic [NUM_BANKS-1:0] summary_busy;

  rhm_mitq_summary u_summary (
      .clk_i,
      .rst_ni,
      .write_i   (op_commit),
      .bank_i    (op_q.bank),
      .hot_i     (op_hot_q),
      .slot_i    (bank_slot_next),
      .boundary_i(boundary_q),
      .summary_o (summary),
      .busy_o    (summary_busy)
  );

  // A bank's summary is stale while the bank is being updated or recomputed
  logic [NUM_BANKS-1:0] stale;

  assign stale = (op_valid_q ? op_hot_q : '0) | summary_busy;

  // Throttle of every bank
  logic [NUM_BANKS-1:0] stage1_at;
  logic [NUM_BANKS-1:0] pipe_busy;
  logic [NUM_BANKS-1:0] start_bank_q;
  logic dispatch_q;
  jobs_t [NUM_BANKS-1:0] jobs_q;
  logic [NUM_BANKS-1:0] pending;
  logic [NUM_BANKS-1:0] allow;
  logic [NUM_BANKS-1:0] refresh_hit;
  bank_t obs_bank;

  assign obs_bank  = bank_of(obs_i.rank, obs_i.bg, obs_i.ba);
  assign stage1_at = (op_valid_q && op_event_q) ? op_hot_q : '0;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pipe_busy[bank] = (stage0_valid_q && stage0_q.bank == bank_t'(bank)) || stage1_at[bank];
      for (int src = 0; src < NUM_CNT_SRC; src++) begin
        pipe_busy[bank] = pipe_busy[bank] || (cnt_valid_i[src] && cnt_i[src].bank == bank_t'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    localparam bank_addr_t ADDR = bank_addr_t'(bank);
    logic obs_act;

    assign obs_act = obs_valid_i && obs_i.cmd == CMD_ACT && obs_bank == bank_t'(bank);
    assign refresh_hit[bank] = obs_valid_i && obs_i.rank == ADDR.rank &&
        (obs_i.cmd == CMD_REFAB || (obs_i.cmd == CMD_REFSB && obs_i.ba == ADDR.ba));

    rhm_mitq_throttle u_throttle (
        .clk_i,
        .rst_ni,
        .obs_act_i     (obs_act),
        .obs_seed_i    (obs_act && obs_i.src != SRC_INJECT),
        .unres_i       ({1'b0, unres_gct_i[bank]} + {1'b0, unres_rcc_i[bank]}),
        .evt_valid_i   (stage1_at[bank]),
        .evt_floor_i   (op_q.floor),
        .stage0_floor_i((stage0_valid_q && stage0_q.bank == bank_t'(bank)) ? stage0_floor : '0),
        .stage1_floor_i(stage1_at[bank] ? op_q.floor : '0),
        .pipe_busy_i   (pipe_busy[bank]),
        .due_slot_i    (slot_due[bank] != '0),
        .jobs_busy_i   (jobs_q[bank] != '0),
        .start_i       (dispatch_q && start_bank_q[bank]),
        .limit_i       (limit_q),
        .seed_limit_i  (4'(SEED_LIMIT)),
        .hold_i        (fifo_hold_i[ADDR.rank] || prac_hold_i[bank] || boundary_q),
        .failsafe_i    (epoch_i.failsafe),
        .act_allow_o   (allow[bank]),
        .pending_o     (pending[bank])
    );
  end

  assign act_allow_o = allow;

  // Eligibility: a due summary, or the top slot after a REF
  logic [NUM_BANKS-1:0] pro_request_q;
  logic [NUM_BANKS-1:0][2:0] pro_age_q;
  logic [NUM_BANKS-1:0] eligible_due;
  logic [NUM_BANKS-1:0] eligible_pro;
  logic [NUM_BANKS-1:0] bank_free;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_free[bank] = jobs_q[bank] < jobs_t'(JOBS_PER_BANK) && !stale[bank];
      eligible_due[bank] = summary[bank].valid && summary[bank].due && bank_free[bank];
      eligible_pro[bank] = summary[bank].valid && !summary[bank].due && pro_request_q[bank] &&
          summary[bank].count >= n_pro_q && bank_free[bank] && !boundary_q;
    end
  end

  // First tree level: one candidate per group of banks, round robin over the
  // due banks if there are any
  logic [GROUPS-1:0] group_valid_q;
  summary_t [GROUPS-1:0] group_q;
  logic [GROUPS-1:0][MEMBER_W-1:0] group_member_q;
  logic [GROUPS-1:0][MEMBER_W-1:0] group_pointer_q;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [GROUP_BANKS-1:0] due_banks;
    logic [GROUP_BANKS-1:0] pro_banks;
    logic [GROUP_BANKS-1:0] candidates;
    logic member_any;
    logic [MEMBER_W-1:0] member_index;

    assign due_banks  = eligible_due[group*GROUP_BANKS+:GROUP_BANKS];
    assign pro_banks  = eligible_pro[group*GROUP_BANKS+:GROUP_BANKS];
    assign candidates = (due_banks != '0) ? due_banks : pro_banks;

    always_comb begin
      member_any   = 1'b0;
      member_index = '0;
      for (int step = GROUP_BANKS - 1; step >= 0; step--) begin
        logic [MEMBER_W-1:0] member;
        member = MEMBER_W'((32'(group_pointer_q[group]) + step) % GROUP_BANKS);
        if (candidates[member]) begin
          member_any   = 1'b1;
          member_index = member;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_valid_q[group]  <= 1'b0;
        group_q[group]        <= '0;
        group_member_q[group] <= '0;
      end else begin
        group_valid_q[group]  <= member_any;
        group_q[group]        <= summary[group*GROUP_BANKS+32'(member_index)];
        group_member_q[group] <= member_index;
      end
    end
  end

  // Second tree level. Each group's candidate is checked against its bank's
  // current summary before the round robin, so that the checks run in parallel.
  logic [GROUPS-1:0] group_live;
  logic [GROUPS-1:0] group_due;
  bank_t [GROUPS-1:0] group_bank;
  summary_t [GROUPS-1:0] group_summary;

  for (genvar group = 0; group < GROUPS; group++) begin : g_live
    bank_index_t member;

    assign member = bank_index_t'(group * GROUP_BANKS) + bank_index_t'(group_member_q[group]);
    assign group_bank[group] = bank_t'(member);
    assign group_summary[group] = summary[member];
    assign group_live[group] = group_valid_q[group] && summary[member].valid &&
        summary[member].slot == group_q[group].slot && summary[member].row == group_q[group].row &&
        summary[member].due == group_q[group].due && bank_free[member] &&
        (group_q[group].due || pro_request_q[member]);
    assign group_due[group] = group_live[group] && group_q[group].due;
  end

  group_t global_pointer_q;
  logic pick_any;
  logic pick_is_due;
  group_t pick_group;
  bank_t pick_bank;
  summary_t pick;
  logic id_free_any;
  job_id_t id_free;
  logic vref_free;
  logic quar_free;
  logic dec_free;
  logic to_quar;
  logic dispatch;

  logic vref_valid_q;
  mit_job_t vref_q;
  logic quar_valid_q;
  mit_job_t quar_q;
  logic dec_rcc_valid_q;
  dec_t dec_rcc_q;
  logic dec_gct_valid_q;
  dec_t dec_gct_q;

  always_comb begin
    pick_any    = 1'b0;
    pick_is_due = 1'b0;
    pick_group  = '0;
    for (int step = GROUPS - 1; step >= 0; step--) begin
      group_t member;
      member = group_t'((32'(global_pointer_q) + step) % GROUPS);
      if (group_live[member]) begin
        pick_any   = 1'b1;
        pick_group = member;
      end
    end
    // A due candidate anywhere wins over a proactive one
    for (int step = GROUPS - 1; step >= 0; step--) begin
      group_t member;
      member = group_t'((32'(global_pointer_q) + step) % GROUPS);
      if (group_due[member]) begin
        pick_group  = member;
        pick_is_due = 1'b1;
      end
    end
    pick = group_summary[pick_group];
    pick_bank = group_bank[pick_group];

    id_free_any = 1'b0;
    id_free = '0;
    for (int slot = JOB_SLOTS - 1; slot >= 0; slot--) begin
      if (!job_q[slot].valid) begin
        id_free_any = 1'b1;
        id_free = job_id_t'(slot);
      end
    end

    vref_free = !vref_valid_q || vref_job_ready_i;
    quar_free = !quar_valid_q || quar_job_ready_i;
    dec_free = pick.table_row ? (!dec_gct_valid_q || dec_gct_ready_i) :
                                (!dec_rcc_valid_q || dec_rcc_ready_i);
    to_quar = quar_job_ready_i && quar_job_take_i && pick.due && !pick.table_row &&
        !epoch_i.failsafe;

    // One removal is pending at a time
    dispatch = pick_any && !remove_valid_q && id_free_any && dec_free &&
        (to_quar ? quar_free : vref_free);
  end

  // Dispatch registers
  mit_job_t job;

  always_comb begin
    job.id = id_free;
    job.bank = pick_bank;
    job.row = pick.row;
    job.count = pick.count;
    job.epoch = pick.epoch;
    job.kind = to_quar ? MIT_QUAR : MIT_VREF;
    job.proactive = !pick.due;
    job.table_row = pick.table_row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_pointer_q <= '0;
      group_pointer_q  <= '0;
      vref_valid_q     <= 1'b0;
      vref_q           <= '0;
      quar_valid_q     <= 1'b0;
      quar_q           <= '0;
      dec_rcc_valid_q  <= 1'b0;
      dec_rcc_q        <= '0;
      dec_gct_valid_q  <= 1'b0;
      dec_gct_q        <= '0;
      remove_valid_q   <= 1'b0;
      remove_issued_q  <= 1'b0;
      remove_q         <= '0;
      dispatch_q       <= 1'b0;
      start_bank_q     <= '0;
    end else begin
      if (vref_job_ready_i) begin
        vref_valid_q <= 1'b0;
      end
      if (quar_job_ready_i) begin
        quar_valid_q <= 1'b0;
      end
      if (dec_rcc_ready_i) begin
        dec_rcc_valid_q <= 1'b0;
      end
      if (dec_gct_ready_i) begin
        dec_gct_valid_q <= 1'b0;
      end
      if (insert_removal) begin
        remove_issued_q <= 1'b1;
      end
      if (op_commit && op_remove) begin
        remove_valid_q <= 1'b0;
      end

      // The dispatched bank reaches the per-bank state one cycle later, from
      // a decoded register, to keep the round robin off those paths
      dispatch_q <= dispatch;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        start_bank_q[bank] <= pick_bank == bank_t'(bank);
      end

      if (dispatch) begin
        global_pointer_q <= group_t'((32'(pick_group) + 1) % GROUPS);
        group_pointer_q[pick_group] <= MEMBER_W'((32'(pick_bank) % GROUP_BANKS + 1) % GROUP_BANKS);
        if (to_quar) begin
          quar_valid_q <= 1'b1;
          quar_q       <= job;
        end else begin
          vref_valid_q <= 1'b1;
          vref_q       <= job;
        end
        if (job.table_row) begin
          dec_gct_valid_q <= 1'b1;
          dec_gct_q       <= '{bank: job.bank, row: job.row, amount: job.count, epoch: job.epoch};
        end else begin
          dec_rcc_valid_q <= 1'b1;
          dec_rcc_q       <= '{bank: job.bank, row: job.row, amount: job.count, epoch: job.epoch};
        end
        remove_valid_q  <= 1'b1;
        remove_issued_q <= 1'b0;
        remove_q        <= '{
            bank: job.bank,
            slot: pick.slot,
            row: job.row,
            count: job.count,
            epoch: job.epoch
        };
      end
    end
  end

  assign vref_job_valid_o = vref_valid_q;
  assign vref_job_o = vref_q;
  assign quar_job_valid_o = quar_valid_q;
  assign quar_job_o = quar_q;
  assign dec_rcc_valid_o = dec_rcc_valid_q;
  assign dec_rcc_o = dec_rcc_q;
  assign dec_gct_valid_o = dec_gct_valid_q;
  assign dec_gct_o = dec_gct_q;

  // Jobs in flight and retirement. Retirements are registered on arrival and
  // applied one cycle later, which keeps a job pending for that cycle. A
  // dispatch counts against its bank from the next cycle, in which no other
  // dispatch can be made.
  job_entry_t [JOB_SLOTS-1:0] job_d;
  jobs_t [NUM_BANKS-1:0] jobs_d;
  logic vref_done_valid_q;
  job_id_t vref_done_id_q;
  bank_t vref_done_bank_q;
  logic quar_done_valid_q;
  job_id_t quar_done_id_q;
  bank_t quar_done_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vref_done_valid_q <= 1'b0;
      vref_done_id_q    <= '0;
      vref_done_bank_q  <= '0;
      quar_done_valid_q <= 1'b0;
      quar_done_id_q    <= '0;
      quar_done_bank_q  <= '0;
    end else begin
      vref_done_valid_q <= vref_done_valid_i && job_q[vref_done_id_i].valid;
      vref_done_id_q    <= vref_done_id_i;
      vref_done_bank_q  <= job_q[vref_done_id_i].bank;
      quar_done_valid_q <= quar_done_valid_i && job_q[quar_done_id_i].valid;
      quar_done_id_q    <= quar_done_id_i;
      quar_done_bank_q  <= job_q[quar_done_id_i].bank;
    end
  end

  always_comb begin
    job_d = job_q;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      jobs_d[bank] = jobs_q[bank] -
          jobs_t'(vref_done_valid_q && vref_done_bank_q == bank_t'(bank)) -
          jobs_t'(quar_done_valid_q && quar_done_bank_q == bank_t'(bank)) +
          jobs_t'(dispatch_q && start_bank_q[bank]);
    end

    if (vref_done_valid_q) begin
      job_d[vref_done_id_q].valid = 1'b0;
    end
    if (quar_done_valid_q) begin
      job_d[quar_done_id_q].valid = 1'b0;
    end

    if (dispatch) begin
      job_d[id_free] = '{
          valid: 1'b1,
          proactive: job.proactive,
          bank: job.bank,
          row: job.row,
          count: job.count,
          epoch: job.epoch,
          table_row: job.table_row
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q  <= '0;
      jobs_q <= '0;
    end else begin
      job_q  <= job_d;
      jobs_q <= jobs_d;
    end
  end

  // Proactive requests: set by a REF, cleared by a dispatch or when the top
  // slot is below the limit once the summary reflects the state after the REF
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pro_request_q <= '0;
      pro_age_q     <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (refresh_hit[bank]) begin
          pro_request_q[bank] <= 1'b1;
          pro_age_q[bank]     <= '0;
        end else if (dispatch_q && start_bank_q[bank]) begin
          pro_request_q[bank] <= 1'b0;
        end else if (pro_request_q[bank]) begin
          if (pro_age_q[bank] != 3'd7) begin
            pro_age_q[bank] <= pro_age_q[bank] + 3'd1;
          end
          if (pro_age_q[bank] >= 3'd4 && bank_free[bank] && !eligible_pro[bank] && !boundary_q &&
              !remove_valid_q && !(summary[bank].valid && summary[bank].due)) begin
            pro_request_q[bank] <= 1'b0;
          end
        end
      end
    end
  end

  // Due query: slots of the bank, jobs in flight, due events in the two registers
  logic due_hit_d, due_hit_q;
  bank_t query_bank;

  assign query_bank = bank_of(due_query_i.rank, due_query_i.bg, due_query_i.ba);

  always_comb begin
    due_hit_d = query_slot_hit;
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      due_hit_d = due_hit_d || (job_q[slot].valid && job_q[slot].bank == query_bank &&
          job_q[slot].row == due_query_i.row);
    end
    due_hit_d = due_hit_d || (stage0_valid_q && stage0_floor != '0 &&
        stage0_q.bank == query_bank && stage0_q.row == due_query_i.row);
    due_hit_d = due_hit_d || (stage1_at != '0 && op_q.floor != '0 &&
        op_q.bank == query_bank && op_q.row == due_query_i.row);
    due_hit_d = due_hit_d && due_query_valid_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_hit_q <= 1'b0;
    end else begin
      due_hit_q <= due_hit_d;
    end
  end

  assign due_hit_o = due_hit_q;

  // Log and statistics
  logic log_valid_q;
  log_evt_t log_q;
  stat_vec_t stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
      stat_q      <= '0;
    end else begin
      log_valid_q <= dispatch;
      if (dispatch) begin
        log_q.kind  <= to_quar ? LOG_MIT_QUAR : (job.proactive ? LOG_MIT_PRO : LOG_MIT_VREF);
        log_q.bank  <= job.bank;
        log_q.row   <= job.row;
        log_q.count <= job.count;
      end
      stat_q                <= '0;
      stat_q[STAT_MIT_VREF] <= dispatch && !to_quar && !job.proactive;
      stat_q[STAT_MIT_PRO]  <= dispatch && job.proactive;
      stat_q[STAT_MIT_QUAR] <= dispatch && to_quar;
      stat_q[STAT_THROTTLE] <= !(&allow);
    end
  end

  assign log_valid_o = log_valid_q;
  assign log_o = log_q;
  assign stat_o = stat_q;
  assign err_o = '0;
  assign loss_o = '0;

  // Fields carried for the checks, or read only in part
  logic unused_fields;
  assign unused_fields = ^{obs_i, epoch_i, thr_i, pick, pending, pro_age_q};

  // Invariants
  `RHM_ASSERT_HANDSHAKE(vref_job_hs, vref_job_valid_o, vref_job_ready_i, vref_job_o)
  `RHM_ASSERT_HANDSHAKE(quar_job_hs, quar_job_valid_o, quar_job_ready_i, quar_job_o)
  `RHM_ASSERT_HANDSHAKE(dec_rcc_hs, dec_rcc_valid_o, dec_rcc_ready_i, dec_rcc_o)
  `RHM_ASSERT_HANDSHAKE(dec_gct_hs, dec_gct_valid_o, dec_gct_ready_i, dec_gct_o)
  `RHM_ASSERT_KNOWN(act_allow_known, act_allow_o)
  `RHM_ASSERT_KNOWN(vref_valid_known, vref_job_valid_o)
  `RHM_ASSERT_KNOWN(cnt_ready_known, cnt_ready_o)
  `RHM_ASSERT_IMPLY(vref_done_known_id, vref_done_valid_i, job_q[vref_done_id_i].valid)
  `RHM_ASSERT_IMPLY(quar_done_known_id, quar_done_valid_i, job_q[quar_done_id_i].valid)
  `RHM_ASSERT_IMPLY(dispatch_id_unused, dispatch, !job_q[id_free].valid)
  `RHM_ASSERT_IMPLY(dispatch_bank_free, dispatch,
                    jobs_q[bank_index_t'(job.bank)] < jobs_t'(JOBS_PER_BANK))
  `RHM_ASSERT_IMPLY(dispatch_due_first, dispatch && job.proactive, !pick_is_due)
  `RHM_ASSERT_IMPLY(start_bank_decoded, dispatch_q, $onehot(start_bank_q))
  `RHM_ASSERT_IMPLY(op_bank_decoded, op_valid_q, op_hot_q == NUM_BANKS'(1) << op_q.bank)
  `RHM_ASSERT_INIT(capacity_covers_queue, CAPACITY >= QUEUE_ENTRIES)
  `RHM_ASSERT_INIT(overflow_sized, OVERFLOW_ENTRIES == CAPACITY - QUEUE_ENTRIES)

  // The update compares epochs with the registered number and frees every
  // slot that is not due at a boundary, which needs the new epoch to be absent
  `RHM_ASSERT_IMPLY(epoch_steps_by_one, epoch_i.boundary && out_of_reset_q,
                    epoch_i.epoch == epoch_next)
  `RHM_ASSERT_IMPLY(epoch_stable, !epoch_i.boundary && out_of_reset_q, epoch_i.epoch == epoch_q)
  `RHM_ASSERT_IMPLY(stage0_no_new_epoch, epoch_i.boundary && stage0_valid_q,
                    stage0_q.epoch != epoch_i.epoch)
  `RHM_ASSERT_IMPLY(stage1_no_new_epoch, epoch_i.boundary && stage1_at != '0,
                    op_q.epoch != epoch_i.epoch)
  `RHM_ASSERT_IMPLY(bank_no_new_epoch, boundary_q && stage1_at != '0, op_q.epoch != epoch_q)

  for (genvar src = 0; src < NUM_CNT_SRC; src++) begin : g_cnt_check
    `RHM_ASSERT_HANDSHAKE(cnt_hs, cnt_valid_i[src], cnt_ready_o[src], cnt_i[src])
  end

  // No two jobs describe the same dispatched row
  for (genvar slot = 0; slot < JOB_SLOTS; slot++) begin : g_unique
    for (genvar other = slot + 1; other < JOB_SLOTS; other++) begin : g_pair
      `RHM_ASSERT(distinct_jobs,
                  !(job_q[slot].valid && job_q[other].valid &&
                                   job_q[slot].bank == job_q[other].bank &&
                                   job_q[slot].row == job_q[other].row &&
                                   job_q[slot].epoch == job_q[other].epoch))
    end
  end

endmodule
