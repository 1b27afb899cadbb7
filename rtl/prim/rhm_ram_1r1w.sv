// One-read one-write RAM with a parity bit per word
//
// A read returns its word one cycle after re_i. A read and a write of the same
// address in one cycle return an undefined word, so callers must forward the
// written data themselves. rdata_o and rerr_o hold until the next read. The
// contents are not reset, so a word read before its first write can report a
// parity error.
`include "rhm_assert.svh"

module rhm_ram_1r1w #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    output logic              rerr_o,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              err_inject_i
);

  // Arrays past 4,096 bits become a PDK macro when RHM_ASAP7_MACROS is set
`ifdef RHM_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * (WIDTH + 1)) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  logic [WIDTH:0] read_word_q;

  if (USE_MACRO) begin : gen_macro
    // The macro instance is placed here. No macro is mapped yet, so the build
    // stops rather than leave the outputs undriven.
    $fatal(1, "rhm_ram_1r1w: no PDK macro for %0d x %0d", DEPTH, WIDTH + 1);
  end else begin : gen_array
    logic [WIDTH:0] mem_q[DEPTH];

    // Write with parity in the top bit
    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= {(^wdata_i) ^ err_inject_i, wdata_i};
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
  end

  assign rdata_o = read_word_q[WIDTH-1:0];
  assign rerr_o  = ^read_word_q;

  // Parameter and address checks
  `RHM_ASSERT_INIT(WidthCheck, WIDTH >= 1)
  `RHM_ASSERT_INIT(DepthCheck, DEPTH >= 2)
  `RHM_ASSERT_IMPLY(ReadAddrRange, re_i, 32'(raddr_i) < DEPTH, clk_i, 1'b1)
  `RHM_ASSERT_IMPLY(WriteAddrRange, we_i, 32'(waddr_i) < DEPTH, clk_i, 1'b1)

endmodule
