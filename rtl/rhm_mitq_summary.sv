// Registered summary of every bank: its highest slot
//
// The storage hands over the slots it has just written, and only that bank's
// summary is recomputed, in two registered stages: the best slot of each part
// of four, then the best part. The key is (due, count, age), so due
// slots go first, the highest count first, and among equal counts the oldest.
// Ties go to the lower slot. One instance looks at the table rows only and
// feeds their own lane, the other at every other slot. The table lane's key
// is (due, age, count): a table row is due below t_h, and by count it would
// wait behind every row that a fail-safe chain makes due at t_h.
`include "rhm_assert.svh"

module rhm_mitq_summary
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_mitq_pkg::*;
#(
    parameter bit TABLE_LANE = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Slots of one bank as written back, registered
    input logic                        write_i,
    input bank_t                       bank_i,
    input logic        [NUM_BANKS-1:0] hot_i,
    input slot_entry_t [ CAPACITY-1:0] slot_i,

    // Boundary, one cycle late: slots that are not due are gone
    input logic boundary_i,

    // Summaries, and the banks whose summary is being recomputed
    output summary_t [NUM_BANKS-1:0] summary_o,
    output logic     [NUM_BANKS-1:0] busy_o
);

  localparam int unsigned PART_LEAVES = 4;
  localparam int unsigned PARTS = (CAPACITY + PART_LEAVES - 1) / PART_LEAVES;
  localparam int unsigned PICK_W = PARTS > PART_LEAVES ? PARTS : PART_LEAVES;
  localparam int unsigned NIBBLES = (KEY_W + 3) / 4;

  typedef logic [PICK_W-1:0] pick_t;

  typedef struct packed {
    logic        valid;
    key_t        key;
    slot_index_t slot;
    row_t        row;
    epoch_t      epoch;
    logic        table_row;
    logic        exact;
  } candidate_t;

  // Greater-than from nibble compares side by side, so that a compare is not
  // mapped as one long ripple
  function automatic logic key_above(input key_t above, input key_t below);
    logic [4*NIBBLES-1:0] wide_above;
    logic [4*NIBBLES-1:0] wide_below;
    logic [NIBBLES-1:0] greater;
    logic [NIBBLES-1:0] equal;
    logic term;
    logic result;
    wide_above = (4 * NIBBLES)'(above);
    wide_below = (4 * NIBBLES)'(below);
    for (int nibble = 0; nibble < NIBBLES; nibble++) begin
      greater[nibble] = wide_above[4*nibble+:4] > wide_below[4*nibble+:4];
      equal[nibble]   = wide_above[4*nibble+:4] == wide_below[4*nibble+:4];
    end
    result = 1'b0;
    for (int nibble = 0; nibble < NIBBLES; nibble++) begin
      term = greater[nibble];
      for (int upper = nibble + 1; upper < NIBBLES; upper++) begin
        term = term && equal[upper];
      end
      result = result || term;
    end
    return result;
  endfunction

  // Every pair is compared at once and the winner beats all others, a tie
  // goes to the lower entry
  function automatic candidate_t pick_best(input candidate_t [PICK_W-1:0] entry);
    logic [PICK_W-1:0][PICK_W-1:0] higher_wins;
    pick_t win;
    candidate_t winner;
    higher_wins = '0;
    for (int high = 1; high < PICK_W; high++) begin
      for (int low = 0; low < high; low++) begin
        higher_wins[high][low] = entry[high].valid &&
            (!entry[low].valid || key_above(entry[high].key, entry[low].key));
      end
    end
    winner = '0;
    for (int leaf = 0; leaf < PICK_W; leaf++) begin
      win[leaf] = entry[leaf].valid;
      for (int other = 0; other < PICK_W; other++) begin
        if (other < leaf) begin
          win[leaf] = win[leaf] && higher_wins[leaf][other];
        end else if (other > leaf) begin
          win[leaf] = win[leaf] && !higher_wins[other][leaf];
        end
      end
      if (win[leaf]) begin
        winner = winner | entry[leaf];
      end
    end
    return winner;
  endfunction

  // Slots still valid after a boundary in this cycle
  function automatic candidate_t survive(input candidate_t entry, input logic boundary);
    candidate_t kept;
    kept = entry;
    kept.valid = entry.valid && (!boundary || entry.key[KEY_W-1]);
    return kept;
  endfunction

  function automatic key_t key_of(input logic due, input count_t count, input age_t age);
    return TABLE_LANE ? {due, age, count} : {due, count, age};
  endfunction

  // Slots of the bank just written, from the write register of the storage
  candidate_t [CAPACITY-1:0] written;

  always_comb begin
    for (int slot = 0; slot < CAPACITY; slot++) begin
      written[slot] = '{
          valid: slot_i[slot].valid && (slot_i[slot].table_row == TABLE_LANE),
          key: key_of(slot_i[slot].due, slot_i[slot].count, slot_i[slot].age),
          slot: slot_index_t'(slot),
          row: slot_i[slot].row,
          epoch: slot_i[slot].epoch,
          table_row: slot_i[slot].table_row,
          exact: slot_i[slot].exact
      };
    end
  end

  // Best slot of each part
  candidate_t [PARTS-1:0] part_d;
  candidate_t [PARTS-1:0] part_q;
  logic part_valid_q;
  bank_t part_bank_q;
  logic [NUM_BANKS-1:0] part_hot_q;

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      candidate_t [PICK_W-1:0] entry;
      entry = '0;
      for (int leaf = 0; leaf < PART_LEAVES; leaf++) begin
        if (part * PART_LEAVES + leaf < CAPACITY) begin
          entry[leaf] = survive(written[part*PART_LEAVES+leaf], boundary_i);
        end
      end
      part_d[part] = pick_best(entry);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
      part_bank_q  <= '0;
      part_hot_q   <= '0;
      part_q       <= '0;
    end else begin
      part_valid_q <= write_i;
      if (write_i) begin
        part_bank_q <= bank_i;
        part_hot_q  <= hot_i;
      end
      // Loaded in every cycle to keep the write strobe off the compares,
      // part_valid_q qualifies it
      part_q <= part_d;
    end
  end

  // Best part, written to the bank's summary
  candidate_t best;
  summary_t [NUM_BANKS-1:0] summary_q;
  logic [NUM_BANKS-1:0] changed_q;

  always_comb begin
    candidate_t [PICK_W-1:0] entry;
    entry = '0;
    for (int part = 0; part < PARTS; part++) begin
      entry[part] = survive(part_q[part], boundary_i);
    end
    best = pick_best(entry);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_q <= '0;
      changed_q <= '0;
    end else begin
      changed_q <= part_valid_q ? part_hot_q : '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (part_valid_q && part_hot_q[bank]) begin
          summary_q[bank] <= '{
              valid: best.valid,
              due: best.key[KEY_W-1],
              slot: best.slot,
              row: best.row,
              count: TABLE_LANE ? best.key[COUNT_W-1:0] : best.key[AGE_W+:COUNT_W],
              epoch: best.epoch,
              table_row: best.table_row,
              exact: best.exact
          };
        end else if (boundary_i && !summary_q[bank].due) begin
          summary_q[bank].valid <= 1'b0;
        end
      end
    end
  end

  assign summary_o = summary_q;
  // A summary written in the previous cycle is busy too, so that a candidate
  // taken from it one cycle earlier is known to be out of date
  assign busy_o = (write_i ? hot_i : '0) | (part_valid_q ? part_hot_q : '0) | changed_q;

  // Fields carried for the checks
  logic unused_bank;
  assign unused_bank = ^{bank_i, part_bank_q};

  // Invariants
  `RHM_ASSERT_IMPLY(part_bank_decoded, part_valid_q, part_hot_q == NUM_BANKS'(1) << part_bank_q)

endmodule
