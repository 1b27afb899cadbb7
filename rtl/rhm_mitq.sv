// Mitigation queue, dispatch and ACT throttle
//
// Count events enter one per cycle, are reduced when they were counted before
// a decrement that the tracker has not yet acknowledged in the same stream,
// and update their bank's slots in one shared
// pipeline (rhm_mitq_slots, rhm_mitq_update), which also recomputes that
// bank's registered summary (rhm_mitq_summary). A registered two-level
// round-robin tree over the summaries dispatches due table rows first, on a
// lane of their own, then other due rows and then proactive ones after a REF,
// one job of each lane in flight per bank. Each dispatch sends the job, a
// decrement to the tracker and a log entry.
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

    // Victim refresh jobs of table rows, retired through vref_done
    output logic     table_job_valid_o,
    input  logic     table_job_ready_i,
    output mit_job_t table_job_o,

    // Quarantine jobs, retired through vref_done by the quarantine's own job
    output logic     quar_job_valid_o,
    input  logic     quar_job_ready_i,
    input  logic     quar_job_take_i,
    output mit_job_t quar_job_o,

    // Throttle inputs and output
    input  unres_t [NUM_BANKS-1:0] unres_gct_i,
    input  unres_t [NUM_BANKS-1:0] unres_rcc_i,
    input  logic   [NUM_RANKS-1:0] fifo_hold_i,
    input  logic   [NUM_BANKS-1:0] prac_hold_i,
    output logic   [NUM_BANKS-1:0] act_allow_o,

    // Banks with room for one more chain
    output logic [NUM_BANKS-1:0] room_o,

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

  localparam int unsigned SRC_W = clog2_min1(NUM_CNT_SRC);
  localparam int unsigned BANK_INDEX_W = clog2_min1(NUM_BANKS);

  typedef logic [BANK_INDEX_W-1:0] bank_index_t;
  typedef logic [SRC_W-1:0] src_t;

  typedef struct packed {
    logic   valid;
    logic   open;
    logic   proactive;
    bank_t  bank;
    row_t   row;
    count_t count;
    epoch_t epoch;
    logic   table_row;
    logic   quar;
  } job_entry_t;

  // Thresholds. The proactive limit and the throttle limit are registered off
  // the input (the throttle limit in each bank's throttle), so they follow a
  // boundary one cycle late: proactive dispatch waits out that cycle and every
  // bank holds in it.
  count_t threshold_prev_q;
  count_t n_pro_q;
  limit_t limit;
  logic boundary_q;
  epoch_t epoch_q;
  logic [3:0] blast_acts;
  count_t early_short;

  // A table row is due META_EARLY_ACTS below t_h, but not below 1. When t_h
  // leaves no room for that, the throttle limit takes the rest.
  function automatic count_t table_threshold(input count_t t_h);
    if (t_h > count_t'(META_EARLY_ACTS)) begin
      return t_h - count_t'(META_EARLY_ACTS);
    end
    return (t_h != '0) ? count_t'(1) : '0;
  endfunction

  assign early_short = count_t'(META_EARLY_ACTS) - (thr_i.t_h - table_threshold(thr_i.t_h));
  assign blast_acts = thr_i.blast2 ? 4'd4 : 4'd2;
  assign limit = $signed(
      {3'b000, thr_i.slack}
  ) + LIMIT_W'(1) - LIMIT_W'(WINDOW_ACTS) - $signed(
      {7'b0, blast_acts}
  ) - LIMIT_W'(MIGRATION_ACTS) - $signed(
      {{(LIMIT_W - COUNT_W) {1'b0}}, early_short}
  );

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
    end else begin
      n_pro_q    <= (thr_i.n_pro > count_t'(thr_i.slack)) ? thr_i.n_pro : count_t'(thr_i.slack);
      boundary_q <= epoch_i.boundary;
      epoch_q    <= epoch_i.epoch;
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
  logic [NUM_BANKS-1:0] stage0_hot_q;
  job_mask_t stage0_ack_q;
  logic stage0_ack_only_q;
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
  count_t threshold_now_table;
  count_t threshold_prev_table;
  epoch_t epoch_next;

  assign epoch_next = epoch_q + epoch_t'(1);
  assign threshold_now_table = table_threshold(thr_i.t_h);
  assign threshold_prev_table = table_threshold(threshold_prev_q);

  always_comb begin
    for (int src = 0; src < NUM_CNT_SRC; src++) begin
      if (cnt_i[src].epoch == epoch_q || cnt_i[src].epoch == epoch_next) begin
        src_threshold[src] = cnt_i[src].table_row ? threshold_now_table : thr_i.t_h;
      end else begin
        src_threshold[src] = cnt_i[src].table_row ? threshold_prev_table : threshold_prev_q;
      end
    end
  end

  // Start value of every source's event, ahead of the arbiter. It is held in
  // the first register, so that the throttles of every bank read it from a
  // flop. The count arrives late, so it is taken against all four thresholds
  // at once and the epoch compare only picks the result.
  function automatic acc_t floor_of(input count_t count, input count_t threshold);
    if (count >= threshold) begin
      return acc_t'(count - threshold) + acc_t'(1);
    end
    return '0;
  endfunction

  // The four results are kept apart, or synthesis shares one subtractor
  // behind a threshold select again.
  (* keep *) acc_t [NUM_CNT_SRC-1:0] floor_now;
  (* keep *) acc_t [NUM_CNT_SRC-1:0] floor_now_table;
  (* keep *) acc_t [NUM_CNT_SRC-1:0] floor_prev;
  (* keep *) acc_t [NUM_CNT_SRC-1:0] floor_prev_table;
  acc_t [NUM_CNT_SRC-1:0] src_floor;
  logic [NUM_CNT_SRC-1:0][NUM_BANKS-1:0] src_hot;

  always_comb begin
    for (int src = 0; src < NUM_CNT_SRC; src++) begin
      floor_now[src] = floor_of(cnt_i[src].count, thr_i.t_h);
      floor_now_table[src] = floor_of(cnt_i[src].count, threshold_now_table);
      floor_prev[src] = floor_of(cnt_i[src].count, threshold_prev_q);
      floor_prev_table[src] = floor_of(cnt_i[src].count, threshold_prev_table);
      if (cnt_i[src].epoch == epoch_q || cnt_i[src].epoch == epoch_next) begin
        src_floor[src] = cnt_i[src].table_row ? floor_now_table[src] : floor_now[src];
      end else begin
        src_floor[src] = cnt_i[src].table_row ? floor_prev_table[src] : floor_prev[src];
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        src_hot[src][bank] = cnt_i[src].bank == bank_t'(bank);
      end
    end
  end

  `RHM_ASSERT_IMPLY(floor_matches_threshold, intake_any,
                    src_floor[intake_src] == floor_of(picked.count, src_threshold[intake_src]))

  always_comb begin
    intake.bank = picked.bank;
    intake.row = picked.row;
    intake.count = picked.count;
    intake.epoch = picked.epoch;
    intake.table_row = picked.table_row;
    intake.exact = picked.exact;
    intake.threshold = src_threshold[intake_src];
    intake.floor = src_floor[intake_src];
  end

  // Reduction against jobs in flight, and against retired jobs of the current
  // epoch whose decrement the tracker has not acknowledged. An event that
  // acknowledges a retired job's decrement already counts without it. Every
  // job's difference is formed beside its compare, and at most one job
  // matches, so the result is an OR. An acknowledgement alone goes no further.
  job_entry_t [ALL_JOB_SLOTS-1:0] job_q;
  stage_evt_t reduced;

  // Copy of the event's key and count in the first register, for the compares
  // against every job. Without it each of those bits of stage0_q drives some
  // twenty gates. The copies are kept, or synthesis joins them again.
  (* keep *) bank_t match_bank_q;
  (* keep *) row_t match_row_q;
  (* keep *) epoch_t match_epoch_q;
  (* keep *) count_t match_count_q;

  logic reduced_drop;
  logic [ALL_JOB_SLOTS-1:0] job_unacked;
  logic [ALL_JOB_SLOTS-1:0] job_reduces;
  logic [ALL_JOB_SLOTS-1:0] job_hit;
  logic [ALL_JOB_SLOTS-1:0][COUNT_W:0] job_left;

  // Decrement not yet acknowledged, of the current epoch
  always_comb begin
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      job_unacked[slot] = job_q[slot].open && job_q[slot].epoch == epoch_q;
    end
  end

  always_comb begin
    reduced = stage0_q;
    reduced.count = '0;
    reduced_drop = stage0_ack_only_q;
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      job_reduces[slot] = job_q[slot].valid || (job_unacked[slot] && !stage0_ack_q[slot]);
      job_hit[slot] = job_reduces[slot] && job_q[slot].bank == match_bank_q &&
          job_q[slot].row == match_row_q && job_q[slot].epoch == match_epoch_q;
      job_left[slot] = {1'b0, match_count_q} - {1'b0, job_q[slot].count};
      if (job_hit[slot]) begin
        reduced.count = reduced.count | job_left[slot][COUNT_W-1:0];
        reduced_drop  = reduced_drop | job_left[slot][COUNT_W];
      end
    end
    if (job_hit == '0) begin
      reduced.count = match_count_q;
    end
  end

  // Update pipeline. The operation register holds one bank: the event from
  // the first register, or the removal of the slot dispatched two cycles
  // earlier when no event of that bank has removed it. The RAM word of the
  // next operation's bank is read one cycle ahead.
  //
  // A due event that finds its bank full is set aside in the park, so that
  // removals, dispatch and the intake go on. While the park is taken, an event
  // enters the update stage only when it cannot stall: it is not due, its
  // bank is another one with room, or its row has a slot in the parked bank.
  // A later event of the parked row is merged into the park, so it keeps its
  // order. The parked event goes back once a dispatch from its bank has freed
  // a slot.
  logic op_valid_q;
  logic op_event_q;
  stage_evt_t op_q;
  logic [NUM_BANKS-1:0] op_hot_q;
  logic remove_valid;
  logic remove_issued;
  removal_t remove_q;
  logic op_remove;
  logic op_stall;
  logic op_lost;
  logic op_commit;
  logic op_hold;
  logic insert_removal;
  logic park_valid_q;
  stage_evt_t park_q;
  logic park_load;
  logic park_enter;
  logic park_room_q;
  logic [NUM_BANKS-1:0] bank_full;
  count_t stall_count;
  logic stall_drop;
  logic read_any;
  bank_t read_bank;
  slot_entry_t [CAPACITY-1:0] bank_slot;
  slot_entry_t [CAPACITY-1:0] bank_slot_next;
  logic [NUM_BANKS-1:0][CAPACITY-1:0] slot_due;

  logic start;
  logic park_valid_d;
  logic stage0_due;
  logic park_same_bank;
  logic park_same_row;
  logic stage0_passes;
  logic park_merge;
  logic [NUM_BANKS-1:0] room_q;
  row_t [CAPACITY-1:0] park_rows_q;
  logic [CAPACITY-1:0] park_rows_valid_q;
  logic intake_owns;
  logic stage0_owns_q;
  logic op_owns_q;

  assign op_remove = remove_valid && remove_q.bank == op_q.bank;
  assign op_commit = op_valid_q && !op_stall && !op_lost;
  assign op_hold = op_valid_q && op_lost;
  assign park_load = op_valid_q && op_stall && !op_lost;
  assign insert_removal = !op_hold && remove_valid && !remove_issued && !(op_commit && op_remove);
  assign park_enter = park_valid_q && park_room_q && !op_hold && !insert_removal;

  // Rows of the parked bank, taken when the event is parked. While the park
  // is taken, the bank's slots change only by being freed, so an event whose
  // row is among them needs no new slot. The compare is made at the intake,
  // and the mark is dropped once the park empties.
  always_comb begin
    intake_owns = 1'b0;
    for (int slot = 0; slot < CAPACITY; slot++) begin
      intake_owns = intake_owns || (park_rows_valid_q[slot] && park_rows_q[slot] == picked.row);
    end
    intake_owns = intake_owns && park_valid_q && picked.bank == park_q.bank;
  end

  // Events that may pass the park. The room of a bank lags its flags by two
  // cycles, so up to three updates can land before this event's own, and
  // room for a chain still leaves a slot that is not due.
  assign stage0_due = stage0_q.count >= stage0_q.threshold;
  assign park_same_bank = stage0_q.bank == park_q.bank;
  assign park_same_row = park_same_bank && stage0_q.row == park_q.row;
  assign stage0_passes = stage0_ack_only_q || (park_same_bank ?
      !park_same_row && (!stage0_due || stage0_owns_q) : !stage0_due || room_q[stage0_q.bank]);
  assign park_merge = stage0_valid_q && park_valid_q && park_same_row && !stage0_ack_only_q &&
      !park_enter && !start;

  assign stage1_free = !op_hold && !insert_removal && !park_load && !park_enter &&
      (!park_valid_q || stage0_passes);
  assign stage0_free = !stage0_valid_q || stage1_free || park_merge;

  always_comb begin
    read_any  = 1'b0;
    read_bank = stage0_q.bank;
    if (op_hold) begin
      read_any  = 1'b1;
      read_bank = op_q.bank;
    end else if (insert_removal) begin
      read_any  = 1'b1;
      read_bank = remove_q.bank;
    end else if (park_enter) begin
      read_any  = 1'b1;
      read_bank = park_q.bank;
    end else if (stage1_free && stage0_valid_q && !reduced_drop) begin
      read_any = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_pointer_q     <= '0;
      stage0_valid_q    <= 1'b0;
      stage0_q          <= '0;
      match_bank_q      <= '0;
      match_row_q       <= '0;
      match_epoch_q     <= '0;
      match_count_q     <= '0;
      stage0_hot_q      <= '0;
      stage0_ack_q      <= '0;
      stage0_ack_only_q <= 1'b0;
      stage0_owns_q     <= 1'b0;
      op_owns_q         <= 1'b0;
      op_valid_q        <= 1'b0;
      op_event_q        <= 1'b0;
      op_q              <= '0;
      op_hot_q          <= '0;
    end else begin
      if (|grant) begin
        src_pointer_q <= src_t'((32'(intake_src) + 1) % NUM_CNT_SRC);
      end
      if (stage0_free) begin
        stage0_valid_q    <= |grant;
        stage0_q          <= intake;
        match_bank_q      <= intake.bank;
        match_row_q       <= intake.row;
        match_epoch_q     <= intake.epoch;
        match_count_q     <= intake.count;
        stage0_hot_q      <= src_hot[intake_src];
        stage0_ack_only_q <= picked.ack_only;
      end
      stage0_owns_q <= (stage0_free ? intake_owns : stage0_owns_q) && park_valid_q && park_valid_d;
      // An acknowledgement acts in its event's first cycle here, and a held
      // event keeps none, so that it cannot reach a job that takes the id next
      stage0_ack_q  <= (|grant) ? picked.ack : '0;
      if (!op_hold) begin
        op_valid_q <= read_any;
        op_event_q <= !insert_removal;
        op_owns_q  <= !insert_removal && !park_enter && stage0_owns_q;
        op_q       <= park_enter ? park_q : reduced;
        if (insert_removal) begin
          op_q.bank <= remove_q.bank;
        end
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          op_hot_q[bank] <= read_any && read_bank == bank_t'(bank);
        end
      end
    end
  end

  logic written;
  bank_t written_bank;
  logic [NUM_BANKS-1:0] written_hot;
  slot_entry_t [CAPACITY-1:0] written_slot;
  logic [CAPACITY-1:0] event_at;
  logic query_due;
  bank_t query_bank;
  logic slots_lost;
  logic bank_full_now;

  rhm_mitq_slots u_slots (
      .clk_i,
      .rst_ni,
      .read_i        (read_any),
      .read_bank_i   (read_bank),
      .op_valid_i    (op_valid_q),
      .op_bank_i     (op_q.bank),
      .op_hot_i      (op_hot_q),
      .slot_o        (bank_slot),
      .write_i       (op_commit),
      .slot_i        (bank_slot_next),
      .event_at_i    (event_at),
      .event_offset_i(op_q.row[TABLE_IDX_W-1:0]),
      .boundary_i    (boundary_q),
      .written_o     (written),
      .written_bank_o(written_bank),
      .written_hot_o (written_hot),
      .written_slot_o(written_slot),
      .slot_due_o    (slot_due),
      .query_bank_i  (query_bank),
      .query_offset_i(due_query_i.row[TABLE_IDX_W-1:0]),
      .query_due_o   (query_due),
      .full_o        (bank_full_now),
      .bank_full_o   (bank_full),
      .lost_o        (slots_lost),
      .op_lost_o     (op_lost)
  );

  rhm_mitq_update u_update (
      .clk_i,
      .rst_ni,
      .slot_i         (bank_slot),
      .slot_o         (bank_slot_next),
      .event_at_o     (event_at),
      .evt_valid_i    (op_valid_q && op_event_q),
      .evt_row_i      (op_q.row),
      .evt_count_i    (op_q.count),
      .evt_epoch_i    (op_q.epoch),
      .evt_table_i    (op_q.table_row),
      .evt_exact_i    (op_q.exact),
      .evt_threshold_i(op_q.threshold),
      .evt_floor_i    (op_q.floor),
      .evt_owns_i     (op_owns_q),
      .evt_stall_o    (op_stall),
      .evt_count_o    (stall_count),
      .evt_drop_o     (stall_drop),
      .full_i         (bank_full_now),
      .remove_valid_i (op_valid_q && op_remove),
      .remove_i       (remove_q),
      .boundary_i     (boundary_q),
      .epoch_i        (epoch_q)
  );

  summary_t [NUM_BANKS-1:0] summary;
  logic [NUM_BANKS-1:0] summary_busy;
  summary_t [NUM_BANKS-1:0] table_summary;
  logic [NUM_BANKS-1:0] table_summary_busy;

  rhm_mitq_summary #(
      .TABLE_LANE(1'b1)
  ) u_table_summary (
      .clk_i,
      .rst_ni,
      .write_i   (written),
      .bank_i    (written_bank),
      .hot_i     (written_hot),
      .slot_i    (written_slot),
      .boundary_i(boundary_q),
      .summary_o (table_summary),
      .busy_o    (table_summary_busy)
  );

  rhm_mitq_summary #(
      .TABLE_LANE(1'b0)
  ) u_summary (
      .clk_i,
      .rst_ni,
      .write_i   (written),
      .bank_i    (written_bank),
      .hot_i     (written_hot),
      .slot_i    (written_slot),
      .boundary_i(boundary_q),
      .summary_o (summary),
      .busy_o    (summary_busy)
  );

  // A bank's summary is stale while the bank is being updated or recomputed
  logic [NUM_BANKS-1:0] stale;
  logic [NUM_BANKS-1:0] table_stale;

  assign stale = op_hot_q | summary_busy;
  assign table_stale = op_hot_q | table_summary_busy;

  // Throttle of every bank
  logic [NUM_BANKS-1:0] stage1_at;
  logic [NUM_BANKS-1:0] pipe_busy;
  logic [NUM_BANKS-1:0] start_bank;
  logic start_table;
  jobs_t [NUM_BANKS-1:0] jobs_q;
  logic [NUM_BANKS-1:0] table_jobs_q;
  logic [NUM_BANKS-1:0] pending;
  logic [NUM_BANKS-1:0] allow;
  logic [NUM_BANKS-1:0] refresh_hit;
  bank_t obs_bank;

  assign obs_bank  = bank_of(obs_i.rank, obs_i.bg, obs_i.ba);
  assign stage1_at = op_event_q ? op_hot_q : '0;

  // Start values of the due events in the first register and the park
  acc_t [NUM_BANKS-1:0] first_floor;
  acc_t [NUM_BANKS-1:0] parked_floor;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      first_floor[bank] = (stage0_valid_q && stage0_hot_q[bank]) ? stage0_q.floor : '0;
      parked_floor[bank] = (park_valid_q && park_q.bank == bank_t'(bank)) ? park_q.floor : '0;
    end
  end

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pipe_busy[bank] = (stage0_valid_q && stage0_hot_q[bank]) || stage1_at[bank] ||
          (park_valid_q && park_q.bank == bank_t'(bank));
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
        .unres_gct_i   (unres_gct_i[bank]),
        .unres_rcc_i   (unres_rcc_i[bank]),
        .evt_valid_i   (stage1_at[bank]),
        .evt_floor_i   (op_q.floor),
        .stage0_floor_i(first_floor[bank]),
        .park_floor_i  (parked_floor[bank]),
        .stage1_floor_i(stage1_at[bank] ? op_q.floor : '0),
        .pipe_busy_i   (pipe_busy[bank]),
        .due_slot_i    (slot_due[bank] != '0),
        .jobs_busy_i   (jobs_q[bank] != '0 || table_jobs_q[bank]),
        .start_i       (start && start_bank[bank]),
        .limit_i       (limit),
        .seed_limit_i  (4'(SEED_LIMIT)),
        .hold_i        (fifo_hold_i[ADDR.rank] || prac_hold_i[bank] || boundary_q),
        .failsafe_i    (epoch_i.failsafe),
        .act_allow_o   (allow[bank]),
        .pending_o     (pending[bank])
    );
  end

  assign act_allow_o = allow;

  // Dispatch
  logic dispatch;
  logic to_quar;
  mit_job_t job;
  logic id_free_any;
  job_id_t id_free;
  logic table_id_free_any;
  job_id_t table_id_free;

  // An id is free once its job has retired and its decrement is acknowledged
  // or of an earlier epoch. The tracker drops a decrement of an earlier epoch,
  // so there is nothing left to reduce, and an acknowledgement that comes
  // after the id is taken again names an epoch that is no longer current.
  logic [ALL_JOB_SLOTS-1:0] job_free;

  always_comb begin
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      job_free[slot] = !job_q[slot].valid && !job_unacked[slot];
    end
  end

  // Lowest free id of each lane
  always_comb begin
    id_free_any = 1'b0;
    id_free = '0;
    for (int slot = JOB_SLOTS - 1; slot >= 0; slot--) begin
      if (job_free[slot]) begin
        id_free_any = 1'b1;
        id_free = job_id_t'(slot);
      end
    end
    table_id_free_any = 1'b0;
    table_id_free = '0;
    for (int slot = ALL_JOB_SLOTS - 1; slot >= JOB_SLOTS; slot--) begin
      if (job_free[slot]) begin
        table_id_free_any = 1'b1;
        table_id_free = job_id_t'(slot);
      end
    end
  end

  rhm_mitq_dispatch u_dispatch (
      .clk_i,
      .rst_ni,
      .summary_i          (summary),
      .stale_i            (stale),
      .jobs_i             (jobs_q),
      .table_summary_i    (table_summary),
      .table_stale_i      (table_stale),
      .table_busy_i       (table_jobs_q),
      .refresh_hit_i      (refresh_hit),
      .n_pro_i            (n_pro_q),
      .boundary_i         (boundary_q),
      .failsafe_i         (epoch_i.failsafe),
      .id_free_any_i      (id_free_any),
      .id_free_i          (id_free),
      .table_id_free_any_i(table_id_free_any),
      .table_id_free_i    (table_id_free),
      .dec_rcc_valid_o,
      .dec_rcc_ready_i,
      .dec_rcc_o,
      .dec_gct_valid_o,
      .dec_gct_ready_i,
      .dec_gct_o,
      .vref_job_valid_o,
      .vref_job_ready_i,
      .vref_job_o,
      .quar_job_valid_o,
      .quar_job_ready_i,
      .quar_job_take_i,
      .quar_job_o,
      .table_job_valid_o,
      .table_job_ready_i,
      .table_job_o,
      .dispatch_o         (dispatch),
      .to_quar_o          (to_quar),
      .job_o              (job),
      .remove_valid_o     (remove_valid),
      .remove_o           (remove_q),
      .remove_issued_i    (insert_removal),
      .remove_issued_o    (remove_issued),
      .remove_done_i      (op_commit && op_remove),
      .start_o            (start),
      .start_table_o      (start_table),
      .start_bank_o       (start_bank)
  );
  // Park. The stalled event goes in with its reduction against the removal
  // of its own cycle. A dispatch of the parked row while it waits reduces it
  // in the dispatch's first cycle of removal, as the job table would have.
  // Room in the parked bank is registered, which keeps the full check off the
  // read address. It cannot go stale, because while the park is taken only
  // removals, events that are not due, boundaries and a parity loss change
  // the bank's flags, and none of them makes a slot due.
  //
  // A later event of the parked row follows the rules of a slot: of the same
  // epoch it takes over, and the park empties when the row is no longer due;
  // of a later epoch it replaces the park only when it is due. The merge waits
  // out a dispatch, so that the job it brings reduces the event first.
  stage_evt_t park_d;
  logic park_dispatched;
  logic merge_due;
  logic merge_newer;

  assign park_dispatched = start && park_valid_q && remove_q.bank == park_q.bank &&
      remove_q.row == park_q.row && remove_q.epoch == park_q.epoch;
  assign merge_due = !reduced_drop && reduced.count != '0 && reduced.count >= reduced.threshold;
  assign merge_newer = reduced.epoch == epoch_q && park_q.epoch != epoch_q;

  always_comb begin
    park_valid_d = park_valid_q && !park_enter;
    park_d = park_q;
    if (park_load) begin
      park_valid_d = !stall_drop;
      park_d = op_q;
      park_d.count = stall_count;
    end else if (park_dispatched) begin
      if (park_q.count >= remove_q.count) begin
        park_d.count = park_q.count - remove_q.count;
      end else begin
        park_valid_d = 1'b0;
      end
    end else if (park_merge && !reduced_drop) begin
      if (reduced.epoch == park_q.epoch) begin
        park_valid_d = merge_due;
        park_d.count = reduced.count;
        park_d.floor = (stage0_q.floor > park_q.floor) ? stage0_q.floor : park_q.floor;
      end else if (merge_newer && merge_due) begin
        park_d = reduced;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_rows_valid_q <= '0;
    end else if (park_load) begin
      for (int slot = 0; slot < CAPACITY; slot++) begin
        park_rows_valid_q[slot] <= bank_slot_next[slot].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_load) begin
      for (int slot = 0; slot < CAPACITY; slot++) begin
        park_rows_q[slot] <= bank_slot_next[slot].row;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= 1'b0;
      park_q       <= '0;
      park_room_q  <= 1'b0;
    end else begin
      park_valid_q <= park_valid_d;
      park_q       <= park_d;
      park_room_q  <= !bank_full[park_d.bank];
    end
  end

  // Room per bank: at least ROOM_SLOTS slots hold no due row. The slots that
  // are not due are counted in parts of 8, then summed, each step registered.
  // A bank whose other-lane job is the quarantine's counts as having room on
  // the port, because that job retires only after its move, whose metadata
  // requests go to the bank.
  localparam int unsigned PART_SLOTS = 8;
  localparam int unsigned PARTS = (CAPACITY + PART_SLOTS - 1) / PART_SLOTS;
  localparam int unsigned PART_W = $clog2(PART_SLOTS + 1);
  localparam int unsigned FREE_W = $clog2(CAPACITY + 1);

  logic [NUM_BANKS-1:0][PARTS-1:0][PART_W-1:0] part_free_d;
  logic [NUM_BANKS-1:0][PARTS-1:0][PART_W-1:0] part_free_q;
  logic [NUM_BANKS-1:0][FREE_W-1:0] bank_free;
  logic [NUM_BANKS-1:0] quar_busy;
  logic [NUM_BANKS-1:0] room_out_q;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_free[bank] = '0;
      for (int part = 0; part < PARTS; part++) begin
        part_free_d[bank][part] = '0;
        for (int slot = part * PART_SLOTS; slot < (part + 1) * PART_SLOTS; slot++) begin
          if (slot < CAPACITY) begin
            part_free_d[bank][part] = part_free_d[bank][part] + PART_W'(!slot_due[bank][slot]);
          end
        end
        bank_free[bank] = bank_free[bank] + FREE_W'(part_free_q[bank][part]);
      end
      quar_busy[bank] = 1'b0;
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        quar_busy[bank] = quar_busy[bank] ||
            (job_q[slot].valid && job_q[slot].quar && job_q[slot].bank == bank_t'(bank));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_free_q <= '0;
      room_q      <= '0;
      room_out_q  <= '0;
    end else begin
      part_free_q <= part_free_d;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        room_q[bank]     <= 32'(bank_free[bank]) >= ROOM_SLOTS;
        room_out_q[bank] <= 32'(bank_free[bank]) >= ROOM_SLOTS || quar_busy[bank];
      end
    end
  end

  assign room_o = room_out_q;

  // Jobs in flight and retirement. Retirements are registered on arrival and
  // applied one cycle later, which keeps a job pending for that cycle. A
  // dispatch counts against its bank from the next cycle, in which no other
  // dispatch can be made. Ids from JOB_SLOTS up belong to the table lane.
  job_entry_t [ALL_JOB_SLOTS-1:0] job_d;
  jobs_t [NUM_BANKS-1:0] jobs_d;
  logic [NUM_BANKS-1:0] table_jobs_d;
  logic done_valid_q;
  logic done_table_q;
  job_id_t done_id_q;
  bank_t done_bank_q;

  // The ids do not fill a power of two, so the retired entry is selected by
  // compare rather than by index
  logic done_known;
  bank_t done_bank;

  always_comb begin
    done_known = 1'b0;
    done_bank  = '0;
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      if (vref_done_id_i == job_id_t'(slot)) begin
        done_known = job_q[slot].valid;
        done_bank  = job_q[slot].bank;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_table_q <= 1'b0;
      done_id_q    <= '0;
      done_bank_q  <= '0;
    end else begin
      done_valid_q <= vref_done_valid_i && done_known;
      done_table_q <= 32'(vref_done_id_i) >= JOB_SLOTS;
      done_id_q    <= vref_done_id_i;
      done_bank_q  <= done_bank;
    end
  end

  always_comb begin
    job_d = job_q;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      jobs_d[bank] = jobs_q[bank] -
          jobs_t'(done_valid_q && !done_table_q && done_bank_q == bank_t'(bank)) +
          jobs_t'(start && !start_table && start_bank[bank]);
      table_jobs_d[bank] = table_jobs_q[bank];
      if (done_valid_q && done_table_q && done_bank_q == bank_t'(bank)) begin
        table_jobs_d[bank] = 1'b0;
      end
      if (start && start_table && start_bank[bank]) begin
        table_jobs_d[bank] = 1'b1;
      end
    end

    if (done_valid_q) begin
      job_d[done_id_q].valid = 1'b0;
    end

    // Acknowledgements, as their event enters the first register
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      if (stage0_valid_q && stage0_ack_q[slot] && job_q[slot].epoch == match_epoch_q) begin
        job_d[slot].open = 1'b0;
      end
    end

    // Every free entry takes the pick, and only the valid bit of the lowest
    // free one of the lane waits for the dispatch
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      if (job_free[slot]) begin
        job_d[slot] = '{
            valid: dispatch && job.id == job_id_t'(slot),
            open: dispatch && job.id == job_id_t'(slot),
            proactive: job.proactive,
            bank: job.bank,
            row: job.row,
            count: job.count,
            epoch: job.epoch,
            table_row: job.table_row,
            quar: to_quar
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
      jobs_q <= '0;
      table_jobs_q <= '0;
    end else begin
      job_q <= job_d;
      jobs_q <= jobs_d;
      table_jobs_q <= table_jobs_d;
    end
  end

  // Due query: a due table slot of the queried row, a job of the row in
  // flight, or a due event of the row in the two registers
  logic due_hit_d, due_hit_q;

  assign query_bank = bank_of(due_query_i.rank, due_query_i.bg, due_query_i.ba);

  always_comb begin
    due_hit_d = query_due;
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      due_hit_d = due_hit_d || (job_q[slot].valid && job_q[slot].bank == query_bank &&
          job_q[slot].row == due_query_i.row);
    end
    due_hit_d = due_hit_d || (stage0_valid_q && stage0_q.floor != '0 &&
        stage0_q.bank == query_bank && stage0_q.row == due_query_i.row);
    due_hit_d = due_hit_d || (stage1_at != '0 && op_q.floor != '0 &&
        op_q.bank == query_bank && op_q.row == due_query_i.row);
    due_hit_d = due_hit_d || (park_valid_q && park_q.bank == query_bank &&
        park_q.row == due_query_i.row);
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
  logic lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
      stat_q      <= '0;
      lost_q      <= 1'b0;
    end else begin
      lost_q <= slots_lost;
      log_valid_q <= dispatch;
      log_q.kind <= to_quar ? LOG_MIT_QUAR : (job.proactive ? LOG_MIT_PRO : LOG_MIT_VREF);
      log_q.bank <= job.bank;
      log_q.row <= job.row;
      log_q.count <= job.count;
      stat_q <= '0;
      stat_q[STAT_MIT_VREF] <= dispatch && !to_quar && !job.proactive;
      stat_q[STAT_MIT_PRO] <= dispatch && job.proactive;
      stat_q[STAT_MIT_QUAR] <= dispatch && to_quar;
      stat_q[STAT_THROTTLE] <= !(&allow);
    end
  end

  assign log_valid_o = log_valid_q;
  assign log_o = log_q;
  assign stat_o = stat_q;

  // A parity error loses a bank's slots, and with them its due rows
  always_comb begin
    err_o = '0;
    err_o[ERR_MITQ_PARITY] = lost_q;
    loss_o = '0;
    loss_o[LOSS_MITQ] = lost_q;
  end

  // Fields carried for the checks, or read only in part
  logic unused_fields;
  assign unused_fields = ^{obs_i, epoch_i, thr_i, pending, job};

  // Invariants
  `RHM_ASSERT_KNOWN(act_allow_known, act_allow_o)
  `RHM_ASSERT_KNOWN(cnt_ready_known, cnt_ready_o)
  `RHM_ASSERT_IMPLY(vref_done_known_id, vref_done_valid_i, done_known)
  `RHM_ASSERT_IMPLY(dispatch_id_unused, dispatch, job_free[job.id])
  `RHM_ASSERT_IMPLY(reduce_one_job, stage0_valid_q, $onehot0(job_hit))
  `RHM_ASSERT_IMPLY(match_copies_equal, stage0_valid_q,
              match_bank_q == stage0_q.bank && match_row_q == stage0_q.row &&
              match_epoch_q == stage0_q.epoch && match_count_q == stage0_q.count)
  `RHM_ASSERT_IMPLY(ack_only_no_count, stage0_valid_q && stage0_ack_only_q, stage0_q.count == '0)
  `RHM_ASSERT_IMPLY(op_bank_decoded, op_valid_q, op_hot_q == NUM_BANKS'(1) << op_q.bank)
  `RHM_ASSERT_IMPLY(op_hot_idle, !op_valid_q, op_hot_q == '0)
  `RHM_ASSERT_IMPLY(stage0_bank_decoded, stage0_valid_q,
                    stage0_hot_q == NUM_BANKS'(1) << stage0_q.bank)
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
  `RHM_ASSERT_IMPLY(park_no_new_epoch, epoch_i.boundary && park_valid_q,
                    park_q.epoch != epoch_i.epoch)

`ifndef RHM_NO_ASSERT
  // A table row of the current epoch is due from META_EARLY_ACTS below t_h
  logic table_near_due;

  assign table_near_due = intake_any && stage0_free && out_of_reset_q && picked.table_row &&
      picked.epoch == epoch_q && picked.count != '0 &&
      32'(picked.count) + META_EARLY_ACTS >= 32'(thr_i.t_h);

  `RHM_ASSERT_IMPLY(table_due_early, table_near_due, intake.count >= intake.threshold)
`endif

  // Only due events are parked, one at a time, and a parked event leaves in
  // no cycle that brings a new removal, whose reduction it would miss. An
  // event that passed the park never stalls, so the park is never needed
  // twice.
  `RHM_ASSERT_IMPLY(park_holds_due, park_valid_q, park_q.floor != '0)
  `RHM_ASSERT_IMPLY(park_one, park_load, !park_valid_q)
  `RHM_ASSERT_IMPLY(park_leaves_without_start, park_enter, !start)
  `RHM_ASSERT_INIT(room_covers_lag, ROOM_SLOTS >= 4)

  // The park is left within PARK_EXIT_CYCLES of a dispatch from its bank: the
  // removal lands within three cycles, the flags and the registered room take
  // two more, and removals of other banks, at most every other cycle, take
  // the update stage first
`ifndef RHM_NO_ASSERT
  localparam int unsigned PARK_EXIT_CYCLES = 8;

  logic park_armed_q;
  logic [3:0] park_exit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_armed_q <= 1'b0;
      park_exit_q  <= '0;
    end else if (!park_valid_q || park_enter) begin
      park_armed_q <= 1'b0;
      park_exit_q  <= '0;
    end else begin
      if (start && start_bank[park_q.bank]) begin
        park_armed_q <= 1'b1;
      end
      if (park_armed_q && park_exit_q != '1) begin
        park_exit_q <= park_exit_q + 1'b1;
      end
    end
  end

  `RHM_ASSERT(park_exits, 32'(park_exit_q) <= PARK_EXIT_CYCLES)
`endif

  // A removal is applied within three cycles, whatever an event waits for, so
  // that no stalled bank stops dispatch in the others
  `RHM_ASSERT(removal_applied, !(remove_valid && $past(remove_valid) && $past(remove_valid, 2)
              && $past(remove_valid, 3)))

  for (genvar src = 0; src < NUM_CNT_SRC; src++) begin : g_cnt_check
    `RHM_ASSERT_HANDSHAKE(cnt_hs, cnt_valid_i[src], cnt_ready_o[src], cnt_i[src])
  end

`ifndef RHM_NO_ASSERT
  // Progress of the table lane: a bank with a due table row or a table job in
  // flight retires a table job within TABLE_PROGRESS_CYCLES, not counting the
  // cycles its rank spends in self-refresh or power-down
  localparam int unsigned WAIT_W = $clog2(TABLE_PROGRESS_CYCLES + 2);

  logic [NUM_BANKS-1:0][WAIT_W-1:0] table_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_wait_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if ((done_valid_q && done_table_q && done_bank_q == bank_t'(bank)) ||
            !(table_jobs_q[bank] || (table_summary[bank].valid && table_summary[bank].due))) begin
          table_wait_q[bank] <= '0;
        end else if (!epoch_i.self_refresh[bank/BANKS_PER_RANK] &&
                     !epoch_i.power_down[bank/BANKS_PER_RANK] &&
                     table_wait_q[bank] != '1) begin
          table_wait_q[bank] <= table_wait_q[bank] + 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_lane_check
    `RHM_ASSERT(table_lane_progress, 32'(table_wait_q[bank]) <= TABLE_PROGRESS_CYCLES)
  end
`endif

  // No two jobs describe the same dispatched row
  for (genvar slot = 0; slot < ALL_JOB_SLOTS; slot++) begin : g_unique
    for (genvar other = slot + 1; other < ALL_JOB_SLOTS; other++) begin : g_pair
      `RHM_ASSERT(distinct_jobs,
                  !(job_q[slot].valid && job_q[other].valid &&
                                   job_q[slot].bank == job_q[other].bank &&
                                   job_q[slot].row == job_q[other].row &&
                                   job_q[slot].epoch == job_q[other].epoch))
    end
  end

endmodule
