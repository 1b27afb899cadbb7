// Queue properties of the mitigation proof, as concurrent assertions bound
// into rhm_mitq in the top-level testbench
//
// A due row is dispatched only once per due event, a bank never has more jobs
// than JOBS_PER_BANK and table jobs than TABLE_JOBS_PER_BANK, and each
// decrement carries its job's row, epoch and count on the class of its row
// (the tracker's own counters for exact rows, the cache for the others). The simulation cannot see which events are
// stale, so a due event here is any event at or above the threshold of its epoch and row class
// before the reduction, which makes the first check looser than the proof's.
module rhm_mitq_sva
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input epoch_info_t epoch_i,
    input thr_t        thr_i,

    input logic     [NUM_CNT_SRC-1:0] cnt_valid_i,
    input logic     [NUM_CNT_SRC-1:0] cnt_ready_o,
    input cnt_evt_t [NUM_CNT_SRC-1:0] cnt_i,

    input logic dec_rcc_valid_o,
    input logic dec_rcc_ready_i,
    input dec_t dec_rcc_o,
    input logic dec_gct_valid_o,
    input logic dec_gct_ready_i,
    input dec_t dec_gct_o,

    input logic     vref_job_valid_o,
    input logic     vref_job_ready_i,
    input mit_job_t vref_job_o,
    input logic     vref_done_valid_i,
    input job_id_t  vref_done_id_i,
    input logic     quar_job_valid_o,
    input logic     quar_job_ready_i,
    input mit_job_t quar_job_o,
    input logic     table_job_valid_o,
    input logic     table_job_ready_i,
    input mit_job_t table_job_o
);

  localparam int unsigned NUM_ROWS = NUM_BANKS * ROWS_PER_BANK;

  typedef logic [$clog2(NUM_ROWS)-1:0] index_t;

  function automatic index_t index_of(input bank_t bank, input row_t row);
    return index_t'({bank, row});
  endfunction

  // Threshold of an event's epoch, as the queue takes it
  epoch_t epoch_q;
  count_t threshold_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q          <= '0;
      threshold_prev_q <= '0;
    end else begin
      epoch_q <= epoch_i.epoch;
      if (epoch_i.boundary) begin
        threshold_prev_q <= thr_i.t_h;
      end
    end
  end

  function automatic count_t threshold_of(input epoch_t epoch, input logic table_row);
    int t_h;
    t_h = (epoch == epoch_q || epoch == epoch_q + epoch_t'(1)) ? int'(thr_i.t_h) :
        int'(threshold_prev_q);
    // Table rows are due META_EARLY_ACTS sooner, from 1 at the lowest
    if (table_row && t_h > 0) begin
      t_h = (t_h - int'(META_EARLY_ACTS) < 1) ? 1 : t_h - int'(META_EARLY_ACTS);
    end
    return count_t'(t_h);
  endfunction

  // New jobs: a job register shows a job from the cycle after its dispatch
  logic vref_held_q;
  logic quar_held_q;
  logic table_held_q;
  logic new_vref;
  logic new_quar;
  logic new_table;
  logic new_any;
  mit_job_t new_job;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vref_held_q  <= 1'b0;
      quar_held_q  <= 1'b0;
      table_held_q <= 1'b0;
    end else begin
      vref_held_q  <= vref_job_valid_o && !vref_job_ready_i;
      quar_held_q  <= quar_job_valid_o && !quar_job_ready_i;
      table_held_q <= table_job_valid_o && !table_job_ready_i;
    end
  end

  assign new_vref = vref_job_valid_o && !vref_held_q;
  assign new_quar = quar_job_valid_o && !quar_held_q;
  assign new_table = table_job_valid_o && !table_held_q;
  assign new_any = new_vref || new_quar || new_table;
  assign new_job = new_vref ? vref_job_o : (new_table ? table_job_o : quar_job_o);

  // Exact rows, as their count events mark them
  bit exact_q[NUM_ROWS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (exact_q[row]) begin
        exact_q[row] <= 1'b0;
      end
    end else begin
      for (int src = 0; src < NUM_CNT_SRC; src++) begin
        if (cnt_valid_i[src] && cnt_ready_o[src]) begin
          exact_q[index_of(cnt_i[src].bank, cnt_i[src].row)] <= cnt_i[src].exact;
        end
      end
    end
  end

  // Rows that a due event allows one dispatch. A dispatch is chosen from a
  // summary up to two cycles old, so a row cleared by a dispatch in the last
  // two cycles is still allowed, and an event taken in the two cycles before
  // a dispatch allows the row again after it.
  bit allowed_q[NUM_ROWS];
  logic [1:0] cleared_valid_q;
  index_t cleared_index_q[2];
  logic [1:0] recent_valid_q;
  index_t recent_index_q[2];
  logic [1:0] recent_due_q;

  function automatic logic event_due(input cnt_evt_t evt);
    return evt.count != '0 && evt.count >= threshold_of(evt.epoch, evt.table_row);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (allowed_q[row]) begin
        allowed_q[row] <= 1'b0;
      end
      cleared_valid_q <= '0;
      recent_valid_q  <= '0;
    end else begin
      cleared_valid_q <= {cleared_valid_q[0], new_any};
      cleared_index_q[1] <= cleared_index_q[0];
      cleared_index_q[0] <= index_of(new_job.bank, new_job.row);
      if (new_any) begin
        allowed_q[index_of(new_job.bank, new_job.row)] <= 1'b0;
      end
      for (int age = 0; age < 2; age++) begin
        if (new_any && recent_valid_q[age] && recent_due_q[age] && recent_index_q[age] == index_of(
                new_job.bank, new_job.row
            )) begin
          allowed_q[recent_index_q[age]] <= 1'b1;
        end
      end
      for (int src = 0; src < NUM_CNT_SRC; src++) begin
        if (cnt_valid_i[src] && cnt_ready_o[src] && event_due(cnt_i[src])) begin
          allowed_q[index_of(cnt_i[src].bank, cnt_i[src].row)] <= 1'b1;
        end
      end
      recent_valid_q[1] <= recent_valid_q[0];
      recent_index_q[1] <= recent_index_q[0];
      recent_due_q[1]   <= recent_due_q[0];
      recent_valid_q[0] <= 1'b0;
      for (int src = 0; src < NUM_CNT_SRC; src++) begin
        if (cnt_valid_i[src] && cnt_ready_o[src]) begin
          recent_valid_q[0] <= 1'b1;
          recent_index_q[0] <= index_of(cnt_i[src].bank, cnt_i[src].row);
          recent_due_q[0]   <= event_due(cnt_i[src]);
        end
      end
    end
  end

  function automatic logic was_allowed(input mit_job_t job);
    index_t index;
    index = index_of(job.bank, job.row);
    return job.proactive || allowed_q[index] || (cleared_valid_q[0] && cleared_index_q[0] == index) ||
        (cleared_valid_q[1] && cleared_index_q[1] == index);
  endfunction

  // Jobs in flight per bank and lane, by id. Ids from JOB_SLOTS up belong to
  // the table lane, and every job retires through vref_done.
  logic [ALL_JOB_SLOTS-1:0] id_busy_q;
  bank_t id_bank_q[ALL_JOB_SLOTS];
  int unsigned bank_jobs_q[NUM_BANKS];
  int unsigned table_jobs_q[NUM_BANKS];
  logic done_known;
  logic done_table;

  assign done_known = vref_done_valid_i && 32'(vref_done_id_i) < ALL_JOB_SLOTS &&
      id_busy_q[vref_done_id_i];
  assign done_table = 32'(vref_done_id_i) >= JOB_SLOTS;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_jobs_q[bank]  <= 0;
        table_jobs_q[bank] <= 0;
      end
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_jobs_q[bank] <= bank_jobs_q[bank] +
            ((new_vref && vref_job_o.bank == bank_t'(bank)) ? 1 : 0) +
            ((new_quar && quar_job_o.bank == bank_t'(bank)) ? 1 : 0) -
            ((done_known && !done_table && id_bank_q[vref_done_id_i] == bank_t'(bank)) ? 1 : 0);
        table_jobs_q[bank] <= table_jobs_q[bank] +
            ((new_table && table_job_o.bank == bank_t'(bank)) ? 1 : 0) -
            ((done_known && done_table && id_bank_q[vref_done_id_i] == bank_t'(bank)) ? 1 : 0);
      end
      if (done_known) begin
        id_busy_q[vref_done_id_i] <= 1'b0;
      end
      if (new_any) begin
        id_busy_q[new_job.id] <= 1'b1;
        id_bank_q[new_job.id] <= new_job.bank;
      end
    end
  end

  // Decrements expected per class, in dispatch order
  dec_t gct_expect_q[$];
  dec_t rcc_expect_q[$];
  dec_t gct_expect;
  dec_t rcc_expect;

  function automatic dec_t dec_of(input mit_job_t job);
    dec_t dec;
    dec.id = job.id;
    dec.bank = job.bank;
    dec.row = job.row;
    dec.amount = job.count;
    dec.epoch = job.epoch;
    return dec;
  endfunction

  // The decrement shows with its job, so a job of this cycle is the one
  // expected when none is queued
  logic gct_expect_any;
  logic rcc_expect_any;
  logic new_to_gct;
  logic new_to_rcc;

  assign new_to_gct = new_any && exact_q[index_of(new_job.bank, new_job.row)];
  assign new_to_rcc = new_any && !exact_q[index_of(new_job.bank, new_job.row)];

  always_comb begin
    gct_expect_any = gct_expect_q.size() != 0 || new_to_gct;
    rcc_expect_any = rcc_expect_q.size() != 0 || new_to_rcc;
    gct_expect = (gct_expect_q.size() != 0) ? gct_expect_q[0] : dec_of(new_job);
    rcc_expect = (rcc_expect_q.size() != 0) ? rcc_expect_q[0] : dec_of(new_job);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gct_expect_q.delete();
      rcc_expect_q.delete();
    end else begin
      if (new_to_gct) begin
        gct_expect_q.push_back(dec_of(new_job));
      end
      if (new_to_rcc) begin
        rcc_expect_q.push_back(dec_of(new_job));
      end
      if (dec_gct_valid_o && dec_gct_ready_i && gct_expect_any) begin
        void'(gct_expect_q.pop_front());
      end
      if (dec_rcc_valid_o && dec_rcc_ready_i && rcc_expect_any) begin
        void'(rcc_expect_q.pop_front());
      end
    end
  end

  MitqDispatchAllowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_any |-> was_allowed(new_job))
  else $error("%m: a due row was dispatched without a due event since its last dispatch");

  MitqJobsPerBank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((new_vref |-> bank_jobs_q[vref_job_o.bank] < JOBS_PER_BANK) and
       (new_table |-> table_jobs_q[table_job_o.bank] < TABLE_JOBS_PER_BANK)))
  else $error("%m: a bank was given a job of a lane while it had its lane's limit in flight");

  MitqOneDispatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({new_vref, new_quar, new_table}))
  else $error("%m: two jobs were dispatched in one cycle");

  MitqDecrementGct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_gct_valid_o |-> (gct_expect_any && dec_gct_o == gct_expect))
  else $error("%m: a decrement of an exact row does not match its job");

  MitqDecrementRcc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_rcc_valid_o |-> (rcc_expect_any && dec_rcc_o == rcc_expect))
  else $error("%m: a cache decrement does not match its job");

endmodule
