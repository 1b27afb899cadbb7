// Register map as the testbench uses it
package rhm_tb_regs_pkg;

  localparam int unsigned REG_CTRL = 'h000;
  localparam int unsigned REG_CTRL_ENABLE = 'h1;
  localparam int unsigned REG_COLD_BOOT = 'h004;
  localparam int unsigned REG_COLD_BOOT_KEY = 'h1;
  localparam int unsigned REG_ERR_STATUS = 'h008;
  localparam int unsigned REG_T_RH = 'h010;
  localparam int unsigned REG_SLACK = 'h014;
  localparam int unsigned REG_T_G = 'h018;
  localparam int unsigned REG_N_PRO = 'h01c;
  localparam int unsigned REG_BLAST = 'h020;
  localparam int unsigned REG_REFS_PER_EPOCH = 'h030;
  localparam int unsigned REG_TREFI = 'h034;
  localparam int unsigned REG_FGR = 'h038;
  localparam int unsigned REG_POSTPONE_MAX = 'h03c;
  localparam int unsigned REG_META_TIMEOUT = 'h040;

  localparam int unsigned REG_UNMAPPED = 'hffc;

  localparam int unsigned REG_BLAST_RESET = 1;
  localparam bit REG_THRESHOLDS_AT_ONCE_WHEN_DISABLED = 1'b0;

  localparam int unsigned ERR_EVT_OVERFLOW_BIT = 8;

endpackage
