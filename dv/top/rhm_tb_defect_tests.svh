// Test sequences of cases at the edges of the error, loss and decrement rules

// Line of FPT[row] of a bank as the quarantine specification lays it out:
// the FPT rows follow the RCT rows, each holds 2,048 entries, 16 to a line,
// and the mirror rows follow the primary ones in the partner bank
function automatic line_addr_t spec_fpt_line(input int unsigned bank, input int unsigned row,
                                             input bit mirror);
  int unsigned rct_rows;
  int unsigned fpt_rows;
  int unsigned line_row;
  int unsigned line_bank;
  rct_rows = (ROWS_PER_BANK + 8191) / 8192;
  fpt_rows = (ROWS_PER_BANK + 2047) / 2048;
  line_row = table_base + rct_rows + (mirror ? fpt_rows : 0) + row / 2048;
  line_bank = mirror ? bank ^ (NUM_BANKS / 2) : bank;
  return line_addr_t'({bank_t'(line_bank), row_t'(line_row), col_t'((row % 2048) / 16)});
endfunction

// RCT line that holds a row's count (row-count cache specification)
function automatic line_addr_t spec_rct_line(input int unsigned bank, input int unsigned row);
  return line_addr_t'({bank_t'(bank), row_t'(table_base + row / 8192), col_t'((row / 64) % 128)});
endfunction

// Requests of one row as they leave the block: tags taken at the input, and
// where each went
int unsigned watch_bank;
int unsigned watch_row;
bit watch_on = 1'b0;
int unsigned watch_tags[int unsigned];
int unsigned watch_left;
int unsigned watch_error;
int unsigned watch_at[int unsigned];

task automatic watch_row_requests();
  forever begin
    @(posedge clk);
    if (!block_rst_n || !watch_on) continue;
    if (out_valid && out_ready && watch_tags.exists(out.tag)) begin
      int unsigned key;
      watch_tags.delete(out.tag);
      watch_left++;
      if (out.error) begin
        watch_error++;
      end else begin
        key = bank_index(out.rank, out.bg, out.ba) * ROWS_PER_BANK + out.row;
        if (!watch_at.exists(key)) watch_at[key] = 0;
        watch_at[key]++;
      end
    end
    if (req_valid && req_ready && req.row == row_t'(watch_row) &&
        bank_index(req.rank, req.bg, req.ba) == watch_bank) begin
      watch_tags[req.tag] = 1;
    end
  end
endtask

