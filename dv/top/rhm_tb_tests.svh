// Test sequences of rhm_tb, one per wrapper

// Uniform random traffic at the peak ACT rate, with the act_allow measurement.
// The reduced configuration has 8 banks, so tRC is shortened to 10 cycles to
// let one ACT every two cycles through, and 64 REFs per epoch give about 136
// ACTs per group per epoch as in the full size.
task automatic test_uniform();
  knobs.refs_per_epoch = 64;
  knobs.timing.rc = 10;
  knobs.timing.ras = 6;
  knobs.timing.rp = 4;
  knobs.req_bp_percent = 3;
  knobs.reserved_percent = 1;
  watchdog_limit = 900_000;
  start_env(1'b1);
  wait_cycles(20_000);
  measure_begin();
  wait_boundaries(2, 400_000);
  measure_end(1.0);
  if (real'(stat_acts[SRC_DEMAND] - meas_acts_start) / real'(cycle - meas_cycle_start) < 0.45) begin
    fail("uniform traffic fell below 0.45 demand ACTs per cycle, not the peak rate");
  end
endtask

// T_H - 1 activations just before and just after a boundary, single-sided in
// bank 1 and double-sided in bank 2, then hammering on into the new epoch
task automatic test_epoch_edge();
  knobs.refs_per_epoch = 24;
  knobs.n_pro = 255;
  knobs.traffic_percent = 10;
  watchdog_limit = 1_500_000;
  start_env(1'b1);
  wait_boundaries(1, 200_000);
  for (int round = 0; round < 2; round++) begin
    int unsigned single_row;
    int unsigned victim;
    int unsigned t_h;
    single_row = 1000 + 700 * round;
    victim = 3000 + 700 * round;
    t_h = rhm_model_t_h();
    wait_epoch_progress(knobs.refs_per_epoch - 8);
    for (int unsigned n = 0; n + 1 < t_h; n++) begin
      hammer_row(1, single_row, 1);
      hammer_row(2, neighbor(2, victim, -1), 1);
      hammer_row(2, neighbor(2, victim, 1), 1);
    end
    wait_host_empty(100_000);
    if (u_device.epoch_progress() < 1) begin
      $display("%s: round %0d: the first T_H - 1 activations spilled over the boundary", TEST,
               round);
    end
    wait_boundaries(1, 100_000);
    for (int unsigned n = 0; n < 3 * t_h; n++) begin
      hammer_row(1, single_row, 1);
      hammer_row(2, neighbor(2, victim, -1), 1);
      hammer_row(2, neighbor(2, victim, 1), 1);
    end
    wait_host_empty(200_000);
  end
endtask

// Half-Double: the near aggressors are brought just below T_H, then the far
// aggressor's own mitigations refresh them past it
task automatic test_half_double(input int unsigned blast);
  knobs.blast = blast;
  knobs.device_radius = blast;

  // Rank 0 maps rows to physical rows through a swizzle at radius 2
  if (blast == 2) begin
    swizzle_perm[0][0] = 1;
    swizzle_perm[0][1] = 0;
    swizzle_perm[0][2] = 3;
    swizzle_perm[0][3] = 2;
    swizzle_xor[0] = 'h0a5;
    swizzle_xor[1] = 'h3;
  end
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 10;
  watchdog_limit = 900_000;
  start_env(1'b1);
  wait_boundaries(1, 200_000);
  begin
    int unsigned t_h;
    int unsigned far_row[2];
    int unsigned near_rows[2][$];
    t_h = rhm_model_t_h();
    far_row[0] = 2000;
    far_row[1] = 5000;
    for (int k = 0; k < 2; k++) begin
      for (int d = 1; d <= int'(blast); d++) begin
        near_rows[k].push_back(neighbor(3 + k, far_row[k], -d));
        near_rows[k].push_back(neighbor(3 + k, far_row[k], d));
      end
    end
    for (int unsigned n = 0; n + 2 < t_h; n++) begin
      hammer(3, near_rows[0], 1);
      hammer(4, near_rows[1], 1);
    end
    for (int unsigned n = 0; n < 3 * t_h; n++) begin
      hammer_row(3, far_row[0], 1);
      hammer_row(4, far_row[1], 1);
    end
    wait_host_empty(300_000);
  end
endtask

// Many-sided hammering: aggressors two rows apart, first eight in one bank to
// three times T_H, then six in every bank at once to twice T_H
task automatic test_many_sided();
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 5;
  watchdog_limit = 1_500_000;
  start_env(1'b1);
  wait_boundaries(1, 200_000);
  begin
    int unsigned t_h;
    int unsigned rows[$];
    t_h = rhm_model_t_h();
    for (int k = 0; k < 8; k++) rows.push_back(neighbor(0, 4000, 2 * k));
    hammer(0, rows, 3 * t_h);
    wait_host_empty(400_000);
    for (int n = 0; n < int'(2 * t_h); n++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        for (int k = 0; k < 6; k++) hammer_row(b, neighbor(b, 600 + 97 * b, 2 * k), 1);
      end
    end
    wait_host_empty(600_000);
  end
endtask

// Wave: a pool larger than the queue is brought to T_H - 1, then each row is
// activated once per round while the bank is throttled
task automatic test_wave();
  knobs.refs_per_epoch = 64;
  knobs.n_pro = 255;
  knobs.traffic_percent = 5;
  watchdog_limit = 1_200_000;
  start_env(1'b1);
  wait_boundaries(1, 200_000);
  begin
    int unsigned t_h;
    int unsigned pool[2][$];
    t_h = rhm_model_t_h();
    for (int k = 0; k < 8; k++) begin
      pool[0].push_back(neighbor(4, 2560, 4 * k));
      pool[1].push_back(neighbor(5, 7000, 3 * k));
    end
    for (int unsigned n = 0; n + 1 < t_h; n++) begin
      hammer(4, pool[0], 1);
      hammer(5, pool[1], 1);
    end
    wait_host_empty(300_000);
    for (int round = 0; round < 8; round++) begin
      hammer(4, pool[0], 1);
      hammer(5, pool[1], 1);
      wait_host_empty(100_000);
    end
  end
endtask

// Hot groups in both ranks, so that the row-count cache misses and the RCT
// lines move on the metadata port
task automatic add_hot_groups(input int unsigned per_bank, input int unsigned first_group);
  for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    for (int unsigned g = 0; g < per_bank; g++) begin
      hot_group_t hot;
      hot.bank = b;
      hot.group = (first_group + 3 * g + b) % (host_row_limit() / GROUP_ROWS);
      hot_groups.push_back(hot);
    end
  end
endtask

// Uncorrectable, poisoned, corrected, out-of-range, timed-out and unknown-tag
// responses while RCT lines are in use, and writes acknowledged late after
// the block's time-out, which land only then
task automatic test_meta_errors();
  knobs.refs_per_epoch = 64;
  knobs.traffic = TRAFFIC_HOT;
  // Ordinary answers must never pass the time-out, because the model learns
  // only of the losses this test injects
  knobs.meta_timeout = 2000;
  knobs.meta_lat_max = 120;
  watchdog_limit = 900_000;
  add_hot_groups(6, 5);
  start_env(1'b1);
  wait_cycles(60_000);
  for (int kind = FAULT_CORRECTED; kind <= FAULT_UNKNOWN_TAG; kind++) begin
    longint unsigned start_count;
    start_count = stat_meta_req;
    u_meta.inject(fault_e'(kind), 4);
    wait_cycles(12_000);
    $display("%s: fault class %0d: %0d metadata requests in 12000 cycles", TEST, kind,
             stat_meta_req - start_count);
  end
  u_meta.write_timeout_pending = 4;
  wait_cycles(20_000);
  if (u_meta.write_timeouts == 0) fail("no RCT write was timed out");
  for (int kind = FAULT_CORRECTED; kind < FAULT_UNKNOWN_TAG; kind++) begin
    if (u_meta.fault_count[kind] == 0) fail($sformatf("no RCT read took fault class %0d", kind));
  end
  if (u_meta.unknown_sent == 0) fail("no unknown-tag response was sent");
  if (u_meta.fault_count[FAULT_TIMEOUT] != 0 && u_meta.late_rsp == 0 &&
      u_meta.tag_reuse == 0) begin
    fail("no late response followed a time-out");
  end
  $display("%s: %0d late responses, %0d unknown tags, %0d tags reused before a late response",
           TEST, u_meta.late_rsp, u_meta.unknown_sent, u_meta.tag_reuse);
endtask

// Thresholds rewritten under traffic: T_RH lowered, slack raised, T_G above
// T_H, T_RH raised again, with hot traffic and a double-sided attack running
task automatic test_thresholds();
  knobs.refs_per_epoch = 24;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 60;
  device_threshold = T_RH_DEFAULT;
  watchdog_limit = 1_500_000;
  add_hot_groups(3, 11);
  start_env(1'b1);

  // Static registers refuse writes while enabled, and unmapped addresses fail
  u_apb.write_expect_error(REG_REFS_PER_EPOCH, knobs.refs_per_epoch + 1);
  u_apb.write_expect_error(REG_UNMAPPED, 'h5a5a);
  wait_boundaries(1, 200_000);
  for (int step = 0; step < 4; step++) begin
    int unsigned victim;
    victim = 1500 + 300 * step;
    wait_epoch_progress(knobs.refs_per_epoch / 3);
    $display("%s: step %0d written in model epoch %0d", TEST, step, rhm_model_epoch());
    case (step)
      0: write_thresholds(300, knobs.slack, knobs.t_g, 0, knobs.blast);
      1: write_thresholds(knobs.t_rh, 12, knobs.t_g, 0, knobs.blast);
      2: write_thresholds(T_RH_DEFAULT, knobs.slack, 250, 0, knobs.blast);
      default: write_thresholds(T_RH_DEFAULT, SLACK_DEFAULT, T_G_DEFAULT, 0, knobs.blast);
    endcase
    for (int unsigned n = 0; n < 300; n++) begin
      hammer_row(6, neighbor(6, victim, -1), 1);
      hammer_row(6, neighbor(6, victim, 1), 1);
    end
    wait_boundaries(1, 200_000);
  end
  wait_host_empty(200_000);
endtask

// Self-refresh and power-down under traffic, with REF postponement
task automatic test_refresh_modes();
  knobs.refs_per_epoch = 32;
  knobs.postpone = 1'b1;
  knobs.postpone_max = 4;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 70;
  watchdog_limit = 1_200_000;
  add_hot_groups(2, 20);
  start_env(1'b1);
  wait_cycles(30_000);
  sr_request[0] = 6000;
  for (int unsigned n = 0; n < 400; n++) hammer_row(1, 900, 1);
  wait_cycles(20_000);
  sr_request[1] = 9000;
  wait_cycles(20_000);
  knobs.pd_percent = 30;
  wait_cycles(30_000);
  knobs.pd_percent = 0;
  sr_request[0] = 4000;
  sr_request[1] = 4000;
  wait_boundaries(2, 400_000);
  wait_host_empty(200_000);
endtask

// Fine-granularity refresh with same-bank refresh for part of the run
task automatic test_fgr();
  knobs.refs_per_epoch = 48;
  knobs.fgr = 1'b1;
  knobs.timing = ddr5_timing(1'b1);
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 70;
  watchdog_limit = 1_200_000;
  add_hot_groups(2, 30);
  start_env(1'b1);
  wait_boundaries(1, 300_000);
  knobs.ref_sb = 1'b1;
  for (int unsigned n = 0; n < 600; n++) begin
    hammer_row(2, neighbor(2, 4100, -1), 1);
    hammer_row(2, neighbor(2, 4100, 1), 1);
  end
  wait_boundaries(1, 300_000);
  knobs.ref_sb = 1'b0;
  wait_boundaries(1, 300_000);
endtask

// Reset of the block alone in mid-traffic, then a transfer on every port in
// the first cycle after reset. A warm reset keeps the front end, DRAM and the
// device; a cold one restarts them with the block.
task automatic test_reset(input bit cold);
  knobs.refs_per_epoch = 16;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 80;
  knobs.meta_lat_max = 200;
  watchdog_limit = 1_200_000;
  add_hot_groups(3, 40);
  start_env(1'b1);
  for (int n = 0; n < 4; n++) begin
    int unsigned length;
    wait_cycles(urange(15_000, 30_000));
    for (int unsigned k = 0; k < 100; k++) hammer_row(n, 1200 + 10 * n, 1);
    wait_cycles(urange(100, 3000));
    length = (n == 1) ? 1 : urange(2, 30);

    // First cycle after reset: a metadata ACT held back through the reset,
    // the host request held through it, any pending metadata response,
    // injection ready and an APB read
    knobs.inj_bp_percent = 0;
    reset_block(length, cold);
    knobs.inj_bp_percent = 20;
    program_block(cold);
  end
  wait_cycles(30_000);
endtask

// DR-03: RCT traffic from hot groups in every bank hammering the table rows,
// while injections are held back
// and then released in bursts; no tracker overflow, no flip next to a table row
task automatic test_dr03();
  knobs.refs_per_epoch = 32;
  knobs.traffic = TRAFFIC_HOT;
  knobs.meta_lat_min = 4;
  knobs.meta_lat_max = 20;
  knobs.meta_bp_percent = 0;
  watchdog_limit = 1_200_000;
  add_hot_groups(2, 13);
  start_env(1'b1);
  for (int phase = 0; phase < 6; phase++) begin
    wait_cycles(15_000);
    knobs.inj_bp_percent = 97;
    wait_cycles(4_000);
    knobs.inj_bp_percent = 0;
  end
  expect_no_error(1 << ERR_EVT_OVERFLOW_BIT, "tracker event FIFO");
  if (stat_acts[SRC_META] < 1000 || stat_inj == 0) begin
    fail($sformatf("scenario not reached: %0d metadata ACTs, %0d injections", stat_acts[SRC_META],
                   stat_inj));
  end
endtask

// DR-05: more rows due in one bank than the queue holds, resolving through
// row-count cache misses at the same time
task automatic test_dr05();
  knobs.refs_per_epoch = 64;
  knobs.n_pro = 255;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 30;
  watchdog_limit = 1_200_000;
  add_hot_groups(4, 50);
  start_env(1'b1);
  wait_boundaries(1, 200_000);
  begin
    int unsigned t_h;
    int unsigned rows[$];
    t_h = rhm_model_t_h();
    for (int k = 0; k < 7; k++) rows.push_back(GROUP_ROWS * (10 + 2 * k) + 5);
    hammer(0, rows, t_h - 1);
    wait_host_empty(300_000);
    knobs.traffic_percent = 100;
    wait_cycles(8_000);
    knobs.traffic_percent = 30;
    hammer(0, rows, 1);
    wait_host_empty(50_000);
    hammer(0, rows, t_h / 2);
    wait_host_empty(300_000);
  end
endtask

// DR-08: reset of the block alone with RCT reads outstanding and answered late;
// nothing may be issued until meta_idle_i is high
task automatic test_dr08();
  knobs.refs_per_epoch = 16;
  knobs.traffic = TRAFFIC_HOT;
  knobs.meta_lat_min = 200;
  knobs.meta_lat_max = 600;
  watchdog_limit = 900_000;
  add_hot_groups(4, 8);
  start_env(1'b1);
  for (int n = 0; n < 4; n++) begin
    wait_cycles(urange(20_000, 30_000));
    if (u_meta.held.size() == 0) $display("%s: no metadata request outstanding at reset %0d", TEST, n);
    reset_block(urange(2, 10));
    program_block(1'b0);
  end
  wait_cycles(20_000);
endtask

// DR-09: a victim with legal activations from both sides of a boundary, then a
// reset of the block; fail-safe mode must catch the refresh chain that
// activates the aggressor
task automatic test_dr09();
  int unsigned bank;
  int unsigned aggressor;
  int unsigned victim;
  int unsigned t_h;
  bank = 6;
  aggressor = 3000;
  knobs.n_pro = 255;
  knobs.refs_per_epoch = 32;
  knobs.traffic_percent = 10;
  watchdog_limit = 1_500_000;
  start_env(1'b1);
  victim = neighbor(bank, aggressor, 1);
  // Put the victim's rolling refresh in the middle of the epoch
  rhm_model_set_refresh_offset(int'(rank_of_bank(bank)), int'(bg_of_bank(bank)),
                               int'(ba_of_bank(bank)),
                               int'((rhm_model_phys_row(int'(rank_of_bank(bank)), int'(victim)) +
                                     ROWS_PER_BANK - ROWS_PER_BANK / 2) % ROWS_PER_BANK));
  wait_boundaries(1, 200_000);
  t_h = rhm_model_t_h();
  wait_epoch_progress(knobs.refs_per_epoch - 6);
  hammer_row(bank, aggressor, t_h - 2);
  wait_host_empty(100_000);
  wait_boundaries(1, 100_000);
  hammer_row(bank, aggressor, t_h - 4);
  wait_host_empty(100_000);
  $display("%s: victim disturbance %0d before the reset", TEST,
           rhm_model_disturbance(int'(rank_of_bank(bank)), int'(bg_of_bank(bank)),
                                 int'(ba_of_bank(bank)), int'(victim)));
  reset_block(5);
  program_block(1'b0);
  hammer_row(bank, neighbor(bank, aggressor, -1), 2 * t_h);
  wait_host_empty(200_000);
endtask

// DR-10: every bank throttled by waves while injections and metadata ACTs keep
// coming, plus a chain where one mitigation makes two rows due
task automatic test_dr10();
  knobs.refs_per_epoch = 64;
  knobs.n_pro = 255;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 20;
  knobs.inj_bp_percent = 50;
  watchdog_limit = 1_500_000;
  add_hot_groups(2, 60);
  start_env(1'b1);
  wait_boundaries(1, 200_000);
  begin
    int unsigned t_h;
    int unsigned chain[$];
    t_h = rhm_model_t_h();
    chain.push_back(neighbor(7, 6000, -1));
    chain.push_back(6000);
    chain.push_back(neighbor(7, 6000, 1));
    hammer(7, chain, t_h - 1);
    for (int n = 0; n + 1 < int'(t_h); n++) begin
      for (int unsigned b = 0; b < NUM_BANKS - 1; b++) begin
        for (int k = 0; k < 6; k++) hammer_row(b, 300 + 5 * k + 41 * b, 1);
      end
    end
    wait_host_empty(400_000);
    hammer_row(7, 6000, 1);
    for (int round = 0; round < 4; round++) begin
      for (int unsigned b = 0; b < NUM_BANKS - 1; b++) begin
        for (int k = 0; k < 6; k++) hammer_row(b, 300 + 5 * k + 41 * b, 1);
      end
    end
    wait_host_empty(200_000);
  end
  expect_no_error(1 << ERR_EVT_OVERFLOW_BIT, "tracker event FIFO");
endtask

// DR-11: one ACT per cycle, alternating ranks, with auto-precharge so that no
// PRE takes a slot. Uniform traffic keeps the groups cold, then 32 rows of one
// hot group per bank fit in the row-count cache and hit. T_G is set low so
// that the hot rows start far below T_H and no row becomes due.
task automatic test_dr11();
  knobs.refs_per_epoch = 32;
  knobs.t_g = 16;
  knobs.act_gap = 1;
  knobs.auto_precharge = 1'b1;
  knobs.timing.rc = 8;
  knobs.timing.ras = 4;
  knobs.timing.rp = 4;
  knobs.req_bp_percent = 0;
  watchdog_limit = 900_000;
  start_env(1'b1);
  wait_cycles(10_000);
  measure_begin();
  wait_cycles(60_000);
  measure_end(1.0);
  if (real'(stat_acts[SRC_DEMAND] - meas_acts_start) / real'(cycle - meas_cycle_start) < 0.8) begin
    fail("uniform traffic did not reach 0.8 demand ACTs per cycle");
  end

  wait_boundaries(1, 100_000);
  knobs.traffic = TRAFFIC_HOT;
  knobs.hot_rows_per_group = 32;
  add_hot_groups(1, 21);
  wait_cycles(4_000);
  measure_begin();
  wait_cycles(30_000);
  measure_end(100.0);
  if (real'(stat_acts[SRC_DEMAND] - meas_acts_start) / real'(cycle - meas_cycle_start) < 0.8) begin
    fail("row-count cache hits did not reach 0.8 demand ACTs per cycle");
  end
  expect_no_error(1 << ERR_EVT_OVERFLOW_BIT, "tracker event FIFO");
endtask

task automatic run_test();
  case (TEST)
    "top_uniform": test_uniform();
    "top_epoch_edge": test_epoch_edge();
    "top_half_double_r1": test_half_double(1);
    "top_half_double_r2": test_half_double(2);
    "top_many_sided": test_many_sided();
    "top_wave": test_wave();
    "top_meta_errors": test_meta_errors();
    "top_thresholds": test_thresholds();
    "top_refresh_modes": test_refresh_modes();
    "top_fgr": test_fgr();
    "top_reset_warm": test_reset(1'b0);
    "top_reset_cold": test_reset(1'b1);
    "top_dr03": test_dr03();
    "top_dr05": test_dr05();
    "top_dr08": test_dr08();
    "top_dr09": test_dr09();
    "top_dr10": test_dr10();
    "top_dr11": test_dr11();
    "top_prac_alert_1": test_prac_alert(1);
    "top_prac_alert_2": test_prac_alert(2);
    "top_prac_alert_4": test_prac_alert(4);
    "top_prac_alert_again": test_prac_alert_again();
    "top_prac_stuck": test_prac_stuck();
    "top_prac_wave": test_prac_wave();
    "top_prac_raammt": test_prac_raammt();
    "top_prac_burst": test_prac_burst();
    "top_prac_fixed": test_prac_fixed();
    "top_prac_pro": test_prac_pro();
    "top_prac_thresholds": test_prac_thresholds();
    "top_prac_reset": test_prac_reset();
    default: $fatal(1, "unknown test %s", TEST);
  endcase
endtask
