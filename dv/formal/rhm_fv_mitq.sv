// Proof harness of the mitigation queue: no due row lost or dispatched twice
//
// The environment plays the tracker of one bank. It keeps the count of every
// row, sends a count event after each counted ACT or as a plain report, with
// late reports of the epoch just ended, applies each decrement to its count
// and retires each job some time after its decrement. It acknowledges each
// decrement of the current epoch on the first event of its source made after
// it, or on an event that carries only acknowledgements. Jobs of table rows
// come on their own lane, with a job of each lane in flight at most. A shadow of
// the due rows follows the events that the queue takes, reduced by the job in
// flight for their row when their count does not yet reflect its decrement.

module rhm_fv_mitq
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
    // Cycles a free and quiet bank may hold a due row without a dispatch
    parameter int unsigned PROGRESS_CYCLES = 6,
    // Free and quiet cycles a due row may wait in all, other dispatches included
    parameter int unsigned WAIT_CYCLES = 12,
    // Events and boundaries in one trace
    parameter int unsigned MAX_EVENTS = 6,
    parameter int unsigned MAX_BOUNDARIES = 1
) (
    input logic clk_i,

    // Environment choices
    input logic            boundary_req_i,
    input row_t            watch_row_i,
    input thr_t            thr_req_i,
    input logic      [1:0] gen_i,
    input logic      [1:0] gen_row_i        [2],
    input logic      [1:0] gen_kind_i       [2],
    input logic            gen_neighbor_i,
    input logic            dec_rcc_ready_i,
    input logic            dec_gct_ready_i,
    input logic            vref_job_ready_i,
    input logic            table_job_ready_i,
    input logic            retire_i,
    input logic            retire_lane_i,
    input logic            obs_valid_i,
    input obs_t            obs_i,
    input unres_t          unres_gct_i,
    input unres_t          unres_rcc_i,
    input logic            fifo_hold_i,
    input logic            prac_hold_i,
    input logic            due_query_valid_i,
    input row_addr_t       due_query_i
);

  localparam int unsigned NUM_ROWS = ROWS_PER_BANK;
  localparam int unsigned LANES = 2;
  localparam int unsigned NORMAL = 0;
  localparam int unsigned TABLE = 1;

  typedef enum logic [1:0] {
    GEN_ACT,
    GEN_REPORT,
    GEN_LATE,
    GEN_ACK
  } gen_kind_e;

  typedef logic [3:0] ghost_t;

  // Reset for the first two cycles
  logic [1:0] reset_count_q = 2'd0;
  logic rst_n;

  assign rst_n = reset_count_q == 2'd2;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      reset_count_q <= reset_count_q + 2'd1;
    end
  end

  // Epochs and thresholds. Thresholds change only at a boundary, on the
  // clock edge where boundary is high, as the registers apply them.
  logic boundary_q;
  epoch_t epoch_q;
  thr_t thr_q;
  count_t t_h_prev_q;
  logic [3:0] since_boundary_q;
  logic boundary_ok;
  logic offers_current;

  assign boundary_ok = rst_n && since_boundary_q >= 4'd6 && offers_current;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      boundary_q       <= 1'b0;
      epoch_q          <= '0;
      thr_q            <= thr_req_i;
      t_h_prev_q       <= '0;
      since_boundary_q <= 4'd15;
    end else begin
      boundary_q <= boundary_req_i && boundary_ok;
      if (boundary_req_i && boundary_ok) begin
        epoch_q          <= epoch_q + epoch_t'(1);
        since_boundary_q <= '0;
      end else if (since_boundary_q != 4'd15) begin
        since_boundary_q <= since_boundary_q + 4'd1;
      end
      if (boundary_q) begin
        thr_q      <= thr_req_i;
        t_h_prev_q <= thr_q.t_h;
      end
    end
  end

  // Small thresholds, so that rows become due within a few events
  always_comb begin
    assume (thr_q.t_h >= count_t'(1) && thr_q.t_h <= count_t'(3));
    assume (thr_q.slack >= SLACK_W'(1) && thr_q.slack <= SLACK_W'(3));
    assume (thr_q.n_pro <= count_t'(3));
  end

  epoch_info_t epoch_info;

  always_comb begin
    epoch_info = '0;
    epoch_info.epoch = epoch_q;
    epoch_info.boundary = boundary_q;
  end

  // Threshold of an event's epoch, as in force during that epoch
  function automatic count_t threshold_of(input epoch_t epoch);
    if (epoch == epoch_q && !boundary_q) begin
      return thr_q.t_h;
    end else if (epoch == epoch_q - epoch_t'(1) && boundary_q) begin
      return thr_q.t_h;
    end
    return t_h_prev_q;
  endfunction

  // Design under proof
  logic [NUM_CNT_SRC-1:0] cnt_valid;
  logic [NUM_CNT_SRC-1:0] cnt_ready;
  cnt_evt_t [NUM_CNT_SRC-1:0] cnt;
  logic dec_rcc_valid;
  dec_t dec_rcc;
  logic dec_gct_valid;
  dec_t dec_gct;
  logic vref_job_valid;
  mit_job_t vref_job;
  logic vref_done_valid;
  job_id_t vref_done_id;
  logic quar_job_valid;
  mit_job_t quar_job;
  logic table_job_valid;
  mit_job_t table_job;
  logic [NUM_BANKS-1:0] act_allow;
  logic due_hit;
  logic [NUM_BANKS-1:0] room;
  logic log_valid;
  log_evt_t log_evt;
  loss_vec_t loss;
  err_vec_t err;
  stat_vec_t stat;

  rhm_mitq u_mitq (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .obs_valid_i      (obs_valid_i),
      .obs_i            (obs_i),
      .epoch_i          (epoch_info),
      .thr_i            (thr_q),
      .cnt_valid_i      (cnt_valid),
      .cnt_ready_o      (cnt_ready),
      .cnt_i            (cnt),
      .dec_rcc_valid_o  (dec_rcc_valid),
      .dec_rcc_ready_i  (dec_rcc_ready_i),
      .dec_rcc_o        (dec_rcc),
      .dec_gct_valid_o  (dec_gct_valid),
      .dec_gct_ready_i  (dec_gct_ready_i),
      .dec_gct_o        (dec_gct),
      .vref_job_valid_o (vref_job_valid),
      .vref_job_ready_i (vref_job_ready_i),
      .vref_job_o       (vref_job),
      .vref_done_valid_i(vref_done_valid),
      .vref_done_id_i   (vref_done_id),
      .quar_job_valid_o (quar_job_valid),
      .quar_job_ready_i (1'b0),
      .quar_job_take_i  (1'b0),
      .quar_job_o       (quar_job),
      .table_job_valid_o(table_job_valid),
      .table_job_ready_i(table_job_ready_i),
      .table_job_o      (table_job),
      .unres_gct_i      (unres_gct_i),
      .unres_rcc_i      (unres_rcc_i),
      .fifo_hold_i      (fifo_hold_i),
      .prac_hold_i      (prac_hold_i),
      .act_allow_o      (act_allow),
      .room_o           (room),
      .due_query_valid_i(due_query_valid_i),
      .due_query_i      (due_query_i),
      .due_hit_o        (due_hit),
      .log_valid_o      (log_valid),
      .log_o            (log_evt),
      .loss_o           (loss),
      .err_o            (err),
      .stat_o           (stat)
  );

  // The queue proof takes jobs and decrements at once, which leaves the
  // event timing free and keeps the proof small. The progress proof leaves
  // both free.
`ifndef RHM_FV_PROGRESS
  always_comb begin
    assume (vref_job_ready_i && table_job_ready_i && dec_rcc_ready_i && dec_gct_ready_i);
  end
`endif

  // Observed stream: only REFs reach the queue's dispatch, so ACTs, which
  // only feed the throttle, are left out
  always_comb begin
    if (obs_valid_i) begin
      assume (obs_i.cmd == CMD_REFAB || obs_i.cmd == CMD_REFSB);
    end
  end

  // Rows of the bank by class: rows 0 and 1 go to the row-count cache, 2 and
  // 3 are table neighbors, counted exactly, and 4 to 7 are table rows
  function automatic logic is_exact(input row_t row);
    return row >= row_t'(2);
  endfunction

  function automatic logic is_table(input row_t row);
    return row >= row_t'(4);
  endfunction

  // Jobs in flight, one of each lane for this bank (JOBS_PER_BANK and
  // TABLE_JOBS_PER_BANK are 1). Table rows go only to the table lane, so
  // a row's class names the job that can hold it.
  logic [LANES-1:0] lane_valid;
  logic [LANES-1:0] lane_ready;
  mit_job_t lane_job[LANES];
  logic [LANES-1:0] job_valid_q;
  logic [LANES-1:0] job_taken_q;
  logic [LANES-1:0] job_dec_done_q;
  mit_job_t job_q[LANES];
  logic [LANES-1:0] held_q;
  logic [LANES-1:0] new_job;
  logic [LANES-1:0] job_now_valid;
  mit_job_t job_now[LANES];
  logic new_any;
  mit_job_t new_entry;

  assign lane_valid = {table_job_valid, vref_job_valid};
  assign lane_ready = {table_job_ready_i, vref_job_ready_i};
  assign lane_job[NORMAL] = vref_job;
  assign lane_job[TABLE] = table_job;

  always_ff @(posedge clk_i) begin
    held_q <= {LANES{rst_n}} & lane_valid & ~lane_ready;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      new_job[lane] = rst_n && lane_valid[lane] && !held_q[lane];
      job_now_valid[lane] = new_job[lane] || job_valid_q[lane];
      job_now[lane] = new_job[lane] ? lane_job[lane] : job_q[lane];
    end
    new_any   = new_job != '0;
    new_entry = new_job[TABLE] ? table_job : vref_job;
  end

  // Decrements, on either output, of different rows if in the same cycle
  logic dec_take;
  logic dec_rcc_take;
  logic dec_gct_take;
  dec_t dec_taken;

  assign dec_rcc_take = dec_rcc_valid && dec_rcc_ready_i;
  assign dec_gct_take = dec_gct_valid && dec_gct_ready_i;
  assign dec_take = dec_rcc_take || dec_gct_take;
  assign dec_taken = dec_gct_take ? dec_gct : dec_rcc;

  function automatic logic dec_hits(input row_t row, input epoch_t epoch);
    return (dec_rcc_take && dec_rcc.row == row && dec_rcc.epoch == epoch) ||
        (dec_gct_take && dec_gct.row == row && dec_gct.epoch == epoch);
  endfunction

  // Tracker counts of the current and the previous epoch
  ghost_t count_q[NUM_ROWS];
  ghost_t count_prev_q[NUM_ROWS];
  logic [NUM_ROWS-1:0] current_seen_q;

  // Offers, one register per source: source 0 is the tracker's exact
  // counters (table rows and neighbors), source 1 the row-count cache
  logic [1:0] offer_valid_q;
  cnt_evt_t offer_q[2];
  logic [1:0] offer_pre_dec_q;
  logic [1:0] offer_take;
  logic [1:0] offer_new;
  cnt_evt_t offer_next[2];
  row_t gen_row[2];
  ghost_t gen_count[2];

  assign offers_current = (!offer_valid_q[0] || offer_q[0].epoch == epoch_q) &&
      (!offer_valid_q[1] || offer_q[1].epoch == epoch_q);

  // Acknowledgements owed per source, from the cycle after the decrement. A
  // boundary drops them, because the queue frees a retired job of an earlier
  // epoch without one.
  job_mask_t ack_owed_q[2];
  logic [1:0] ack_rides;

  always_comb begin
    for (int src = 0; src < 2; src++) begin
      ack_rides[src] = offer_new[src] && gen_kind_i[src] != GEN_LATE;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int src = 0; src < 2; src++) begin
      if (!rst_n || (boundary_req_i && boundary_ok)) begin
        ack_owed_q[src] <= '0;
      end else begin
        ack_owed_q[src] <= (ack_rides[src] ? '0 : ack_owed_q[src]) |
            ((src == 0 && dec_gct_take && dec_gct.epoch == epoch_q) ?
             job_mask_t'(1) << dec_gct.id : '0) |
            ((src == 1 && dec_rcc_take && dec_rcc.epoch == epoch_q) ?
             job_mask_t'(1) << dec_rcc.id : '0);
      end
    end
  end

  always_comb begin
    for (int src = 0; src < 2; src++) begin
      cnt_valid[src] = offer_valid_q[src];
      cnt[src] = offer_q[src];
      offer_take[src] = offer_valid_q[src] && cnt_ready[src];
      gen_row[src] = (src == 0) ? (gen_neighbor_i ? row_t'({2'b01, gen_row_i[src][0]}) :
          row_t'({1'b1, gen_row_i[src]})) : row_t'(gen_row_i[src][0]);
      offer_new[src] = rst_n && gen_i[src] && (!offer_valid_q[src] || offer_take[src]);
      gen_count[src] = (gen_kind_i[src] == GEN_LATE) ? count_prev_q[gen_row[src]] :
          count_q[gen_row[src]];
      if (gen_kind_i[src] != GEN_REPORT) begin
        gen_count[src] = gen_count[src] + ghost_t'(1);
      end
      offer_next[src] = '0;
      offer_next[src].row = gen_row[src];
      offer_next[src].count = count_t'(gen_count[src]);
      offer_next[src].epoch = (gen_kind_i[src] == GEN_LATE) ? epoch_q - epoch_t'(1) : epoch_q;
      offer_next[src].table_row = is_table(gen_row[src]);
      offer_next[src].exact = src == 0;
      offer_next[src].ack = ack_rides[src] ? ack_owed_q[src] : '0;
      if (gen_kind_i[src] == GEN_ACK) begin
        offer_next[src].count = '0;
        offer_next[src].epoch = epoch_q;
        offer_next[src].ack_only = 1'b1;
      end
    end
  end

  // Rules of a new event: no count past the ghost width, late reports only
  // just after a boundary and before the row's first event of the new epoch,
  // no event of the new epoch in its first three cycles (the tracker's
  // pipeline), and an event made after the decrement of a job in flight stays
  // below that job's count and the threshold (the throttle's bound)
  always_comb begin
    for (int src = 0; src < 2; src++) begin
      if (offer_new[src] && gen_kind_i[src] == GEN_ACK) begin
        assume (ack_owed_q[src] != '0);
      end else if (offer_new[src]) begin
        if (gen_kind_i[src] != GEN_REPORT) begin
          assume (gen_count[src] != '0);
        end
        if (gen_kind_i[src] == GEN_LATE) begin
          assume (epoch_q != '0 && since_boundary_q <= 4'd8 && !current_seen_q[gen_row[src]]);
        end else begin
          assume (since_boundary_q >= 4'd3 && !boundary_q);
          for (int lane = 0; lane < LANES; lane++) begin
            if (job_valid_q[lane] && job_dec_done_q[lane] && job_q[lane].row == gen_row[src] &&
                job_q[lane].epoch == epoch_q) begin
              assume (count_t'(gen_count[src]) < job_q[lane].count &&
                      count_t'(gen_count[src]) < thr_q.t_h);
            end
          end
        end
      end
    end
    assume (!(offer_new[0] && offer_new[1] && gen_row[0] == gen_row[1]));
  end

  // Budget of each trace, which keeps the search on timing rather than on
  // long event patterns
  logic [3:0] events_q;
  logic [3:0] boundaries_q;
  logic [1:0] counted_new;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      events_q     <= '0;
      boundaries_q <= '0;
    end else begin
      events_q     <= events_q + 4'(counted_new[0]) + 4'(counted_new[1]);
      boundaries_q <= boundaries_q + 4'(boundary_q);
    end
  end

  // An acknowledgement alone is not counted, and in the progress proof it
  // comes as soon as its source's register is free
  always_comb begin
    for (int src = 0; src < 2; src++) begin
      counted_new[src] = offer_new[src] && gen_kind_i[src] != GEN_ACK;
`ifdef RHM_FV_PROGRESS
      if (rst_n && ack_owed_q[src] != '0 && (!offer_valid_q[src] || offer_take[src])) begin
        assume (gen_i[src]);
      end
`endif
    end
    assume (events_q + 4'(counted_new[0]) + 4'(counted_new[1]) <= 4'(MAX_EVENTS));
    if (boundary_req_i) begin
      assume (boundaries_q < 4'(MAX_BOUNDARIES));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      offer_valid_q   <= '0;
      offer_pre_dec_q <= '0;
      current_seen_q  <= '0;
      for (int row = 0; row < NUM_ROWS; row++) begin
        count_q[row]      <= '0;
        count_prev_q[row] <= '0;
      end
    end else begin
      // Decrements of the current epoch
      if (dec_rcc_take && dec_rcc.epoch == epoch_q) begin
        count_q[dec_rcc.row] <= (count_t'(count_q[dec_rcc.row]) > dec_rcc.amount) ?
            count_q[dec_rcc.row] - ghost_t'(dec_rcc.amount) : '0;
      end
      if (dec_gct_take && dec_gct.epoch == epoch_q) begin
        count_q[dec_gct.row] <= (count_t'(count_q[dec_gct.row]) > dec_gct.amount) ?
            count_q[dec_gct.row] - ghost_t'(dec_gct.amount) : '0;
      end
      for (int src = 0; src < 2; src++) begin
        if (offer_take[src]) begin
          offer_valid_q[src] <= 1'b0;
        end
        if (offer_valid_q[src] && !offer_take[src] && dec_hits(
                offer_q[src].row, offer_q[src].epoch
            )) begin
          offer_pre_dec_q[src] <= 1'b1;
        end
        if (offer_new[src]) begin
          offer_valid_q[src]   <= 1'b1;
          offer_q[src]         <= offer_next[src];
          offer_pre_dec_q[src] <= 1'b0;
          if (gen_kind_i[src] == GEN_LATE) begin
            count_prev_q[gen_row[src]] <= gen_count[src];
          end else if (gen_kind_i[src] != GEN_ACK) begin
            count_q[gen_row[src]] <= gen_count[src];
            current_seen_q[gen_row[src]] <= 1'b1;
          end
        end
      end
      if (boundary_req_i && boundary_ok) begin
        current_seen_q <= '0;
        for (int row = 0; row < NUM_ROWS; row++) begin
          count_prev_q[row] <= count_q[row];
          count_q[row]      <= '0;
        end
      end
    end
  end

  // Events taken, with the count the queue should keep. An event whose count
  // does not yet reflect the decrement of the job in flight for its row loses
  // that job's count, or is dropped below it. The tracker drops decrements of
  // an earlier epoch, so there every event is reduced while the job is in
  // flight.
  logic take_valid;
  cnt_evt_t take_evt;
  int unsigned take_lane;
  mit_job_t take_job;
  logic take_stale;
  logic take_drop;
  count_t take_count;
  logic take_due;

  always_comb begin
    take_valid = 1'b0;
    take_evt   = '0;
    take_lane  = NORMAL;
    take_stale = 1'b0;
    for (int src = 0; src < 2; src++) begin
      if (offer_take[src] && !offer_q[src].ack_only) begin
        take_valid = 1'b1;
        take_evt = offer_q[src];
        take_lane = is_table(offer_q[src].row) ? TABLE : NORMAL;
        take_stale = job_now_valid[take_lane] && job_now[take_lane].row == offer_q[src].row &&
            job_now[take_lane].epoch == offer_q[src].epoch &&
            (!job_dec_done_q[take_lane] || offer_pre_dec_q[src] || offer_q[src].epoch != epoch_q ||
             new_job[take_lane]);
      end
    end
    take_job   = job_now[take_lane];
    take_drop  = take_stale && take_evt.count < take_job.count;
    take_count = take_stale ? take_evt.count - take_job.count : take_evt.count;
    take_due   = take_count >= threshold_of(take_evt.epoch) && take_count != '0;
  end

  // Shadow of the due rows. A row is owed a dispatch once the queue has
  // taken a due event of it, and the dispatch settles every earlier event of
  // the row, whatever its epoch, because the refresh comes after it. Events
  // taken in the last two cycles before a dispatch may still be reduced by it
  // or, for another epoch, removed with its slot: a due one of the job's
  // epoch stays owed after its reduction, and one of another epoch may be
  // dispatched again but need not be.
  logic [NUM_ROWS-1:0] owed_q;
  logic [NUM_ROWS-1:0] allowed_q;
  epoch_t owed_epoch_q[NUM_ROWS];
  logic [NUM_ROWS-1:0] owed_next;
  logic [NUM_ROWS-1:0] allowed_next;
  epoch_t owed_epoch_next[NUM_ROWS];
  logic [NUM_ROWS-1:0] allowed_before_q[2];

  // Events taken in the last two cycles
  logic [1:0] recent_valid_q;
  cnt_evt_t recent_q[2];
  logic [1:0] recent_drop_q;
  count_t recent_count_q[2];
  logic [1:0] recent_due_q;

  // A row after its dispatch. The latest event of the job's epoch decides
  // whether it stays owed. A due event of another epoch taken in the cycle of
  // the dispatch reaches the slot after the removal, so it stays owed too.
  typedef struct packed {
    logic   owed;
    logic   allowed;
    epoch_t epoch;
  } after_t;

  logic [1:0] recent_hit;
  after_t after_full;

  function automatic after_t after_dispatch(input logic [1:0] recent_hit, input logic take_hit);
    logic   same_owed;
    logic   other_due;
    logic   take_owed;
    after_t after;
    same_owed = 1'b0;
    other_due = 1'b0;
    take_owed = 1'b0;
    for (int age = 1; age >= 0; age--) begin
      if (recent_hit[age]) begin
        if (recent_q[age].epoch == new_entry.epoch) begin
          same_owed = recent_count_q[age] >= new_entry.count &&
              recent_count_q[age] - new_entry.count >= threshold_of(new_entry.epoch);
        end else begin
          other_due = other_due || recent_due_q[age];
        end
      end
    end
    if (take_hit) begin
      if (take_evt.epoch == new_entry.epoch) begin
        same_owed = take_due;
      end else begin
        take_owed = take_due;
      end
    end
    after.owed = same_owed || take_owed;
    after.allowed = after.owed || other_due;
    after.epoch = (same_owed || !take_owed) ? new_entry.epoch : take_evt.epoch;
    return after;
  endfunction

  always_comb begin
    for (int row = 0; row < NUM_ROWS; row++) begin
      owed_next[row] = owed_q[row];
      allowed_next[row] = allowed_q[row];
      owed_epoch_next[row] = owed_epoch_q[row];
    end
    if (take_valid && !take_drop) begin
      if (take_due) begin
        if (!(owed_q[take_evt.row] && owed_epoch_q[take_evt.row] == epoch_q &&
              take_evt.epoch != epoch_q)) begin
          owed_next[take_evt.row] = 1'b1;
          allowed_next[take_evt.row] = 1'b1;
          owed_epoch_next[take_evt.row] = take_evt.epoch;
        end
      end else if (owed_q[take_evt.row] && owed_epoch_q[take_evt.row] == take_evt.epoch) begin
        owed_next[take_evt.row] = 1'b0;
      end
    end

    for (int age = 0; age < 2; age++) begin
      recent_hit[age] = recent_valid_q[age] && !recent_drop_q[age] &&
          recent_q[age].row == new_entry.row;
    end
    after_full =
        after_dispatch(recent_hit, take_valid && !take_drop && take_evt.row == new_entry.row);
    if (new_any) begin
      owed_next[new_entry.row] = after_full.owed;
      allowed_next[new_entry.row] = after_full.allowed;
      owed_epoch_next[new_entry.row] = after_full.epoch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      owed_q              <= '0;
      allowed_q           <= '0;
      allowed_before_q[0] <= '0;
      allowed_before_q[1] <= '0;
      recent_valid_q      <= '0;
      for (int row = 0; row < NUM_ROWS; row++) begin
        owed_epoch_q[row] <= '0;
      end
    end else begin
      owed_q              <= owed_next;
      allowed_q           <= allowed_next;
      allowed_before_q[0] <= allowed_q;
      allowed_before_q[1] <= allowed_before_q[0];
      for (int row = 0; row < NUM_ROWS; row++) begin
        owed_epoch_q[row] <= owed_epoch_next[row];
      end
      recent_valid_q[1] <= recent_valid_q[0];
      recent_q[1]       <= recent_q[0];
      recent_drop_q[1]  <= recent_drop_q[0];
      recent_count_q[1] <= recent_count_q[0];
      recent_due_q[1]   <= recent_due_q[0];
      recent_valid_q[0] <= take_valid && !new_any;
      recent_q[0]       <= take_evt;
      recent_drop_q[0]  <= take_drop;
      recent_count_q[0] <= take_count;
      recent_due_q[0]   <= take_due;
      if (new_any) begin
        recent_valid_q[1] <= 1'b0;
      end
    end
  end

  // The same shadow for one watched row, any row the proof picks, which is
  // what the dispatch check reads. One row keeps the proof small.
  row_t watch_row_q;
  logic watch_owed_q;
  logic watch_allowed_q;
  epoch_t watch_epoch_q;
  logic [3:0] watch_allowed_before_q;
  logic watch_owed_next;
  logic watch_allowed_next;
  epoch_t watch_epoch_next;
  logic [1:0] watch_recent_q;
  logic watch_take;
  logic watch_job;
  after_t after_watch;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      watch_row_q <= watch_row_i;
    end
  end

  assign watch_take = take_valid && !take_drop && take_evt.row == watch_row_q;
  assign watch_job  = new_any && new_entry.row == watch_row_q;

  always_comb begin
    watch_owed_next = watch_owed_q;
    watch_allowed_next = watch_allowed_q;
    watch_epoch_next = watch_epoch_q;
    if (watch_take) begin
      if (take_due) begin
        if (!(watch_owed_q && watch_epoch_q == epoch_q && take_evt.epoch != epoch_q)) begin
          watch_owed_next = 1'b1;
          watch_allowed_next = 1'b1;
          watch_epoch_next = take_evt.epoch;
        end
      end else if (watch_owed_q && watch_epoch_q == take_evt.epoch) begin
        watch_owed_next = 1'b0;
      end
    end
    after_watch = after_dispatch(watch_recent_q & ~recent_drop_q, watch_take);
    if (watch_job) begin
      watch_owed_next = after_watch.owed;
      watch_allowed_next = after_watch.allowed;
      watch_epoch_next = after_watch.epoch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      watch_owed_q           <= 1'b0;
      watch_allowed_q        <= 1'b0;
      watch_epoch_q          <= '0;
      watch_allowed_before_q <= '0;
      watch_recent_q         <= '0;
    end else begin
      watch_owed_q <= watch_owed_next;
      watch_allowed_q <= watch_allowed_next;
      watch_epoch_q <= watch_epoch_next;
      watch_allowed_before_q <= {watch_allowed_before_q[2:0], watch_allowed_q};
      watch_recent_q <= {
        watch_recent_q[0] && !new_any, take_valid && !new_any && take_evt.row == watch_row_q
      };
    end
  end

  // Job bookkeeping and retirement. A job retires after its decrement, once
  // no event made before that decrement is still on its way to the queue.
  // Both lanes retire through vref_done, one job a cycle.
  logic [1:0] stale_recent_q[LANES];
  logic [LANES-1:0] retire_ok;
  logic [LANES-1:0] offer_old;
  logic [LANES-1:0] job_dec_now;
  logic [LANES-1:0] retire;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      offer_old[lane] = (offer_valid_q[0] && offer_pre_dec_q[0] &&
                         offer_q[0].row == job_q[lane].row) ||
          (offer_valid_q[1] && offer_pre_dec_q[1] && offer_q[1].row == job_q[lane].row);
      retire_ok[lane] = job_valid_q[lane] && job_taken_q[lane] && job_dec_done_q[lane] &&
          !offer_old[lane] && stale_recent_q[lane] == '0;
      job_dec_now[lane] = job_now_valid[lane] && dec_hits(job_now[lane].row, job_now[lane].epoch);
    end
    retire = '0;
    retire[retire_lane_i] = retire_i && retire_ok[retire_lane_i];
  end

  assign vref_done_valid = retire != '0;
  assign vref_done_id = job_q[retire_lane_i].id;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n) begin
        job_valid_q[lane]    <= 1'b0;
        job_taken_q[lane]    <= 1'b0;
        job_dec_done_q[lane] <= 1'b0;
        job_q[lane]          <= '0;
        stale_recent_q[lane] <= '0;
      end else begin
        stale_recent_q[lane] <= {
          stale_recent_q[lane][0], take_valid && take_stale && take_lane == lane
        };
        if (new_job[lane]) begin
          job_valid_q[lane]    <= 1'b1;
          job_q[lane]          <= lane_job[lane];
          job_taken_q[lane]    <= lane_ready[lane];
          job_dec_done_q[lane] <= job_dec_now[lane];
        end else begin
          if (lane_valid[lane] && lane_ready[lane]) begin
            job_taken_q[lane] <= 1'b1;
          end
          if (job_dec_now[lane]) begin
            job_dec_done_q[lane] <= 1'b1;
          end
          if (retire[lane]) begin
            job_valid_q[lane] <= 1'b0;
          end
        end
      end
    end
  end

  // Free and quiet cycles of the bank: no job in flight, the outputs ready,
  // and no event taken in this or the last three cycles
  logic [3:0] take_history_q;
  logic bank_free;
  logic any_owed;
  logic [4:0] progress_q;
  logic [4:0] wait_q[NUM_ROWS];

  assign bank_free = rst_n && job_valid_q == '0 && !new_any && vref_job_ready_i &&
      table_job_ready_i && !dec_rcc_valid && !dec_gct_valid && take_history_q == '0 &&
      !take_valid && !boundary_q;
  assign any_owed = |owed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      take_history_q <= '0;
      progress_q     <= '0;
      for (int row = 0; row < NUM_ROWS; row++) begin
        wait_q[row] <= '0;
      end
    end else begin
      take_history_q <= {take_history_q[2:0], take_valid};
      if (new_any || !any_owed) begin
        progress_q <= '0;
      end else if (bank_free) begin
        progress_q <= progress_q + 5'd1;
      end
      for (int row = 0; row < NUM_ROWS; row++) begin
        if (!owed_q[row] || (new_any && new_entry.row == row_t'(row))) begin
          wait_q[row] <= '0;
        end else if (bank_free && wait_q[row] != 5'd31) begin
          wait_q[row] <= wait_q[row] + 5'd1;
        end
      end
    end
  end

  // Properties, as immediate assertions for the proof
  logic dispatch_owed;
  logic dec_matches;
  logic wait_bounded;

  // The dispatch was chosen from a summary up to two cycles old
  assign dispatch_owed = !watch_job || new_entry.proactive || watch_allowed_q ||
      watch_allowed_before_q[1:0] != '0;

  // The bank's registered summaries, of each lane, are the only internal
  // signals the harness reads. Each shows a due row only while it is owed or
  // was up to four cycles ago (an event takes four cycles to reach the
  // summary, and a dispatch's removal two). This catches a stale due slot
  // before its second dispatch.
  logic summary_owed;
  logic table_summary_owed;

  assign summary_owed = !(u_mitq.summary[0].valid && u_mitq.summary[0].due &&
                          !u_mitq.stale[0] && u_mitq.summary[0].row == watch_row_q) ||
      watch_allowed_q || watch_allowed_before_q != '0;
  assign table_summary_owed = !(u_mitq.table_summary[0].valid && u_mitq.table_summary[0].due &&
                                !u_mitq.table_stale[0] &&
                                u_mitq.table_summary[0].row == watch_row_q) ||
      watch_allowed_q || watch_allowed_before_q != '0;

  // A decrement matches the job in flight of its row's lane, and goes to the
  // tracker's own counters exactly for exact rows
  function automatic logic dec_of_job(input dec_t dec, input logic to_gct);
    int unsigned lane;
    lane = is_table(dec.row) ? TABLE : NORMAL;
    return job_now_valid[lane] && dec.row == job_now[lane].row &&
        dec.epoch == job_now[lane].epoch && dec.amount == job_now[lane].count &&
        to_gct == is_exact(
        dec.row
    );
  endfunction

  assign dec_matches = (!dec_rcc_take || dec_of_job(
      dec_rcc, 1'b0
  )) && (!dec_gct_take || dec_of_job(
      dec_gct, 1'b1
  ));

  always_comb begin
    wait_bounded = 1'b1;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (wait_q[row] >= 5'(WAIT_CYCLES)) begin
        wait_bounded = 1'b0;
      end
    end
  end

  // The queue proof checks the dispatches and decrements, and the progress
  // proof the bounds, because the two together take far longer
  always_comb begin
    if (rst_n) begin
`ifndef RHM_FV_PROGRESS
      // A due dispatch only for a row owed one, once per due event
      assert (dispatch_owed);
      assert (summary_owed);
      assert (table_summary_owed);
      // One job of each lane per bank, one dispatch a cycle
      assert ((new_job & job_valid_q) == '0);
      assert (new_job != 2'b11);
      // Table rows only on the table lane
      assert (!new_job[NORMAL] || !is_table(vref_job.row));
      assert (!new_job[TABLE] || is_table(table_job.row));
      // Every decrement is the job's own, on its class
      assert (dec_matches);
      // No job to the quarantine hook, and no loss
      assert (!quar_job_valid && loss == '0);
`else
      // A free bank with a due row dispatches in time
      assert (progress_q < 5'(PROGRESS_CYCLES));
      // Every due row is dispatched in time
      assert (wait_bounded);
`endif
    end
  end

`ifdef RHM_FV_COVER
  // Reach checks of the queue proof's depth: a lane dispatches a due row,
  // the job retires, and the lane dispatches a due row again. The second
  // cover asks for the same row, which needs a second due event of it.
  logic [LANES-1:0] first_done_q;
  logic [LANES-1:0] first_retired_q;
  row_t first_row_q[LANES];
  logic [LANES-1:0] again;
  logic [LANES-1:0] again_same_row;

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n) begin
        first_done_q[lane]    <= 1'b0;
        first_retired_q[lane] <= 1'b0;
        first_row_q[lane]     <= '0;
      end else begin
        if (new_job[lane] && !lane_job[lane].proactive && !first_done_q[lane]) begin
          first_done_q[lane] <= 1'b1;
          first_row_q[lane]  <= lane_job[lane].row;
        end
        if (retire[lane] && first_done_q[lane]) begin
          first_retired_q[lane] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      again[lane] = new_job[lane] && !lane_job[lane].proactive && first_retired_q[lane];
      again_same_row[lane] = again[lane] && lane_job[lane].row == first_row_q[lane];
    end
    if (rst_n) begin
      cover (again != '0);
      cover (again_same_row != '0);
    end
  end
`endif

endmodule
