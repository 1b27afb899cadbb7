// Slot storage of every bank of the mitigation queue
//
// The valid, due and table flags of every slot are flops. The rows, counts,
// epochs and ages of a bank's slots are one word of a 1R1W RAM per rank. The
// update stage reads the word of its bank one cycle ahead and hands its
// result to a write register, which writes the RAM in the next cycle. A word
// still in the write register, or written in the cycle of the read, is
// forwarded. The flags are read in the update cycle itself, so a removal or a
// boundary needs no forwarding.
`include "rhm_assert.svh"

module rhm_mitq_slots
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_mitq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // RAM read for the next update
    input logic  read_i,
    input bank_t read_bank_i,

    // Update of one bank, read and written back in one cycle
    input  logic                        op_valid_i,
    input  bank_t                       op_bank_i,
    input  logic        [NUM_BANKS-1:0] op_hot_i,
    output slot_entry_t [ CAPACITY-1:0] slot_o,
    input  logic                        write_i,
    input  slot_entry_t [ CAPACITY-1:0] slot_i,

    // Boundary, one cycle late: every queue slot that is not due is freed
    input logic boundary_i,

    // Slots as written, one cycle after the update
    output logic                        written_o,
    output bank_t                       written_bank_o,
    output logic        [NUM_BANKS-1:0] written_hot_o,
    output slot_entry_t [ CAPACITY-1:0] written_slot_o,

    // Due slots and due table rows of every bank
    output logic [NUM_BANKS-1:0][CAPACITY-1:0] slot_due_o,
    output logic [NUM_BANKS-1:0]               due_table_o
);

  localparam int unsigned FIELDS_W = $bits(slot_fields_t);
  localparam int unsigned WORD_W = CAPACITY * FIELDS_W;
  localparam int unsigned RBANK_ADDR_W = clog2_min1(BANKS_PER_RANK);

  typedef logic [RANK_W-1:0] rank_index_t;
  typedef logic [RBANK_ADDR_W-1:0] rbank_index_t;
  typedef logic [WORD_W-1:0] word_t;

  function automatic rank_index_t rank_of(input bank_t bank);
    return rank_index_t'(bank >> RBANK_W);
  endfunction

  // Flags
  logic [NUM_BANKS-1:0][CAPACITY-1:0] valid_q;
  logic [NUM_BANKS-1:0][CAPACITY-1:0] due_q;
  logic [NUM_BANKS-1:0][CAPACITY-1:0] table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      due_q   <= '0;
      table_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (write_i && op_hot_i[bank]) begin
          for (int slot = 0; slot < CAPACITY; slot++) begin
            valid_q[bank][slot] <= slot_i[slot].valid;
            due_q[bank][slot]   <= slot_i[slot].due;
            table_q[bank][slot] <= slot_i[slot].table_row;
          end
        end else if (boundary_i) begin
          valid_q[bank] <= valid_q[bank] & due_q[bank];
        end
      end
    end
  end

  // Write register, one cycle behind the update
  word_t write_word;
  logic write_valid_q;
  bank_t write_bank_q;
  logic [NUM_BANKS-1:0] write_hot_q;
  word_t write_word_q;
  slot_entry_t [CAPACITY-1:0] written_q;

  always_comb begin
    for (int slot = 0; slot < CAPACITY; slot++) begin
      write_word[slot*FIELDS_W+:FIELDS_W] = slot_fields_t'{
          row: slot_i[slot].row,
          count: slot_i[slot].count,
          epoch: slot_i[slot].epoch,
          age: slot_i[slot].age
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_bank_q  <= '0;
      write_hot_q   <= '0;
      write_word_q  <= '0;
      written_q     <= '0;
    end else begin
      write_valid_q <= write_i;
      if (write_i) begin
        write_bank_q <= op_bank_i;
        write_hot_q  <= op_hot_i;
        write_word_q <= write_word;
        written_q    <= slot_i;
      end
    end
  end

  assign written_o = write_valid_q;
  assign written_bank_o = write_bank_q;
  assign written_hot_o = write_hot_q;
  assign written_slot_o = written_q;

  // One RAM per rank
  word_t [NUM_RANKS-1:0] read_word;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
    logic read_error;

    rhm_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(BANKS_PER_RANK)
    ) u_fields (
        .clk_i,
        .rst_ni,
        .re_i        (read_i && rank_of(read_bank_i) == rank_index_t'(rank)),
        .raddr_i     (rbank_index_t'(read_bank_i[RBANK_W-1:0])),
        .rdata_o     (read_word[rank]),
        .rerr_o      (read_error),
        .we_i        (write_valid_q && rank_of(write_bank_q) == rank_index_t'(rank)),
        .waddr_i     (rbank_index_t'(write_bank_q[RBANK_W-1:0])),
        .wdata_i     (write_word_q),
        .err_inject_i(1'b0)
    );

    // Parity is not checked: a word is only used under its valid flops, and
    // an unwritten word can read back with bad parity
    logic unused_error;
    assign unused_error = read_error;
  end

  // Forwarding. The update of the previous cycle is still in the write
  // register, and the one before was written in the cycle of the read.
  logic  forward_new_q;
  logic  forward_old_q;
  word_t forward_old_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_new_q      <= 1'b0;
      forward_old_q      <= 1'b0;
      forward_old_word_q <= '0;
    end else begin
      forward_new_q <= read_i && write_i && read_bank_i == op_bank_i;
      forward_old_q <= read_i && write_valid_q && read_bank_i == write_bank_q;
      if (write_valid_q) begin
        forward_old_word_q <= write_word_q;
      end
    end
  end

  word_t op_word;

  always_comb begin
    op_word = read_word[rank_of(op_bank_i)];
    if (forward_new_q) begin
      op_word = write_word_q;
    end else if (forward_old_q) begin
      op_word = forward_old_word_q;
    end
  end

  // Slots of the update's bank
  always_comb begin
    for (int slot = 0; slot < CAPACITY; slot++) begin
      slot_fields_t fields;
      fields = op_word[slot*FIELDS_W+:FIELDS_W];
      slot_o[slot].valid = 1'b0;
      slot_o[slot].due = 1'b0;
      slot_o[slot].table_row = 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        slot_o[slot].valid = slot_o[slot].valid || (op_hot_i[bank] && valid_q[bank][slot]);
        slot_o[slot].due = slot_o[slot].due || (op_hot_i[bank] && due_q[bank][slot]);
        slot_o[slot].table_row = slot_o[slot].table_row || (op_hot_i[bank] && table_q[bank][slot]);
      end
      slot_o[slot].row   = fields.row;
      slot_o[slot].count = fields.count;
      slot_o[slot].epoch = fields.epoch;
      slot_o[slot].age   = fields.age;
    end
  end

  // Due slots and due table rows
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      slot_due_o[bank]  = valid_q[bank] & due_q[bank];
      due_table_o[bank] = (valid_q[bank] & due_q[bank] & table_q[bank]) != '0;
    end
  end

  // Invariants
  `RHM_ASSERT_ONEHOT0(op_one_bank, op_hot_i)
  `RHM_ASSERT_IMPLY(op_bank_decoded, op_valid_i, op_hot_i == NUM_BANKS'(1) << op_bank_i)
  `RHM_ASSERT_IMPLY(write_has_op, write_i, op_valid_i)
  `RHM_ASSERT_IMPLY(write_bank_decoded, write_valid_q, write_hot_q == NUM_BANKS'(1) << write_bank_q)

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_check
    `RHM_ASSERT(overflow_holds_due, (valid_q[bank] & ~due_q[bank]) >> QUEUE_ENTRIES == '0)
  end

endmodule
