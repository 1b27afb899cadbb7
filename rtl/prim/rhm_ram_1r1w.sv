// One-read one-write RAM with a parity bit per word
//
// A read returns its word one cycle after re_i. A read and a write of the same
// address in one cycle return an undefined word, so callers must forward the
// written data themselves. rdata_o and rerr_o hold until the next read. The
// contents are not reset, so a word read before its first write can report a
// parity error. err_inject_i makes the next write, in its own cycle or later,
// store a bad parity bit. Arrays past 4,096 bits are built from the PDK's
// two-port register-file macros when RHM_ASAP7_MACROS is set. Narrow words
// are then packed several to a macro row and written through the bit mask,
// and wide words span several macros side by side.
`include "rhm_assert.svh"

module rhm_ram_1r1w #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    // Left open, the injection flag stays in reset and an injection takes
    // only with a write in its own cycle
    input  logic              rst_ni = 1'b0,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    output logic              rerr_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              err_inject_i
);

  localparam int unsigned WORD_W = WIDTH + 1;

  // Error injection, held until a write stores it
  logic inject_pending_q;
  logic inject;

  assign inject = err_inject_i || inject_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_pending_q <= 1'b0;
    end else if (we_i) begin
      inject_pending_q <= 1'b0;
    end else if (err_inject_i) begin
      inject_pending_q <= 1'b1;
    end
  end

`ifdef RHM_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WORD_W) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Register-file macros: 0 is 32 x 46, 1 is 64 x 64, 2 is 128 x 64
  function automatic int unsigned macro_depth(input int unsigned kind);
    case (kind)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned macro_width(input int unsigned kind);
    return (kind == 0) ? 46 : 64;
  endfunction

  // Area in thousandths of a square micron, from the macros' Liberty
  function automatic int unsigned macro_area(input int unsigned kind);
    case (kind)
      0: return 82413;
      1: return 229324;
      default: return 275188;
    endcase
  endfunction

  // Words per macro row, a power of two so that lanes are address bits
  function automatic int unsigned macro_lanes(input int unsigned kind);
    int unsigned width = macro_width(kind);
    int unsigned lanes = 1;
    while (2 * lanes * WORD_W <= width) begin
      lanes = 2 * lanes;
    end
    return lanes;
  endfunction

  function automatic int unsigned macro_cols(input int unsigned kind);
    int unsigned width = macro_width(kind);
    return (WORD_W + width - 1) / width;
  endfunction

  function automatic int unsigned macro_banks(input int unsigned kind);
    int unsigned lanes = macro_lanes(kind);
    int unsigned depth = macro_depth(kind);
    int unsigned rows = (DEPTH + lanes - 1) / lanes;
    return (rows + depth - 1) / depth;
  endfunction

  function automatic int unsigned macro_cost(input int unsigned kind);
    int unsigned count = macro_banks(kind) * macro_cols(kind);
    return count * macro_area(kind);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best = 2;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      if (macro_cost(kind) < macro_cost(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  logic [WORD_W-1:0] read_word;

  if (USE_MACRO) begin : gen_macro
    localparam int unsigned KIND = best_macro();
    localparam int unsigned MACRO_DEPTH = macro_depth(KIND);
    localparam int unsigned MACRO_WIDTH = macro_width(KIND);
    localparam int unsigned LANES = macro_lanes(KIND);
    localparam int unsigned COLS = macro_cols(KIND);
    localparam int unsigned BANKS = macro_banks(KIND);
    localparam int unsigned ROW_W = $clog2(MACRO_DEPTH);
    localparam int unsigned LANE_W = $clog2(LANES);
    localparam int unsigned LANE_SEL_W = (LANES > 1) ? LANE_W : 1;
    localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned FULL_W = LANE_W + ROW_W + BANK_SEL_W;
    localparam int unsigned MACRO_WORD_W = COLS * MACRO_WIDTH;

    typedef logic [MACRO_WORD_W-1:0] macro_word_t;

    `RHM_ASSERT_INIT(MacroAddrCheck, FULL_W >= ADDR_W)

    function automatic logic [WORD_W-1:0] lane_word(input macro_word_t row,
                                                    input logic [LANE_SEL_W-1:0] lane);
      lane_word = row[WORD_W-1:0];
      for (int unsigned index = 1; index < LANES; index++) begin
        if (lane == LANE_SEL_W'(index)) begin
          lane_word = row[index*WORD_W+:WORD_W];
        end
      end
    endfunction

    logic [FULL_W-1:0] raddr_full;
    logic [FULL_W-1:0] waddr_full;
    logic [LANE_SEL_W-1:0] rlane;
    logic [LANE_SEL_W-1:0] wlane;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] wrow;
    logic [BANK_SEL_W-1:0] rbank;
    logic [BANK_SEL_W-1:0] wbank;
    logic [WORD_W-1:0] write_word;
    macro_word_t macro_wdata;
    macro_word_t macro_wmask;
    logic [BANKS-1:0] rbank_hit;
    logic [WORD_W-1:0] bank_word[BANKS];

    logic read_fresh_q;
    logic [BANKS-1:0] read_bank_q;
    logic [LANE_SEL_W-1:0] read_lane_q;
    logic [WORD_W-1:0] fresh_word;
    logic [WORD_W-1:0] held_word_q;

    // Address split: lane, macro row, bank
    always_comb begin
      raddr_full = '0;
      waddr_full = '0;
      raddr_full[ADDR_W-1:0] = raddr_i;
      waddr_full[ADDR_W-1:0] = waddr_i;
    end

    assign rlane = (LANES > 1) ? raddr_full[LANE_SEL_W-1:0] : '0;
    assign wlane = (LANES > 1) ? waddr_full[LANE_SEL_W-1:0] : '0;
    assign rrow = raddr_full[LANE_W+:ROW_W];
    assign wrow = waddr_full[LANE_W+:ROW_W];
    assign rbank = raddr_full[LANE_W+ROW_W+:BANK_SEL_W];
    assign wbank = waddr_full[LANE_W+ROW_W+:BANK_SEL_W];

    // Write word with parity in the top bit, copied to every lane and masked
    // to the addressed one
    assign write_word = {(^wdata_i) ^ inject, wdata_i};

    always_comb begin
      macro_wdata = '0;
      macro_wmask = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        macro_wdata[lane*WORD_W+:WORD_W] = write_word;
        macro_wmask[lane*WORD_W+:WORD_W] = {WORD_W{wlane == LANE_SEL_W'(lane)}};
      end
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
      logic bank_re;
      logic bank_we;
      macro_word_t bank_rdata;

      assign rbank_hit[bank] = rbank == BANK_SEL_W'(bank);
      assign bank_re = re_i && rbank_hit[bank];
      assign bank_we = we_i && (wbank == BANK_SEL_W'(bank));

      for (genvar col = 0; col < COLS; col++) begin : gen_col
        logic [MACRO_WIDTH-1:0] col_rdata;

        if (KIND == 0) begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (rrow),
              .rdata_out(col_rdata),
              .wclk     (clk_i),
              .wen_in   (bank_we),
              .waddr_in (wrow),
              .wdata_in (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_wmask[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == 1) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (rrow),
              .rdata_out(col_rdata),
              .wclk     (clk_i),
              .wen_in   (bank_we),
              .waddr_in (wrow),
              .wdata_in (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_wmask[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (bank_re),
              .raddr_in (rrow),
              .rdata_out(col_rdata),
              .wclk     (clk_i),
              .wen_in   (bank_we),
              .waddr_in (wrow),
              .wdata_in (macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (macro_wmask[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end

        assign bank_rdata[col*MACRO_WIDTH+:MACRO_WIDTH] = col_rdata;
      end

      assign bank_word[bank] = lane_word(bank_rdata, read_lane_q);
    end

    // Read select, one cycle behind the address
    always_ff @(posedge clk_i) begin
      read_fresh_q <= re_i;
      if (re_i) begin
        read_bank_q <= rbank_hit;
        read_lane_q <= rlane;
      end
    end

    // Bank of the word read, by a one-hot select
    always_comb begin
      fresh_word = '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        fresh_word |= bank_word[bank] & {WORD_W{read_bank_q[bank]}};
      end
    end

    // The macros do not promise to hold their outputs between reads, so the
    // last word read is kept here.
    always_ff @(posedge clk_i) begin
      if (read_fresh_q) begin
        held_word_q <= fresh_word;
      end
    end

    assign read_word = read_fresh_q ? fresh_word : held_word_q;

  end else begin : gen_array
    logic [WORD_W-1:0] mem_q[DEPTH];
    logic [WORD_W-1:0] read_word_q;

    // Write with parity in the top bit
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= {(^wdata_i) ^ inject, wdata_i};
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_word_q <= mem_q[raddr_i];
`ifndef SYNTHESIS
        // Same-address read and write returns X in simulation to expose any
        // caller that relies on it.
        if (we_i && (waddr_i == raddr_i)) begin
          read_word_q <= 'x;
        end
`endif
      end
    end

    assign read_word = read_word_q;
  end

  assign rdata_o = read_word[WIDTH-1:0];
  assign rerr_o  = ^read_word;

  // Parameter and address checks
  `RHM_ASSERT_INIT(WidthCheck, WIDTH >= 1)
  `RHM_ASSERT_INIT(DepthCheck, DEPTH >= 2)
  `RHM_ASSERT_IMPLY(ReadAddrRange, re_i, 32'(raddr_i) < DEPTH, clk_i, 1'b1)
  `RHM_ASSERT_IMPLY(WriteAddrRange, we_i, 32'(waddr_i) < DEPTH, clk_i, 1'b1)

endmodule
