// rhm_regs against a cycle model of the register map
//
// TB_TEST (or +test=NAME) picks the test, +seed=N the random stream.

`define TB_STRING(text) `"text`"
`ifndef TB_TEST
`define TB_TEST random
`endif

module tb_rhm_regs;
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;

  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned IDX_W = $bits(bit_idx_t);
  localparam int unsigned PERM_FIELD_W = 5;
  localparam int unsigned PERM_WORDS = (ROW_W + 3) / 4;

  typedef enum int {
    K_RO,
    K_RW,
    K_STATIC,
    K_W1C,
    K_PULSE,
    K_ONCE,
    K_CLEAR,
    K_POP
  } kind_e;

  typedef struct {
    int unsigned addr;
    kind_e kind;
    logic [31:0] mask;
    string name;
  } reg_t;

  logic clk = 1'b0;
  logic rst_ni;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  epoch_info_t epoch;
  thr_t thr;
  static_cfg_t cfg;
  quar_cfg_t quar_cfg;
  prac_cfg_t prac_cfg;
  logic cold_boot_exit;
  ram_inject_t ram_inject;
  err_vec_t err;
  stat_vec_t stat;
  logic log_valid;
  log_evt_t log_evt;
  logic irq;

  always #5 clk = ~clk;

  rhm_regs dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .pready_o        (pready),
      .prdata_o        (prdata),
      .pslverr_o       (pslverr),
      .epoch_i         (epoch),
      .thr_o           (thr),
      .cfg_o           (cfg),
      .quar_cfg_o      (quar_cfg),
      .prac_cfg_o      (prac_cfg),
      .cold_boot_exit_o(cold_boot_exit),
      .ram_inject_o    (ram_inject),
      .err_i           (err),
      .stat_i          (stat),
      .log_valid_i     (log_valid),
      .log_i           (log_evt),
      .irq_o           (irq)
  );

  // Register map as the specification gives it
  reg_t regs[$];
  logic [31:0] reset_value[int unsigned];

  // Model state
  logic [31:0] value[int unsigned];
  thr_t m_thr;
  logic m_thr_follow;
  logic m_cold_done;
  logic m_cold_pulse;
  logic [31:0] m_inject;
  logic [NUM_ERR-1:0] m_status;
  logic m_irq;
  logic [31:0] m_stat[NUM_STAT];
  stat_vec_t m_stat_in;
  log_evt_t m_log[$];
  logic [31:0] m_dropped;
  logic [31:0] m_log_row;
  int unsigned m_phase;
  int unsigned m_addr;
  bit m_write;
  logic [31:0] m_wdata;
  logic [3:0] m_strobe;
  logic [31:0] m_rdata;
  logic m_err;
  logic m_pop;
  logic m_first;

  // Test control
  int unsigned seed;
  string test_name;
  int unsigned errors;
  int unsigned transfers;
  int unsigned slverrs;
  int unsigned p_err;
  int unsigned p_stat;
  int unsigned p_log;
  int unsigned p_boundary;
  int unsigned boundaries;
  int unsigned pops;
  int unsigned drops;
  int unsigned cold_pulses;
  logic last_slverr;
  logic [31:0] last_rdata;
  bit boundary_request;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic fail(string message);
    $error("%s", message);
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  task automatic add_reg(int unsigned addr, kind_e kind, logic [31:0] mask, logic [31:0] reset,
                         string name);
    regs.push_back('{addr: addr, kind: kind, mask: mask, name: name});
    reset_value[addr] = reset;
  endtask

  function automatic logic [31:0] field_mask(int unsigned width);
    return (width >= 32) ? '1 : (32'd1 << width) - 1;
  endfunction

  // RAM_INJECT: MULTI [6:0], SINGLE [14:8], BIT [23:16]
  function automatic ram_inject_t inject_fields(logic [31:0] value);
    ram_inject_t fields;
    fields.multi   = value[NUM_RAM_CLASS-1:0];
    fields.single  = value[8+:NUM_RAM_CLASS];
    fields.bit_pos = value[23:16];
    return fields;
  endfunction

  task automatic build_map();
    add_reg('h000, K_RO, '1, 32'h5248_0100, "ID");
    add_reg('h004, K_RO, '1,
            32'(ROW_W) | (32'(BANK_W) << 8) | (32'(HAS_QUAR) << 16) | (32'(HAS_PRAC) << 17),
            "HWCFG");
    add_reg('h008, K_RW, 32'h1, 0, "CTRL");
    add_reg('h00C, K_ONCE, 32'h1, 0, "COLD_BOOT");
    add_reg('h010, K_RW, field_mask(T_RH_W), T_RH_DEFAULT, "T_RH");
    add_reg('h014, K_RW, field_mask(SLACK_W), SLACK_DEFAULT, "SLACK");
    add_reg('h018, K_RW, field_mask(COUNT_W), T_G_DEFAULT, "T_G");
    add_reg('h01C, K_RW, field_mask(COUNT_W), (T_RH_DEFAULT / 2 - SLACK_DEFAULT) / 2, "N_PRO");
    add_reg('h020, K_RW, 32'h3, 2, "BLAST");
    add_reg('h024, K_RO, '1, 0, "THR_ACTIVE");
    add_reg('h028, K_RO, '1, 0, "THR_RH_ACTIVE");
    add_reg('h02C, K_PULSE, 32'h00FF_0000 | (field_mask(NUM_RAM_CLASS) << 8) | field_mask(
            NUM_RAM_CLASS), 0, "RAM_INJECT");
    add_reg('h040, K_STATIC, field_mask(REF_CNT_W), 8192, "REFS_PER_EPOCH");
    add_reg('h044, K_STATIC, 32'h1, 0, "FGR");
    add_reg('h048, K_STATIC, field_mask(TREFI_W), 2340, "TREFI");
    add_reg('h04C, K_STATIC, 32'hF, 4, "POSTPONE_MAX");
    add_reg('h050, K_STATIC, 32'hFFFF, 4096, "META_TIMEOUT");
    add_reg('h054, K_STATIC, field_mask(ROW_W), TABLE_BASE_DEFAULT, "TABLE_BASE");
    add_reg('h058, K_STATIC, field_mask(ROW_W), QUAR_BASE_DEFAULT, "QUAR_BASE");
    add_reg('h060, K_STATIC, 32'h3, 0, "QUAR_CTRL");
    add_reg('h064, K_STATIC, '1, 32'h9E37_79B9, "QUAR_KEY");
    add_reg('h070, K_STATIC, 32'h3F, 0, "PRAC_CTRL");
    add_reg('h074, K_STATIC, 32'hFF, 102, "PRAC_WINDOW");
    add_reg('h078, K_STATIC, 32'hFFFF, 4096, "PRAC_STUCK");
    add_reg('h0C0, K_STATIC, field_mask(RAA_W), 32, "RAAIMT");
    add_reg('h0C4, K_STATIC, field_mask(RAA_W), 96, "RAAMMT");
    add_reg('h0C8, K_STATIC, field_mask(RAA_W), 24, "PRO_LEVEL");
    add_reg('h0CC, K_STATIC, 32'hFFFF, 2340, "FIXED_INTERVAL");
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
      for (int unsigned word = 0; word < PERM_WORDS; word++) begin
        logic [31:0] mask;
        logic [31:0] reset;
        mask  = '0;
        reset = '0;
        for (int unsigned lane = 0; lane < 4; lane++) begin
          if (word * 4 + lane < ROW_W) begin
            mask |= field_mask(IDX_W) << (8 * lane);
            reset |= (word * 4 + lane) << (8 * lane);
          end
        end
        add_reg('h080 + 'h20 * rank + 4 * word, K_STATIC, mask, reset, $sformatf(
                "SWZ%0d_PERM%0d", rank, word));
      end
      add_reg('h098 + 'h20 * rank, K_STATIC, field_mask(ROW_W), 0, $sformatf("SWZ%0d_XOR", rank));
    end
    add_reg('h100, K_W1C, field_mask(NUM_ERR), 0, "IRQ_STATUS");
    add_reg('h104, K_RW, field_mask(NUM_ERR), 0, "IRQ_ENABLE");
    for (int unsigned index = 0; index < NUM_STAT; index++) begin
      add_reg('h200 + 4 * index, K_CLEAR, '1, 0, $sformatf("STAT%0d", index));
    end
    add_reg('h300, K_POP, '1, 0, "LOG_POP");
    add_reg('h304, K_RO, '1, 0, "LOG_ROW");
    add_reg('h308, K_CLEAR, '1, 0, "LOG_DROPPED");
    add_reg('h30C, K_RO, '1, 0, "LOG_LEVEL");
  endtask

  function automatic int find_reg(int unsigned addr);
    foreach (regs[index]) if (regs[index].addr == addr) return index;
    return -1;
  endfunction

  function automatic thr_t compute_thr();
    thr_t next;
    int   t_h;
    t_h = value['h010] / 2 - value['h014];
    next.t_rh = value['h010][T_RH_W-1:0];
    next.slack = value['h014][SLACK_W-1:0];
    next.t_h = count_t'(t_h);
    next.t_g = count_t'((value['h018] < t_h) ? value['h018] : t_h - 1);
    next.n_pro = value['h01C][COUNT_W-1:0];
    next.blast2 = value['h020] == 2;
    return next;
  endfunction

  task automatic model_reset();
    foreach (regs[index]) value[regs[index].addr] = reset_value[regs[index].addr];
    m_thr = compute_thr();
    m_thr_follow = 1;
    m_cold_done = 0;
    m_cold_pulse = 0;
    m_inject = 0;
    m_status = 0;
    m_irq = 0;
    m_stat = '{default: 0};
    m_stat_in = 0;
    m_log.delete();
    m_dropped = 0;
    m_log_row = 0;
    m_phase = 0;
    m_pop = 0;
    m_first = 1;
  endtask

  // Read data and error of a transfer, from the model state of its first
  // access cycle
  function automatic bit swizzles_permute();
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
      bit used[int unsigned];
      for (int unsigned position = 0; position < ROW_W; position++) begin
        used[(value['h080+'h20*rank+4*(position/4)] >> (8 * (position % 4))) & field_mask(IDX_W)] = 1;
      end
      if (used.num() != ROW_W) return 0;
    end
    return 1;
  endfunction

  function automatic logic [32:0] decode(int unsigned addr, bit write, logic [31:0] wdata,
                                         logic [3:0] strobe);
    int index;
    logic [31:0] data;
    logic [31:0] merged;
    bit error;
    reg_t entry;
    index = find_reg(addr & ~32'h3);
    if (index < 0 || (addr % 4) != 0) return {1'b1, 32'h0};
    entry = regs[index];
    case (entry.addr)
      'h00C: data = 32'(m_cold_done);
      'h024:
      data = 32'(m_thr.t_h) | (32'(m_thr.t_g) << 8) | (32'(m_thr.n_pro) << 16) |
          (32'(m_thr.blast2) << 24);
      'h028: data = 32'(m_thr.t_rh) | (32'(m_thr.slack) << 16);
      'h02C: data = 0;
      'h100: data = 32'(m_status);
      'h300: begin
        if (m_log.size() == 0) begin
          data = 0;
        end else begin
          data = (32'd1 << 31) | (32'(m_log[0].kind) << 24) | (32'(m_log[0].bank) << 16) |
              32'(m_log[0].count);
        end
      end
      'h304: data = m_log_row;
      'h308: data = m_dropped;
      'h30C: data = m_log.size();
      default: begin
        if (entry.addr >= 'h200 && entry.addr < 'h200 + 4 * NUM_STAT) begin
          data = m_stat[(entry.addr-'h200)/4];
        end else begin
          data = value[entry.addr];
        end
      end
    endcase
    if (!write) return {1'b0, data};

    for (int unsigned lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? wdata[8*lane+:8] : data[8*lane+:8];
    end
    error = 0;
    case (entry.kind)
      K_RO, K_POP: error = 1;
      K_STATIC: error = value['h008][0];
      K_ONCE: error = m_cold_done && strobe[0] && wdata[0];
      default: error = 0;
    endcase
    case (entry.addr)
      'h010: error = merged < T_RH_MIN || merged > T_RH_MAX || merged / 2 < value['h014] + 2;
      'h014: error = merged > 255 || merged < SLACK_MIN || value['h010] / 2 < merged + 2;
      'h018: error = merged == 0 || merged > 255;
      'h01C: error = merged > 255;
      'h020: error = merged != 1 && merged != 2;
      'h040, 'h048: error = error || merged == 0 || (merged & ~entry.mask) != 0;
      'h070: error = error || ((merged >> 4) & 3) == 3;
      'h078, 'h0CC: error = error || (merged & entry.mask) == 0;
      'h0C0: error = error || (merged & entry.mask) == 0 || (merged & entry.mask) > value['h0C4];
      'h0C4: error = error || (merged & entry.mask) < value['h0C0];
      default: ;
    endcase
    // The table base is aligned to the table's size
    if (entry.addr == 'h054 && (merged & (TABLE_ROWS - 1)) != 0) error = 1;
    // A swizzle index stays on its side of TABLE_IDX_W
    if (entry.addr >= 'h080 && entry.addr < 'h080 + 'h20 * NUM_RANKS &&
        (entry.addr % 'h20) < 4 * PERM_WORDS) begin
      for (int unsigned lane = 0; lane < 4; lane++) begin
        int unsigned position;
        int unsigned source;
        position = 4 * ((entry.addr % 'h20) / 4) + lane;
        source   = (merged >> (8 * lane)) & field_mask(PERM_FIELD_W);
        if (entry.mask[8*lane] && (source >= ROW_W || ((source < TABLE_IDX_W) != (position < TABLE_IDX_W)))) begin
          error = 1;
        end
      end
    end
    // The block is enabled only with a permutation in every rank's swizzle
    if (entry.addr == 'h008 && strobe[0] && wdata[0] && !value['h008][0] && !swizzles_permute()) begin
      error = 1;
    end
    return {error, 32'h0};
  endfunction

  // Apply a write that completed without error
  task automatic apply_write(int unsigned addr, logic [31:0] wdata, logic [3:0] strobe);
    int index;
    reg_t entry;
    logic [31:0] bytes;
    bytes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    index = find_reg(addr);
    entry = regs[index];

    // Feature registers of a build without the feature keep their reset values
    if (!HAS_QUAR && (addr == 'h060 || addr == 'h064)) return;
    if (!HAS_PRAC && (addr inside {'h070, 'h074, 'h078, 'h0C0, 'h0C4, 'h0C8, 'h0CC})) return;
    case (entry.kind)
      K_RW, K_STATIC: begin
        value[addr] = ((value[addr] & ~bytes) | (wdata & bytes)) & entry.mask;
      end
      K_W1C:   m_status &= ~(wdata & bytes);
      K_PULSE: m_inject = wdata & bytes & entry.mask;
      K_ONCE: begin
        if (strobe[0] && wdata[0]) begin
          m_cold_pulse = !m_cold_done;
          m_cold_done  = 1;
        end
      end
      K_CLEAR: begin
        if (strobe != 0) begin
          if (addr == 'h308) m_dropped = 0;
          else m_stat[(addr-'h200)/4] = 0;
        end
      end
      default: ;
    endcase
  endtask

  function automatic static_cfg_t expected_cfg();
    static_cfg_t expected;
    expected.enable = value['h008][0];
    expected.fgr = value['h044][0];
    expected.refs_per_epoch = value['h040][REF_CNT_W-1:0];
    expected.trefi = value['h048][TREFI_W-1:0];
    expected.postpone_max = value['h04C][3:0];
    expected.meta_timeout = value['h050][15:0];
    expected.table_base = value['h054][ROW_W-1:0];
    expected.quar_base = value['h058][ROW_W-1:0];
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
      for (int unsigned bit_index = 0; bit_index < ROW_W; bit_index++) begin
        expected.swizzle[rank].perm[bit_index] =
            value['h080+'h20*rank+4*(bit_index/4)][8*(bit_index%4)+:IDX_W];
      end
      expected.swizzle[rank].xor_mask = value['h098+'h20*rank][ROW_W-1:0];
    end
    return expected;
  endfunction

  function automatic quar_cfg_t expected_quar_cfg();
    quar_cfg_t expected;
    expected.enable = value['h060][0];
    expected.warm = value['h060][1];
    expected.key_seed = value['h064];
    return expected;
  endfunction

  function automatic prac_cfg_t expected_prac_cfg();
    prac_cfg_t expected;
    expected.alert_en = value['h070][0];
    expected.raa_en = value['h070][1];
    expected.pro_en = value['h070][2];
    expected.fixed_en = value['h070][3];
    expected.rfm_per_alert = rfm_per_alert_e'(value['h070][5:4]);
    expected.alert_window = value['h074][7:0];
    expected.alert_stuck = value['h078][15:0];
    expected.raaimt = value['h0C0][RAA_W-1:0];
    expected.raammt = value['h0C4][RAA_W-1:0];
    expected.pro_level = value['h0C8][RAA_W-1:0];
    expected.fixed_interval = value['h0CC][15:0];
    return expected;
  endfunction

  // Cycle model: compare this cycle's outputs, then advance the model
  always @(posedge clk) begin
    if (!rst_ni) begin
      if (pready) fail("PREADY high in reset");
    end else begin
      logic [NUM_ERR-1:0] status_before;
      logic [NUM_ERR-1:0] enable_before;
      thr_t thr_next;
      bit thr_follow;
      logic [31:0] stat_before[NUM_STAT];
      bit log_pop;
      bit log_full;
      bit completed;
      bit clear_status;

      // Outputs of this cycle
      if (thr != m_thr) fail($sformatf("thr_o %p, expected %p", thr, m_thr));
      if (cfg != expected_cfg()) fail("cfg_o differs from the registers");
      if (HAS_QUAR && quar_cfg != expected_quar_cfg())
        fail("quar_cfg_o differs from the registers");
      if (HAS_PRAC && prac_cfg != expected_prac_cfg())
        fail("prac_cfg_o differs from the registers");
      if (cold_boot_exit != m_cold_pulse) fail("cold_boot_exit_o");
      if (ram_inject != inject_fields(m_inject)) begin
        fail($sformatf("ram_inject_o %p, expected %p", ram_inject, inject_fields(m_inject)));
      end
      if (irq != m_irq) fail($sformatf("irq_o %b, expected %b", irq, m_irq));
      if (pready !== (psel && penable && m_phase == 2)) begin
        fail($sformatf("PREADY %b, expected %b", pready, psel && penable && m_phase == 2));
      end
      cold_pulses += cold_boot_exit;

      status_before = m_status;
      enable_before = value['h104][NUM_ERR-1:0];
      thr_next = compute_thr();
      thr_follow = m_thr_follow && !value['h008][0];
      if (value['h008][0]) m_thr_follow = 0;
      stat_before = m_stat;
      m_cold_pulse = 0;
      m_inject = 0;
      log_pop = 0;
      completed = 0;
      clear_status = 0;

      // Transfer: setup registers the request, the first access cycle
      // decodes it and the second completes it
      if (psel && (!penable || m_phase == 0)) begin
        m_addr   = paddr;
        m_write  = pwrite;
        m_wdata  = pwdata;
        m_strobe = pstrb;
        m_phase  = 1;
      end else if (psel && penable && m_phase == 1) begin
        logic [32:0] result;
        if (paddr != m_addr || pwrite != m_write || pwdata != m_wdata || pstrb != m_strobe) begin
          fail("APB request changed after its setup phase");
        end
        result  = decode(m_addr, m_write, m_wdata, m_strobe);
        m_err   = result[32];
        m_rdata = m_write ? 0 : result[31:0];
        m_pop   = !m_write && !m_err && m_addr == 'h300 && m_log.size() != 0;
        m_phase = 2;
      end else if (psel && penable && m_phase == 2) begin
        completed = 1;
        m_phase   = 0;
        transfers++;
        if (pslverr !== m_err) begin
          fail($sformatf("PSLVERR %b at %h, expected %b", pslverr, paddr, m_err));
        end
        if (!pwrite && prdata !== m_rdata) begin
          fail($sformatf("PRDATA %h at %h, expected %h", prdata, paddr, m_rdata));
        end
        slverrs += m_err;
        if (pwrite && !m_err) begin
          apply_write(paddr, pwdata, pstrb);
          clear_status = paddr == 'h100;
        end
        if (!pwrite && !m_err && paddr == 'h300) begin
          if (m_pop) begin
            m_log_row = (32'd1 << 31) | 32'(m_log[0].row);
            log_pop   = 1;
          end else begin
            m_log_row = 0;
          end
        end
      end

      // Interrupt status: a report wins over its clear
      m_irq = |(status_before & enable_before);
      m_status |= err;

      // Statistics: one register stage, then the count; a clear wins
      for (int unsigned index = 0; index < NUM_STAT; index++) begin
        bit cleared;
        cleared = completed && pwrite && !m_err && pstrb != 0 && paddr == 'h200 + 4 * index;
        if (!cleared && m_stat_in[index] && stat_before[index] != '1) begin
          m_stat[index] = stat_before[index] + 1;
        end
      end
      m_stat_in = stat;

      // Event log: an event that finds the log full, or comes in the first
      // cycle after reset, is dropped
      log_full  = m_log.size() == LOG_DEPTH || m_first;
      m_first   = 0;
      if (log_pop) begin
        void'(m_log.pop_front());
        pops++;
      end
      if (log_valid) begin
        if (log_full) begin
          drops++;
          if (!(completed && pwrite && !m_err && pstrb != 0 && paddr == 'h308) &&
              m_dropped != '1) begin
            m_dropped++;
          end
        end else begin
          m_log.push_back(log_evt);
        end
      end

      // Thresholds from the shadows of this cycle, at a boundary or on
      // every edge until the first enabled cycle after reset
      if (epoch.boundary || thr_follow) m_thr = thr_next;
      boundaries += epoch.boundary;
    end
  end

  // Block inputs
  always @(posedge clk) begin
    err <= chance(p_err) ? err_vec_t'($urandom) & err_vec_t'($urandom) : '0;
    stat <= chance(p_stat) ? stat_vec_t'($urandom) : '0;
    log_valid <= chance(p_log);
    log_evt <= '{
        kind: log_kind_e'($urandom_range(4)),
        bank: bank_t'($urandom),
        row: row_t'($urandom),
        count: count_t'($urandom)
    };
    epoch.boundary <= chance(p_boundary) || boundary_request;
    epoch.epoch <= epoch.epoch + epoch_t'(epoch.boundary);
  end

  // APB master
  // Called just after a clock edge; returns just after the edge that completes
  // the transfer, so calls in a row run back to back. Signals change 1 time
  // unit after the edge.
  task automatic apb(bit write, int unsigned addr, logic [31:0] wdata, logic [3:0] strobe);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = APB_ADDR_W'(addr);
    pwdata = wdata;
    pstrb = write ? strobe : 4'h0;
    pprot = 3'($urandom);
    @(posedge clk);
    #1;
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    last_slverr = pslverr;
    last_rdata  = prdata;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'($urandom);
    paddr = APB_ADDR_W'($urandom);
    pwdata = $urandom;
    #0;
  endtask

  task automatic write(int unsigned addr, logic [31:0] wdata, logic [3:0] strobe = 4'hF);
    apb(1'b1, addr, wdata, strobe);
  endtask

  task automatic read(int unsigned addr);
    apb(1'b0, addr, 0, 0);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // A value near the interesting edges of a register
  function automatic logic [31:0] pick_value(reg_t entry);
    case ($urandom_range(
        5
    ))
      0: return $urandom;
      1: return $urandom & entry.mask;
      2: return reset_value[entry.addr] + $urandom_range(3) - 1;
      3:
      return entry.addr == 'h010 ? T_RH_MIN + $urandom_range(
          1
      ) - 1 : entry.addr == 'h014 ? SLACK_MIN + $urandom_range(
          1
      ) - 1 : $urandom_range(
          3
      );
      4:
      return entry.addr == 'h010 ? T_RH_MAX + $urandom_range(
          2
      ) - 1 : entry.addr == 'h014 ? value['h010] / 2 - 2 + $urandom_range(
          1
      ) : $urandom & entry.mask & 32'h1F1F1F1F;
      default: return $urandom_range(ROW_W + 1) * 32'h01010101;
    endcase
  endfunction

  // A write whose PSLVERR the table fixes, and the value the register must then read
  task automatic write_expect(int unsigned addr, logic [31:0] wdata, bit slverr,
                              logic [31:0] readback);
    write(addr, wdata);
    if (last_slverr !== slverr) begin
      fail($sformatf(
           "write of %h to %h: PSLVERR %b, the table says %b", wdata, addr, last_slverr, slverr));
    end
    read(addr);
    if (last_rdata !== readback) begin
      fail($sformatf(
           "%h reads %h after a write of %h, the table says %h", addr, last_rdata, wdata, readback
           ));
    end
  endtask

  // Static, invalid and enabled writes of the quarantine and PRAC registers
  task automatic feature_registers();
    bit q;
    bit p;
    q = HAS_QUAR;
    p = HAS_PRAC;

    // Valid writes while disabled
    write_expect('h060, 32'h3, 0, q ? 32'h3 : 0);
    write_expect('h064, 32'h0123_4567, 0, q ? 32'h0123_4567 : 32'h9E37_79B9);
    write_expect('h070, 32'hFF2F, 0, p ? 32'h2F : 0);
    write_expect('h074, 32'h1_0040, 0, p ? 32'h40 : 102);
    write_expect('h078, 32'h0001_0200, 0, p ? 32'h200 : 4096);
    write_expect('h0C4, 200, 0, p ? 200 : 96);
    write_expect('h0C0, 200, !p, p ? 200 : 32);
    write_expect('h0C8, 32'h7FF, 0, p ? 32'h3FF : 24);
    write_expect('h0CC, 32'h3_0100, 0, p ? 32'h100 : 2340);

    // Invalid values answer PSLVERR and change nothing
    write_expect('h070, 32'h30, 1, p ? 32'h2F : 0);
    write_expect('h078, 0, 1, p ? 32'h200 : 4096);
    write_expect('h078, 32'h1_0000, 1, p ? 32'h200 : 4096);
    write_expect('h0CC, 0, 1, p ? 32'h100 : 2340);
    write_expect('h0C0, 0, 1, p ? 200 : 32);
    write_expect('h0C0, 201, 1, p ? 200 : 32);
    write_expect('h0C4, 199, p, p ? 200 : 96);
    if (!p) begin
      // Checked against the reset values in a build without PRAC
      write_expect('h0C0, 97, 1, 32);
      write_expect('h0C4, 31, 1, 96);
    end

    // Every write while enabled fails and changes nothing
    write('h008, 1);
    write_expect('h060, 0, 1, q ? 32'h3 : 0);
    write_expect('h064, 0, 1, q ? 32'h0123_4567 : 32'h9E37_79B9);
    write_expect('h070, 32'h1, 1, p ? 32'h2F : 0);
    write_expect('h074, 108, 1, p ? 32'h40 : 102);
    write_expect('h078, 4096, 1, p ? 32'h200 : 4096);
    write_expect('h0C0, 32, 1, p ? 200 : 32);
    write_expect('h0C4, 400, 1, p ? 200 : 96);
    write_expect('h0C8, 24, 1, p ? 32'h3FF : 24);
    write_expect('h0CC, 2340, 1, p ? 32'h100 : 2340);
    write('h008, 0);
    write_expect('h070, 32'h1, 0, p ? 32'h1 : 0);
  endtask

  // Active thresholds as THR_ACTIVE and THR_RH_ACTIVE must read them
  task automatic expect_active(int unsigned t_rh, int unsigned slack, int unsigned t_g,
                               int unsigned n_pro, int unsigned blast, string when);
    int unsigned t_h;
    t_h = t_rh / 2 - slack;
    read('h024);
    if (last_rdata !== (t_h | ((t_g < t_h ? t_g : t_h - 1) << 8) | (n_pro << 16) |
                        (32'(blast == 2) << 24))) begin
      fail($sformatf("THR_ACTIVE %h %s", last_rdata, when));
    end
    read('h028);
    if (last_rdata !== (t_rh | (slack << 16))) begin
      fail($sformatf("THR_RH_ACTIVE %h %s", last_rdata, when));
    end
  endtask

  // Thresholds written before the first enable after reset, and after it
  task automatic first_enable();
    int unsigned n_pro_reset;
    n_pro_reset = (T_RH_DEFAULT / 2 - SLACK_DEFAULT) / 2;
    expect_active(T_RH_DEFAULT, SLACK_DEFAULT, T_G_DEFAULT, n_pro_reset, 2, "after reset");
    write('h010, 128);
    write('h01C, 27);
    write('h020, 1);
    expect_active(128, SLACK_DEFAULT, T_G_DEFAULT, 27, 1, "before the first enable");
    write('h008, 1);
    expect_active(128, SLACK_DEFAULT, T_G_DEFAULT, 27, 1, "after the first enable");

    // Enabled, and then disabled again: writes wait for the boundary
    write('h010, 300);
    expect_active(128, SLACK_DEFAULT, T_G_DEFAULT, 27, 1, "while enabled, before a boundary");
    @(negedge clk) boundary_request = 1'b1;
    @(negedge clk) boundary_request = 1'b0;
    idle(2);
    expect_active(300, SLACK_DEFAULT, T_G_DEFAULT, 27, 1, "after a boundary");
    write('h008, 0);
    write('h010, 200);
    write('h018, 40);
    expect_active(300, SLACK_DEFAULT, T_G_DEFAULT, 27, 1, "disabled after an enable");
    @(negedge clk) boundary_request = 1'b1;
    @(negedge clk) boundary_request = 1'b0;
    idle(2);
    expect_active(200, SLACK_DEFAULT, 40, 27, 1, "disabled, after a boundary");

    // A reset starts over
    do_reset(2);
    idle(2);
    expect_active(T_RH_DEFAULT, SLACK_DEFAULT, T_G_DEFAULT, n_pro_reset, 2, "after a second reset");
    write('h010, 256);
    write('h014, 20);
    expect_active(256, 20, T_G_DEFAULT, n_pro_reset, 2, "before the enable after a second reset");
    write('h008, 1);
    write('h014, 30);
    expect_active(256, 20, T_G_DEFAULT, n_pro_reset, 2, "after the enable after a second reset");
  endtask

  // Every value of the five-bit field at every permutation index
  task automatic swizzle_field();
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
      for (int unsigned word = 0; word < PERM_WORDS; word++) begin
        logic [31:0] identity;
        identity = reset_value['h080+'h20*rank+4*word];
        for (int unsigned lane = 0; lane < 4 && 4 * word + lane < ROW_W; lane++) begin
          int unsigned position;
          position = 4 * word + lane;
          for (int unsigned source = 0; source < 32; source++) begin
            logic [31:0] data;
            bit refused;
            data = identity;
            data[8*lane+:8] = 8'(source);
            refused = source >= ROW_W || ((source < TABLE_IDX_W) != (position < TABLE_IDX_W));
            write_expect('h080 + 'h20 * rank + 4 * word, data, refused, refused ? identity : data);
            if (!refused) write('h080 + 'h20 * rank + 4 * word, identity);
          end
        end
      end
    end
  endtask

  task automatic every_register_reset();
    foreach (regs[index]) read(regs[index].addr);
  endtask

  task automatic random_access(int unsigned count);
    for (int unsigned step = 0; step < count; step++) begin
      reg_t entry;
      int unsigned roll;
      entry = regs[$urandom_range(regs.size()-1)];
      roll  = $urandom_range(99);
      if (roll < 5) begin
        // Unmapped or unaligned
        if (chance(50)) write($urandom_range(4095) & ~32'h3, $urandom, 4'($urandom));
        else read(entry.addr | $urandom_range(1, 3));
      end else if (roll < 10) begin
        write('h008, 32'($urandom_range(1)), 4'($urandom));
      end else if (roll < 55) begin
        write(entry.addr, pick_value(entry), chance(70) ? 4'hF : 4'($urandom));
      end else begin
        read(entry.addr);
      end
      if (chance(20)) idle($urandom_range(3));
    end
  endtask

  task automatic do_reset(int unsigned cycles);
    #2;
    rst_ni = 1'b0;
    model_reset();
    repeat (cycles) @(negedge clk);
    rst_ni = 1'b1;
  endtask

  initial begin
    test_name = `TB_STRING(`TB_TEST);
    void'($value$plusargs("test=%s", test_name));
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    build_map();
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    epoch = '0;
    err = '0;
    stat = '0;
    log_valid = 0;
    log_evt = '0;
    p_err = 0;
    p_stat = 0;
    p_log = 0;
    p_boundary = 0;
    boundary_request = 0;
    rst_ni = 1'b1;
    #1;
    rst_ni = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    @(posedge clk);

    case (test_name)
      "reset_values": begin
        every_register_reset();
        // Static registers take writes while disabled
        foreach (regs[index]) begin
          if (regs[index].kind == K_STATIC) write(regs[index].addr, pick_value(regs[index]));
        end
        every_register_reset();
      end
      "feature_registers": begin
        every_register_reset();
        feature_registers();
        do_reset(2);
        idle(2);
        every_register_reset();
      end
      "random": begin
        p_err = 3;
        p_stat = 30;
        p_log = 10;
        p_boundary = 2;
        random_access(4000);
      end
      "boundary": begin
        p_boundary = 0;
        write('h008, 1);
        for (int unsigned round = 0; round < 200; round++) begin
          int unsigned shadow;
          shadow = $urandom_range(4);
          write('h010 + 4 * shadow, pick_value(regs[4+shadow]));
          // A boundary in the setup or access cycle of a write, or just after it
          shadow = $urandom_range(4);
          fork
            write('h010 + 4 * shadow, pick_value(regs[4+shadow]));
            begin
              repeat ($urandom_range(0, 3)) @(negedge clk);
              boundary_request = 1'b1;
              @(negedge clk);
              boundary_request = 1'b0;
            end
          join
          read('h024);
          read('h028);
        end
      end
      "first_enable": first_enable();
      "swizzle_field": swizzle_field();
      "cold_boot": begin
        read('h00C);
        write('h00C, 0);
        write('h00C, 1, 4'h2);
        read('h00C);
        write('h00C, 1);
        read('h00C);
        write('h00C, 1);
        write('h00C, 3);
        idle(3);
        if (cold_pulses != 1) fail($sformatf("%0d cold-boot exit pulses", cold_pulses));
        do_reset(2);
        cold_pulses = 0;
        write('h00C, 1);
        idle(3);
        if (cold_pulses != 1) fail("cold-boot exit after reset");
      end
      "irq_stats": begin
        p_err  = 20;
        p_stat = 50;
        for (int unsigned step = 0; step < 600; step++) begin
          case ($urandom_range(
              4
          ))
            0: write('h104, $urandom, 4'($urandom));
            1: write('h100, $urandom, 4'($urandom));
            2: read('h100);
            3: write('h200 + 4 * $urandom_range(NUM_STAT - 1), $urandom, 4'($urandom));
            default: read('h200 + 4 * $urandom_range(NUM_STAT - 1));
          endcase
        end
        p_err  = 0;
        p_stat = 0;
        idle(4);
        for (int unsigned index = 0; index < NUM_STAT; index++) read('h200 + 4 * index);
      end
      "saturate": begin
        // Start the counters and the drop count just below a carry into the
        // upper half, and then just below the top, and count through each
        for (int unsigned phase = 0; phase < 2; phase++) begin
          logic [31:0] dropped_start;
          p_stat = 60;
          p_log  = 90;
          @(negedge clk);
          dropped_start = (phase == 0) ? 32'h0000_FFF8 : 32'hFFFF_FFF8;
          dut.u_stat.log_dropped_q = dropped_start;
          dut.u_stat.dropped_low_full_q = 1'b0;
          dut.u_stat.dropped_full_q = 1'b0;
          m_dropped = dropped_start;
          for (int unsigned index = 0; index < NUM_STAT; index++) begin
            logic [31:0] start;
            start = (phase == 0) ? {16'(index * 'h0111), 16'hFFF0 + 16'(index[3:0])} :
                32'hFFFF_FFF0 + index[3:0];
            dut.u_stat.stat_count_q[index] = start;
            dut.u_stat.stat_low_full_q[index] = start[15:0] == '1;
            dut.u_stat.stat_full_q[index] = start == '1;
            m_stat[index] = start;
          end
          @(posedge clk);
          for (int unsigned round = 0; round < 6; round++) begin
            for (int unsigned index = 0; index < NUM_STAT; index++) read('h200 + 4 * index);
            read('h308);
          end
          p_stat = 0;
          p_log  = 0;
          idle(4);
          read('h308);
          if (phase == 0 && m_dropped[31:16] == '0) fail("drop count did not carry");
          if (phase == 1 && m_dropped != '1) fail("drop count did not reach the top");
          for (int unsigned index = 0; index < NUM_STAT; index++) begin
            read('h200 + 4 * index);
            if (phase == 0 && m_stat[index][31:16] == 16'(index * 'h0111)) begin
              fail($sformatf("counter %0d did not carry into its upper half", index));
            end
            if (phase == 1 && m_stat[index] != '1) begin
              fail($sformatf("counter %0d did not reach the top", index));
            end
          end
        end
      end
      "log": begin
        for (int unsigned round = 0; round < 20; round++) begin
          p_log = (round % 3 == 0) ? 90 : 20;
          repeat ($urandom_range(
              10, 80
          )) begin
            if (chance(60)) read('h300);
            else if (chance(50)) read('h304);
            else if (chance(50)) read('h30C);
            else if (chance(70)) read('h308);
            else write('h308, $urandom, chance(30) ? 4'h0 : 4'($urandom));
          end
        end
        p_log = 0;
        repeat (LOG_DEPTH + 2) read('h300);
        if (drops == 0 || pops < LOG_DEPTH) fail("log test saw no overflow");
      end
      "reset": begin
        p_err = 3;
        p_stat = 30;
        p_log = 10;
        p_boundary = 2;
        for (int unsigned round = 0; round < 10; round++) begin
          fork
            random_access(50 + $urandom_range(100));
            begin
              repeat ($urandom_range(100, 600)) @(negedge clk);
              do_reset(1 + $urandom_range(3));
            end
          join_any
          wait fork;
          // An access in the first cycle after reset
          write('h008, 1);
          read('h008);
        end
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    idle(5);
    $display("transfers %0d, PSLVERR %0d, boundaries %0d, pops %0d, drops %0d", transfers, slverrs,
             boundaries, pops, drops);
    if (transfers == 0) fail("no transfers");
    if (errors != 0) $fatal(1, "tb_rhm_regs %s: %0d errors", test_name, errors);
    $display("tb_rhm_regs %s seed %0d", test_name, seed);
    $display("PASS tb_rhm_regs");
    $finish;
  end

  initial begin
    #(10 * 200000);
    $fatal(1, "watchdog");
  end

endmodule
