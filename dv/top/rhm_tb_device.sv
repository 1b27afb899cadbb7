// Device side: every observed command goes to the reference model's tracker
// and disturbance oracle, flips poison the victim, and refresh injections are
// folded back into mitigations for the per-row comparison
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
  input inj_t inj_i
);

  // Throttle history, index 0 is the cycle that just ended
  logic [NUM_BANKS-1:0] allow_hist[3];
  logic [NUM_BANKS-1:0] stop_hist[3];

  // act_allow measurement window
  bit measure = 1'b0;
  longint unsigned meas_cycles;
  longint unsigned meas_any_low;
  longint unsigned meas_bank_low[NUM_BANKS];

  // Refresh ACTs seen per bank, physical rows, not yet folded into a mitigation
  int unsigned inj_seen[NUM_BANKS][$];
  int unsigned inj_accepted[NUM_BANKS];
  longint unsigned inj_last[NUM_BANKS];
  longint unsigned stale_dropped;
  localparam longint unsigned STALE_CYCLES = 4000;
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

  // REFs per bank since the model's last epoch boundary
  int unsigned refs_since[NUM_BANKS];
  longint unsigned mitigated_at[longint unsigned];

  initial begin
    for (int k = 0; k < 3; k++) begin
      allow_hist[k] = '0;
      stop_hist[k] = '0;
    end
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

  function automatic bit seen_all(input int unsigned bank, input int unsigned list[$]);
    foreach (list[i]) begin
      int found[$];
      found = inj_seen[bank].find_index with (item == list[i]);
      if (found.size() == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Fold the refresh ACTs of one bank into a mitigation once a whole victim
  // set has been seen. At a bank edge the set has fewer rows and can also be
  // part of an inner row's set, so an edge aggressor is taken only when the
  // model holds it at or above N_PRO.
  function automatic void fold(input int unsigned bank, input int unsigned phys_victim);
    int unsigned rank;
    int best;
    int best_est;
    rank = rank_of_bank(bank);
    best = -1;
    best_est = -1;
    for (int d = -int'(blast_now); d <= int'(blast_now); d++) begin
      int a;
      int unsigned list[$];
      int est;
      int logical;
      a = int'(phys_victim) + d;
      if (d == 0 || a < 0 || a >= int'(ROWS_PER_BANK)) continue;
      victims(a, list);
      if (!seen_all(bank, list)) continue;
      logical = rhm_model_logical_row(int'(rank), a);
      est = rhm_model_estimate(int'(rank), int'(bg_of_bank(bank)), int'(ba_of_bank(bank)), logical);
      if (list.size() < 2 * blast_now && est < rhm_model_t_h() / 2) continue;

      // A row the model holds due is the likelier aggressor
      if (rhm_model_is_due(int'(rank), int'(bg_of_bank(bank)), int'(ba_of_bank(bank)), logical) != 0) begin
        est += 1000;
      end
      if (est > best_est) begin
        best_est = est;
        best = a;
      end
    end
    if (best >= 0) begin
      int unsigned list[$];
      int logical;
      int outcome;
      victims(best, list);
      foreach (list[i]) begin
        int found[$];
        found = inj_seen[bank].find_first_index with (item == list[i]);
        inj_seen[bank].delete(found[0]);
      end
      logical = rhm_model_logical_row(int'(rank), best);
      outcome = rhm_model_mitigated(int'(rank), int'(bg_of_bank(bank)), int'(ba_of_bank(bank)),
                                    logical, -1);
      stat_mitigations++;
      mitigated_at[longint'(bank) * ROWS_PER_BANK + logical] = cycle;
      if (outcome == 2) mit_other++;
      else mit_matched++;
    end
  endfunction

  always @(posedge clk_i) begin
    int unsigned bank;
    int events;

    rhm_model_set_cycle(longint'(cycle));

    // The block ignores ACTs from reset until it is enabled, so the model's
    // tracker is held in reset until the enable write
    if (!rst_ni && !rst_q && reset_seen) rhm_model_reset(1);
    rst_q = !rst_ni;

    allow_hist[2] = allow_hist[1];
    allow_hist[1] = allow_hist[0];
    allow_hist[0] = act_allow_i;
    stop_hist[2] = stop_hist[1];
    stop_hist[1] = stop_hist[0];
    stop_hist[0] = act_stop_i;

    if (inj_valid_i && inj_ready_i && inj_i.kind == INJ_REF_ROW) begin
      inj_accepted[bank_index(inj_i.rank, inj_i.bg, inj_i.ba)]++;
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

      events = rhm_model_observe(int'(obs_i.cmd), int'(obs_i.src), int'(obs_i.rank),
                                 int'(obs_i.bg), int'(obs_i.ba), int'(obs_i.row));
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
        int unsigned phys;
        phys = rhm_model_phys_row(int'(obs_i.rank), int'(obs_i.row));

        // Refresh ACTs of one job come close together, so rows left from an
        // old incomplete set are dropped rather than joined to a new one
        if (inj_seen[bank].size() != 0 && cycle > inj_last[bank] + STALE_CYCLES) begin
          stale_dropped += inj_seen[bank].size();
          inj_seen[bank].delete();
        end
        inj_last[bank] = cycle;
        inj_seen[bank].push_back(phys);
        fold(bank, phys);
      end
    end

    if (measure && rst_ni) begin
      meas_cycles++;
      if (~&act_allow_i) meas_any_low++;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (!act_allow_i[b]) meas_bank_low[b]++;
      end
    end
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

  // Refresh ACTs left over that formed no whole victim set
  function automatic int unsigned leftover();
    int unsigned total;
    total = 0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) total += inj_seen[b].size();
    return total + stale_dropped;
  endfunction

  function automatic void clear_leftover();
    for (int unsigned b = 0; b < NUM_BANKS; b++) inj_seen[b].delete();
  endfunction

endmodule
