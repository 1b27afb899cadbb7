// Device side: every observed command goes to the reference model's tracker
// and disturbance oracle, flips poison the victim, and refresh ACTs are matched
// to the dispatches of the hot-row log to report each mitigation to the model
module rhm_tb_device
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_tb_pkg::*;
  import rhm_model_dpi::*;
(
  input logic clk_i,
  input logic rst_ni,

  input logic obs_valid_i,
  input obs_t obs_i,
  input logic [NUM_BANKS-1:0] act_allow_i,
  input logic [NUM_BANKS-1:0] act_stop_i,

  input logic inj_valid_i,
  input logic inj_ready_i,
  input inj_t inj_i,

  // Hot-row log of the block, one entry per dispatch
  input logic     log_valid_i,
  input log_evt_t log_i
);

  // Throttle history, index 0 is the cycle that just ended
  logic [NUM_BANKS-1:0] allow_hist[3];
  logic [NUM_BANKS-1:0] stop_hist[3];

  // act_allow measurement window
  bit measure = 1'b0;
  longint unsigned meas_cycles;
  longint unsigned meas_any_low;
  longint unsigned meas_bank_low[NUM_BANKS];

  // Dispatched mitigations per bank, oldest first, with the physical victims
  // whose refresh ACT has not been seen yet
  typedef struct {
    int unsigned row;
    int unsigned count;
    longint unsigned boundary;
    log_kind_e kind;
    longint unsigned logged;
    int unsigned victim[2*BLAST_MAX];
    logic [2*BLAST_MAX-1:0] waiting;
  } job_t;

  job_t jobs[NUM_BANKS][$];
  int outstanding_inj[NUM_BANKS];
  int unsigned stale_inj[NUM_BANKS];
  longint unsigned stray_acts;
  longint unsigned stale_acts;
  longint unsigned jobs_lost;
  longint unsigned quar_jobs;
  longint unsigned mit_matched;
  longint unsigned mit_other;
  longint unsigned flips;
  longint unsigned violations;
  longint unsigned underestimates;
  longint unsigned boundaries;
  // Blast radius in force in the block, and the one written for the next boundary
  int unsigned blast_now = 1;
  int unsigned blast_next = 1;

  bit rst_q = 1'b0;

  // ACTs each due row of a bank has taken since it became due, until its
  // mitigation takes effect, and the slack - 1 that the rule allows it. A
  // row is due when the reference model makes it due.
  int unsigned due_acts[NUM_BANKS][int unsigned];
  int unsigned due_allowed[NUM_BANKS][int unsigned];
  logic [NUM_BANKS-1:0] due_act_seen;
  int unsigned due_act_row[NUM_BANKS];
  int unsigned due_act_count[NUM_BANKS];
  int unsigned due_act_allowed[NUM_BANKS];

  // REFs per bank since the model's last epoch boundary
  int unsigned refs_since[NUM_BANKS];
  longint unsigned mitigated_at[longint unsigned];

  initial begin
    rfm_seen[0] = 0;
    rfm_seen[1] = 0;
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      in_self_refresh[r] = 1'b0;
      rfm_ab_rank[r] = 0;
    end
    for (int k = 0; k < 3; k++) begin
      allow_hist[k] = '0;
      stop_hist[k] = '0;
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      outstanding_inj[b] = 0;
      stale_inj[b] = 0;
    end
    stray_acts = 0;
    stale_acts = 0;
    jobs_lost = 0;
    quar_jobs = 0;
  end

  function automatic void measure_start();
    measure = 1'b1;
    meas_cycles = 0;
    meas_any_low = 0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) meas_bank_low[b] = 0;
  endfunction

  function automatic void measure_stop();
    measure = 1'b0;
  endfunction

  // Largest per-bank fraction of cycles with act_allow low, in parts per million
  function automatic longint unsigned worst_bank_low_ppm();
    longint unsigned worst;
    worst = 0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (meas_bank_low[b] > worst) worst = meas_bank_low[b];
    end
    return (meas_cycles == 0) ? 0 : worst * 1000000 / meas_cycles;
  endfunction

  function automatic longint unsigned any_low_ppm();
    return (meas_cycles == 0) ? 0 : meas_any_low * 1000000 / meas_cycles;
  endfunction

  // Victims of a physical row at the blast radius in force
  function automatic void victims(input int unsigned phys, output int unsigned list[$]);
    list.delete();
    for (int d = -int'(blast_now); d <= int'(blast_now); d++) begin
      int v;
      v = int'(phys) + d;
      if (d != 0 && v >= 0 && v < int'(ROWS_PER_BANK)) list.push_back(v);
    end
  endfunction

  // A mitigation takes effect with its last refresh ACT. Its count goes to the
  // model only within the epoch of the dispatch, because the block drops a
  // decrement of an earlier epoch.
  function automatic void report(input int unsigned bank, input job_t job);
    int unsigned rank;
    int outcome;
    int count;
    rank = rank_of_bank(bank);
    count = (job.boundary == boundaries) ? int'(job.count) : 0;
    outcome = rhm_model_mitigated(int'(rank), int'(bg_of_bank(bank)), int'(ba_of_bank(bank)),
                                  int'(job.row), count);
    stat_mitigations++;
    mitigated_at[longint'(bank) * ROWS_PER_BANK + job.row] = cycle;
    due_acts[bank].delete(job.row);
    due_allowed[bank].delete(job.row);
    if (trace_quar) begin
      $display("cycle %0d: mitigation of bank %0d row %0d logged at %0d reported, outcome %0d",
               cycle, bank, job.row, job.logged, outcome);
    end
    if (outcome == MIT_UNEXPECTED) mit_other++;
    else mit_matched++;
  endfunction

  function automatic void dispatched(input log_evt_t entry);
    job_t job;
    int unsigned bank;
    int unsigned list[$];
    bank = int'(entry.bank);
    job.row = int'(entry.row);
    job.count = int'(entry.count);
    job.boundary = boundaries;
    job.kind = entry.kind;
    job.logged = cycle;
    job.waiting = '0;
    rhm_model_dispatched(int'(rank_of_bank(bank)), int'(bg_of_bank(bank)), int'(ba_of_bank(bank)),
                         int'(entry.row));
    victims(rhm_model_phys_row(int'(rank_of_bank(bank)), int'(entry.row)), list);
    foreach (list[i]) begin
      job.victim[i] = list[i];
      job.waiting[i] = 1'b1;
    end
    if (job.waiting == '0) report(bank, job);
    else jobs[bank].push_back(job);
  endfunction

  // Each refresh ACT counts for the oldest job that still waits for its row,
  // as the block credits it
  function automatic void refreshed(input int unsigned bank, input int unsigned phys);
    for (int j = 0; j < jobs[bank].size(); j++) begin
      for (int k = 0; k < 2 * BLAST_MAX; k++) begin
        if (jobs[bank][j].waiting[k] && jobs[bank][j].victim[k] == phys) begin
          jobs[bank][j].waiting[k] = 1'b0;
          if (jobs[bank][j].waiting == '0) begin
            report(bank, jobs[bank][j]);
            jobs[bank].delete(j);
          end
          return;
        end
      end
    end
    stray_acts++;
  endfunction

  // A reset loses every job. Injections the scheduler accepted before it are
  // still issued, and their ACTs belong to no job.
  function automatic void drop_jobs();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      jobs_lost += jobs[b].size();
      jobs[b].delete();
      due_acts[b].delete();
      due_allowed[b].delete();
      stale_inj[b] = (outstanding_inj[b] > 0) ? outstanding_inj[b] : 0;
    end
  endfunction

  // A cold reset also clears the scheduler's queues
  function automatic void forget_injections();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      outstanding_inj[b] = 0;
      stale_inj[b] = 0;
    end
  endfunction

  // An ACT to a row that the model holds due counts against the row, and the
  // ACT that makes a row due starts its count. A due that the model has
  // dropped (reset, lost queue) is forgotten at the row's next ACT.
  function automatic void due_act(input int unsigned bank, input int unsigned row,
                                  input bit became_due);
    int slack;
    slack = rhm_model_due_slack(int'(rank_of_bank(bank)), int'(bg_of_bank(bank)),
                                int'(ba_of_bank(bank)), int'(row));
    if (became_due) begin
      if (slack > 0) begin
        due_acts[bank][row] = 0;
        due_allowed[bank][row] = slack - 1;
      end
      return;
    end
    if (!due_acts[bank].exists(row)) return;
    if (slack == 0) begin
      due_acts[bank].delete(row);
      due_allowed[bank].delete(row);
      return;
    end
    due_acts[bank][row]++;
    due_act_seen[bank] = 1'b1;
    due_act_row[bank] = row;
    due_act_count[bank] = due_acts[bank][row];
    due_act_allowed[bank] = due_allowed[bank][row];
  endfunction

  // No due row takes more ACTs of any source than slack - 1 before its
  // mitigation takes effect
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_due_acts
    DueActsWithinSlack: assert property (@(posedge clk_i) disable iff (!rst_ni)
        due_act_seen[b] |-> due_act_count[b] <= due_act_allowed[b])
    else fail_once("due_acts", $sformatf(
         "bank %0d row %0d took %0d ACTs after becoming due, the slack allows %0d", b,
         due_act_row[b], due_act_count[b], due_act_allowed[b]));
  end

  always @(posedge clk_i) begin
    int unsigned bank;
    int events;

    rhm_model_set_cycle(longint'(cycle));
    rhm_model_set_cache_scrub(int'(rhm_tb.u_dut.cache_scrub));
    due_act_seen = '0;

    // The model leaves reset with the block, because rhm_epoch counts REFs
    // from the release on, enabled or not. Its tracker ignores ACTs until the
    // enable write, as the block does.
    if (!rst_ni && !rst_q && reset_seen) begin
      rhm_model_reset(1);
      drop_jobs();
    end
    if (rst_ni && rst_q && reset_seen) begin
      rhm_model_reset(0);
      rhm_model_set_enable(0);
    end
    rst_q = !rst_ni;

    allow_hist[2] = allow_hist[1];
    allow_hist[1] = allow_hist[0];
    allow_hist[0] = act_allow_i;
    stop_hist[2] = stop_hist[1];
    stop_hist[1] = stop_hist[0];
    stop_hist[0] = act_stop_i;

    if (inj_valid_i && inj_ready_i && inj_i.kind == INJ_REF_ROW) begin
      outstanding_inj[bank_index(inj_i.rank, inj_i.bg, inj_i.ba)]++;
    end

    if (obs_valid_i && reset_seen) begin
      bank = bank_index(obs_i.rank, obs_i.bg, obs_i.ba);

      // Throttle rules at the block's input
      if (obs_i.cmd == CMD_ACT) begin
        logic [2:0] allowed;
        logic [2:0] stopped;
        for (int k = 0; k < 3; k++) begin
          allowed[k] = allow_hist[k][bank];
          stopped[k] = stop_hist[k][bank];
        end
        if (obs_i.src == SRC_DEMAND && allowed == 3'b000) begin
          fail($sformatf("demand ACT to bank %0d with act_allow low for 3 cycles", bank));
        end
        if (stopped == 3'b111) fail($sformatf("ACT to bank %0d with act_stop high", bank));
      end

      if (obs_i.cmd == CMD_REFAB || obs_i.cmd == CMD_REFSB) begin
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          if (rank_of_bank(b) == obs_i.rank &&
              (obs_i.cmd == CMD_REFAB || ba_of_bank(b) == obs_i.ba)) begin
            refs_since[b]++;
          end
        end
      end

      if (obs_i.cmd == CMD_ACT) due_act(bank, int'(obs_i.row), 1'b0);
      events = rhm_model_observe(int'(obs_i.cmd), int'(obs_i.src), int'(obs_i.rank),
                                 int'(obs_i.bg), int'(obs_i.ba), int'(obs_i.row));
      if (events & 'h2) due_act(bank, int'(obs_i.row), 1'b1);
      if (events & 'h1) begin
        boundaries++;
        blast_now = blast_next;
        for (int unsigned b = 0; b < NUM_BANKS; b++) refs_since[b] = 0;
      end
      if (events & 'h8) begin
        violations++;
        fail($sformatf("oracle violation at ACT bank %0d row %0d", bank, obs_i.row));
      end
      if (events & 'h10) begin
        underestimates++;
        fail($sformatf("model estimate below true count, bank %0d row %0d", bank, obs_i.row));
      end
      if (events & 'h4) begin
        int r, g, a, row;
        while (rhm_model_pop_flip(r, g, a, row) != 0) begin
          flips++;
          fail($sformatf("device flip in bank %0d row %0d",
                         bank_index(r, g, a), row));
          poison_q.push_back(bank_index(r, g, a) * ROWS_PER_BANK + row);
        end
      end

      if (obs_i.cmd == CMD_ACT && obs_i.src == SRC_INJECT) begin
        if (outstanding_inj[bank] > 0) outstanding_inj[bank]--;
        if (stale_inj[bank] != 0) begin
          stale_inj[bank]--;
          stale_acts++;
        end else begin
          refreshed(bank, rhm_model_phys_row(int'(obs_i.rank), int'(obs_i.row)));
        end
      end
    end

    // Dispatches after the commands of this cycle, so that a refresh ACT is
    // never matched to a job logged in the same cycle. A job taken by the
    // quarantine ends with one refresh of the old location's victims, after
    // its move or in place of it, so it is waited for like any other.
    if (log_valid_i && rst_ni && (log_i.kind == LOG_MIT_VREF || log_i.kind == LOG_MIT_PRO ||
                                  log_i.kind == LOG_MIT_QUAR)) begin
      if (log_i.kind == LOG_MIT_QUAR) quar_jobs++;
      if (trace_quar) begin
        $display("cycle %0d: dispatch %s bank %0d row %0d count %0d", cycle, log_i.kind.name(),
                 log_i.bank, log_i.row, log_i.count);
      end
      dispatched(log_i);
    end

    if (measure && rst_ni) begin
      meas_cycles++;
      if (~&act_allow_i) meas_any_low++;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (!act_allow_i[b]) meas_bank_low[b]++;
      end
    end
  end

  // PRAC device: per-row activation counts and the alert, the rolling per-bank
  // count (RAA) and the DDR5 back-off rules. A test sets the knobs below.
  bit prac_alert_on = 1'b0;
  int unsigned prac_alert_level = 0;
  int unsigned prac_rfm_per_alert = 1;
  int unsigned prac_window = 102;
  bit raa_check = 1'b0;
  int unsigned raaimt = 32;
  int unsigned raammt = 96;
  // Alert pin from the row counts (0), held high (1) or held low (2)
  int unsigned alert_drive = 0;
  longint unsigned alert_low_until = 0;
  // Back-off rules pause while the block is in reset or disabled
  bit prac_hold = 1'b1;

  // Cycles from the alert edge to the last legal ACT beyond the window: two
  // synchronizer flops, the registered act_stop_o and the scheduler's L_ALLOW
  localparam int unsigned PRAC_ACT_LATENCY = 6;

  // tABO_ACT, 180 ns at 600 MHz
  localparam int unsigned T_ABO_ACT = 108;

  // Last cycle after the alert edge with an ACT allowed: the DDR5 limit, and
  // the programmed window when that is tighter
  function automatic longint unsigned act_limit();
    return (prac_window + PRAC_ACT_LATENCY < T_ABO_ACT) ? prac_window + PRAC_ACT_LATENCY : T_ABO_ACT;
  endfunction

  // The alert pin changes at the falling clock edge, away from the sampling edge
  bit alert_pin = 1'b0;

  int unsigned prac_count[NUM_BANKS][int unsigned];
  int unsigned raa[NUM_BANKS];
  int unsigned raa_max = 0;
  int unsigned prac_max = 0;
  int unsigned rows_at_level = 0;
  bit in_self_refresh[NUM_RANKS];

  // One back-off per alert edge: the RFMab seen per rank since the edge, and
  // the cycles each rank spent in self-refresh meanwhile
  typedef struct {
    longint unsigned rise;
    int unsigned rfms[NUM_RANKS];
    longint unsigned sr_cycles[NUM_RANKS];
    bit late;
    bit queued;
  } backoff_t;

  backoff_t backoffs[$];
  longint unsigned alert_edges = 0;
  longint unsigned backoffs_done = 0;
  longint unsigned rfm_seen[2];
  longint unsigned rfm_ab_rank[NUM_RANKS];
  longint unsigned backoff_acts = 0;
  longint unsigned raa_acts = 0;
  longint unsigned backoff_late = 0;
  longint unsigned backoffs_in_sr = 0;

  function automatic void prac_clear_counts();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      prac_count[b].delete();
      raa[b] = 0;
    end
    rows_at_level = 0;
  endfunction

  // Back-off window we check, from the alert edge to the last RFM it owes:
  // the ACT window as programmed plus the synchronizer, one tRFC for a REF in
  // progress, a row closing (tRAS and tRP, twice), and tRFMab per RFM, with
  // 64 cycles for injection backpressure
  function automatic longint unsigned backoff_limit();
    return longint'(prac_window + PRAC_ACT_LATENCY + knobs.timing.rfc +
                    2 * (knobs.timing.ras + knobs.timing.rp) +
                    prac_rfm_per_alert * knobs.timing.rfm_ab + 64);
  endfunction

  function automatic bit backoff_complete(input backoff_t record);
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      if (record.rfms[r] < prac_rfm_per_alert) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Called at the enable write. A level that is high then starts one back-off
  // in the block, like a rising edge, so the edges the device raised while
  // the block was in reset or disabled merge into that one.
  function automatic void prac_release();
    prac_hold = 1'b0;
    if (!alert_pin) backoffs.delete();
    while (backoffs.size() > 1) void'(backoffs.pop_back());
    if (alert_pin && backoffs.size() == 0) begin
      backoff_t record;
      backoffs.push_back(record);
    end
    foreach (backoffs[i]) begin
      backoffs[i].queued = 1'b0;
      backoffs[i].rise = cycle;
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        backoffs[i].rfms[r] = 0;
        backoffs[i].sr_cycles[r] = 0;
      end
    end
  endfunction

  function automatic bit row_at_alert_level();
    return prac_alert_level != 0 && rows_at_level != 0;
  endfunction

  // In-DRAM mitigation of an RFM: the highest row of each bank it covers
  function automatic void rfm_mitigate(input int unsigned bank);
    int best_row;
    int unsigned best;
    best_row = -1;
    best = 0;
    foreach (prac_count[bank][row]) begin
      if (prac_count[bank][row] > best) begin
        best = prac_count[bank][row];
        best_row = int'(row);
      end
    end
    if (best_row >= 0) begin
      if (prac_alert_level != 0 && best >= prac_alert_level) rows_at_level--;
      prac_count[bank].delete(best_row);
    end
  endfunction

  function automatic void raa_credit(input int unsigned bank);
    raa[bank] = (raa[bank] > raaimt) ? raa[bank] - raaimt : 0;
  endfunction

  always @(posedge clk_i) begin
    int unsigned bank;
    if (obs_valid_i && reset_seen) begin
      bank = bank_index(obs_i.rank, obs_i.bg, obs_i.ba);
      case (obs_i.cmd)
        CMD_ACT: begin
          if (raa_check && raa[bank] >= raammt) begin
            raa_acts++;
            fail_once("raammt", $sformatf("ACT (source %0d) to bank %0d at RAA %0d, RAAMMT %0d",
                                          obs_i.src, bank, raa[bank], raammt));
          end
          raa[bank]++;
          if (raa[bank] > raa_max) raa_max = raa[bank];
          if (!prac_count[bank].exists(int'(obs_i.row))) prac_count[bank][int'(obs_i.row)] = 0;
          prac_count[bank][int'(obs_i.row)]++;
          if (prac_count[bank][int'(obs_i.row)] == prac_alert_level) rows_at_level++;
          if (prac_count[bank][int'(obs_i.row)] > prac_max) begin
            prac_max = prac_count[bank][int'(obs_i.row)];
          end
          if (!prac_hold) begin
            foreach (backoffs[i]) begin
              if (!backoffs[i].queued && cycle > backoffs[i].rise + act_limit() &&
                  backoffs[i].rfms[obs_i.rank] < prac_rfm_per_alert) begin
                backoff_acts++;
                fail_once("backoff_act", $sformatf(
                          "ACT (source %0d) to bank %0d %0d cycles after the alert, before its RFMs",
                          obs_i.src, bank, cycle - backoffs[i].rise));
                break;
              end
            end
          end
        end
        CMD_REFAB, CMD_REFSB, CMD_RFMAB, CMD_RFMSB: begin
          for (int unsigned b = 0; b < NUM_BANKS; b++) begin
            if (rank_of_bank(b) == obs_i.rank &&
                (obs_i.cmd == CMD_REFAB || obs_i.cmd == CMD_RFMAB || ba_of_bank(b) == obs_i.ba)) begin
              raa_credit(b);
              if (obs_i.cmd == CMD_RFMAB || obs_i.cmd == CMD_RFMSB) rfm_mitigate(b);
            end
          end
          if (obs_i.cmd == CMD_RFMAB || obs_i.cmd == CMD_RFMSB) begin
            rfm_seen[obs_i.cmd == CMD_RFMSB]++;
          end
          if (obs_i.cmd == CMD_RFMAB) begin
            rfm_ab_rank[obs_i.rank]++;
            foreach (backoffs[i]) begin
              if (!backoffs[i].queued && backoffs[i].rise < cycle) backoffs[i].rfms[obs_i.rank]++;
            end
          end
        end
        CMD_SRE: in_self_refresh[obs_i.rank] = 1'b1;
        CMD_SRX: in_self_refresh[obs_i.rank] = 1'b0;
        default: ;
      endcase
    end

    // Completed back-offs, and the RFMs owed past the window
    for (int i = backoffs.size() - 1; i >= 0; i--) begin
      if (backoffs[i].queued) continue;
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        if (in_self_refresh[r]) backoffs[i].sr_cycles[r]++;
      end
      if (backoff_complete(backoffs[i])) begin
        // The pin falls for a few cycles before the next alert
        alert_low_until = cycle + 8;
        backoffs_done++;
        for (int unsigned r = 0; r < NUM_RANKS; r++) begin
          if (backoffs[i].sr_cycles[r] != 0) begin
            backoffs_in_sr++;
            break;
          end
        end
        backoffs.delete(i);
        continue;
      end
      if (!prac_hold && !backoffs[i].late) begin
        for (int unsigned r = 0; r < NUM_RANKS; r++) begin
          if (backoffs[i].rfms[r] < prac_rfm_per_alert &&
              cycle > backoffs[i].rise + backoff_limit() + backoffs[i].sr_cycles[r]) begin
            backoffs[i].late = 1'b1;
            backoff_late++;
            fail_once("backoff_late", $sformatf(
                      "rank %0d has %0d of %0d RFMab %0d cycles after the alert", r,
                      backoffs[i].rfms[r], prac_rfm_per_alert, cycle - backoffs[i].rise));
          end
        end
      end
    end

    // An edge during a back-off starts its own once the running one is
    // released, three cycles after its last RFMab
    if (backoffs.size() != 0 && backoffs[0].queued) begin
      backoffs[0].queued = 1'b0;
      backoffs[0].rise = cycle + 3;
    end
  end

  // The device holds its alert until each back-off has its RFMs, and raises it
  // again while a row is still at the alert level
  always @(negedge clk_i) begin
    bit level;
    case (alert_drive)
      1: level = 1'b1;
      2: level = 1'b0;
      default: begin
        level = backoffs.size() != 0 ||
            (prac_alert_on && row_at_alert_level() && cycle >= alert_low_until);
      end
    endcase
    if (level && !alert_pin) begin
      backoff_t record;
      record.rise = cycle;
      record.late = 1'b0;
      record.queued = backoffs.size() != 0;
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        record.rfms[r] = 0;
        record.sr_cycles[r] = 0;
      end
      backoffs.push_back(record);
      alert_edges++;
    end
    alert_pin = level;
  end

  // Epoch progress: the fewest REFs any bank has had since the boundary
  function automatic int unsigned epoch_progress();
    int unsigned least;
    least = refs_since[0];
    for (int unsigned b = 1; b < NUM_BANKS; b++) begin
      if (refs_since[b] < least) least = refs_since[b];
    end
    return least;
  endfunction

  // Jobs still waiting for refresh ACTs
  function automatic void show_open_jobs();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      foreach (jobs[b][j]) begin
        $display("  open job: bank %0d row %0d %s logged at cycle %0d, victims waiting %b, %0d injections queued",
                 b, jobs[b][j].row, jobs[b][j].kind.name(), jobs[b][j].logged, jobs[b][j].waiting,
                 outstanding_inj[b]);
      end
    end
  endfunction

  function automatic int unsigned jobs_open();
    int unsigned total;
    total = 0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) total += jobs[b].size();
    return total;
  endfunction

endmodule
