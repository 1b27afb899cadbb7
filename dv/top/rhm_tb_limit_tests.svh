// Test sequences of the cases that the mitigation specification lists under Limitations

// Dispatches of the hot-row log by bank and row, with the cycle of the last
localparam int unsigned LIMIT_KEY_ROWS = ROWS_PER_BANK;
int unsigned limit_dispatches[longint unsigned];
longint unsigned limit_dispatch_at[longint unsigned];
longint unsigned limit_last_dispatch = 0;
longint unsigned limit_dispatch_total = 0;

function automatic longint unsigned limit_key(input int unsigned bank, input int unsigned row);
  return longint'(bank) * LIMIT_KEY_ROWS + row;
endfunction

function automatic int unsigned limit_dispatch_count(input int unsigned bank,
                                                     input int unsigned row);
  return limit_dispatches.exists(limit_key(bank, row)) ? limit_dispatches[limit_key(bank, row)] : 0;
endfunction

task automatic watch_limit_dispatches();
  forever begin
    @(posedge clk);
    if (block_rst_n && u_dut.log_valid &&
        (u_dut.log_evt.kind == LOG_MIT_VREF || u_dut.log_evt.kind == LOG_MIT_PRO ||
         u_dut.log_evt.kind == LOG_MIT_QUAR)) begin
      longint unsigned key;
      key = limit_key(u_dut.log_evt.bank, u_dut.log_evt.row);
      if (!limit_dispatches.exists(key)) limit_dispatches[key] = 0;
      limit_dispatches[key]++;
      limit_dispatch_at[key] = cycle;
      limit_last_dispatch = cycle;
      limit_dispatch_total++;
    end
  end
endtask

function automatic int unsigned limit_estimate(input int unsigned bank, input int unsigned row);
  return int'(rhm_model_estimate(int'(rank_of_bank(bank)), int'(bg_of_bank(bank)),
                                 int'(ba_of_bank(bank)), int'(row)));
endfunction

// Most ACTs a row took after its due before its mitigation, as the device
// counts them, and the slack - 1 allowed then
int unsigned lane_peak_acts = 0;
int unsigned lane_peak_allowed = 0;
longint unsigned lane_due_at = 0;
int unsigned lane_meta_acts = 0;
bit lane_count_meta = 1'b0;

