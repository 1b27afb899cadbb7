// Quarantine and PRAC registers of the register file
//
// The decode answers for its own addresses in the decode cycle of rhm_regs:
// the read data and whether the merged write value is legal. Every register
// here is static, and a build without the feature keeps it at its reset value.
`include "rhm_assert.svh"

module rhm_regs_cfg
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
    parameter bit QUAR_EN = HAS_QUAR,
    parameter bit PRAC_EN = HAS_PRAC,
    localparam int unsigned DATA_W = APB_DATA_W,
    localparam int unsigned STRB_W = APB_DATA_W / 8,
    localparam int unsigned WORD_W = APB_ADDR_W - 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Registered transfer of rhm_regs
    input  logic [WORD_W-1:0] addr_i,
    input  logic [DATA_W-1:0] wdata_i,
    input  logic [STRB_W-1:0] strobe_i,
    input  logic [STRB_W-1:0] check_strobe_i,
    input  logic              commit_i,
    output logic              hit_o,
    output logic [DATA_W-1:0] rdata_o,
    output logic              value_ok_o,

    output quar_cfg_t quar_cfg_o,
    output prac_cfg_t prac_cfg_o
);

  typedef logic [DATA_W-1:0] word_t;
  typedef logic [WORD_W-1:0] word_addr_t;

  localparam word_addr_t A_QUAR_CTRL = word_addr_t'('h060 >> 2);
  localparam word_addr_t A_QUAR_KEY = word_addr_t'('h064 >> 2);
  localparam word_addr_t A_PRAC_CTRL = word_addr_t'('h070 >> 2);
  localparam word_addr_t A_PRAC_WINDOW = word_addr_t'('h074 >> 2);
  localparam word_addr_t A_PRAC_STUCK = word_addr_t'('h078 >> 2);
  localparam word_addr_t A_RAAIMT = word_addr_t'('h0C0 >> 2);
  localparam word_addr_t A_RAAMMT = word_addr_t'('h0C4 >> 2);
  localparam word_addr_t A_PRO_LEVEL = word_addr_t'('h0C8 >> 2);
  localparam word_addr_t A_FIXED_INTERVAL = word_addr_t'('h0CC >> 2);

  localparam quar_cfg_t QUAR_RESET = '{enable: 1'b0, warm: 1'b0, key_seed: 32'h9E37_79B9};
  localparam prac_cfg_t PRAC_RESET = '{
      alert_en: 1'b0,
      raa_en: 1'b0,
      pro_en: 1'b0,
      fixed_en: 1'b0,
      rfm_per_alert: RFM_PER_ALERT_1,
      alert_window: 8'(ALERT_WINDOW_DEFAULT),
      alert_stuck: 16'(ALERT_STUCK_DEFAULT),
      raaimt: raa_t'(RAAIMT_DEFAULT),
      raammt: raa_t'(RAAMMT_DEFAULT),
      pro_level: raa_t'(PRO_LEVEL_DEFAULT),
      fixed_interval: 16'(FIXED_INTERVAL_DEFAULT)
  };

  quar_cfg_t quar_q;
  prac_cfg_t prac_q;
  word_t merged;
  logic [15:0] checked;

  // Read data, and the value checks on the merged write
  always_comb begin
    hit_o   = 1'b1;
    rdata_o = '0;
    case (addr_i)
      A_QUAR_CTRL: rdata_o[1:0] = {quar_q.warm, quar_q.enable};
      A_QUAR_KEY: rdata_o = quar_q.key_seed;
      A_PRAC_CTRL: begin
        rdata_o[5:0] = {
          prac_q.rfm_per_alert, prac_q.fixed_en, prac_q.pro_en, prac_q.raa_en, prac_q.alert_en
        };
      end
      A_PRAC_WINDOW: rdata_o[7:0] = prac_q.alert_window;
      A_PRAC_STUCK: rdata_o[15:0] = prac_q.alert_stuck;
      A_RAAIMT: rdata_o[RAA_W-1:0] = prac_q.raaimt;
      A_RAAMMT: rdata_o[RAA_W-1:0] = prac_q.raammt;
      A_PRO_LEVEL: rdata_o[RAA_W-1:0] = prac_q.pro_level;
      A_FIXED_INTERVAL: rdata_o[15:0] = prac_q.fixed_interval;
      default: hit_o = 1'b0;
    endcase

    for (int unsigned lane = 0; lane < STRB_W; lane++) begin
      merged[8*lane+:8] = strobe_i[lane] ? wdata_i[8*lane+:8] : rdata_o[8*lane+:8];
    end

    // No checked field reaches past bit 15
    for (int unsigned lane = 0; lane < 2; lane++) begin
      checked[8*lane+:8] = check_strobe_i[lane] ? wdata_i[8*lane+:8] : rdata_o[8*lane+:8];
    end

    case (addr_i)
      A_PRAC_CTRL: value_ok_o = checked[5:4] != 2'd3;
      A_PRAC_STUCK, A_FIXED_INTERVAL: value_ok_o = checked[15:0] != '0;
      A_RAAIMT: value_ok_o = (checked[RAA_W-1:0] != '0) && (checked[RAA_W-1:0] <= prac_q.raammt);
      A_RAAMMT: value_ok_o = checked[RAA_W-1:0] >= prac_q.raaimt;
      default: value_ok_o = 1'b1;
    endcase
  end

  // Registers, written when rhm_regs commits a checked write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quar_q <= QUAR_RESET;
    end else if (QUAR_EN && commit_i) begin
      case (addr_i)
        A_QUAR_CTRL: begin
          quar_q.enable <= merged[0];
          quar_q.warm   <= merged[1];
        end
        A_QUAR_KEY: quar_q.key_seed <= merged;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prac_q <= PRAC_RESET;
    end else if (PRAC_EN && commit_i) begin
      case (addr_i)
        A_PRAC_CTRL: begin
          prac_q.alert_en <= merged[0];
          prac_q.raa_en <= merged[1];
          prac_q.pro_en <= merged[2];
          prac_q.fixed_en <= merged[3];
          prac_q.rfm_per_alert <= rfm_per_alert_e'(merged[5:4]);
        end
        A_PRAC_WINDOW: prac_q.alert_window <= merged[7:0];
        A_PRAC_STUCK: prac_q.alert_stuck <= merged[15:0];
        A_RAAIMT: prac_q.raaimt <= merged[RAA_W-1:0];
        A_RAAMMT: prac_q.raammt <= merged[RAA_W-1:0];
        A_PRO_LEVEL: prac_q.pro_level <= merged[RAA_W-1:0];
        A_FIXED_INTERVAL: prac_q.fixed_interval <= merged[15:0];
        default: ;
      endcase
    end
  end

  assign quar_cfg_o = quar_q;
  assign prac_cfg_o = prac_q;

  // Assertions
  `RHM_ASSERT_IMPLY(CommitLegal, commit_i && hit_o, value_ok_o)
  `RHM_ASSERT(RaaOrdered, (prac_q.raaimt != '0) && (prac_q.raaimt <= prac_q.raammt))
  `RHM_ASSERT(RfmPerAlertValid, prac_q.rfm_per_alert != rfm_per_alert_e'(2'd3))
  `RHM_ASSERT(StuckNonZero, prac_q.alert_stuck != '0)
  `RHM_ASSERT(IntervalNonZero, prac_q.fixed_interval != '0)
  `RHM_ASSERT(QuarAtReset, QUAR_EN || (quar_q == QUAR_RESET))
  `RHM_ASSERT(PracAtReset, PRAC_EN || (prac_q == PRAC_RESET))

endmodule
