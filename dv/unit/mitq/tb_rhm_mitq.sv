// rhm_mitq against models of the tracker, the victim refresh engine and the scheduler
//
// TB_TEST picks the case: queue (ordering, replacement, proactive dispatch at
// REF), round_robin, epoch (pending mitigations across a boundary), chain (the
// fail-safe refresh chain of four seeds), bound and bound_slow (hammering
// with the act_allow bound measured per row), quar (jobs through the
// quarantine hook), parity (a slot word read with bad parity), table_hold
// (other rows while every table id is held), reset.
// TB_SLACK and TB_BLAST2 set the thresholds, and +seed=N picks the random
// stream.
`define TB_STRING(text) `"text`"
`ifndef TB_TEST
`define TB_TEST bound
`endif
`ifndef TB_SLACK
`define TB_SLACK 9
`endif
`ifndef TB_BLAST2
`define TB_BLAST2 1
`endif

module tb_rhm_mitq;

  import rhm_cfg_pkg::*;
  import rhm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 300000;

  logic clk = 1'b0;
  logic rst_ni;
  logic obs_valid;
  obs_t obs;
  epoch_info_t epoch_info;
  thr_t thr;
  logic [NUM_CNT_SRC-1:0] cnt_valid;
  logic [NUM_CNT_SRC-1:0] cnt_ready;
  cnt_evt_t [NUM_CNT_SRC-1:0] cnt;
  logic dec_rcc_valid, dec_rcc_ready;
  dec_t dec_rcc;
  logic dec_gct_valid, dec_gct_ready;
  dec_t dec_gct;
  logic vref_job_valid, vref_job_ready;
  mit_job_t vref_job;
  logic vref_done_valid;
  job_id_t vref_done_id;
  logic quar_job_valid;
  mit_job_t quar_job;
  logic quar_take;
  logic table_job_valid, table_job_ready;
  mit_job_t table_job;
  unres_t [NUM_BANKS-1:0] unres_gct;
  unres_t [NUM_BANKS-1:0] unres_rcc;
  logic [NUM_RANKS-1:0] fifo_hold;
  logic [NUM_BANKS-1:0] prac_hold;
  logic [NUM_BANKS-1:0] act_allow;
  logic due_query_valid;
  row_addr_t due_query;
  logic due_hit;
  logic log_valid;
  log_evt_t log_evt;
  loss_vec_t loss;
  err_vec_t err;
  stat_vec_t stat;
  logic [NUM_BANKS-1:0] room;

  always #5 clk = ~clk;

  rhm_mitq dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .obs_valid_i      (obs_valid),
      .obs_i            (obs),
      .epoch_i          (epoch_info),
      .thr_i            (thr),
      .cnt_valid_i      (cnt_valid),
      .cnt_ready_o      (cnt_ready),
      .cnt_i            (cnt),
      .dec_rcc_valid_o  (dec_rcc_valid),
      .dec_rcc_ready_i  (dec_rcc_ready),
      .dec_rcc_o        (dec_rcc),
      .dec_gct_valid_o  (dec_gct_valid),
      .dec_gct_ready_i  (dec_gct_ready),
      .dec_gct_o        (dec_gct),
      .vref_job_valid_o (vref_job_valid),
      .vref_job_ready_i (vref_job_ready),
      .vref_job_o       (vref_job),
      .vref_done_valid_i(vref_done_valid),
      .vref_done_id_i   (vref_done_id),
      .table_job_valid_o(table_job_valid),
      .table_job_ready_i(table_job_ready),
      .table_job_o      (table_job),
      .quar_job_valid_o (quar_job_valid),
      .quar_job_ready_i (1'b1),
      .quar_job_take_i  (quar_take),
      .quar_job_o       (quar_job),
      .unres_gct_i      (unres_gct),
      .unres_rcc_i      (unres_rcc),
      .fifo_hold_i      (fifo_hold),
      .prac_hold_i      (prac_hold),
      .act_allow_o      (act_allow),
      .room_o           (room),
      .due_query_valid_i(due_query_valid),
      .due_query_i      (due_query),
      .due_hit_o        (due_hit),
      .log_valid_o      (log_valid),
      .log_o            (log_evt),
      .loss_o           (loss),
      .err_o            (err),
      .stat_o           (stat)
  );

  string test_name;
  bit verbose;
  int unsigned seed;
  int unsigned errors;
  longint unsigned cycle;
  bit in_reset;

  function automatic void fail(string text);
    $error("cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic int key_of(int bank, int row);
    return bank * ROWS_PER_BANK + row;
  endfunction

  // Thresholds, as the register block computes them
  int t_h;
  int n_pro;
  int slack;
  bit blast2;
  int plusarg;
  int unsigned epoch_now;

  // ---------------------------------------------------------------------
  // Tracker model: exact counts per row and epoch, in-order per row, with a
  // random resolution latency; decrements of an earlier epoch are dropped
  // ---------------------------------------------------------------------
  typedef struct {
    bit is_dec;
    int id;
    int key;
    int amount;
    int unsigned epoch;
    longint unsigned ready_at;
    longint unsigned obs_cycle;
  } op_t;

  typedef struct {
    cnt_evt_t evt;
    int act_key;
  } queued_evt_t;

  op_t ops[$];
  queued_evt_t src_q[NUM_CNT_SRC][$];
  int count[int];
  int unsigned count_epoch[int];
  int base[int];
  longint unsigned last_ready[int];
  int unres[NUM_BANKS];
  int lat_min, lat_max, long_miss_pct;
  bit tracker_auto;
  // A decrement reaches the tracker this many cycles after its handshake, and
  // later ACTs of its row may pass it, as at a cache that serves them first
  int dec_late;

  function automatic int count_of(int key);
    if (count.exists(key) && count_epoch[key] == epoch_now) return count[key];
    return base.exists(key) ? base[key] : 0;
  endfunction

  function automatic bit is_table(int key);
    int row = key % ROWS_PER_BANK;
    return row >= int'(TABLE_BASE_DEFAULT);
  endfunction

  // Count at which a row is due: t_h, and for a table row META_EARLY_ACTS
  // less, but at least 1
  function automatic int due_threshold(int key);
    if (!is_table(key)) return t_h;
    return (t_h - int'(META_EARLY_ACTS) < 1) ? 1 : t_h - int'(META_EARLY_ACTS);
  endfunction

  function automatic void push_event(int key, int value, int act_key, job_mask_t ack = '0,
                                     bit ack_only = 0);
    queued_evt_t item;
    int bank = key / ROWS_PER_BANK;
    bank_addr_t addr = bank_addr_t'(bank);
    item.evt = '{
        bank: bank_t'(bank),
        row: row_t'(key % ROWS_PER_BANK),
        count: count_t'(value),
        epoch: epoch_t'(epoch_now),
        table_row: is_table(key),
        exact: is_table(key),
        ack: ack,
        ack_only: ack_only
    };
    item.act_key = act_key;
    src_q[2*addr.rank+(is_table(key)?CNT_SRC_TABLE : CNT_SRC_RCC)].push_back(item);
  endfunction

  // A decrement applied with the count it leaves, or acknowledged alone when
  // the count stays
  function automatic void push_ack(int key, int value, int id, bit alone);
    push_event(key, alone ? 0 : value, -1, job_mask_t'(1) << id, alone);
  endfunction

  function automatic longint unsigned next_ready(int key);
    longint unsigned at = cycle + $urandom_range(lat_max, lat_min);
    if ($urandom_range(99, 0) < long_miss_pct) at += $urandom_range(150, 40);
    if (last_ready.exists(key) && last_ready[key] > at) at = last_ready[key];
    last_ready[key] = at;
    return at;
  endfunction

  // ---------------------------------------------------------------------
  // Oracle: ACTs of a row after the ACT that brought it to t_h, until a job
  // of that row accepted after that ACT retires. The count that reaches t_h
  // is the tracker's count less the decrements of jobs already dispatched,
  // because those ACTs are refreshed by the jobs in flight.
  // ---------------------------------------------------------------------
  bit tracking[int];
  longint unsigned tracking_since[int];
  int acts_after[int];
  int worst_after;
  int pending_acts[int];
  int dispatched_amount[longint];
  bit job_port_held;
  bit table_port_held;

  // No underestimate: the jobs of a row in an epoch never take more than the
  // ACTs the tracker counted for it in that epoch, from its starting count
  int counted[longint];
  int taken[longint];
  bit check_taken;

  function automatic void take_amount(mit_job_t job);
    longint index = amount_key(key_of(int'(job.bank), int'(job.row)), int'(job.epoch));
    taken[index] = (taken.exists(index) ? taken[index] : 0) + int'(job.count);
    if (check_taken && taken[index] > (counted.exists(index) ? counted[index] : 0)) begin
      fail($sformatf(
           "bank %0d row %0d: jobs of epoch %0d take %0d ACTs, %0d counted",
           job.bank,
           job.row,
           job.epoch,
           taken[index],
           counted.exists(index) ? counted[index] : 0
           ));
    end
  endfunction

  function automatic longint amount_key(int key, int unsigned epoch);
    return longint'(key) * 256 + longint'(epoch % 256);
  endfunction

  function automatic int count_less_dispatched(int key, int value);
    longint index = amount_key(key, epoch_now);
    return dispatched_amount.exists(index) ? value - dispatched_amount[index] : value;
  endfunction

  function automatic void observe_act(int key, bit inject);
    int  bank = key / ROWS_PER_BANK;
    op_t op;
    if (tracking.exists(key) && tracking[key]) begin
      acts_after[key]++;
      if (acts_after[key] > worst_after) worst_after = acts_after[key];
      if (acts_after[key] > slack - 1) begin
        fail($sformatf(
             "bank %0d row %0d received %0d ACTs after reaching t_h",
             bank,
             key % ROWS_PER_BANK,
             acts_after[key]
             ));
      end
    end
    if (!tracker_auto) return;
    op.is_dec = 0;
    op.key = key;
    op.obs_cycle = cycle;
    op.ready_at = next_ready(key);
    ops.push_back(op);
    unres_new[bank]++;
    pending_acts[key] = pending_acts.exists(key) ? pending_acts[key] + 1 : 1;
  endfunction

  task automatic tracker_step();
    for (int i = 0; i < ops.size(); i++) begin
      if (ops[i].ready_at <= cycle) begin
        op_t op = ops[i];
        int  prior = count_of(op.key);
        int  after;
        ops.delete(i);
        i--;
        if (op.is_dec) begin
          dispatched_amount[amount_key(op.key, op.epoch)] -= op.amount;
          if (op.epoch != epoch_now) continue;
          after = prior > op.amount ? prior - op.amount : 0;
          count[op.key] = after;
          count_epoch[op.key] = epoch_now;
          push_ack(op.key, after, op.id, after == prior);
        end else begin
          longint index = amount_key(op.key, epoch_now);
          if (!counted.exists(index)) counted[index] = prior;
          counted[index]++;
          after = prior < int'(COUNT_MAX) ? prior + 1 : prior;
          count[op.key] = after;
          count_epoch[op.key] = epoch_now;
          pending_acts[op.key]--;
          if (count_less_dispatched(op.key, prior) < t_h &&
              count_less_dispatched(op.key, after) >= t_h) begin
            tracking[op.key]       = 1;
            tracking_since[op.key] = op.obs_cycle;
            acts_after[op.key]     = pending_acts[op.key];
          end
          push_event(op.key, after, op.key);
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Victim refresh model: identity adjacency, inner victims first, retire
  // when every refresh ACT of the job has been seen
  // ---------------------------------------------------------------------
  typedef struct {
    bit active;
    int key;
    int owed;
    int unsigned epoch;
    bit proactive;
    int count;
    longint unsigned accepted_at;
  } job_model_t;

  typedef struct {
    int id;
    int key;
  } inj_model_t;

  job_model_t jobs[ALL_JOB_SLOTS];
  inj_model_t inj_q[$];
  int done_q[$];
  int jobs_in_bank[NUM_BANKS];
  int table_jobs_in_bank[NUM_BANKS];
  mit_job_t job_log[$];
  mit_job_t dec_expect_rcc[$];
  mit_job_t dec_expect_gct[$];
  log_evt_t log_expect[$];
  int dispatched;
  int dispatched_pro;
  int vref_ready_pct;
  int dec_ready_pct;
  int dispatch_banks[$];
  mit_job_t dispatch_list[$];

  function automatic void accept_job(mit_job_t job);
    int bank = int'(job.bank);
    int row = int'(job.row);
    int radius = blast2 ? 2 : 1;
    int offsets[4] = '{-1, 1, -2, 2};
    if (jobs[job.id].active) fail($sformatf("job id %0d reused while in flight", job.id));
    if (job.kind != MIT_VREF) fail("job is not a victim refresh");
    if (job.count == 0) fail("job with count 0");
    if (!job.proactive && int'(job.count) < due_threshold(key_of(bank, row)) &&
        job.epoch == epoch_t'(epoch_now)) begin
      fail($sformatf("due job for row %0d with count %0d below its threshold", row, job.count));
    end
    if (job.proactive && int'(job.count) < n_pro) fail("proactive job below n_pro");
    if (job.table_row != is_table(key_of(bank, row))) fail("job table flag");
    if (job.table_row != (int'(job.id) >= int'(JOB_SLOTS))) fail("job id outside its lane");
    if (job.table_row) begin
      table_jobs_in_bank[bank]++;
      if (table_jobs_in_bank[bank] > int'(TABLE_JOBS_PER_BANK)) begin
        fail($sformatf("bank %0d: two table jobs", bank));
      end
    end else begin
      jobs_in_bank[bank]++;
      if (jobs_in_bank[bank] > int'(JOBS_PER_BANK)) fail($sformatf("bank %0d: two jobs", bank));
    end
    jobs[job.id].active = 1;
    jobs[job.id].key = key_of(bank, row);
    jobs[job.id].owed = 0;
    jobs[job.id].epoch = job.epoch;
    jobs[job.id].proactive = job.proactive;
    jobs[job.id].count = job.count;
    jobs[job.id].accepted_at = cycle;
    take_amount(job);
    for (int i = 0; i < 2 * radius; i++) begin
      int victim = row + offsets[i];
      if (victim >= 0 && victim < int'(ROWS_PER_BANK)) begin
        inj_q.push_back('{id: job.id, key: key_of(bank, victim)});
        jobs[job.id].owed++;
      end
    end
    if (jobs[job.id].owed == 0) done_q.push_back(job.id);
    if (job.table_row) dec_expect_gct.push_back(job);
    else dec_expect_rcc.push_back(job);
    dispatched++;
    if (job.proactive) dispatched_pro++;
    dispatch_banks.push_back(bank);
    dispatch_list.push_back(job);
    if (verbose) begin
      $display("cycle %0d: job %0d bank %0d row %0d count %0d epoch %0d pro %0b", cycle, job.id,
               bank, row, job.count, job.epoch, job.proactive);
    end
  endfunction

  // A quarantine job refreshes nothing here; the hook retires it after a delay
  int quar_done_q[$];
  int quar_taken;

  function automatic void accept_quar(mit_job_t job);
    int bank = int'(job.bank);
    if (jobs[job.id].active) fail($sformatf("job id %0d reused while in flight", job.id));
    if (job.kind != MIT_QUAR) fail("job on the quarantine port is not MIT_QUAR");
    if (job.proactive || job.table_row) fail("proactive or table-row job sent to the quarantine");
    if (int'(job.count) < t_h) fail($sformatf("quarantine job with count %0d below t_h", job.count));
    jobs_in_bank[bank]++;
    if (jobs_in_bank[bank] > int'(JOBS_PER_BANK)) fail($sformatf("bank %0d: two jobs", bank));
    jobs[job.id].active = 1;
    jobs[job.id].key = key_of(bank, int'(job.row));
    jobs[job.id].owed = 0;
    jobs[job.id].epoch = job.epoch;
    jobs[job.id].proactive = 0;
    jobs[job.id].count = job.count;
    jobs[job.id].accepted_at = cycle;
    take_amount(job);
    quar_done_q.push_back(job.id);
    dec_expect_rcc.push_back(job);
    dispatched++;
    quar_taken++;
    dispatch_list.push_back(job);
  endfunction

  function automatic void retire(int id);
    int key = jobs[id].key;
    jobs[id].active = 0;
    if (id >= int'(JOB_SLOTS)) table_jobs_in_bank[key/ROWS_PER_BANK]--;
    else jobs_in_bank[key/ROWS_PER_BANK]--;
    if (tracking.exists(key) && jobs[id].accepted_at >= tracking_since[key]) tracking[key] = 0;
  endfunction

  // ---------------------------------------------------------------------
  // Scheduler: worst-case act_allow reaction (L_ALLOW), two cycles between
  // ACTs to one rank, injections never held
  // ---------------------------------------------------------------------
  logic [NUM_BANKS-1:0] allow_hist[4];
  longint unsigned rank_last_act[NUM_RANKS];
  int aggressor[NUM_BANKS][$];
  int demand_pct;
  int aggressor_pct;
  obs_t ref_q[$];
  int allow_low_cycles;
  int hold_pct;
  int ref_interval;
  int inj_pct;
  // No injection is issued while an ACT holds the last credit, until the
  // queue takes that ACT's count event (marked with CREDIT_KEY)
  bit credit_wait;
  localparam int CREDIT_KEY = -2;
  int focus_pct;
  int focus_banks;

  function automatic bit rank_free(int rank);
    return cycle >= rank_last_act[rank] + 2;
  endfunction

  // Next cycle's observed command
  task automatic drive_obs();
    obs_valid <= 1'b0;
    if (ref_q.size() > 0) begin
      obs_valid <= 1'b1;
      obs <= ref_q.pop_front();
      return;
    end
    for (int i = 0; i < inj_q.size(); i++) begin
      int bank = inj_q[i].key / ROWS_PER_BANK;
      bank_addr_t addr = bank_addr_t'(bank);
      if (rank_free(addr.rank) && !credit_wait && $urandom_range(99, 0) < inj_pct) begin
        inj_model_t item = inj_q[i];
        inj_q.delete(i);
        obs_valid <= 1'b1;
        obs <= '{
            cmd: CMD_ACT,
            src: SRC_INJECT,
            rank: addr.rank,
            bg: addr.bg,
            ba: addr.ba,
            row: row_t'(item.key % ROWS_PER_BANK)
        };
        rank_last_act[addr.rank] = cycle + 1;
        observe_act(item.key, 1);
        jobs[item.id].owed--;
        if (jobs[item.id].owed == 0) done_q.push_back(item.id);
        return;
      end
    end
    if ($urandom_range(99, 0) < demand_pct) begin
      int bank = ($urandom_range(
          99, 0
      ) < focus_pct) ? $urandom_range(
          focus_banks - 1, 0
      ) : $urandom_range(
          NUM_BANKS - 1, 0
      );
      bank_addr_t addr = bank_addr_t'(bank);
      int row;
      if (aggressor[bank].size() > 0 && $urandom_range(99, 0) < aggressor_pct) begin
        row = aggressor[bank][$urandom_range(aggressor[bank].size()-1, 0)];
      end else begin
        row = $urandom_range(int'(TABLE_BASE_DEFAULT) - 1, 0);
      end
      if (rank_free(addr.rank) && allow_hist[3][bank]) begin
        obs_valid <= 1'b1;
        obs <= '{
            cmd: CMD_ACT,
            src: ($urandom_range(9, 0) == 0 ? SRC_META : SRC_DEMAND),
            rank: addr.rank,
            bg: addr.bg,
            ba: addr.ba,
            row: row_t'(row)
        };
        rank_last_act[addr.rank] = cycle + 1;
        observe_act(key_of(bank, row), 0);
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // One clock: sample handshakes, then drive the next cycle
  // ---------------------------------------------------------------------
  bit accepted[NUM_CNT_SRC];
  int unres_new[NUM_BANKS];
  bit done_hold;
  // Table jobs stay in flight, so that every table id can be taken
  bit table_done_hold;
  int max_due_rows;
  bit drive_queries;
  int query_checked;
  bit loss_expected;
  int loss_pulses;

  task automatic step();
    @(posedge clk);
    cycle++;
    if (in_reset) return;

    for (int i = 3; i > 0; i--) allow_hist[i] = allow_hist[i-1];
    allow_hist[0] = act_allow;
    if (act_allow != '1) allow_low_cycles++;

    // Count events accepted
    for (int src = 0; src < NUM_CNT_SRC; src++) begin
      accepted[src] = cnt_valid[src] && cnt_ready[src];
      if (accepted[src]) begin
        queued_evt_t item = src_q[src].pop_front();
        if (item.act_key >= 0) unres[item.act_key/ROWS_PER_BANK]--;
        if (item.act_key == CREDIT_KEY) credit_wait = 0;
      end
    end

    // Decrements, in dispatch order per channel
    if (dec_rcc_valid && dec_rcc_ready) check_dec(dec_rcc, dec_expect_rcc, "rcc");
    if (dec_gct_valid && dec_gct_ready) check_dec(dec_gct, dec_expect_gct, "gct");

    // Jobs and log; a job is in the queue's table from the cycle it shows at the port
    if (vref_job_valid && !job_port_held) begin
      dispatched_amount[amount_key(key_of(int'(vref_job.bank), int'(vref_job.row)),
                                   vref_job.epoch)] += int'(vref_job.count);
    end
    job_port_held = vref_job_valid && !vref_job_ready;
    if (vref_job_valid && vref_job_ready) accept_job(vref_job);
    if (vref_job_valid && vref_job.table_row) fail("table-row job on the other lane");
    if (table_job_valid && !table_port_held) begin
      dispatched_amount[amount_key(key_of(int'(table_job.bank), int'(table_job.row)),
                                   table_job.epoch)] += int'(table_job.count);
    end
    table_port_held = table_job_valid && !table_job_ready;
    if (table_job_valid && table_job_ready) accept_job(table_job);
    if (table_job_valid && !table_job.table_row) fail("job of another row on the table lane");
    if (quar_job_valid && !quar_take) fail("quarantine job with the hook taking none");
    if (quar_job_valid) begin
      dispatched_amount[amount_key(key_of(int'(quar_job.bank), int'(quar_job.row)),
                                   quar_job.epoch)] += int'(quar_job.count);
      accept_quar(quar_job);
    end
    if (log_valid) log_expect.push_back(log_evt);
    while (log_expect.size() > 0 && job_log.size() > 0) begin
      log_evt_t entry = log_expect.pop_front();
      mit_job_t job = job_log.pop_front();
      if (entry.bank != job.bank || entry.row != job.row || entry.count != job.count ||
          entry.kind != (job.kind == MIT_QUAR ? LOG_MIT_QUAR :
                         job.proactive ? LOG_MIT_PRO : LOG_MIT_VREF)) begin
        fail("log entry does not match its job");
      end
    end
    if (vref_job_valid && vref_job_ready) job_log.push_back(vref_job);
    if (table_job_valid && table_job_ready) job_log.push_back(table_job);
    if (quar_job_valid) job_log.push_back(quar_job);
    if (vref_done_valid) retire(vref_done_id);

    // Losses, only while the parity case forces a read error
    if (err != '0 || loss != '0) begin
      if (err != err_vec_t'(1) << ERR_MITQ_PARITY || loss != loss_vec_t'(1) << LOSS_MITQ) begin
        fail($sformatf("err_o %b and loss_o %b, expected a parity loss alone", err, loss));
      end else if (!loss_expected) begin
        fail("parity loss reported with no read error forced");
      end
      loss_pulses++;
    end

    // Due query answers, one cycle after the query
    if (check_valid) begin
      if (due_hit !== check_expect && check_known) begin
        fail($sformatf(
             "due query for bank %0d row %0d answered %0b",
             check_key / ROWS_PER_BANK,
             check_key % ROWS_PER_BANK,
             due_hit
             ));
      end
      query_checked += check_known;
    end
    check_valid = due_query_valid;
    check_expect = query_expect;
    check_known = query_expect_known;
    check_key = query_key;

    if (tracker_auto) tracker_step();

    #1;
    drive_obs();
    drive_inputs();
  endtask

  task automatic check_dec(dec_t dec, ref mit_job_t expect_q[$], input string channel);
    mit_job_t job;
    if (expect_q.size() == 0) begin
      // The job may still wait at the job port; decrements can lead
      pending_decs.push_back(dec);
      return;
    end
    job = expect_q.pop_front();
    compare_dec(dec, job, channel);
  endtask

  dec_t pending_decs[$];

  function automatic void compare_dec(dec_t dec, mit_job_t job, string channel);
    op_t op;
    if (dec.id != job.id || dec.bank != job.bank || dec.row != job.row ||
        dec.amount != job.count || dec.epoch != job.epoch) begin
      fail($sformatf(
           "%s decrement row %0d amount %0d, job row %0d count %0d",
           channel,
           dec.row,
           dec.amount,
           job.row,
           job.count
           ));
    end
    op.is_dec = 1;
    op.id = int'(dec.id);
    op.key = key_of(int'(dec.bank), int'(dec.row));
    op.amount = dec.amount;
    op.epoch = dec.epoch;
    op.ready_at = (dec_late > 0) ? cycle + longint'(dec_late) : next_ready(op.key);
    ops.push_back(op);
  endfunction

  // Decrements that arrived prior their job are matched when the job does
  task automatic match_pending_decs();
    for (int i = 0; i < pending_decs.size(); i++) begin
      mit_job_t job;
      bit found = 0;
      if (pending_decs[i].bank >= 0) begin
        for (int j = 0; j < dec_expect_rcc.size(); j++) begin
          if (!found && dec_expect_rcc[j].row == pending_decs[i].row &&
              dec_expect_rcc[j].bank == pending_decs[i].bank) begin
            job = dec_expect_rcc[j];
            dec_expect_rcc.delete(j);
            found = 1;
          end
        end
        for (int j = 0; j < dec_expect_gct.size(); j++) begin
          if (!found && dec_expect_gct[j].row == pending_decs[i].row &&
              dec_expect_gct[j].bank == pending_decs[i].bank) begin
            job = dec_expect_gct[j];
            dec_expect_gct.delete(j);
            found = 1;
          end
        end
      end
      if (found) begin
        compare_dec(pending_decs[i], job, "early");
        pending_decs.delete(i);
        i--;
      end
    end
  endtask

  bit check_valid;
  bit check_expect;
  bit check_known;
  int check_key;
  bit query_expect;
  bit query_expect_known;
  int query_key;

  task automatic drive_inputs();
    // Count event sources hold valid until accepted
    for (int src = 0; src < NUM_CNT_SRC; src++) begin
      if (cnt_valid[src] && !accepted[src]) continue;
      if (src_q[src].size() > 0 && $urandom_range(3, 0) != 0) begin
        cnt_valid[src] <= 1'b1;
        cnt[src] <= src_q[src][0].evt;
      end else begin
        cnt_valid[src] <= 1'b0;
      end
    end

    // An ACT counts as unresolved from the cycle after it is observed
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int gct_part = unres[bank] / 2;
      unres_gct[bank] <= unres_t'(gct_part);
      unres_rcc[bank] <= unres_t'(unres[bank] - gct_part);
      unres[bank] += unres_new[bank];
      unres_new[bank] = 0;
    end

    vref_job_ready  <= $urandom_range(99, 0) < vref_ready_pct;
    table_job_ready <= $urandom_range(99, 0) < vref_ready_pct;
    dec_rcc_ready   <= $urandom_range(99, 0) < dec_ready_pct;
    dec_gct_ready   <= $urandom_range(99, 0) < dec_ready_pct;

    // The quarantine retires its jobs through rhm_vref
    if (quar_done_q.size() > 0 && $urandom_range(7, 0) == 0) begin
      done_q.push_back(quar_done_q.pop_front());
    end

    vref_done_valid <= 1'b0;
    if (done_q.size() > 0 && !done_hold && $urandom_range(1, 0) == 0) begin
      int index = -1;
      foreach (done_q[i]) begin
        if (index < 0 && !(table_done_hold && done_q[i] >= int'(JOB_SLOTS))) index = i;
      end
      if (index >= 0) begin
        vref_done_valid <= 1'b1;
        vref_done_id <= job_id_t'(done_q[index]);
        done_q.delete(index);
      end
    end

    fifo_hold <= '0;
    prac_hold <= '0;
    if ($urandom_range(999, 0) < hold_pct) fifo_hold <= NUM_RANKS'($urandom);
    if ($urandom_range(999, 0) < hold_pct) prac_hold <= NUM_BANKS'($urandom);

    // Queries: rows with a job in flight must hit, untouched rows must miss
    due_query_valid <= 1'b0;
    if (drive_queries && $urandom_range(1, 0) == 0) begin
      int id = $urandom_range(ALL_JOB_SLOTS - 1, 0);
      query_expect_known = 0;
      if (jobs[id].active && done_q.size() == 0 && !vref_done_valid) begin
        query_key = jobs[id].key;
        query_expect = 1;
        query_expect_known = 1;
      end else begin
        int bank = $urandom_range(NUM_BANKS - 1, 0);
        query_key = key_of(bank, int'(TABLE_BASE_DEFAULT) + $urandom_range(TABLE_ROWS - 1, 0));
        query_expect = 0;
        query_expect_known = !count.exists(query_key) && !pending_acts.exists(query_key);
      end
      due_query_valid <= 1'b1;
      due_query <= row_addr_t'({
        bank_t'(query_key / ROWS_PER_BANK), row_t'(query_key % ROWS_PER_BANK)
      });
    end
  endtask

  // ---------------------------------------------------------------------
  // Helpers for the directed cases
  // ---------------------------------------------------------------------
  task automatic send_count(int bank, int row, int value);
    push_event(key_of(bank, row), value, -1);
    count[key_of(bank, row)] = value;
    count_epoch[key_of(bank, row)] = epoch_now;
  endtask

  task automatic send_ref(int rank);
    ref_q.push_back('{cmd: CMD_REFAB, src: SRC_DEMAND, rank: rank_t'(rank), bg: '0, ba: '0,
                    row: '0});
  endtask

  task automatic run(int cycles);
    repeat (cycles) begin
      step();
      match_pending_decs();
    end
  endtask

  task automatic drain(int limit);
    int waited = 0;
    while ((inj_q.size() > 0 || ops.size() > 0 || any_job() || src_busy() ||
            dec_expect_rcc.size() > 0 || dec_expect_gct.size() > 0 || due_rows_left()) &&
           waited < limit) begin
      step();
      match_pending_decs();
      waited++;
    end
    if (waited >= limit) fail("traffic did not drain");
  endtask

  function automatic bit any_job();
    foreach (jobs[i]) if (jobs[i].active) return 1;
    return 0;
  endfunction

  function automatic bit src_busy();
    foreach (src_q[i]) if (src_q[i].size() > 0) return 1;
    return 0;
  endfunction

  function automatic bit due_rows_left();
    foreach (count[key]) begin
      if (count_epoch[key] == epoch_now && count[key] >= due_threshold(key)) return 1;
    end
    return 0;
  endfunction

  function automatic void expect_dispatch(int index, int bank, int row, bit proactive);
    if (index >= dispatch_list.size()) begin
      fail($sformatf("dispatch %0d (bank %0d row %0d) missing", index, bank, row));
    end else if (int'(dispatch_list[index].bank) != bank ||
                 int'(dispatch_list[index].row) != row ||
                 dispatch_list[index].proactive != proactive) begin
      fail($sformatf(
           "dispatch %0d: bank %0d row %0d pro %0b, expected bank %0d row %0d pro %0b",
           index,
           dispatch_list[index].bank,
           dispatch_list[index].row,
           dispatch_list[index].proactive,
           bank,
           row,
           proactive
           ));
    end
  endfunction

  // Retire jobs and apply decrements by hand in the directed cases
  task automatic settle(int cycles);
    run(cycles);
  endtask

  // ---------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------
  task automatic case_queue();
    // Five rows fill bank 0; a lower one is dropped, a higher one replaces the lowest
    send_count(0, 100, 30);
    send_count(0, 110, 40);
    send_count(0, 120, 50);
    send_count(0, 130, 35);
    send_count(0, 140, 45);
    settle(20);
    send_count(0, 150, 20);
    send_count(0, 160, 33);
    settle(20);
    // An update of a row's own entry moves it
    send_count(0, 130, 38);
    settle(20);
    for (int i = 0; i < 6; i++) begin
      send_ref(0);
      settle(80);
    end
    expect_dispatch(0, 0, 120, 1);
    expect_dispatch(1, 0, 140, 1);
    expect_dispatch(2, 0, 110, 1);
    expect_dispatch(3, 0, 130, 1);
    expect_dispatch(4, 0, 160, 1);
    if (dispatch_list.size() != 5)
      fail($sformatf("%0d dispatches, expected 5", dispatch_list.size()));

    // Below N_PRO nothing is dispatched at REF
    send_count(1, 200, n_pro - 1);
    settle(20);
    send_ref(0);
    settle(60);
    if (dispatch_list.size() != 5) fail("proactive dispatch below n_pro");

    // Due rows leave highest count first, ties in arrival order, with the
    // job port stalled so they gather
    vref_ready_pct = 0;
    send_count(2, 290, t_h + 9);
    settle(20);
    send_count(2, 300, t_h);
    send_count(2, 310, t_h + 3);
    send_count(2, 320, t_h);
    send_count(2, 330, t_h + 1);
    send_count(2, 340, t_h);
    send_count(2, 350, t_h + 2);
    send_count(2, 360, t_h);
    settle(40);
    vref_ready_pct = 100;
    settle(600);
    expect_dispatch(5, 2, 290, 0);
    expect_dispatch(6, 2, 310, 0);
    expect_dispatch(7, 2, 350, 0);
    expect_dispatch(8, 2, 330, 0);
    expect_dispatch(9, 2, 300, 0);
    expect_dispatch(10, 2, 320, 0);
    expect_dispatch(11, 2, 340, 0);
    expect_dispatch(12, 2, 360, 0);
    // A due row replaces the lowest unpinned entry when the queue is full
    send_count(3, 400, n_pro + 3);
    send_count(3, 410, n_pro + 4);
    send_count(3, 420, n_pro + 5);
    send_count(3, 430, n_pro + 6);
    send_count(3, 440, n_pro + 7);
    settle(20);
    send_count(3, 450, t_h);
    settle(200);
    expect_dispatch(13, 3, 450, 0);
    for (int i = 0; i < 5; i++) begin
      send_ref(0);
      settle(100);
    end
    expect_dispatch(14, 3, 440, 1);
    expect_dispatch(15, 3, 430, 1);
    expect_dispatch(16, 3, 420, 1);
    expect_dispatch(17, 3, 410, 1);
    if (dispatch_list.size() != 18) fail("the replaced entry was dispatched");

    // A count below every entry of a full queue is dropped, even when it is
    // above n_pro
    send_count(3, 500, n_pro + 1);
    send_count(3, 510, n_pro + 2);
    send_count(3, 520, n_pro + 3);
    send_count(3, 530, n_pro + 4);
    send_count(3, 540, n_pro + 5);
    settle(20);
    send_count(3, 550, n_pro);
    settle(20);
    for (int i = 0; i < 6; i++) begin
      send_ref(0);
      settle(100);
    end
    expect_dispatch(18, 3, 540, 1);
    expect_dispatch(19, 3, 530, 1);
    expect_dispatch(20, 3, 520, 1);
    expect_dispatch(21, 3, 510, 1);
    expect_dispatch(22, 3, 500, 1);
    if (dispatch_list.size() != 23) fail("a lower count replaced the lowest entry");
  endtask

  task automatic case_round_robin();
    // Two due rows in every bank, the job port closed until all are queued
    vref_ready_pct = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      send_count(bank, 100, t_h + 5);
      send_count(bank, 200, t_h + 1);
    end
    settle(60);
    vref_ready_pct = 100;
    done_hold = 1;
    while (dispatch_list.size() < NUM_BANKS && cycle < 5000) settle(1);
    done_hold = 0;
    settle(1500);
    if (dispatch_list.size() != 2 * NUM_BANKS) begin
      fail($sformatf("%0d dispatches, expected %0d", dispatch_list.size(), 2 * NUM_BANKS));
    end else begin
      int seen[int];
      for (int i = 0; i < NUM_BANKS; i++) begin
        if (seen.exists(int'(dispatch_list[i].bank))) fail("a bank served twice in one round");
        seen[int'(dispatch_list[i].bank)] = 1;
        if (dispatch_list[i].row != 100) fail("highest row of a bank not first");
      end
    end
  endtask

  task automatic case_epoch();
    int prior;
    // A due row of epoch 0 waits behind a closed job port across a boundary;
    // a non-due row of epoch 0 is dropped at the boundary
    vref_ready_pct = 0;
    send_count(0, 69, t_h + 5);
    settle(20);
    send_count(0, 70, t_h + 2);
    send_count(1, 71, n_pro + 10);
    settle(30);
    epoch_boundary();
    settle(30);
    send_ref(0);
    settle(40);
    vref_ready_pct = 100;
    settle(300);
    prior = dispatch_list.size();
    if (prior < 2) fail("pending mitigation lost at the boundary");
    else begin
      expect_dispatch(0, 0, 69, 0);
      expect_dispatch(1, 0, 70, 0);
      if (dispatch_list[1].epoch != epoch_t'(0)) fail("pending job lost its epoch");
    end
    for (int i = 0; i < dispatch_list.size(); i++) begin
      if (dispatch_list[i].row == 71)
        fail("entry of the earlier epoch dispatched after the boundary");
    end
    // A due event of the earlier epoch that arrives after the boundary is kept
    push_event_epoch(2, 72, t_h + 1, 0);
    settle(200);
    if (dispatch_list.size() != prior + 1) fail("late due event of the earlier epoch dropped");
    else expect_dispatch(prior, 2, 72, 0);
    // A non-due event of the earlier epoch is not
    push_event_epoch(3, 73, n_pro + 20, 0);
    settle(30);
    send_ref(0);
    settle(200);
    if (dispatch_list.size() != prior + 1) fail("non-due event of the earlier epoch kept");
  endtask

  task automatic push_event_epoch(int bank, int row, int value, int unsigned epoch);
    int unsigned saved = epoch_now;
    epoch_now = epoch;
    push_event(key_of(bank, row), value, -1);
    epoch_now = saved;
  endtask

  task automatic epoch_boundary();
    @(negedge clk);
    epoch_now++;
    epoch_info.epoch = epoch_t'(epoch_now);
    epoch_info.boundary = 1'b1;
    @(negedge clk);
    epoch_info.boundary = 1'b0;
  endtask

  // Four seeds in one bank at once in fail-safe mode, every row of the bank
  // window at t_h - 1, so each refresh ACT makes its victim due
  task automatic case_chain();
    int seeds[4] = '{1000, 2000, 3000, 4000};
    epoch_info.failsafe = 1'b1;
    tracker_auto = 1;
    for (int s = 0; s < 4; s++) begin
      for (int row = seeds[s] - 40; row <= seeds[s] + 40; row++) base[key_of(0, row)] = t_h - 1;
    end
    vref_ready_pct = 0;
    for (int s = 0; s < 4; s++) begin
      send_count(0, seeds[s], t_h);
      tracking[key_of(0, seeds[s])]   = 1;
      tracking_since[key_of(0, seeds[s])] = cycle;
      acts_after[key_of(0, seeds[s])] = 0;
    end
    settle(40);
    vref_ready_pct = 100;
    while (cycle < 150000 && (any_job() || inj_q.size() > 0 || ops.size() > 0 || src_busy() ||
                              due_rows_left())) begin
      step();
      match_pending_decs();
      if (dut.pending[0]) sample_due_rows();
    end
    if (due_rows_left() || any_job()) fail("chain did not finish");
    $display("chain: %0d mitigations, at most %0d due rows in the bank", dispatched, max_due_rows);
    if (dispatched != 4 * 81) fail($sformatf("%0d mitigations, expected one per row", dispatched));
    if (max_due_rows > 4 * (2 * BLAST_MAX + 1) + JOBS_PER_BANK)
      fail("bank held more due rows than sized");
  endtask

  function automatic void sample_due_rows();
    int rows = 0;
    for (int slot = 0; slot < $bits(dut.slot_due[0]); slot++) begin
      rows += dut.slot_due[0][slot];
    end
    if (rows > max_due_rows) max_due_rows = rows;
  endfunction

  // One row hammered at the full rate until the throttle stops it, and then
  // kept waiting behind its four neighbors, which become due with higher
  // counts: each neighbor's job refreshes the row once before its own job
  task automatic case_bound_edge();
    int centre = 1000;
    int offsets[4] = '{-2, -1, 1, 2};
    int radius = blast2 ? 2 : 1;
    int key = key_of(0, centre);
    tracker_auto = 1;
    lat_min = 6;
    lat_max = 10;
    long_miss_pct = 0;
    inj_pct = 100;
    for (int row = centre - 4; row <= centre + 4; row++) base[key_of(0, row)] = t_h - 1;

    // A job of another bank holds the job register, so that the row cannot
    // be dispatched ahead of its neighbors
    vref_ready_pct = 0;
    send_count(2, 3000, t_h);
    tracking[key_of(2, 3000)] = 1;
    tracking_since[key_of(2, 3000)] = cycle;
    acts_after[key_of(2, 3000)] = 0;
    settle(20);

    aggressor[0] = '{centre};
    aggressor_pct = 100;
    focus_pct = 100;
    focus_banks = 1;
    demand_pct = 100;
    while (!(tracking.exists(key) && tracking[key]) && cycle < 2000) begin
      step();
      match_pending_decs();
    end
    if (!(tracking.exists(key) && tracking[key])) fail("the row never reached t_h");
    run(30);

    for (int i = 0; i < 2 * radius; i++) begin
      int neighbor = key_of(0, centre + offsets[i]);
      send_count(0, centre + offsets[i], t_h + 20);
      tracking[neighbor] = 1;
      tracking_since[neighbor] = cycle;
      acts_after[neighbor] = 0;
    end
    settle(20);
    vref_ready_pct = 100;
    traffic(4000);
    demand_pct = 0;
    drain(20000);
    if (worst_after < 2 * radius + 1) begin
      fail($sformatf("worst row saw %0d ACTs after t_h, the case did not reach the bound",
                     worst_after));
    end
  endtask

  // Due rows go to the quarantine hook while it takes them, more jobs than
  // ids, so every id is retired through vref_done and used again
  task automatic case_quar();
    int rows = 0;
    tracker_auto = 1;
    dec_ready_pct = 100;
    vref_ready_pct = 100;
    quar_take = 1;
    for (int round = 0; round < 3; round++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        send_count(bank, 600 + 10 * round, t_h + 1);
        rows++;
      end
      settle(300);
    end
    drain(5000);
    if (quar_taken != rows) fail($sformatf("%0d quarantine jobs, expected %0d", quar_taken, rows));
    settle(100);

    // With the hook not taking, due rows go to victim refresh
    quar_take = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) send_count(bank, 900, t_h + 2);
    settle(200);
    drain(5000);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bit found = 0;
      foreach (dispatch_list[i]) begin
        if (int'(dispatch_list[i].bank) == bank && dispatch_list[i].row == 900 &&
            dispatch_list[i].kind == MIT_VREF) begin
          found = 1;
        end
      end
      if (!found) fail($sformatf("bank %0d row 900 was not sent to victim refresh", bank));
    end
  endtask

  // A parity error in the slot word of a bank with due rows drops the bank
  task automatic case_parity();
    int earlier;
    tracker_auto = 1;
    dec_ready_pct = 100;
    vref_ready_pct = 0;
    send_count(2, 300, t_h + 2);
    send_count(2, 310, t_h + 1);
    send_count(2, 320, t_h);
    send_count(3, 330, t_h);
    settle(40);
    earlier = dispatch_list.size();

    // The next update of bank 2 reads its word with bad parity
    loss_expected = 1;
    force dut.u_slots.read_error = '1;
    send_count(2, 400, 5);
    while (src_busy() && cycle < 2000) settle(1);
    settle(4);
    release dut.u_slots.read_error;
    settle(4);
    loss_expected = 0;
    if (loss_pulses == 0) fail("no parity loss reported");

    // The tracker's fail-safe brings the dropped rows back; here they are gone
    count.delete(key_of(2, 310));
    count.delete(key_of(2, 320));
    count.delete(key_of(2, 400));
    vref_ready_pct = 100;
    settle(300);
    foreach (dispatch_list[i]) begin
      if (i >= earlier && dispatch_list[i].bank == 2 &&
          (dispatch_list[i].row == 310 || dispatch_list[i].row == 320)) begin
        fail($sformatf("row %0d of the lost bank was dispatched", dispatch_list[i].row));
      end
    end

    // The bank takes new rows afterwards, and the other bank kept its row
    send_count(2, 500, t_h);
    send_count(2, 510, t_h + 1);
    settle(300);
    drain(5000);
    begin
      bit seen[int];
      foreach (dispatch_list[i]) seen[int'(dispatch_list[i].bank) * 10000 + int'(dispatch_list[i].row)] = 1;
      if (!seen.exists(2 * 10000 + 500) || !seen.exists(2 * 10000 + 510)) begin
        fail("a row of the bank after the loss was not dispatched");
      end
      if (!seen.exists(3 * 10000 + 330)) fail("the row of another bank was not dispatched");
    end
  endtask

  // Every row of the full bank, rows 100, 110 and on of bank 0, dispatched
  // exactly once; seen counts the dispatches of each bank and row
  task automatic check_full_bank_once(input int rows, ref int seen[int]);
    foreach (dispatch_list[i]) begin
      int key = int'(dispatch_list[i].bank) * 10000 + int'(dispatch_list[i].row);
      seen[key] = seen.exists(key) ? seen[key] + 1 : 1;
    end
    for (int row = 0; row < rows; row++) begin
      if (!seen.exists(100 + 10 * row) || seen[100+10*row] != 1) begin
        fail($sformatf("row %0d of the full bank not dispatched exactly once", 100 + 10 * row));
      end
    end
  endtask

  // More due rows in bank 0 than it has slots, while its job is held in
  // flight. The event that finds the bank full waits in the park, a row of
  // another rank follows it, and once the job retires everything drains with
  // one dispatch per row.
  task automatic case_park();
    int rows = int'(rhm_mitq_pkg::CAPACITY) + 2;
    int seen[int];
    bit parked = 0;
    tracker_auto = 1;
    dec_ready_pct = 100;
    vref_ready_pct = 100;
    $assertoff(0, dut.u_update.overflow_never_full);
    done_hold = 1;
    for (int row = 0; row < rows; row++) send_count(0, 100 + 10 * row, t_h + 1 + row % 3);
    while (src_busy() && cycle < 4000) begin
      settle(1);
      parked |= dut.park_valid_q;
    end
    send_count(5, 60, t_h + 2);
    repeat (200) begin
      settle(1);
      parked |= dut.park_valid_q;
    end
    if (!parked) fail("no event was parked");
    done_hold = 0;
    drain(20000);
    check_full_bank_once(rows, seen);
    if (!seen.exists(5 * 10000 + 60)) fail("the row of the other rank was not dispatched");
    $asserton(0, dut.u_update.overflow_never_full);
  endtask

  // Bank 0 full with its job in flight, and the job's next injection waits for
  // a credit that the ACT of a count event of bank 1 holds. That event is
  // queued behind the one that finds bank 0 full, so the queue must take it
  // while the park is taken, or the job never retires and the bank never
  // drains.
  task automatic case_park_credit();
    int rows = int'(rhm_mitq_pkg::CAPACITY) + 2;
    int seen[int];
    bit parked = 0;
    int parked_row;
    int merged_count;
    int owned_row;
    int owned_count;
    tracker_auto = 1;
    dec_ready_pct = 100;
    vref_ready_pct = 100;
    $assertoff(0, dut.u_update.overflow_never_full);
    credit_wait = 1;
    for (int row = 0; row < rows; row++) send_count(0, 100 + 10 * row, t_h + 1 + row % 3);
    // The events right behind the parked one are already in the intake
    // registers, so the credit's event comes a few events later
    for (int row = 0; row < 4; row++) send_count(2, 40 + row, 1);
    while ((src_busy() || dispatched == 0) && cycle < 4000) begin
      settle(1);
      parked |= dut.park_valid_q;
    end
    settle(50);
    parked |= dut.park_valid_q;
    if (!parked || !dut.park_valid_q) fail("no event was parked");

    // A later count of a row that has its slot in the full bank passes the
    // park, a later count of the parked row merges into it, and then comes the
    // event that frees the credit
    parked_row = int'(dut.park_q.row);
    owned_row = -1;
    for (int row = 0; row < rows && owned_row < 0; row++) begin
      bit gone = 100 + 10 * row == parked_row;
      foreach (dispatch_list[i]) gone |= int'(dispatch_list[i].row) == 100 + 10 * row;
      if (!gone) owned_row = 100 + 10 * row;
    end
    owned_count = count_of(key_of(0, owned_row)) + 3;
    send_count(0, owned_row, owned_count);
    merged_count = count_of(key_of(0, parked_row)) + 5;
    send_count(0, parked_row, merged_count);
    push_event(key_of(1, 60), 1, CREDIT_KEY);
    while (credit_wait && cycle < 20000) settle(1);
    if (credit_wait) fail("the event behind the park was not taken");
    drain(20000);
    check_full_bank_once(rows, seen);
    foreach (dispatch_list[i]) begin
      if (dispatch_list[i].bank == 0 && int'(dispatch_list[i].row) == parked_row &&
          int'(dispatch_list[i].count) != merged_count) begin
        fail($sformatf("parked row %0d dispatched with count %0d, its last count was %0d",
                       parked_row, dispatch_list[i].count, merged_count));
      end
      if (dispatch_list[i].bank == 0 && int'(dispatch_list[i].row) == owned_row &&
          int'(dispatch_list[i].count) != owned_count) begin
        fail($sformatf("row %0d dispatched with count %0d, its last count was %0d",
                       owned_row, dispatch_list[i].count, owned_count));
      end
    end
    $asserton(0, dut.u_update.overflow_never_full);
  endtask

  // Due table rows in more banks than there are table ids, with every table
  // job held in flight. A due row of the other lane must still be dispatched
  // at once, because the table lane has no id to offer.
  task automatic case_table_hold();
    int table_banks = int'(TABLE_JOB_SLOTS) + 2;
    int other_bank = NUM_BANKS - 1;
    int other_row = 500;
    int limit = 100;
    int waited = 0;
    bit found = 0;
    tracker_auto = 1;
    dec_ready_pct = 100;
    vref_ready_pct = 100;
    table_done_hold = 1;
    for (int bank = 0; bank < table_banks; bank++) begin
      send_count(bank, int'(TABLE_BASE_DEFAULT) + 3, t_h + 1);
    end
    settle(300);
    if (dut.table_id_free_any) fail("a table id is still free with every table job held");
    send_count(other_bank, other_row, t_h + 1);
    while (!found && waited < 400) begin
      settle(1);
      waited++;
      foreach (dispatch_list[i]) begin
        if (int'(dispatch_list[i].bank) == other_bank &&
            int'(dispatch_list[i].row) == other_row) begin
          found = 1;
        end
      end
    end
    if (!found || waited > limit) begin
      fail($sformatf("bank %0d row %0d dispatched %0s, while table jobs waited for an id",
                     other_bank, other_row,
                     found ? $sformatf("after %0d cycles", waited) : "not at all"));
    end
    table_done_hold = 0;
    drain(20000);
    for (int bank = 0; bank < table_banks; bank++) begin
      int seen = 0;
      foreach (dispatch_list[i]) begin
        if (int'(dispatch_list[i].bank) == bank &&
            int'(dispatch_list[i].row) == int'(TABLE_BASE_DEFAULT) + 3) begin
          seen++;
        end
      end
      if (seen != 1) fail($sformatf("table row of bank %0d dispatched %0d times", bank, seen));
    end
  endtask

  // Hammering with aggressors in every bank; every row is checked against the slack bound
  task automatic case_bound(int cycles);
    tracker_auto = 1;
    demand_pct = 90;
    aggressor_pct = 85;
    drive_queries = 1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      int centre = $urandom_range(int'(TABLE_BASE_DEFAULT) - 20, 10);
      aggressor[bank] = '{centre, centre + 2, centre + 4, centre - 1};
    end
    traffic(cycles);
    demand_pct = 0;
    drain(20000);
  endtask

  task automatic traffic(int cycles);
    for (int i = 0; i < cycles; i++) begin
      step();
      match_pending_decs();
      if (i % ref_interval == ref_interval / 2) begin
        for (int rank = 0; rank < NUM_RANKS; rank++) send_ref(rank);
      end
      if (i % 20011 == 10000) epoch_boundary_traffic();
    end
  endtask

  task automatic epoch_boundary_traffic();
    epoch_now++;
    epoch_info.epoch <= epoch_t'(epoch_now);
    epoch_info.boundary <= 1'b1;
    base.delete();
    step();
    epoch_info.boundary <= 1'b0;
  endtask

  task automatic do_reset(bit first_transfer);
    in_reset = 1;
    @(negedge clk);
    rst_ni = 1'b0;
    @(posedge clk);
    #1;
    if (cnt_ready !== '0) fail("count input ready in reset");
    if (act_allow !== '0) fail("act_allow high in reset");
    @(negedge clk);
    // Everything the block held is gone; the models start again
    ops.delete();
    foreach (src_q[i]) src_q[i].delete();
    inj_q.delete();
    done_q.delete();
    quar_done_q.delete();
    ref_q.delete();
    job_log.delete();
    log_expect.delete();
    dec_expect_rcc.delete();
    dec_expect_gct.delete();
    pending_decs.delete();
    tracking.delete();
    tracking_since.delete();
    dispatched_amount.delete();
    counted.delete();
    taken.delete();
    job_port_held = 0;
    table_port_held = 0;
    pending_acts.delete();
    last_ready.delete();
    count.delete();
    foreach (jobs[i]) jobs[i].active = 0;
    foreach (jobs_in_bank[i]) jobs_in_bank[i] = 0;
    foreach (table_jobs_in_bank[i]) table_jobs_in_bank[i] = 0;
    foreach (unres[i]) unres[i] = 0;
    cnt_valid = '0;
    obs_valid = 1'b0;
    vref_done_valid = 1'b0;
    unres_gct = '0;
    unres_rcc = '0;
    for (int i = 0; i < 4; i++) allow_hist[i] = '0;
    repeat (2) @(negedge clk);
    // A due event waits at the input as reset ends
    if (first_transfer) begin
      push_event(key_of(1, 77), t_h, -1);
      cnt_valid[2*0+CNT_SRC_RCC] = 1'b1;
      cnt[2*0+CNT_SRC_RCC] = src_q[2*0+CNT_SRC_RCC][0].evt;
    end
    rst_ni   = 1'b1;
    in_reset = 0;
  endtask

  task automatic case_reset();
    bank_addr_t addr1 = bank_addr_t'(1);
    int prior;
    case_bound(100);
    traffic(4000);
    demand_pct = 0;
    prior = dispatch_list.size();
    do_reset(1);
    if (addr1.rank != 0) fail("bank 1 expected on rank 0");
    settle(200);
    if (dispatch_list.size() != prior + 1) fail("event of the first cycle after reset lost");
    else expect_dispatch(prior, 1, 77, 0);
    count.delete();
    case_bound(6000);
  endtask

  initial begin
    test_name = `TB_STRING(`TB_TEST);
    slack = `TB_SLACK;
    blast2 = `TB_BLAST2;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("slack=%d", slack));
    if ($value$plusargs("blast2=%d", plusarg)) blast2 = plusarg != 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));

    // T_RH 128, the smallest, so rows reach t_h quickly
    t_h   = 64 - slack;
    n_pro = t_h / 2;
    if (n_pro < slack) n_pro = slack;
    thr = '0;
    thr.t_rh = 9'd128;
    thr.slack = SLACK_W'(slack);
    thr.t_h = count_t'(t_h);
    thr.t_g = count_t'(t_h - 1);
    thr.n_pro = count_t'(t_h / 2);
    thr.blast2 = blast2;

    errors = 0;
    cycle = 0;
    epoch_now = 0;
    epoch_info = '0;
    lat_min = 2;
    lat_max = 8;
    long_miss_pct = 3;
    vref_ready_pct = 70;
    dec_ready_pct = 70;
    hold_pct = 0;
    ref_interval = 7919;
    inj_pct = 75;
    focus_pct = 0;
    focus_banks = 2;
    demand_pct = 0;
    tracker_auto = 0;
    dec_late = 0;
    check_taken = 0;
    drive_queries = 0;
    worst_after = 0;
    max_due_rows = 0;
    query_checked = 0;
    loss_expected = 0;
    loss_pulses = 0;
    foreach (rank_last_act[i]) rank_last_act[i] = 0;
    for (int i = 0; i < 4; i++) allow_hist[i] = '0;

    rst_ni = 1'b0;
    in_reset = 1;
    obs_valid = 1'b0;
    obs = '0;
    cnt_valid = '0;
    cnt = '0;
    dec_rcc_ready = 1'b0;
    dec_gct_ready = 1'b0;
    vref_job_ready = 1'b0;
    vref_done_valid = 1'b0;
    vref_done_id = '0;
    quar_take = 1'b0;
    table_job_ready = 1'b0;
    quar_taken = 0;
    unres_gct = '0;
    unres_rcc = '0;
    fifo_hold = '0;
    prac_hold = '0;
    due_query_valid = 1'b0;
    due_query = '0;
    repeat (4) @(negedge clk);
    rst_ni   = 1'b1;
    in_reset = 0;

    case (test_name)
      "queue": begin
        tracker_auto = 0;
        lat_max = 4;
        dec_ready_pct = 100;
        vref_ready_pct = 100;
        // Decrements are applied by the tracker model
        tracker_auto = 1;
        demand_pct = 0;
        case_queue();
      end
      "round_robin": begin
        tracker_auto = 1;
        case_round_robin();
      end
      "epoch": begin
        tracker_auto = 1;
        case_epoch();
      end
      "chain": case_chain();
      "bound": begin
        hold_pct = 5;
        check_taken = 1;
        case_bound(60000);
      end
      "bound_slow": begin
        // Slow mitigation: the job port, injections and decrements lag, and
        // most ACTs go to two banks
        vref_ready_pct = 10;
        dec_ready_pct = 30;
        inj_pct = 20;
        focus_pct = 80;
        long_miss_pct = 10;
        check_taken = 1;
        case_bound(60000);
      end
      "dec_late": begin
        // Each decrement reaches the tracker long after its job has retired,
        // while the row's later ACTs are counted ahead of it
        dec_late = 1500;
        focus_pct = 80;
        check_taken = 1;
        case_bound(30000);
      end
      "bound_misses": begin
        long_miss_pct = 20;
        case_bound(60000);
      end
      "bound_edge": case_bound_edge();
      "parity": case_parity();
      "park": case_park();
      "park_credit": case_park_credit();
      "table_hold": case_table_hold();
      "quar": case_quar();
      "reset": case_reset();
      default: fail({"unknown test ", test_name});
    endcase

    if (pending_decs.size() != 0) fail("decrement without a job");
    $display(
        "%s seed %0d: %0d dispatches (%0d proactive), worst %0d ACTs after t_h, act_allow low %0d cycles, %0d queries checked",
        test_name, seed, dispatched, dispatched_pro, worst_after, allow_low_cycles, query_checked);
    if (errors == 0) $display("PASS tb_rhm_mitq");
    else $fatal(1, "FAIL tb_rhm_mitq: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10 * 10);
    $fatal(1, "FAIL tb_rhm_mitq: watchdog");
  end

endmodule
