// Register map as the testbench uses it, after the register header
package rhm_tb_regs_pkg;

  localparam int unsigned REG_ID = 'h000;
  localparam int unsigned REG_ID_VALUE = 'h5248_0100;
  localparam int unsigned REG_CTRL = 'h008;
  localparam int unsigned REG_CTRL_ENABLE = 'h1;
  localparam int unsigned REG_COLD_BOOT = 'h00c;
  localparam int unsigned REG_COLD_BOOT_KEY = 'h1;
  localparam int unsigned REG_T_RH = 'h010;
  localparam int unsigned REG_SLACK = 'h014;
  localparam int unsigned REG_T_G = 'h018;
  localparam int unsigned REG_N_PRO = 'h01c;
  localparam int unsigned REG_BLAST = 'h020;
  localparam int unsigned REG_THR_ACTIVE = 'h024;
  localparam int unsigned REG_THR_RH_ACTIVE = 'h028;
  localparam int unsigned REG_REFS_PER_EPOCH = 'h040;
  localparam int unsigned REG_FGR = 'h044;
  localparam int unsigned REG_TREFI = 'h048;
  localparam int unsigned REG_POSTPONE_MAX = 'h04c;
  localparam int unsigned REG_META_TIMEOUT = 'h050;
  localparam int unsigned REG_TABLE_BASE = 'h054;
  localparam int unsigned REG_QUAR_BASE = 'h058;
  localparam int unsigned REG_HWCFG = 'h004;
  localparam int unsigned REG_QUAR_CTRL = 'h060;
  localparam int unsigned REG_QUAR_CTRL_ENABLE = 'h1;
  localparam int unsigned REG_QUAR_CTRL_WARM = 'h2;
  localparam int unsigned REG_QUAR_KEY = 'h064;
  localparam int unsigned REG_QUAR_KEY_RESET = 'h9E37_79B9;
  localparam int unsigned REG_PRAC_CTRL = 'h070;
  localparam int unsigned REG_PRAC_WINDOW = 'h074;
  localparam int unsigned REG_PRAC_STUCK = 'h078;
  localparam int unsigned REG_RAAIMT = 'h0c0;
  localparam int unsigned REG_RAAMMT = 'h0c4;
  localparam int unsigned REG_PRO_LEVEL = 'h0c8;
  localparam int unsigned REG_FIXED_INTERVAL = 'h0cc;
  localparam int unsigned HWCFG_QUAR_BIT = 16;
  localparam int unsigned HWCFG_PRAC_BIT = 17;
  localparam int unsigned REG_ERR_STATUS = 'h100;
  localparam int unsigned REG_IRQ_ENABLE = 'h104;
  localparam int unsigned REG_LOG_POP = 'h300;
  localparam int unsigned REG_LOG_ROW = 'h304;
  localparam int unsigned REG_LOG_DROPPED = 'h308;
  localparam int unsigned REG_UNMAPPED = 'h030;

  function automatic int unsigned reg_swz_perm(input int unsigned rank, input int unsigned word);
    return 'h080 + 'h20 * rank + 4 * word;
  endfunction

  function automatic int unsigned reg_swz_xor(input int unsigned rank);
    return 'h098 + 'h20 * rank;
  endfunction

  function automatic int unsigned reg_stat(input int unsigned index);
    return 'h200 + 4 * index;
  endfunction

  // Reset values of the thresholds
  localparam int unsigned REG_T_RH_RESET = 500;
  localparam int unsigned REG_SLACK_RESET = 8;
  localparam int unsigned REG_T_G_RESET = 200;
  localparam int unsigned REG_N_PRO_RESET = 121;
  localparam int unsigned REG_BLAST_RESET = 2;

  // Interrupt status bits, one per err_e
  localparam int unsigned ERR_RCT_LINE_BIT = 3;
  localparam int unsigned ERR_META_REGION_BIT = 4;
  localparam int unsigned ERR_META_TAG_BIT = 5;
  localparam int unsigned ERR_META_TIMEOUT_BIT = 6;
  localparam int unsigned ERR_REF_POSTPONE_BIT = 7;
  localparam int unsigned ERR_EVT_OVERFLOW_BIT = 8;
  localparam int unsigned ERR_PTR_FATAL_BIT = 9;

  localparam int unsigned STAT_THROTTLE_INDEX = 17;
  localparam int unsigned STAT_MIGRATE_INDEX = 7;
  localparam int unsigned STAT_RETURN_INDEX = 8;
  localparam int unsigned STAT_BLOOM_NEG_INDEX = 9;
  localparam int unsigned STAT_PCACHE_HIT_INDEX = 10;
  localparam int unsigned STAT_PCACHE_MISS_INDEX = 11;
  localparam int unsigned STAT_WALK_INDEX = 24;
  localparam int unsigned STAT_BLOOM_POS_INDEX = 25;
  localparam int unsigned STAT_PTR_REPAIR_INDEX = 26;
  localparam int unsigned STAT_QUAR_REFUSED_INDEX = 27;

endpackage
