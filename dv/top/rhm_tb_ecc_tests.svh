// Test sequences of rhm_tb for SECDED in the tracker's arrays, local losses and the fail-safe chain

localparam int unsigned REG_RAM_INJECT = 'h02c;
localparam int unsigned RAM_INJECT_SINGLE_SHIFT = 8;
localparam int unsigned RAM_INJECT_BIT_SHIFT = 16;
localparam int unsigned STAT_FAILSAFE_INDEX = 22;
localparam int unsigned STAT_RAM_CORRECTED_INDEX = 28;
localparam int unsigned STAT_LOSS_LOCAL_INDEX = 29;

// RAM classes with SECDED, as ram_class_e
localparam int unsigned ECC_CLASS_GCT = 0;
localparam int unsigned ECC_CLASS_TABLE = 1;
localparam int unsigned ECC_CLASS_RCC = 2;
localparam int unsigned ECC_CLASS_SEEN = 6;

// Seen bits packed to a word of the seen array
localparam int unsigned SEEN_WORD_BITS = 64;

typedef struct {
  int unsigned failsafe;
  int unsigned corrected;
  int unsigned loss_local;
} ecc_stats_t;

function automatic string ecc_class_name(input int unsigned ram_class);
  case (ram_class)
    ECC_CLASS_GCT: return "group counters";
    ECC_CLASS_TABLE: return "table counters";
    ECC_CLASS_RCC: return "row-count cache";
    ECC_CLASS_SEEN: return "seen words";
    default: return "unknown class";
  endcase
endfunction

task automatic ecc_read_stats(output ecc_stats_t stats);
  read_stat(STAT_FAILSAFE_INDEX, stats.failsafe);
  read_stat(STAT_RAM_CORRECTED_INDEX, stats.corrected);
  read_stat(STAT_LOSS_LOCAL_INDEX, stats.loss_local);
endtask

// The entry RAM of a rank takes the class of the entry in its write stage in
// the pulse cycle, a stale one when the rank is idle, and a held request then
// goes to its next write of either class. So a request for the entry RAM
// sets both of its classes, and the test arranges which write comes next.
task automatic ecc_inject(input int unsigned ram_class, input bit multi,
                          input int unsigned bit_pos);
  int unsigned value;
  int unsigned classes;
  classes = 1 << ram_class;
  if (ram_class == ECC_CLASS_GCT || ram_class == ECC_CLASS_TABLE) begin
    classes = (1 << ECC_CLASS_GCT) | (1 << ECC_CLASS_TABLE);
  end
  value = (bit_pos % 256) << RAM_INJECT_BIT_SHIFT;
  value |= classes << (multi ? 0 : RAM_INJECT_SINGLE_SHIFT);
  u_apb.write(REG_RAM_INJECT, value);
  $display("%s: cycle %0d: %s error injected into the %s at bit %0d", TEST, cycle,
           multi ? "double-bit" : "single-bit", ecc_class_name(ram_class), bit_pos % 256);
endtask

