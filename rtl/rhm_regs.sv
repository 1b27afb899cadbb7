// APB4 register file of the block
//
// The setup phase of every transfer registers the address, data and strobes.
// The first access cycle decodes them, checks a write and registers the read
// data and PSLVERR, and the second completes with PRDATA from a flop, so every
// transfer has one wait state. Thresholds are written to shadow registers and
// reach thr_o on the clock edge where epoch_i.boundary is high, and on every
// edge until the block is first enabled after reset. Static registers refuse
// writes while CTRL.ENABLE is set. The quarantine and PRAC registers keep
// their reset values in a build without the feature.
`include "rhm_assert.svh"

module rhm_regs
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
    parameter bit QUAR_EN = HAS_QUAR,
    parameter bit PRAC_EN = HAS_PRAC
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic [  APB_ADDR_W-1:0] paddr_i,
    input  logic [  APB_DATA_W-1:0] pwdata_i,
    input  logic [APB_DATA_W/8-1:0] pstrb_i,
    input  logic [             2:0] pprot_i,
    output logic                    pready_o,
    output logic [  APB_DATA_W-1:0] prdata_o,
    output logic                    pslverr_o,

    // Block state
    input  epoch_info_t epoch_i,
    output thr_t        thr_o,
    output static_cfg_t cfg_o,
    output quar_cfg_t   quar_cfg_o,
    output prac_cfg_t   prac_cfg_o,
    output logic        cold_boot_exit_o,
    output ram_inject_t ram_inject_o,
    input  err_vec_t    err_i,
    input  stat_vec_t   stat_i,
    input  logic        log_valid_i,
    input  log_evt_t    log_i,
    output logic        irq_o
);

  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned IDX_W = $bits(bit_idx_t);
  localparam int unsigned PERM_FIELD_W = 5;
  localparam int unsigned PERM_PER_WORD = 4;
  localparam int unsigned PERM_WORDS = (ROW_W + PERM_PER_WORD - 1) / PERM_PER_WORD;
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h5248_0100;
  localparam logic [15:0] META_TIMEOUT_DEFAULT = 16'd4096;
  localparam logic [3:0] POSTPONE_DEFAULT = 4'd4;

  typedef logic [DATA_W-1:0] word_t;
  typedef logic [WORD_W-1:0] word_addr_t;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_DECODE,
    PHASE_DONE
  } phase_e;

  // Word addresses (byte offset / 4)
  localparam word_addr_t A_ID = word_addr_t'('h000 >> 2);
  localparam word_addr_t A_HWCFG = word_addr_t'('h004 >> 2);
  localparam word_addr_t A_CTRL = word_addr_t'('h008 >> 2);
  localparam word_addr_t A_COLD_BOOT = word_addr_t'('h00C >> 2);
  localparam word_addr_t A_T_RH = word_addr_t'('h010 >> 2);
  localparam word_addr_t A_SLACK = word_addr_t'('h014 >> 2);
  localparam word_addr_t A_T_G = word_addr_t'('h018 >> 2);
  localparam word_addr_t A_N_PRO = word_addr_t'('h01C >> 2);
  localparam word_addr_t A_BLAST = word_addr_t'('h020 >> 2);
  localparam word_addr_t A_THR_ACTIVE = word_addr_t'('h024 >> 2);
  localparam word_addr_t A_THR_RH_ACTIVE = word_addr_t'('h028 >> 2);
  localparam word_addr_t A_RAM_INJECT = word_addr_t'('h02C >> 2);
  localparam word_addr_t A_REFS = word_addr_t'('h040 >> 2);
  localparam word_addr_t A_FGR = word_addr_t'('h044 >> 2);
  localparam word_addr_t A_TREFI = word_addr_t'('h048 >> 2);
  localparam word_addr_t A_POSTPONE = word_addr_t'('h04C >> 2);
  localparam word_addr_t A_META_TIMEOUT = word_addr_t'('h050 >> 2);
  localparam word_addr_t A_TABLE_BASE = word_addr_t'('h054 >> 2);
  localparam word_addr_t A_QUAR_BASE = word_addr_t'('h058 >> 2);
  localparam word_addr_t A_SWIZZLE = word_addr_t'('h080 >> 2);
  localparam int unsigned SWIZZLE_STRIDE = 'h20 >> 2;
  localparam int unsigned SWIZZLE_XOR = 'h18 >> 2;
  localparam word_addr_t A_IRQ_STATUS = word_addr_t'('h100 >> 2);
  localparam word_addr_t A_IRQ_ENABLE = word_addr_t'('h104 >> 2);
  localparam word_addr_t A_STAT = word_addr_t'('h200 >> 2);
  localparam word_addr_t A_LOG_POP = word_addr_t'('h300 >> 2);
  localparam word_addr_t A_LOG_ROW = word_addr_t'('h304 >> 2);
  localparam word_addr_t A_LOG_DROPPED = word_addr_t'('h308 >> 2);
  localparam word_addr_t A_LOG_LEVEL = word_addr_t'('h30C >> 2);

  // Reset thresholds
  localparam logic [T_RH_W-1:0] T_RH_RESET = T_RH_W'(T_RH_DEFAULT);
  localparam logic [SLACK_W-1:0] SLACK_RESET = SLACK_W'(SLACK_DEFAULT);
  localparam count_t T_H_RESET = count_t'(T_RH_DEFAULT / 2 - SLACK_DEFAULT);
  localparam count_t T_G_RESET = count_t'(T_G_DEFAULT);
  localparam count_t N_PRO_RESET = count_t'((T_RH_DEFAULT / 2 - SLACK_DEFAULT) / 2);

  function automatic word_t merge(word_t old_value, word_t value, logic [STRB_W-1:0] lanes);
    word_t merged;
    for (int unsigned lane = 0; lane < STRB_W; lane++) begin
      merged[8*lane+:8] = lanes[lane] ? value[8*lane+:8] : old_value[8*lane+:8];
    end
    return merged;
  endfunction

  // t_h = t_rh / 2 - slack, checked to stay at least 2
  function automatic logic t_h_ok(logic [T_RH_W-2:0] half_t_rh, logic [SLACK_W-1:0] slack);
    return {1'b0, half_t_rh} >= ({1'b0, slack} + (SLACK_W + 1)'(2));
  endfunction

  function automatic thr_t thresholds(logic [T_RH_W-1:0] t_rh, logic [SLACK_W-1:0] slack,
                                      count_t t_g, count_t n_pro, logic blast2);
    thr_t   value;
    count_t t_h;
    t_h = count_t'(t_rh[T_RH_W-1:1]) - count_t'(slack);
    value.t_rh = t_rh;
    value.slack = slack;
    value.t_h = t_h;
    value.t_g = (t_g < t_h) ? t_g : t_h - 1'b1;
    value.n_pro = n_pro;
    value.blast2 = blast2;
    return value;
  endfunction

  // Registers
  logic enable_q;
  logic thr_follow_q;
  logic thr_follow;
  logic swizzle_ok_q;
  logic cold_done_q;
  logic cold_pulse_q;
  logic [T_RH_W-1:0] t_rh_q;
  logic [SLACK_W-1:0] slack_q;
  count_t t_g_q;
  count_t n_pro_q;
  logic [1:0] blast_q;
  thr_t thr_q;
  ram_inject_t inject_q;
  logic [REF_CNT_W-1:0] refs_q;
  logic fgr_q;
  logic [TREFI_W-1:0] trefi_q;
  logic [3:0] postpone_q;
  logic [15:0] timeout_q;
  row_t table_base_q;
  row_t quar_base_q;
  swizzle_t [NUM_RANKS-1:0] swizzle_q;
  quar_cfg_t quar_cfg;
  prac_cfg_t prac_cfg;
  logic feature_hit;
  word_t feature_rdata;
  logic feature_ok;
  err_vec_t irq_status_q;
  err_vec_t irq_enable_q;
  logic irq_q;
  word_t [NUM_STAT-1:0] stat_count;
  logic [ROW_W-1:0] log_row;
  logic log_row_valid;
  word_t log_dropped;

  // Event log
  logic log_out_valid;
  logic log_pop;
  log_evt_t log_head;
  logic [LOG_CNT_W-1:0] log_level;

  // Transfer state
  phase_e phase_q;
  logic setup;
  logic decode;
  logic access;
  logic complete;
  logic write_q;
  logic aligned_q;
  logic error_q;
  word_t rdata_q;
  logic error_d;
  word_t rdata_d;
  word_addr_t addr_q;
  word_t wdata_q;
  logic [STRB_W-1:0] strobe_q;
  logic [STRB_W-1:0] check_strobe_q;
  logic any_strobe;
  logic commit;
  logic log_pop_valid_q;

  // A setup phase, or an access phase that finds no transfer started (reset
  // ended between its phases), registers the request. Decode and completion
  // then take one access cycle each. The decode registers, writes and log
  // pops act on the phase alone, without PSEL and PENABLE, to keep the ports
  // off the long decode and counter paths. APB holds PSEL and PENABLE until
  // PREADY, and HeldToCompletion checks that.
  assign setup = psel_i && (!penable_i || (phase_q == PHASE_IDLE));
  assign decode = phase_q == PHASE_DECODE;
  assign complete = phase_q == PHASE_DONE;
  assign access = psel_i && penable_i && complete;
  assign commit = complete && write_q && !error_q;
  assign any_strobe = |strobe_q;

  // The value checks read a copy of the strobes, to keep them off the large
  // fan-out of strobe_q to the write data. The copy is cleared for reads,
  // which are not checked, so synthesis cannot join the two.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PHASE_IDLE;
      write_q <= 1'b0;
      aligned_q <= 1'b0;
      addr_q <= '0;
      wdata_q <= '0;
      strobe_q <= '0;
      check_strobe_q <= '0;
    end else if (setup) begin
      phase_q <= PHASE_DECODE;
      write_q <= pwrite_i;
      aligned_q <= paddr_i[1:0] == '0;
      addr_q <= paddr_i[APB_ADDR_W-1:2];
      wdata_q <= pwdata_i;
      strobe_q <= pstrb_i;
      check_strobe_q <= pwrite_i ? pstrb_i : '0;
    end else if (decode && psel_i && penable_i) begin
      phase_q <= PHASE_DONE;
    end else if (complete) begin
      phase_q <= PHASE_IDLE;
    end
  end

  // Decode, write checks and read data
  always_comb begin
    word_t merged;
    logic  mapped;
    logic  read_only;
    logic  is_static;
    logic  value_ok;

    rdata_d = '0;
    mapped = 1'b1;
    read_only = 1'b0;
    is_static = 1'b0;
    value_ok = 1'b1;
    merged = '0;

    case (addr_q)
      A_ID: begin
        rdata_d   = ID_VALUE;
        read_only = 1'b1;
      end
      A_HWCFG: begin
        rdata_d[7:0] = 8'(ROW_W);
        rdata_d[15:8] = 8'(BANK_W);
        rdata_d[16] = QUAR_EN;
        rdata_d[17] = PRAC_EN;
        read_only = 1'b1;
      end
      A_CTRL: begin
        rdata_d[0] = enable_q;
        value_ok   = !(check_strobe_q[0] && wdata_q[0] && !enable_q && !swizzle_ok_q);
      end
      A_COLD_BOOT: begin
        rdata_d[0] = cold_done_q;
        value_ok   = !(cold_done_q && check_strobe_q[0] && wdata_q[0]);
      end
      A_T_RH: begin
        rdata_d[T_RH_W-1:0] = t_rh_q;
        merged = merge(word_t'(t_rh_q), wdata_q, check_strobe_q);
        value_ok = (merged <= word_t'(T_RH_MAX)) && (merged >= word_t'(T_RH_MIN)) &&
            t_h_ok(merged[T_RH_W-1:1], slack_q);
      end
      A_SLACK: begin
        rdata_d[SLACK_W-1:0] = slack_q;
        merged = merge(word_t'(slack_q), wdata_q, check_strobe_q);
        value_ok = (merged[DATA_W-1:SLACK_W] == '0) && (merged >= word_t'(SLACK_MIN)) &&
            t_h_ok(t_rh_q[T_RH_W-1:1], merged[SLACK_W-1:0]);
      end
      A_T_G: begin
        rdata_d[COUNT_W-1:0] = t_g_q;
        merged = merge(word_t'(t_g_q), wdata_q, check_strobe_q);
        value_ok = (merged[DATA_W-1:COUNT_W] == '0) && (merged != '0);
      end
      A_N_PRO: begin
        rdata_d[COUNT_W-1:0] = n_pro_q;
        merged = merge(word_t'(n_pro_q), wdata_q, check_strobe_q);
        value_ok = merged[DATA_W-1:COUNT_W] == '0;
      end
      A_BLAST: begin
        rdata_d[1:0] = blast_q;
        merged = merge(word_t'(blast_q), wdata_q, check_strobe_q);
        value_ok = (merged == word_t'(1)) || (merged == word_t'(2));
      end
      A_THR_ACTIVE: begin
        rdata_d[7:0] = thr_q.t_h;
        rdata_d[15:8] = thr_q.t_g;
        rdata_d[23:16] = thr_q.n_pro;
        rdata_d[24] = thr_q.blast2;
        read_only = 1'b1;
      end
      A_THR_RH_ACTIVE: begin
        rdata_d[T_RH_W-1:0] = thr_q.t_rh;
        rdata_d[16+:SLACK_W] = thr_q.slack;
        read_only = 1'b1;
      end
      A_RAM_INJECT: begin
      end
      A_REFS: begin
        rdata_d[REF_CNT_W-1:0] = refs_q;
        merged = merge(word_t'(refs_q), wdata_q, check_strobe_q);
        value_ok = (merged[DATA_W-1:REF_CNT_W] == '0) && (merged != '0);
        is_static = 1'b1;
      end
      A_FGR: begin
        rdata_d[0] = fgr_q;
        is_static  = 1'b1;
      end
      A_TREFI: begin
        rdata_d[TREFI_W-1:0] = trefi_q;
        merged = merge(word_t'(trefi_q), wdata_q, check_strobe_q);
        value_ok = (merged[DATA_W-1:TREFI_W] == '0) && (merged != '0);
        is_static = 1'b1;
      end
      A_POSTPONE: begin
        rdata_d[3:0] = postpone_q;
        is_static = 1'b1;
      end
      A_META_TIMEOUT: begin
        rdata_d[15:0] = timeout_q;
        is_static = 1'b1;
      end
      A_TABLE_BASE: begin
        rdata_d[ROW_W-1:0] = table_base_q;
        merged = merge(word_t'(table_base_q), wdata_q, check_strobe_q);
        value_ok = merged[TABLE_IDX_W-1:0] == '0;
        is_static = 1'b1;
      end
      A_QUAR_BASE: begin
        rdata_d[ROW_W-1:0] = quar_base_q;
        is_static = 1'b1;
      end
      A_IRQ_STATUS: begin
        rdata_d[NUM_ERR-1:0] = irq_status_q;
      end
      A_IRQ_ENABLE: begin
        rdata_d[NUM_ERR-1:0] = irq_enable_q;
      end
      A_LOG_POP: begin
        rdata_d[31] = log_out_valid;
        rdata_d[24+:$bits(log_kind_e)] = log_out_valid ? log_head.kind : '0;
        rdata_d[16+:BANK_W] = log_out_valid ? log_head.bank : '0;
        rdata_d[COUNT_W-1:0] = log_out_valid ? log_head.count : '0;
        read_only = 1'b1;
      end
      A_LOG_ROW: begin
        rdata_d[31] = log_row_valid;
        rdata_d[ROW_W-1:0] = log_row;
        read_only = 1'b1;
      end
      A_LOG_DROPPED: begin
        rdata_d = log_dropped;
      end
      A_LOG_LEVEL: begin
        rdata_d[LOG_CNT_W-1:0] = log_level;
        read_only = 1'b1;
      end
      default: begin
        mapped = 1'b0;

        // Quarantine and PRAC
        if (feature_hit) begin
          mapped = 1'b1;
          is_static = 1'b1;
          rdata_d = feature_rdata;
          value_ok = feature_ok;
        end

        // Statistics
        for (int unsigned index = 0; index < NUM_STAT; index++) begin
          if (addr_q == A_STAT + word_addr_t'(index)) begin
            mapped  = 1'b1;
            rdata_d = stat_count[index];
          end
        end

        // Swizzle, per rank
        for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
          for (int unsigned index = 0; index < PERM_WORDS; index++) begin
            if (addr_q == A_SWIZZLE + word_addr_t'(rank * SWIZZLE_STRIDE + index)) begin
              mapped = 1'b1;
              is_static = 1'b1;
              for (int unsigned lane = 0; lane < PERM_PER_WORD; lane++) begin
                if (index * PERM_PER_WORD + lane < ROW_W) begin
                  rdata_d[8*lane+:IDX_W] = swizzle_q[rank].perm[index*PERM_PER_WORD+lane];
                  // Check the whole field, which is wider than an index in
                  // the reduced size, so that no high index wraps into range
                  merged[8*lane+:PERM_FIELD_W] = check_strobe_q[lane] ?
                      wdata_q[8*lane+:PERM_FIELD_W] : rdata_d[8*lane+:PERM_FIELD_W];
                  // The low physical bits, which number the table's rows,
                  // take low logical bits and the others the rest
                  if ((32'(merged[8*lane+:PERM_FIELD_W]) >= ROW_W) ||
                      ((32'(merged[8*lane+:PERM_FIELD_W]) < TABLE_IDX_W) !=
                       (index * PERM_PER_WORD + lane < TABLE_IDX_W))) begin
                    value_ok = 1'b0;
                  end
                end
              end
            end
          end
          if (addr_q == A_SWIZZLE + word_addr_t'(rank * SWIZZLE_STRIDE + SWIZZLE_XOR)) begin
            mapped = 1'b1;
            is_static = 1'b1;
            rdata_d[ROW_W-1:0] = swizzle_q[rank].xor_mask;
          end
        end
      end
    endcase

    if (!mapped || !aligned_q) begin
      error_d = 1'b1;
      rdata_d = '0;
    end else if (write_q) begin
      error_d = read_only || (is_static && enable_q) || !value_ok;
    end else begin
      error_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= 1'b0;
      rdata_q <= '0;
      log_pop_valid_q <= 1'b0;
    end else if (decode) begin
      error_q <= error_d;
      rdata_q <= write_q ? '0 : rdata_d;
      // A read of LOG_POP fails only when unaligned, so the pop does not
      // wait for error_d
      log_pop_valid_q <= !write_q && aligned_q && (addr_q == A_LOG_POP) && log_out_valid;
    end
  end

  assign pready_o  = access;
  assign prdata_o  = rdata_q;
  assign pslverr_o = access && error_q;

  // Every rank's swizzle is a permutation, checked when the block is enabled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swizzle_ok_q <= 1'b1;
    end else begin
      logic ok;
      ok = 1'b1;
      for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
        logic [ROW_W-1:0] used;
        used = '0;
        for (int unsigned bit_pos = 0; bit_pos < ROW_W; bit_pos++) begin
          used = used | (ROW_W'(1) << swizzle_q[rank].perm[bit_pos]);
        end
        ok = ok && (&used);
      end
      swizzle_ok_q <= ok;
    end
  end

  // Register writes
  word_t merged_wdata;
  logic  write_ctrl;
  logic  write_cold;

  always_comb begin
    case (addr_q)
      A_T_RH: merged_wdata = merge(word_t'(t_rh_q), wdata_q, strobe_q);
      A_SLACK: merged_wdata = merge(word_t'(slack_q), wdata_q, strobe_q);
      A_T_G: merged_wdata = merge(word_t'(t_g_q), wdata_q, strobe_q);
      A_N_PRO: merged_wdata = merge(word_t'(n_pro_q), wdata_q, strobe_q);
      A_BLAST: merged_wdata = merge(word_t'(blast_q), wdata_q, strobe_q);
      A_CTRL: merged_wdata = merge(word_t'(enable_q), wdata_q, strobe_q);
      A_REFS: merged_wdata = merge(word_t'(refs_q), wdata_q, strobe_q);
      A_FGR: merged_wdata = merge(word_t'(fgr_q), wdata_q, strobe_q);
      A_TREFI: merged_wdata = merge(word_t'(trefi_q), wdata_q, strobe_q);
      A_POSTPONE: merged_wdata = merge(word_t'(postpone_q), wdata_q, strobe_q);
      A_META_TIMEOUT: merged_wdata = merge(word_t'(timeout_q), wdata_q, strobe_q);
      A_TABLE_BASE: merged_wdata = merge(word_t'(table_base_q), wdata_q, strobe_q);
      A_QUAR_BASE: merged_wdata = merge(word_t'(quar_base_q), wdata_q, strobe_q);
      A_IRQ_ENABLE: merged_wdata = merge(word_t'(irq_enable_q), wdata_q, strobe_q);
      default:
      merged_wdata = wdata_q & {{8{strobe_q[3]}}, {8{strobe_q[2]}}, {8{strobe_q[1]}}, {8{strobe_q[0]}}};
    endcase
  end

  assign write_ctrl = commit && (addr_q == A_CTRL);
  assign write_cold = commit && (addr_q == A_COLD_BOOT) && strobe_q[0] && wdata_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      cold_done_q <= 1'b0;
      cold_pulse_q <= 1'b0;
      inject_q <= '0;
      t_rh_q <= T_RH_RESET;
      slack_q <= SLACK_RESET;
      t_g_q <= T_G_RESET;
      n_pro_q <= N_PRO_RESET;
      blast_q <= 2'd2;
      refs_q <= REF_CNT_W'(REFS_PER_EPOCH_DEFAULT);
      fgr_q <= 1'b0;
      trefi_q <= TREFI_W'(TREFI_DEFAULT);
      postpone_q <= POSTPONE_DEFAULT;
      timeout_q <= META_TIMEOUT_DEFAULT;
      table_base_q <= row_t'(TABLE_BASE_DEFAULT);
      quar_base_q <= row_t'(QUAR_BASE_DEFAULT);
      irq_enable_q <= '0;
      for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
        swizzle_q[rank].xor_mask <= '0;
        for (int unsigned index = 0; index < ROW_W; index++) begin
          swizzle_q[rank].perm[index] <= bit_idx_t'(index);
        end
      end
    end else begin
      cold_pulse_q <= write_cold && !cold_done_q;
      inject_q <= '0;
      if (commit && (addr_q == A_RAM_INJECT)) begin
        inject_q.multi   <= merged_wdata[NUM_RAM_CLASS-1:0];
        inject_q.single  <= merged_wdata[8+:NUM_RAM_CLASS];
        inject_q.bit_pos <= merged_wdata[23:16];
      end
      if (write_ctrl) enable_q <= merged_wdata[0];
      if (write_cold) cold_done_q <= 1'b1;

      if (commit) begin
        case (addr_q)
          A_T_RH: t_rh_q <= merged_wdata[T_RH_W-1:0];
          A_SLACK: slack_q <= merged_wdata[SLACK_W-1:0];
          A_T_G: t_g_q <= merged_wdata[COUNT_W-1:0];
          A_N_PRO: n_pro_q <= merged_wdata[COUNT_W-1:0];
          A_BLAST: blast_q <= merged_wdata[1:0];
          A_REFS: refs_q <= merged_wdata[REF_CNT_W-1:0];
          A_FGR: fgr_q <= merged_wdata[0];
          A_TREFI: trefi_q <= merged_wdata[TREFI_W-1:0];
          A_POSTPONE: postpone_q <= merged_wdata[3:0];
          A_META_TIMEOUT: timeout_q <= merged_wdata[15:0];
          A_TABLE_BASE: table_base_q <= merged_wdata[ROW_W-1:0];
          A_QUAR_BASE: quar_base_q <= merged_wdata[ROW_W-1:0];
          A_IRQ_ENABLE: irq_enable_q <= merged_wdata[NUM_ERR-1:0];
          default: begin
            for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
              for (int unsigned index = 0; index < PERM_WORDS; index++) begin
                if (addr_q == A_SWIZZLE + word_addr_t'(rank * SWIZZLE_STRIDE + index)) begin
                  for (int unsigned lane = 0; lane < PERM_PER_WORD; lane++) begin
                    if ((index * PERM_PER_WORD + lane < ROW_W) && strobe_q[lane]) begin
                      swizzle_q[rank].perm[index*PERM_PER_WORD+lane] <= wdata_q[8*lane+:IDX_W];
                    end
                  end
                end
              end
              if (addr_q == A_SWIZZLE + word_addr_t'(rank * SWIZZLE_STRIDE + SWIZZLE_XOR)) begin
                swizzle_q[rank].xor_mask <=
                    merge(word_t'(swizzle_q[rank].xor_mask), wdata_q, strobe_q) [ROW_W-1:0];
              end
            end
          end
        endcase
      end
    end
  end

  // Quarantine and PRAC registers
  rhm_regs_cfg #(
      .QUAR_EN(QUAR_EN),
      .PRAC_EN(PRAC_EN)
  ) u_cfg (
      .clk_i,
      .rst_ni,
      .addr_i        (addr_q),
      .wdata_i       (wdata_q),
      .strobe_i      (strobe_q),
      .check_strobe_i(check_strobe_q),
      .commit_i      (commit),
      .hit_o         (feature_hit),
      .rdata_o       (feature_rdata),
      .value_ok_o    (feature_ok),
      .quar_cfg_o    (quar_cfg),
      .prac_cfg_o    (prac_cfg)
  );

  assign quar_cfg_o = quar_cfg;
  assign prac_cfg_o = prac_cfg;

  // Active thresholds, loaded from the shadows at the epoch boundary. Until
  // the first enable after reset they follow the shadows, because the tracker
  // has counted nothing yet and the reset values would hold for a whole epoch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_follow_q <= 1'b1;
    end else if (enable_q) begin
      thr_follow_q <= 1'b0;
    end
  end

  assign thr_follow = thr_follow_q && !enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thr_q <= '{
          t_rh: T_RH_RESET,
          slack: SLACK_RESET,
          t_h: T_H_RESET,
          t_g: T_G_RESET,
          n_pro: N_PRO_RESET,
          blast2: 1'b1
      };
    end else if (epoch_i.boundary || thr_follow) begin
      thr_q <= thresholds(t_rh_q, slack_q, t_g_q, n_pro_q, blast_q == 2'd2);
    end
  end

  assign thr_o = thr_q;

  always_comb begin
    cfg_o = '{
        enable: enable_q,
        fgr: fgr_q,
        refs_per_epoch: refs_q,
        trefi: trefi_q,
        postpone_max: postpone_q,
        meta_timeout: timeout_q,
        table_base: table_base_q,
        quar_base: quar_base_q,
        swizzle: swizzle_q
    };
  end

  assign cold_boot_exit_o = cold_pulse_q;
  assign ram_inject_o = inject_q;

  // Interrupt. A report in the same cycle as its clear stays set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (commit && (addr_q == A_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~merged_wdata[NUM_ERR-1:0]) | err_i;
      end else begin
        irq_status_q <= irq_status_q | err_i;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Statistics and event log. The counter to clear is chosen in the decode
  // cycle, to keep the address compare off the incrementer path. A counter
  // write fails only when unaligned, so the clear does not wait for the value
  // checks.
  stat_vec_t stat_clear_q;
  logic dropped_clear_q;
  logic log_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_clear_q <= '0;
      dropped_clear_q <= 1'b0;
    end else if (decode) begin
      dropped_clear_q <= write_q && aligned_q && any_strobe && (addr_q == A_LOG_DROPPED);
      for (int unsigned index = 0; index < NUM_STAT; index++) begin
        stat_clear_q[index] <= write_q && aligned_q && any_strobe &&
            (addr_q == A_STAT + word_addr_t'(index));
      end
    end
  end

  assign log_pop  = complete && log_pop_valid_q;
  assign log_read = complete && !write_q && !error_q && (addr_q == A_LOG_POP);

  rhm_regs_stat #(
      .LOG_DEPTH(LOG_DEPTH)
  ) u_stat (
      .clk_i,
      .rst_ni,
      .stat_i          (stat_i),
      .stat_clear_i    (stat_clear_q & {NUM_STAT{complete}}),
      .stat_count_o    (stat_count),
      .log_valid_i     (log_valid_i),
      .log_i           (log_i),
      .log_pop_i       (log_pop),
      .log_read_i      (log_read),
      .dropped_clear_i (complete && dropped_clear_q),
      .log_head_valid_o(log_out_valid),
      .log_head_o      (log_head),
      .log_level_o     (log_level),
      .log_row_o       (log_row),
      .log_row_valid_o (log_row_valid),
      .log_dropped_o   (log_dropped)
  );

  // Protection attributes are accepted and ignored, and u_stat latches the
  // row of the log head itself
  logic unused_ok;

  assign unused_ok = ^{pprot_i, merged_wdata[DATA_W-1:ROW_W], epoch_i, log_head.row};

  // Assertions
  logic [$bits(static_cfg_t)+$bits(quar_cfg_t)+$bits(prac_cfg_t)-2:0] static_fields;

  assign static_fields = {
    refs_q,
    fgr_q,
    trefi_q,
    postpone_q,
    timeout_q,
    table_base_q,
    quar_base_q,
    swizzle_q,
    quar_cfg,
    prac_cfg
  };

  `RHM_ASSERT_KNOWN(PselKnown, psel_i)
  `RHM_ASSERT_KNOWN(PenableKnown, psel_i && penable_i)
  `RHM_ASSERT(PenableAfterSetup, (psel_i && !penable_i) |=> (psel_i && penable_i))
  `RHM_ASSERT(AccessHeld, (psel_i && penable_i && !pready_o) |=> (psel_i && penable_i && $stable
                          (paddr_i) && $stable(pwrite_i)))
  `RHM_ASSERT(ThrOnlyAtBoundary, !(epoch_i.boundary || thr_follow) |=> $stable(thr_o))
  `RHM_ASSERT(StaticWhileEnabled, enable_q |=> $stable(static_fields))
  `RHM_ASSERT(ThresholdsSafe, (thr_q.t_h >= count_t'(2)) && (thr_q.t_g < thr_q.t_h))
  `RHM_ASSERT_IMPLY(ColdBootDone, cold_pulse_q, cold_done_q)
  `RHM_ASSERT(ColdBootSingle, cold_pulse_q |=> !cold_pulse_q)
  `RHM_ASSERT_IMPLY(ReadyOnlyInAccess, pready_o, psel_i && penable_i)
  `RHM_ASSERT(OneWaitState, decode |=> (!(psel_i && penable_i) || pready_o))
  `RHM_ASSERT_IMPLY(HeldToCompletion, phase_q != PHASE_IDLE, psel_i && penable_i)
  `RHM_ASSERT_KNOWN(PhaseKnown, phase_q)
  `RHM_ASSERT_IMPLY(StatClearCommits, complete && (stat_clear_q != '0), commit)
  `RHM_ASSERT_IMPLY(DroppedClearCommits, complete && dropped_clear_q, commit)

endmodule
