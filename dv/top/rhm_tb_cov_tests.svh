// Test sequences for the cover points that the other tests leave open

// Pools of eight rows in every bank brought to T_H - 1, then rounds of one
// ACT per row, so that more rows are due in each bank than its queue holds
task automatic test_cov_queue_banks();
  int unsigned t_h;
  int unsigned pool[NUM_BANKS][$];
  knobs.refs_per_epoch = 64;
  knobs.n_pro = 255;
  knobs.traffic_percent = 5;
  watchdog_limit = 1_500_000;
  start_env(1'b1);
  wait_boundaries(1, 200_000);
  t_h = rhm_model_t_h();
  for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    for (int k = 0; k < 8; k++) pool[b].push_back(neighbor(b, 1000 + 700 * b, 4 * k));
  end
  for (int unsigned n = 0; n + 1 < t_h; n++) begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) hammer(b, pool[b], 1);
  end
  wait_host_empty(400_000);
  for (int round = 0; round < 4; round++) begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) hammer(b, pool[b], 1);
    wait_host_empty(200_000);
  end
endtask

// Points of a move that the front end can time, for resets of the block alone
typedef enum int {
  AT_HOLD,
  AT_COPY_WRITE,
  AT_INSTALL,
  AT_OLD_RPT,
  AT_NEW_RPT
} move_point_e;

