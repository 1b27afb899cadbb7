// Test sequences of the scheduler's legal worst case

// Longest count of table_lane_progress per bank, and the table rows
// dispatched per bank
longint unsigned table_wait_peak[NUM_BANKS];
int unsigned table_dispatches[NUM_BANKS];

task automatic watch_table_lane();
  foreach (table_wait_peak[b]) begin
    table_wait_peak[b] = 0;
    table_dispatches[b] = 0;
  end
  forever begin
    @(posedge clk);
    if (!rst_n) continue;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (longint'(u_dut.u_mitq.table_wait_q[b]) > table_wait_peak[b]) begin
        table_wait_peak[b] = longint'(u_dut.u_mitq.table_wait_q[b]);
      end
    end
    if (u_dut.log_valid && is_table_row(u_dut.log_evt.row)) begin
      table_dispatches[u_dut.log_evt.bank]++;
    end
  end
endtask

// The table lane under the scheduler's legal worst case (late mode of
// rhm_tb_sched): REFs postponed to the limit and worked off back to back,
// every refresh-row injection shown close to the interface's bound. The
// block starts without the cold-boot exit, so the quarantine's cold start
// opens pointer rows in fail-safe mode and starts a chain through the table
// rows of every bank, and hot traffic adds RCT reads. The chains run until
// fail-safe mode ends at the second boundary. table_lane_progress checks the
// wait of every bank and the model checks every mitigation. The scheduler
// must have kept the bound and used it.
task automatic test_sched_late();
  string waits;
  longint unsigned longest;
  knobs.refs_per_epoch = 16;
  knobs.postpone_max = 4;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 30;
  quar_start_limit = 1_000_000;
  watchdog_limit = 2_000_000;
  add_hot_groups(2, 20);
  u_sched.late_mode = 1'b1;
  fork
    watch_table_lane();
  join_none
  start_env(1'b0);
  wait_failsafe_end();
  wait_boundaries(1, 200_000);

  waits = "";
  longest = 0;
  for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    waits = {waits, $sformatf(" %0d/%0d", table_wait_peak[b], table_dispatches[b])};
    if (table_wait_peak[b] > longest) longest = table_wait_peak[b];
  end
  $display("%s: longest wait of a bank's table lane / table rows dispatched, per bank:%s", TEST,
           waits);
  $display("%s: longest table-lane wait %0d cycles (TABLE_PROGRESS_CYCLES %0d), longest injection %0d cycles from its valid to its ACT (bound %0d), %0d ACTs within %0d of the bound",
           TEST, longest, rhm_mitq_pkg::TABLE_PROGRESS_CYCLES, u_sched.inj_wait_longest,
           u_sched.inj_bound(), u_sched.inj_late_acts, u_sched.LATE_GUARD);
  if (u_sched.inj_wait_longest > u_sched.inj_bound()) begin
    fail($sformatf("the scheduler showed an injection's ACT %0d cycles after its valid, past the bound of %0d",
                   u_sched.inj_wait_longest, u_sched.inj_bound()));
  end
  for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    if (table_dispatches[b] < 4) begin
      fail($sformatf("scenario not reached: %0d table rows of bank %0d dispatched",
                     table_dispatches[b], b));
    end
  end
  if (u_sched.inj_late_acts == 0) fail("scenario not reached: no injection shown near the bound");
  expect_no_error(1 << ERR_REF_POSTPONE_BIT, "REF postponement");
endtask

// The table lane while the block's own RFMs take the injection port: the
// table-row chains of top_sched_late, with fixed-interval RFMab to both ranks
// at an interval shorter than two RFM offers, each of which the scheduler
// takes only after RFM_HOLD cycles. An RFM is then due on every load of the
// port, so a refresh-row injection that waited for the RFMs would wait for
// good, and table_lane_progress would fail. Each refresh-row injection must
// get the port after at most one RFM, and the table lane's bound holds.
localparam int unsigned RFM_HOLD = 800;

// Longest wait of a refresh-row injection in rhm_vref's register allowed by
// the table lane's bound: the injection in rhm_prac's register and one RFM
function automatic longint unsigned prac_wait_bound();
  return longint'(rhm_mitq_pkg::PRAC_AHEAD_INJ) * rhm_mitq_pkg::PORT_HOLD_CYCLES;
endfunction

// Longest wait of a refresh-row injection at rhm_vref's output, which is
// rhm_prac's input in PRAC builds
longint unsigned prac_inj_wait_peak;

task automatic watch_prac_input();
  longint unsigned waited;
  prac_inj_wait_peak = 0;
  waited = 0;
  forever begin
    @(posedge clk);
    if (!rst_n || !u_dut.u_vref.inj_valid_o) begin
      waited = 0;
      continue;
    end
    waited++;
    if (waited > prac_inj_wait_peak) prac_inj_wait_peak = waited;
    if (u_dut.u_vref.inj_ready_i) waited = 0;
  end
endtask

task automatic test_sched_rfm();
  string waits;
  longint unsigned longest;
  longint unsigned rfm_count;
  knobs.refs_per_epoch = 16;
  knobs.postpone_max = 4;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 30;
  quar_start_limit = 1_000_000;
  watchdog_limit = 2_000_000;
  add_hot_groups(2, 20);
  prac.enables = PRAC_FIXED_EN;
  prac.fixed_interval = 1_000;
  u_sched.late_mode = 1'b1;
  u_sched.rfm_hold = RFM_HOLD;
  fork
    watch_table_lane();
    watch_prac_input();
  join_none
  start_env(1'b0);
  wait_failsafe_end();
  wait_boundaries(1, 400_000);

  waits = "";
  longest = 0;
  for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    waits = {waits, $sformatf(" %0d/%0d", table_wait_peak[b], table_dispatches[b])};
    if (table_wait_peak[b] > longest) longest = table_wait_peak[b];
  end
  rfm_count = 0;
  for (int unsigned r = 0; r < NUM_RANKS; r++) begin
    rfm_count += u_sched.rfm_ab_offers[r];
  end
  $display("%s: longest wait of a bank's table lane / table rows dispatched, per bank:%s", TEST,
           waits);
  $display("%s: longest table-lane wait %0d cycles (TABLE_PROGRESS_CYCLES %0d), %0d RFMab taken after %0d cycles each, longest wait at rhm_prac's input %0d cycles (bound %0d), longest injection %0d cycles from its valid to its ACT (bound %0d)",
           TEST, longest, rhm_mitq_pkg::TABLE_PROGRESS_CYCLES, rfm_count, RFM_HOLD,
           prac_inj_wait_peak, prac_wait_bound(), u_sched.inj_wait_longest,
           u_sched.inj_bound());
  if (u_sched.inj_wait_longest > u_sched.inj_bound()) begin
    fail($sformatf("the scheduler showed an injection's ACT %0d cycles after its valid, past the bound of %0d",
                   u_sched.inj_wait_longest, u_sched.inj_bound()));
  end
  for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    if (table_dispatches[b] < 4) begin
      fail($sformatf("scenario not reached: %0d table rows of bank %0d dispatched",
                     table_dispatches[b], b));
    end
  end
  if (rfm_count < 20) fail($sformatf("scenario not reached: %0d RFMab offered", rfm_count));
  if (prac_inj_wait_peak < RFM_HOLD) begin
    fail($sformatf("scenario not reached: no refresh-row injection waited for an RFM (longest wait %0d cycles)",
                   prac_inj_wait_peak));
  end
  if (prac_inj_wait_peak > prac_wait_bound()) begin
    fail($sformatf("a refresh-row injection waited %0d cycles at rhm_prac's input, past the bound of %0d",
                   prac_inj_wait_peak, prac_wait_bound()));
  end
  expect_no_error(1 << ERR_REF_POSTPONE_BIT, "REF postponement");
endtask

task automatic run_sched_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "top_sched_late": test_sched_late();
    "top_sched_rfm": test_sched_rfm();
    default: found = 1'b0;
  endcase
endtask