// A warm start that meets a row's FPT line bad in both copies must keep the
// row's slot and its filter bit, so that the row's requests reach the slot or
// leave with error set. The row is moved and written, the block is reset
// alone, and from the reset on both FPT copies of the row answer every read
// as uncorrectable.
task automatic test_q_warm_fpt_lost();
  int unsigned bank;
  int unsigned row;
  int unsigned moved;
  int unsigned slot_bank;
  int unsigned slot_row;
  int unsigned one[$];
  int unsigned elsewhere;
  longint unsigned end_cycle;
  quar_knobs();
  knobs.t_rh = 200;
  knobs.refs_per_epoch = 32;
  knobs.timing.refi = 2000;
  knobs.traffic_percent = 5;
  watchdog_limit = 900_000;
  bank = 5;
  row = 3000;
  start_env(1'b1);
  follow_ptr_losses();
  fork
    watch_row_requests();
  join_none
  wait_boundaries(1, 300_000);

  // Row X into slot S, then its lines written there
  one.push_back(row);
  migrate_rows(bank, one, 200_000, moved);
  if (!is_away(bank, row)) begin
    fail($sformatf("scenario not reached: bank %0d row %0d did not move", bank, row));
    return;
  end
  location_of(bank, row, slot_bank, slot_row);
  knobs.traffic = TRAFFIC_NONE;
  for (int unsigned c = 0; c < knobs.col_limit; c++) host_q.push_back(make_req(bank, row, c, 1'b1));
  wait_host_empty(100_000);
  while (!u_sched.quiet() || !u_meta.quiet()) @(posedge clk);
  $display("%s: bank %0d row %0d is in slot bank %0d row %0d, %0d lines written there", TEST,
           bank, row, slot_bank, slot_row, knobs.col_limit);

  // Both FPT copies of X bad from the reset on
  for (int m = 0; m < 2; m++) begin
    line_addr_t line;
    line = spec_fpt_line(bank, row, m[0]);
    if (line != fpt_line(bank_t'(bank), row_t'(row), m[0], row_t'(table_base))) begin
      $fatal(1, "%s: FPT line %h of the table layout differs from fpt_line %h", TEST, line,
             fpt_line(bank_t'(bank), row_t'(row), m[0], row_t'(table_base)));
    end
    u_meta.make_line_bad(line, FAULT_UNCORR);
  end
  knobs.quar_warm = 1'b1;
  reset_block(8);
  program_block(1'b0);
  if (u_fault.losses[LOSS_PTR] == 0) begin
    fail("the warm start read both FPT copies bad but reported no LOSS_PTR");
  end

  // Reads of the lines written before the reset
  ptr_loss_allowed = 1'b1;
  watch_bank = bank;
  watch_row = row;
  watch_on = 1'b1;
  for (int unsigned c = 0; c < knobs.col_limit; c++) host_q.push_back(make_req(bank, row, c, 1'b0));
  end_cycle = cycle + 20_000;
  while (watch_left < knobs.col_limit && cycle < end_cycle) @(posedge clk);
  watch_on = 1'b0;
  elsewhere = 0;
  foreach (watch_at[key]) begin
    $display("%s: %0d reads of X left for bank %0d row %0d with error clear", TEST, watch_at[key],
             key / ROWS_PER_BANK, key % ROWS_PER_BANK);
    if (key != longint'(slot_bank) * ROWS_PER_BANK + slot_row) elsewhere += watch_at[key];
  end
  $display("%s: %0d of %0d reads of X left, %0d with error set, %0d for the slot, %0d elsewhere",
           TEST, watch_left, knobs.col_limit, watch_error,
           watch_at.exists(slot_bank * ROWS_PER_BANK + slot_row) ?
           watch_at[slot_bank*ROWS_PER_BANK+slot_row] : 0, elsewhere);
  if (watch_left < knobs.col_limit) fail("reads of X did not leave within 20,000 cycles");
  if (elsewhere != 0) begin
    fail($sformatf("%0d reads of bank %0d row %0d left with error clear away from its slot (bank %0d row %0d)",
                   elsewhere, bank, row, slot_bank, slot_row));
  end
endtask

// Epoch length in REFs and tREFI, written with the block disabled, and the
// scheduler's REF interval with them. The REF counters are near zero when
// this follows a boundary, so the new target holds from the next REF.
task automatic set_epoch_length(input int unsigned refs, input int unsigned refi,
                                input bit write_trefi);
  u_apb.write(REG_CTRL, 0);
  rhm_model_set_enable(0);
  u_apb.write(REG_REFS_PER_EPOCH, refs);
  if (write_trefi) u_apb.write(REG_TREFI, refi);
  rhm_model_set_refs_per_epoch(int'(refs));
  knobs.refs_per_epoch = refs;
  knobs.timing.refi = refi;
  u_apb.write(REG_CTRL, REG_CTRL_ENABLE);
  rhm_model_set_enable(1);
endtask

longint unsigned last_loss_cycle = 0;

// The last loss report, and where the fail-safe level of the block and of the
// model falls
task automatic watch_last_loss();
  longint unsigned seen;
  bit block_level;
  bit model_level;
  seen = 0;
  block_level = 1'b1;
  model_level = 1'b1;
  forever begin
    @(posedge clk);
    if (u_fault.loss_cycles != seen) begin
      seen = u_fault.loss_cycles;
      last_loss_cycle = cycle;
    end
    if (block_rst_n && u_dut.epoch.failsafe != block_level) begin
      block_level = u_dut.epoch.failsafe;
      if (!block_level) $display("%s: cycle %0d: fail-safe level of the block falls", TEST, cycle);
    end
    if ((rhm_model_failsafe_active() != 0) != model_level) begin
      model_level = rhm_model_failsafe_active() != 0;
      if (!model_level) $display("%s: cycle %0d: fail-safe mode of the model ends", TEST, cycle);
    end
  end
endtask

// Repeated tracker losses under hot traffic: three rounds of epochs of two
// REFs, one every 200 cycles, each boundary overrunning the tracker's scrub,
// between epochs of 16 REFs at tREFI 400. Once the losses stop, fail-safe
// mode must end at the second boundary, every due row must be mitigated and
// act_allow must come back on every bank.
task automatic test_loss_repeat();
  longint unsigned end_cycle;
  bit settled;
  knobs.t_rh = 200;
  knobs.refs_per_epoch = 16;
  knobs.timing.refi = 400;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 60;
  knobs.hot_rows_per_group = 1;
  for (int k = 0; k < 16; k++) begin
    hot_group_t hot;
    hot.bank = $urandom % NUM_BANKS;
    hot.group = $urandom % (host_row_limit() / GROUP_ROWS);
    hot_groups.push_back(hot);
  end
  watchdog_limit = 600_000;
  start_env(1'b1);
  loss_watch_begin(loss_vec_t'(1) << LOSS_GCT);
  // A loss with an ACT beside it can be counted careful by the block and not
  // by the model, so mitigations that are neither due nor proactive in the
  // model are tolerated; missing and late ones still fail
  rhm_model_set_lenient(1);
  fork
    watch_last_loss();
  join_none

  for (int round = 0; round < 3; round++) begin
    wait_cycles(10_000);
    wait_boundaries(1, 20_000);
    set_epoch_length(2, 200, 1'b0);
    $display("%s: round %0d: epochs of 2 REFs from cycle %0d", TEST, round, cycle);
    wait_cycles(20_000);
    wait_boundaries(1, 2_000);
    set_epoch_length(16, 400, 1'b1);
    $display("%s: round %0d: epochs of 16 REFs from cycle %0d, %0d loss reports so far", TEST,
             round, cycle, u_fault.loss_cycles);
  end

  // Fail-safe mode ends two boundaries after the last loss, then two epochs
  // of traffic, then the work must drain and act_allow come back
  wait_failsafe_end();
  $display("%s: last loss report in cycle %0d, fail-safe mode over in the model at %0d", TEST,
           last_loss_cycle, cycle);
  wait_cycles(2 * 16 * 400);
  knobs.traffic = TRAFFIC_NONE;
  end_cycle = cycle + 40_000;
  settled = 1'b0;
  while (!settled && cycle < end_cycle) begin
    @(posedge clk);
    settled = host_q.size() == 0 && stat_req_in == stat_req_out && u_sched.quiet() &&
        u_meta.quiet() && act_allow == '1;
  end
  if (!settled) begin
    report_stall();
    fail($sformatf("act_allow %b still low %0d cycles after the last loss report, %0d requests inside the block or the scheduler",
                   act_allow, cycle - last_loss_cycle, stat_req_in - stat_req_out));
    $fatal(1, "%s: %0d errors", TEST, errors);
  end
  $display("%s: every bank allowed and idle %0d cycles after the last loss report", TEST,
           cycle - last_loss_cycle);
  loss_watch_check(LOSS_GCT, 1 << ERR_FAILSAFE_BIT);

  // Rows due in the model and never mitigated would hold the end of the test
  // for 400,000 cycles, so they end it here
  end_cycle = cycle + 20_000;
  while (rhm_model_counter(CNT_OUTSTANDING) != 0 && cycle < end_cycle) wait_cycles(100);
  if (rhm_model_counter(CNT_OUTSTANDING) != 0) begin
    fail($sformatf("%0d rows due in the model, none mitigated by the block, %0d cycles after the last loss report",
                   rhm_model_counter(CNT_OUTSTANDING), cycle - last_loss_cycle));
    void'(rhm_model_final_check());
    $fatal(1, "%s: %0d errors", TEST, errors);
  end
endtask

// A decrement that reaches the row-count cache only after its job has
// retired, with a count event of the row made in between. Row X is brought
// to T_H - 1 through hits, evicted by rows of its cache set in the other
// banks of its rank, and then activated once while the front end holds its
// RCT line, so that the increment waits in a miss entry. The refreshes of
// two jobs in other banks of the rank, whose victims' lines are held too,
// take the rank's other seven miss entries (act_allow lets a bank have one
// unresolved demand ACT, and refresh ACTs are not held). The next REF
// dispatches X proactively at T_H - 1, and its decrement finds no miss entry
// free, so it waits in front of the cache while the job's refreshes are seen
// and the job retires. Then X's line alone is answered,
// and its fill makes the event (X, T_H) before the decrement is taken. The
// rule: no dispatch of X may carry a count above the reference model's count
// of X, which takes each job's amount off when the job retires.
int unsigned dec_row;
int unsigned dec_bank;
longint unsigned dec_dispatch_at[$];
int unsigned dec_dispatch_count[$];

task automatic watch_dec_dispatches();
  forever begin
    @(posedge clk);
    if (block_rst_n && u_dut.log_valid && int'(u_dut.log_evt.bank) == dec_bank &&
        int'(u_dut.log_evt.row) == dec_row) begin
      int estimate;
      estimate = rhm_model_estimate(int'(rank_of_bank(dec_bank)), int'(bg_of_bank(dec_bank)),
                                    int'(ba_of_bank(dec_bank)), int'(dec_row));
      dec_dispatch_at.push_back(cycle);
      dec_dispatch_count.push_back(int'(u_dut.log_evt.count));
      $display("%s: cycle %0d: dispatch %s of bank %0d row %0d at count %0d, the model's count %0d",
               TEST, cycle, u_dut.log_evt.kind.name(), dec_bank, dec_row, u_dut.log_evt.count,
               estimate);
      if (int'(u_dut.log_evt.count) > estimate) begin
        fail($sformatf("bank %0d row %0d dispatched at count %0d, above the %0d ACTs counted since its last job retired",
                       dec_bank, dec_row, u_dut.log_evt.count, estimate));
      end
    end
  end
endtask

// Metadata requests to the lines a test holds, as the front end accepts them
task automatic watch_held_lines();
  forever begin
    @(posedge clk);
    if (block_rst_n && meta_req_valid && meta_req_ready &&
        u_meta.hold_line.exists(longint'(meta_req.addr))) begin
      $display("%s: cycle %0d: metadata %s of held line %h", TEST, cycle,
               meta_req.op == META_RD ? "read" : "write", meta_req.addr);
    end
  end
endtask

task automatic test_dec_late();
  int unsigned t_h;
  int unsigned local_bank;
  int unsigned pressure_bank[$];
  int unsigned pressure_row[$];
  int unsigned fill_bank[2];
  int unsigned fill_row[2];
  line_addr_t x_line;
  line_addr_t fill_line[2];
  longint unsigned read_at;
  longint unsigned held_from;
  longint unsigned retired_at;
  longint unsigned released_at;
  longint unsigned end_cycle;
  longint unsigned key;
  int unsigned dispatches;
  knobs.t_rh = 200;
  knobs.t_g = 8;
  knobs.refs_per_epoch = 16;
  knobs.traffic = TRAFFIC_NONE;
  knobs.meta_timeout = 20_000;
  knobs.meta_lat_min = 8;
  knobs.meta_lat_max = 20;
  knobs.meta_bp_percent = 0;
  watchdog_limit = 400_000;
  dec_bank = 1;
  dec_row = 2000 + 5;
  local_bank = dec_bank % BANKS_PER_RANK;
  start_env(1'b1);
  wait_boundaries(1, 100_000);
  t_h = rhm_model_t_h();
  // Proactive level one below T_H, so that X is dispatched at T_H - 1
  write_thresholds(knobs.t_rh, knobs.slack, knobs.t_g, t_h - 1, knobs.blast);
  wait_boundaries(1, 100_000);
  fork
    watch_dec_dispatches();
    watch_held_lines();
  join_none

  // Rows of X's cache set in the other banks of its rank: the set is the low
  // row bits XOR the rank-local bank in the top set bits
  for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    int unsigned base;
    if (rank_of_bank(b) != rank_of_bank(dec_bank) || b == dec_bank) continue;
    base = (dec_row % RCC_SETS) ^
        (((b % BANKS_PER_RANK) ^ local_bank) << (RCC_SET_W - $clog2(BANKS_PER_RANK)));
    for (int unsigned k = 0; k < 8; k++) begin
      pressure_bank.push_back(b);
      pressure_row.push_back(GROUP_ROWS * (20 + 3 * (k / 4)) + base + RCC_SETS * (k % 4));
    end
  end

  // Every group hot and X ten below T_H, all through hits
  for (int unsigned i = 0; i < pressure_row.size(); i += 4) begin
    hammer_row(pressure_bank[i], pressure_row[i] ^ 1, knobs.t_g + 1);
  end
  // Rows W whose victims miss: four victims of row 5000 of the rank's first
  // bank and three of row 1 of its third, each W two below T_H
  fill_bank = '{rank_of_bank(dec_bank) * BANKS_PER_RANK, rank_of_bank(dec_bank) * BANKS_PER_RANK + 2};
  fill_row = '{5000, 1};
  foreach (fill_row[k]) begin
    hammer_row(fill_bank[k], fill_row[k] - fill_row[k] % GROUP_ROWS + 100, knobs.t_g + 1);
  end
  hammer_row(dec_bank, dec_row ^ 1, knobs.t_g + 1);
  wait_host_empty(50_000);
  foreach (fill_row[k]) hammer_row(fill_bank[k], fill_row[k], t_h - 2 - knobs.t_g);
  hammer_row(dec_bank, dec_row, t_h - 11 - knobs.t_g);
  wait_host_empty(50_000);

  // Right after a REF of X's rank: X to T_H - 1, evicted, the victims of the
  // W rows and X's increment held in the rank's eight miss entries
  begin
    longint unsigned refs;
    refs = u_device.refs_since[dec_bank];
    while (u_device.refs_since[dec_bank] == refs) @(posedge clk);
  end
  hammer_row(dec_bank, dec_row, 10);
  wait_host_empty(50_000);
  foreach (pressure_row[i]) hammer_row(pressure_bank[i], pressure_row[i], 1);
  wait_host_empty(50_000);
  while (!u_meta.quiet()) @(posedge clk);
  x_line = spec_rct_line(dec_bank, dec_row);
  foreach (fill_row[k]) fill_line[k] = spec_rct_line(fill_bank[k], fill_row[k]);
  read_at = u_meta.line_req_at.exists(longint'(x_line)) ? u_meta.line_req_at[longint'(x_line)] : 0;
  u_meta.hold_line[longint'(x_line)] = 1'b1;
  held_from = cycle;
  foreach (fill_line[k]) u_meta.hold_line[longint'(fill_line[k])] = 1'b1;
  dispatches = dec_dispatch_at.size();
  foreach (fill_row[k]) hammer_row(fill_bank[k], fill_row[k], 2);
  wait_host_empty(50_000);
  foreach (fill_row[k]) begin
    key = longint'(fill_bank[k]) * ROWS_PER_BANK + fill_row[k];
    end_cycle = cycle + 2_000;
    while (!u_device.mitigated_at.exists(key) && cycle < end_cycle) @(posedge clk);
    $display("%s: W bank %0d row %0d: job %s at cycle %0d, its victims' line %h held", TEST,
             fill_bank[k], fill_row[k], u_device.mitigated_at.exists(key) ? "retired" : "open",
             u_device.mitigated_at.exists(key) ? u_device.mitigated_at[key] : cycle, fill_line[k]);
  end
  hammer_row(dec_bank, dec_row, 1);
  end_cycle = cycle + 2 * knobs.timing.refi;
  while (dec_dispatch_at.size() == dispatches && cycle < end_cycle) @(posedge clk);
  if (!u_meta.line_req_at.exists(longint'(x_line)) ||
      u_meta.line_req_at[longint'(x_line)] == read_at) begin
    fail("scenario not reached: X's RCT line was not read after its rows were evicted");
  end
  if (dec_dispatch_at.size() == dispatches) begin
    fail("scenario not reached: no dispatch of X while its RCT line was held");
    u_meta.hold_line.delete();
    return;
  end

  // The job retires with both lines held, X hammered meanwhile
  end_cycle = cycle + 20_000;
  key = longint'(dec_bank) * ROWS_PER_BANK + dec_row;
  while ((!u_device.mitigated_at.exists(key) ||
          u_device.mitigated_at[key] < dec_dispatch_at[dispatches]) && cycle < end_cycle) begin
    @(posedge clk);
  end
  if (!u_device.mitigated_at.exists(key) ||
      u_device.mitigated_at[key] < dec_dispatch_at[dispatches]) begin
    fail("scenario not reached: X's job did not retire while its line was held");
    u_meta.hold_line.delete();
    return;
  end
  retired_at = u_device.mitigated_at[key];
  hammer_row(dec_bank, dec_row, 4);
  wait_cycles(500);

  // X's line answered first, the other lines later
  u_meta.hold_line.delete(longint'(x_line));
  released_at = cycle;
  wait_cycles(300);
  u_meta.hold_line.delete();
  wait_host_empty(50_000);
  wait_cycles(2000);
  $display("%s: X (bank %0d row %0d): RCT line %h held from %0d, dispatch at %0d (count %0d), job retired at %0d, line released at %0d, last answer at %0d, %0d dispatches of X since",
           TEST, dec_bank, dec_row, x_line, held_from,
           dec_dispatch_at[dispatches], dec_dispatch_count[dispatches], retired_at, released_at,
           u_meta.line_rsp_at.exists(longint'(x_line)) ? u_meta.line_rsp_at[longint'(x_line)] : 0,
           dec_dispatch_at.size() - dispatches - 1);

  // X on past T_H again, so that a count taken off twice shows as a late due
  hammer_row(dec_bank, dec_row, t_h + knobs.slack);
  wait_host_empty(100_000);
endtask

// Peak rows due at once in a bank by the model, and the table rows that
// metadata ACTs opened in it
int unsigned seed_bank;
int unsigned seed_due_peak = 0;
bit seed_table_rows[int unsigned];
bit seed_rct_rows[int unsigned];

task automatic watch_seed_bank();
  forever begin
    @(posedge clk);
    if (u_device.due_acts[seed_bank].size() > seed_due_peak) begin
      seed_due_peak = u_device.due_acts[seed_bank].size();
    end
    if (obs_valid && obs.cmd == CMD_ACT && obs.src == SRC_META &&
        bank_index(obs.rank, obs.bg, obs.ba) == seed_bank && is_table_row(obs.row)) begin
      seed_table_rows[obs.row] = 1'b1;
      if (obs.row >= table_base + RCT_ROW_OFFSET &&
          obs.row < table_base + RCT_ROW_OFFSET + RCT_DRAM_ROWS && rhm_model_failsafe_active()) begin
        seed_rct_rows[obs.row] = 1'b1;
      end
    end
  end
endtask

// Table-row traffic into one bank during a fail-safe chain. Rows of bank 2
// spread over its four FPT rows move, and hot groups of the bank are set up.
// After a reset of the block alone and a warm start (no cold-boot exit), the
// moved rows are walked with an empty pointer cache and the hot groups miss
// in the row-count cache, so that metadata ACTs open the bank's table rows
// while its chain runs. Every RCT row of the bank must be opened in fail-safe
// mode, the model must never have more rows of the bank due than the bank has
// slots, every due row must be mitigated, no count may be below the true one,
// no row may flip, and the bank's act_allow must come back once the work is
// done.
task automatic test_meta_seed_room();
  int unsigned bank;
  int unsigned rows[$];
  int unsigned moved;
  longint unsigned end_cycle;
  longint unsigned meta_start;
  bit settled;
  quar_knobs();
  knobs.refs_per_epoch = 32;
  knobs.traffic_percent = 0;
  knobs.hot_rows_per_group = GROUP_ROWS;
  watchdog_limit = 900_000;
  bank = 2;
  for (int k = 0; k < 4; k++) rows.push_back(300 + 2100 * k);
  for (int unsigned g = 0; g < 24; g++) begin
    hot_group_t hot;
    hot.bank = bank;
    hot.group = 2 + 2 * g;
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

  // Reset alone, warm start, then walks and misses into the bank
  seed_bank = bank;
  fork
    watch_seed_bank();
  join_none
  knobs.quar_warm = 1'b1;
  reset_block(8);
  program_block(1'b0);
  meta_start = stat_meta_req;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 40;
  for (int n = 0; n < 16; n++) data_traffic(bank, rows, 8, 30);
  wait_cycles(knobs.refs_per_epoch * knobs.timing.refi);
  $display("%s: %0d metadata requests in the fail-safe mode after the reset, model fail-safe %0d",
           TEST, stat_meta_req - meta_start, rhm_model_failsafe_active());
  wait_failsafe_end();
  $display("%s: bank %0d: at most %0d rows due at once in the model (CAPACITY %0d), %0d table rows opened by metadata ACTs since the reset, %0d of its %0d RCT rows in fail-safe mode",
           TEST, bank, seed_due_peak, rhm_mitq_pkg::CAPACITY, seed_table_rows.size(),
           seed_rct_rows.size(), RCT_DRAM_ROWS);
  if (seed_rct_rows.size() < RCT_DRAM_ROWS) begin
    fail($sformatf("scenario not reached: %0d of the %0d RCT rows of bank %0d opened in fail-safe mode",
                   seed_rct_rows.size(), RCT_DRAM_ROWS, bank));
  end
  if (seed_due_peak > rhm_mitq_pkg::CAPACITY) begin
    fail($sformatf("bank %0d: %0d rows due at once in the model, more than its %0d slots",
                   bank, seed_due_peak, rhm_mitq_pkg::CAPACITY));
  end

  // The work drains and act_allow of the bank comes back
  knobs.traffic = TRAFFIC_NONE;
  end_cycle = cycle + 60_000;
  settled = 1'b0;
  while (!settled && cycle < end_cycle) begin
    @(posedge clk);
    settled = host_q.size() == 0 && stat_req_in == stat_req_out && u_sched.quiet() &&
        u_meta.quiet() && rhm_model_counter(CNT_OUTSTANDING) == 0 && act_allow[bank];
  end
  if (!settled) begin
    report_stall();
    fail($sformatf("bank %0d: act_allow %b, %0d rows due in the model, 60,000 cycles after the traffic stopped",
                   bank, act_allow, rhm_model_counter(CNT_OUTSTANDING)));
    $fatal(1, "%s: %0d errors", TEST, errors);
  end
endtask

task automatic run_defect_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "top_q_warm_fpt_lost": test_q_warm_fpt_lost();
    "top_loss_repeat": test_loss_repeat();
    "top_dec_late": test_dec_late();
    "top_meta_seed_room": test_meta_seed_room();
    default: found = 1'b0;
  endcase
endtask
