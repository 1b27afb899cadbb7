// Tests aimed at the logic restructured for timing

// APB transfers of our own, back to back and with any strobes
// We drive the bus here with blocking assignments at falling edges, rather
// than through the master, because under Verilator a request handed to the
// master in the cycle of the last completion lost its setup phase, and so
// did our own nonblocking drive of two transfers in one time step. The
// first transfer takes the master's bus semaphore and switches the bus over.
// A transfer with at_once set, called right after the last one returned,
// starts in the cycle after its completion.
bit apb_held = 1'b0;
time apb_returned_at = 0;

task automatic apb_release();
  if (apb_held) begin
    apb_own = 1'b0;
    apb_held = 1'b0;
    u_apb.bus.put(1);
  end
endtask

task automatic apb_strobed(input bit write, input int unsigned addr, input int unsigned wdata,
                           input logic [3:0] strobe, output int unsigned rdata, output bit slverr,
                           input bit at_once);
  int unsigned waits;
  if (!apb_held) begin
    u_apb.bus.get(1);
    @(negedge clk);
    apb_own = 1'b1;
    apb_held = 1'b1;
  end else if (!at_once || $time != apb_returned_at) begin
    @(negedge clk);
  end

  // Setup, then access until PREADY
  own_psel = 1'b1;
  own_penable = 1'b0;
  own_pwrite = write;
  own_paddr = APB_ADDR_W'(addr);
  own_pwdata = write ? APB_DATA_W'(wdata) : APB_DATA_W'($urandom);
  own_pstrb = write ? strobe : 4'h0;
  own_pprot = 3'($urandom);
  @(posedge clk);
  @(negedge clk);
  own_penable = 1'b1;
  waits = 0;
  do begin
    @(posedge clk);
    waits++;
    if (waits > 64) begin
      fail($sformatf("APB access to %h never completed", addr));
      break;
    end
  end while (!pready);
  rdata = prdata;
  slverr = pslverr;
  @(negedge clk);
  own_psel = 1'b0;
  own_penable = 1'b0;
  apb_returned_at = $time;
endtask

