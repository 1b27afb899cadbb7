// Sequences of tb_rhm_quar, picked with +test=NAME

task automatic traffic_defaults();
  p_host = 40;
  p_hot = 60;
  p_reserved = 3;
  p_write = 50;
  p_out_ready = 80;
  p_perform = 60;
  p_fe_ready = 80;
  max_latency = 40;
  p_corrected = 5;
  p_late = 0;
  p_lost = 0;
  p_job = 3;
  p_job_home = 20;
  p_vref_ready = 70;
  p_pass_job = 10;
  max_host_outstanding = 48;
  host_enable = 1'b1;
  job_enable = 1'b1;
  refs_enable = 1'b1;
  check_neg_latency = 1'b0;
  bad_kind = BAD_UNCORR;
  failsafe_boundaries = 1;
  job_patience = 40;
  ref_gap = 1000;
  reset_step = 0;
  reset_delay = 0;
  reset_armed = 1'b0;
  expect_cut_at = -1;
  due_after_reset = 1'b0;
  reset_no_wait = 1'b0;
  fe_block = 1'b0;
endtask

// Hot rows in a few banks, below the reserved region
task automatic pick_hot_rows(int unsigned count);
  hot_rows.delete();
  for (int unsigned index = 0; index < count; index++) begin
    row_addr_t row;
    row = make_row(bank_t'($urandom_range(NUM_BANKS - 1)),
                   row_t'($urandom_range(int'(cfg.quar_base) - 1)));
    hot_rows.push_back(row);
  end
endtask

