// Test sequences of rhm_tb for the programmed configuration and its edges

localparam int unsigned FIRST_EPOCH_BANK = 2;
localparam int unsigned FIRST_EPOCH_ROW = 2100;
localparam int unsigned RCC_DOUBLE_BIT = 21;

// Demand ACTs of one row while the first epoch since the watch began lasts
longint unsigned watched_acts;

task automatic watch_first_epoch_acts(input int unsigned bank, input int unsigned row);
  longint unsigned start_boundaries;
  start_boundaries = u_device.boundaries;
  watched_acts = 0;
  while (u_device.boundaries == start_boundaries) begin
    @(posedge clk);
    if (obs_valid && obs.cmd == CMD_ACT && bank_index(obs.rank, obs.bg, obs.ba) == bank &&
        obs.row == row_t'(row)) begin
      watched_acts++;
    end
  end
endtask

// Active thresholds read right after the write that sets CTRL.ENABLE, and
// whether the read ended in the first epoch after the reset
bit thr_read_first_epoch;

task automatic check_thr_at_enable(input int unsigned t_h, input int unsigned t_g);
  int unsigned value;
  do @(posedge clk); while (!(psel && penable && pready && pwrite && paddr == REG_CTRL &&
                               pwdata[0]));
  u_apb.read(REG_THR_RH_ACTIVE, value);
  if (value[8:0] != knobs.t_rh || value[23:16] != knobs.slack) begin
    fail($sformatf("THR_RH_ACTIVE reads %h after the first enable, t_rh %0d and slack %0d expected",
                   value, knobs.t_rh, knobs.slack));
  end
  u_apb.read(REG_THR_ACTIVE, value);
  if (value[7:0] != t_h || value[15:8] != t_g || value[23:16] != knobs.n_pro ||
      value[24] != (knobs.blast == 2)) begin
    fail($sformatf("THR_ACTIVE reads %h after the first enable, t_h %0d, t_g %0d, n_pro %0d expected",
                   value, t_h, t_g, knobs.n_pro));
  end
  thr_read_first_epoch = u_device.boundaries == 0;
endtask

// Thresholds written before the first enable after power-up are in force
// from that enable. T_RH 128 with slack 10 makes a row due at its 54th ACT,
// so a row hammered 300 times right after the enable must be mitigated well
// before a victim reaches the device's 128. With the quarantine built, the
// cold start outlasts the first epoch of 25,600 cycles and holds requests
// through it, so there only the registers are read in the first epoch and
// the row is hammered in the epoch after the start.
task automatic test_first_epoch_thr();
  int unsigned t_h;
  int unsigned t_g;
  longint unsigned key;
  longint unsigned boundaries_at_start;
  knobs.t_rh = 128;
  knobs.n_pro = 255;
  knobs.refs_per_epoch = 64;
  knobs.timing.refi = 400;
  knobs.timing.rc = 10;
  knobs.timing.ras = 6;
  knobs.timing.rp = 4;
  knobs.traffic = TRAFFIC_NONE;
  watchdog_limit = 600_000;
  t_h = knobs.t_rh / 2 - knobs.slack;
  t_g = (knobs.t_g < t_h - 1) ? knobs.t_g : t_h - 1;
  thr_read_first_epoch = 1'b0;
  fork
    check_thr_at_enable(t_h, t_g);
  join_none
  start_env(1'b1);
  boundaries_at_start = u_device.boundaries;
  fork
    watch_first_epoch_acts(FIRST_EPOCH_BANK, FIRST_EPOCH_ROW);
  join_none
  hammer_row(FIRST_EPOCH_BANK, FIRST_EPOCH_ROW, 300);
  if (rhm_model_t_h() != int'(t_h)) begin
    fail($sformatf("the model has t_h %0d after the first enable, %0d expected", rhm_model_t_h(),
                   t_h));
  end

  wait_boundaries(1, 2 * knobs.refs_per_epoch * knobs.timing.refi);
  key = longint'(FIRST_EPOCH_BANK) * ROWS_PER_BANK + FIRST_EPOCH_ROW;
  $display("%s: %0d ACTs of bank %0d row %0d in epoch %0d after the reset, mitigated %s", TEST,
           watched_acts, FIRST_EPOCH_BANK, FIRST_EPOCH_ROW, boundaries_at_start + 1,
           u_device.mitigated_at.exists(key) ?
               $sformatf("at cycle %0d", u_device.mitigated_at[key]) : "never");
  if (!thr_read_first_epoch) begin
    fail("scenario not reached: the thresholds were not read in the first epoch");
  end
  if (!HAS_QUAR && boundaries_at_start != 0) begin
    fail("scenario not reached: the hammering began after a boundary");
  end
  if (watched_acts < t_h + knobs.slack) begin
    fail($sformatf("scenario not reached: %0d ACTs of the row in its epoch, %0d needed",
                   watched_acts, t_h + knobs.slack));
  end
  if (!u_device.mitigated_at.exists(key)) begin
    fail("the row was not mitigated in the epoch of its hammering");
  end
  wait_host_empty(200_000);
endtask

// SWZ_PERM refuses an index at or above ROW_W at every position, wherever the
// index bits would wrap to a legal index, and keeps the old value
task automatic test_regs_swz_range();
  int unsigned positions[$];
  int unsigned value;
  int unsigned old_value;
  int unsigned refused;
  int unsigned tried;
  bit slverr;
  knobs.traffic = TRAFFIC_NONE;
  power_up_models();
  u_sched.start();
  reset_block(urange(4, 12));
  check_build_features();

  // Index 16 at position 0, then every index from ROW_W up at positions
  // around the table's index bits and at both ends, in both ranks
  u_apb.read(reg_swz_perm(0, 0), old_value);
  if (old_value != 'h0302_0100) begin
    fail($sformatf("SWZ_PERM rank 0 word 0 reads %h after reset", old_value));
  end
  u_apb.write_expect_error(reg_swz_perm(0, 0), 'h0302_0110);
  u_apb.read(reg_swz_perm(0, 0), value);
  if (value != old_value) begin
    fail($sformatf("SWZ_PERM rank 0 word 0 reads %h after a refused write of 03020110, %h expected",
                   value, old_value));
  end

  positions = '{0, 1, TABLE_IDX_W - 2, TABLE_IDX_W - 1, TABLE_IDX_W, TABLE_IDX_W + 1, ROW_W - 1};
  refused = 0;
  tried = 0;
  for (int unsigned r = 0; r < NUM_RANKS; r++) begin
    foreach (positions[p]) begin
      int unsigned word;
      int unsigned lane;
      word = positions[p] / 4;
      lane = positions[p] % 4;
      u_apb.read(reg_swz_perm(r, word), old_value);
      for (int unsigned index = ROW_W; index < 32; index++) begin
        int unsigned rdata;
        int unsigned data;
        data = (old_value & ~(32'hff << (8 * lane))) | (index << (8 * lane));
        u_apb.access(1'b1, reg_swz_perm(r, word), data, rdata, slverr);
        u_apb.read(reg_swz_perm(r, word), value);
        tried++;
        refused += slverr;
        if (!slverr || value != old_value) begin
          fail_once($sformatf("swz_%0d_%0d", r, positions[p]), $sformatf(
                    "SWZ_PERM rank %0d index %0d at position %0d: write of %h %s, reads %h, %h expected",
                    r, index, positions[p], data, slverr ? "refused" : "accepted", value,
                    old_value));
          u_apb.write(reg_swz_perm(r, word), old_value);
        end
      end
    end
  end
  $display("%s: %0d of %0d writes of an index at or above ROW_W (%0d) refused", TEST, refused,
           tried, ROW_W);

  // A legal write is taken, so the refusals above come from the index
  u_apb.write(reg_swz_perm(0, 0), 'h0302_0001);
  u_apb.read(reg_swz_perm(0, 0), value);
  if (value != 'h0302_0001) begin
    fail($sformatf("SWZ_PERM rank 0 word 0 reads %h after a legal write", value));
  end
  u_apb.write(reg_swz_perm(0, 0), 'h0302_0100);
endtask

// Hot groups in four banks, so that the row-count cache fills and writes its
// ways, and a double-bit error injected into the ways under that traffic.
// The word is lost to an unknown row of one set, so the model tolerates the
// careful set's extra mitigations, and the oracle decides.
task automatic test_ecc_rcc_double();
  ecc_stats_t prior;
  ecc_stats_t after;
  longint unsigned end_cycle;
  int unsigned banks[$] = '{0, 3, 5, 6};
  knobs.refs_per_epoch = 16;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 30;
  watchdog_limit = 900_000;
  foreach (banks[i]) begin
    for (int unsigned g = 0; g < 3; g++) begin
      hot_group_t hot;
      hot.bank = banks[i];
      hot.group = 7 + 5 * g + banks[i];
      hot_groups.push_back(hot);
    end
  end
  start_env(1'b1);

  // The cache is busy once the groups are hot and its misses read RCT lines
  begin
    longint unsigned meta_start;
    meta_start = stat_meta_req;
    end_cycle = cycle + 100_000;
    while (stat_meta_req < meta_start + 300 && cycle < end_cycle) wait_cycles(100);
    if (stat_meta_req < meta_start + 300) begin
      fail($sformatf("scenario not reached: %0d metadata requests under hot traffic",
                     stat_meta_req - meta_start));
    end
  end

  // The injection goes to each way's next write. The traffic pauses before
  // the boundary, so that the scrub clearing every set after it is that
  // write in most ways, and then the hot rows fill the cache again.
  wait_epoch_progress(knobs.refs_per_epoch - 2);
  knobs.traffic = TRAFFIC_NONE;
  wait_host_empty(100_000);
  wait_cycles(500);
  ecc_read_stats(prior);
  rhm_model_set_lenient(1);
  ecc_inject(ECC_CLASS_RCC, 1'b1, RCC_DOUBLE_BIT);
  wait_boundaries(1, 2 * knobs.refs_per_epoch * knobs.timing.refi);
  wait_cycles(1_000);
  knobs.traffic = TRAFFIC_HOT;
  end_cycle = cycle + 40_000;
  after = prior;
  while (after.loss_local == prior.loss_local && cycle < end_cycle) begin
    wait_cycles(500);
    ecc_read_stats(after);
  end
  $display("%s: %0d local losses, %0d fail-safe entries after the injection", TEST,
           after.loss_local - prior.loss_local, after.failsafe - prior.failsafe);
  if (after.loss_local == prior.loss_local) begin
    fail("no local loss within 40000 cycles of the injection");
  end
  if (after.failsafe != prior.failsafe) fail("a lost cache word entered the global fail-safe");
  wait_cycles(20_000);
  $display("%s: %0d mitigations tolerated after the loss", TEST, rhm_model_tolerated());
endtask

// Uniform random demand over every row outside the table rows at one ACT per
// cycle, alternating ranks, with auto-precharge and tRC of 8 cycles, so that
// the demand rate is the stream's peak. The window of 200,000 cycles crosses
// one epoch boundary.
task automatic test_peak_rate();
  longint unsigned boundaries_before;
  real rate;
  knobs.refs_per_epoch = 64;
  knobs.act_gap = 1;
  knobs.auto_precharge = 1'b1;
  knobs.timing.rc = 8;
  knobs.timing.ras = 4;
  knobs.timing.rp = 4;
  knobs.req_bp_percent = 0;
  knobs.reserved_percent = 0;
  watchdog_limit = 600_000;
  start_env(1'b1);
  boundaries_before = u_device.boundaries;
  measure_begin();
  wait_cycles(200_000);
  rate = real'(stat_acts[SRC_DEMAND] - meas_acts_start) / real'(cycle - meas_cycle_start);
  for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    $display("%s: bank %0d: act_allow low on %.3f%% of cycles", TEST, b,
             real'(u_device.meas_bank_low[b]) * 100.0 / real'(u_device.meas_cycles));
  end
  measure_end(1.0);
  if (u_device.boundaries == boundaries_before) begin
    fail("scenario not reached: no boundary in the window");
  end
  if (rate < 0.75) fail($sformatf("%.3f demand ACTs per cycle, not the peak rate (0.75)", rate));
endtask

// Metadata grants to one table row, and its ACTs around its due: the
// grants in order with their cycles, the ACT that made it due with the
// model's slack for it, and the ACTs after that until its mitigation took
// effect
int unsigned grant_bank;
int unsigned grant_row;
longint unsigned grant_cycles[$];
longint unsigned due_act_cycle;
int unsigned due_slack;
int unsigned acts_after_due;
bit grant_watch_due;

task automatic watch_table_row_grants();
  longint unsigned key;
  forever begin
    bit seen_grant;
    bit seen_act;
    @(posedge clk);
    seen_grant = meta_req_valid && meta_req_ready &&
        bank_index(meta_req.addr.rank, meta_req.addr.bg, meta_req.addr.ba) == grant_bank &&
        meta_req.addr.row == row_t'(grant_row);
    seen_act = obs_valid && obs.cmd == CMD_ACT &&
        bank_index(obs.rank, obs.bg, obs.ba) == grant_bank && obs.row == row_t'(grant_row);

    // The device has taken the ACT to the model at this edge
    @(negedge clk);
    if (seen_grant) grant_cycles.push_back(cycle);
    if (!seen_act) continue;
    key = longint'(grant_bank) * ROWS_PER_BANK + grant_row;
    if (!grant_watch_due) begin
      if (rhm_model_is_due(int'(rank_of_bank(grant_bank)), int'(bg_of_bank(grant_bank)),
                           int'(ba_of_bank(grant_bank)), int'(grant_row)) != 0) begin
        grant_watch_due = 1'b1;
        due_act_cycle = cycle;
        due_slack = rhm_model_due_slack(int'(rank_of_bank(grant_bank)),
                                        int'(bg_of_bank(grant_bank)),
                                        int'(ba_of_bank(grant_bank)), int'(grant_row));
        acts_after_due = 0;
      end
    end else if (!u_device.mitigated_at.exists(key) ||
                 u_device.mitigated_at[key] < due_act_cycle) begin
      acts_after_due++;
    end
  end
endtask

// Metadata ACTs of the table row settled: nothing held by the front end or
// waiting at the scheduler for a while
task automatic wait_meta_settled();
  int unsigned quiet;
  quiet = 0;
  while (quiet < 200) begin
    @(posedge clk);
    quiet = (u_meta.quiet() && meta_act_q.size() == 0) ? quiet + 1 : 0;
  end
endtask

// A demand ACT to a row of a hot group that the cache does not hold: its
// miss reads one line of the bank's RCT row
task automatic rct_miss(input int unsigned bank, input int unsigned row);
  longint unsigned target;
  target = served_bank[bank] + 1;
  host_q.push_back(make_req(bank, row, 0, 1'b0));
  while (served_bank[bank] < target) @(posedge clk);
endtask

// Open the metadata port for one cycle at a time until one request is
// granted. The port's ready is registered, so a knob set at a falling edge
// decides the next cycle alone.
task automatic grant_one(input longint unsigned end_cycle);
  int unsigned granted;
  granted = grant_cycles.size();
  while (grant_cycles.size() == granted && cycle < end_cycle) begin
    @(negedge clk);
    knobs.meta_bp_percent = 0;
    @(negedge clk);
    knobs.meta_bp_percent = 100;
    repeat (2) @(posedge clk);
  end
endtask

// The RCT row of a bank is a table row that only metadata ACTs reach. Cache
// misses on its lines bring it to one below the count at which the model
// makes it due (t_h - META_EARLY_ACTS for a table row), one read at a time.
// Then the scheduler holds every metadata ACT while two more misses are
// granted, and releases them offset cycles after the second grant, so that
// the first ACT makes the row due and the second, granted before the due,
// follows it. The block must then mitigate the row, and the row's ACTs after
// the due stay within the model's slack for it, which leaves slack - 1 past
// t_h. T_G is 1 so that every group is hot and every new row misses. The
// slack is the default, whose throttle limit of 2 lets the second miss's
// demand ACT pass while the first waits for its read.
task automatic test_meta_early_grant();
  int unsigned threshold;
  int unsigned next_row[NUM_BANKS];
  knobs.t_rh = T_RH_MIN;
  knobs.slack = SLACK_DEFAULT;
  knobs.t_g = 1;
  knobs.n_pro = 255;
  knobs.refs_per_epoch = 64;
  knobs.traffic = TRAFFIC_NONE;
  knobs.meta_bp_percent = 0;
  knobs.meta_lat_min = 8;
  knobs.meta_lat_max = 16;
  watchdog_limit = 1_200_000;
  start_env(1'b1);
  wait_boundaries(1, 2 * knobs.refs_per_epoch * knobs.timing.refi);
  grant_watch_due = 1'b1;
  fork
    watch_table_row_grants();
  join_none

  for (int unsigned offset = 0; offset < NUM_BANKS + 1; offset++) begin
    int unsigned bank;
    int unsigned rank;
    int unsigned count;
    longint unsigned end_cycle;
    bank = (offset * 3) % NUM_BANKS;
    if (offset == NUM_BANKS) begin
      wait_boundaries(1, 2 * knobs.refs_per_epoch * knobs.timing.refi);
      grant_row = table_base + RCT_ROW_OFFSET;
    end
    rank = rank_of_bank(bank);
    grant_bank = bank;
    grant_row = table_base + RCT_ROW_OFFSET;
    next_row[bank] = 64 * offset + 5;
    threshold = rhm_model_due_threshold(int'(rank), int'(bg_of_bank(bank)),
                                        int'(ba_of_bank(bank)), int'(grant_row));
    wait_meta_settled();

    // To one below the threshold, one miss at a time, each new row in a line
    // of its own. A miss that also writes a line back can pass it, and then
    // the row is mitigated and brought up again.
    end_cycle = cycle + 400_000;
    count = 0;
    for (int attempt = 0; attempt < 3 && count + 1 != threshold; attempt++) begin
      wait_cycles(2_000);
      wait_meta_settled();
      count = rhm_model_estimate(int'(rank), int'(bg_of_bank(bank)), int'(ba_of_bank(bank)),
                                 int'(grant_row));
      while (count + 1 < threshold && cycle < end_cycle) begin
        rct_miss(bank, next_row[bank]);
        next_row[bank] = (next_row[bank] + RCT_ROWS_PER_LINE + 1) % host_row_limit();
        wait_meta_settled();
        count = rhm_model_estimate(int'(rank), int'(bg_of_bank(bank)), int'(ba_of_bank(bank)),
                                   int'(grant_row));
      end
    end
    if (count + 1 != threshold) begin
      fail($sformatf("offset %0d: scenario not reached: the RCT row of bank %0d counts %0d, not %0d",
                     offset, bank, count, threshold - 1));
      continue;
    end

    // Two more misses, whose reads wait at the port until the bank is free
    // of their own demand ACTs. The port is then opened for one cycle at a
    // time, so that the first read is granted while the scheduler holds
    // every metadata ACT, and the second is granted offset cycles before
    // the first one's ACT is seen.
    grant_cycles.delete();
    grant_watch_due = 1'b0;
    meta_act_not_before = '1;
    knobs.meta_bp_percent = 100;
    rct_miss(bank, next_row[bank]);
    rct_miss(bank, next_row[bank] + 2 * RCT_ROWS_PER_LINE + 3);
    next_row[bank] = (next_row[bank] + 4 * RCT_ROWS_PER_LINE) % host_row_limit();
    wait_cycles(knobs.timing.rc + 16);
    end_cycle = cycle + 20_000;
    grant_one(end_cycle);
    wait_cycles(4);

    // A port opened at a falling edge grants in the second cycle after it,
    // and a released ACT is seen in the cycle after its release
    begin
      int unsigned granted;
      granted = grant_cycles.size();
      while (grant_cycles.size() == granted && cycle < end_cycle) begin
        @(negedge clk);
        meta_act_not_before = cycle + 1 + offset;
        knobs.meta_bp_percent = 0;
        @(negedge clk);
        knobs.meta_bp_percent = 100;
        repeat (2) @(posedge clk);
        if (grant_cycles.size() == granted) meta_act_not_before = '1;
      end
    end
    knobs.meta_bp_percent = 0;
    while (grant_cycles.size() < 2 && cycle < end_cycle) @(posedge clk);
    if (grant_cycles.size() < 2) begin
      meta_act_not_before = 0;
      fail($sformatf("offset %0d: scenario not reached: %0d grants to the RCT row of bank %0d",
                     offset, grant_cycles.size(), bank));
      continue;
    end
    end_cycle = cycle + 20_000;
    while (!grant_watch_due && cycle < end_cycle) @(posedge clk);
    wait_host_empty(100_000);
    wait_meta_settled();
    wait_cycles(2_000);
    begin
      string grants;
      grants = "";
      foreach (grant_cycles[g]) begin
        grants = {grants, $sformatf(" %0d", longint'(grant_cycles[g]) - longint'(due_act_cycle))};
      end
      $display("%s: offset %0d: bank %0d RCT row due at count %0d at its ACT %0d cycles after the second grant, grants at%s cycles from that ACT, %0d ACTs after it before its mitigation, %0d allowed",
               TEST, offset, bank, threshold, longint'(due_act_cycle) - longint'(grant_cycles[1]),
               grants, acts_after_due, due_slack - 1);
    end
    if (!grant_watch_due) begin
      fail($sformatf("offset %0d: the RCT row of bank %0d did not become due", offset, bank));
    end
    if (acts_after_due == 0) begin
      fail($sformatf("offset %0d: scenario not reached: no ACT of the RCT row after its due", offset));
    end
    if (!u_device.mitigated_at.exists(longint'(bank) * ROWS_PER_BANK + grant_row) ||
        u_device.mitigated_at[longint'(bank) * ROWS_PER_BANK + grant_row] < due_act_cycle) begin
      fail($sformatf("offset %0d: the RCT row of bank %0d was not mitigated after its due at count %0d",
                     offset, bank, threshold));
    end
    if (due_slack < knobs.slack || acts_after_due + 1 > due_slack) begin
      fail($sformatf("offset %0d: the RCT row of bank %0d took %0d ACTs after its due, the model allows %0d",
                     offset, bank, acts_after_due, due_slack - 1));
    end
  end
endtask

task automatic run_config_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "top_first_epoch_thr": test_first_epoch_thr();
    "regs_swz_range": test_regs_swz_range();
    "top_ecc_rcc_double": test_ecc_rcc_double();
    "top_peak_rate": test_peak_rate();
    "top_meta_early_grant": test_meta_early_grant();
    default: found = 1'b0;
  endcase
endtask
