// PRAC test sequences of rhm_tb, for the build with PRAC handling

// PRAC registers
localparam int unsigned REG_HWCFG = 'h004;
localparam int unsigned REG_PRAC_CTRL = 'h070;
localparam int unsigned REG_PRAC_WINDOW = 'h074;
localparam int unsigned REG_PRAC_STUCK = 'h078;
localparam int unsigned REG_RAAIMT = 'h0c0;
localparam int unsigned REG_RAAMMT = 'h0c4;
localparam int unsigned REG_PRO_LEVEL = 'h0c8;
localparam int unsigned REG_FIXED_INTERVAL = 'h0cc;
localparam int unsigned PRAC_ALERT_EN = 'h1;
localparam int unsigned PRAC_RAA_EN = 'h2;
localparam int unsigned PRAC_PRO_EN = 'h4;
localparam int unsigned PRAC_FIXED_EN = 'h8;
localparam int unsigned ERR_ALERT_STUCK_BIT = 10;
localparam int unsigned STAT_ALERT_INDEX = 12;
localparam int unsigned STAT_RFM_ALERT_INDEX = 13;
localparam int unsigned STAT_RFM_RAA_INDEX = 14;
localparam int unsigned STAT_RFM_PRO_INDEX = 15;
localparam int unsigned STAT_RFM_FIXED_INDEX = 16;

// Drive of the device's alert pin
localparam int unsigned ALERT_DEVICE = 0;
localparam int unsigned ALERT_HIGH = 1;
localparam int unsigned ALERT_LOW = 2;

typedef struct {
  int unsigned enables;
  int unsigned rfm_per_alert;
  int unsigned window;
  int unsigned stuck;
  int unsigned raaimt;
  int unsigned raammt;
  int unsigned pro_level;
  int unsigned fixed_interval;
  int unsigned alert_level;
} prac_knobs_t;

prac_knobs_t prac = '{
    enables: 0,
    rfm_per_alert: 1,
    window: 102,
    stuck: 4096,
    raaimt: 32,
    raammt: 96,
    pro_level: 24,
    fixed_interval: 2340,
    alert_level: 0
};

// PRAC registers, written while the block is disabled. RAAIMT may not pass
// RAAMMT at any time, so the order depends on the values in place (the reset
// values).
task automatic program_prac();
  int unsigned code;
  code = (prac.rfm_per_alert == 4) ? 2 : (prac.rfm_per_alert == 2) ? 1 : 0;
  if (prac.raaimt <= 96) begin
    u_apb.write(REG_RAAIMT, prac.raaimt);
    u_apb.write(REG_RAAMMT, prac.raammt);
  end else begin
    u_apb.write(REG_RAAMMT, prac.raammt);
    u_apb.write(REG_RAAIMT, prac.raaimt);
  end
  u_apb.write(REG_PRAC_WINDOW, prac.window);
  u_apb.write(REG_PRAC_STUCK, prac.stuck);
  u_apb.write(REG_PRO_LEVEL, prac.pro_level);
  u_apb.write(REG_FIXED_INTERVAL, prac.fixed_interval);
  u_apb.write(REG_PRAC_CTRL, prac.enables | (code << 4));
  u_device.prac_alert_on = (prac.enables & PRAC_ALERT_EN) != 0 && prac.alert_level != 0;
  u_device.prac_alert_level = prac.alert_level;
  u_device.prac_rfm_per_alert = prac.rfm_per_alert;
  u_device.prac_window = prac.window;
  u_device.raa_check = (prac.enables & PRAC_RAA_EN) != 0;
  u_device.raaimt = prac.raaimt;
  u_device.raammt = prac.raammt;
endtask