// Block-only reset: DRAM and the front end keep what they hold
task automatic block_reset(bit warm);
  @(negedge clk);
  cut_valid  = mv_active;
  cut_expect = -1;
  if (mv_active && (mv_abandoned || mv_fpt_issued == 0)) cut_expect = 0;
  else if (mv_active && mv_fpt_acked >= 2) cut_expect = 1;
  cut_row  = mv_row;
  cut_from = mv_released ? location_of(mv_row) : mv_from;
  cut_to   = mv_released ? location_of(mv_row) : (mv_to_known ? mv_to : mv_from);
  rst_ni   = 1'b0;
  resets_done++;
  mv_active  = 1'b0;
  reset_at   = 0;
  host_valid = 1'b0;
  host_queue.delete();
  host_recs.delete();
  host_outstanding = 0;
  foreach (tag_busy[tag]) tag_busy[tag] = 1'b0;
  foreach (row_next_seq[key]) row_out_seq[key] = row_next_seq[key];
  job_pending = 1'b0;
  job_queue.delete();
  mitq_vref_valid = 1'b0;
  qjobs.delete();
  register_job = -1;
  pass_jobs.delete();
  copy_busy = '{default: 1'b0};
  init_busy = '{default: 1'b0};
  due_rows.delete();
  if (due_after_reset) hold_rows(1'b0, 1'b0, 1'b0, 1'b1);
  cfg.enable = 1'b0;
  qcfg.warm = warm;
  started = 1'b0;
  warm_start_running = warm;
  warm_fpt_open = 0;
  warm_rpt_started = 1'b0;
  warm_rpt_writes = 0;
  first_accept_done = 0;
  epoch = '0;
  epoch.failsafe = failsafe_boundaries != 0;
  boundaries_left_failsafe = failsafe_boundaries;
  refs_epoch = '{default: 0};
  ref_units = '{default: 0};
  refs_done_hist = '{default: 0};
  repeat (2 + $urandom_range(3)) @(negedge clk);
  // A request waits on req_i from the first cycle after reset
  host_queue.push_back('{rank: hot_rows[0].rank, bg: hot_rows[0].bg, ba: hot_rows[0].ba,
                       row: hot_rows[0].row, col: '0, tag: 8'd0, write: 1'b0});
  tag_busy[0] = 1'b1;
  host_req = host_queue[0];
  host_valid = 1'b1;
  rst_ni = 1'b1;
  cfg.enable = 1'b1;
endtask

task automatic wait_open(int unsigned limit);
  int unsigned count;
  count = 0;
  while (!started) begin
    @(negedge clk);
    count++;
    if (count > limit) $fatal(1, "start did not end within %0d cycles", limit);
  end
endtask

// Resets run in a process of their own, so that the sequences only wait
task automatic run_cycles(int unsigned cycles);
  repeat (cycles) begin
    @(negedge clk);
    while (reset_busy || (!started && !reset_no_wait && resets_done != 0)) @(negedge clk);
  end
endtask

initial begin
  reset_busy = 1'b0;
  reset_now  = 1'b0;
  forever begin
    @(negedge clk);
    if ((reset_at != 0 && cycle >= reset_at && resets_left != 0) || reset_now) begin
      reset_busy = 1'b1;
      if (!reset_now) begin
        resets_left--;
        reset_armed = 1'b0;
      end
      reset_now = 1'b0;
      block_reset(1'b1);
      reset_busy = 1'b0;
    end
  end
end

// Quiet end: no traffic, every request out, every job out, the engine idle
task automatic wait_quiet(int unsigned limit);
  int unsigned count;
  int unsigned idle;
  host_enable = 1'b0;
  job_enable = 1'b0;
  count = 0;
  idle = 0;
  while (idle < 3000) begin
    @(negedge clk);
    count++;
    if (count > limit) begin
      $fatal(1, "not quiet after %0d cycles: %0d requests, %0d quarantine jobs, move %0d", limit,
             host_outstanding, qjobs.size(), mv_active);
    end
    if (host_outstanding == 0 && host_queue.size() == 0 && qjobs.size() == 0 &&
        pass_jobs.size() == 0 && job_queue.size() == 0 && !job_pending && !mitq_vref_valid &&
        !mv_active && !hold_valid) begin
      idle++;
    end else begin
      idle = 0;
    end
  end
  p_perform = 100;
  while (fe_xfers.size() != 0) @(negedge clk);
endtask

// Drains finish when every half is clean before the end checks
task automatic drain_all();
  refs_enable = 1'b1;
  for (int unsigned round = 0; round < 3; round++) begin
    force_boundary = 1'b1;
    repeat (2) @(negedge clk);
    wait_quiet(400000);
  end
endtask

task automatic final_checks();
  wait_quiet(400000);
  if (!skip_tables) begin
    check_tables("end");
    check_data("end");
    // A repair that found the register busy is dropped, so only reported lines must be good
    foreach (repair_lines[key]) begin
      if (line_bad.exists(key) && line_bad[key]) begin
        fail($sformatf("reported pointer line %h still reads bad at the end", key));
      end
    end
  end
  $display("requests %0d accepted %0d left, reads checked %0d, jobs %0d in %0d out", host_accepted,
           host_left, host_reads_checked, jobs_sent, jobs_out);
  $display("migrations %0d onward %0d returns %0d refusals %0d clears %0d resets %0d",
           moves_done[MOVE_MIGRATE], moves_done[MOVE_ONWARD], moves_done[MOVE_RETURN], refusals,
           clears_done, resets_done);
  if (host_left == 0 || (host_reads_checked == 0 && !skip_tables)) fail("no request traffic");
  if (repair_pulses > repair_writes || (repair_writes != 0 && repair_pulses == 0)) begin
    fail($sformatf("%0d STAT_PTR_REPAIR pulses for %0d line rewrites at the end", repair_pulses,
                   repair_writes));
  end
endtask

// A boundary makes the halves that wait after a start free
task automatic next_epoch();
  force_boundary = 1'b1;
  repeat (20) @(negedge clk);
endtask

// Migrate every hot row that is at home, one job at a time
task automatic migrate_hot();
  int unsigned patience;
  patience = job_patience;
  job_patience = 20000;
  job_enable = 1'b0;
  p_pass_job = 0;
  foreach (hot_rows[index]) begin
    mit_job_t item;
    if (loc.exists(row_key(hot_rows[index]))) continue;
    item = '0;
    item.bank = bank_of_row(hot_rows[index]);
    item.row = hot_rows[index].row;
    item.count = 8'd250;
    item.epoch = epoch.epoch;
    item.kind = MIT_QUAR;
    job_queue.push_back(item);
    while (job_queue.size() != 0 || job_pending || qjobs.size() != 0 || mv_active) begin
      @(negedge clk);
    end
  end
  job_patience = patience;
endtask

// Sequences
task automatic test_cold_start();
  job_enable = 1'b0;
  p_out_ready = 100;
  check_neg_latency = 1'b1;
  wait_open(200000);
  run_cycles(20000);
  check_neg_latency = 1'b0;
endtask

task automatic test_random(int unsigned cycles);
  wait_open(200000);
  run_cycles(cycles);
  drain_all();
  if (moves_done[MOVE_MIGRATE] == 0 || moves_done[MOVE_RETURN] == 0) begin
    fail("no migration or no return in a random test");
  end
endtask

task automatic test_reset_steps();
  wait_open(200000);
  for (int step = 1; step <= 9; step++) begin
    int unsigned waited;
    reset_step = step;
    reset_delay = $urandom_range(3);
    reset_armed = 1'b1;
    resets_left = 1;
    reset_at = 0;
    waited = 0;
    job_enable = 1'b1;
    while (resets_left != 0 && waited < 120000) begin
      run_cycles(100);
      waited += 100;
    end
    if (resets_left != 0) fail($sformatf("no move reached step %0d", step));
    run_cycles(2000);
  end
  reset_armed = 1'b0;
  drain_all();
endtask

// Rows X and Y share a pointer-cache entry (index r[11:0] ^ r[15:12] of the row id), so
// moving Y after X evicts X, and X's next request walks FPT
task automatic pick_alias_rows(int unsigned pairs);
  hot_rows.delete();
  for (int unsigned index = 0; index < pairs; index++) begin
    row_addr_t row;
    row_addr_t alias_row;
    row = make_row(bank_t'($urandom_range(NUM_BANKS - 1)), row_t'($urandom_range(3000)));
    alias_row = row;
    alias_row.row = row.row ^ row_t'(13'h1001);
    hot_rows.push_back(row);
    hot_rows.push_back(alias_row);
  end
endtask

task automatic test_ptr_errors(bit both);
  failsafe_boundaries = 0;
  refs_enable = 1'b0;
  // Random jobs stay off from here, because one queued for Y ahead of X's job
  // would move Y first and leave X in the cache
  job_enable = 1'b0;
  pick_alias_rows(2);
  wait_open(200000);
  next_epoch();
  // No request walks in between, so each X stays evicted by its Y
  host_enable = 1'b0;
  migrate_hot();
  wait_quiet(100000);
  for (int unsigned index = 0; index < hot_rows.size(); index += 2) begin
    row_addr_t row;
    row = hot_rows[index];
    if (!loc.exists(row_key(row))) begin
      fail($sformatf("row %h was not migrated", row));
      continue;
    end
    line_bad[line_key(fpt_line(bank_of_row(row), row.row, 1'b0, cfg.table_base))] = 1'b1;
    if (both) begin
      line_bad[line_key(fpt_line(bank_of_row(row), row.row, 1'b1, cfg.table_base))] = 1'b1;
      error_rows[row_key(row)] = 0;
    end
  end
  hot_rows = '{hot_rows[0], hot_rows[2]};
  p_hot = 100;
  p_host = 30;
  p_reserved = 0;
  host_enable = 1'b1;
  run_cycles(6000);
  wait_quiet(100000);
  if (both) begin
    if (ptr_fatal_seen == 0 || loss_ptr_seen == 0) fail("no ERR_PTR_FATAL or LOSS_PTR pulse");
    foreach (error_rows[key]) begin
      if (error_rows[key] != 0) begin
        fail(
            $sformatf(
            "row %h: %0d requests left without error after both copies failed", key, error_rows[key]
            ));
      end
    end
    $display("fatal pulses %0d loss pulses %0d", ptr_fatal_seen, loss_ptr_seen);
    // Both copies stay bad, so the tables cannot match the model
    skip_tables = 1'b1;
  end else begin
    if (repairs_seen == 0) fail("no repair reported for a bad FPT copy");
    $display("repairs %0d", repairs_seen);
  end
endtask

task automatic test_full_half();
  // Plenty of copy time: few REFs, the epoch ends only when forced
  refs_enable = 1'b0;
  failsafe_boundaries = 0;
  cfg.refs_per_epoch = 15'h7fff;
  epoch.failsafe = 1'b0;
  boundaries_left_failsafe = 0;
  p_host = 10;
  wait_open(200000);
  next_epoch();
  pick_hot_rows(SLOTS_PER_HALF + 2);
  migrate_hot();
  if (moves_done[MOVE_MIGRATE] != SLOTS_PER_HALF) begin
    fail($sformatf(
         "%0d migrations into one half of %0d slots, %0d refusals, %0d abandoned",
         moves_done[MOVE_MIGRATE],
         SLOTS_PER_HALF,
         refusals,
         abandoned
         ));
  end
  pick_hot_rows(6);
  drain_all();
endtask

task automatic test_admission();
  // Few REFs to an epoch, far apart, so the copy time runs out within it
  cfg.refs_per_epoch = 4;
  ref_gap = 8000;
  p_job = 20;
  p_job_home = 0;
  pick_hot_rows(40);
  wait_open(200000);
  run_cycles(60000);
  drain_all();
  $display("jobs offered while the admission test failed %0d", jobs_not_admitted);
  if (jobs_not_admitted == 0 || moves_done[MOVE_MIGRATE] == 0) begin
    fail("admission never closed or never admitted");
  end
endtask

// A write to P waits in the front end while P's copy is requested
task automatic test_dr06();
  wait_open(200000);
  pick_hot_rows(2);
  p_hot = 95;
  p_write = 90;
  p_perform = 0;
  p_job = 10;
  p_job_home = 100;
  run_cycles(30000);
  p_perform = 60;
  drain_all();
endtask

// Requests to one row every cycle around moves, boundaries and filter clears
task automatic test_hammer();
  wait_open(200000);
  pick_hot_rows(1);
  p_host = 100;
  p_hot = 90;
  p_out_ready = 100;
  p_job = 5;
  run_cycles(60000);
  drain_all();
  if (clears_done == 0) fail("no filter clear while hammering");
endtask

// Murphi cases: the pointer writes held inside the block by due table rows
task automatic hold_rows(bit rpt_primary, bit rpt_mirror, bit fpt_primary, bit fpt_mirror);
  for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
    int unsigned base;
    base = cfg.table_base;
    if (rpt_primary) due_rows[row_key(make_row(bank_t'(bank), row_t'(base+RPT_ROW_OFFSET)))] = 1;
    if (rpt_mirror) begin
      due_rows[row_key(make_row(bank_t'(bank), row_t'(base+RPT_MIRROR_ROW_OFFSET)))] = 1;
    end
    for (int unsigned part = 0; part < FPT_DRAM_ROWS; part++) begin
      if (fpt_primary) begin
        due_rows[row_key(make_row(bank_t'(bank), row_t'(base+FPT_ROW_OFFSET+part)))] = 1;
      end
      if (fpt_mirror) begin
        due_rows[row_key(make_row(bank_t'(bank), row_t'(base+FPT_MIRROR_ROW_OFFSET+part)))] = 1;
      end
    end
  end
endtask

task automatic one_job(row_addr_t place);
  mit_job_t item;
  item = '0;
  item.bank = bank_of_row(place);
  item.row = place.row;
  item.count = 8'd250;
  item.epoch = epoch.epoch;
  item.kind = MIT_QUAR;
  job_queue.push_back(item);
endtask

// Reset while the move is held at a pointer step, then a warm start
task automatic cut_move(int unsigned step, int unsigned delay, int where);
  int unsigned waited;
  reset_step = step;
  reset_delay = delay;
  reset_armed = 1'b1;
  resets_left = 1;
  reset_at = 0;
  expect_cut_at = where;
  waited = 0;
  while (resets_left != 0 && waited < 100000) begin
    run_cycles(100);
    waited += 100;
  end
  if (resets_left != 0) fail($sformatf("the move never reached step %0d", step));
  expect_cut_at   = -1;
  due_after_reset = 1'b0;
  reset_no_wait   = 1'b0;
endtask

// Hold pointer writes once the move has issued its copy read, so that its
// decision read of the tables is not held too
task automatic hold_after_copy_read(bit rpt_primary, bit rpt_mirror, bit fpt_primary,
                                    bit fpt_mirror);
  int unsigned waited;
  waited = 0;
  while (!(mv_active && mv_step >= 2) && waited < 100000) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= 100000) fail("no move started");
  hold_rows(rpt_primary, rpt_mirror, fpt_primary, fpt_mirror);
endtask

task automatic wait_moves(int unsigned count);
  int unsigned waited;
  waited = 0;
  while (moves_done[MOVE_MIGRATE] + moves_done[MOVE_ONWARD] < count && waited < 100000) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= 100000) fail($sformatf("fewer than %0d moves ended", count));
endtask

task automatic test_murphi(string name);
  pick_hot_rows(2);
  failsafe_boundaries = 0;
  refs_enable = 1'b0;
  p_job = 0;
  p_pass_job = 0;
  p_hot = 90;
  job_patience = 20000;
  wait_open(200000);
  next_epoch();
  run_cycles(500);
  case (name)
    "pointer_order", "warm_fpt_mirror": begin
      // RPT[S] never leaves the block, so FPT must not be written
      one_job(hot_rows[0]);
      hold_after_copy_read(1'b1, 1'b1, 1'b0, 1'b0);
      cut_move(3, 2000, 0);
    end
    "warm_rpt_mirror": begin
      one_job(hot_rows[0]);
      hold_after_copy_read(1'b1, 1'b0, 1'b0, 1'b0);
      cut_move(3, 2000, 0);
    end
    "onward_reset": begin
      one_job(hot_rows[0]);
      wait_moves(1);
      run_cycles(200);
      one_job(location_of(hot_rows[0]));
      hold_after_copy_read(1'b1, 1'b1, 1'b0, 1'b0);
      cut_move(3, 2000, 0);
    end
    "warm_repair_reset": begin
      // The FPT primary stays inside, the mirror lands, then a reset
      one_job(hot_rows[0]);
      hold_after_copy_read(1'b0, 1'b0, 1'b1, 1'b0);
      due_after_reset = 1'b1;
      reset_no_wait   = 1'b1;
      cut_move(5, 300, -1);
      // The warm start's FPT mirror repair is held, then a second reset
      host_enable = 1'b0;
      repeat (3000) @(negedge clk);
      if (started) fail("warm start ended with an FPT repair held");
      due_after_reset = 1'b0;
      reset_no_wait   = 1'b0;
      if (warm_rpt_writes != 0) fail("RPT repaired while an FPT repair was held");
      reset_now = 1'b1;
      repeat (2) @(negedge clk);
      while (reset_busy) @(negedge clk);
      wait_open(200000);
      if (location_of(hot_rows[0]) != hot_rows[0]) begin
        fail($sformatf("row %h not at home after the second warm start", hot_rows[0]));
      end
      host_enable = 1'b1;
    end
    default: $fatal(1, "unknown case %s", name);
  endcase
  run_cycles(4000);
  drain_all();
endtask

// The front end takes nothing from req_o while the moved row's job is open,
// as when its queue is full of that bank's demand and act_allow is low. A
// request to the row waits on req_o when the job comes, so the hold can only
// end after the job's victim refresh, and the move must still complete.
task automatic test_hold_blocked();
  row_addr_t   row;
  int unsigned waited;
  pick_hot_rows(1);
  row = hot_rows[0];
  failsafe_boundaries = 0;
  p_job = 0;
  p_pass_job = 0;
  p_reserved = 0;
  p_hot = 100;
  p_host = 100;
  job_patience = 20000;
  wait_open(200000);
  next_epoch();
  run_cycles(500);

  // A request to the row on req_o, refused from here on
  fe_block = 1'b1;
  waited   = 0;
  while (!(out_valid && make_row(
      bank_of(out_req.rank, out_req.bg, out_req.ba), out_req.row
  ) == row)) begin
    @(negedge clk);
    if (++waited > 1000) $fatal(1, "no request to %h reached req_o", row);
  end
  one_job(row);

  // The job leaves for victim refresh before the hold can end
  waited = 0;
  while (!(mv_active && mv_vref_seen)) begin
    @(negedge clk);
    if (++waited > 20000)
      $fatal(1, "the job of %h did not leave for victim refresh during its move", row);
  end
  if (mv_hold_empty) fail("hold_empty_o while the request to the row waited on req_o");
  if (mv_kind != MOVE_MIGRATE || mv_row != row) fail($sformatf("no migration of %h", row));

  // Still refused 3,000 cycles later: the move waits, neither copying nor giving up
  repeat (3000) @(negedge clk);
  if (!mv_active || mv_installed || mv_rd_issued != 0) begin
    fail("the move went on while its row waited on req_o");
  end
  fe_block = 1'b0;

  waited   = 0;
  while (moves_done[MOVE_MIGRATE] == 0) begin
    @(negedge clk);
    if (++waited > 50000) $fatal(1, "the move of %h did not end", row);
  end
  if (abandoned != 0) fail($sformatf("%0d moves abandoned", abandoned));
  if (location_of(row) == row) fail($sformatf("row %h still at home after its move", row));
  run_cycles(2000);
  drain_all();
endtask

// Directed remap cases around a hold, with random traffic and jobs off
int unsigned pcache_hits = 0;

always @(posedge clk) begin
  if (rst_ni && remap_stat[STAT_PCACHE_HIT]) pcache_hits++;
end

function automatic req_t request_to(row_addr_t row, int unsigned col);
  req_t req;
  req = '0;
  req.rank = row.rank;
  req.bg = row.bg;
  req.ba = row.ba;
  req.row = row.row;
  req.col = col_t'(col);
  req.write = chance(50);
  return req;
endfunction

// A row at home that is neither the given one nor reserved
function automatic row_addr_t other_row(row_addr_t avoid);
  row_addr_t row;
  do begin
    row = make_row(bank_t'($urandom_range(NUM_BANKS - 1)),
                   row_t'($urandom_range(int'(cfg.quar_base) - 1)));
  end while (row == avoid || loc.exists(row_key(row)));
  return row;
endfunction

task automatic hold_test_setup();
  failsafe_boundaries = 0;
  refs_enable = 1'b0;
  job_enable = 1'b0;
  p_pass_job = 0;
  job_patience = 20000;
  pick_hot_rows(1);
  wait_open(200000);
  next_epoch();
  host_enable = 1'b0;
endtask

task automatic wait_move_end(int unsigned moves_before, int unsigned abandoned_before);
  int unsigned waited;
  waited = 0;
  while (moves_done[MOVE_MIGRATE] + moves_done[MOVE_ONWARD] == moves_before &&
         abandoned == abandoned_before && waited < 20000) begin
    @(negedge clk);
    waited++;
  end
  while (mv_active && waited < 20000) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= 20000) fail("the move did not end within 20000 cycles");
endtask

// The moved row's request waits in S3 behind a request to another row that
// the front end refuses. The hold must take it back into the park queue and
// complete, so the move runs while the front end still refuses.
task automatic test_hold_take_back();
  row_addr_t row;
  hold_test_setup();
  row = hot_rows[0];
  migrate_hot();
  wait_quiet(100000);
  for (int unsigned round = 0; round < 4; round++) begin
    int unsigned moves_before;
    int unsigned abandoned_before;
    int unsigned hits_before;
    int unsigned waited;
    p_out_ready = 0;
    repeat (4) @(negedge clk);
    hits_before = pcache_hits;
    host_queue.push_back(request_to(other_row(row), $urandom_range(LINES_PER_ROW - 1)));
    host_queue.push_back(request_to(row, round));
    waited = 0;
    while ((host_queue.size() != 0 || host_outstanding != 2) && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    repeat (10) @(negedge clk);
    if (host_outstanding != 2 || !out_valid || pcache_hits != hits_before + 1 ||
        make_row(bank_of(out_req.rank, out_req.bg, out_req.ba), out_req.row) == row) begin
      fail($sformatf("scenario not reached in round %0d: %0d requests inside, %0d cache hits",
                     round, host_outstanding, pcache_hits - hits_before));
    end
    moves_before = moves_done[MOVE_MIGRATE] + moves_done[MOVE_ONWARD];
    abandoned_before = abandoned;
    one_job(location_of(row));
    wait_move_end(moves_before, abandoned_before);
    if (abandoned != abandoned_before) begin
      fail($sformatf("round %0d: move of %h abandoned behind a refused request", round, row));
    end
    if (host_outstanding != 2) fail("a request left while the front end refused every one");
    p_out_ready = 100;
    waited = 0;
    while (host_outstanding != 0 && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
  end
endtask

// Four requests to the held row fill its park queue, and requests to other
// rows must keep leaving during the move. A fifth one then waits in S1.
task automatic test_hold_others_pass();
  row_addr_t row;
  hold_test_setup();
  row = hot_rows[0];
  p_out_ready = 100;
  for (int unsigned round = 0; round < 3; round++) begin
    int unsigned moves_before;
    int unsigned abandoned_before;
    int unsigned left_before;
    int unsigned waited;
    moves_before = moves_done[MOVE_MIGRATE] + moves_done[MOVE_ONWARD];
    abandoned_before = abandoned;
    one_job(location_of(row));
    waited = 0;
    while (!(mv_active && hold_valid && mv_row == row) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 5000) fail("the hold of the row did not start");
    repeat (2) @(negedge clk);
    left_before = host_left;
    for (int unsigned k = 0; k < 4; k++) host_queue.push_back(request_to(row, k));
    for (int unsigned k = 0; k < 8; k++) begin
      host_queue.push_back(request_to(other_row(row), $urandom_range(LINES_PER_ROW - 1)));
    end
    waited = 0;
    while (host_left - left_before < 8 && !mv_released && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (host_left - left_before != 8 || mv_released) begin
      fail($sformatf("round %0d: %0d of 8 requests to other rows left before the release",
                     round, host_left - left_before));
    end
    host_queue.push_back(request_to(row, 4));
    host_queue.push_back(request_to(other_row(row), 0));
    wait_move_end(moves_before, abandoned_before);
    if (abandoned != abandoned_before) fail($sformatf("round %0d: move abandoned", round));
    waited = 0;
    while ((host_outstanding != 0 || host_queue.size() != 0) && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    if (host_outstanding != 0) fail("requests still inside after the move");
  end
endtask

// Copy time, from the first read the copy client hands to rhm_meta to the
// last of its 256 answers. rhm_meta grants a client one line every two
// cycles, so a copy at the port rate takes 512 cycles, one front-end
// latency and the fixed stages of rhm_meta in and out.
localparam int unsigned COPY_STAGES = 16;

bit copy_timing = 1'b0;
longint unsigned copy_started = 0;
int unsigned copy_answers = 0;
int unsigned copy_runs = 0;
longint unsigned copy_cycles_max = 0;

always @(posedge clk) begin
  if (!rst_ni || !copy_timing) begin
    copy_started = 0;
  end else if (copy_started == 0) begin
    if (creq_valid[CLIENT_COPY] && creq_ready[CLIENT_COPY] && creq[CLIENT_COPY].op == META_RD &&
        creq[CLIENT_COPY].burst == BURST_FIRST) begin
      copy_started = cycle;
      copy_answers = 0;
    end
  end else if (crsp_valid[CLIENT_COPY] && crsp_ready[CLIENT_COPY]) begin
    copy_answers++;
    if (copy_answers == 2 * LINES_PER_ROW) begin
      if (cycle - copy_started > copy_cycles_max) copy_cycles_max = cycle - copy_started;
      copy_runs++;
      copy_started = 0;
    end
  end
end

task automatic test_copy_rate();
  longint unsigned limit;
  failsafe_boundaries = 0;
  refs_enable = 1'b0;
  job_enable = 1'b0;
  p_pass_job = 0;
  p_fe_ready = 100;
  pick_hot_rows(6);
  wait_open(200000);
  next_epoch();
  host_enable = 1'b0;
  copy_timing = 1'b1;
  migrate_hot();
  wait_quiet(100000);
  copy_timing = 1'b0;
  limit = 2 * 2 * LINES_PER_ROW + 6 + max_latency + COPY_STAGES;
  $display("%0d copies, the longest %0d cycles, limit %0d", copy_runs, copy_cycles_max, limit);
  if (copy_runs == 0 || copy_runs != moves_done[MOVE_MIGRATE]) begin
    fail($sformatf("scenario not reached: %0d copies timed for %0d migrations", copy_runs,
                   moves_done[MOVE_MIGRATE]));
  end
  if (copy_cycles_max > limit) begin
    fail($sformatf("a copy took %0d cycles, more than the port rate allows (%0d)",
                   copy_cycles_max, limit));
  end
endtask

// A warm start meets a pointer line of a quarantined row X that is bad in
// both copies and stays bad: X's FPT line, the RPT line of X's slot S while
// the old RPT entry of an onward move into S still names X, or the RPT line
// of S alone, bad from the reset or only from the second scan on. In the
// last two no RPT entry that the start can read names X. Every later request
// to X must reach S or leave with error set, S's half is lost, and its bit of
// rpt_lost_o is set exactly when the lost line is an RPT line.
typedef enum int {
  WARM_FPT,
  WARM_RPT_ONWARD,
  WARM_RPT,
  WARM_RPT_LATE
} warm_lost_e;

task automatic mark_warm_lost(bit rpt, row_addr_t row, int slot);
  for (int unsigned mirror = 0; mirror < 2; mirror++) begin
    line_addr_t line;
    line = rpt ? rpt_line(slot_t'(slot), mirror[0], cfg.table_base) :
        fpt_line(bank_of_row(row), row.row, mirror[0], cfg.table_base);
    line_bad[line_key(line)] = 1'b1;
  end
endtask

task automatic test_warm_lost(warm_lost_e mode);
  row_addr_t row;
  int slot;
  int unsigned waited;
  bit rpt;
  rpt = mode != WARM_FPT;
  failsafe_boundaries = 0;
  refs_enable = 1'b0;
  job_enable = 1'b0;
  p_pass_job = 0;
  p_reserved = 0;
  job_patience = 20000;
  pick_hot_rows(1);
  row = hot_rows[0];
  wait_open(200000);
  next_epoch();
  host_enable = 1'b0;

  // Data at home, then newer data in the slot
  for (int unsigned col = 0; col < 4; col++) begin
    req_t req;
    req = request_to(row, col);
    req.write = 1'b1;
    host_queue.push_back(req);
  end
  wait_quiet(100000);
  migrate_hot();
  if (location_of(row) == row) fail($sformatf("row %h was not migrated", row));

  // Onward move whose old RPT clear is held in rhm_meta
  if (mode == WARM_RPT_ONWARD) begin
    one_job(location_of(row));
    waited = 0;
    while (!(mv_active && mv_kind == MOVE_ONWARD && mv_rpt_acked >= 2) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= 20000) fail("no onward move wrote its new RPT entry");
    hold_rows(1'b1, 1'b1, 1'b0, 1'b0);
    waited = 0;
    while (!mv_released && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    repeat (200) @(negedge clk);
    if (!mv_active || !mv_released || mv_old_issued == 0 || mv_old_acked != 0) begin
      fail("the onward move is not waiting on its old RPT clear");
    end
  end
  for (int unsigned col = 0; col < 4; col++) begin
    req_t req;
    req = request_to(row, col);
    req.write = 1'b1;
    host_queue.push_back(req);
  end
  host_enable = 1'b1;
  p_host = 0;
  waited = 0;
  while ((host_queue.size() != 0 || host_outstanding != 0 || fe_xfers.size() != 0) &&
         waited < 20000) begin
    p_perform = 100;
    @(negedge clk);
    waited++;
  end
  if (waited >= 20000) fail("the writes to the row did not complete");
  slot = slot_of_location(location_of(row));

  // Both copies of the line read bad from the reset on, or from the start's
  // second scan on
  if (mode != WARM_RPT_LATE) mark_warm_lost(rpt, row, slot);
  if (!rpt) error_rows[row_key(row)] = 0;
  loss_ptr_seen = 0;
  ptr_fatal_seen = 0;
  reset_now = 1'b1;
  repeat (2) @(negedge clk);
  while (reset_busy) @(negedge clk);
  if (mode == WARM_RPT_LATE) begin
    waited = 0;
    while (!u_quar.u_start.round_q && !open && waited < 200000) begin
      @(negedge clk);
      waited++;
    end
    if (!u_quar.u_start.round_q) fail("the warm start did not reach its second scan");
    mark_warm_lost(rpt, row, slot);
  end
  wait_open(200000);
  if (location_of(row) != slot_location(slot_t'(slot), cfg.quar_base)) begin
    fail($sformatf("the tables moved row %h from slot %0d", row, slot));
  end
  if (rpt_lost[slot/SLOTS_PER_HALF] != rpt) begin
    fail($sformatf("rpt_lost_o is %b for a row in slot %0d", rpt_lost, slot));
  end
  if (loss_ptr_seen == 0 || ptr_fatal_seen == 0) fail("no LOSS_PTR or ERR_PTR_FATAL pulse");
  if (u_quar.u_halves.half_q[slot/SLOTS_PER_HALF] != rhm_quar_pkg::HALF_LOST) begin
    fail($sformatf("half %0d of slot %0d is not lost", slot / SLOTS_PER_HALF, slot));
  end

  // Reads of the row and of others
  p_host = 40;
  p_hot = 50;
  p_write = 0;
  host_enable = 1'b1;
  run_cycles(4000);
  wait_quiet(100000);
  if (!row_left.exists(row_key(row)) || row_left[row_key(row)] < 10) begin
    fail($sformatf("scenario not reached: few requests to row %h left", row));
  end
endtask

initial begin
  test_name = `TB_STRING(`TB_TEST);
  void'($value$plusargs("test=%s", test_name));
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  process::self().srandom(seed);
  watchdog_cycles = 2000000;
  verbose = $test$plusargs("verbose");
  void'($value$plusargs("watchdog=%d", watchdog_cycles));

  cycle  = 0;
  errors = 0;
  traffic_defaults();
  write_serial = 0;
  resets_done = 0;
  resets_left = 0;
  reset_at = 0;
  moves_done = '{default: 0};
  alloc_next = '{default: 0};
  alloc_skip = '{default: 0};
  half_state = '{default: HALF_WAIT};
  ref_units = '{default: 0};
  refs_done_hist = '{default: 0};
  refs_epoch = '{default: 0};
  force_boundary = 1'b0;
  cut_valid = 1'b0;

  // A falling edge, whatever the random initial value
  rst_ni = 1'b1;
  #1;
  rst_ni = 1'b0;
  cfg = '0;
  cfg.refs_per_epoch = 40;
  cfg.trefi = TREFI_W'(TREFI_DEFAULT);
  cfg.meta_timeout = 16'(META_TIMEOUT);
  cfg.table_base = row_t'(TABLE_BASE_DEFAULT);
  cfg.quar_base = row_t'(QUAR_BASE_DEFAULT);
  qcfg.enable = 1'b1;
  qcfg.warm = 1'b0;
  qcfg.key_seed = $urandom;
  ram_inject = '0;
  obs_valid = 1'b0;
  obs = '0;
  out_ready = 1'b0;
  meta_req_ready = 1'b0;
  meta_rsp_valid = 1'b0;
  meta_rsp = '0;
  meta_idle = 1'b0;
  fe_rsp_valid = 1'b0;
  fifo_meta = '0;
  due_hit = 1'b0;
  job_pending = 1'b0;
  job = '0;
  mitq_vref_valid = 1'b0;
  mitq_vref = '0;
  vref_ready = 1'b0;
  host_valid = 1'b0;
  host_req = '0;
  epoch = '0;
  epoch.failsafe = 1'b1;
  boundaries_left_failsafe = failsafe_boundaries;
  pick_hot_rows(6);

  // The start, with a request offered from the first cycle after reset
  repeat (4) @(negedge clk);
  qcfg.warm = 1'b0;
  warm_start_running = 1'b0;
  started = 1'b0;
  host_queue.push_back('{rank: hot_rows[0].rank, bg: hot_rows[0].bg, ba: hot_rows[0].ba,
                       row: hot_rows[0].row, col: '0, tag: 8'd0, write: 1'b1});
  tag_busy[0] = 1'b1;
  host_req = host_queue[0];
  host_valid = 1'b1;
  rst_ni = 1'b1;
  cfg.enable = 1'b1;

  // Knobs first, then one call per sequence, so that each is built once
  case (test_name)
    "backpressure": begin
      p_out_ready = 25;
      p_fe_ready = 25;
      p_vref_ready = 20;
      max_latency = 200;
      p_perform = 20;
    end
    "meta_late": begin
      p_late = 2;
      p_lost = 1;
    end
    "ptr_one_bad_poisoned": bad_kind = BAD_POISONED;
    "ptr_one_bad_timeout": bad_kind = BAD_TIMEOUT;
    default: ;
  endcase
  case (test_name)
    "cold_start": test_cold_start();
    "random", "backpressure", "meta_late": test_random(120000);
    "reset_steps": test_reset_steps();
    "ptr_one_bad_uncorr", "ptr_one_bad_poisoned", "ptr_one_bad_timeout", "ptr_both_bad": begin
      test_ptr_errors(test_name == "ptr_both_bad");
    end
    "full_half": test_full_half();
    "admission": test_admission();
    "dr06": test_dr06();
    "hammer": test_hammer();
    "pointer_order", "warm_fpt_mirror", "warm_rpt_mirror", "onward_reset", "warm_repair_reset":
    test_murphi(test_name);
    "hold_blocked": test_hold_blocked();
    "hold_take_back": test_hold_take_back();
    "hold_others_pass": test_hold_others_pass();
    "copy_rate": test_copy_rate();
    "warm_fpt_lost": test_warm_lost(WARM_FPT);
    "warm_rpt_lost": test_warm_lost(WARM_RPT_ONWARD);
    "warm_slot_lost": test_warm_lost(WARM_RPT);
    "warm_slot_lost_late": test_warm_lost(WARM_RPT_LATE);
    default: $fatal(1, "unknown test %s", test_name);
  endcase

  final_checks();
  if (errors != 0) $fatal(1, "tb_rhm_quar %s: %0d errors", test_name, errors);
  $display("tb_rhm_quar %s seed %0d", test_name, seed);
  $display("PASS tb_rhm_quar");
  $finish;
end
