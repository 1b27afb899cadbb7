// Single-port RAM with a parity bit per word
//
// A read (req_i without we_i) returns its word one cycle later. rdata_o and
// rerr_o hold until the next read. The contents are not reset, so a word read
// before its first write can report a parity error.
`include "rhm_assert.svh"

module rhm_ram_1p #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o,
    output logic              rerr_o,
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
    $fatal(1, "rhm_ram_1p: no PDK macro for %0d x %0d", DEPTH, WIDTH + 1);
  end else begin : gen_array
    logic [WIDTH:0] mem_q[DEPTH];

    // Write with parity in the top bit, or read
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= {(^wdata_i) ^ err_inject_i, wdata_i};
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_word_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = read_word_q[WIDTH-1:0];
  assign rerr_o  = ^read_word_q;

  // Parameter and address checks
  `RHM_ASSERT_INIT(WidthCheck, WIDTH >= 1)
  `RHM_ASSERT_INIT(DepthCheck, DEPTH >= 2)
  `RHM_ASSERT_IMPLY(AddrRange, req_i, 32'(addr_i) < DEPTH, clk_i, 1'b1)

endmodule
