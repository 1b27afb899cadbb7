// Single-port RAM with a parity bit or SECDED per word
//
// A read (req_i without we_i) returns its word one cycle later. rdata_o,
// rcorr_o and rerr_o hold until the next read. Under ECC a corrected word is
// not written back here, the caller does that. The contents are not reset, so
// a word read before its first write can report an error. err_inject_i makes
// the next write, in its own cycle or later, store flipped bits. Arrays past
// 4,096 bits are built from the PDK's single-port macros when
// RHM_ASAP7_MACROS is set, tiled in width and depth. The macros have no write
// mask, so each word fills whole macro rows.
`include "rhm_assert.svh"

module rhm_ram_1p
  import rhm_ram_pkg::*;
#(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    parameter  bit          ECC    = 1'b0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         req_i,
    input  logic                         we_i,
    input  logic            [ADDR_W-1:0] addr_i,
    input  logic            [ WIDTH-1:0] wdata_i,
    output logic            [ WIDTH-1:0] rdata_o,
    output logic                         rcorr_o,
    output logic                         rerr_o,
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
      .write_i     (req_i && we_i),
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
    localparam int unsigned KIND = best_macro(MACRO_RAM, WORD_W, DEPTH);
    localparam int unsigned MACRO_DEPTH = macro_depth(MACRO_RAM, KIND);
    localparam int unsigned MACRO_WIDTH = macro_width(MACRO_RAM, KIND);
    localparam int unsigned COLS = macro_cols(MACRO_RAM, KIND, WORD_W);
    localparam int unsigned BANKS = macro_banks(MACRO_RAM, KIND, WORD_W, DEPTH);
    localparam int unsigned ROW_W = $clog2(MACRO_DEPTH);
    localparam int unsigned BANK_SEL_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned FULL_W = ROW_W + BANK_SEL_W;
    localparam int unsigned MACRO_WORD_W = COLS * MACRO_WIDTH;

    typedef logic [MACRO_WORD_W-1:0] macro_word_t;

    `RHM_ASSERT_INIT(MacroAddrCheck, FULL_W >= ADDR_W)

    logic [FULL_W-1:0] addr_full;
    logic [ROW_W-1:0] row;
    logic [BANK_SEL_W-1:0] bank_sel;
    macro_word_t macro_wdata;
    logic [BANKS-1:0] bank_hit;
    logic [BANKS-1:0][WORD_W-1:0] bank_word;


    always_comb begin
      addr_full = '0;
      addr_full[ADDR_W-1:0] = addr_i;
    end

    assign row         = addr_full[ROW_W-1:0];
    assign bank_sel    = addr_full[ROW_W+:BANK_SEL_W];

    assign macro_wdata = MACRO_WORD_W'(write_word);

    for (genvar bank = 0; bank < BANKS; bank++) begin : gen_bank
      logic bank_ce;
      macro_word_t bank_rdata;

      assign bank_hit[bank] = bank_sel == BANK_SEL_W'(bank);
      assign bank_ce = req_i && bank_hit[bank];

      for (genvar col = 0; col < COLS; col++) begin : gen_col
        logic [MACRO_WIDTH-1:0] col_wdata;
        logic [MACRO_WIDTH-1:0] col_rdata;

        assign col_wdata = macro_wdata[col*MACRO_WIDTH+:MACRO_WIDTH];

        if (KIND == 0) begin : gen_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 1) begin : gen_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 2) begin : gen_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 3) begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 4) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 5) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 6) begin : gen_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else if (KIND == 7) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end else begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (bank_ce),
              .we_in  (we_i),
              .addr_in(row),
              .wd_in  (col_wdata),
              .rd_out (col_rdata)
          );
        end

        assign bank_rdata[col*MACRO_WIDTH+:MACRO_WIDTH] = col_rdata;
      end

      assign bank_word[bank] = bank_rdata[WORD_W-1:0];
    end

    rhm_ram_macro_read #(
        .WORD_W(WORD_W),
        .BANKS (BANKS)
    ) u_read (
        .clk_i,
        .read_i     (req_i && !we_i),
        .bank_hit_i (bank_hit),
        .bank_word_i(bank_word),
        .read_word_o(read_word)
    );

  end else begin : gen_array
    logic [WORD_W-1:0] mem_q[DEPTH];
    logic [WORD_W-1:0] read_word_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= write_word;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_word_q <= mem_q[addr_i];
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
  `RHM_ASSERT_IMPLY(AddrRange, req_i, 32'(addr_i) < DEPTH, clk_i, edge_seen)

endmodule
