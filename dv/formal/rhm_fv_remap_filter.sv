// Formal stand-in for rhm_remap_filter
//
// We keep the rows set in each half since its last clear, exactly. While a
// half holds a row, every other row reads as a false positive or not, by a
// choice made freely for each row and half at reset and again at each clear
// of the half, as new keys would. An empty half reads negative, as its zeroed
// words do. That is a Bloom filter under any keys, without its 64 KiB of RAM.
// The start-up clear takes one cycle, because the pointer-cache stand-in
// starts at zero, and a clear lasts any number of cycles. The free choices
// come in on ports that rhm_remap leaves unconnected, which the proof's
// script flattens into free inputs.

module rhm_remap_filter
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
    localparam int unsigned ROWID_W = $bits(row_addr_t),
    localparam int unsigned INDEX_W = 15,
    localparam int unsigned BIT_W   = 3,
    localparam int unsigned WORD_W  = 1 << BIT_W,
    localparam int unsigned ADDR_W  = INDEX_W - BIT_W,
    localparam int unsigned DEPTH   = 1 << ADDR_W
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                         [31:0] key_seed_i,
    input logic                                freeze_i,
    input rhm_ram_pkg::ram_err_inject_t        err_inject_i,

    input  logic            read_i,
    input  row_addr_t       read_row_i,
    output logic      [1:0] positive_o,

    input logic      set_read_i,
    input logic      set_i,
    input logic      set_half_i,
    input row_addr_t set_row_i,

    input  logic       clear_start_i,
    input  logic       clear_half_i,
    output logic [1:0] clearing_o,
    output logic       clear_done_o,

    output logic              init_busy_o,
    output logic [ADDR_W-1:0] init_addr_o,

    // Free inputs, which rhm_remap leaves unconnected
    input logic [(1 << ROWID_W)-1:0] new_keys_i,
    input logic                      clear_end_i
);

  localparam int unsigned MEMBERS = 2;

  typedef struct packed {
    logic      valid;
    logic      half;
    row_addr_t row;
  } member_t;

  localparam int unsigned ROWS = 1 << ROWID_W;

  // False positives of the present keys, free at reset
  logic [1:0][ROWS-1:0] false_positive_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned half = 0; half < 2; half++) begin
      if (clear_start_i && clear_half_i == 1'(half)) begin
        false_positive_q[half] <= new_keys_i;
      end
    end
  end

  logic init_q;
  logic [1:0] clearing_q;
  logic clear_done_q;
  logic [1:0] positive_q;
  member_t [MEMBERS-1:0] member_q;

  // Membership, with a bit set in this cycle
  logic [1:0] member_hit;
  logic [1:0] occupied;
  logic set_known;
  logic [MEMBERS-1:0] free_member;

  always_comb begin
    member_hit = '0;
    occupied = '0;
    set_known = 1'b0;
    free_member = '0;
    for (int unsigned index = 0; index < MEMBERS; index++) begin
      if (member_q[index].valid) begin
        occupied[member_q[index].half] = 1'b1;
      end
      if (member_q[index].valid && member_q[index].row == read_row_i) begin
        member_hit[member_q[index].half] = 1'b1;
      end
      if (member_q[index].valid && member_q[index].row == set_row_i &&
          member_q[index].half == set_half_i) begin
        set_known = 1'b1;
      end
      free_member[index] = !member_q[index].valid;
    end
    if (set_i && set_row_i == read_row_i) begin
      member_hit[set_half_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q       <= 1'b1;
      clearing_q   <= '0;
      clear_done_q <= 1'b0;
      positive_q   <= '0;
      member_q     <= '0;
    end else begin
      init_q <= 1'b0;
      clear_done_q <= 1'b0;

      // Clear: members of the half go at once, the half reads negative until done
      if (clearing_q != '0 && clear_end_i) begin
        clearing_q   <= '0;
        clear_done_q <= 1'b1;
      end
      if (clear_start_i) begin
        clearing_q[clear_half_i] <= 1'b1;
        for (int unsigned index = 0; index < MEMBERS; index++) begin
          if (member_q[index].half == clear_half_i) begin
            member_q[index].valid <= 1'b0;
          end
        end
      end

      if (set_i && !set_known) begin
        for (int unsigned index = 0; index < MEMBERS; index++) begin
          if (free_member[index] && (free_member & ((MEMBERS'(1) << index) - 1'b1)) == '0) begin
            member_q[index] <= '{valid: 1'b1, half: set_half_i, row: set_row_i};
          end
        end
      end

      if (read_i) begin
        for (int unsigned half = 0; half < 2; half++) begin
          positive_q[half] <= !init_q && !clearing_q[half] &&
              !(clear_start_i && clear_half_i == 1'(half)) &&
              (member_hit[half] || (occupied[half] && false_positive_q[half][read_row_i]));
        end
      end
    end
  end

  assign positive_o   = positive_q;
  assign clearing_o   = clearing_q;
  assign clear_done_o = clear_done_q;
  assign init_busy_o  = init_q;
  assign init_addr_o  = '0;

  logic unused_inputs;
  assign unused_inputs = ^{key_seed_i, freeze_i, err_inject_i, set_read_i};

  // Room for every row that is set
  always_comb begin
    if (rst_ni && set_i && !set_known) begin
      member_room : assert (free_member != '0);
    end
  end

endmodule