// Table neighbor k of a rank: the rows BLAST_MAX - k physically below the
// table's aligned block for k < BLAST_MAX, and k - BLAST_MAX above it after
// that. Returns -1 when the physical row lies outside the bank.
function automatic int ecc_neighbor_row(input int unsigned rank, input int unsigned k);
  int block;
  int phys;
  block = rhm_model_phys_row(int'(rank), int'(table_base)) & ~(int'(TABLE_ROWS) - 1);
  phys = (k < BLAST_MAX) ? block - 1 - int'(k) : block + int'(TABLE_ROWS) + int'(k - BLAST_MAX);
  if (phys < 0 || phys >= int'(ROWS_PER_BANK)) return -1;
  return rhm_model_logical_row(int'(rank), phys);
endfunction

// Tracker entry of a row in its rank, and the seen word that holds its bit.
// The table's neighbors are counted in entries of their own after the table
// rows, never in their group.
function automatic int unsigned ecc_entry(input int unsigned bank, input int unsigned row);
  int unsigned local_bank;
  int unsigned rank;
  local_bank = bank % BANKS_PER_RANK;
  rank = rank_of_bank(bank);
  if (is_table_row(row)) return GROUPS_PER_RANK + local_bank * TABLE_ROWS + (row - table_base);
  for (int unsigned k = 0; k < NEIGHBOR_ROWS; k++) begin
    if (ecc_neighbor_row(rank, k) == int'(row)) begin
      return GROUPS_PER_RANK + BANKS_PER_RANK * TABLE_ROWS + local_bank * NEIGHBOR_ROWS + k;
    end
  end
  return local_bank * GROUPS_PER_BANK + row / GROUP_ROWS;
endfunction

// First row of a tracker entry of a rank, as a global bank and row. An entry
// of a neighbor outside the bank has no row and returns 0.
function automatic bit ecc_entry_row(input int unsigned rank, input int unsigned entry,
                                     output int unsigned bank, output int unsigned row);
  int unsigned neighbors_from;
  neighbors_from = GROUPS_PER_RANK + BANKS_PER_RANK * TABLE_ROWS;
  if (entry < GROUPS_PER_RANK) begin
    bank = rank * BANKS_PER_RANK + entry / GROUPS_PER_BANK;
    row = (entry % GROUPS_PER_BANK) * GROUP_ROWS;
  end else if (entry < neighbors_from) begin
    bank = rank * BANKS_PER_RANK + (entry - GROUPS_PER_RANK) / TABLE_ROWS;
    row = table_base + (entry - GROUPS_PER_RANK) % TABLE_ROWS;
  end else begin
    int neighbor;
    bank = rank * BANKS_PER_RANK + (entry - neighbors_from) / NEIGHBOR_ROWS;
    neighbor = ecc_neighbor_row(rank, (entry - neighbors_from) % NEIGHBOR_ROWS);
    if (neighbor < 0) return 1'b0;
    row = int'(neighbor);
  end
  return 1'b1;
endfunction

// Tell the model that the entries of a lost word take the careful case, for
// a number of boundaries or, with 0, until their next ACT
function automatic void ecc_model_careful(input int unsigned rank, input int unsigned first_entry,
                                          input int unsigned entries,
                                          input int unsigned boundaries);
  for (int unsigned e = first_entry; e < first_entry + entries; e++) begin
    int unsigned bank;
    int unsigned row;

    // Entries past the words of the rank, or of absent neighbors, name no row
    if (e >= GROUPS_PER_RANK + BANKS_PER_RANK * (TABLE_ROWS + NEIGHBOR_ROWS)) break;
    if (!ecc_entry_row(rank, e, bank, row)) continue;

    // The group of the table rows has no entry of its own
    if (e < GROUPS_PER_RANK && is_table_row(row)) continue;
    rhm_model_careful_for(int'(rank), int'(bg_of_bank(bank)), int'(ba_of_bank(bank)), int'(row),
                          int'(boundaries));
  end
endfunction

// Rows mitigated from a cycle on, as bank * ROWS_PER_BANK + row
function automatic void ecc_mitigated_since(input longint unsigned since,
                                            output longint unsigned keys[$]);
  keys.delete();
  foreach (u_device.mitigated_at[key]) begin
    if (u_device.mitigated_at[key] >= since) keys.push_back(key);
  end
endfunction

// Nothing queued, nothing due and no refresh job open, and far enough from
// the next boundary that no scrub pass writes an entry before the
// injection's own write. A boundary that comes too close is waited out.
task automatic ecc_quiesce(input int unsigned refs_needed);
  knobs.traffic = TRAFFIC_NONE;
  wait_host_empty(400_000);
  wait_cycles(500);
  while (!u_sched.quiet() || !u_meta.quiet() || rhm_model_counter(CNT_OUTSTANDING) != 0 ||
         u_device.jobs_open() != 0) begin
    wait_cycles(100);
  end
  if (u_device.epoch_progress() + refs_needed >= knobs.refs_per_epoch) begin
    wait_boundaries(1, 4 * knobs.refs_per_epoch * knobs.timing.refi);
    wait_cycles(4 * GROUPS_PER_RANK + 4 * TABLE_ROWS * BANKS_PER_RANK + 2000);
  end
  wait_cycles(2000);
endtask

// One request, then wait until its ACT has been seen
task automatic ecc_act(input int unsigned bank, input int unsigned row);
  longint unsigned target;
  target = served_bank[bank] + 1;
  host_q.push_back(make_req(bank, row, $urandom % knobs.col_limit, chance(30)));
  while (served_bank[bank] < target) @(posedge clk);
  wait_cycles(40);
endtask

// Common set-up of the directed SECDED tests: no background traffic, no
// proactive mitigation, so that every mitigation comes from a count at t_h.
// N_PRO takes effect at the first boundary.
task automatic ecc_start(input int unsigned refs_per_epoch);
  knobs.refs_per_epoch = refs_per_epoch;
  knobs.n_pro = 255;
  knobs.traffic = TRAFFIC_NONE;
  knobs.col_limit = 8;
  start_env(1'b1);
  wait_boundaries(1, 2 * refs_per_epoch * knobs.timing.refi);
  wait_cycles(4 * GROUPS_PER_RANK + 4 * TABLE_ROWS * BANKS_PER_RANK + 2000);
endtask

// One bank of each rank, different from the last phase's
function automatic int unsigned ecc_bank(input int unsigned rank, input int unsigned phase);
  return rank * BANKS_PER_RANK + (phase + rank) % BANKS_PER_RANK;
endfunction

// A group row well inside its group, so that its victims share the group
function automatic int unsigned ecc_group_row(input int unsigned group);
  return group * GROUP_ROWS + GROUP_ROWS / 2 + ($urandom % 8);
endfunction

// A single- or double-bit error in a group counter of each rank: the first
// ACT writes the damaged entry, the second reads it
task automatic ecc_phase_gct(input bit multi, input int unsigned phase,
                             output int unsigned banks[NUM_RANKS],
                             output int unsigned rows[NUM_RANKS]);
  for (int unsigned r = 0; r < NUM_RANKS; r++) begin
    banks[r] = ecc_bank(r, phase);
    rows[r] = ecc_group_row(3 + 7 * phase + r);
  end
  ecc_inject(ECC_CLASS_GCT, multi, $urandom);
  for (int unsigned r = 0; r < NUM_RANKS; r++) ecc_act(banks[r], rows[r]);
  if (multi) begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      ecc_model_careful(r, ecc_entry(banks[r], rows[r]), 1, 0);
    end
  end
  for (int unsigned r = 0; r < NUM_RANKS; r++) ecc_act(banks[r], rows[r]);
endtask

// The same for a seen word: every entry that shares the word is covered
// until the second boundary after the loss
task automatic ecc_phase_seen(input bit multi, input int unsigned phase,
                              output int unsigned banks[NUM_RANKS],
                              output int unsigned rows[NUM_RANKS]);
  for (int unsigned r = 0; r < NUM_RANKS; r++) begin
    banks[r] = ecc_bank(r, phase);
    rows[r] = ecc_group_row(5 + 7 * phase + r);
  end
  ecc_inject(ECC_CLASS_SEEN, multi, $urandom);
  for (int unsigned r = 0; r < NUM_RANKS; r++) ecc_act(banks[r], rows[r]);
  if (multi) begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      int unsigned word;
      word = ecc_entry(banks[r], rows[r]) / SEEN_WORD_BITS;
      ecc_model_careful(r, word * SEEN_WORD_BITS, SEEN_WORD_BITS, 2);
    end
  end
  for (int unsigned r = 0; r < NUM_RANKS; r++) ecc_act(banks[r], rows[r]);
endtask

// Table rows see only metadata ACTs. A group of the bank is made hot while
// the front end refuses metadata requests, the injection comes after that
// ACT's write, and then the miss's RCT read is the rank's first entry write,
// to the bank's RCT row. A second hot group reads the damaged entry.
task automatic ecc_phase_table(input bit multi, input int unsigned phase,
                               output int unsigned banks[NUM_RANKS],
                               output int unsigned rows[NUM_RANKS]);
  int unsigned first[NUM_RANKS];
  int unsigned second[NUM_RANKS];
  for (int unsigned r = 0; r < NUM_RANKS; r++) begin
    banks[r] = ecc_bank(r, phase);
    rows[r] = table_base + RCT_ROW_OFFSET;
    first[r] = ecc_group_row(9 + 7 * phase + r);
    second[r] = ecc_group_row(40 + 7 * phase + r);
    hammer_row(banks[r], first[r], knobs.t_g - 1);
  end
  wait_host_empty(400_000);
  wait_cycles(500);
  begin
    int unsigned saved_bp;
    longint unsigned prior;
    longint unsigned end_cycle;
    saved_bp = knobs.meta_bp_percent;
    knobs.meta_bp_percent = 100;
    prior = stat_acts[SRC_META];
    for (int unsigned r = 0; r < NUM_RANKS; r++) ecc_act(banks[r], first[r]);
    wait_cycles(100);
    ecc_inject(ECC_CLASS_TABLE, multi, $urandom);
    knobs.meta_bp_percent = saved_bp;
    end_cycle = cycle + 100_000;
    while (stat_acts[SRC_META] < prior + NUM_RANKS && cycle < end_cycle) @(posedge clk);
    if (stat_acts[SRC_META] < prior + NUM_RANKS) begin
      fail($sformatf("%0d metadata ACTs after groups of banks %0d and %0d became hot",
                     stat_acts[SRC_META] - prior, banks[0], banks[1]));
    end
    if (stat_acts[SRC_META] > prior + NUM_RANKS) begin
      fail($sformatf("%0d metadata ACTs where one RCT read per rank was expected",
                     stat_acts[SRC_META] - prior));
    end
  end
  if (multi) begin
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      ecc_model_careful(r, ecc_entry(banks[r], rows[r]), 1, 0);
    end
  end
  wait_cycles(200);
  for (int unsigned r = 0; r < NUM_RANKS; r++) hammer_row(banks[r], second[r], knobs.t_g + 2);
  wait_host_empty(400_000);
endtask

task automatic ecc_phase(input int unsigned ram_class, input bit multi, input int unsigned phase,
                         output int unsigned banks[NUM_RANKS],
                         output int unsigned rows[NUM_RANKS]);
  case (ram_class)
    ECC_CLASS_GCT: ecc_phase_gct(multi, phase, banks, rows);
    ECC_CLASS_SEEN: ecc_phase_seen(multi, phase, banks, rows);
    default: ecc_phase_table(multi, phase, banks, rows);
  endcase
endtask

// Single-bit errors in each SECDED array, one class at a time: each is
// corrected and counted once per rank, and the block behaves as without it,
// so the model with no error must match every mitigation and the directed
// traffic, which stays below t_h, must cause none
task automatic test_ecc_corrected();
  int unsigned classes[$] = '{ECC_CLASS_GCT, ECC_CLASS_SEEN, ECC_CLASS_TABLE};
  ecc_stats_t prior;
  ecc_stats_t after;
  watchdog_limit = 3_000_000;
  ecc_start(64);
  foreach (classes[i]) begin
    int unsigned banks[NUM_RANKS];
    int unsigned rows[NUM_RANKS];
    longint unsigned since;
    longint unsigned keys[$];
    ecc_quiesce(24);
    ecc_read_stats(prior);
    since = cycle;
    ecc_phase(classes[i], 1'b0, i, banks, rows);
    ecc_quiesce(0);
    ecc_read_stats(after);
    $display("%s: %s: %0d corrected, %0d local losses, %0d fail-safe entries", TEST,
             ecc_class_name(classes[i]), after.corrected - prior.corrected,
             after.loss_local - prior.loss_local, after.failsafe - prior.failsafe);
    if (after.corrected - prior.corrected != NUM_RANKS) begin
      fail($sformatf("%s: STAT_RAM_CORRECTED rose by %0d, expected %0d (one word per rank)",
                     ecc_class_name(classes[i]), after.corrected - prior.corrected, NUM_RANKS));
    end
    if (after.failsafe != prior.failsafe || after.loss_local != prior.loss_local) begin
      fail($sformatf("%s: a corrected error caused %0d fail-safe entries and %0d local losses",
                     ecc_class_name(classes[i]), after.failsafe - prior.failsafe,
                     after.loss_local - prior.loss_local));
    end
    ecc_mitigated_since(since, keys);
    if (keys.size() != 0) begin
      fail($sformatf("%s: %0d rows mitigated after a corrected error, first bank %0d row %0d",
                     ecc_class_name(classes[i]), keys.size(), keys[0] / ROWS_PER_BANK,
                     keys[0] % ROWS_PER_BANK));
    end
  end

  // The cache's ways take the injection at their next fills, under hot traffic
  // that reaches t_h, so the model's mitigations are the reference here
  ecc_quiesce(40);
  ecc_read_stats(prior);
  add_hot_groups(4, 20);
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 60;
  ecc_inject(ECC_CLASS_RCC, 1'b0, $urandom);
  wait_cycles(100_000);
  ecc_quiesce(0);
  ecc_read_stats(after);
  $display("%s: row-count cache: %0d corrected, %0d local losses, %0d fail-safe entries", TEST,
           after.corrected - prior.corrected, after.loss_local - prior.loss_local,
           after.failsafe - prior.failsafe);
  if (after.corrected == prior.corrected) fail("no single-bit error in the cache was corrected");
  if (after.corrected - prior.corrected > NUM_RANKS * RCC_WAYS) begin
    fail($sformatf("STAT_RAM_CORRECTED rose by %0d for one word in each of %0d ways: a corrected word was not written back",
                   after.corrected - prior.corrected, NUM_RANKS * RCC_WAYS));
  end
  if (after.failsafe != prior.failsafe || after.loss_local != prior.loss_local) begin
    fail("a corrected error in the row-count cache caused a loss");
  end
  if (rhm_model_counter(CNT_UNEXPECTED) != 0) fail("a mitigation that the model without errors does not owe");
endtask

// Double-bit errors in a group counter, a seen word and a table counter:
// each puts only the rows its word covers in the careful case (t_h - 1),
// counts one local loss per rank and no fail-safe entry. The model's careful
// rows must each be mitigated once their next ACT brings them to t_h.
task automatic test_ecc_local_loss();
  int unsigned classes[$] = '{ECC_CLASS_GCT, ECC_CLASS_TABLE, ECC_CLASS_SEEN};
  ecc_stats_t prior;
  ecc_stats_t after;

  // An epoch long enough for the chain through a bank's groups
  watchdog_limit = 6_000_000;
  ecc_start(768);
  foreach (classes[i]) begin
    int unsigned banks[NUM_RANKS];
    int unsigned rows[NUM_RANKS];
    longint unsigned since;
    longint unsigned keys[$];
    int unsigned covered_rows[NUM_RANKS];
    int unsigned outside;
    ecc_quiesce(classes[i] == ECC_CLASS_SEEN ? 700 : 40);
    ecc_read_stats(prior);
    since = cycle;
    ecc_phase(classes[i], 1'b1, i, banks, rows);
    ecc_quiesce(0);
    ecc_read_stats(after);
    $display("%s: %s: %0d corrected, %0d local losses, %0d fail-safe entries, %0d cycles", TEST,
             ecc_class_name(classes[i]), after.corrected - prior.corrected,
             after.loss_local - prior.loss_local, after.failsafe - prior.failsafe,
             cycle - since);
    if (after.failsafe != prior.failsafe) begin
      fail($sformatf("%s: a loss of known rows entered the global fail-safe (%0d entries)",
                     ecc_class_name(classes[i]), after.failsafe - prior.failsafe));
    end
    if (after.loss_local - prior.loss_local != NUM_RANKS) begin
      fail($sformatf("%s: STAT_LOSS_LOCAL rose by %0d, expected %0d (one word per rank)",
                     ecc_class_name(classes[i]), after.loss_local - prior.loss_local,
                     NUM_RANKS));
    end

    // Every mitigation since the injection is of a row the lost word covers,
    // except the RCT rows, which the chains' metadata ACTs bring to t_h on
    // their own count
    ecc_mitigated_since(since, keys);
    outside = 0;
    for (int unsigned r = 0; r < NUM_RANKS; r++) covered_rows[r] = 0;
    foreach (keys[k]) begin
      int unsigned bank;
      int unsigned row;
      bit covered;
      bank = int'(keys[k] / ROWS_PER_BANK);
      row = int'(keys[k] % ROWS_PER_BANK);
      covered = 1'b0;
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        if (bank == banks[r]) begin
          case (classes[i])
            ECC_CLASS_SEEN:
            covered = ecc_entry(bank, row) / SEEN_WORD_BITS ==
                ecc_entry(banks[r], rows[r]) / SEEN_WORD_BITS;
            default: covered = ecc_entry(bank, row) == ecc_entry(banks[r], rows[r]);
          endcase
          covered_rows[r] += covered;
        end
      end
      if (!covered && row >= table_base + RCT_ROW_OFFSET &&
          row < table_base + RCT_ROW_OFFSET + RCT_DRAM_ROWS) begin
        continue;
      end
      if (!covered) begin
        if (outside == 0) begin
          fail($sformatf("%s: bank %0d row %0d mitigated, outside the lost word",
                         ecc_class_name(classes[i]), bank, row));
        end
        outside++;
      end
    end
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      $display("%s: %s: %0d rows mitigated in bank %0d", TEST, ecc_class_name(classes[i]),
               covered_rows[r], banks[r]);
      if (covered_rows[r] == 0) begin
        fail($sformatf("%s: no row of bank %0d row %0d's lost word was mitigated",
                       ecc_class_name(classes[i]), banks[r], rows[r]));
      end
    end
    if (outside > 1) fail($sformatf("%0d rows mitigated outside the lost word", outside));
  end
  if (rhm_model_counter(CNT_UNEXPECTED) != 0) fail("a mitigation that the model does not owe");
endtask

// Single- and then double-bit errors in every SECDED class under hot and
// uniform traffic. The single-bit part runs against the model without
// errors. A double-bit error hits whichever word its wrapper writes next, so
// the model cannot place it, and from then on it tolerates mitigations it
// does not owe; the oracle still decides.
task automatic test_ecc_traffic();
  int unsigned classes[$] = '{ECC_CLASS_GCT, ECC_CLASS_TABLE, ECC_CLASS_RCC, ECC_CLASS_SEEN};
  ecc_stats_t prior;
  ecc_stats_t after;
  ecc_stats_t start;
  knobs.refs_per_epoch = 32;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 70;
  watchdog_limit = 6_000_000;
  add_hot_groups(5, 11);
  start_env(1'b1);
  fork
    begin
      // Uniform traffic beside the hot groups
      while (knobs.traffic != TRAFFIC_NONE) begin
        wait_cycles(7);
        if (host_q.size() < 4) begin
          host_q.push_back(make_req($urandom % NUM_BANKS, $urandom % host_row_limit(),
                                    $urandom % knobs.col_limit, chance(30)));
        end
      end
    end
  join_none
  wait_boundaries(1, 400_000);
  ecc_read_stats(start);
  foreach (classes[i]) begin
    longint unsigned end_cycle;
    ecc_read_stats(prior);
    ecc_inject(classes[i], 1'b0, $urandom);
    end_cycle = cycle + 60_000;
    after = prior;
    while (after.corrected == prior.corrected && cycle < end_cycle) begin
      wait_cycles(1000);
      ecc_read_stats(after);
    end
    if (after.corrected == prior.corrected) begin
      fail($sformatf("%s: no single-bit error corrected within 60000 cycles",
                     ecc_class_name(classes[i])));
    end
  end
  wait_cycles(20_000);
  ecc_read_stats(after);
  if (after.failsafe != start.failsafe || after.loss_local != start.loss_local) begin
    fail($sformatf("single-bit errors caused %0d fail-safe entries and %0d local losses",
                   after.failsafe - start.failsafe, after.loss_local - start.loss_local));
  end
  if (rhm_model_counter(CNT_UNEXPECTED) != 0) begin
    fail("a mitigation after single-bit errors that the model without errors does not owe");
  end

  // A global fail-safe entry would leave the next words unseen, and errors in
  // unseen words are ignored, so the cache, whose loss scope is the widest,
  // comes last
  rhm_model_set_lenient(1);
  classes = '{ECC_CLASS_GCT, ECC_CLASS_TABLE, ECC_CLASS_SEEN, ECC_CLASS_RCC};
  foreach (classes[i]) begin
    longint unsigned end_cycle;
    ecc_read_stats(prior);
    ecc_inject(classes[i], 1'b1, $urandom);
    end_cycle = cycle + 100_000;
    after = prior;
    while (after.loss_local == prior.loss_local && after.failsafe == prior.failsafe &&
           cycle < end_cycle) begin
      wait_cycles(1000);
      ecc_read_stats(after);
    end
    $display("%s: %s: %0d local losses, %0d fail-safe entries", TEST, ecc_class_name(classes[i]),
             after.loss_local - prior.loss_local, after.failsafe - prior.failsafe);
    if (after.loss_local == prior.loss_local && after.failsafe == prior.failsafe) begin
      fail($sformatf("%s: no double-bit error reported within 100000 cycles",
                     ecc_class_name(classes[i])));
    end
  end

  // A lost seen word, or a fail-safe entry, starts a chain of victim refreshes
  // that throttles its banks for a long time, so traffic stops and the chains
  // are waited out before the end-of-test checks
  knobs.traffic = TRAFFIC_NONE;
  begin
    longint unsigned quiet_since;
    longint unsigned injected;
    quiet_since = cycle;
    injected = stat_acts[SRC_INJECT];
    while (cycle - quiet_since < 20_000 && cycle < watchdog_limit - 500_000) begin
      wait_cycles(100);
      if (stat_acts[SRC_INJECT] != injected) begin
        injected = stat_acts[SRC_INJECT];
        quiet_since = cycle;
      end
    end
  end
  wait_boundaries(1, 600_000);
  $display("%s: %0d mitigations tolerated after the double-bit errors", TEST,
           rhm_model_tolerated());
endtask

// The victim-refresh chains after the reset fail-safe, without the cold-boot
// exit. In fail-safe mode the first metadata ACT to an unseen group is a seed
// as well, so on the build with the quarantine the cold start's pointer
// writes start a chain in every bank. The chain holds its bank until the
// first boundary, so the one demand ACT to bank 1 comes in the second epoch,
// to an unseen group, and starts a chain there that runs until fail-safe
// mode ends at the second boundary. A bank that no demand or metadata ACT has
// reached is idle and must keep act_allow high and see no mitigation. Once
// every chain is over, a late write of the cold-boot register must change
// nothing, and uniform demand to the other banks must run unthrottled.
task automatic test_ecc_chain();
  longint unsigned release_cycle;
  longint unsigned last_low;
  longint unsigned chain_end;
  longint unsigned quiet_since;
  longint unsigned idle_low;
  longint unsigned watched;
  longint unsigned acts_at_release[NUM_BANKS][3];
  longint unsigned bank_low[NUM_BANKS];
  longint unsigned bank_end[NUM_BANKS];
  int unsigned bank_rows[NUM_BANKS];
  bit seeded[NUM_BANKS];
  longint unsigned keys[$];
  int unsigned chain_bank;
  int unsigned rows_mitigated;
  int unsigned seeded_banks;
  longint unsigned injected;
  longint unsigned chain_limit;
  bit chain_running;

  // Fail-safe mode ends at the second boundary, and the chains with it. A
  // bank's chain takes about 200 cycles a row, so two short epochs stop the
  // chains after about 1,300 rows of each bank. A chain across a whole bank
  // of the reduced size takes 1.6 million cycles, which the second simulator
  // cannot run with every bank chaining inside the test's time limit.
  knobs.refs_per_epoch = 64;
  knobs.n_pro = 255;
  knobs.traffic = TRAFFIC_NONE;
  knobs.col_limit = 8;
  watchdog_limit = 5_000_000;
  if (knobs.device_radius < knobs.blast) knobs.device_radius = knobs.blast;
  power_up_models();
  u_sched.start();
  reset_block(8);
  release_cycle = cycle;
  acts_at_release = stat_bank_acts;
  check_build_features();
  program_block(1'b0);
  u_host.enabled = 1'b1;
  if (rhm_model_failsafe_active() == 0) fail("the model left reset out of fail-safe mode");

  chain_bank = 1;
  host_q.push_back(make_req(chain_bank, 4000, 0, 1'b0));

  // Watch act_allow until injected ACTs have stopped for 20000 cycles
  chain_limit = release_cycle + longint'(2 * knobs.refs_per_epoch + 40) * knobs.timing.refi;
  last_low = cycle;
  chain_end = cycle;
  quiet_since = cycle;
  idle_low = 0;
  watched = 0;
  bank_low = '{default: 0};
  bank_end = '{default: 0};
  chain_running = 1'b1;
  while (chain_running) begin
    longint unsigned inj_before[NUM_BANKS];
    bit idle_bank_low;
    foreach (inj_before[b]) inj_before[b] = stat_bank_acts[b][SRC_INJECT];
    @(posedge clk);
    if (act_allow != '1) last_low = cycle;
    watched++;
    idle_bank_low = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      seeded[b] = stat_bank_acts[b][SRC_DEMAND] + stat_bank_acts[b][SRC_META] >
          acts_at_release[b][SRC_DEMAND] + acts_at_release[b][SRC_META];
      bank_low[b] += !act_allow[b];
      if (!seeded[b] && !act_allow[b]) idle_bank_low = 1'b1;
      if (stat_bank_acts[b][SRC_INJECT] != inj_before[b]) begin
        bank_end[b] = cycle;
        chain_end = cycle;
        quiet_since = cycle;
      end
    end
    idle_low += idle_bank_low;
    if ((cycle - release_cycle) % 250_000 == 0) begin
      $display("%s: cycle %0d: %0d injected ACTs, %0d mitigations", TEST, cycle,
               stat_acts[SRC_INJECT], stat_mitigations);
    end
    chain_running = cycle - quiet_since < 20_000 && cycle < chain_limit;
  end
  if (cycle - quiet_since < 20_000) begin
    fail($sformatf("injected ACTs still ran %0d cycles after reset, past the second boundary",
                   cycle - release_cycle));
  end

  // Rows, injected ACTs and held cycles of each bank
  ecc_mitigated_since(release_cycle, keys);
  rows_mitigated = keys.size();
  bank_rows = '{default: 0};
  foreach (keys[k]) bank_rows[keys[k]/ROWS_PER_BANK]++;
  seeded_banks = 0;
  injected = 0;
  for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    seeded_banks += seeded[b];
    injected += stat_bank_acts[b][SRC_INJECT] - acts_at_release[b][SRC_INJECT];
    $display("%s: bank %0d: %s, %0d rows mitigated, %0d injected ACTs, last injected ACT %0d cycles after reset, act_allow low on %0d of %0d cycles",
             TEST, b, seeded[b] ? "seeded" : "idle", bank_rows[b],
             stat_bank_acts[b][SRC_INJECT] - acts_at_release[b][SRC_INJECT],
             (bank_end[b] != 0) ? bank_end[b] - release_cycle : 0, bank_low[b], watched);
  end
  $display("%s: chains from reset in %0d banks: %0d rows mitigated, %0d injected ACTs (%.2f a row), last injected ACT %0d cycles after reset, demand unthrottled on every bank from %0d cycles after reset",
           TEST, seeded_banks, rows_mitigated,
           injected, real'(injected) / real'((rows_mitigated != 0) ? rows_mitigated : 1),
           chain_end - release_cycle, last_low + 1 - release_cycle);
  $display("%s: the chain of bank %0d took %.1f cycles a row, and act_allow was low on an idle bank on %0d of %0d cycles",
           TEST, chain_bank,
           real'(bank_end[chain_bank] - release_cycle) /
               real'((bank_rows[chain_bank] != 0) ? bank_rows[chain_bank] : 1),
           idle_low, watched);

  if (bank_rows[chain_bank] < 2) fail("scenario not reached: no chain followed the first ACT in fail-safe");
  if (u_device.jobs_open() != 0 || rhm_model_counter(CNT_OUTSTANDING) != 0) begin
    report_stall();
    fail($sformatf("the chains stopped with %0d refresh jobs open and %0d rows due",
                   u_device.jobs_open(), rhm_model_counter(CNT_OUTSTANDING)));
  end
  foreach (keys[k]) begin
    if (!seeded[keys[k]/ROWS_PER_BANK]) begin
      fail($sformatf("bank %0d row %0d mitigated, in a bank that no demand or metadata ACT reached",
                     keys[k] / ROWS_PER_BANK, keys[k] % ROWS_PER_BANK));
      break;
    end
  end
  if (real'(idle_low) / real'(watched) >= 0.01) begin
    fail($sformatf("act_allow low on an idle bank on %0d of %0d cycles during the chains",
                   idle_low, watched));
  end

  // Demand to the banks other than the chain's, with fail-safe mode over.
  // COLD_BOOT stays unwritten, because rows have been activated since reset.
  wait_failsafe_end();
  measure_begin();
  fork
    begin
      longint unsigned stop_cycle;
      stop_cycle = cycle + 100_000;
      while (cycle < stop_cycle) begin
        int unsigned bank;
        bank = $urandom % NUM_BANKS;
        if (bank == chain_bank) bank = (bank + 1) % NUM_BANKS;
        if (host_q.size() < 8) begin
          host_q.push_back(make_req(bank, $urandom % host_row_limit(), $urandom % knobs.col_limit,
                                    chance(30)));
        end
        wait_cycles(3);
      end
    end
  join
  measure_end(1.0);
endtask

task automatic run_ecc_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "top_ecc_corrected": test_ecc_corrected();
    "top_ecc_local_loss": test_ecc_local_loss();
    "top_ecc_traffic": test_ecc_traffic();
    "top_ecc_chain": test_ecc_chain();
    default: found = 1'b0;
  endcase
endtask
