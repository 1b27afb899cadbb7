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
  AT_OLD_RPT
} move_point_e;

// Resets of the block alone at one point of a move: in the hold, which
// waits while the scheduler refuses every request and one to the row sits on
// req_o, while the copy write waits for its acknowledgement, 0, 3, 4 and 6
// cycles after the second FPT entry lands (its acknowledgement, install and
// release), or after it during an onward move (old RPT). Each reset is followed by a warm start and two boundaries
// of fail-safe mode.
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
  for (int step = 0; step < (point == AT_INSTALL ? 4 : 2); step++) begin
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
  if (ptr_losses < 2) fail($sformatf("%0d pointer-line losses reported, expected 2", ptr_losses));
  knobs.traffic = TRAFFIC_UNIFORM;
  wait_failsafe_end();
  wait_host_empty(200_000);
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
                      "top_cov_rcc_classes"};
endfunction

task automatic run_cov_test();
  case (TEST)
    "top_cov_queue_banks": test_cov_queue_banks();
    "top_cov_quar_hold": test_cov_quar_step(AT_HOLD);
    "top_cov_quar_copy_write": test_cov_quar_step(AT_COPY_WRITE);
    "top_cov_quar_install": test_cov_quar_step(AT_INSTALL);
    "top_cov_quar_old_rpt": test_cov_quar_step(AT_OLD_RPT);
    "top_cov_copy_classes": test_cov_copy_classes();
    "top_cov_ptr_classes": test_cov_ptr_classes();
    "top_cov_walk_classes": test_cov_walk_classes();
    "top_cov_ptr_loss": test_cov_ptr_loss();
    "top_cov_rcc_classes": test_cov_rcc_classes();
    default: $fatal(1, "unknown test %s", TEST);
  endcase
endtask
