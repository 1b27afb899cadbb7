// rhm_epoch against a cycle model of the tracker specification
//
// TB_TEST picks the traffic (ref_mix, self_refresh, postpone, failsafe,
// reset), +seed=N the random stream. Every output is compared every cycle.

`define TB_STRING(text) `"text`"
`ifndef TB_TEST
`define TB_TEST ref_mix
`endif

module tb_rhm_epoch;

  import rhm_cfg_pkg::*;
  import rhm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_ni;
  logic obs_valid;
  obs_t obs;
  static_cfg_t cfg;
  logic cold_boot_exit;
  loss_vec_t loss;
  logic cache_scrub = 1'b0;
  epoch_info_t epoch_info;
  err_vec_t err;
  stat_vec_t stat;

  always #5 clk = ~clk;

  rhm_epoch dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .obs_valid_i     (obs_valid),
      .obs_i           (obs),
      .cfg_i           (cfg),
      .cold_boot_exit_i(cold_boot_exit),
      .loss_i          (loss),
      .cache_scrub_i   (cache_scrub),
      .epoch_o         (epoch_info),
      .err_o           (err),
      .stat_o          (stat)
  );

  // Reference model state
  int unsigned m_count[NUM_BANKS];
  bit m_reached[NUM_BANKS];
  bit m_boundary;
  epoch_t m_epoch;
  bit m_sr[NUM_RANKS];
  bit m_pd[NUM_RANKS];
  longint unsigned m_timer[NUM_RANKS];
  bit m_postpone_err;
  bit m_fs;
  bit m_fs_reset_only;
  int unsigned m_fs_boundaries;
  bit m_fs_stat;
  bit m_seen_drop;
  bit m_fs_err;
  bit m_first_cycle;
  bit m_scrub_q;
  bit m_boundary_hist[2];
  bit m_entry_prev;

  string test_name;
  int unsigned seed;
  int unsigned cycles;
  int unsigned errors;
  int unsigned boundaries;
  int unsigned postpone_errs;
  int unsigned sr_refs;
  int unsigned failsafe_exits;
  int unsigned kept_losses;
  int unsigned dropped_again;
  int unsigned cold_exits;
  int unsigned cold_ignored;
  int unsigned resets;
  int unsigned first_cycle_refs;
  int unsigned held_refs;

  function automatic void model_reset();
    foreach (m_count[bank]) begin
      m_count[bank]   = 0;
      m_reached[bank] = 1'b0;
    end
    m_boundary = 1'b0;
    m_epoch = '0;
    foreach (m_sr[rank]) begin
      m_sr[rank] = 1'b0;
      m_pd[rank] = 1'b0;
      m_timer[rank] = 0;
    end
    m_postpone_err = 1'b0;
    m_fs = 1'b1;
    m_fs_reset_only = 1'b1;
    m_fs_boundaries = 0;
    m_fs_stat = 1'b0;
    m_seen_drop = 1'b0;
    m_fs_err = 1'b0;
    m_first_cycle = 1'b1;
    m_scrub_q = 1'b0;
    m_boundary_hist = '{1'b0, 1'b0};
    m_entry_prev = 1'b0;
  endfunction

  function automatic bit covers(int unsigned bank, obs_t cmd);
    bank_addr_t addr;
    addr = bank_addr_t'(bank);
    if (NUM_RANKS > 1 && addr.rank != cmd.rank) return 1'b0;
    if (cmd.cmd == CMD_REFAB) return 1'b1;
    return (cmd.cmd == CMD_REFSB) && (addr.ba == cmd.ba);
  endfunction

  // One cycle of the specification: the outputs of the next cycle from the
  // state and the inputs of this one
  function automatic void model_step();
    int unsigned target;
    bit all_reached;
    bit is_ref;
    bit hold;
    bit entry_now;
    longint unsigned limit;

    target = (cfg.refs_per_epoch == 0) ? 1 : cfg.refs_per_epoch;
    is_ref = obs_valid && (obs.cmd inside {CMD_REFAB, CMD_REFSB});

    // In fail-safe mode no REF counts from a boundary cycle until the
    // cache's scrub pass has ended, its level seen through a flop
    hold = m_fs && (m_scrub_q || m_boundary || m_boundary_hist[0] || m_boundary_hist[1]);
    if (is_ref && hold) held_refs++;

    // Epoch boundary: every bank has its REFs since the last boundary. A
    // bank is judged against the target at each of its REFs.
    all_reached = 1'b1;
    foreach (m_reached[bank]) if (!m_reached[bank]) all_reached = 1'b0;
    if (m_boundary) begin
      foreach (m_count[bank]) begin
        m_count[bank]   = 0;
        m_reached[bank] = 1'b0;
      end
    end
    if (is_ref) begin
      foreach (m_count[bank]) begin
        bank_addr_t addr;
        addr = bank_addr_t'(bank);
        if (covers(bank, obs) && !m_sr[addr.rank] && !hold) begin
          m_count[bank]++;
          if (m_count[bank] >= target) m_reached[bank] = 1'b1;
        end
      end
    end

    // Postponement
    limit = longint'(cfg.postpone_max + 1) * longint'(cfg.trefi);
    m_postpone_err = 1'b0;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      bit active;
      active = cfg.enable && (cfg.trefi != 0) && !m_sr[rank];
      if (active && m_timer[rank] == limit) m_postpone_err = 1'b1;
      if (!active || (is_ref && (NUM_RANKS == 1 || obs.rank == rank))) begin
        m_timer[rank] = 0;
      end else begin
        m_timer[rank]++;
      end
    end

    // Fail-safe
    m_fs_stat = (loss != '0) || m_first_cycle;
    // The seen state is dropped on entry, and again only for a cache loss
    // with no drop in this cycle or the one before
    entry_now = m_seen_drop;
    m_seen_drop = ((loss != '0) && !m_fs) || (loss[LOSS_RCC] && !entry_now && !m_entry_prev) ||
        m_first_cycle;
    m_entry_prev = entry_now;
    if ((loss != '0) && m_fs && !loss[LOSS_RCC]) kept_losses++;
    if (loss[LOSS_RCC] && m_fs && !entry_now && !m_entry_prev) dropped_again++;
    m_fs_err  = (loss != '0);
    if (loss != '0) begin
      m_fs = 1'b1;
      m_fs_reset_only = 1'b0;
      m_fs_boundaries = 0;
    end else if (m_fs && m_boundary) begin
      m_fs_boundaries++;
      if (m_fs_boundaries == 2) begin
        m_fs = 1'b0;
        failsafe_exits++;
      end
    end else if (m_fs && m_fs_reset_only && cold_boot_exit) begin
      m_fs = 1'b0;
      cold_exits++;
    end else if (m_fs && cold_boot_exit) begin
      cold_ignored++;
    end
    m_first_cycle = 1'b0;

    // Self-refresh and power-down levels
    if (obs_valid) begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        if (NUM_RANKS == 1 || obs.rank == rank) begin
          case (obs.cmd)
            CMD_SRE: m_sr[rank] = 1'b1;
            CMD_SRX: m_sr[rank] = 1'b0;
            CMD_PDE: m_pd[rank] = 1'b1;
            CMD_PDX: m_pd[rank] = 1'b0;
            default: ;
          endcase
        end
      end
    end

    m_scrub_q = cache_scrub;
    m_boundary_hist[1] = m_boundary_hist[0];
    m_boundary_hist[0] = m_boundary;
    m_boundary = !m_boundary && all_reached;
    if (m_boundary) m_epoch++;
  endfunction

  task automatic check(string what, longint got, longint expected);
    if (got !== expected) begin
      errors++;
      if (errors < 20) begin
        $display("ERROR cycle %0d: %s is %0d, expected %0d", cycles, what, got, expected);
      end
    end
  endtask

  // Compare, then advance the model, at every clock edge
  always @(posedge clk) begin
    if (!rst_ni) begin
      model_reset();
    end else begin
      check("epoch", epoch_info.epoch, m_epoch);
      check("boundary", epoch_info.boundary, m_boundary);
      check("failsafe", epoch_info.failsafe, m_fs);
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        check("self_refresh", epoch_info.self_refresh[rank], m_sr[rank]);
        check("power_down", epoch_info.power_down[rank], m_pd[rank]);
      end
      check("ERR_REF_POSTPONE", err[ERR_REF_POSTPONE], m_postpone_err);
      check("ERR_FAILSAFE", err[ERR_FAILSAFE], m_fs_err);
      check("STAT_FAILSAFE", stat[STAT_FAILSAFE], m_fs_stat);
      check("failsafe_entry", epoch_info.failsafe_entry, m_seen_drop);
      check("STAT_EPOCH", stat[STAT_EPOCH], m_boundary);
      check("other err bits", err & ~((1 << ERR_REF_POSTPONE) | (1 << ERR_FAILSAFE)), 0);
      check("other stat bits", stat & ~((1 << STAT_FAILSAFE) | (1 << STAT_EPOCH)), 0);
      if (m_boundary) boundaries++;
      if (m_postpone_err) postpone_errs++;
      if (obs_valid && obs.cmd inside {CMD_REFAB, CMD_REFSB} && m_sr[obs.rank]) sr_refs++;
      model_step();
    end
  end

  // Stimulus
  int unsigned sr_pct;
  int unsigned ref_gap;
  int unsigned ref_wait[NUM_RANKS];

  function automatic obs_t random_cmd();
    obs_t cmd;
    int unsigned pick;
    cmd = '0;
    cmd.rank = rank_t'($urandom);
    cmd.bg = bg_t'($urandom);
    cmd.ba = ba_t'($urandom);
    cmd.row = row_t'($urandom);
    cmd.src = SRC_DEMAND;
    pick = $urandom_range(99);
    if (pick < 30) cmd.cmd = CMD_REFAB;
    else if (pick < 65) cmd.cmd = CMD_REFSB;
    else if (pick < 80) cmd.cmd = CMD_ACT;
    else if (pick < 90) cmd.cmd = CMD_PRE;
    else if (pick < 90 + sr_pct / 2) cmd.cmd = CMD_SRE;
    else if (pick < 90 + sr_pct) cmd.cmd = CMD_SRX;
    else if (pick < 96) cmd.cmd = ($urandom_range(1) != 0) ? CMD_PDE : CMD_PDX;
    else cmd.cmd = ($urandom_range(1) != 0) ? CMD_RFMAB : CMD_RFMSB;
    return cmd;
  endfunction

  task automatic drive_idle();
    obs_valid <= 1'b0;
    obs <= '0;
    loss <= '0;
    cold_boot_exit <= 1'b0;
  endtask


  // Static registers change only while the block is disabled
  task automatic set_cfg(int unsigned refs, int unsigned trefi, int unsigned postpone_max);
    @(posedge clk);
    #1;
    cfg.enable = 1'b0;
    drive_idle();
    @(posedge clk);
    #1;
    cfg.refs_per_epoch = REF_CNT_W'(refs);
    cfg.trefi = TREFI_W'(trefi);
    cfg.postpone_max = 4'(postpone_max);
    @(posedge clk);
    #1;
    cfg.enable = 1'b1;
  endtask

  task automatic do_reset(int unsigned length);
    rst_ni <= 1'b0;
    repeat (length) @(posedge clk);
    #1;
    rst_ni <= 1'b1;
    resets++;
  endtask

  task automatic run_cycles(int unsigned count, int unsigned obs_pct, int unsigned loss_ppm,
                            int unsigned cold_ppm);
    repeat (count) begin
      @(posedge clk);
      #1;
      obs_valid <= ($urandom_range(99) < obs_pct);
      obs <= random_cmd();
      loss <= ($urandom_range(
          999999
      ) < loss_ppm) ? loss_vec_t'(1 << $urandom_range(
          NUM_LOSS - 1
      )) : '0;
      cold_boot_exit <= ($urandom_range(999999) < cold_ppm);
    end
  endtask

  // Postponement traffic: REFs to each rank at gaps around the limit
  task automatic run_postpone(int unsigned count);
    longint unsigned limit;
    limit = longint'(cfg.postpone_max + 1) * longint'(cfg.trefi);
    foreach (ref_wait[rank]) ref_wait[rank] = $urandom_range(32'(limit) + 3, 1);
    repeat (count) begin
      int unsigned due_rank;
      @(posedge clk);
      #1;
      obs_valid <= 1'b0;
      loss <= '0;
      cold_boot_exit <= 1'b0;
      due_rank = NUM_RANKS;
      foreach (ref_wait[rank]) begin
        if (ref_wait[rank] > 0) ref_wait[rank]--;
        if (ref_wait[rank] == 0 && due_rank == NUM_RANKS) due_rank = rank;
      end
      if (due_rank < NUM_RANKS) begin
        obs_t cmd;
        cmd = '0;
        cmd.cmd = ($urandom_range(3) == 0) ? CMD_REFSB : CMD_REFAB;
        cmd.rank = rank_t'(due_rank);
        cmd.ba = ba_t'($urandom);
        // An occasional self-refresh spell instead of a REF
        if ($urandom_range(19) == 0) cmd.cmd = CMD_SRE;
        else if (m_sr[due_rank]) cmd.cmd = CMD_SRX;
        obs_valid <= 1'b1;
        obs <= cmd;
        ref_wait[due_rank] = $urandom_range(32'(limit) + 3, 1);
      end
    end
  endtask

  // Scrub level of the row-count cache: high from two cycles after each
  // boundary for up to scrub_max cycles, as the cache's scrub pass
  int unsigned scrub_max = 0;
  int unsigned scrub_delay = 0;
  int unsigned scrub_left = 0;

  always @(posedge clk) begin
    #1;
    if (!rst_ni) begin
      scrub_delay = 0;
      scrub_left = 0;
    end else if (epoch_info.boundary && scrub_max != 0) begin
      scrub_delay = 3;
    end
    if (scrub_delay != 0 && --scrub_delay == 0) scrub_left = $urandom_range(scrub_max, 1);
    cache_scrub <= scrub_left != 0 && scrub_delay == 0;
    if (scrub_left != 0 && scrub_delay == 0) scrub_left--;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish");
  end

  always @(posedge clk) cycles++;

  initial begin
    test_name = `TB_STRING(`TB_TEST);
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.refs_per_epoch = REF_CNT_W'(6);
    cfg.trefi = TREFI_W'(40);
    cfg.postpone_max = 4'd4;
    sr_pct = 0;
    drive_idle();
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_ni <= 1'b1;

    case (test_name)
      "ref_mix": begin
        // Long postponement limit so that only epoch counting is exercised
        set_cfg(6, 60000, 4);
        run_cycles(20000, 40, 0, 0);
        set_cfg(1, 60000, 4);
        run_cycles(3000, 60, 0, 0);
        set_cfg(0, 60000, 4);
        run_cycles(3000, 60, 0, 0);
        set_cfg(13, 60000, 4);
        run_cycles(20000, 70, 0, 0);
      end
      "self_refresh": begin
        set_cfg(6, 60000, 4);
        sr_pct = 6;
        run_cycles(40000, 50, 0, 0);
      end
      "postpone": begin
        for (int round = 0; round < 8; round++) begin
          set_cfg(6, $urandom_range(40, 3), $urandom_range(5));
          run_postpone(8000);
        end
        cfg.enable = 1'b0;
        run_postpone(2000);
        set_cfg(6, 0, 4);
        run_postpone(2000);
      end
      "failsafe": begin
        scrub_max = 40;
        set_cfg(6, 60000, 4);
        // Reset fail-safe left by cold boot, then losses and boundaries
        run_cycles(200, 50, 0, 0);
        run_cycles(2000, 50, 0, 5000);
        for (int round = 0; round < 6; round++) begin
          do_reset($urandom_range(4, 1));
          run_cycles(3000, 50, 300, 2000);
        end
        run_cycles(30000, 50, 200, 1000);
        // Losses of every kind while fail-safe is on
        for (int kind = 0; kind < NUM_LOSS; kind++) begin
          loss <= loss_vec_t'(1);
          @(posedge clk);
          #1;
          loss <= '0;
          run_cycles($urandom_range(20, 2), 50, 0, 0);
          loss <= loss_vec_t'(1 << kind);
          @(posedge clk);
          #1;
          loss <= '0;
          run_cycles($urandom_range(200, 20), 50, 0, 0);
        end
        // Cold boot after a loss leaves fail-safe on
        for (int round = 0; round < 4; round++) begin
          do_reset(2);
          run_cycles($urandom_range(20, 1), 0, 0, 0);
          loss <= loss_vec_t'(1 << $urandom_range(NUM_LOSS - 1));
          @(posedge clk);
          #1;
          loss <= '0;
          run_cycles($urandom_range(5, 1), 0, 0, 0);
          cold_boot_exit <= 1'b1;
          @(posedge clk);
          #1;
          cold_boot_exit <= 1'b0;
          run_cycles(300, 50, 0, 0);
        end
      end
      "reset": begin
        scrub_max = 20;
        set_cfg(6, 200, 1);
        for (int round = 0; round < 40; round++) begin
          run_cycles($urandom_range(3000, 1), 60, 200, 500);
          // Reset in mid-traffic, then a REF in the first cycle after it
          rst_ni <= 1'b0;
          obs_valid <= 1'b1;
          repeat ($urandom_range(3, 1)) @(posedge clk);
          #1;
          rst_ni <= 1'b1;
          obs_valid <= 1'b1;
          obs.cmd <= CMD_REFAB;
          obs.rank <= rank_t'($urandom);
          first_cycle_refs++;
          resets++;
        end
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    drive_idle();
    repeat (5) @(posedge clk);
    $display(
        "%s seed %0d: %0d cycles, %0d boundaries, %0d postponement errors, %0d REFs in self-refresh, %0d fail-safe exits at boundaries, %0d cold-boot exits, %0d resets, %0d losses in fail-safe that keep the seen state, %0d cache losses in it, %0d REFs held for the cache's scrub",
        test_name, seed, cycles, boundaries, postpone_errs, sr_refs, failsafe_exits, cold_exits,
        resets, kept_losses, dropped_again, held_refs);
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    case (test_name)
      "ref_mix": if (boundaries < 100) $fatal(1, "FAIL: too few boundaries");
      "self_refresh": if (sr_refs < 100 || boundaries < 20) $fatal(1, "FAIL: weak coverage");
      "postpone": if (postpone_errs < 20) $fatal(1, "FAIL: too few postponement errors");
      "failsafe":
      if (failsafe_exits < 3 || cold_exits < 1 || cold_ignored < 4 || kept_losses < 3 ||
          dropped_again < 1 || held_refs < 20) begin
        $fatal(1, "FAIL: weak coverage");
      end
      "reset": if (resets < 40) $fatal(1, "FAIL: too few resets");
      default: ;
    endcase
    $display("PASS tb_rhm_epoch");
    $finish;
  end

endmodule