// Power-up with the PRAC registers programmed ahead of the enable
task automatic start_prac_env(input bit cold_boot);
  int unsigned hwcfg;
  if (knobs.device_radius < knobs.blast) knobs.device_radius = knobs.blast;
  power_up_models();
  u_sched.start();
  u_device.prac_hold = 1'b1;
  u_device.prac_clear_counts();
  reset_block(urange(4, 12));
  u_apb.read(REG_HWCFG, hwcfg);
  if (!PRAC_EN || hwcfg[17] != 1'b1) begin
    $fatal(1, "%s: needs the build with PRAC (HWCFG %h)", TEST, hwcfg);
  end
  program_prac();
  program_block(cold_boot);
  u_host.enabled = 1'b1;
endtask

// Wait for act_stop to rise on any bank
task automatic wait_act_stop(input int unsigned limit, output bit seen);
  longint unsigned end_cycle;
  end_cycle = cycle + limit;
  seen = 1'b0;
  while (cycle < end_cycle) begin
    @(posedge clk);
    if (act_stop != '0) begin
      seen = 1'b1;
      break;
    end
  end
endtask

// Every back-off the device opened must be answered before the end
task automatic prac_summary();
  longint unsigned end_cycle;
  end_cycle = cycle + 20_000;
  while (u_device.backoffs.size() != 0 && cycle < end_cycle) @(posedge clk);
  if (u_device.backoffs.size() != 0) begin
    fail($sformatf("%0d alert back-offs still without their RFMs", u_device.backoffs.size()));
  end
  $display(
      "%s: %0d alert edges, %0d back-offs answered, %0d RFMab and %0d RFMsb, RFMab per rank %0d/%0d",
      TEST, u_device.alert_edges, u_device.backoffs_done, u_device.rfm_seen[0],
      u_device.rfm_seen[1], u_device.rfm_ab_rank[0], u_device.rfm_ab_rank[NUM_RANKS-1]);
  $display("%s: highest PRAC count %0d, highest RAA %0d, %0d metadata bursts suspended", TEST,
           u_device.prac_max, u_device.raa_max, u_sched.stat_suspends);
  $display(
      "%s: %0d ACTs in back-off, %0d ACTs at RAAMMT, %0d back-offs late, %0d across self-refresh",
      TEST, u_device.backoff_acts, u_device.raa_acts, u_device.backoff_late,
      u_device.backoffs_in_sr);
endtask

// Alerts from the device's row counters while a few rows are hammered in each
// rank. Each alert must cost exactly the programmed RFMab per rank.
task automatic test_prac_alert(input int unsigned rfms);
  int unsigned value;
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 30;
  watchdog_limit = 600_000;
  prac.enables = PRAC_ALERT_EN;
  prac.rfm_per_alert = rfms;
  prac.alert_level = 48;
  start_prac_env(1'b1);
  wait_cycles(2_000);
  for (int round = 0; round < 3; round++) begin
    int unsigned rows[$];
    rows.delete();
    for (int k = 0; k < 3; k++) rows.push_back(600 + 97 * k + 1000 * round);
    hammer(1, rows, 120);
    hammer(NUM_BANKS - 2, rows, 120);
    wait_host_empty(200_000);
  end
  knobs.traffic = TRAFFIC_NONE;
  wait_host_empty(100_000);
  prac_summary();
  if (u_device.alert_edges < 6) fail($sformatf("only %0d alerts raised", u_device.alert_edges));
  for (int unsigned r = 0; r < NUM_RANKS; r++) begin
    if (u_device.rfm_ab_rank[r] != rfms * u_device.alert_edges) begin
      fail($sformatf(
           "rank %0d received %0d RFMab for %0d alerts at %0d per alert",
           r,
           u_device.rfm_ab_rank[r],
           u_device.alert_edges,
           rfms
           ));
    end
  end
  read_stat(STAT_ALERT_INDEX, value);
  if (value != u_device.alert_edges) begin
    fail($sformatf("STAT_ALERT reads %0d for %0d alerts", value, u_device.alert_edges));
  end
  read_stat(STAT_RFM_ALERT_INDEX, value);
  if (value != rfms * NUM_RANKS * u_device.alert_edges) begin
    fail($sformatf(
         "STAT_RFM_ALERT reads %0d, %0d RFMab were issued",
         value,
         rfms * NUM_RANKS * u_device.alert_edges
         ));
  end
endtask

// The alert falls and rises again while a back-off is running, before and
// after act_stop has risen. Each edge must get its own RFMs in time.
task automatic test_prac_alert_again();
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 50;
  watchdog_limit = 600_000;
  prac.enables = PRAC_ALERT_EN;
  prac.rfm_per_alert = 2;
  start_prac_env(1'b1);
  wait_cycles(2_000);
  for (int round = 0; round < 8; round++) begin
    bit seen;
    u_device.alert_drive = ALERT_HIGH;
    if (round % 2 == 0) begin
      wait_act_stop(1_000, seen);
      if (!seen) fail("act_stop never rose after an alert");
      wait_cycles(urange(0, 40));
    end else begin
      wait_cycles(urange(4, prac.window - 10));
    end
    u_device.alert_drive = ALERT_LOW;
    wait_cycles(urange(3, 8));
    u_device.alert_drive = ALERT_HIGH;
    wait_cycles(2);
    u_device.alert_drive = ALERT_DEVICE;
    wait_cycles(urange(1_500, 3_000));
  end
  prac_summary();
  if (u_device.alert_edges != 16)
    fail($sformatf("%0d alert edges, 16 driven", u_device.alert_edges));
endtask

// An alert held high: one back-off, then ERR_ALERT_STUCK once PRAC_STUCK
// cycles have passed, and traffic flows meanwhile
task automatic test_prac_stuck();
  int unsigned status;
  longint unsigned rise;
  longint unsigned acts_before;
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 60;
  watchdog_limit = 400_000;
  prac.enables = PRAC_ALERT_EN;
  prac.stuck = 800;
  start_prac_env(1'b1);
  u_apb.write(REG_IRQ_ENABLE, 1 << ERR_ALERT_STUCK_BIT);
  wait_cycles(3_000);
  for (int round = 0; round < 2; round++) begin
    u_device.alert_drive = ALERT_HIGH;
    rise = cycle;
    wait_cycles(400);
    acts_before = stat_acts[SRC_DEMAND];
    wait_cycles(prac.stuck - 500);
    u_apb.read(REG_ERR_STATUS, status);
    if (status[ERR_ALERT_STUCK_BIT]) begin
      fail(
          $sformatf(
          "ERR_ALERT_STUCK set %0d cycles after the alert, PRAC_STUCK %0d", cycle - rise, prac.stuck
          ));
    end
    if (stat_acts[SRC_DEMAND] == acts_before) fail("no demand ACT while the alert stayed high");
    while (cycle < rise + prac.stuck + 64) @(posedge clk);
    u_apb.read(REG_ERR_STATUS, status);
    if (!status[ERR_ALERT_STUCK_BIT]) begin
      fail($sformatf(
           "ERR_ALERT_STUCK clear %0d cycles after the alert, PRAC_STUCK %0d",
           cycle - rise,
           prac.stuck
           ));
    end
    if (!irq) fail("no interrupt for a stuck alert");
    u_device.alert_drive = ALERT_LOW;
    wait_cycles(20);
    u_apb.write(REG_ERR_STATUS, 1 << ERR_ALERT_STUCK_BIT);
    wait_cycles(4);
    if (irq) fail("interrupt still high after the stuck alert was cleared");
    u_device.alert_drive = ALERT_DEVICE;
    wait_cycles(3_000);
  end
  prac_summary();
endtask

// The wave pattern: a pool of rows in each rank brought just below the alert
// level, then one ACT per row and round, so that alerts come back to back
// and each RFM takes only the top row of a bank
task automatic test_prac_wave();
  int unsigned pool[$];
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 10;
  watchdog_limit = 900_000;
  prac.enables = PRAC_ALERT_EN;
  prac.rfm_per_alert = 1;
  prac.alert_level = 32;
  start_prac_env(1'b1);
  wait_cycles(2_000);
  for (int k = 0; k < 16; k++) pool.push_back(2000 + 37 * k);
  hammer(2, pool, prac.alert_level - 1);
  hammer(NUM_BANKS - 3, pool, prac.alert_level - 1);
  wait_host_empty(300_000);
  for (int round = 0; round < 16; round++) begin
    hammer(2, pool, 1);
    hammer(NUM_BANKS - 3, pool, 1);
  end
  wait_host_empty(300_000);
  prac_summary();
  if (u_device.alert_edges < 8)
    fail($sformatf("only %0d alerts in the wave", u_device.alert_edges));
endtask

// Bank-cycles in which act_stop held a bank while an injected or metadata ACT
// to it waited in the scheduler, with the bank at the stop level of its
// rolling count, and with every bank stopped for an alert
longint unsigned stopped_own_raa = 0;
longint unsigned stopped_own_backoff = 0;

task automatic count_stopped_own_acts(input longint unsigned cycles);
  repeat (cycles) begin
    @(posedge clk);
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bit waiting;
      waiting = u_sched.inj_act_q[b].size() != 0;
      foreach (meta_act_q[i]) if (meta_act_q[i].bank == b) waiting = 1'b1;
      if (act_stop[b] && waiting) begin
        if (u_device.raa[b] + 2 >= prac.raammt) stopped_own_raa++;
        if (act_stop == '1 && u_device.backoffs.size() != 0) stopped_own_backoff++;
      end
    end
  end
endtask

// Victim-refresh and metadata ACTs to banks at the stop level and during
// alert back-off. RAAIMT equals RAAMMT, so that a bank stops at RAAMMT - 2
// and stays stopped until its RFM, while the slow injection port keeps
// victim-refresh ACTs of the hammered banks waiting. Alerts are driven
// between the hammer rounds.
task automatic test_prac_raammt();
  knobs.refs_per_epoch = 64;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 60;
  knobs.inj_bp_percent = 70;
  watchdog_limit = 1_500_000;
  add_hot_groups(4, 7);
  prac.enables = PRAC_ALERT_EN | PRAC_RAA_EN;
  prac.raaimt = 16;
  prac.raammt = 16;
  prac.alert_level = 96;
  start_prac_env(1'b1);
  fork
    count_stopped_own_acts(120_000);
    begin
      int unsigned t_h;
      t_h = rhm_model_t_h();
      wait_cycles(5_000);
      for (int unsigned n = 0; n < t_h + 20; n++) begin
        hammer_row(3, neighbor(3, 3000, -1), 1);
        hammer_row(3, neighbor(3, 3000, 1), 1);
        hammer_row(NUM_BANKS - 1, 1200, 1);
      end
      wait_host_empty(200_000);
    end
    begin
      wait_cycles(5_000);
      for (int k = 0; k < 12; k++) begin
        wait_cycles(urange(4_000, 8_000));
        u_device.alert_drive = ALERT_HIGH;
        wait_cycles(4);
        u_device.alert_drive = ALERT_DEVICE;
      end
    end
  join
  knobs.traffic = TRAFFIC_NONE;
  prac_summary();
  $display(
      "%s: bank-cycles of act_stop with the block's own ACT waiting: %0d at the stop level, %0d in back-off",
      TEST, stopped_own_raa, stopped_own_backoff);
  if (stat_acts[SRC_META] == 0 || stat_acts[SRC_INJECT] == 0) begin
    fail("the test produced no metadata or no injected ACTs");
  end
  if (stopped_own_raa == 0)
    fail("act_stop never held a bank at the stop level with an own ACT waiting");
  if (stopped_own_backoff == 0)
    fail("act_stop never held a bank in back-off with an own ACT waiting");
  if (u_device.raa_max + 2 < prac.raammt) begin
    fail($sformatf("no bank reached the stop level, highest RAA %0d", u_device.raa_max));
  end
  if (u_device.alert_edges < 12) fail($sformatf("only %0d alerts raised", u_device.alert_edges));
endtask

// Alerts while the quarantine's copy engine holds a metadata row burst open,
// on the build with both features. After the first boundary, rows of several
// banks are hammered past T_H one after another so that they move. A burst
// must be closed for the RFMs and its row activated again afterwards. The
// device counts that extra ACT like any other, in its disturbance oracle and
// in the rolling count it checks against RAAMMT. The scheduler's queue is
// deep, so that demand held by act_allow during a move never fills it and
// the move's own transfer always gets in.
task automatic test_prac_burst();
  int unsigned found;
  bit hammer_done;
  if (!QUAR_EN) $fatal(1, "%s: needs the build with the quarantine", TEST);
  quar_knobs();
  knobs.refs_per_epoch = 32;
  knobs.traffic_percent = 10;
  knobs.pending_max = 256;
  watchdog_limit = 900_000;
  prac.enables = PRAC_ALERT_EN | PRAC_RAA_EN;
  prac.rfm_per_alert = 2;
  start_prac_env(1'b1);
  wait_boundaries(1, 200_000);

  found = 0;
  hammer_done = 1'b0;
  fork
    begin
      int unsigned t_h;
      t_h = rhm_model_t_h();
      for (int k = 0; k < 8; k++) begin
        int unsigned bank;
        bank = (3 * k) % NUM_BANKS;
        for (int unsigned n = 0; n < t_h + 4; n++) begin
          hammer_row(bank, 520 + 300 * bank + 40 * k, 1);
          wait_cycles(8);
        end
        wait_host_empty(100_000);
        wait_cycles(3_000);
      end
      hammer_done = 1'b1;
    end
    begin
      while (found < 6 && !hammer_done) begin
        bit open_burst;
        open_burst = 1'b0;
        @(negedge clk);
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          if (u_sched.open[b] && u_sched.open_src[b] == SRC_META &&
              u_sched.pre_at[b] > cycle + 40 + prac.window) begin
            open_burst = 1'b1;
          end
        end
        if (open_burst) begin
          found++;
          u_device.alert_drive = ALERT_HIGH;
          wait_cycles(4);
          u_device.alert_drive = ALERT_DEVICE;
          wait_cycles(2_000);
        end
      end
    end
  join
  wait_host_empty(100_000);
  knobs.traffic = TRAFFIC_NONE;
  wait_cycles(5_000);
  prac_summary();
  $display("%s: %0d row bursts open at an alert, %0d suspended, %0d resumed, %0d after an RFMab",
           TEST, found, u_sched.stat_suspends, u_sched.stat_resumes,
           u_sched.stat_resumes_after_rfm);
  if (found == 0) fail("no metadata row burst was open at an alert");
  if (u_sched.stat_resumes_after_rfm == 0) begin
    fail("no row burst was closed for an RFMab and activated again");
  end
  if (u_sched.suspended.size() != 0) begin
    fail($sformatf("%0d suspended row bursts never activated again", u_sched.suspended.size()));
  end
endtask

longint unsigned rfm_mark[NUM_RANKS];

// Fixed-interval mode: one RFMab per rank every interval, whatever the traffic
task automatic test_prac_fixed();
  longint unsigned start_count[NUM_RANKS];
  longint unsigned last[NUM_RANKS];
  longint unsigned longest[NUM_RANKS];
  longint unsigned span;
  longint unsigned limit;
  int unsigned value;
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 100;
  watchdog_limit = 400_000;
  prac.enables = PRAC_FIXED_EN;
  prac.fixed_interval = 700;
  start_prac_env(1'b1);
  wait_cycles(3_000);
  span  = 60_000;
  limit = prac.fixed_interval + knobs.timing.rfc + 2 * (knobs.timing.ras + knobs.timing.rp) + 64;
  for (int unsigned r = 0; r < NUM_RANKS; r++) begin
    start_count[r] = u_device.rfm_ab_rank[r];
    rfm_mark[r] = start_count[r];
    last[r] = cycle;
    longest[r] = 0;
  end
  for (int step = 0; step < 3; step++) begin
    // Full rate, idle, then one hot bank
    knobs.traffic_percent = (step == 1) ? 0 : 100;
    if (step == 2) hammer_row(4, 777, 1500);
    repeat (span / 3) begin
      @(posedge clk);
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        if (u_device.rfm_ab_rank[r] != rfm_mark[r]) begin
          rfm_mark[r] = u_device.rfm_ab_rank[r];
          last[r] = cycle;
        end
        if (cycle - last[r] > longest[r]) longest[r] = cycle - last[r];
      end
    end
  end
  for (int unsigned r = 0; r < NUM_RANKS; r++) begin
    longint unsigned got;
    longint unsigned want;
    got  = u_device.rfm_ab_rank[r] - start_count[r];
    want = span / prac.fixed_interval;
    $display("%s: rank %0d: %0d RFMab in %0d cycles, longest gap %0d", TEST, r, got, span,
             longest[r]);
    if (got + 2 < want || got > want + 2) begin
      fail($sformatf(
           "rank %0d received %0d RFMab in %0d cycles at an interval of %0d",
           r,
           got,
           span,
           prac.fixed_interval
           ));
    end
    if (longest[r] > limit) begin
      fail($sformatf(
           "rank %0d went %0d cycles without an RFMab, interval %0d",
           r,
           longest[r],
           prac.fixed_interval
           ));
    end
  end
  read_stat(STAT_RFM_FIXED_INDEX, value);
  if (value + 2 * NUM_RANKS < u_device.rfm_seen[0] || value > u_device.rfm_seen[0] + 2 * NUM_RANKS) begin
    fail($sformatf("STAT_RFM_FIXED reads %0d, %0d RFMab were observed", value, u_device.rfm_seen[0]
         ));
  end
  knobs.traffic = TRAFFIC_NONE;
  prac_summary();
endtask

// Proactive RFMs at the programmed level of the rolling count, in bursts of
// traffic with idle gaps in between
task automatic test_prac_pro();
  int unsigned value;
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 0;
  watchdog_limit = 600_000;
  prac.enables = PRAC_PRO_EN;
  prac.pro_level = 12;
  start_prac_env(1'b1);
  wait_cycles(2_000);
  for (int round = 0; round < 12; round++) begin
    knobs.traffic_percent = 100;
    wait_cycles(urange(300, 1_200));
    knobs.traffic_percent = 0;
    hammer_row(round % NUM_BANKS, 100 + round, 30);
    wait_cycles(urange(1_500, 3_000));
  end
  knobs.traffic = TRAFFIC_NONE;
  wait_host_empty(100_000);
  wait_cycles(3_000);
  prac_summary();
  if (u_device.rfm_seen[0] + u_device.rfm_seen[1] == 0) fail("no proactive RFM was issued");
  read_stat(STAT_RFM_PRO_INDEX, value);
  if (value != u_device.rfm_seen[0] + u_device.rfm_seen[1]) begin
    fail($sformatf(
         "STAT_RFM_PRO reads %0d, %0d RFMs were observed",
         value,
         u_device.rfm_seen[0] + u_device.rfm_seen[1]
         ));
  end
endtask

// Every mechanism on, thresholds rewritten and ranks put in self-refresh
// under hot traffic and a double-sided attack. The rolling-count, proactive
// and fixed RFMs keep every row's count near RAAIMT, so the device's alert
// level is programmed below it, as its mode registers allow. An alert is
// also driven while a rank is in self-refresh.
task automatic test_prac_thresholds();
  knobs.refs_per_epoch = 24;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 60;
  device_threshold = T_RH_DEFAULT;
  watchdog_limit = 1_500_000;
  add_hot_groups(3, 11);
  prac.enables = PRAC_ALERT_EN | PRAC_RAA_EN | PRAC_PRO_EN | PRAC_FIXED_EN;
  prac.rfm_per_alert = 2;
  prac.alert_level = 20;
  prac.raaimt = 24;
  prac.raammt = 64;
  prac.pro_level = 16;
  prac.fixed_interval = 3000;
  start_prac_env(1'b1);
  u_apb.write_expect_error(REG_RAAMMT, 80);
  u_apb.write_expect_error(REG_PRAC_CTRL, 0);
  wait_boundaries(1, 200_000);
  for (int step = 0; step < 4; step++) begin
    int unsigned victim;
    victim = 1500 + 300 * step;
    wait_epoch_progress(knobs.refs_per_epoch / 3);
    case (step)
      0: write_thresholds(300, knobs.slack, knobs.t_g, 0, knobs.blast);
      1: write_thresholds(knobs.t_rh, 12, knobs.t_g, 0, knobs.blast);
      2: write_thresholds(T_RH_DEFAULT, knobs.slack, 250, 0, knobs.blast);
      default: write_thresholds(T_RH_DEFAULT, SLACK_DEFAULT, T_G_DEFAULT, 0, knobs.blast);
    endcase
    if (step == 1) sr_request[0] = 5000;
    if (step == 2) begin
      sr_request[0] = 4000;
      sr_request[1] = 4000;
    end
    for (int unsigned n = 0; n < 300; n++) begin
      hammer_row(6, neighbor(6, victim, -1), 1);
      hammer_row(6, neighbor(6, victim, 1), 1);
    end
    if (step == 1 || step == 2) begin
      longint unsigned end_cycle;
      end_cycle = cycle + 20_000;
      while (!u_device.in_self_refresh[0] && cycle < end_cycle) @(posedge clk);
      if (!u_device.in_self_refresh[0]) fail("rank 0 never entered self-refresh");
      wait_cycles(urange(100, 1_000));
      u_device.alert_drive = ALERT_HIGH;
      wait_cycles(4);
      u_device.alert_drive = ALERT_DEVICE;
    end
    wait_boundaries(1, 200_000);
  end
  wait_host_empty(200_000);
  knobs.traffic = TRAFFIC_NONE;
  prac_summary();
  if (u_device.alert_edges < 4) fail($sformatf("only %0d alerts raised", u_device.alert_edges));
  if (u_device.backoffs_in_sr < 2) begin
    fail($sformatf("only %0d back-offs ran across self-refresh", u_device.backoffs_in_sr));
  end
endtask

// Resets of the block alone in mid-back-off, with the alert rising in the
// first cycle after each reset
task automatic test_prac_reset();
  knobs.refs_per_epoch = 64;
  knobs.traffic_percent = 40;
  watchdog_limit = 600_000;
  prac.enables = PRAC_ALERT_EN;
  prac.rfm_per_alert = 2;
  start_prac_env(1'b1);
  wait_cycles(3_000);
  for (int round = 0; round < 4; round++) begin
    bit seen;
    u_device.alert_drive = ALERT_HIGH;
    wait_act_stop(1_000, seen);
    if (!seen) fail("act_stop never rose after an alert");
    wait_cycles(urange(0, 30));
    u_device.prac_hold   = 1'b1;
    u_device.alert_drive = ALERT_LOW;
    fork
      begin
        @(posedge rst_n);
        u_device.alert_drive = ALERT_HIGH;
      end
      reset_block(urange(1, 30));
    join
    program_prac();
    program_block(1'b1);
    u_device.alert_drive = ALERT_DEVICE;
    wait_cycles(urange(2_000, 4_000));
  end
  prac_summary();
endtask
