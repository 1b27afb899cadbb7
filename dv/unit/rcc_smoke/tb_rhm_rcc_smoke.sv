// Directed smoke test of rhm_rcc against per-row reference counts

module tb_rhm_rcc_smoke;

  import rhm_cfg_pkg::*;
  import rhm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned TH = 242;
  localparam int unsigned TG = 200;
  localparam int unsigned TABLE_BASE = ROWS_PER_BANK - TABLE_ROWS;
  localparam int unsigned ROWS_PER_LINE = LINE_BYTES;

  logic clk;
  logic rst_ni;

  epoch_info_t epoch;
  thr_t thr;
  static_cfg_t cfg;
  ram_inject_t ram_inject;

  logic [NUM_RANKS-1:0] op_valid;
  logic [NUM_RANKS-1:0] op_ready;
  rcc_op_t [NUM_RANKS-1:0] op;
  logic [NUM_RANKS-1:0] cnt_valid;
  logic [NUM_RANKS-1:0] cnt_ready;
  cnt_evt_t [NUM_RANKS-1:0] cnt;
  logic dec_valid;
  logic dec_ready;
  dec_t dec;
  logic meta_req_valid;
  logic meta_req_ready;
  meta_creq_t meta_req;
  logic meta_rsp_valid;
  logic meta_rsp_ready;
  meta_crsp_t meta_rsp;
  unres_t [NUM_BANKS-1:0] unres;
  loss_vec_t loss;
  err_vec_t err;
  stat_vec_t stat;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  rhm_rcc dut (
    .clk_i           (clk),
    .rst_ni          (rst_ni),
    .epoch_i         (epoch),
    .thr_i           (thr),
    .cfg_i           (cfg),
    .op_valid_i      (op_valid),
    .op_ready_o      (op_ready),
    .op_i            (op),
    .cnt_valid_o     (cnt_valid),
    .cnt_ready_i     (cnt_ready),
    .cnt_o           (cnt),
    .dec_valid_i     (dec_valid),
    .dec_ready_o     (dec_ready),
    .dec_i           (dec),
    .meta_req_valid_o(meta_req_valid),
    .meta_req_ready_i(meta_req_ready),
    .meta_req_o      (meta_req),
    .meta_rsp_valid_i(meta_rsp_valid),
    .meta_rsp_ready_o(meta_rsp_ready),
    .meta_rsp_i      (meta_rsp),
    .unres_o         (unres),
    .ram_inject_i    (ram_inject),
    .loss_o          (loss),
    .scrub_o         (),
    .err_o           (err),
    .stat_o          (stat)
  );

  // ---------------------------------------------------------------------------
  // Reference: the expected count of a row after each op sent for it. An event
  // must match a later entry than the previous event of that row, and once the
  // cache is idle the last entry.

  typedef logic [31:0] key_t;

  int expect_seq[key_t][$];
  int matched[key_t];
  int ref_count[key_t];
  // Counts allowed for the one event that a late increment of the previous
  // epoch must make: its count after the increment, or t_h (reported due)
  int late_ok[key_t][$];
  int errors;
  int events;
  int reads;
  int writes;

  function automatic key_t key_of(int rank, int bank, int row);
    return key_t'((rank << 28) | (bank << 20) | row);
  endfunction

  function automatic void push_expect(key_t key, int value);
    if (!expect_seq.exists(key)) begin
      matched[key] = -1;
    end
    expect_seq[key].push_back(value);
    ref_count[key] = value;
  endfunction

  task automatic fail(string msg);
    $display("ERROR %0t: %s", $time, msg);
    errors++;
  endtask

  // ---------------------------------------------------------------------------
  // Metadata responder: a line memory, random ready, responses out of order.
  // Lines can be held (their responses wait) or marked to fail once.

  typedef struct {
    meta_creq_t req;
    int ready_at;
  } pending_t;

  logic [LINE_BITS-1:0] mem[line_addr_t];
  pending_t pending[$];
  bit hold_line[line_addr_t];
  bit fail_line[line_addr_t];
  bit wb_seen[logic [$bits(line_addr_t)+LINE_BYTES+7:0]];
  int cycle;
  int rsp_pick;
  bit rsp_busy;

  function automatic line_addr_t line_addr(int rank, int bank, int row);
    line_addr_t addr;
    addr.rank = rank_t'(rank);
    addr.bg = bg_t'(bank >> BA_W);
    addr.ba = ba_t'(bank);
    addr.row = row_t'(TABLE_BASE + row / (ROW_BYTES * 8 / COUNT_W));
    addr.col = col_t'(row / RCT_ROWS_PER_LINE);
    return addr;
  endfunction

  function automatic int mem_byte(line_addr_t addr, int byte_idx);
    if (!mem.exists(addr)) return 0;
    return int'(mem[addr][byte_idx*8+:8]);
  endfunction

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_ni && meta_req_valid && meta_req_ready) begin
      pending.push_back('{req: meta_req, ready_at: cycle + 3 + ($urandom % 20)});
      if ($test$plusargs("trace")) begin
        $display("%0t meta %s rank %0d bank %0d row %0h col %0d mask %h data %h ctag %h", $time,
                 meta_req.op.name(), meta_req.addr.rank, {meta_req.addr.bg, meta_req.addr.ba},
                 meta_req.addr.row, meta_req.addr.col, meta_req.mask, meta_req.data[7:0],
                 meta_req.ctag);
      end
      if (meta_req.op == META_WR) begin
        writes <= writes + 1;
        if ($countones(meta_req.mask) == 1) begin
          wb_seen[{meta_req.addr, meta_req.mask, meta_req.data[7:0]}] = 1'b1;
        end
      end
      else reads <= reads + 1;
    end
    meta_req_ready <= ($urandom % 4) != 0;
  end

  // One response at a time from any pending request whose line is not held
  always_ff @(posedge clk) begin
    if (!rst_ni) begin
      meta_rsp_valid <= 1'b0;
    end else begin
      if (meta_rsp_valid && meta_rsp_ready) begin
        meta_rsp_valid <= 1'b0;
      end
      if (!meta_rsp_valid || meta_rsp_ready) begin
        int eligible[$];
        eligible = {};
        foreach (pending[i]) begin
          if (pending[i].ready_at <= cycle && !hold_line.exists(pending[i].req.addr)) begin
            eligible.push_back(i);
          end
        end
        if (eligible.size() != 0) begin
          int i;
          meta_creq_t req;
          i = eligible[$urandom % eligible.size()];
          req = pending[i].req;
          pending.delete(i);
          meta_rsp_valid <= 1'b1;
          meta_rsp.ctag <= req.ctag;
          meta_rsp.status <= CRSP_OK;
          meta_rsp.data <= '0;
          if (fail_line.exists(req.addr) && req.op == META_RD) begin
            fail_line.delete(req.addr);
            meta_rsp.status <= CRSP_UNCORR;
            meta_rsp.data <= {LINE_BITS{1'b1}};
          end else if (req.op == META_WR) begin
            logic [LINE_BITS-1:0] line;
            line = mem.exists(req.addr) ? mem[req.addr] : '0;
            for (int b = 0; b < LINE_BYTES; b++) begin
              if (req.mask[b]) line[b*8+:8] = req.data[b*8+:8];
            end
            mem[req.addr] = line;
          end else begin
            meta_rsp.data <= mem.exists(req.addr) ? mem[req.addr] : '0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count events

  always_ff @(posedge clk) begin
    cnt_ready <= NUM_RANKS'($urandom);
  end

  always_ff @(posedge clk) begin
    if (rst_ni) begin
      for (int r = 0; r < NUM_RANKS; r++) begin
        if (cnt_valid[r] && cnt_ready[r]) begin
          key_t key;
          int found;
          bank_addr_t bank;
          bank = bank_addr_t'(cnt[r].bank);
          key = key_of(int'(bank.rank), int'({bank.bg, bank.ba}), int'(cnt[r].row));
          events++;
          if ($test$plusargs("trace")) begin
            $display("%0t event rank %0d bank %0d row %0h count %0d", $time, r, {bank.bg, bank.ba},
                     cnt[r].row, cnt[r].count);
          end
          if (int'(bank.rank) != r) fail($sformatf("event of rank %0d on stream %0d", bank.rank, r));
          found = -1;
          if (cnt[r].epoch == epoch.epoch - 1'b1 && late_ok.exists(key)) begin
            foreach (late_ok[key][i]) if (late_ok[key][i] == int'(cnt[r].count)) found = i;
            if (found < 0) begin
              fail($sformatf("late event rank %0d bank %0d row %0h count %0d not expected", r,
                             {bank.bg, bank.ba}, cnt[r].row, cnt[r].count));
            end
            late_ok.delete(key);
            continue;
          end
          if (cnt[r].epoch != epoch.epoch) fail("event with an old epoch");
          if (expect_seq.exists(key)) begin
            for (int i = matched[key] + 1; i < expect_seq[key].size(); i++) begin
              if (found < 0 && expect_seq[key][i] == int'(cnt[r].count)) found = i;
            end
          end
          if (found < 0) begin
            fail($sformatf("event rank %0d bank %0d row %0h count %0d not expected", r,
                           {bank.bg, bank.ba}, cnt[r].row, cnt[r].count));
          end else begin
            matched[key] = found;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus

  // Inputs change at the falling edge, away from the sampling edge
  task automatic send(int rank, rcc_op_e kind, int bank, int row, int value);
    @(negedge clk);
    op[rank].op = kind;
    op[rank].bank = rbank_t'(bank);
    op[rank].row = row_t'(row);
    op[rank].init_value = count_t'(value);
    op[rank].epoch_bit = epoch.epoch[0];
    op_valid[rank] = 1'b1;
    if ($test$plusargs("trace")) begin
      $display("%0t op rank %0d %s bank %0d row %0h", $time, rank, kind.name(), bank, row);
    end
    #1;
    while (!op_ready[rank]) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 op_valid[rank] = 1'b0;
  endtask

  task automatic inc(int rank, int bank, int row);
    key_t key;
    key = key_of(rank, bank, row);
    push_expect(key, (ref_count[key] >= COUNT_MAX) ? COUNT_MAX : ref_count[key] + 1);
    send(rank, RCC_INC, bank, row, 0);
  endtask

  task automatic init_group(int rank, int bank, int row, int value);
    int base;
    base = row - row % GROUP_ROWS;
    for (int i = 0; i < GROUP_ROWS; i++) begin
      ref_count[key_of(rank, bank, base + i)] = value;
    end
    push_expect(key_of(rank, bank, row), value);
    send(rank, RCC_INIT, bank, row, value);
  endtask

  task automatic decrement(int rank, int bank, int row, int amount, int ep);
    key_t key;
    key = key_of(rank, bank, row);
    if (ep == int'(epoch.epoch)) begin
      push_expect(key, (ref_count[key] > amount) ? ref_count[key] - amount : 0);
    end
    @(negedge clk);
    dec.bank = bank_t'((rank << RBANK_W) | bank);
    dec.row = row_t'(row);
    dec.amount = count_t'(amount);
    dec.epoch = epoch_t'(ep);
    dec_valid = 1'b1;
    #1;
    while (!dec_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 dec_valid = 1'b0;
  endtask

  task automatic boundary();
    @(posedge clk);
    #1 epoch.epoch = epoch.epoch + 1'b1;
    epoch.boundary = 1'b1;
    @(posedge clk);
    #1 epoch.boundary = 1'b0;
    expect_seq.delete();
    matched.delete();
    ref_count.delete();
  endtask

  // Wait until the cache and the responder are idle, then check that every
  // row's last expected count has been reported
  task automatic drain(string phase);
    int quiet;
    quiet = 0;
    while (quiet < 60) begin
      @(posedge clk);
      if (pending.size() == 0 && !meta_rsp_valid && !meta_req_valid && cnt_valid == '0) quiet++;
      else quiet = 0;
    end
    foreach (expect_seq[key]) begin
      if (matched[key] != expect_seq[key].size() - 1) begin
        fail($sformatf("%s: row %h reported %0d of %0d counts, last expected %0d", phase, key,
                       matched[key] + 1, expect_seq[key].size(), expect_seq[key][$]));
      end
    end
    $display("%0t: %s done, %0d events, %0d reads, %0d writes", $time, phase, events, reads,
             writes);
  endtask

  // Rows of bank 0 that fall into set 0 of rank 0: one per 32 rows
  function automatic int set0_row(int i);
    return 1024 + 32 * i;
  endfunction

  // Watchdog: the test needs about 2,000 cycles, and 200,000 take a few
  // seconds, well inside the time-out of tests.list
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: tb_rhm_rcc_smoke still running after %0d cycles: op_valid %b op_ready %b, dec_valid %b dec_ready %b, meta_req_valid %b, meta_rsp_valid %b ready %b, %0d responses pending, cnt_valid %b, unres %p",
           WATCHDOG_CYCLES, op_valid, op_ready, dec_valid, dec_ready, meta_req_valid,
           meta_rsp_valid, meta_rsp_ready, pending.size(), cnt_valid, unres);
  end

  // Error and loss reports are counted and checked per phase
  int err_line_seen;
  int loss_seen;
  always_ff @(posedge clk) begin
    if (rst_ni && err[ERR_RCT_LINE]) err_line_seen++;
    if (rst_ni && loss[LOSS_RCC]) loss_seen++;
  end

  initial begin
    int y;
    rst_ni = 1'b0;
    epoch = '0;
    thr = '0;
    thr.t_h = count_t'(TH);
    thr.t_g = count_t'(TG);
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.table_base = row_t'(TABLE_BASE);
    ram_inject = '0;
    op_valid = '0;
    op = '0;
    dec_valid = 1'b0;
    dec = '0;
    errors = 0;
    events = 0;
    reads = 0;
    writes = 0;
    cycle = 0;
    err_line_seen = 0;
    loss_seen = 0;
    repeat (5) @(posedge clk);
    #1 rst_ni = 1'b1;

    // Ready only after the sweep of the tag array
    repeat (3) @(posedge clk);
    if (op_ready != '0) fail("op ready during the sweep");

    // Hits and misses, rows served from the initializing write, shared reads
    init_group(0, 1, 256, TG);
    inc(0, 1, 256);
    inc(0, 1, 257);
    inc(0, 1, 256);
    inc(0, 1, 300);
    drain("init and hits");

    // Misses on the other line of the group after its initializing write is
    // done. Each one reads the line, because the read before it was answered.
    // These reads do not depend on response timing, unlike those above.
    begin
      int reads_before;
      reads_before = reads;
      for (int i = 0; i < 8; i++) begin
        inc(0, 1, 320 + i);
        drain("read of an initialized line");
      end
      if (reads - reads_before != 8) begin
        fail($sformatf("%0d reads for 8 misses on an initialized line", reads - reads_before));
      end
    end

    for (int i = 0; i < 4; i++) begin
      inc(0, 1, 256 + i);
    end
    init_group(1, 2, 4096, TG);
    inc(1, 2, 4097);
    drain("second rank");

    // Merges: the line read is held while the row collects increments
    init_group(0, 3, 512, TG);
    drain("group of the merge test");
    hold_line[line_addr(0, 3, 520)] = 1'b1;
    fork
      begin
        for (int i = 0; i < 4; i++) inc(0, 3, 520);
        inc(0, 3, 521);
      end
      begin
        repeat (150) @(posedge clk);
        hold_line.delete();
      end
    join
    drain("merge and shared read");

    // Write-backs: nine rows of one set in eight ways
    for (int i = 0; i < 9; i++) begin
      if (set0_row(i) % GROUP_ROWS == 0 || i == 0) init_group(0, 0, set0_row(i), TG);
      inc(0, 0, set0_row(i));
      inc(0, 0, set0_row(i));
    end
    drain("evictions");
    for (int i = 0; i < 9; i++) begin
      inc(0, 0, set0_row(i));
    end
    drain("write-backs read back");
    if (mem_byte(line_addr(0, 0, set0_row(0)), set0_row(0) % ROWS_PER_LINE) < TG + 2) begin
      fail("evicted count not written back");
    end

    // Review case: row Y is served from T_G while its group's initializing
    // write is held, evicted, and missed again while the write is still held
    y = 4096 + 32 * 20;
    wb_seen.delete();
    hold_line[line_addr(0, 0, y)] = 1'b1;
    init_group(0, 0, y, TG);
    inc(0, 0, y);
    inc(0, 0, y);
    inc(0, 0, y);
    for (int i = 0; i < 8; i++) begin
      int row;
      row = 8192 - 1024 + 32 * i;
      if (i % 4 == 0) init_group(0, 0, row, TG);
      inc(0, 0, row);
    end
    // The eight rows are in the cache before Y's next increment
    for (int i = 0; i < 8; i++) begin
      key_t key;
      key = key_of(0, 0, 8192 - 1024 + 32 * i);
      while (matched[key] != expect_seq[key].size() - 1) @(posedge clk);
    end
    inc(0, 0, y);
    repeat (100) @(posedge clk);
    hold_line.delete();
    drain("write-back behind a held initialization");
    // Y was evicted with count T_G + 3, before its last increment
    if (!wb_seen.exists({line_addr(0, 0, y), LINE_BYTES'(1) << (y % ROWS_PER_LINE), 8'(TG + 3)}))
        begin
      fail("row Y was not evicted behind its initializing write");
    end

    // Decrements: cached row, uncached row, and one of an earlier epoch
    decrement(0, 1, 256, 100, int'(epoch.epoch));
    decrement(0, 0, set0_row(0), 50, int'(epoch.epoch));
    decrement(0, 1, 257, 10, int'(epoch.epoch) - 1);
    drain("decrements");

    // Failed read: the line counts from t_h - 1 and is rewritten
    init_group(1, 1, 2048, TG);
    drain("group of the failed line");
    fail_line[line_addr(1, 1, 2100)] = 1'b1;
    ref_count[key_of(1, 1, 2100)] = TH - 1;
    ref_count[key_of(1, 1, 2101)] = TH - 1;
    inc(1, 1, 2100);
    drain("failed line");
    inc(1, 1, 2101);
    drain("row of the repaired line");
    if (err_line_seen != 1) fail($sformatf("%0d line errors reported", err_line_seen));
    if (mem_byte(line_addr(1, 1, 2101), 2102 % ROWS_PER_LINE) != TH - 1) begin
      fail("failed line not rewritten with t_h - 1");
    end

    // Epoch boundary: an INC of the old epoch still counts in its epoch, and
    // the group starts over
    begin
      int old;
      old = ref_count[key_of(0, 1, 256)];
      boundary();
      late_ok[key_of(0, 1, 256)] = '{(old >= COUNT_MAX) ? COUNT_MAX : old + 1, TH};
    end
    @(negedge clk);
    op[0].epoch_bit = ~epoch.epoch[0];
    op[0].op = RCC_INC;
    op[0].bank = rbank_t'(1);
    op[0].row = row_t'(256);
    op_valid[0] = 1'b1;
    #1;
    while (!op_ready[0]) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1 op_valid[0] = 1'b0;
    init_group(0, 1, 256, TG);
    inc(0, 1, 256);
    inc(0, 1, 258);
    drain("new epoch");
    if (late_ok.size() != 0) fail("no event for the increment of the old epoch");

    // Nothing left unresolved
    repeat (20) @(posedge clk);
    if (unres != '0) fail("unresolved ACTs left");
    if (loss_seen != 0) fail("loss reported");

    if (errors != 0) $fatal(1, "%0d errors", errors);
    if (events < 40 || reads < 8 || writes < 20) begin
      $fatal(1, "weak stimulus: %0d events, %0d reads, %0d writes", events, reads, writes);
    end
    $display("PASS tb_rhm_rcc_smoke");
    $finish;
  end

endmodule
