// rhm_gct against a transaction model of the tracker specification
//
// TB_TEST picks the traffic mix, +seed=N the random stream. The model counts
// every ACT with the epoch and thresholds of the cycle two after it is seen,
// in fail-safe mode if the level was high in either of those two cycles, and
// predicts the RCC stream per rank, the count events per row, unres_o, the
// credit counts and the report pulses. Errors are injected into the arrays
// through ram_inject_i and followed as marks on the entries and seen words.

`define TB_STRING(text) `"text`"
`ifndef TB_TEST
`define TB_TEST cold_count
`endif

module tb_rhm_gct;

  import rhm_cfg_pkg::*;
  import rhm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned GROUPS_PER_BANK_TB = ROWS_PER_BANK / GROUP_ROWS;

  logic clk = 1'b0;
  logic rst_ni;
  logic obs_valid;
  obs_t obs;
  epoch_info_t epoch_info;
  thr_t thr;
  static_cfg_t cfg;
  logic [NUM_RANKS-1:0] rcc_valid;
  logic [NUM_RANKS-1:0] rcc_ready;
  rcc_op_t [NUM_RANKS-1:0] rcc_op;
  logic [NUM_RANKS-1:0] cnt_valid;
  logic [NUM_RANKS-1:0] cnt_ready;
  cnt_evt_t [NUM_RANKS-1:0] cnt;
  logic dec_valid;
  logic dec_ready;
  dec_t dec;
  evt_cnt_t [NUM_RANKS-1:0] fifo_meta;
  evt_cnt_t [NUM_RANKS-1:0] fifo_inj;
  evt_cnt_t [NUM_RANKS-1:0] fifo_inj_exact;
  logic [NUM_RANKS-1:0] fifo_hold;
  unres_t [NUM_BANKS-1:0] unres;
  ram_inject_t ram_inject;
  loss_vec_t loss;
  err_vec_t err;
  stat_vec_t stat;

  always #5 clk = ~clk;

  rhm_gct dut (
      .clk_i       (clk),
      .rst_ni      (rst_ni),
      .obs_valid_i (obs_valid),
      .obs_i       (obs),
      .epoch_i     (epoch_info),
      .thr_i       (thr),
      .cfg_i       (cfg),
      .rcc_valid_o (rcc_valid),
      .rcc_ready_i (rcc_ready),
      .rcc_op_o    (rcc_op),
      .cnt_valid_o (cnt_valid),
      .cnt_ready_i (cnt_ready),
      .cnt_o       (cnt),
      .dec_valid_i (dec_valid),
      .dec_ready_o (dec_ready),
      .dec_i       (dec),
      .fifo_meta_o (fifo_meta),
      .fifo_inj_o  (fifo_inj),
      .fifo_inj_exact_o(fifo_inj_exact),
      .fifo_hold_o (fifo_hold),
      .unres_o     (unres),
      .ram_inject_i(ram_inject),
      .loss_o      (loss),
      .err_o       (err),
      .stat_o      (stat)
  );

  // Reference model

  typedef struct {
    int unsigned count;
    bit hot;
    int epoch;
  } entry_t;

  typedef struct {
    rcc_op_e op;
    int unsigned bank;
    int unsigned row;
    int unsigned init_value;
    bit epoch_bit;
    bit resolves;
    src_e src;
  } rcc_exp_t;

  typedef struct {
    int unsigned count;
    int unsigned epoch;
    bit is_act;
    src_e src;
    job_mask_t ack;
    bit ack_only;
  } cnt_exp_t;

  typedef struct {
    bit valid;
    int unsigned rank;
    int unsigned bank;
    int unsigned row;
    src_e src;
    bit failsafe;
  } act_rec_t;

  // Entries keyed by "rank:kind:bank:index"
  entry_t m_entry[string];
  bit m_seen[string];
  bit m_bad[string];
  bit m_single[string];
  // Seen words keyed by "rank:word": valid, an uncorrectable or corrected
  // error stored, and the epoch of a local loss that made the word careful
  bit m_word_valid[string];
  bit m_word_bad[string];
  bit m_word_single[string];
  int unsigned m_word_careful[string];
  rcc_exp_t m_rcc[NUM_RANKS][$];
  cnt_exp_t m_cnt[string][$];
  int m_unres[NUM_BANKS];
  int m_meta[NUM_RANKS];
  int m_inj[NUM_RANKS];
  int m_inj_exact[NUM_RANKS];
  act_rec_t act_hist[3];
  int unsigned cold_due[$];
  int unsigned cold_due_bank[$];
  src_e cold_due_src[$];
  dec_t dec_delay[$];
  int unsigned dec_delay_cycle[$];
  int unsigned stat_act_due[$];
  int unsigned loss_due[$];
  int unsigned loss_flush[$];
  int unsigned stat_hot_due[$];

  int unsigned exp_parity;
  int unsigned exp_corrected;
  int unsigned exp_loss_local;
  int unsigned exp_hot_groups;
  int unsigned exp_acts;
  int unsigned got_parity;
  int unsigned got_corrected;
  int unsigned got_loss_local;
  int unsigned got_hot_groups;
  int unsigned got_acts;
  int unsigned got_overflow;
  int unsigned got_loss;

  // Statistics
  int unsigned cycles;
  int unsigned errors;
  int unsigned n_inc;
  int unsigned n_init;
  int unsigned n_init_inc;
  int unsigned n_table;
  int unsigned n_dec;
  int unsigned n_dec_events;
  int unsigned n_hold_cycles;
  int unsigned n_stale_hits;
  int unsigned n_resets;
  int unsigned n_first_cycle_acts;
  int unsigned n_flips;
  int unsigned n_fs_entries;
  int unsigned n_own_losses;
  int unsigned n_late_kept;
  int unsigned n_injections;
  int unsigned n_local_careful;
  int unsigned n_careful_ended;
  int unsigned n_acts_both;
  int unsigned max_rcc_depth;

  function automatic bit is_table(int unsigned row);
    return row >= cfg.table_base && row < cfg.table_base + TABLE_ROWS;
  endfunction

  // Table neighbors under the identity swizzle, in the design's order: the
  // rows below the table, then those above it that lie inside the bank
  function automatic int neighbor_of(int unsigned row);
    for (int unsigned side = 0; side < BLAST_MAX; side++) begin
      if (cfg.table_base >= side + 1 && row == cfg.table_base - side - 1) return side;
      if (cfg.table_base + TABLE_ROWS + side < ROWS_PER_BANK &&
          row == cfg.table_base + TABLE_ROWS + side)
        return BLAST_MAX + side;
    end
    return -1;
  endfunction

  function automatic bit is_exact(int unsigned row);
    return is_table(row) || neighbor_of(row) >= 0;
  endfunction

  function automatic string entry_key(int unsigned rank, int unsigned bank, int unsigned row);
    if (is_table(row)) return $sformatf("%0d:t:%0d:%0d", rank, bank, row - cfg.table_base);
    if (is_exact(row)) return $sformatf("%0d:n:%0d:%0d", rank, bank, neighbor_of(row));
    return $sformatf("%0d:g:%0d:%0d", rank, bank, row / GROUP_ROWS);
  endfunction

  // Seen bits are packed 64 to a word over the entry space: the groups of
  // every bank, then the table rows of every bank
  function automatic string word_key(string key);
    int unsigned rank;
    int unsigned bank;
    int unsigned index;
    byte kind;
    int unsigned entry;
    void'($sscanf(key, "%d:%c:%d:%d", rank, kind, bank, index));
    if (kind == "t") entry = BANKS_PER_RANK * GROUPS_PER_BANK_TB + bank * TABLE_ROWS + index;
    else if (kind == "n")
      entry = BANKS_PER_RANK * (GROUPS_PER_BANK_TB + TABLE_ROWS) + bank * NEIGHBOR_ROWS + index;
    else entry = bank * GROUPS_PER_BANK_TB + index;
    return $sformatf("%0d:%0d", rank, entry / 64);
  endfunction

  // A careful word covers its entries that are not seen until the second
  // boundary after its loss
  function automatic bit word_careful(string word);
    return m_word_careful.exists(word) && (epoch_info.epoch - m_word_careful[word] < 2);
  endfunction

  function automatic void drop_seen_state();
    m_seen.delete();
    m_word_valid.delete();
    m_word_careful.delete();
  endfunction

  function automatic string row_key(int unsigned rank, int unsigned bank, int unsigned row);
    return $sformatf("%0d:%0d:%0d", rank, bank, row);
  endfunction

  function automatic int unsigned global_bank(int unsigned rank, int unsigned bank);
    return rank * BANKS_PER_RANK + bank;
  endfunction

  function automatic void model_reset();
    m_entry.delete();
    drop_seen_state();
    m_bad.delete();
    m_single.delete();
    m_word_bad.delete();
    m_word_single.delete();
    m_cnt.delete();
    foreach (m_rcc[rank]) m_rcc[rank].delete();
    foreach (m_unres[bank]) m_unres[bank] = 0;
    foreach (m_meta[rank]) begin
      m_meta[rank] = 0;
      m_inj[rank]  = 0;
      m_inj_exact[rank] = 0;
    end
    foreach (act_hist[i]) act_hist[i].valid = 1'b0;
    cold_due.delete();
    cold_due_bank.delete();
    cold_due_src.delete();
    stat_act_due.delete();
    stat_hot_due.delete();
    loss_due.delete();
    loss_flush.delete();
    dec_delay.delete();
    dec_delay_cycle.delete();
  endfunction

  // One ACT, counted with the state of the current cycle
  function automatic void model_act(act_rec_t act);
    string key;
    string word;
    bit word_err;
    bit seen;
    bit bad;
    bit careful;
    bit trusted;
    int unsigned count;
    bit hot;
    int unsigned near_due;
    int unsigned epoch;
    entry_t entry;
    rcc_exp_t op;

    epoch = epoch_info.epoch;
    key = entry_key(act.rank, act.bank, act.row);
    word = word_key(key);
    word_err = m_word_valid.exists(word) && m_word_bad.exists(word);
    seen = m_seen.exists(key);
    bad = (seen && m_bad.exists(key)) || word_err;
    careful = bad || ((act.failsafe || epoch_info.failsafe || word_careful(word)) && !seen);
    if (bad) exp_loss_local++;
    if (!seen && !bad && !(act.failsafe || epoch_info.failsafe)) begin
      if (word_careful(word)) n_local_careful++;
      else if (m_word_careful.exists(word)) n_careful_ended++;
    end
    if (m_word_valid.exists(word) && m_word_single.exists(word)) exp_corrected++;
    else if (seen && !word_err && m_single.exists(key)) exp_corrected++;
    trusted = seen && !bad && m_entry.exists(key) && (m_entry[key].epoch == int'(epoch));
    if (seen && !bad && m_entry.exists(key) && !trusted) n_stale_hits++;
    count = trusted ? m_entry[key].count : 0;
    hot = trusted && m_entry[key].hot;
    near_due = (thr.t_h == 0) ? 0 : thr.t_h - 1;
    if (bad) exp_parity++;

    entry.epoch = epoch;
    entry.hot = 1'b0;
    op.bank = act.bank;
    op.row = act.row;
    op.epoch_bit = epoch[0];
    op.src = act.src;
    op.init_value = 0;

    if (is_exact(act.row)) begin
      cnt_exp_t event_exp;
      count = careful ? near_due + 1 : count + 1;
      if (count > COUNT_MAX) count = COUNT_MAX;
      entry.count = count;
      event_exp.count = count;
      event_exp.epoch = epoch;
      event_exp.is_act = 1'b1;
      event_exp.src = act.src;
      event_exp.ack = '0;
      event_exp.ack_only = 1'b0;
      m_cnt[row_key(act.rank, act.bank, act.row)].push_back(event_exp);
      n_table++;
    end else if (careful) begin
      entry.hot = 1'b1;
      entry.count = thr.t_g;
      op.op = RCC_INIT;
      op.init_value = near_due;
      op.resolves = 1'b0;
      m_rcc[act.rank].push_back(op);
      op.op = RCC_INC;
      op.init_value = 0;
      op.resolves = 1'b1;
      m_rcc[act.rank].push_back(op);
      exp_hot_groups++;
      stat_hot_due.push_back(cycles + 2);
      n_init_inc++;
    end else if (hot) begin
      entry.hot = 1'b1;
      entry.count = count;
      op.op = RCC_INC;
      op.resolves = 1'b1;
      m_rcc[act.rank].push_back(op);
      n_inc++;
    end else if (count + 1 >= thr.t_g) begin
      entry.hot = 1'b1;
      entry.count = thr.t_g;
      op.op = RCC_INIT;
      op.init_value = thr.t_g;
      op.resolves = 1'b1;
      m_rcc[act.rank].push_back(op);
      exp_hot_groups++;
      stat_hot_due.push_back(cycles + 2);
      n_init++;
    end else begin
      entry.count = count + 1;
      // Counted in a cold group: resolved three cycles after obs_i
      cold_due.push_back(cycles + 1);
      cold_due_bank.push_back(global_bank(act.rank, act.bank));
      cold_due_src.push_back(act.src);
    end
    // An uncorrectable seen word comes back with only this entry seen, and
    // careful for the others
    if (word_err) begin
      foreach (m_seen[other]) if (word_key(other) == word) m_seen.delete(other);
      m_word_careful[word] = epoch;
    end
    m_entry[key] = entry;
    m_seen[key] = 1'b1;
    m_word_valid[word] = 1'b1;
    if (m_bad.exists(key)) m_bad.delete(key);
    if (m_single.exists(key)) m_single.delete(key);
    if (m_word_bad.exists(word)) m_word_bad.delete(word);
    if (m_word_single.exists(word)) m_word_single.delete(word);
  endfunction

  // Every decrement is acknowledged by one event: the new count when it
  // changes the entry, otherwise an acknowledgement alone
  function automatic void model_dec(dec_t request);
    string key;
    int unsigned rank;
    int unsigned bank;
    int unsigned count;
    int unsigned next;
    bank_addr_t addr;
    cnt_exp_t event_exp;
    addr = bank_addr_t'(request.bank);
    rank = (NUM_RANKS == 1) ? 0 : addr.rank;
    bank = request.bank % BANKS_PER_RANK;
    key  = entry_key(rank, bank, request.row);
    n_dec++;
    event_exp.count = 0;
    event_exp.epoch = request.epoch;
    event_exp.is_act = 1'b0;
    event_exp.src = SRC_DEMAND;
    event_exp.ack = job_mask_t'(1) << request.id;
    event_exp.ack_only = 1'b1;
    if (m_seen.exists(key) && m_bad.exists(key)) exp_parity++;
    if (m_seen.exists(key) && !m_bad.exists(key) && m_entry.exists(key) &&
        m_entry[key].epoch == int'(epoch_info.epoch) && request.epoch == epoch_info.epoch) begin
      count = m_entry[key].count;
      next  = (count > request.amount) ? count - request.amount : 0;
      if (next != count) begin
        m_entry[key].count = next;
        event_exp.count = next;
        event_exp.ack_only = 1'b0;
        n_dec_events++;
      end
    end
    m_cnt[row_key(rank, bank, request.row)].push_back(event_exp);
  endfunction

  task automatic check(string what, longint got, longint expected);
    if (got !== expected) begin
      errors++;
      if (errors < 30) begin
        $display("ERROR cycle %0d: %s is %0d, expected %0d", cycles, what, got, expected);
      end
    end
  endtask

  // Stimulus state

  // Knobs
  int unsigned act_pct;
  int unsigned table_pct;
  int unsigned hot_groups;
  int unsigned rows_per_group;
  int unsigned rcc_ready_pct;
  int unsigned cnt_ready_pct;
  int unsigned stall_ppm;
  int unsigned stall_len;
  int unsigned dec_pct;
  int unsigned meta_pct;
  int unsigned inj_pct;
  bit single_rank;
  bit force_act;
  bit rst_prev;
  bit dec_taken;
  bit full_rate;

  // Scheduler view
  int last_act[NUM_RANKS];
  bit hold_hist[NUM_RANKS][5];
  int unsigned rcc_stall[NUM_RANKS];
  int unsigned cnt_stall[NUM_RANKS];

  // Own ACT sources: outstanding metadata requests and injections
  int meta_wait[NUM_RANKS][$];
  int meta_rsp_due[NUM_RANKS][$];
  int inj_wait[NUM_RANKS];
  int inj_show[NUM_RANKS];

  // Decrements: rows kept quiet while one is in flight
  int unsigned quiet_until[string];
  cnt_exp_t recent_table_evt[$];
  string recent_table_key[$];
  bit dec_busy;
  int dec_done_cycle;
  int last_change;

  function automatic bit demand_allowed(int unsigned rank);
    // The latest a demand ACT may be seen: act_allow falls the cycle after
    // fifo_hold rises, the scheduler may issue L_ALLOW cycles after that, and
    // the top-level flop adds one. This drives for the next cycle, so a hold
    // that rose in any of the last five cycles still lets it through.
    for (int i = 0; i < 5; i++) if (!hold_hist[rank][i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned pick_row(bit table_row, bit neighbors = 1'b1);
    int unsigned group;
    if (table_row && neighbors && $urandom_range(9) == 0) return cfg.table_base - 1 - $urandom_range(BLAST_MAX - 1);
    if (table_row) return cfg.table_base + $urandom_range(rows_per_group - 1);
    group = $urandom_range(hot_groups - 1);
    return group * GROUP_ROWS + $urandom_range(rows_per_group - 1);
  endfunction

  task automatic drive_idle();
    obs_valid  <= 1'b0;
    dec_valid  <= 1'b0;
    ram_inject <= '0;
  endtask

  // One cycle of traffic, driven just after the clock edge
  task automatic drive_cycle(bit acts_ok);
    obs_t cmd;
    int unsigned rank;
    bit go;
    src_e src;

    obs_valid <= 1'b0;
    cmd = '0;
    go  = 1'b0;
    src = SRC_DEMAND;

    // Pick a rank that may take an ACT this cycle
    if (full_rate) rank = cycles % NUM_RANKS;
    else if (single_rank) rank = 0;
    else rank = $urandom_range(NUM_RANKS - 1);

    if (acts_ok && (cycles - last_act[rank] >= 2)) begin
      if (meta_wait[rank].size() > 0 && meta_wait[rank][0] <= int'(cycles)) begin
        void'(meta_wait[rank].pop_front());
        meta_rsp_due[rank].push_back(cycles + 4 + $urandom_range(6));
        src = SRC_META;
        go  = 1'b1;
      end else if (inj_show[rank] > 0 && $urandom_range(1) == 0) begin
        inj_show[rank]--;
        src = SRC_INJECT;
        go  = 1'b1;
      end else if (force_act || (demand_allowed(
              rank
          ) && (full_rate || $urandom_range(
              99
          ) < act_pct))) begin
        force_act = 1'b0;
        go = 1'b1;
      end
    end

    if (go) begin
      string key;
      int unsigned tries;
      cmd.cmd = CMD_ACT;
      cmd.src = src;
      cmd.rank = rank_t'(rank);
      tries = 0;
      do begin
        cmd.bg = bg_t'($urandom);
        cmd.ba = ba_t'($urandom);
        cmd.row = row_t'(pick_row((src == SRC_META) || ($urandom_range(99) < table_pct)));
        key = row_key(rank, {cmd.bg, cmd.ba}, cmd.row);
        tries++;
      end while (quiet_until.exists(
          key
      ) && quiet_until[key] > cycles && tries < 50);
      if (quiet_until.exists(key) && quiet_until[key] > cycles) begin
        // Fall back to a group row, never quiet
        cmd.row = row_t'(pick_row(1'b0));
        key = row_key(rank, {cmd.bg, cmd.ba}, cmd.row);
      end
      last_act[rank] = cycles;
      obs_valid <= 1'b1;
      obs <= cmd;
    end else if ($urandom_range(9) == 0) begin
      cmd.cmd  = ($urandom_range(1) != 0) ? CMD_PRE : CMD_REFAB;
      cmd.rank = rank_t'(rank);
      cmd.row  = row_t'($urandom);
      obs_valid <= 1'b1;
      obs <= cmd;
    end

    // New metadata requests and injections, within their credits
    for (int r = 0; r < NUM_RANKS; r++) begin
      if ($urandom_range(
              99
          ) < meta_pct &&
              meta_wait[r].size() + meta_rsp_due[r].size() + fifo_meta[r] < META_CREDITS) begin
        meta_wait[r].push_back(cycles + 1 + $urandom_range(2));
      end
      if ($urandom_range(99) < inj_pct && inj_wait[r] + fifo_inj[r] < INJ_CREDITS) begin
        inj_wait[r]++;
        inj_show[r]++;
      end
    end

    // Output readiness with occasional long stalls
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (rcc_stall[r] > 0) rcc_stall[r]--;
      else if ($urandom_range(999999) < stall_ppm) rcc_stall[r] = $urandom_range(stall_len);
      if (cnt_stall[r] > 0) cnt_stall[r]--;
      else if ($urandom_range(999999) < stall_ppm) cnt_stall[r] = $urandom_range(stall_len);
      rcc_ready[r] <= (rcc_stall[r] == 0) && ($urandom_range(99) < rcc_ready_pct);
      cnt_ready[r] <= (cnt_stall[r] == 0) && ($urandom_range(99) < cnt_ready_pct);
    end

    // Decrement of a recent table count, on a row kept quiet around it
    if (dec_taken) begin
      dec_valid <= 1'b0;
      dec_taken = 1'b0;
    end else if (!dec_valid && !dec_busy && recent_table_key.size() > 0 && $urandom_range(
            99
        ) < dec_pct) begin
      int unsigned pick;
      string key;
      pick = $urandom_range(recent_table_key.size() - 1);
      key  = recent_table_key[pick];
      if (recent_table_evt[pick].epoch == epoch_info.epoch && cycles - last_change > 12) begin
        int unsigned rank_sel;
        int unsigned bank_sel;
        int unsigned row_sel;
        dec_t request;
        void'($sscanf(key, "%d:%d:%d", rank_sel, bank_sel, row_sel));
        request.bank = bank_t'(global_bank(rank_sel, bank_sel));
        request.row = row_t'(row_sel);
        request.id = job_id_t'($urandom_range(ALL_JOB_SLOTS - 1));
        request.amount = count_t'($urandom_range(1) != 0 ? recent_table_evt[pick].count :
                                  $urandom_range(recent_table_evt[pick].count));
        request.epoch = ($urandom_range(9) == 0) ? epoch_info.epoch - 1'b1 : epoch_info.epoch;
        quiet_until[key] = cycles + 1000000;
        dec_valid <= 1'b1;
        dec <= request;
        dec_busy = 1'b1;
      end
    end
  endtask

  // Scoreboard, at every clock edge

  always @(posedge clk) begin
    cycles++;
    if (!rst_ni) begin
      model_reset();
      rst_prev = 1'b0;
    end else begin
      act_rec_t counted;

      // Tallies and credits of this cycle
      foreach (m_unres[bank]) check($sformatf("unres[%0d]", bank), unres[bank], m_unres[bank]);
      for (int r = 0; r < NUM_RANKS; r++) begin
        bit this_act;
        this_act = obs_valid && obs.cmd == CMD_ACT && cfg.enable &&
            (NUM_RANKS == 1 || obs.rank == r);
        check("fifo_meta", fifo_meta[r], m_meta[r] + int'(this_act && obs.src == SRC_META));
        check("fifo_inj", fifo_inj[r], m_inj[r] + int'(this_act && obs.src == SRC_INJECT));
        check("fifo_inj_exact", fifo_inj_exact[r],
              m_inj_exact[r] + int'(this_act && obs.src == SRC_INJECT && is_exact(obs.row)));
      end
      if (!rst_prev && act_hist[0].valid == 1'b0 && obs_valid && obs.cmd == CMD_ACT) begin
        n_first_cycle_acts++;
      end

      // Outputs of this cycle
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (rcc_valid[r] && rcc_ready[r]) begin
          if (m_rcc[r].size() == 0) begin
            check($sformatf("unexpected RCC op on rank %0d", r), 1, 0);
          end else begin
            rcc_exp_t expected;
            expected = m_rcc[r].pop_front();
            check("rcc op", rcc_op[r].op, expected.op);
            check("rcc bank", rcc_op[r].bank, expected.bank);
            check("rcc row", rcc_op[r].row, expected.row);
            check("rcc epoch bit", rcc_op[r].epoch_bit, expected.epoch_bit);
            if (expected.op == RCC_INIT)
              check("rcc init value", rcc_op[r].init_value, expected.init_value);
            if (expected.resolves) begin
              m_unres[global_bank(r, expected.bank)]--;
              if (expected.src == SRC_META) m_meta[r]--;
              if (expected.src == SRC_INJECT) m_inj[r]--;
            end
          end
        end
        if (cnt_valid[r] && cnt_ready[r]) begin
          string key;
          bank_addr_t addr;
          addr = bank_addr_t'(cnt[r].bank);
          check("cnt rank", (NUM_RANKS == 1) ? 0 : addr.rank, r);
          check("cnt table_row", cnt[r].table_row, is_table(cnt[r].row));
          check("cnt exact", cnt[r].exact, 1);
          key = row_key(r, cnt[r].bank % BANKS_PER_RANK, cnt[r].row);
          if (!m_cnt.exists(key) || m_cnt[key].size() == 0) begin
            check($sformatf("unexpected count event %s", key), 1, 0);
          end else begin
            cnt_exp_t expected;
            expected = m_cnt[key].pop_front();
            check($sformatf("count of %s", key), cnt[r].count, expected.count);
            check("count epoch", cnt[r].epoch, expected.epoch);
            check("count ack", cnt[r].ack, expected.ack);
            check("count ack_only", cnt[r].ack_only, expected.ack_only);
            if (expected.is_act) begin
              m_unres[cnt[r].bank]--;
              if (expected.src == SRC_META) m_meta[r]--;
              if (expected.src == SRC_INJECT) begin
                m_inj[r]--;
                m_inj_exact[r]--;
              end
            end
            if (!expected.ack_only) begin
              recent_table_key.push_back(key);
              recent_table_evt.push_back(expected);
            end
            if (recent_table_key.size() > 16) begin
              void'(recent_table_key.pop_front());
              void'(recent_table_evt.pop_front());
            end
          end
        end
      end

      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int i = 4; i > 0; i--) hold_hist[r][i] = hold_hist[r][i-1];
        hold_hist[r][0] = fifo_hold[r];
        if (fifo_hold[r]) n_hold_cycles++;
        if (m_rcc[r].size() > max_rcc_depth) max_rcc_depth = m_rcc[r].size();
      end
      check("loss_o", loss, (loss_due.size() > 0 && loss_due[0] == cycles) ? (1 << LOSS_GCT) : 0);
      if (loss_due.size() > 0 && loss_due[0] == cycles) void'(loss_due.pop_front());
      if (err[ERR_GCT_PARITY]) got_parity++;
      if (stat[STAT_RAM_CORRECTED]) got_corrected++;
      if (stat[STAT_LOSS_LOCAL]) got_loss_local++;
      if (err[ERR_EVT_OVERFLOW]) got_overflow++;
      if (stat[STAT_HOT_GROUP]) got_hot_groups++;
      if (stat[STAT_ACT]) got_acts++;
      check("STAT_ACT", stat[STAT_ACT], stat_act_due.size() > 0 && stat_act_due[0] == cycles);
      if (stat_act_due.size() > 0 && stat_act_due[0] == cycles) void'(stat_act_due.pop_front());
      check("STAT_HOT_GROUP", stat[STAT_HOT_GROUP],
            stat_hot_due.size() > 0 && stat_hot_due[0] == cycles);
      if (stat_hot_due.size() > 0 && stat_hot_due[0] == cycles) void'(stat_hot_due.pop_front());
      check("other err bits", err & ~((1 << ERR_GCT_PARITY) | (1 << ERR_EVT_OVERFLOW)), 0);
      check("other stat bits",
            stat & ~((1 << STAT_ACT) | (1 << STAT_HOT_GROUP) |
                                        (1 << STAT_RAM_CORRECTED) | (1 << STAT_LOSS_LOCAL)),
            0);

      // Cold ACTs resolved this cycle
      while (cold_due.size() > 0 && cold_due[0] <= cycles) begin
        int unsigned bank;
        src_e src;
        void'(cold_due.pop_front());
        bank = cold_due_bank.pop_front();
        src  = cold_due_src.pop_front();
        m_unres[bank]--;
        if (src == SRC_META) m_meta[bank/BANKS_PER_RANK]--;
        if (src == SRC_INJECT) m_inj[bank/BANKS_PER_RANK]--;
      end

      // Seen state is lost when fail-safe is entered, and when the GCT
      // reports its own loss
      if (loss_flush.size() > 0 && loss_flush[0] == cycles) begin
        void'(loss_flush.pop_front());
        drop_seen_state();
        n_own_losses++;
      end
      if (epoch_info.failsafe_entry) begin
        drop_seen_state();
        n_fs_entries++;
      end

      // Count the ACT seen two cycles ago; its write is the next cycle
      counted = act_hist[1];
      if (counted.valid) model_act(counted);

      // A decrement follows every ACT seen up to its acceptance, and its row
      // is quiet from then on, so it is modelled after those ACTs.
      if (dec_delay.size() > 0 && dec_delay_cycle[0] == cycles) begin
        void'(dec_delay_cycle.pop_front());
        model_dec(dec_delay.pop_front());
      end
      if (dec_valid && dec_ready) begin
        dec_delay.push_back(dec);
        dec_delay_cycle.push_back(cycles + 2);
        dec_done_cycle = cycles;
        dec_taken = 1'b1;
      end

      // ACT accepted this cycle
      act_hist[1] = act_hist[0];
      act_hist[0].valid = obs_valid && obs.cmd == CMD_ACT && cfg.enable;
      act_hist[0].rank = (NUM_RANKS == 1) ? 0 : obs.rank;
      act_hist[0].bank = {obs.bg, obs.ba};
      act_hist[0].row = obs.row;
      act_hist[0].src = obs.src;
      act_hist[0].failsafe = epoch_info.failsafe;
      if (act_hist[0].valid) begin
        m_unres[global_bank(act_hist[0].rank, act_hist[0].bank)]++;
        if (obs.src == SRC_META) m_meta[act_hist[0].rank]++;
        if (obs.src == SRC_INJECT) begin
          m_inj[act_hist[0].rank]++;
          if (is_exact(obs.row)) m_inj_exact[act_hist[0].rank]++;
          if (inj_wait[act_hist[0].rank] > 0) inj_wait[act_hist[0].rank]--;
        end
        exp_acts++;
        stat_act_due.push_back(cycles + 1);
        if (act_hist[1].valid) n_acts_both++;
      end

      // Metadata responses retire requests
      for (int r = 0; r < NUM_RANKS; r++) begin
        while (meta_rsp_due[r].size() > 0 && meta_rsp_due[r][0] <= int'(cycles)) begin
          void'(meta_rsp_due[r].pop_front());
        end
      end
      rst_prev = 1'b1;
    end
  end

  // Release a quiet row some time after its decrement
  always @(posedge clk) begin
    if (dec_busy && dec_done_cycle > 0 && int'(cycles) > dec_done_cycle + 30) begin
      foreach (quiet_until[key]) begin
        if (quiet_until[key] > cycles + 100000) quiet_until[key] = cycles;
      end
      dec_busy = 1'b0;
      dec_done_cycle = 0;
    end
  end

  // The only caller of drive_cycle, just after each clock edge. The test
  // sequence below changes knobs and shared state at the falling edge.
  bit auto_drive;
  bit allow_acts;

  always begin
    @(posedge clk);
    #1;
    if (auto_drive) drive_cycle(allow_acts);
  end

  // Control of the shared state

  task automatic epoch_flip(bit scrub_late = 1'b0);
    wait_dec_idle();
    @(negedge clk);
    epoch_info.epoch = epoch_info.epoch + 1'b1;
    epoch_info.boundary = 1'b1;
    // Both ranks report the unfinished pass in the cycle after the boundary,
    // and outside fail-safe mode drop their seen state in the boundary cycle
    if (scrub_late) begin
      loss_due.push_back(cycles + 2);
      if (!epoch_info.failsafe) loss_flush.push_back(cycles + 1);
      else n_late_kept++;
    end
    last_change = cycles;
    n_flips++;
    @(negedge clk);
    epoch_info.boundary = 1'b0;
    // New thresholds from the cycle after the boundary
    if ($urandom_range(2) == 0) set_thresholds($urandom_range(12, 2), $urandom_range(40, 14));
  endtask

  function automatic void set_thresholds(int unsigned t_g, int unsigned t_h);
    thr.t_h = count_t'(t_h);
    thr.t_g = count_t'((t_g < t_h) ? t_g : t_h - 1);
  endfunction

  // rhm_epoch pulses failsafe_entry on every entry, and on a cache loss while
  // fail-safe is already on
  task automatic set_failsafe(bit level);
    wait_dec_idle();
    @(negedge clk);
    epoch_info.failsafe_entry = level;
    epoch_info.failsafe = level;
    last_change = cycles;
    @(negedge clk);
    epoch_info.failsafe_entry = 1'b0;
  endtask

  task automatic run(int unsigned count, bit acts = 1'b1);
    allow_acts = acts;
    repeat (count) @(negedge clk);
    allow_acts = 1'b1;
  endtask

  // Shared state changes wait until no decrement is in flight
  task automatic wait_dec_idle();
    while (dec_busy || dec_valid) @(negedge clk);
  endtask

  task automatic do_reset(int unsigned length);
    @(negedge clk);
    rst_ni = 1'b0;
    // rhm_epoch restarts in fail-safe at epoch 0
    epoch_info.epoch = '0;
    epoch_info.boundary = 1'b0;
    epoch_info.failsafe = 1'b1;
    epoch_info.failsafe_entry = 1'b0;
    repeat (length) @(negedge clk);
    foreach (last_act[rank]) last_act[rank] = -10;
    foreach (meta_wait[rank]) begin
      meta_wait[rank].delete();
      meta_rsp_due[rank].delete();
      inj_wait[rank] = 0;
      inj_show[rank] = 0;
    end
    dec_valid <= 1'b0;
    dec_busy = 1'b0;
    dec_done_cycle = 0;
    quiet_until.delete();
    recent_table_key.delete();
    recent_table_evt.delete();
    // An ACT in the first cycle after reset
    force_act = 1'b1;
    @(negedge clk);
    rst_ni = 1'b1;
    n_resets++;
  endtask

  // Quiet the inputs, release every output and wait for the model to empty
  task automatic drain();
    int unsigned saved_rcc;
    int unsigned saved_cnt;
    int unsigned saved_stall;
    saved_rcc = rcc_ready_pct;
    saved_cnt = cnt_ready_pct;
    saved_stall = stall_ppm;
    rcc_ready_pct = 100;
    cnt_ready_pct = 100;
    stall_ppm = 0;
    meta_pct = 0;
    inj_pct = 0;
    dec_pct = 0;
    foreach (rcc_stall[r]) begin
      rcc_stall[r] = 0;
      cnt_stall[r] = 0;
    end
    run(400, 1'b0);
    for (int r = 0; r < NUM_RANKS; r++) begin
      check("RCC ops left", m_rcc[r].size(), 0);
      check("meta custody", m_meta[r], 0);
      check("inj custody", m_inj[r], 0);
    end
    foreach (m_cnt[key]) check($sformatf("count events left for %s", key), m_cnt[key].size(), 0);
    foreach (m_unres[bank]) check("unres at rest", m_unres[bank], 0);
    rcc_ready_pct = saved_rcc;
    cnt_ready_pct = saved_cnt;
    stall_ppm = saved_stall;
  endtask

  // One ACT driven by the test, with quiet cycles after it, so that the next
  // read of its words comes from the arrays rather than from forwarding
  task automatic solo_act(obs_t cmd);
    obs_valid = 1'b1;
    obs = cmd;
    last_act[cmd.rank] = cycles;
    @(negedge clk);
    obs_valid = 1'b0;
    repeat (6) @(negedge clk);
  endtask

  // Error round: on each rank an ACT whose writes store the injected error,
  // then ACTs that read it back. The error goes into the ACT's entry, or into
  // its seen word. Another entry of the same seen word, seen before the
  // error, is activated afterwards, so a lost seen word shows its careful
  // entries. The scrub must be idle, so that the ACTs are the only writes.
  task automatic error_round(input bit double_error, input bit seen_target, input bit table_row,
                             output obs_t target);
    obs_t cmd[NUM_RANKS];
    obs_t other[NUM_RANKS];
    logic [NUM_RAM_CLASS-1:0] classes;

    auto_drive = 1'b0;
    @(negedge clk);
    obs_valid = 1'b0;
    dec_valid = 1'b0;
    repeat (6) @(negedge clk);

    for (int r = 0; r < NUM_RANKS; r++) begin
      int unsigned offset;
      cmd[r] = '0;
      cmd[r].cmd = CMD_ACT;
      cmd[r].rank = rank_t'(r);
      cmd[r].bg = bg_t'($urandom);
      cmd[r].ba = ba_t'($urandom);
      cmd[r].row = row_t'(pick_row(table_row, 1'b0));
      // Another group of the bank, or another of the first table rows; both
      // share the seen word
      other[r] = cmd[r];
      offset = table_row ? 1 : GROUP_ROWS;
      other[r].row = (cmd[r].row % (4 * offset) + offset) % (4 * offset) + cmd[r].row -
          cmd[r].row % (4 * offset);
      solo_act(cmd[r]);
      solo_act(other[r]);
    end

    // Every wrapper of the classes holds the request until its next write
    classes = seen_target ? NUM_RAM_CLASS'(1 << RAMI_SEEN) :
        NUM_RAM_CLASS'((1 << RAMI_GCT) | (1 << RAMI_TABLE));
    ram_inject = '0;
    ram_inject.bit_pos = 8'($urandom);
    if (double_error) ram_inject.multi = classes;
    else ram_inject.single = classes;
    @(negedge clk);
    ram_inject = '0;
    for (int r = 0; r < NUM_RANKS; r++) solo_act(cmd[r]);

    // The ACTs are counted by now and nothing read their words since
    for (int r = 0; r < NUM_RANKS; r++) begin
      string key;
      key = entry_key(r, {cmd[r].bg, cmd[r].ba}, cmd[r].row);
      if (seen_target && double_error) m_word_bad[word_key(key)] = 1'b1;
      else if (seen_target) m_word_single[word_key(key)] = 1'b1;
      else if (double_error) m_bad[key] = 1'b1;
      else m_single[key] = 1'b1;
      n_injections++;
    end

    // Read back, then the other entry of the word
    for (int r = 0; r < NUM_RANKS; r++) begin
      if (!table_row) begin
        cmd[r].row =
            row_t'((cmd[r].row / GROUP_ROWS) * GROUP_ROWS + $urandom_range(rows_per_group - 1));
      end
      solo_act(cmd[r]);
      solo_act(other[r]);
      if ($urandom_range(1) == 0) solo_act(cmd[r]);
    end
    target = cmd[0];
    auto_drive = 1'b1;
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  string test_name;
  int unsigned seed;
  obs_t probe;

  initial begin
    test_name = `TB_STRING(`TB_TEST);
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg = '0;
    cfg.enable = 1'b1;
    cfg.table_base = row_t'(TABLE_BASE_DEFAULT);
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int i = 0; i < ROW_W; i++) cfg.swizzle[r].perm[i] = bit_idx_t'(i);
    end
    cfg.quar_base = row_t'(QUAR_BASE_DEFAULT);
    thr = '0;
    set_thresholds(200, 242);
    epoch_info = '0;
    epoch_info.failsafe = 1'b1;
    ram_inject = '0;
    rcc_ready = '0;
    cnt_ready = '0;
    dec = '0;
    obs = '0;
    last_change = 0;

    act_pct = 60;
    table_pct = 10;
    hot_groups = 8;
    rows_per_group = 8;
    rcc_ready_pct = 80;
    cnt_ready_pct = 80;
    stall_ppm = 0;
    stall_len = 0;
    dec_pct = 0;
    meta_pct = 0;
    inj_pct = 0;
    single_rank = 1'b0;
    full_rate = 1'b0;
    foreach (last_act[rank]) last_act[rank] = -10;
    foreach (hold_hist[rank]) hold_hist[rank] = '{default: 1'b0};
    foreach (inj_wait[rank]) begin
      inj_wait[rank] = 0;
      inj_show[rank] = 0;
    end
    dec_busy = 1'b0;
    dec_done_cycle = 0;
    dec_taken = 1'b0;
    force_act = 1'b0;
    model_reset();

    drive_idle();
    auto_drive = 1'b1;
    allow_acts = 1'b1;
    // A falling edge before the first clock, so that the random start of the
    // flops never reaches the arrays' address checks
    rst_ni = 1'b1;
    #1;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    case (test_name)
      "cold_count": begin
        // Cold boot: no fail-safe, groups count from zero and rarely saturate
        set_failsafe(1'b0);
        hot_groups = 64;
        rows_per_group = 128;
        table_pct = 0;
        run(30000);
        set_thresholds(20, 60);
        hot_groups = 4;
        run(5000);
      end
      "saturation": begin
        set_failsafe(1'b0);
        set_thresholds(6, 30);
        hot_groups = 6;
        rcc_ready_pct = 40;
        run(20000);
        rcc_ready_pct = 95;
        run(10000);
      end
      "table": begin
        set_failsafe(1'b0);
        set_thresholds(6, 30);
        table_pct = 70;
        rows_per_group = 6;
        cnt_ready_pct = 50;
        dec_pct = 30;
        run(30000);
        // Table ACTs keep flowing while the RCC stream is stopped
        rcc_ready_pct = 0;
        table_pct = 100;
        run(3000);
        rcc_ready_pct = 80;
        run(5000);
      end
      "forward": begin
        // Two hot entries per rank, so consecutive operations collide
        set_failsafe(1'b0);
        set_thresholds(12, 40);
        hot_groups = 2;
        rows_per_group = 2;
        table_pct = 40;
        act_pct = 100;
        dec_pct = 50;
        run(30000);
        single_rank = 1'b1;
        run(10000);
        // Flips, so that the scrub meets ACTs on the same entries
        single_rank = 1'b0;
        for (int round = 0; round < 6; round++) begin
          epoch_flip();
          run(3500);
        end
      end
      "epoch": begin
        set_failsafe(1'b0);
        set_thresholds(8, 30);
        hot_groups = 16;
        rows_per_group = 16;
        table_pct = 20;
        dec_pct = 10;
        for (int round = 0; round < 12; round++) begin
          run(4000 + $urandom_range(2000));
          epoch_flip();
        end
        run(4000);
      end
      "failsafe": begin
        set_thresholds(8, 30);
        hot_groups = 16;
        table_pct  = 25;
        run(6000);
        for (int round = 0; round < 10; round++) begin
          set_failsafe(1'b0);
          run($urandom_range(3000, 500));
          set_failsafe(1'b1);
          run($urandom_range(3000, 500));
          if (round % 3 == 2) epoch_flip();
        end
      end
      "parity", "ecc": begin
        // Double errors are detected and stay local, single ones are
        // corrected. The last rounds are followed by boundaries that end the
        // careful state of the lost seen words.
        set_failsafe(1'b0);
        set_thresholds(8, 30);
        hot_groups = 4;
        rows_per_group = 4;
        rcc_ready_pct = 100;
        cnt_ready_pct = 100;
        // Let the scrub finish, so that the rank writes only for its ACTs
        run(8000);
        drain();
        for (int round = 0; round < 30; round++) begin
          error_round(test_name == "parity", round % 3 == 2, round % 2 == 1, probe);
          run($urandom_range(300, 50));
          if (round % 10 == 9) set_failsafe(round % 20 == 19);
        end
        // Groups outside the traffic, in the seen word of the last round: the
        // first is activated after one boundary and the second after two
        set_failsafe(1'b0);
        for (int round = 0; round < 4; round++) begin
          error_round(test_name == "parity", 1'b1, 1'b0, probe);
          run(500);
          epoch_flip();
          run(4000);
          probe.row  = row_t'((10 + 2 * round) * GROUP_ROWS);
          auto_drive = 1'b0;
          @(negedge clk);
          obs_valid = 1'b0;
          repeat (3) @(negedge clk);
          solo_act(probe);
          auto_drive = 1'b1;
          epoch_flip();
          run(4000);
          probe.row  = row_t'((11 + 2 * round) * GROUP_ROWS);
          auto_drive = 1'b0;
          @(negedge clk);
          obs_valid = 1'b0;
          repeat (3) @(negedge clk);
          solo_act(probe);
          auto_drive = 1'b1;
          run(100);
        end
      end
      "credits": begin
        set_failsafe(1'b0);
        set_thresholds(4, 30);
        hot_groups = 3;
        table_pct = 20;
        act_pct = 100;
        meta_pct = 30;
        inj_pct = 30;
        rcc_ready_pct = 70;
        cnt_ready_pct = 70;
        stall_ppm = 3000;
        stall_len = 600;
        run(60000);
      end
      "scrub_late": begin
        // Boundaries closer than one scrub pass raise LOSS_GCT, and the
        // seen state is dropped
        set_failsafe(1'b0);
        set_thresholds(8, 30);
        hot_groups = 16;
        table_pct  = 20;
        run(4000);
        for (int round = 0; round < 8; round++) begin
          epoch_flip();
          run($urandom_range(600, 20));
          epoch_flip(1'b1);
          run(4000);
          if (round % 2 == 1) begin
            set_failsafe(1'b1);
            run(2000);
            // A late pass in fail-safe mode keeps the seen state. The mode is
            // entered again right after the boundary before it, so that every
            // seen entry was written in the epoch that the late pass ends and
            // none of them aliases the new one.
            epoch_flip();
            set_failsafe(1'b1);
            run($urandom_range(600, 20));
            epoch_flip(1'b1);
            run(2000);
            set_failsafe(1'b0);
          end
        end
      end
      "throughput": begin
        set_failsafe(1'b0);
        set_thresholds(10, 40);
        hot_groups = 12;
        table_pct = 15;
        full_rate = 1'b1;
        rcc_ready_pct = 100;
        cnt_ready_pct = 100;
        run(40000);
      end
      "reset": begin
        set_thresholds(8, 30);
        hot_groups = 8;
        table_pct = 20;
        stall_ppm = 2000;
        stall_len = 50;
        meta_pct = 10;
        inj_pct = 10;
        for (int round = 0; round < 25; round++) begin
          run($urandom_range(2500, 300));
          do_reset($urandom_range(3, 1));
          if ($urandom_range(1) == 0) set_failsafe(1'b0);
        end
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    drain();
    check("parity errors", got_parity, exp_parity);
    check("STAT_RAM_CORRECTED pulses", got_corrected, exp_corrected);
    check("STAT_LOSS_LOCAL pulses", got_loss_local, exp_loss_local);
    if (n_resets == 0) begin
      check("STAT_HOT_GROUP pulses", got_hot_groups, exp_hot_groups);
      check("STAT_ACT pulses", got_acts, exp_acts);
    end
    check("overflow errors", got_overflow, 0);
    $display(
        "%s seed %0d: %0d cycles, %0d ACTs (%0d back to back), %0d INC, %0d INIT, %0d INIT+INC, %0d table counts, %0d decrements (%0d events), %0d stale entries, %0d parity errors, %0d hold cycles, %0d flips, %0d fail-safe entries, %0d resets (%0d first-cycle ACTs), deepest RCC queue %0d",
        test_name, seed, cycles, exp_acts, n_acts_both, n_inc, n_init, n_init_inc, n_table, n_dec,
        n_dec_events, n_stale_hits, got_parity, n_hold_cycles, n_flips, n_fs_entries, n_resets,
        n_first_cycle_acts, max_rcc_depth);
    $display(
        "%s seed %0d: %0d errors injected, %0d corrected, %0d local losses, %0d careful by a lost seen word, %0d careful words ended",
        test_name, seed, n_injections, got_corrected, got_loss_local, n_local_careful,
        n_careful_ended);
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    case (test_name)
      "saturation": if (n_init < 20 || n_inc < 1000) $fatal(1, "FAIL: weak coverage");
      "table": if (n_table < 1000 || n_dec_events < 20) $fatal(1, "FAIL: weak coverage");
      "forward": if (n_dec_events < 20 || n_inc < 1000) $fatal(1, "FAIL: weak coverage");
      "epoch": if (n_flips < 12 || n_stale_hits < 50) $fatal(1, "FAIL: weak coverage");
      "failsafe": if (n_init_inc < 50 || n_fs_entries < 10) $fatal(1, "FAIL: weak coverage");
      "parity":
      if (got_loss_local < 60 || n_local_careful < 20 || n_careful_ended < 4) begin
        $fatal(1, "FAIL: weak coverage");
      end
      "ecc": if (got_corrected < 60) $fatal(1, "FAIL: weak coverage");
      "credits": if (n_hold_cycles < 100) $fatal(1, "FAIL: the hold was never exercised");
      "scrub_late": if (n_own_losses < 8 || n_late_kept < 4) $fatal(1, "FAIL: weak coverage");
      "throughput":
      if (n_acts_both < 30000 || n_hold_cycles != 0) begin
        $fatal(1, "FAIL: the pipeline did not keep up with one ACT per cycle");
      end
      "reset": if (n_resets < 25 || n_first_cycle_acts < 5) $fatal(1, "FAIL: weak coverage");
      default: ;
    endcase
    $display("PASS tb_rhm_gct");
    $finish;
  end

endmodule
