// One-read one-write RAM with a parity bit or SECDED per word
//
// A read returns its word one cycle after re_i. A read and a write of the same
// address in one cycle return an undefined word, so callers must forward the
// written data themselves. rdata_o, rcorr_o and rerr_o hold until the next
// read. Under ECC a corrected word is not written back here, the caller does
// that. The contents are not reset, so a word read before its first write can
// report an error. err_inject_i makes the next write, in its own cycle or
// later, store flipped bits. Arrays past 4,096 bits are built from the PDK's
// two-port register-file macros when RHM_ASAP7_MACROS is set. Narrow words
// are then packed several to a macro row and written through the bit mask,
// and wide words span several macros side by side.
`include "rhm_assert.svh"

module rhm_ram_1r1w
  import rhm_ram_pkg::*;
#(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    parameter  bit          ECC    = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         re_i,
    input  logic            [ADDR_W-1:0] raddr_i,
    output logic            [ WIDTH-1:0] rdata_o,
    output logic                         rcorr_o,
    output logic                         rerr_o,
    input  logic                         we_i,
    input  logic            [ADDR_W-1:0] waddr_i,
    input  logic            [ WIDTH-1:0] wdata_i,
    input  ram_err_inject_t              err_inject_i
);

  localparam int unsigned WORD_W = WIDTH + (ECC ? secded_check_w(WIDTH) : 1);

  logic [WORD_W-1:0] write_word;
  logic [WORD_W-1:0] read_word;

  rhm_ram_ecc #(
      .WIDTH(WIDTH),
      .ECC  (ECC)
  ) u_ecc (
      .clk_i,
      .rst_ni,
      .write_i     (we_i),
      .wdata_i,
      .err_inject_i,
      .write_word_o(write_word),
      .read_word_i (read_word),
      .rdata_o,
      .rcorr_o,
      .rerr_o
  );

`ifdef RHM_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WORD_W) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : gen_macro
    localparam int unsigned KIND = best_macro(MACRO_REGFILE, WORD_W, DEPTH);
    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO_REGFILE, KIND);
    localparam int unsigned MACRO_WIDTH = macro_width(MACRO_REGFILE, KIND);
    localparam int unsigned LANES = macro_lanes(MACRO_REGFILE, KIND, WORD_W);
    localparam int unsigned COLS = macro_cols(MACRO_REGFILE, KIND, WORD_W);
    localparam int unsigned BANKS = macro_banks(MACRO_REGFILE, KIND, WORD_W, DEPTH);
    localparam int unsigned ROW_W = $clog2(MACRO_DEPTH);
    localparam int unsigned LANE_W = $clog2(LANES);
    localparam int unsigned LANE_SEL_W = (LANES > 1) ? LANE_W : 1;
    localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned FULL_W = LANE_W + ROW_W + BANK_SEL_W;
    localparam int unsigned MACRO_WORD_W = COLS * MACRO_WIDTH;

    typedef logic [MACRO_WORD_W-1:0] macro_word_t;

    `RHM_ASSERT_INIT(MacroAddrCheck, FULL_W >= ADDR_W)

    logic [FULL_W-1:0] raddr_full;
    logic [FULL_W-1:0] waddr_full;
    logic [LANE_SEL_W-1:0] rlane;
    logic [LANE_SEL_W-1:0] wlane;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] wrow;
    logic [BANK_SEL_W-1:0] rbank;
    logic [BANK_SEL_W-1:0] wbank;
    macro_word_t macro_wdata;
    macro_word_t macro_wmask;
    logic [BANKS-1:0] rbank_hit;
    logic [BANKS-1:0][WORD_W-1:0] bank_word;

    // Address split: lane, macro row, bank
    always_comb begin
      raddr_full = '0;
      waddr_full = '0;
      raddr_full[ADDR_W-1:0] = raddr_i;
      waddr_full[ADDR_W-1:0] = waddr_i;
    end

    assign rlane = (LANES > 1) ? raddr_full[LANE_SEL_W-1:0] : '0;
    assign wlane = (LANES > 1) ? waddr_full[LANE_SEL_W-1:0] : '0;
    assign rrow  = raddr_full[LANE_W+:ROW_W];
    assign wrow  = waddr_full[LANE_W+:ROW_W];
    assign rbank = raddr_full[LANE_W+ROW_W+:BANK_SEL_W];
    assign wbank = waddr_full[LANE_W+ROW_W+:BANK_SEL_W];

    // Write word copied to every lane and masked to the addressed one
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
      logic [LANES-1:0] read_lane_q;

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

      // Each bank keeps its own one-hot copy of the lane read, one cycle
      // behind the address. A shared select would fan out to the macros of
      // every bank, which layout can spread across the die.
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_lane_q <= LANES'(1) << rlane;
        end
      end

      always_comb begin
        bank_word[bank] = '0;
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          bank_word[bank] |= bank_rdata[lane*WORD_W+:WORD_W] & {WORD_W{read_lane_q[lane]}};
        end
      end
    end

    rhm_ram_macro_read #(
        .WORD_W(WORD_W),
        .BANKS (BANKS)
    ) u_read (
        .clk_i,
        .read_i     (re_i),
        .bank_hit_i (rbank_hit),
        .bank_word_i(bank_word),
        .read_word_o(read_word)
    );

  end else begin : gen_array
    logic [WORD_W-1:0] mem_q[DEPTH];
    logic [WORD_W-1:0] read_word_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= write_word;
      end
    end

    // An address past the end reads as an uncorrectable word rather than an
    // undefined one, because DEPTH need not be a power of two. Check bits of 3
    // read as a parity error, or as a double error under SECDED.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        if (32'(raddr_i) < DEPTH) begin
          read_word_q <= mem_q[raddr_i];
        end else begin
          read_word_q <= {(WORD_W - WIDTH)'(3), WIDTH'(0)};
        end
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

  // Parameter and address checks
  `RHM_ASSERT_INIT(WidthCheck, WIDTH >= 1)
  `RHM_ASSERT_INIT(DepthCheck, DEPTH >= 2)
  // The address checks skip the first clock edge. The callers' registers
  // are cleared by that edge when the block's reset release starts low, which
  // gives them no reset edge to act on before it.
  `RHM_FIRST_EDGE(edge_seen)
  `RHM_ASSERT_IMPLY(ReadAddrRange, re_i, 32'(raddr_i) < DEPTH, clk_i, edge_seen)
  `RHM_ASSERT_IMPLY(WriteAddrRange, we_i, 32'(waddr_i) < DEPTH, clk_i, edge_seen)

endmodule
