// Word code of the RAM wrappers: parity or SECDED, and error injection
//
// A write word carries one parity bit (ECC = 0) or the Hsiao check bits of
// secded_check_w (ECC = 1) above the data. The read side is combinational on
// the stored word and corrects a single flipped bit. An injection is held
// until the next write and flips bits of the stored word there.
`include "rhm_assert.svh"

module rhm_ram_ecc
  import rhm_ram_pkg::*;
#(
    parameter  int unsigned WIDTH   = 8,
    parameter  bit          ECC     = 1'b0,
    localparam int unsigned CHECK_W = ECC ? secded_check_w(WIDTH) : 1,
    localparam int unsigned WORD_W  = WIDTH + CHECK_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Write side
    input  logic                         write_i,
    input  logic            [ WIDTH-1:0] wdata_i,
    input  ram_err_inject_t              err_inject_i,
    output logic            [WORD_W-1:0] write_word_o,

    // Read side
    input  logic [WORD_W-1:0] read_word_i,
    output logic [ WIDTH-1:0] rdata_o,
    output logic              rcorr_o,
    output logic              rerr_o
);

  typedef logic [CHECK_W-1:0] check_t;

  // Data bits that feed check bit row
  function automatic logic [WIDTH-1:0] row_mask(input int unsigned row);
    int unsigned column;
    row_mask = '0;
    for (int unsigned index = 0; index < WIDTH; index++) begin
      column = secded_column(CHECK_W, index);
      row_mask[index] = 1'(column >> row);
    end
  endfunction

  // Stored positions that a bit position of the injection lands on
  function automatic logic [255:0] same_bit_mask(input int unsigned bit_index);
    same_bit_mask = '0;
    for (int unsigned value = 0; value < 256; value++) begin
      same_bit_mask[value] = (value % WORD_W) == bit_index;
    end
  endfunction

  // Injection, held until a write stores it
  ram_err_inject_t inject_pending_q;
  ram_err_inject_t inject;
  logic inject_new;

  assign inject_new = err_inject_i.single || err_inject_i.multi;
  assign inject = inject_new ? err_inject_i : inject_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_pending_q <= '0;
    end else if (write_i) begin
      inject_pending_q <= '0;
    end else if (inject_new) begin
      inject_pending_q <= err_inject_i;
    end
  end

  if (ECC) begin : gen_secded
    logic [WORD_W-1:0] flip_single;
    logic [WORD_W-1:0] flip;
    check_t write_check;
    check_t syndrome;
    logic [WIDTH-1:0] data_hit;
    logic [CHECK_W-1:0] check_hit;

    // Position taken modulo the stored width by matching every value it can
    // hold, so no divider is built
    logic [255:0] position;

    assign position = 256'(1) << inject.bit_pos;

    for (genvar bit_index = 0; bit_index < WORD_W; bit_index++) begin : gen_flip
      localparam logic [255:0] SAME_BIT = same_bit_mask(bit_index);

      assign flip_single[bit_index] = |(position & SAME_BIT);
    end

    assign flip = ({WORD_W{inject.single || inject.multi}} & flip_single) |
        ({WORD_W{inject.multi}} & {flip_single[WORD_W-2:0], flip_single[WORD_W-1]});

    for (genvar row = 0; row < CHECK_W; row++) begin : gen_check
      localparam logic [WIDTH-1:0] ROW_MASK = row_mask(row);

      assign write_check[row] = ^(wdata_i & ROW_MASK);
      assign syndrome[row] = read_word_i[WIDTH+row] ^ (^(read_word_i[WIDTH-1:0] & ROW_MASK));
    end

    assign write_word_o = {write_check, wdata_i} ^ flip;

    // Correction
    for (genvar index = 0; index < WIDTH; index++) begin : gen_data_hit
      localparam check_t COLUMN = check_t'(secded_column(CHECK_W, index));

      assign data_hit[index] = syndrome == COLUMN;
    end

    for (genvar row = 0; row < CHECK_W; row++) begin : gen_check_hit
      assign check_hit[row] = syndrome == check_t'(1 << row);
    end

    assign rdata_o = read_word_i[WIDTH-1:0] ^ data_hit;
    assign rcorr_o = |{data_hit, check_hit};
    assign rerr_o  = (syndrome != '0) && !rcorr_o;

    `RHM_ASSERT_INIT(CodeCheck, secded_column(CHECK_W, WIDTH - 1) != 0)
  end else begin : gen_parity
    logic unused_position;

    assign write_word_o = {(^wdata_i) ^ (inject.single || inject.multi), wdata_i};
    assign rdata_o = read_word_i[WIDTH-1:0];
    assign rcorr_o = 1'b0;
    assign rerr_o = ^read_word_i;

    assign unused_position = ^inject.bit_pos;
  end

  `RHM_ASSERT_INIT(WidthCheck, WIDTH >= 1)

endmodule
