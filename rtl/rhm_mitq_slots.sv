// Slot storage of every bank of the mitigation queue
//
// The queue slots of each bank, and the valid bit and table flag of each
// overflow slot, are flops. The overflow rows, counts, epochs and ages are
// one word per bank in a 1R1W RAM per rank. The update pipeline reads the
// RAM word of its next bank one cycle ahead, and a word written in the cycle
// of that read is forwarded. The queue flops and the valid bits are read in
// the update cycle itself, so a removal or boundary needs no forwarding.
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
    input  logic                         op_valid_i,
    input  bank_t                        op_bank_i,
    input  logic        [ NUM_BANKS-1:0] op_hot_i,
    output slot_entry_t [  CAPACITY-1:0] slot_o,
    input  logic                         write_i,
    input  slot_entry_t [  CAPACITY-1:0] slot_i,

    // Boundary, one cycle late: every queue slot that is not due is freed
    input logic boundary_i,

    // Due slots of every bank
    output logic [NUM_BANKS-1:0][CAPACITY-1:0] slot_due_o,

    // Due table-row query
    input  bank_t query_bank_i,
    input  row_t  query_row_i,
    output logic  query_hit_o
);

  localparam int unsigned WORD_W = OVERFLOW_ENTRIES * $bits(overflow_entry_t);
  localparam int unsigned RBANK_ADDR_W = clog2_min1(BANKS_PER_RANK);

  typedef logic [RANK_W-1:0] rank_index_t;
  typedef logic [RBANK_ADDR_W-1:0] rbank_index_t;

  function automatic rank_index_t rank_of(input bank_t bank);
    return rank_index_t'(bank >> RBANK_W);
  endfunction

  // Queue slots and overflow flags
  slot_entry_t [NUM_BANKS-1:0][QUEUE_ENTRIES-1:0] queue_q;
  logic [NUM_BANKS-1:0][OVERFLOW_ENTRIES-1:0] overflow_valid_q;
  logic [NUM_BANKS-1:0][OVERFLOW_ENTRIES-1:0] overflow_table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        queue_q[bank] <= '0;
      end
      overflow_valid_q <= '0;
      overflow_table_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (write_i && op_hot_i[bank]) begin
          for (int slot = 0; slot < QUEUE_ENTRIES; slot++) begin
            queue_q[bank][slot] <= slot_i[slot];
          end
          for (int slot = 0; slot < OVERFLOW_ENTRIES; slot++) begin
            overflow_valid_q[bank][slot] <= slot_i[QUEUE_ENTRIES+slot].valid;
            overflow_table_q[bank][slot] <= slot_i[QUEUE_ENTRIES+slot].table_row;
          end
        end else if (boundary_i) begin
          for (int slot = 0; slot < QUEUE_ENTRIES; slot++) begin
            if (!queue_q[bank][slot].due) begin
              queue_q[bank][slot].valid <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Overflow words, one RAM per rank
  logic [NUM_RANKS-1:0][WORD_W-1:0] read_word;
  logic [WORD_W-1:0] write_word;
  logic forward_q;
  logic [WORD_W-1:0] forward_word_q;

  always_comb begin
    for (int slot = 0; slot < OVERFLOW_ENTRIES; slot++) begin
      write_word[slot*$bits(overflow_entry_t)+:$bits(overflow_entry_t)] = overflow_entry_t'{
          row: slot_i[QUEUE_ENTRIES+slot].row,
          count: slot_i[QUEUE_ENTRIES+slot].count,
          epoch: slot_i[QUEUE_ENTRIES+slot].epoch,
          table_row: slot_i[QUEUE_ENTRIES+slot].table_row,
          age: slot_i[QUEUE_ENTRIES+slot].age
      };
    end
  end

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
    logic read_error;

    rhm_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(BANKS_PER_RANK)
    ) u_overflow (
        .clk_i,
        .rst_ni,
        .re_i        (read_i && rank_of(read_bank_i) == rank_index_t'(rank)),
        .raddr_i     (rbank_index_t'(read_bank_i[RBANK_W-1:0])),
        .rdata_o     (read_word[rank]),
        .rerr_o      (read_error),
        .we_i        (write_i && rank_of(op_bank_i) == rank_index_t'(rank)),
        .waddr_i     (rbank_index_t'(op_bank_i[RBANK_W-1:0])),
        .wdata_i     (write_word),
        .err_inject_i(1'b0)
    );

    // Parity is not checked: a word is only used under its valid flops, and
    // an unwritten word can read back with bad parity
    logic unused_error;
    assign unused_error = read_error;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q      <= 1'b0;
      forward_word_q <= '0;
    end else begin
      forward_q <= read_i && write_i && read_bank_i == op_bank_i;
      if (write_i) begin
        forward_word_q <= write_word;
      end
    end
  end

  // Read of the update's bank
  logic [WORD_W-1:0] op_word;

  assign op_word = forward_q ? forward_word_q : read_word[rank_of(op_bank_i)];

  always_comb begin
    for (int slot = 0; slot < QUEUE_ENTRIES; slot++) begin
      slot_o[slot] = '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        slot_o[slot] = slot_o[slot] | (op_hot_i[bank] ? queue_q[bank][slot] : '0);
      end
    end
    for (int slot = 0; slot < OVERFLOW_ENTRIES; slot++) begin
      overflow_entry_t stored;
      stored = op_word[slot*$bits(overflow_entry_t)+:$bits(overflow_entry_t)];
      slot_o[QUEUE_ENTRIES+slot].valid = 1'b0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        slot_o[QUEUE_ENTRIES+slot].valid = slot_o[QUEUE_ENTRIES+slot].valid ||
            (op_hot_i[bank] && overflow_valid_q[bank][slot]);
      end
      slot_o[QUEUE_ENTRIES+slot].due = 1'b1;
      slot_o[QUEUE_ENTRIES+slot].row = stored.row;
      slot_o[QUEUE_ENTRIES+slot].count = stored.count;
      slot_o[QUEUE_ENTRIES+slot].epoch = stored.epoch;
      slot_o[QUEUE_ENTRIES+slot].table_row = stored.table_row;
      slot_o[QUEUE_ENTRIES+slot].age = stored.age;
    end
  end

  // Due slots
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int slot = 0; slot < QUEUE_ENTRIES; slot++) begin
        slot_due_o[bank][slot] = queue_q[bank][slot].valid && queue_q[bank][slot].due;
      end
      for (int slot = 0; slot < OVERFLOW_ENTRIES; slot++) begin
        slot_due_o[bank][QUEUE_ENTRIES+slot] = overflow_valid_q[bank][slot];
      end
    end
  end

  // Due query: the queue slots of the bank are compared, and an overflow
  // table row of the bank answers for every row, which is rare and only holds
  // metadata back for longer.
  slot_entry_t [QUEUE_ENTRIES-1:0] query_queue;
  logic [OVERFLOW_ENTRIES-1:0] query_overflow;

  assign query_queue = queue_q[query_bank_i];
  assign query_overflow = overflow_valid_q[query_bank_i] & overflow_table_q[query_bank_i];

  always_comb begin
    query_hit_o = query_overflow != '0;
    for (int slot = 0; slot < QUEUE_ENTRIES; slot++) begin
      query_hit_o = query_hit_o || (query_queue[slot].valid && query_queue[slot].due &&
          query_queue[slot].row == query_row_i);
    end
  end

  // Invariants
  `RHM_ASSERT_ONEHOT0(op_one_bank, op_hot_i)
  `RHM_ASSERT_IMPLY(op_bank_decoded, op_valid_i, op_hot_i == NUM_BANKS'(1) << op_bank_i)
  `RHM_ASSERT_IMPLY(write_has_op, write_i, op_valid_i)

endmodule