task automatic watch_lane_row(input int unsigned bank, input int unsigned row,
                              input int unsigned tables[$]);
  bit due;
  due = 1'b0;
  forever begin
    @(posedge clk);
    if (u_device.due_acts[bank].exists(row)) begin
      if (!due) lane_due_at = cycle;
      due = 1'b1;
      if (u_device.due_acts[bank][row] > lane_peak_acts) begin
        lane_peak_acts = u_device.due_acts[bank][row];
        lane_peak_allowed = u_device.due_allowed[bank][row];
      end
    end else begin
      due = 1'b0;
    end
    if (lane_count_meta && obs_valid && obs.cmd == CMD_ACT && obs.src == SRC_META &&
        bank_index(obs.rank, obs.bg, obs.ba) == bank) begin
      foreach (tables[i]) if (int'(obs.row) == tables[i]) lane_meta_acts++;
    end
  end
endtask

// Wait on the other lane. With SWZ_XOR 0x0F80 on rank 0 the table rows of
// its banks lie at physical rows 4,096 to 4,223, so logical row 127
// (physical 4,095) is a table neighbour next to table row 0, the RCT row,
// and two rows from table row 1, the FPT row of home rows below 2,048. At
// T_RH 128 and slack 51, t_h is 13 and a table row is due at t_x = 5, the
// least value at which the refreshes of a chain cannot make a table row due
// again. Eight pairs of rows of bank 1 are moved, the rows of a pair on one
// pointer-cache entry, so that requests that alternate between them walk
// FPT each time and open table rows 1 and 3 of the bank.
// The other lane of rank 0 is then stopped on the row-count cache: three
// rows in banks 0, 2 and 3, whose victims lie uncached on RCT lines that the
// front end holds, are made due while the scheduler refuses injections, so
// that their twelve refresh ACTs reach the cache together. Eight take its
// miss entries and four wait in the tracker, which holds every injection
// credit of the rank. Row X is brought to t_h, and while the lines are held
// the walks go on. Each further mitigation of table row 0 or 1 refreshes X.
// The device's count and the model's late count fail X when it takes more
// than slack - 1 ACTs after its due before its mitigation takes effect.
task automatic test_lane_wait();
  int unsigned bank;
  int unsigned x;
  int unsigned t_h;
  int unsigned tables[$];
  int unsigned pairs[$];
  int unsigned moved;
  int unsigned y_bank[3];
  int unsigned y_row[3];
  int unsigned need;
  int unsigned walks_before;
  int unsigned walks_after;
  int unsigned y_done;
  longint unsigned hold_at;
  longint unsigned x_dispatch;
  longint unsigned end_cycle;
  longint unsigned released_at;
  longint unsigned x_key;
  int unsigned t_jobs_before[2];
  quar_knobs();
  knobs.t_rh = 128;
  knobs.slack = 51;
  knobs.t_g = 8;
  knobs.refs_per_epoch = 64;
  knobs.traffic = TRAFFIC_NONE;
  knobs.meta_timeout = 0;
  knobs.meta_lat_min = 2;
  knobs.meta_lat_max = 6;
  knobs.meta_bp_percent = 0;
  knobs.pending_max = 1024;
  knobs.timing.rc = 10;
  knobs.timing.ras = 6;
  knobs.timing.rp = 4;
  watchdog_limit = 1_200_000;
  swizzle_xor[0] = 'h0F80;
  bank = 1;
  x = 127;
  tables = '{table_base, table_base + 1};
  y_bank = '{0, 2, 3};
  foreach (y_row[i]) y_row[i] = GROUP_ROWS * (20 + i) + 32;
  for (int k = 0; k < 8; k++) begin
    pairs.push_back(1300 + 40 * k);
    pairs.push_back(4096 + ((1300 + 40 * k) ^ 1));
  end

  start_env(1'b1);
  wait_boundaries(1, 200_000);
  // A row that waits takes more than t_h ACTs, so the count that the block
  // holds after its decrement is due again. That mitigation is one that the
  // model does not owe, and it is tolerated. Missing and late ones still fail.
  rhm_model_set_lenient(1);
  if (rhm_model_phys_row(0, int'(x)) + 1 != rhm_model_phys_row(0, int'(table_base)) ||
      rhm_model_phys_row(0, int'(table_base + 1)) != rhm_model_phys_row(0, int'(x)) + 2) begin
    $fatal(1, "%s: row %0d is not a physical neighbour of table rows 0 and 1", TEST, x);
  end
  t_h = rhm_model_t_h();
  fork
    watch_limit_dispatches();
    watch_lane_row(bank, x, tables);
  join_none

  // Pairs of rows on one pointer-cache entry moved
  moved = 0;
  for (int half = 0; half < 2; half++) begin
    int unsigned some[$];
    int unsigned count;
    for (int i = 8 * half; i < 8 * half + 8; i++) some.push_back(pairs[i]);
    migrate_rows(bank, some, 60_000, count);
    moved += count;
  end
  $display("%s: cycle %0d: %0d of %0d rows of bank %0d moved, t_h %0d", TEST, cycle, moved,
           pairs.size(), bank, t_h);
  if (moved < 8) begin
    fail($sformatf("scenario not reached: %0d of %0d rows moved", moved, pairs.size()));
    return;
  end
  wait_host_empty(100_000);
  wait_meta_settled();

  // Rows Y one below t_h in hot groups, their victims never activated
  foreach (y_row[i]) begin
    hammer_row(y_bank[i], y_row[i] - 32 + 100, knobs.t_g + 1);
  end
  wait_host_empty(50_000);
  wait_meta_settled();
  foreach (y_row[i]) begin
    need = t_h - 1 - limit_estimate(y_bank[i], y_row[i]);
    hammer_row(y_bank[i], y_row[i], need);
  end
  wait_host_empty(50_000);
  wait_meta_settled();
  foreach (y_row[i]) begin
    if (limit_estimate(y_bank[i], y_row[i]) != t_h - 1) begin
      fail($sformatf("scenario not reached: bank %0d row %0d at %0d, not t_h - 1", y_bank[i],
                     y_row[i], limit_estimate(y_bank[i], y_row[i])));
      return;
    end
  end

  // The Y rows due with injections refused, then their refreshes let go
  knobs.inj_bp_percent = 100;
  foreach (y_row[i]) begin
    u_meta.hold_line[longint'(spec_rct_line(y_bank[i], y_row[i]))] = 1'b1;
    hammer_row(y_bank[i], y_row[i], 1);
  end
  hold_at = cycle;
  end_cycle = cycle + 4_000;
  while (cycle < end_cycle) begin
    y_done = 0;
    foreach (y_row[i]) y_done += limit_dispatch_count(y_bank[i], y_row[i]) != 0;
    if (y_done == 3) break;
    @(posedge clk);
  end
  wait_cycles(100);
  knobs.inj_bp_percent = 20;
  $display("%s: cycle %0d: %0d of 3 Y rows dispatched with their RCT lines held", TEST, cycle,
           y_done);
  if (y_done != 3) begin
    fail("scenario not reached: a Y row was not dispatched");
    u_meta.hold_line.delete();
    return;
  end
  wait_cycles(3_000);
  y_done = 0;
  foreach (y_row[i]) begin
    longint unsigned key;
    key = longint'(y_bank[i]) * ROWS_PER_BANK + y_row[i];
    y_done += u_device.mitigated_at.exists(key) && u_device.mitigated_at[key] > hold_at;
  end
  $display("%s: cycle %0d: %0d of 3 Y jobs retired", TEST, cycle, y_done);

  // X to t_h, then walks while the lines stay held
  x_key = limit_key(bank, x);
  need = (limit_estimate(bank, x) < t_h) ? t_h - limit_estimate(bank, x) : 0;
  $display("%s: cycle %0d: X (bank %0d row %0d) at %0d, %0d ACTs to its due", TEST, cycle, bank,
           x, limit_estimate(bank, x), need);
  begin
    int unsigned earlier;
    earlier = limit_dispatch_count(bank, x);
    hammer_row(bank, x, need);
    end_cycle = cycle + 10_000;
    while (limit_dispatch_count(bank, x) == earlier && cycle < end_cycle) @(posedge clk);
    if (limit_dispatch_count(bank, x) == earlier) begin
      fail("scenario not reached: X was not dispatched");
      u_meta.hold_line.delete();
      return;
    end
  end
  x_dispatch = limit_dispatch_at[x_key];
  $display("%s: cycle %0d: X dispatched, due in the model since %0d", TEST, x_dispatch,
           lane_due_at);
  read_stat(STAT_WALK_INDEX, walks_before);
  foreach (tables[i]) t_jobs_before[i] = limit_dispatch_count(bank, tables[i]);
  lane_count_meta = 1'b1;
  end_cycle = hold_at + 120_000;
  while (cycle < end_cycle) begin
    if (host_q.size() < 16) begin
      for (int k = 0; k < pairs.size() / 2; k++) begin
        host_q.push_back(make_req(bank, pairs[2*k], $urandom % knobs.col_limit, chance(40)));
        host_q.push_back(make_req(bank, pairs[2*k+1], $urandom % knobs.col_limit, chance(40)));
      end
    end
    @(posedge clk);
  end
  lane_count_meta = 1'b0;
  read_stat(STAT_WALK_INDEX, walks_after);
  released_at = cycle;
  u_meta.hold_line.delete();
  end_cycle = cycle + 40_000;
  while (!(u_device.mitigated_at.exists(x_key) && u_device.mitigated_at[x_key] >= x_dispatch) &&
         cycle < end_cycle) begin
    @(posedge clk);
  end
  $display("%s: X dispatched at %0d, mitigation taken effect at %0d, lines released at %0d",
           TEST, x_dispatch,
           u_device.mitigated_at.exists(x_key) ? u_device.mitigated_at[x_key] : 0, released_at);
  $display("%s: while the lines were held: %0d walks, %0d metadata ACTs to table rows 0 and 1 of bank %0d, %0d and %0d dispatches of them",
           TEST, walks_after - walks_before, lane_meta_acts, bank,
           limit_dispatch_count(bank, tables[0]) - t_jobs_before[0],
           limit_dispatch_count(bank, tables[1]) - t_jobs_before[1]);
  $display("%s: X took at most %0d ACTs after its due before its mitigation, the slack allows %0d",
           TEST, lane_peak_acts, lane_peak_allowed);
  // The refreshes of the table rows' jobs make their neighbours due in
  // turn. At t_x 5 each job gives at most four table rows one ACT, so the
  // chains die out once the walks stop, and the end of the test waits for
  // that.
  begin
    longint unsigned quiet_from;
    longint unsigned total;
    wait_host_empty(100_000);
    quiet_from = cycle;
    total = limit_dispatch_total;
    end_cycle = cycle + 300_000;
    while (cycle < end_cycle && (cycle < limit_last_dispatch + 20_000 || cycle < quiet_from + 20_000)) begin
      @(posedge clk);
    end
    $display("%s: cycle %0d: %0d dispatches after the requests were served, the last in cycle %0d",
             TEST, cycle, limit_dispatch_total - total, limit_last_dispatch);
    if (cycle >= end_cycle) begin
      fail("dispatches went on for 300,000 cycles after the requests were served");
    end
  end
  if (lane_peak_acts > lane_peak_allowed) begin
    fail($sformatf("X took %0d ACTs after its due before its mitigation took effect, the slack allows %0d",
                   lane_peak_acts, lane_peak_allowed));
  end
  if (lane_meta_acts < knobs.slack) begin
    fail($sformatf("scenario not reached: %0d metadata ACTs to the table rows beside X while its lines were held",
                   lane_meta_acts));
  end
endtask

// Bound on a due table row with PRAC. The scheduler in its late mode, table
// rows chained from the quarantine's cold start in fail-safe mode in every
// bank, and an alert of the device every 1,500 cycles, each answered with
// two RFMab per rank, so that the block's own RFMs take its
// injection register ahead of refresh-row injections. Every table job must
// retire within TABLE_JOB_CYCLES of its dispatch, and every due table row
// within 3 + 256 + 8 + (k + 1) x TABLE_PROGRESS_CYCLES of its due, where k
// counts the table rows of its bank already due then (mitigation
// specification, Bound on a due table row). The slack is checked as always.
// top_table_job_bound runs the same checks without PRAC, as top_sched_late
// runs.
longint unsigned ptable_job_longest = 0;
longint unsigned ptable_due_longest = 0;
int unsigned ptable_jobs = 0;
int unsigned ptable_dues = 0;

task automatic watch_table_bounds();
  longint unsigned job_at[longint unsigned];
  int unsigned job_victims[longint unsigned][$];
  bit late_job[longint unsigned];
  longint unsigned due_at[longint unsigned];
  longint unsigned due_limit[longint unsigned];
  bit late_due[longint unsigned];
  longint unsigned done[$];
  forever begin
    @(posedge clk);
    if (!block_rst_n) continue;

    // Table jobs, from the log until each victim has had a refresh ACT since.
    // A refresh ACT counts for every open job that has the victim, so this
    // is the earliest that the job can have retired.
    if (obs_valid && obs.cmd == CMD_ACT && obs.src == SRC_INJECT) begin
      int unsigned b;
      b = bank_index(obs.rank, obs.bg, obs.ba);
      foreach (job_at[key]) begin
        if (key / LIMIT_KEY_ROWS != b) continue;
        for (int i = job_victims[key].size() - 1; i >= 0; i--) begin
          if (job_victims[key][i] == int'(obs.row)) job_victims[key].delete(i);
        end
      end
    end
    if (u_dut.log_valid && is_table_row(u_dut.log_evt.row)) begin
      longint unsigned key;
      int unsigned rank;
      int unsigned list[$];
      key = limit_key(u_dut.log_evt.bank, u_dut.log_evt.row);
      rank = rank_of_bank(u_dut.log_evt.bank);
      job_at[key] = cycle;
      u_device.victims(rhm_model_phys_row(int'(rank), int'(u_dut.log_evt.row)), list);
      job_victims[key].delete();
      foreach (list[i]) job_victims[key].push_back(rhm_model_logical_row(int'(rank), int'(list[i])));
      ptable_jobs++;
    end
    done.delete();
    foreach (job_at[key]) begin
      longint unsigned waited;
      waited = cycle - job_at[key];
      if (job_victims[key].size() == 0) begin
        if (waited > ptable_job_longest) ptable_job_longest = waited;
        done.push_back(key);
      end else if (waited > rhm_mitq_pkg::TABLE_JOB_CYCLES && !late_job.exists(key)) begin
        late_job[key] = 1'b1;
        fail($sformatf("table job of bank %0d row %0d dispatched %0d cycles ago has %0d victims without a refresh since, TABLE_JOB_CYCLES %0d",
                       key / LIMIT_KEY_ROWS, key % LIMIT_KEY_ROWS, waited,
                       job_victims[key].size(), rhm_mitq_pkg::TABLE_JOB_CYCLES));
      end
    end
    foreach (done[i]) begin
      job_at.delete(done[i]);
      job_victims.delete(done[i]);
      late_job.delete(done[i]);
    end

    // Table rows due in the model, from the due to the report
    done.delete();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      int unsigned already;
      already = 0;
      foreach (u_device.due_acts[b][row]) begin
        if (is_table_row(row) && due_at.exists(limit_key(b, row))) already++;
      end
      foreach (u_device.due_acts[b][row]) begin
        longint unsigned key;
        key = limit_key(b, row);
        if (!is_table_row(row) || due_at.exists(key)) continue;
        due_at[key] = cycle;
        due_limit[key] = 3 + rhm_mitq_pkg::TABLE_DRAIN_CYCLES + 8 +
            longint'(already + 1) * rhm_mitq_pkg::TABLE_PROGRESS_CYCLES;
        ptable_dues++;
      end
    end
    foreach (due_at[key]) begin
      int unsigned b;
      int unsigned row;
      b = key / LIMIT_KEY_ROWS;
      row = key % LIMIT_KEY_ROWS;
      if (!u_device.due_acts[b].exists(row)) begin
        if (cycle - due_at[key] > ptable_due_longest) ptable_due_longest = cycle - due_at[key];
        done.push_back(key);
      end else if (cycle - due_at[key] > due_limit[key] && !late_due.exists(key)) begin
        late_due[key] = 1'b1;
        fail($sformatf("table row %0d of bank %0d due for %0d cycles without its mitigation, bound %0d",
                       row, b, cycle - due_at[key], due_limit[key]));
      end
    end
    foreach (done[i]) begin
      due_at.delete(done[i]);
      due_limit.delete(done[i]);
      late_due.delete(done[i]);
    end
  end
endtask

// The device raises its alert every interval once the block is enabled, and
// holds it until the back-off has its RFMs
task automatic pulse_alerts(input int unsigned interval);
  while (u_device.prac_hold) @(posedge clk);
  forever begin
    wait_cycles(interval);
    u_device.alert_drive = ALERT_HIGH;
    wait_cycles(4);
    u_device.alert_drive = ALERT_DEVICE;
  end
endtask

task automatic test_prac_table_bound(input bit alerts);
  knobs.refs_per_epoch = 16;
  knobs.postpone_max = 4;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 30;
  quar_start_limit = 1_000_000;
  watchdog_limit = 2_000_000;
  add_hot_groups(2, 20);
  if (alerts) begin
    prac.enables = PRAC_ALERT_EN;
    prac.alert_level = 0;
    prac.rfm_per_alert = 2;
    prac.window = 102;
  end
  u_sched.late_mode = 1'b1;
  fork
    watch_table_bounds();
    if (alerts) pulse_alerts(1_500);
  join_none
  start_env(1'b0);
  wait_failsafe_end();
  wait_boundaries(1, 200_000);
  $display("%s: %0d table jobs, longest %0d cycles from dispatch until each victim had a refresh ACT (TABLE_JOB_CYCLES %0d); %0d table rows due, longest %0d cycles from due to mitigation (TABLE_PROGRESS_CYCLES %0d)",
           TEST, ptable_jobs, ptable_job_longest, rhm_mitq_pkg::TABLE_JOB_CYCLES, ptable_dues,
           ptable_due_longest, rhm_mitq_pkg::TABLE_PROGRESS_CYCLES);
  $display("%s: %0d alerts, %0d RFMab, longest injection %0d cycles from its valid to its ACT (bound %0d), %0d within %0d of it",
           TEST, u_device.alert_edges, u_device.rfm_seen[0], u_sched.inj_wait_longest,
           u_sched.inj_bound(), u_sched.inj_late_acts, u_sched.LATE_GUARD);
  if (ptable_jobs < 4 * NUM_BANKS) begin
    fail($sformatf("scenario not reached: %0d table jobs", ptable_jobs));
  end
  if (alerts && u_device.alert_edges < 4) begin
    fail($sformatf("scenario not reached: %0d alerts", u_device.alert_edges));
  end
  if (u_sched.inj_late_acts == 0) fail("scenario not reached: no injection shown near the bound");
  if (u_sched.inj_wait_longest > u_sched.inj_bound()) begin
    fail($sformatf("the scheduler showed an injection's ACT %0d cycles after its valid, past the bound of %0d",
                   u_sched.inj_wait_longest, u_sched.inj_bound()));
  end
endtask

// Cache seeds against the overflow. Rows of bank 2 spread over its FPT rows
// move, then a reset of the block alone and a warm start enter fail-safe
// mode. Hot groups of every host group of the bank, whose lines fill its RCT
// row (the one RCT row a bank has in the reduced size), keep the row-count
// cache missing into that row while walks of the moved rows, their returns
// and hammered rows of the bank seed chains there. No row may flip or go past
// its slack, every due row must be mitigated, no assertion may fire, and the
// bank must be allowed and idle within the drain bound of the fail-safe end.
task automatic test_cache_seeds();
  int unsigned bank;
  int unsigned rows[$];
  int unsigned hammered[$];
  int unsigned moved;
  longint unsigned failsafe_end;
  longint unsigned deadline;
  bit settled;
  quar_knobs();
  knobs.t_rh = 200;
  knobs.t_g = 16;
  knobs.refs_per_epoch = 32;
  knobs.traffic_percent = 0;
  knobs.hot_rows_per_group = GROUP_ROWS;
  knobs.pending_max = 256;
  watchdog_limit = 1_200_000;
  bank = 2;
  for (int k = 0; k < 4; k++) rows.push_back(300 + 2100 * k);
  hammered = '{700, 702, 2900, 5100};
  for (int unsigned g = 0; g < host_row_limit() / GROUP_ROWS; g++) begin
    hot_group_t hot;
    hot.bank = bank;
    hot.group = g;
    hot_groups.push_back(hot);
  end
  start_env(1'b1);
  wait_boundaries(1, 200_000);
  migrate_rows(bank, rows, 150_000, moved);
  $display("%s: %0d of %0d rows of bank %0d moved", TEST, moved, rows.size(), bank);
  if (moved < 2) begin
    fail($sformatf("scenario not reached: %0d rows moved", moved));
    return;
  end
  knobs.traffic = TRAFFIC_NONE;
  wait_host_empty(100_000);
  while (!u_sched.quiet() || !u_meta.quiet()) @(posedge clk);

  // Reset alone, warm start, then misses, walks and hammering into the bank
  seed_room_bank = bank;
  fork
    watch_peaks();
    watch_seed_room();
  join_none
  knobs.quar_warm = 1'b1;
  reset_block(8);
  seed_room_count = 1'b1;
  program_block(1'b0);
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 40;
  for (int step = 0; step < 12; step++) begin
    data_traffic(bank, rows, 8, 30);
    hammer(bank, hammered, 4);
    wait_cycles(knobs.refs_per_epoch * knobs.timing.refi / 6);
  end
  wait_failsafe_end();
  seed_room_count = 1'b0;
  failsafe_end = cycle;
  $display("%s: %0d metadata ACTs to %0d table rows of bank %0d in fail-safe mode, %0d of its table rows dispatched, the RCT row %0d times",
           TEST, seed_room_acts, seed_room_rows.size(), bank, seed_room_jobs.size(),
           seed_room_jobs.exists(table_base) ? seed_room_jobs[table_base] : 0);
  if (!seed_room_rows.exists(table_base) || seed_room_rows.size() < 2) begin
    fail("scenario not reached: the RCT row and another table row of the bank were not both opened in fail-safe mode");
  end

  // The work drains within the bound
  knobs.traffic = TRAFFIC_NONE;
  deadline = failsafe_end + drain_cycles();
  settled = 1'b0;
  while (!settled && cycle < deadline) begin
    @(posedge clk);
    settled = host_q.size() == 0 && stat_req_in == stat_req_out && u_sched.quiet() &&
        u_meta.quiet() && rhm_model_counter(CNT_OUTSTANDING) == 0 && act_allow == '1;
  end
  $display("%s: valid slots / rows due in the model at most, per bank:%s (CAPACITY %0d)", TEST,
           peaks_text(), rhm_mitq_pkg::CAPACITY);
  if (!settled) begin
    report_stall();
    fail($sformatf("act_allow %b, %0d requests inside the block or the scheduler, %0d rows due in the model, %0d cycles after the fail-safe end (bound %0d)",
                   act_allow, stat_req_in - stat_req_out, rhm_model_counter(CNT_OUTSTANDING),
                   cycle - failsafe_end, drain_cycles()));
    void'(rhm_model_final_check());
    $fatal(1, "%s: %0d errors", TEST, errors);
  end
  $display("%s: every bank allowed and idle %0d cycles after the fail-safe end (bound %0d)", TEST,
           cycle - failsafe_end, drain_cycles());
endtask

task automatic run_limit_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "top_lane_wait": test_lane_wait();
    "top_prac_table_bound": test_prac_table_bound(1'b1);
    "top_table_job_bound": test_prac_table_bound(1'b0);
    "top_cache_seeds": test_cache_seeds();
    default: found = 1'b0;
  endcase
endtask