// Resets of the block alone at one point of a move: in the hold, which
// waits while the scheduler refuses every request and one to the row sits on
// req_o, while the copy write waits for its acknowledgement, 0, 3, 4 and 6
// cycles after the second FPT entry lands (its acknowledgement, install and
// release), after it during an onward move (old RPT), or once up to 3 cycles
// after the first write of the new RPT entry is accepted (new RPT). Each reset
// is followed by a warm start and two boundaries of fail-safe mode.
task automatic test_cov_quar_step(input move_point_e point);
  int unsigned rows[$];
  quar_knobs();
  knobs.refs_per_epoch = 16;
  knobs.traffic_percent = 10;
  knobs.meta_lat_min = 8;
  knobs.meta_lat_max = 40;
  watchdog_limit = 1_000_000;
  start_env(1'b1);
  wait_boundaries(1, 300_000);
  for (int k = 0; k < 4; k++) rows.push_back(1500 + 37 * k);
  for (int step = 0; step < (point == AT_INSTALL ? 4 : point == AT_NEW_RPT ? 1 : 2); step++) begin
    longint unsigned start;
    longint unsigned end_cycle;
    int unsigned row;
    int unsigned one[$];
    int unsigned delay;
    bit reached;
    row = rows[step];
    one.push_back(row);

    // The old RPT entry is cleared only when a row moves on from a slot
    if (point == AT_OLD_RPT) begin
      int unsigned moved;
      migrate_rows(5, one, 100_000, moved);
      if (moved == 0) fail($sformatf("scenario not reached: row %0d did not move", row));
    end
    data_traffic(5, one, 16, 60);
    case (point)
      AT_HOLD: start = u_device.quar_jobs;
      AT_COPY_WRITE: start = u_meta.copy_writes;
      AT_NEW_RPT: start = u_meta.rpt_new_writes;
      default: start = u_meta.fpt_landed + 1;
    endcase
    hammer_row(5, row, 2 * rhm_model_t_h());
    end_cycle = cycle + 200_000;
    reached = 1'b0;
    while (cycle < end_cycle && !reached) begin
      @(posedge clk);
      case (point)
        AT_HOLD: reached = u_device.quar_jobs > start;
        AT_COPY_WRITE: reached = u_meta.copy_writes > start;
        AT_NEW_RPT: reached = u_meta.rpt_new_writes > start;
        default: reached = u_meta.fpt_landed > start;
      endcase
    end
    if (!reached) fail($sformatf("scenario not reached: no move point %s seen", point.name()));
    case (point)
      AT_HOLD: begin
        knobs.req_bp_percent = 100;
        delay = 3000;
      end
      AT_COPY_WRITE: delay = urange(0, 4);
      AT_NEW_RPT: delay = urange(0, 3);
      AT_INSTALL: delay = step == 0 ? 0 : step + 2 + step / 3;
      default: delay = urange(3, 30);
    endcase
    wait_cycles(delay);
    $display("%s: reset at move point %s, %0d cycles after it, cycle %0d", TEST, point.name(), delay,
             cycle);
    knobs.quar_warm = 1'b1;
    knobs.inj_bp_percent = 0;
    reset_block(urange(1, 20));
    knobs.inj_bp_percent = 20;
    knobs.req_bp_percent = 10;
    program_block(1'b0);
    host_q.delete();
    data_traffic(5, rows, 100, 30);
    wait_host_empty(200_000);
    wait_boundaries(2, 300_000);
  end
  data_traffic(5, rows, 200, 0);
  wait_host_empty(200_000);
endtask

// Copy reads of four home rows answer corrected, uncorrectable, poisoned or
// late, and their moves go on or are abandoned
task automatic test_cov_copy_classes();
  fault_e classes[4];
  quar_knobs();
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 10;
  knobs.meta_lat_max = 120;
  watchdog_limit = 1_000_000;
  classes = '{FAULT_CORRECTED, FAULT_UNCORR, FAULT_POISONED, FAULT_TIMEOUT};
  start_env(1'b1);
  wait_boundaries(1, 300_000);
  foreach (classes[k]) begin
    int unsigned row;
    row = 2000 + 53 * k;
    u_meta.make_line_bad(line_addr_t'({bank_t'(6), row_t'(row), col_t'(LINES_PER_ROW / 2)}),
                         classes[k]);
    hammer_row(6, row, rhm_model_t_h() + 4);
    wait_host_empty(200_000);
    wait_cycles(6000);
  end
  if (u_meta.bad_line_reads < 4) begin
    fail($sformatf("scenario not reached: %0d bad copy reads", u_meta.bad_line_reads));
  end
endtask

// Primary RPT lines answer each class in a warm start, and primary FPT lines
// answer each class on the walks that follow it, while the mirrors stay good.
// Background traffic stops before the reset, because its demand would fill
// the front end's queue behind act_allow in the fail-safe mode that follows
// it, and the walks would then start only when the mode ends.
task automatic test_cov_ptr_classes();
  int unsigned bank;
  int unsigned rows[$];
  int unsigned away[$];
  int unsigned moved;
  fault_e classes[4];
  quar_knobs();
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 10;
  knobs.meta_lat_max = 120;
  watchdog_limit = 1_500_000;
  classes = '{FAULT_CORRECTED, FAULT_UNCORR, FAULT_POISONED, FAULT_TIMEOUT};
  bank = 6;
  start_env(1'b1);
  wait_boundaries(1, 300_000);
  for (int k = 0; k < 8; k++) rows.push_back(3000 + 61 * k);
  migrate_rows(bank, rows, 300_000, moved);
  data_traffic(bank, rows, 200, 60);
  wait_host_empty(200_000);
  foreach (rows[i]) if (is_away(bank, rows[i])) away.push_back(rows[i]);
  if (away.size() < 8) begin
    fail($sformatf("scenario not reached: %0d of %0d rows moved", away.size(), rows.size()));
    return;
  end
  knobs.traffic = TRAFFIC_NONE;
  wait_host_empty(200_000);

  // Initializer reads in the warm start
  foreach (classes[k]) begin
    u_meta.make_line_bad(rpt_line(slot_t'(slot_of(bank, away[k])), 1'b0, row_t'(table_base)),
                         classes[k]);
  end
  knobs.quar_warm = 1'b1;
  reset_block(8);
  program_block(1'b0);

  // Walks of the rows still away, with an empty pointer cache
  away.sort() with (slot_of(bank, item));
  away.reverse();
  for (int k = 0; k < 4 && k < away.size(); k++) begin
    if (!is_away(bank, away[k])) continue;
    u_meta.make_line_bad(fpt_line(bank_t'(bank), row_t'(away[k]), 1'b0, row_t'(table_base)),
                         classes[k]);
    host_q.push_back(make_req(bank, away[k], 0, 1'b0));
  end

  // The walks start as soon as their requests are in, and demand waits for
  // the end of the fail-safe mode of the reset
  begin
    longint unsigned end_cycle;
    end_cycle = cycle + 10_000;
    while (host_q.size() != 0 && cycle < end_cycle) @(posedge clk);
    if (host_q.size() != 0) fail("the walk requests were not taken after the warm start");
  end
  knobs.traffic = TRAFFIC_UNIFORM;
  data_traffic(bank, rows, 100, 30);
  wait_failsafe_end();
  wait_host_empty(200_000);
  wait_boundaries(2, 400_000);
  if (u_meta.bad_line_reads == 0) fail("scenario not reached: no bad line was read");
endtask

// Walks that meet each response class on a primary FPT line while the mirror
// is good. The pointer cache is direct mapped on the row id
// {rank, bg, ba, row}, with index r[11:0] XOR r[15:12] in this size, so a row
// and the row of the same bank with bits 12 and 0 flipped share an entry, and
// moving the second evicts the first.
task automatic test_cov_walk_classes();
  int unsigned bank;
  fault_e classes[4];
  quar_knobs();
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 10;
  knobs.meta_lat_max = 120;
  watchdog_limit = 1_200_000;
  classes = '{FAULT_CORRECTED, FAULT_UNCORR, FAULT_POISONED, FAULT_TIMEOUT};
  bank = 3;
  start_env(1'b1);
  wait_boundaries(1, 300_000);
  foreach (classes[k]) begin
    int unsigned row;
    int unsigned rival;
    int unsigned one[$];
    int unsigned moved;
    row = 2500 + 61 * k;
    rival = row ^ 32'h1001;
    one.push_back(row);
    migrate_rows(bank, one, 200_000, moved);
    one[0] = rival;
    migrate_rows(bank, one, 200_000, moved);
    if (!is_away(bank, row) || !is_away(bank, rival)) begin
      fail($sformatf("scenario not reached: rows %0d and %0d not both away", row, rival));
      continue;
    end
    u_meta.make_line_bad(fpt_line(bank_t'(bank), row_t'(row), 1'b0, row_t'(table_base)),
                         classes[k]);
    host_q.push_back(make_req(bank, row, 0, 1'b0));
    wait_host_empty(100_000);
    wait_cycles(5000);
  end
  if (u_meta.bad_line_reads < 4) begin
    fail($sformatf("scenario not reached: %0d bad FPT reads", u_meta.bad_line_reads));
  end
endtask

// Walks that find both FPT copies bad, twice, the second time in the
// fail-safe mode that the first loss started. Fail-safe mode takes no
// migration, so both rows and their rivals (see above) move first. Each
// request leaves with error set, and the model enters fail-safe mode at each
// loss report. Background traffic stops for the two walks, because in
// fail-safe mode its demand fills the front end's queue behind act_allow and
// the second request would get in only after the mode has ended.
task automatic test_cov_ptr_loss();
  int unsigned bank;
  quar_knobs();
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 10;
  knobs.meta_lat_max = 120;
  watchdog_limit = 1_200_000;
  bank = 3;
  start_env(1'b1);
  follow_ptr_losses();
  wait_boundaries(1, 300_000);
  ptr_loss_allowed = 1'b1;
  for (int k = 0; k < 2; k++) begin
    int unsigned one[$];
    int unsigned moved;
    one.push_back(2800 + 61 * k);
    migrate_rows(bank, one, 200_000, moved);
    one[0] = (2800 + 61 * k) ^ 32'h1001;
    migrate_rows(bank, one, 200_000, moved);
  end
  knobs.traffic = TRAFFIC_NONE;
  wait_host_empty(200_000);
  for (int k = 0; k < 2; k++) begin
    int unsigned row;
    longint unsigned errors_before;
    longint unsigned end_cycle;
    row = 2800 + 61 * k;
    if (!is_away(bank, row) || !is_away(bank, row ^ 32'h1001)) begin
      fail($sformatf("scenario not reached: rows %0d and %0d not both away", row, row ^ 32'h1001));
      continue;
    end
    u_meta.make_line_bad(fpt_line(bank_t'(bank), row_t'(row), 1'b0, row_t'(table_base)),
                         FAULT_UNCORR);
    u_meta.make_line_bad(fpt_line(bank_t'(bank), row_t'(row), 1'b1, row_t'(table_base)),
                         FAULT_UNCORR);
    errors_before = ptr_loss_requests;
    host_q.push_back(make_req(bank, row, 0, 1'b0));

    // In fail-safe mode each read of the walk can wait for its table row's
    // refresh job
    wait_ptr_loss(200_000, $sformatf("walk %0d of a row whose FPT line is bad in both copies", k));
    end_cycle = cycle + 100_000;
    while (ptr_loss_requests == errors_before && cycle < end_cycle) @(posedge clk);
    if (ptr_loss_requests == errors_before) begin
      report_stall();
      fail("a row whose FPT line is bad in both copies left without error");
    end
  end
  if (u_fault.losses[LOSS_PTR] < 2) begin
    fail($sformatf("%0d pointer-line losses reported, expected 2", u_fault.losses[LOSS_PTR]));
  end
  knobs.traffic = TRAFFIC_UNIFORM;
  wait_failsafe_end();
  wait_host_empty(200_000);
endtask

// Filter clears seen by the watcher below, and those with a request parked
longint unsigned clears_seen = 0;
longint unsigned clears_parked = 0;

task automatic watch_clears();
  forever begin
    @(posedge clk);
    if (block_rst_n && u_cover.clear_start) begin
      clears_seen++;
      if (u_cover.parked) clears_parked++;
      $display("%s: filter clear starts at cycle %0d, %s parked", TEST, cycle,
               u_cover.parked ? "a request" : "no request");
    end
  end
endtask

// A filter clear while requests wait on walks. Two rows of each of two banks
// and their rivals in the pointer cache (see above) move in one epoch, and
// then two rows of a third bank. Through the next epoch, in which the half
// drains and its filter is cleared, the four rows of the first banks take
// one request at a time by turns, so that each misses the cache, parks and
// walks, while its filter bit stays set until the clear. The walks are slow
// and the requests few, so that a row is parked most of the time but never
// becomes due. The rows of the third bank return last and take no request.
task automatic test_cov_clear_parked();
  int unsigned banks[2];
  int unsigned rows[$];
  int unsigned tail[$];
  longint unsigned boundary;
  int unsigned moved;
  quar_knobs();
  knobs.refs_per_epoch = 32;
  knobs.traffic_percent = 0;
  knobs.meta_lat_min = 200;
  knobs.meta_lat_max = 400;
  watchdog_limit = 800_000;
  banks = '{2, 5};
  rows.push_back(2300);
  rows.push_back(2300 ^ 32'h1001);
  tail.push_back(3100);
  tail.push_back(3400);
  start_env(1'b1);
  fork
    watch_clears();
  join_none
  wait_boundaries(1, 300_000);
  foreach (banks[i]) begin
    migrate_rows(banks[i], rows, 100_000, moved);
    if (moved < rows.size()) begin
      fail($sformatf("scenario not reached: %0d of %0d rows of bank %0d moved", moved, rows.size(),
                     banks[i]));
    end
  end
  migrate_rows(7, tail, 100_000, moved);
  wait_boundaries(1, 300_000);

  // One request at a time until the clear has started or the epoch has ended
  boundary = u_device.boundaries;
  for (int n = 0; clears_parked == 0 && u_device.boundaries == boundary && n < 20_000; n++) begin
    longint unsigned end_cycle;
    host_q.push_back(make_req(banks[n % 2], rows[(n / 2) % 2], $urandom % knobs.col_limit,
                              chance(40)));
    end_cycle = cycle + 20_000;
    while ((host_q.size() != 0 || stat_req_in != stat_req_out) && cycle < end_cycle) begin
      @(posedge clk);
    end
  end
  foreach (banks[i]) data_traffic(banks[i], rows, 50, 0);
  wait_host_empty(200_000);
  $display("%s: %0d filter clears, %0d with a request parked", TEST, clears_seen, clears_parked);
  if (clears_parked == 0) fail("scenario not reached: no filter clear with a request parked");
  expect_moves(PTR_CNT_RETURNS, 1, "returns");
endtask

// Resets of the block alone with metadata responses due. The front end holds
// a response that it offers in reset until it is taken, and the interface
// specification lets every port transfer in the first cycle after reset, so
// the response must be taken then (and dropped, because the block waits for
// meta_idle_i).
task automatic test_cov_meta_first_cycle();
  int unsigned offered;
  knobs.refs_per_epoch = 16;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 80;
  knobs.meta_lat_min = 40;
  knobs.meta_lat_max = 120;
  watchdog_limit = 400_000;
  add_hot_groups(6, 5);
  start_env(1'b1);
  offered = 0;
  for (int round = 0; round < 3; round++) begin
    bit valid_first;
    bit ready_first;
    int unsigned held;
    longint unsigned end_cycle;
    wait_cycles(urange(8_000, 12_000));
    end_cycle = cycle + 20_000;
    // Reset between the edges of a cycle with a response on the port, so
    // that the front end holds it through the reset
    do @(negedge clk);
    while (!(u_meta.held.size() >= 4 && meta_rsp_valid) && cycle < end_cycle);
    held = u_meta.held.size();
    fork
      begin
        @(posedge block_rst_n);
        @(negedge clk);
        valid_first = meta_rsp_valid;
        ready_first = meta_rsp_ready;
      end
      reset_block(urange(20, 40), 1'b0, 1'b1);
    join
    $display("%s: reset %0d with %0d metadata requests held, a response %s in the first cycle after it",
             TEST, round, held,
             !valid_first ? "not offered" : ready_first ? "taken" : "refused");
    if (valid_first) begin
      offered++;
      if (!ready_first) fail("metadata response refused in the first cycle after reset");
    end
    program_block(1'b0);
  end
  wait_cycles(10_000);
  if (offered == 0) fail("scenario not reached: no metadata response offered after a reset");
endtask

// One RCT read answered in each class, with hot groups in every bank so
// that the row-count cache keeps reading lines
task automatic test_cov_rcc_classes();
  fault_e classes[4];
  knobs.refs_per_epoch = 64;
  knobs.traffic = TRAFFIC_HOT;
  knobs.meta_timeout = 2000;
  knobs.meta_lat_max = 120;
  watchdog_limit = 600_000;
  classes = '{FAULT_CORRECTED, FAULT_UNCORR, FAULT_POISONED, FAULT_TIMEOUT};
  add_hot_groups(6, 5);
  start_env(1'b1);
  wait_cycles(40_000);
  foreach (classes[k]) begin
    u_meta.inject(classes[k], 1);
    wait_cycles(8000);
  end
  foreach (classes[k]) begin
    if (u_meta.fault_count[classes[k]] == 0) begin
      fail($sformatf("scenario not reached: no RCT read took fault class %0d", classes[k]));
    end
  end
endtask

// Sequences of this file, by test name; returns 0 for any other name
function automatic bit is_cov_test(input string name);
  return name inside {"top_cov_queue_banks", "top_cov_quar_hold", "top_cov_quar_copy_write",
                      "top_cov_quar_install", "top_cov_quar_old_rpt", "top_cov_copy_classes",
                      "top_cov_ptr_classes", "top_cov_walk_classes", "top_cov_ptr_loss",
                      "top_cov_rcc_classes", "top_cov_quar_new_rpt", "top_cov_clear_parked",
                      "top_cov_meta_first_cycle"};
endfunction

task automatic run_cov_test();
  case (TEST)
    "top_cov_queue_banks": test_cov_queue_banks();
    "top_cov_quar_hold": test_cov_quar_step(AT_HOLD);
    "top_cov_quar_copy_write": test_cov_quar_step(AT_COPY_WRITE);
    "top_cov_quar_install": test_cov_quar_step(AT_INSTALL);
    "top_cov_quar_old_rpt": test_cov_quar_step(AT_OLD_RPT);
    "top_cov_quar_new_rpt": test_cov_quar_step(AT_NEW_RPT);
    "top_cov_clear_parked": test_cov_clear_parked();
    "top_cov_meta_first_cycle": test_cov_meta_first_cycle();
    "top_cov_copy_classes": test_cov_copy_classes();
    "top_cov_ptr_classes": test_cov_ptr_classes();
    "top_cov_walk_classes": test_cov_walk_classes();
    "top_cov_ptr_loss": test_cov_ptr_loss();
    "top_cov_rcc_classes": test_cov_rcc_classes();
    default: $fatal(1, "unknown test %s", TEST);
  endcase
endtask

// Fail-safe entries for the losses that name no rows: the tracker's and the
// row-count cache's scrub overrunning a boundary, and a parity error in the
// mitigation queue's slot RAM. The block reports each with the ranks quiet,
// rhm_tb_fault tells the reference model in the cycle of the report, and
// traffic then runs through the fail-safe mode to the final checks.

localparam int unsigned ERR_MITQ_PARITY_BIT = 2;
localparam int unsigned ERR_FAILSAFE_BIT = 11;

task automatic loss_watch_begin(input loss_vec_t causes);
  u_apb.write(REG_ERR_STATUS, (1 << NUM_ERR) - 1);
  u_apb.write(reg_stat(STAT_FAILSAFE_INDEX), 0);
  u_fault.expected = causes;
  u_fault.watch = 1'b1;
endtask

// Error bits and fail-safe entries after the losses of a test
task automatic loss_watch_check(input loss_e cause, input int unsigned err_bits);
  int unsigned status;
  int unsigned entries;
  $display("%s: %0d loss reports in %0d cycles (tracker %0d, cache %0d, queue %0d), %0d with an ACT within 3 cycles",
           TEST, u_fault.losses[LOSS_GCT] + u_fault.losses[LOSS_RCC] + u_fault.losses[LOSS_MITQ],
           u_fault.loss_cycles, u_fault.losses[LOSS_GCT], u_fault.losses[LOSS_RCC],
           u_fault.losses[LOSS_MITQ], u_fault.close_acts);
  if (u_fault.losses[cause] == 0) begin
    fail($sformatf("scenario not reached: no loss of cause %s", cause.name()));
    return;
  end
  u_apb.read(REG_ERR_STATUS, status);
  if ((status & err_bits) != err_bits) begin
    fail($sformatf("error status %h after the loss, expected bits %h set", status, err_bits));
  end
  read_stat(STAT_FAILSAFE_INDEX, entries);
  if (entries != u_fault.loss_cycles) begin
    fail($sformatf("STAT_FAILSAFE counted %0d, the block reported losses in %0d cycles", entries,
                   u_fault.loss_cycles));
  end
endtask

// Demand to every bank, then rows of two banks hammered, all in fail-safe mode
task automatic loss_failsafe_traffic();
  knobs.traffic = TRAFFIC_UNIFORM;
  knobs.traffic_percent = 10;
  wait_cycles(3000);
  knobs.traffic = TRAFFIC_NONE;
  for (int n = 0; n < 150; n++) begin
    hammer_row(1, 3000, 1);
    hammer_row(1, 3002, 1);
    hammer_row(6, 5000, 1);
  end
  wait_host_empty(200_000);
endtask

// The scheduler postpones REFs while demand is queued and issues the owed
// ones back to back, tRFC apart, once it stops. With two REFs an epoch, a
// burst of four holds an epoch of about 354 cycles, shorter than a scrub
// pass of the tracker on an idle rank (one cycle per entry, 784 entries).
task automatic test_cov_loss_gct();
  knobs.refs_per_epoch = 2;
  knobs.postpone = 1'b1;
  knobs.postpone_max = 4;
  knobs.traffic = TRAFFIC_NONE;
  watchdog_limit = 400_000;
  start_env(1'b1);
  wait_boundaries(2, 30_000);
  loss_watch_begin(loss_vec_t'(1) << LOSS_GCT);

  // Six tREFI of demand in every bank, a few ACTs to each group
  for (int unsigned n = 0; n < 480; n++) begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      int unsigned row;
      row = (n % GROUPS_PER_BANK) * GROUP_ROWS + (n / GROUPS_PER_BANK) * 5 + b;
      if (row >= QUAR_BASE_DEFAULT) row -= GROUP_ROWS;
      host_q.push_back(make_req(b, row, $urandom % knobs.col_limit, chance(30)));
    end
  end
  wait_host_empty(200_000);
  while (u_sched.ref_owed[0] != 0 || u_sched.ref_owed[1] != 0) @(posedge clk);
  wait_cycles(500);
  knobs.postpone = 1'b0;
  loss_watch_check(LOSS_GCT, 1 << ERR_FAILSAFE_BIT);
  loss_failsafe_traffic();
  wait_boundaries(2, 40_000);
endtask

// REFs every 8 cycles make an epoch of 16, shorter than the cache's scrub of
// RCC_SETS free cycles and the tracker's, so the first boundary that overruns
// both reports LOSS_RCC and LOSS_GCT together and enters fail-safe mode. In
// that mode REFs wait for the cache's scrub, so only LOSS_GCT follows. The
// programmed tREFI stays at its default, far above the specification's
// floor, and the cache's assertion on the scrub is off for those boundaries.
task automatic test_cov_loss_rcc();
  knobs.refs_per_epoch = 2;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 20;
  watchdog_limit = 400_000;
  add_hot_groups(2, 20);
  start_env(1'b1);
  wait_boundaries(2, 30_000);
  knobs.traffic = TRAFFIC_NONE;
  wait_host_empty(100_000);
  while (!u_sched.quiet() || !u_meta.quiet()) @(posedge clk);

  // In fail-safe mode no boundary overruns the cache's scrub, so the burst
  // must overrun it before any other loss: it starts once both scrubs of the
  // last boundary are done (3,136 cycles for the tracker's), well before the
  // next one
  wait_boundaries(1, 30_000);
  wait_cycles(3_300);
  loss_watch_begin((loss_vec_t'(1) << LOSS_GCT) | (loss_vec_t'(1) << LOSS_RCC));

  $assertoff(0, u_dut.u_rcc);
  knobs.timing.refi = 8;
  knobs.timing.rfc = 3;
  for (int unsigned r = 0; r < NUM_RANKS; r++) u_sched.ref_next[r] = cycle + 2 + r;
  wait_cycles(160);
  knobs.timing = ddr5_timing(1'b0);
  for (int unsigned r = 0; r < NUM_RANKS; r++) begin
    u_sched.ref_next[r] = cycle + knobs.timing.refi / NUM_RANKS * (r + 1);
  end
  wait_cycles(200);
  $asserton(0, u_dut.u_rcc);

  loss_watch_check(LOSS_RCC, 1 << ERR_FAILSAFE_BIT);
  if (u_fault.losses[LOSS_GCT] == 0) fail("no LOSS_GCT at the boundaries of the short epochs");
  loss_failsafe_traffic();
  wait_boundaries(2, 40_000);
endtask

// A table neighbour counts exactly, so its ACTs give its bank a valid slot.
// With row address bit 12 inverted, logical rows 0 and 1 are the neighbours
// above the table's physical block. A flipped bit in the bank's slot word is
// found at the next update of the bank.
task automatic test_cov_loss_mitq();
  int unsigned bank;
  int unsigned status;
  bank = 2;
  for (int unsigned r = 0; r < NUM_RANKS; r++) swizzle_xor[r] = 1 << 12;
  knobs.refs_per_epoch = 4;
  knobs.n_pro = 255;
  knobs.traffic = TRAFFIC_NONE;
  watchdog_limit = 400_000;
  start_env(1'b1);
  wait_boundaries(2, 40_000);
  hammer_row(bank, 1, 3);
  wait_host_empty(20_000);
  while (!u_sched.quiet() || !u_meta.quiet()) @(posedge clk);
  wait_cycles(100);
  loss_watch_begin(loss_vec_t'(1) << LOSS_MITQ);

  // Fault injection: one bit of the stored word
  @(negedge clk);
  u_fault.flip_mitq_slot_bit(rank_of_bank(bank), bank % BANKS_PER_RANK, 7);
  $display("%s: cycle %0d: bit 7 of the slot word of bank %0d flipped", TEST, cycle, bank);
  hammer_row(bank, 1, 1);
  wait_host_empty(20_000);
  wait_cycles(100);
  loss_watch_check(LOSS_MITQ, (1 << ERR_FAILSAFE_BIT) | (1 << ERR_MITQ_PARITY_BIT));
  loss_failsafe_traffic();
  wait_boundaries(2, 60_000);
endtask

task automatic run_loss_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "top_cov_loss_gct": test_cov_loss_gct();
    "top_cov_loss_rcc": test_cov_loss_rcc();
    "top_cov_loss_mitq": test_cov_loss_mitq();
    default: found = 1'b0;
  endcase
endtask