// Write with a known outcome
task automatic apb_write_expect(input int unsigned addr, input int unsigned wdata,
                                input logic [3:0] strobe, input bit error, input bit at_once);
  int unsigned rdata;
  bit slverr;
  apb_strobed(1'b1, addr, wdata, strobe, rdata, slverr, at_once);
  if (slverr != error) begin
    fail($sformatf("APB write of %h with strobes %b to %h: PSLVERR %0b, expected %0b", wdata,
                   strobe, addr, slverr, error));
  end
endtask

task automatic apb_read_expect(input int unsigned addr, input int unsigned expected,
                               input bit at_once);
  int unsigned rdata;
  bit slverr;
  apb_strobed(1'b0, addr, 0, 4'h0, rdata, slverr, at_once);
  if (slverr || rdata != expected) begin
    fail($sformatf("APB read of %h: %h (PSLVERR %0b), expected %h", addr, rdata, slverr,
                   expected));
  end
endtask

function automatic int unsigned strobe_merge(input int unsigned old_value,
                                             input int unsigned wdata, input logic [3:0] strobe);
  int unsigned merged;
  merged = old_value;
  for (int lane = 0; lane < 4; lane++) begin
    if (strobe[lane]) merged = (merged & ~(32'hFF << (8 * lane))) | (wdata & (32'hFF << (8 * lane)));
  end
  return merged;
endfunction

// Observed ACTs
longint unsigned observed_acts = 0;

always @(posedge clk) begin
  if (obs_valid && obs.cmd == CMD_ACT) observed_acts++;
end

// Event log model
// It follows the register document: the first access cycle of a LOG_POP read
// takes the oldest entry, the completing edge removes it, and an event that
// finds 16 entries (or comes in the first cycle after reset) is dropped, even
// when a pop completes on the same edge.
localparam int unsigned LOG_ENTRIES = 16;
localparam int unsigned REG_LOG_LEVEL = 'h30C;

bit log_check_on = 1'b0;
log_evt_t log_model[$];
logic [31:0] log_dropped_model;
logic [31:0] log_row_model;
bit log_first_cycle;
int unsigned log_phase;
int unsigned log_addr;
bit log_write;
logic [3:0] log_strobe;
logic [31:0] log_rdata;
bit log_error;
bit log_pop_due;
bit log_in_map;
longint unsigned log_events;
longint unsigned log_pops;
longint unsigned log_drops;
longint unsigned log_empty_reads;
longint unsigned log_transfers_checked;
longint unsigned log_event_in_pop;
longint unsigned log_drop_at_pop;
longint unsigned log_clear_at_drop;
longint unsigned log_close_events;
longint unsigned log_last_event_at;
int unsigned log_level_peak;

function automatic logic [31:0] log_pop_word(input log_evt_t entry);
  return (32'd1 << 31) | (32'(entry.kind) << 24) | (32'(entry.bank) << 16) | 32'(entry.count);
endfunction

always @(posedge clk) begin
  if (log_check_on) begin
    if (!rst_n) begin
      log_model.delete();
      log_dropped_model = 0;
      log_row_model = 0;
      log_phase = 0;
      log_first_cycle = 1'b1;
    end else begin
      bit ready_expected;
      bit pop;
      bit cleared;
      bit full;
      ready_expected = psel && penable && log_phase == 2;
      if (pready !== ready_expected) begin
        fail_once("log_pready", $sformatf("PREADY %b, expected %b", pready, ready_expected));
      end
      pop = 1'b0;
      cleared = 1'b0;

      // Transfer phases
      if (psel && (!penable || log_phase == 0)) begin
        log_addr = int'(paddr);
        log_write = pwrite;
        log_strobe = pstrb;
        log_phase = 1;
      end else if (psel && penable && log_phase == 1) begin
        log_in_map = log_addr >= REG_LOG_POP && log_addr < REG_LOG_POP + 16;
        log_error = 1'b0;
        log_rdata = 0;
        log_pop_due = 1'b0;
        if (log_in_map) begin
          if (log_addr % 4 != 0) begin
            log_error = 1'b1;
          end else if (log_write) begin
            log_error = log_addr != REG_LOG_DROPPED;
          end else begin
            case (log_addr)
              REG_LOG_POP: begin
                if (log_model.size() != 0) begin
                  log_rdata = log_pop_word(log_model[0]);
                  log_pop_due = 1'b1;
                end
              end
              REG_LOG_ROW: log_rdata = log_row_model;
              REG_LOG_DROPPED: log_rdata = log_dropped_model;
              default: log_rdata = 32'(log_model.size());
            endcase
          end
        end
        if (u_dut.log_valid && log_in_map && !log_write && log_addr == REG_LOG_POP) begin
          log_event_in_pop++;
        end
        log_phase = 2;
      end else if (ready_expected) begin
        log_phase = 0;
        if (log_in_map) begin
          log_transfers_checked++;
          if (pslverr !== log_error) begin
            fail($sformatf("PSLVERR %b on a %s of %h, expected %b", pslverr,
                           log_write ? "write" : "read", log_addr, log_error));
          end
          if (!log_write && prdata !== log_rdata) begin
            fail($sformatf("read of %h returned %h, the log model has %h", log_addr, prdata,
                           log_rdata));
          end
          if (!log_write && !log_error && log_addr == REG_LOG_POP) begin
            if (log_pop_due) begin
              log_row_model = (32'd1 << 31) | 32'(log_model[0].row);
              pop = 1'b1;
            end else begin
              log_row_model = 0;
              log_empty_reads++;
            end
            if (u_dut.log_valid) log_event_in_pop++;
          end
          if (log_write && !log_error && log_addr == REG_LOG_DROPPED && log_strobe != 0) begin
            log_dropped_model = 0;
            cleared = 1'b1;
          end
        end
      end

      // Events
      full = log_model.size() == LOG_ENTRIES || log_first_cycle;
      log_first_cycle = 1'b0;
      if (pop) begin
        void'(log_model.pop_front());
        log_pops++;
      end
      if (u_dut.log_valid) begin
        log_events++;
        if (cycle <= log_last_event_at + 3) log_close_events++;
        log_last_event_at = cycle;
        if (full) begin
          log_drops++;
          if (pop) log_drop_at_pop++;
          if (cleared) log_clear_at_drop++;
          else if (log_dropped_model != '1) log_dropped_model++;
        end else begin
          log_model.push_back(u_dut.log_evt);
        end
      end
      if (log_model.size() > log_level_peak) log_level_peak = log_model.size();
    end
  end
end

// Hammered rows, two per bank at a time
int unsigned log_rows_left = 0;

task automatic log_hammer_stream(input int unsigned pairs_per_bank, input int unsigned first_row);
  int unsigned t_h;
  t_h = knobs.t_rh / 2 - knobs.slack;
  log_rows_left = pairs_per_bank;
  for (int unsigned k = 0; k < pairs_per_bank; k++) begin
    for (int unsigned n = 0; n < t_h + 2; n++) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          host_q.push_back(make_req(b, first_row + 211 * k + 97 * j + 7 * b,
                                    $urandom % knobs.col_limit, chance(30)));
        end
      end
      while (host_q.size() > 48) @(posedge clk);
    end
    log_rows_left--;
  end
endtask

// One step of a log burst
int unsigned irq_enable_model = 0;
longint unsigned stat_clears_checked = 0;
longint unsigned stat_keeps_checked = 0;

task automatic log_burst_step(input bit at_once);
  int unsigned rdata;
  int unsigned count_before;
  int unsigned data;
  bit slverr;
  logic [3:0] strobe;
  int unsigned pick;
  pick = $urandom % 100;
  strobe = 4'($urandom);
  data = $urandom;
  if (pick < 45) begin
    apb_strobed(1'b0, REG_LOG_POP, 0, 4'h0, rdata, slverr, at_once);
    apb_strobed(1'b0, REG_LOG_ROW, 0, 4'h0, rdata, slverr, 1'b1);
  end else if (pick < 52) begin
    apb_strobed(1'b0, REG_LOG_LEVEL, 0, 4'h0, rdata, slverr, at_once);
  end else if (pick < 58) begin
    apb_strobed(1'b0, REG_LOG_DROPPED, 0, 4'h0, rdata, slverr, at_once);
  end else if (pick < 66) begin
    apb_strobed(1'b1, REG_LOG_DROPPED, data, strobe, rdata, slverr, at_once);
  end else if (pick < 70) begin
    int unsigned addresses[3] = '{REG_LOG_POP, REG_LOG_ROW, REG_LOG_LEVEL};
    apb_strobed(1'b1, addresses[$urandom % 3], data, strobe, rdata, slverr, at_once);
  end else if (pick < 73) begin
    apb_strobed(1'b0, REG_LOG_POP + 1 + $urandom % 3, 0, 4'h0, rdata, slverr, at_once);
  end else if (pick < 86) begin
    // ACT statistic kept or cleared
    longint unsigned acts_at_clear;
    apb_strobed(1'b0, reg_stat(0), 0, 4'h0, count_before, slverr, at_once);
    if (strobe == 0 || chance(30)) begin
      apb_strobed(1'b1, reg_stat(0), data, 4'h0, rdata, slverr, 1'b1);
      apb_strobed(1'b0, reg_stat(0), 0, 4'h0, rdata, slverr, 1'b1);
      stat_keeps_checked++;
      if (slverr || rdata < count_before) begin
        fail($sformatf("ACT statistic read %0d after a write without strobes, %0d before", rdata,
                       count_before));
      end
    end else begin
      apb_strobed(1'b1, reg_stat(0), data, strobe, rdata, slverr, 1'b1);
      acts_at_clear = observed_acts;
      apb_strobed(1'b0, reg_stat(0), 0, 4'h0, rdata, slverr, 1'b1);
      stat_clears_checked++;
      // ACTs still in the tracker's stages at the clear count after it
      if (slverr || longint'(rdata) > observed_acts - acts_at_clear + 8) begin
        fail($sformatf("ACT statistic read %0d right after a clear with strobes %b (%0d before, %0d ACTs since)",
                       rdata, strobe, count_before, observed_acts - acts_at_clear));
      end
    end
  end else begin
    apb_strobed(1'b1, REG_IRQ_ENABLE, data, strobe, rdata, slverr, at_once);
    irq_enable_model = strobe_merge(irq_enable_model, data, strobe) & 'hFFF;
    apb_strobed(1'b0, REG_IRQ_ENABLE, 0, 4'h0, rdata, slverr, 1'b1);
    if (slverr || rdata != irq_enable_model) begin
      fail($sformatf("IRQ_ENABLE reads %h after a write of %h with strobes %b, expected %h", rdata,
                     data, strobe, irq_enable_model));
    end
  end
endtask

// Back-to-back reads of the event log while it fills and overflows, with
// partial writes to the registers around it in the same bursts
task automatic test_regs_log_burst();
  longint unsigned end_cycle;
  int unsigned rdata;
  bit slverr;
  knobs.t_rh = 128;
  knobs.slack = 10;
  knobs.t_g = 24;
  knobs.refs_per_epoch = 16;
  knobs.timing.refi = 800;
  knobs.timing.rc = 10;
  knobs.timing.ras = 6;
  knobs.timing.rp = 4;
  knobs.traffic = TRAFFIC_HOT;
  knobs.traffic_percent = 15;
  knobs.col_limit = 8;
  device_threshold = T_RH_DEFAULT;
  watchdog_limit = 400_000;
  add_hot_groups(1, 9);
  log_check_on = 1'b1;
  start_env(1'b1);
  apb_write_expect(REG_IRQ_ENABLE, 0, 4'hF, 1'b0, 1'b0);
  apb_release();
  irq_enable_model = 0;

  // Bursts under hot-row events
  fork
    log_hammer_stream(12, 300);
  join_none
  wait_cycles(100);
  while (log_rows_left != 0) begin
    int unsigned mode;
    mode = $urandom % 5;
    if (mode == 0) begin
      // Overflow, then bursts
      longint unsigned drops_before;
      drops_before = log_drops;
      end_cycle = cycle + 6_000;
      while ((log_model.size() < LOG_ENTRIES || log_drops == drops_before) &&
             cycle < end_cycle && log_rows_left != 0) begin
        @(posedge clk);
      end
      repeat (urange(2, 6)) begin
        int unsigned steps;
        steps = urange(8, 24);
        for (int unsigned k = 0; k < steps; k++) log_burst_step(k != 0);
        wait_cycles(urange(0, 120));
      end
    end else if (mode == 1) begin
      // Back-to-back pops
      int unsigned rdata;
      bit slverr;
      int unsigned steps;
      steps = urange(60, 200);
      for (int unsigned k = 0; k < steps; k++) begin
        apb_strobed(1'b0, REG_LOG_POP, 0, 4'h0, rdata, slverr, k != 0);
        if (rdata[31]) apb_strobed(1'b0, REG_LOG_ROW, 0, 4'h0, rdata, slverr, 1'b1);
      end
    end else if (mode == 2 || mode == 4) begin
      // A drop from the full log starts pops or clears of LOG_DROPPED back
      // to back, so that the next events of its cluster meet them
      int unsigned rdata;
      bit slverr;
      apb_strobed(1'b0, REG_LOG_LEVEL, 0, 4'h0, rdata, slverr, 1'b0);
      end_cycle = cycle + 4_000;
      while (cycle < end_cycle && log_rows_left != 0) begin
        longint unsigned drops_before;
        drops_before = log_drops;
        @(posedge clk);
        if (log_drops != drops_before) begin
          // The events of a cluster come three cycles apart, so a delay of
          // 0 to 2 cycles puts them on each phase of the pops
          repeat ($urandom % 3) @(posedge clk);
          if (chance(50)) begin
            for (int unsigned k = 0; k < 6; k++) begin
              apb_strobed(1'b0, REG_LOG_POP, 0, 4'h0, rdata, slverr, 1'b1);
            end
          end else begin
            for (int unsigned k = 0; k < 4; k++) begin
              apb_strobed(1'b1, REG_LOG_DROPPED, $urandom, 4'(urange(1, 15)), rdata, slverr, 1'b1);
            end
            apb_strobed(1'b0, REG_LOG_DROPPED, 0, 4'h0, rdata, slverr, 1'b1);
          end
        end
      end
    end else begin
      // Mixed bursts
      repeat (urange(4, 10)) begin
        int unsigned steps;
        steps = urange(4, 16);
        for (int unsigned k = 0; k < steps; k++) log_burst_step(k != 0);
        wait_cycles(urange(0, 60));
      end
    end
    apb_release();
  end

  // Drain and empty reads
  end_cycle = cycle + 20_000;
  while (cycle < end_cycle && (host_q.size() != 0 || log_model.size() != 0)) begin
    for (int unsigned k = 0; k < 12; k++) log_burst_step(k != 0);
    wait_cycles(urange(20, 200));
  end
  apb_strobed(1'b0, REG_LOG_POP, 0, 4'h0, rdata, slverr, 1'b0);
  apb_strobed(1'b0, REG_LOG_POP, 0, 4'h0, rdata, slverr, 1'b1);
  apb_strobed(1'b0, REG_LOG_ROW, 0, 4'h0, rdata, slverr, 1'b1);
  apb_strobed(1'b1, REG_LOG_DROPPED, 0, 4'h4, rdata, slverr, 1'b1);
  apb_strobed(1'b0, REG_LOG_DROPPED, 0, 4'h0, rdata, slverr, 1'b1);
  apb_release();

  // Partial threshold writes, away from a boundary
  wait_boundaries(1, 100_000);
  wait_epoch_progress(2);
  begin
    int unsigned t_h;
    apb_write_expect(REG_T_RH, 'h0000_01F4, 4'h1, 1'b0, 1'b0);  // 0x0F4: 244
    apb_write_expect(REG_T_RH, 'h0000_0100, 4'h2, 1'b0, 1'b1);  // 0x1F4: 500
    apb_write_expect(REG_T_RH, 'h0000_0200, 4'h2, 1'b1, 1'b1);  // 0x2F4 has a bit outside [8:0]
    apb_write_expect(REG_T_RH, 'h00FF_0000, 4'h4, 1'b1, 1'b1);
    apb_write_expect(REG_T_RH, 'hFFFF_FFFF, 4'h0, 1'b0, 1'b1);  // merges to 500
    apb_read_expect(REG_T_RH, 500, 1'b1);
    apb_write_expect(REG_T_RH, 'hFFFF_FF00, 4'h1, 1'b0, 1'b1);  // 0x100: 256
    apb_write_expect(REG_SLACK, 'h0000_0100, 4'h2, 1'b1, 1'b1);
    apb_write_expect(REG_SLACK, 'hAAAA_AA0C, 4'h1, 1'b0, 1'b1);  // 12
    apb_write_expect(REG_T_G, 'h0000_0000, 4'h1, 1'b1, 1'b1);
    apb_write_expect(REG_T_G, 'h1234_5628, 4'h1, 1'b0, 1'b1);  // 40
    apb_write_expect(REG_N_PRO, 'h0000_0100, 4'h2, 1'b1, 1'b1);
    apb_write_expect(REG_N_PRO, 'h0000_0132, 4'h1, 1'b0, 1'b1);  // 50
    apb_write_expect(REG_BLAST, 'h0000_0003, 4'h1, 1'b1, 1'b1);
    apb_write_expect(REG_BLAST, 'h0000_0001, 4'h1, 1'b0, 1'b1);
    apb_write_expect(REG_BLAST, 'hFFFF_FF02, 4'h1, 1'b0, 1'b1);
    apb_read_expect(REG_T_RH, 256, 1'b1);
    apb_read_expect(REG_SLACK, 12, 1'b1);
    apb_read_expect(REG_T_G, 40, 1'b1);
    apb_read_expect(REG_N_PRO, 50, 1'b1);
    apb_read_expect(REG_BLAST, 2, 1'b1);
    apb_release();
    rhm_model_set_thresholds(256, 12, 40, 50, 2);
    knobs.t_rh = 256;
    knobs.slack = 12;
    knobs.t_g = 40;
    knobs.n_pro = 50;
    slack_in_reg = 12;
    u_device.blast_next = 2;
    wait_boundaries(1, 100_000);
    wait_cycles(8);
    t_h = 256 / 2 - 12;
    apb_read_expect(REG_THR_ACTIVE, t_h | (40 << 8) | (50 << 16) | (1 << 24), 1'b0);
    apb_read_expect(REG_THR_RH_ACTIVE, 256 | (12 << 16), 1'b1);
    apb_release();
  end

  // Partial interrupt writes around an unknown tag
  begin
    longint unsigned sent;
    int unsigned status;
    sent = u_meta.unknown_sent;
    u_meta.inject(FAULT_UNKNOWN_TAG, 1);
    end_cycle = cycle + 20_000;
    while (u_meta.unknown_sent == sent && cycle < end_cycle) @(posedge clk);
    wait_cycles(10);
    apb_strobed(1'b0, REG_ERR_STATUS, 0, 4'h0, status, slverr, 1'b0);
    if (status[ERR_META_TAG_BIT] != 1'b1) fail($sformatf("IRQ_STATUS %h after an unknown tag", status));
    apb_write_expect(REG_ERR_STATUS, 'hFFFF_FFFF, 4'h2, 1'b0, 1'b1);
    apb_strobed(1'b0, REG_ERR_STATUS, 0, 4'h0, status, slverr, 1'b1);
    if (status[ERR_META_TAG_BIT] != 1'b1) begin
      fail($sformatf("IRQ_STATUS %h: a clear with strobe 2 cleared bit %0d", status,
                     ERR_META_TAG_BIT));
    end
    apb_write_expect(REG_IRQ_ENABLE, 0, 4'hF, 1'b0, 1'b1);
    apb_write_expect(REG_IRQ_ENABLE, 'h0000_0F00 | (1 << ERR_META_TAG_BIT), 4'h1, 1'b0, 1'b1);
    apb_read_expect(REG_IRQ_ENABLE, 1 << ERR_META_TAG_BIT, 1'b1);
    wait_cycles(2);
    if (irq !== 1'b1) fail("irq_o low with ERR_META_TAG set and enabled");
    apb_write_expect(REG_ERR_STATUS, 1 << ERR_META_TAG_BIT, 4'h1, 1'b0, 1'b0);
    apb_strobed(1'b0, REG_ERR_STATUS, 0, 4'h0, status, slverr, 1'b1);
    if (status[ERR_META_TAG_BIT] != 1'b0) begin
      fail($sformatf("IRQ_STATUS %h after a clear of bit %0d with strobe 1", status,
                     ERR_META_TAG_BIT));
    end
    wait_cycles(2);
    if (irq !== 1'b0) fail("irq_o high with only a cleared bit enabled");
    apb_write_expect(REG_IRQ_ENABLE, 0, 4'hF, 1'b0, 1'b0);
    apb_release();
    irq_enable_model = 0;
  end

  $display("%s: %0d log events (%0d within 3 cycles of the one before), %0d popped, %0d dropped (%0d at a pop, %0d at a clear), %0d empty reads, %0d events in pop cycles, %0d log transfers checked, peak level %0d",
           TEST, log_events, log_close_events, log_pops, log_drops, log_drop_at_pop,
           log_clear_at_drop, log_empty_reads, log_event_in_pop, log_transfers_checked,
           log_level_peak);
  $display("%s: %0d ACT statistic clears and %0d writes without strobes checked", TEST,
           stat_clears_checked, stat_keeps_checked);
  if (log_drops < 8 || log_pops < 40 || log_empty_reads == 0 || log_event_in_pop == 0 ||
      stat_clears_checked == 0 || stat_keeps_checked == 0) begin
    fail("scenario not reached: too few drops, pops, empty reads, events in pop cycles or statistic checks");
  end
endtask

// Row-count cache traffic of both ranks at once
// Rows of two cache sets per rank, four per bank in one group, so that every
// set holds sixteen rows for its eight ways: most ACTs miss, and the replaced
// rows are written back. The ranks take turns request by request.
bit rcc_watch_on = 1'b0;
typedef struct {
  int unsigned rank;
  bit write;
  longint unsigned order;
} rcc_request_t;
rcc_request_t rcc_outstanding[int unsigned];
longint unsigned rcc_order = 0;
longint unsigned rcc_reads[NUM_RANKS];
longint unsigned rcc_writebacks[NUM_RANKS];
longint unsigned rcc_pairs = 0;
longint unsigned rcc_mixed_pairs = 0;
longint unsigned rcc_responses_back_to_back = 0;
longint unsigned rcc_overtakes = 0;
longint unsigned rcc_dispatches_checked = 0;
longint unsigned rcc_table_dispatches = 0;
int unsigned rcc_last_rank = 0;
bit rcc_last_write = 1'b0;
longint unsigned rcc_last_at = 0;
int unsigned rcc_last_rsp_rank = 0;
longint unsigned rcc_last_rsp_at = 0;

always @(posedge clk) begin
  if (rcc_watch_on && !block_rst_n) rcc_outstanding.delete();
  if (rcc_watch_on && block_rst_n) begin
    // Responses
    if (meta_rsp_valid && meta_rsp_ready && rcc_outstanding.exists(meta_rsp.tag)) begin
      rcc_request_t answered;
      answered = rcc_outstanding[meta_rsp.tag];
      rcc_outstanding.delete(meta_rsp.tag);
      if (rcc_last_rsp_at + 1 == cycle && rcc_last_rsp_rank != answered.rank) begin
        rcc_responses_back_to_back++;
      end
      foreach (rcc_outstanding[tag]) begin
        if (rcc_outstanding[tag].rank != answered.rank &&
            rcc_outstanding[tag].order < answered.order) begin
          rcc_overtakes++;
          break;
        end
      end
      rcc_last_rsp_rank = answered.rank;
      rcc_last_rsp_at = cycle;
    end

    // Requests
    if (meta_req_valid && meta_req_ready && u_meta.is_rct_row(meta_req.addr.row)) begin
      rcc_request_t sent;
      sent.rank = int'(meta_req.addr.rank);
      sent.write = meta_req.op == META_WR;
      sent.order = rcc_order++;
      if (!sent.write) rcc_reads[sent.rank]++;
      else if ($countones(meta_req.mask) == 1) rcc_writebacks[sent.rank]++;
      if (cycle <= rcc_last_at + 2 && sent.rank != rcc_last_rank) begin
        rcc_pairs++;
        if (sent.write != rcc_last_write) rcc_mixed_pairs++;
      end
      rcc_last_rank = sent.rank;
      rcc_last_write = sent.write;
      rcc_last_at = cycle;
      rcc_outstanding[meta_req.tag] = sent;
    end

    // No hot-row event of the first epoch may carry a count above the model's
    // estimate, which takes a job's amount off only when the job retires
    if (u_dut.log_valid && u_device.boundaries == 0 && rhm_model_epoch() == 0 &&
        (u_dut.log_evt.kind == LOG_MIT_VREF || u_dut.log_evt.kind == LOG_MIT_PRO)) begin
      int unsigned bank;
      int estimate;
      bank = int'(u_dut.log_evt.bank);
      estimate = rhm_model_estimate(int'(rank_of_bank(bank)), int'(bg_of_bank(bank)),
                                    int'(ba_of_bank(bank)), int'(u_dut.log_evt.row));
      rcc_dispatches_checked++;
      if (is_table_row(int'(u_dut.log_evt.row))) rcc_table_dispatches++;
      if (int'(u_dut.log_evt.count) > estimate) begin
        fail($sformatf("bank %0d row %0d dispatched at count %0d, the model's estimate is %0d",
                       bank, u_dut.log_evt.row, u_dut.log_evt.count, estimate));
      end
    end
  end
end

// Row of cache set `set` in bank `bank` at index k of the set's rows in that bank
function automatic int unsigned rcc_set_row(input int unsigned bank, input int unsigned set,
                                            input int unsigned k);
  int unsigned low;
  low = (set ^ ((bank % BANKS_PER_RANK) << (RCC_SET_W - $clog2(BANKS_PER_RANK)))) % RCC_SETS;
  return k * RCC_SETS + low;
endfunction

task automatic test_rcc_both_ranks();
  int unsigned rows[NUM_RANKS][$];
  int unsigned banks[NUM_RANKS][$];
  int unsigned sets[2] = '{5, 22};
  int unsigned rounds;
  knobs.t_rh = 128;
  knobs.slack = 10;
  knobs.t_g = 16;
  knobs.n_pro = 255;
  knobs.refs_per_epoch = 64;
  knobs.timing.refi = 1600;
  knobs.timing.rc = 10;
  knobs.timing.ras = 6;
  knobs.timing.rp = 4;
  knobs.traffic = TRAFFIC_NONE;
  knobs.req_bp_percent = 3;
  knobs.meta_lat_min = 10;
  knobs.meta_lat_max = 10;
  knobs.meta_bp_percent = 0;
  knobs.meta_rsp_bp_percent = 0;
  watchdog_limit = 400_000;

  // Four rows per set and bank, in one group
  for (int unsigned r = 0; r < NUM_RANKS; r++) begin
    foreach (sets[s]) begin
      for (int unsigned local_bank = 0; local_bank < BANKS_PER_RANK; local_bank++) begin
        int unsigned bank;
        int unsigned group;
        bank = r * BANKS_PER_RANK + local_bank;
        group = 5 + 13 * local_bank + 3 * r;
        for (int unsigned j = 0; j < 4; j++) begin
          rows[r].push_back(rcc_set_row(bank, sets[s], 4 * group + j));
          banks[r].push_back(bank);
        end
      end
    end
  end
  rcc_watch_on = 1'b1;
  start_env(1'b1);

  // Both ranks by turns
  rounds = knobs.t_rh / 2 - knobs.slack + 60;
  for (int unsigned n = 0; n < rounds; n++) begin
    for (int i = 0; i < rows[0].size(); i++) begin
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        host_q.push_back(make_req(banks[r][i], rows[r][i], $urandom % knobs.col_limit, chance(30)));
      end
    end
    while (host_q.size() > 64) @(posedge clk);
  end
  wait_host_empty(200_000);
  if (u_device.boundaries != 0) begin
    $display("%s: the first boundary came before the traffic ended", TEST);
  end

  $display("%s: RCT reads %0d and %0d, write-backs %0d and %0d (ranks 0 and 1), %0d requests of the two ranks within two cycles (%0d a read beside a write), %0d responses to the two ranks back to back, %0d responses ahead of an older request of the other rank, %0d dispatch counts checked (%0d of table rows)",
           TEST, rcc_reads[0], rcc_reads[1], rcc_writebacks[0], rcc_writebacks[1], rcc_pairs,
           rcc_mixed_pairs, rcc_responses_back_to_back, rcc_overtakes, rcc_dispatches_checked,
           rcc_table_dispatches);
  if (rcc_reads[0] < 500 || rcc_reads[1] < 500 || rcc_writebacks[0] < 100 ||
      rcc_writebacks[1] < 100 || rcc_pairs < 200 || rcc_mixed_pairs < 50 ||
      rcc_responses_back_to_back < 100 || rcc_overtakes < 100 || rcc_dispatches_checked < 40) begin
    fail("scenario not reached: too little traffic of both ranks on the metadata port");
  end
endtask

// Cold start watch at the metadata port
// Every pointer line must be written with zero data and full byte masks, FPT
// and its mirror before any RPT line, once more for each time-out and never
// after its acknowledgement, and every line must be acknowledged before the
// start ends.
bit cold_watch_on = 1'b0;
int unsigned cold_writes[longint unsigned];
bit cold_acknowledged[longint unsigned];
longint unsigned cold_tag_line[int unsigned];
longint unsigned cold_tag_at[int unsigned];
longint unsigned cold_latency_longest;
bit cold_tag_late[int unsigned];
longint unsigned cold_fpt_acknowledged;
longint unsigned cold_rpt_acknowledged;
longint unsigned cold_rpt_writes;
longint unsigned cold_writes_total;
longint unsigned cold_late_responses;

// Lines whose writes we hold past the time-out, each for its own number of
// tries: the front end holds the response, and answers it late once the
// block must have timed the write out
int unsigned cold_hold_tries[longint unsigned];
int unsigned cold_holds_done[longint unsigned];
longint unsigned cold_hold_granted[longint unsigned];
int unsigned cold_hold_tag[longint unsigned];

function automatic longint unsigned cold_fpt_total();
  return longint'(NUM_BANKS) * 2 * FPT_DRAM_ROWS * LINES_PER_ROW;
endfunction

function automatic longint unsigned cold_line_key(input int unsigned bank, input int unsigned row,
                                                  input int unsigned col);
  return longint'(line_addr_t'({bank_t'(bank), row_t'(row), col_t'(col)}));
endfunction

task automatic cold_watch_restart();
  cold_writes.delete();
  cold_acknowledged.delete();
  cold_tag_line.delete();
  cold_tag_late.delete();
  cold_fpt_acknowledged = 0;
  cold_rpt_acknowledged = 0;
  cold_rpt_writes = 0;
  cold_writes_total = 0;
  cold_late_responses = 0;
  cold_latency_longest = 0;
  cold_holds_done.delete();
  cold_hold_granted.delete();
  cold_hold_tag.delete();
  foreach (cold_hold_tries[key]) begin
    cold_holds_done[key] = 0;
    u_meta.hold_line[key] = 1'b1;
  end
  cold_watch_on = 1'b1;
endtask

task automatic cold_release_holds();
  foreach (cold_hold_tries[key]) u_meta.hold_line.delete(key);
  cold_hold_tries.delete();
endtask

always @(posedge clk) begin
  if (cold_watch_on && !block_rst_n) begin
    cold_tag_line.delete();
    cold_tag_late.delete();
  end
  if (cold_watch_on && block_rst_n) begin
    // Responses
    if (meta_rsp_valid && meta_rsp_ready && cold_tag_line.exists(meta_rsp.tag)) begin
      longint unsigned key;
      line_addr_t line;
      key = cold_tag_line[meta_rsp.tag];
      if (!cold_tag_late.exists(meta_rsp.tag) && cycle - cold_tag_at[meta_rsp.tag] > cold_latency_longest) begin
        cold_latency_longest = cycle - cold_tag_at[meta_rsp.tag];
      end
      line = line_addr_t'(key);
      cold_tag_line.delete(meta_rsp.tag);
      if (cold_tag_late.exists(meta_rsp.tag)) begin
        cold_tag_late.delete(meta_rsp.tag);
        cold_late_responses++;
        // Hold the next try
        if (cold_hold_tries.exists(key) && cold_holds_done[key] < cold_hold_tries[key]) begin
          u_meta.hold_line[key] = 1'b1;
        end
      end else if (!cold_acknowledged.exists(key)) begin
        cold_acknowledged[key] = 1'b1;
        if (u_meta.ptr_kind(line.row) < 2) cold_fpt_acknowledged++;
        else cold_rpt_acknowledged++;
      end
    end

    // Requests
    if (meta_req_valid && meta_req_ready && u_meta.ptr_kind(meta_req.addr.row) >= 0) begin
      longint unsigned key;
      key = longint'(meta_req.addr);
      cold_writes_total++;
      if (meta_req.op != META_WR || meta_req.data != '0 || meta_req.mask != '1 ||
          meta_req.poison) begin
        fail_once("cold_write", $sformatf("cold start request to line %h: op %0d, mask %h, data zero %0b, poison %0b",
                                          meta_req.addr, meta_req.op, meta_req.mask,
                                          meta_req.data == '0, meta_req.poison));
      end
      if (u_meta.ptr_kind(meta_req.addr.row) >= 2) begin
        cold_rpt_writes++;
        if (cold_fpt_acknowledged < cold_fpt_total()) begin
          fail_once("cold_order", $sformatf("RPT line %h written with %0d of %0d FPT lines acknowledged",
                                            meta_req.addr, cold_fpt_acknowledged,
                                            cold_fpt_total()));
        end
      end
      if (cold_acknowledged.exists(key)) begin
        fail_once("cold_again", $sformatf("line %h written again after its acknowledgement",
                                          meta_req.addr));
      end
      if (!cold_writes.exists(key)) cold_writes[key] = 0;
      cold_writes[key]++;
      cold_tag_line[meta_req.tag] = key;
      cold_tag_at[meta_req.tag] = cycle;
      if (cold_hold_tries.exists(key) && u_meta.hold_line.exists(key)) begin
        cold_hold_granted[key] = cycle;
        cold_hold_tag[key] = meta_req.tag;
      end
    end

    // Release expired holds
    begin
      longint unsigned expired[$];
      expired.delete();
      foreach (cold_hold_granted[key]) begin
        if (cycle > cold_hold_granted[key] + knobs.meta_timeout + META_TAGS + 64) begin
          expired.push_back(key);
        end
      end
      foreach (expired[i]) begin
        cold_tag_late[cold_hold_tag[expired[i]]] = 1'b1;
        cold_holds_done[expired[i]]++;
        u_meta.hold_line.delete(expired[i]);
        cold_hold_granted.delete(expired[i]);
      end
    end
  end
end

// Completion check of a start
task automatic cold_check_complete(input string what);
  longint unsigned lines;
  longint unsigned missing;
  longint unsigned timeouts;
  lines = 0;
  missing = 0;
  timeouts = 0;
  for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    for (int unsigned offset = FPT_ROW_OFFSET; offset < TABLE_ROWS_USED; offset++) begin
      if (u_meta.ptr_kind(table_base + offset) < 0) continue;
      for (int unsigned c = 0; c < LINES_PER_ROW; c++) begin
        lines++;
        if (!cold_acknowledged.exists(cold_line_key(b, table_base + offset, c))) missing++;
      end
    end
  end
  foreach (cold_hold_tries[key]) begin
    int unsigned writes;
    writes = cold_writes.exists(key) ? cold_writes[key] : 0;
    timeouts += cold_hold_tries[key];
    if (writes != cold_hold_tries[key] + 1) begin
      fail($sformatf("%s: line %h written %0d times, held through %0d time-outs", what, key,
                     writes, cold_hold_tries[key]));
    end
  end
  $display("%s: %s: %0d pointer lines, %0d writes, %0d answered late, %0d not acknowledged, longest answer in time %0d cycles",
           TEST, what, lines, cold_writes_total, cold_late_responses, missing, cold_latency_longest);
  if (missing != 0) fail($sformatf("%s: %0d pointer lines never acknowledged", what, missing));
  if (cold_writes_total != lines + timeouts) begin
    fail($sformatf("%s: %0d writes for %0d lines and %0d time-outs", what, cold_writes_total,
                   lines, timeouts));
  end
endtask

// program_block up to the enable, without waiting for the quarantine's start
task automatic begin_block(input bit cold_boot);
  u_apb.write(REG_REFS_PER_EPOCH, knobs.refs_per_epoch);
  u_apb.write(REG_TREFI, knobs.timing.refi);
  u_apb.write(REG_FGR, knobs.fgr);
  u_apb.write(REG_POSTPONE_MAX, knobs.postpone_max);
  u_apb.write(REG_META_TIMEOUT, knobs.meta_timeout);
  u_apb.write(REG_TABLE_BASE, table_base);
  for (int unsigned r = 0; r < NUM_RANKS; r++) begin
    for (int unsigned w = 0; w < (ROW_W + 3) / 4; w++) begin
      int unsigned word;
      word = 0;
      for (int unsigned b = 0; b < 4; b++) begin
        if (4 * w + b < ROW_W) word |= swizzle_perm[r][4*w+b] << (8 * b);
      end
      u_apb.write(reg_swz_perm(r, w), word);
    end
    u_apb.write(reg_swz_xor(r), swizzle_xor[r]);
  end
  slack_in_reg = REG_SLACK_RESET;
  write_thresholds(knobs.t_rh, knobs.slack, knobs.t_g, knobs.n_pro, knobs.blast);
  u_device.blast_now = knobs.blast;
  if (HAS_QUAR) program_quarantine();
  if (HAS_PRAC) program_prac();
  u_apb.write(REG_CTRL, REG_CTRL_ENABLE);
  rhm_model_set_enable(1);
  if (cold_boot) begin
    u_apb.write(REG_COLD_BOOT, REG_COLD_BOOT_KEY);
    rhm_model_end_failsafe();
  end
endtask

// Line held through time-outs
function automatic void cold_hold(input int unsigned bank, input int unsigned offset,
                                  input int unsigned col, input int unsigned tries);
  cold_hold_tries[cold_line_key(bank, table_base + offset, col)] = tries;
endfunction

// Cold starts cut short by resets of the block alone, in the FPT phase with
// a line past its time-out and just after the RPT phase began, then a whole
// cold start on what they left, with lines of both phases timed out once to
// three times at the edges and in the middle of their rows, and a threshold
// write while it runs
task automatic test_q_cold_restart();
  int unsigned rows[$];
  int unsigned moved;
  int unsigned status;
  longint unsigned end_cycle;
  quar_knobs();
  knobs.refs_per_epoch = 16;
  knobs.timing.refi = 1200;
  knobs.traffic = TRAFFIC_NONE;
  knobs.meta_timeout = 2000;
  watchdog_limit = 400_000;
  power_up_models();
  u_sched.start();
  u_device.prac_hold = 1'b1;
  u_device.prac_clear_counts();
  reset_block(urange(4, 12));
  check_build_features();

  // First start, cut in the FPT phase
  for (int unsigned b = 0; b < NUM_BANKS; b++) begin
    cold_hold(b, FPT_ROW_OFFSET + 1 + b % (FPT_DRAM_ROWS - 1), urange(0, LINES_PER_ROW - 1), 1);
    cold_hold(b, FPT_MIRROR_ROW_OFFSET + b % FPT_DRAM_ROWS, urange(0, LINES_PER_ROW - 1), 1);
  end
  cold_watch_restart();
  begin_block(1'b1);
  end_cycle = cycle + 60_000;
  begin
    longint unsigned target;
    target = 1_500 + $urandom % 2_000;
    while ((cold_fpt_acknowledged < target || cold_hold_granted.size() == 0) &&
           cycle < end_cycle) begin
      @(posedge clk);
    end
  end
  $display("%s: reset at cycle %0d with %0d FPT lines acknowledged, %0d held writes outstanding, %0d answered late",
           TEST, cycle, cold_fpt_acknowledged, cold_hold_granted.size(), cold_late_responses);
  if (cold_fpt_acknowledged < 1_500 || cold_hold_granted.size() == 0) begin
    fail("scenario not reached: the first start was not cut with a held write outstanding");
  end
  cold_watch_on = 1'b0;
  cold_release_holds();
  reset_block(urange(2, 10));

  // Second start, cut in the RPT phase
  cold_watch_restart();
  begin_block(1'b0);
  end_cycle = cycle + 80_000;
  while (cold_rpt_writes == 0 && cycle < end_cycle) @(posedge clk);
  wait_cycles(urange(0, 200));
  $display("%s: reset at cycle %0d with %0d RPT lines written", TEST, cycle, cold_rpt_writes);
  if (cold_rpt_writes == 0) fail("scenario not reached: the second start wrote no RPT line");
  cold_watch_on = 1'b0;
  reset_block(urange(2, 10));

  // Whole start with time-outs
  cold_hold(5, FPT_ROW_OFFSET + 2, 0, 3);
  cold_hold(5, FPT_ROW_OFFSET + 2, 1, 1);
  cold_hold(5, FPT_ROW_OFFSET + 2, 37, 2);
  cold_hold(5, FPT_ROW_OFFSET + 2, LINES_PER_ROW / 2, 1);
  cold_hold(5, FPT_ROW_OFFSET + 2, LINES_PER_ROW - 2, 1);
  cold_hold(5, FPT_ROW_OFFSET + 2, LINES_PER_ROW - 1, 2);
  cold_hold(0, FPT_MIRROR_ROW_OFFSET, LINES_PER_ROW - 1, 1);
  cold_hold(6, RPT_ROW_OFFSET, 0, 1);
  cold_hold(6, RPT_ROW_OFFSET, LINES_PER_ROW - 1, 2);
  cold_hold(6, RPT_ROW_OFFSET, 77, 1);
  cold_hold(2, RPT_MIRROR_ROW_OFFSET, 90, 1);
  cold_watch_restart();
  fork
    begin
      // T_RH lowered mid-start
      while (cold_fpt_acknowledged < 1_000) @(posedge clk);
      while (u_device.epoch_progress() < 2 ||
             u_device.epoch_progress() > knobs.refs_per_epoch - 3) begin
        @(posedge clk);
      end
      write_thresholds(200, knobs.slack, knobs.t_g, 0, knobs.blast);
      $display("%s: thresholds written at cycle %0d", TEST, cycle);
    end
  join_none
  begin_block(1'b0);
  wait_quarantine_open();
  cold_watch_on = 1'b0;
  cold_check_complete("whole start");
  cold_release_holds();
  u_apb.read(REG_ERR_STATUS, status);
  if (status[ERR_PTR_FATAL_BIT]) fail($sformatf("ERR_PTR_FATAL after the cold start (status %h)", status));
  if (!status[ERR_META_TIMEOUT_BIT]) begin
    fail($sformatf("no ERR_META_TIMEOUT after writes held past the time-out (status %h)", status));
  end

  // Moves on the emptied tables
  u_host.enabled = 1'b1;
  wait_failsafe_end();
  if (rhm_model_t_h() != 200 / 2 - int'(knobs.slack)) begin
    fail($sformatf("the model has t_h %0d after the threshold write", rhm_model_t_h()));
  end
  for (int k = 0; k < 2; k++) rows.push_back(1500 + 97 * k);
  migrate_rows(4, rows, 150_000, moved);
  data_traffic(4, rows, 200, 40);
  wait_host_empty(100_000);
  expect_moves(PTR_CNT_MIGRATIONS, 2, "migrations");
endtask

task automatic run_restructure_tests(input string name, output bit found);
  found = 1'b1;
  case (name)
    "top_regs_log_burst": test_regs_log_burst();
    "top_rcc_both_ranks": test_rcc_both_ranks();
    "top_q_cold_restart": test_q_cold_restart();
    default: found = 1'b0;
  endcase
endtask
