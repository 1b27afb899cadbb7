// One bank of the mitigation queue
//
// The first QUEUE_ENTRIES slots form the QPRAC queue: a count event updates its
// row's own slot or replaces the lowest unpinned slot when it is higher. A due
// slot is pinned, and a due row that finds the queue pinned takes one of the
// overflow slots behind it. The bank offers its highest slot to dispatch every
// cycle and drives its own registered act_allow.
`include "rhm_assert.svh"

module rhm_mitq_bank
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
    parameter int unsigned CAPACITY = QUEUE_ENTRIES,
    parameter int unsigned INDEX_W = $clog2(CAPACITY),
    parameter int unsigned ACC_W = 8,
    parameter int unsigned LIMIT_W = 11
) (
    input logic clk_i,
    input logic rst_ni,

    // Count event, already adjusted for a dispatch in flight
    input logic evt_valid_i,
    input row_t evt_row_i,
    input count_t evt_count_i,
    input epoch_t evt_epoch_i,
    input logic evt_table_i,
    input count_t evt_threshold_i,
    input logic [ACC_W-1:0] evt_floor_i,
    output logic evt_stall_o,

    // Dispatched slot, removed one cycle after the dispatch
    input logic                 remove_valid_i,
    input logic   [INDEX_W-1:0] remove_slot_i,
    input row_t                 remove_row_i,
    input count_t               remove_count_i,
    input epoch_t               remove_epoch_i,

    // Epoch number and boundary pulse, both one cycle late
    input logic   boundary_i,
    input epoch_t epoch_i,

    // Highest slot
    output logic                 offer_valid_o,
    output logic                 offer_due_o,
    output logic   [INDEX_W-1:0] offer_slot_o,
    output row_t                 offer_row_o,
    output count_t               offer_count_o,
    output epoch_t               offer_epoch_o,
    output logic                 offer_table_o,

    // Slots for the due query and the checks
    output row_t [CAPACITY-1:0] slot_row_o,
    output logic [CAPACITY-1:0] slot_due_o,

    // Throttle inputs
    input  logic                      obs_act_i,
    input  logic                      obs_seed_i,
    input  logic        [  UNRES_W:0] unres_i,
    input  logic        [  ACC_W-1:0] stage0_floor_i,
    input  logic        [  ACC_W-1:0] stage1_floor_i,
    input  logic                      pipe_busy_i,
    input  logic                      jobs_busy_i,
    input  logic                      job_start_i,
    input  logic signed [LIMIT_W-1:0] limit_i,
    input  logic        [        3:0] seed_limit_i,
    input  logic                      hold_i,
    input  logic                      failsafe_i,
    output logic                      act_allow_o,
    output logic                      pending_o
);

  localparam int unsigned AGE_W = 8;
  localparam int unsigned LEAVES = 1 << $clog2(CAPACITY);
  localparam int unsigned PART_LEAVES = LEAVES < 4 ? LEAVES : 4;
  localparam int unsigned PARTS = LEAVES / PART_LEAVES;
  localparam int unsigned MID_PARTS = PARTS < 4 ? PARTS : 4;
  localparam int unsigned MIDS = PARTS / MID_PARTS;
  localparam int unsigned KEY_W = 1 + COUNT_W + AGE_W;
  localparam logic [ACC_W-1:0] ACC_MAX = '1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  typedef logic [INDEX_W-1:0] slot_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [KEY_W-1:0] key_t;
  typedef logic [ACC_W-1:0] acc_t;

  typedef struct packed {
    logic   valid;
    logic   due;
    row_t   row;
    count_t count;
    epoch_t epoch;
    logic   table_row;
    age_t   age;
  } slot_entry_t;

  slot_entry_t [CAPACITY-1:0] slot_d, slot_q;

  // Removal of the dispatched slot. Every slot compares its own row, rather
  // than reading the row of the dispatched slot through a wide select, to keep
  // the placement path short.
  slot_entry_t [CAPACITY-1:0] kept;
  logic [CAPACITY-1:0] remove_at;

  always_comb begin
    kept = slot_q;
    for (int slot = 0; slot < CAPACITY; slot++) begin
      remove_at[slot] = remove_valid_i && remove_slot_i == slot_t'(slot) && slot_q[slot].valid &&
          slot_q[slot].row == remove_row_i;
      if (remove_at[slot]) begin
        kept[slot].valid = 1'b0;
      end
    end
  end

  // An event of the dispatched row that was counted before the decrement is
  // reduced by the dispatched count, which is what the tracker will hold.
  logic   same_as_removed;
  logic   stale_drop;
  count_t count;
  logic   due;

  always_comb begin
    same_as_removed = remove_valid_i && remove_row_i == evt_row_i && remove_epoch_i == evt_epoch_i;
    count = evt_count_i;
    stale_drop = 1'b0;
    if (same_as_removed) begin
      if (evt_count_i >= remove_count_i) begin
        count = evt_count_i - remove_count_i;
      end else begin
        stale_drop = 1'b1;
      end
    end
    due = count >= evt_threshold_i && count != '0;
  end

  // Match, free and lowest slots
  logic [CAPACITY-1:0] match;
  logic match_any;
  slot_t match_slot;
  logic queue_free_any;
  slot_t queue_free_slot;
  logic overflow_free_any;
  slot_t overflow_free_slot;
  logic lowest_any;
  slot_t lowest_slot;
  count_t lowest_count;
  logic [QUEUE_ENTRIES-1:0] unpinned;
  logic [QUEUE_ENTRIES-1:0] lowest;

  always_comb begin
    for (int slot = 0; slot < CAPACITY; slot++) begin
      match[slot] = kept[slot].valid && kept[slot].row == evt_row_i;
    end
    match_any  = |match;
    match_slot = '0;
    for (int slot = CAPACITY - 1; slot >= 0; slot--) begin
      if (match[slot]) begin
        match_slot = slot_t'(slot);
      end
    end

    queue_free_any  = 1'b0;
    queue_free_slot = '0;
    for (int slot = QUEUE_ENTRIES - 1; slot >= 0; slot--) begin
      if (!kept[slot].valid) begin
        queue_free_any  = 1'b1;
        queue_free_slot = slot_t'(slot);
      end
    end
    overflow_free_any  = 1'b0;
    overflow_free_slot = '0;
    for (int slot = CAPACITY - 1; slot >= QUEUE_ENTRIES; slot--) begin
      if (!kept[slot].valid) begin
        overflow_free_any  = 1'b1;
        overflow_free_slot = slot_t'(slot);
      end
    end

    // Lowest unpinned queue slot, from all pairwise compares
    for (int slot = 0; slot < QUEUE_ENTRIES; slot++) begin
      unpinned[slot] = kept[slot].valid && !kept[slot].due;
    end
    for (int slot = 0; slot < QUEUE_ENTRIES; slot++) begin
      lowest[slot] = unpinned[slot];
      for (int other = 0; other < QUEUE_ENTRIES; other++) begin
        if (other != slot && unpinned[other]) begin
          if (other < slot) begin
            lowest[slot] = lowest[slot] && kept[slot].count < kept[other].count;
          end else begin
            lowest[slot] = lowest[slot] && kept[slot].count <= kept[other].count;
          end
        end
      end
    end
    lowest_any   = |lowest;
    lowest_slot  = '0;
    lowest_count = '0;
    for (int slot = 0; slot < QUEUE_ENTRIES; slot++) begin
      if (lowest[slot]) begin
        lowest_slot  = slot_t'(slot);
        lowest_count = kept[slot].count;
      end
    end
  end

  // Fields of the matching slot, from the one-hot match so that they do not
  // wait for its index
  logic match_same_epoch;
  logic match_current;
  logic match_due;
  logic match_overflow;

  always_comb begin
    match_same_epoch = 1'b0;
    match_current    = 1'b0;
    match_due        = 1'b0;
    match_overflow   = 1'b0;
    for (int slot = 0; slot < CAPACITY; slot++) begin
      match_same_epoch = match_same_epoch || (match[slot] && slot_q[slot].epoch == evt_epoch_i);
      match_current    = match_current || (match[slot] && slot_q[slot].epoch == epoch_i);
    end
    match_current = match_current && !boundary_i;
    for (int slot = 0; slot < CAPACITY; slot++) begin
      match_due = match_due || (match[slot] && slot_q[slot].due);
      if (slot >= QUEUE_ENTRIES) begin
        match_overflow = match_overflow || match[slot];
      end
    end
  end

  // A due event stalls while every slot of the bank is pinned. This is judged
  // on the slots before the removal and the event before its reduction, which
  // only stalls more often, so that the ready path stays short. The sizing
  // makes it never happen.
  logic bank_full;

  always_comb begin
    bank_full = 1'b1;
    for (int slot = 0; slot < CAPACITY; slot++) begin
      bank_full = bank_full && slot_q[slot].valid && slot_q[slot].due;
    end
  end

  assign evt_stall_o = evt_valid_i && evt_floor_i != '0 && bank_full;

  // Event placement
  logic  current;
  logic  write;
  slot_t write_slot;
  logic  clear_match;

  always_comb begin
    current     = evt_epoch_i == epoch_i && !boundary_i;
    write       = 1'b0;
    write_slot  = match_slot;
    clear_match = 1'b0;

    if (!evt_valid_i || stale_drop || evt_stall_o) begin
      write = 1'b0;
    end else if (match_any) begin
      if (match_same_epoch) begin
        if (count == '0 || (!due && (!current || match_overflow))) begin
          clear_match = 1'b1;
        end else begin
          write = 1'b1;
        end
      end else if (match_current) begin
        // An event older than its slot is late and carries nothing new
        write = 1'b0;
      end else if (!match_due || due) begin
        write = 1'b1;
      end
    end else if (count == '0 || (!due && !current)) begin
      write = 1'b0;
    end else if (due) begin
      if (queue_free_any) begin
        write      = 1'b1;
        write_slot = queue_free_slot;
      end else if (lowest_any) begin
        write      = 1'b1;
        write_slot = lowest_slot;
      end else if (overflow_free_any) begin
        write      = 1'b1;
        write_slot = overflow_free_slot;
      end
    end else if (queue_free_any) begin
      write      = 1'b1;
      write_slot = queue_free_slot;
    end else if (lowest_any && count > lowest_count) begin
      write      = 1'b1;
      write_slot = lowest_slot;
    end
  end

  // Next slot state. Counts of an earlier epoch were reset by the tracker, so
  // at a boundary every slot that is not due is freed, the written one too. No
  // slot or event can hold the new epoch yet in that cycle, which the top
  // asserts, and the epoch compare stays off this path.
  logic due_arrival;
  logic write_kept;

  always_comb begin
    slot_d      = kept;
    due_arrival = write && due && !match_due;
    write_kept  = !(boundary_i && !due);

    if (boundary_i) begin
      for (int slot = 0; slot < CAPACITY; slot++) begin
        if (!kept[slot].due) begin
          slot_d[slot].valid = 1'b0;
        end
      end
    end

    if (clear_match) begin
      slot_d[match_slot].valid = 1'b0;
    end

    // Ages count due arrivals only, so they grow slowly and saturate rather than wrap
    if (due_arrival) begin
      for (int slot = 0; slot < CAPACITY; slot++) begin
        if (kept[slot].age != AGE_MAX) begin
          slot_d[slot].age = kept[slot].age + age_t'(1);
        end
      end
    end

    if (write) begin
      slot_d[write_slot].valid     = write_kept;
      slot_d[write_slot].due       = due;
      slot_d[write_slot].row       = evt_row_i;
      slot_d[write_slot].count     = count;
      slot_d[write_slot].epoch     = evt_epoch_i;
      slot_d[write_slot].table_row = evt_table_i;
      if (!match_any || due_arrival) begin
        slot_d[write_slot].age = age_t'(due_arrival);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  for (genvar slot = 0; slot < CAPACITY; slot++) begin : g_slot_out
    assign slot_row_o[slot] = slot_q[slot].row;
    assign slot_due_o[slot] = slot_q[slot].valid && slot_q[slot].due;
  end

  // Offer: due first, then highest count, then oldest. The tournament is split
  // over three registers to fit the cycle: each part of PART_LEAVES slots
  // registers its winner, then each group of MID_PARTS parts, and the final
  // compare reads the winner's fields from the slots of that cycle. A slot
  // freed in between drops the offer for a cycle. Ties go to the lower slot
  // throughout.
  //
  // Within a part or a group, every pair is compared at once and the winner
  // is the entry that beats all others, so that one compare and one select
  // sit between the registers. With no valid entry the first one is taken.
  key_t [CAPACITY-1:0] leaf_key;

  // Greater-than from nibble compares side by side, so that a compare is not
  // mapped as one long ripple
  localparam int unsigned NIBBLES = (KEY_W + 3) / 4;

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

  // One winner among up to four entries: every pair is compared at once, a
  // tie goes to the lower entry, and with no valid entry the first one wins
  localparam int unsigned PICK_W = 4;
  typedef logic [PICK_W-1:0] pick_t;

  function automatic pick_t pick_highest(input pick_t valid, input key_t [PICK_W-1:0] key);
    logic [PICK_W-1:0][PICK_W-1:0] higher_wins;
    pick_t win;
    higher_wins = '0;
    for (int high = 1; high < PICK_W; high++) begin
      for (int low = 0; low < high; low++) begin
        higher_wins[high][low] = valid[high] && (!valid[low] || key_above(key[high], key[low]));
      end
    end

    for (int leaf = 0; leaf < PICK_W; leaf++) begin
      win[leaf] = valid[leaf];
      for (int other = 0; other < PICK_W; other++) begin
        if (other < leaf) begin
          win[leaf] = win[leaf] && higher_wins[leaf][other];
        end else if (other > leaf) begin
          win[leaf] = win[leaf] && !higher_wins[other][leaf];
        end
      end
    end
    win[0] = win[0] || valid == '0;
    return win;
  endfunction

  logic [PARTS-1:0] part_valid_d, part_valid_q;
  key_t [PARTS-1:0] part_key_d, part_key_q;
  slot_t [PARTS-1:0] part_slot_d, part_slot_q;
  logic [MIDS-1:0] mid_valid_d, mid_valid_q;
  key_t [MIDS-1:0] mid_key_d, mid_key_q;
  slot_t [MIDS-1:0] mid_slot_d, mid_slot_q;

  for (genvar slot = 0; slot < CAPACITY; slot++) begin : g_leaf_key
    assign leaf_key[slot] = {slot_q[slot].due, slot_q[slot].count, slot_q[slot].age};
  end

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    pick_t entry_valid;
    key_t [PICK_W-1:0] entry_key;
    slot_t [PART_LEAVES-1:0] entry_slot;
    pick_t win;

    always_comb begin
      entry_valid = '0;
      entry_key   = '0;
      for (int leaf = 0; leaf < PART_LEAVES; leaf++) begin
        entry_valid[leaf] = 1'b0;
        entry_key[leaf]   = '0;
        entry_slot[leaf]  = slot_t'(part * PART_LEAVES + leaf);
        if (part * PART_LEAVES + leaf < CAPACITY) begin
          entry_valid[leaf] = slot_q[part*PART_LEAVES+leaf].valid;
          entry_key[leaf]   = leaf_key[part*PART_LEAVES+leaf];
        end
      end

      win = pick_highest(entry_valid, entry_key);

      part_valid_d[part] = |entry_valid;
      part_key_d[part] = '0;
      part_slot_d[part] = '0;
      for (int leaf = 0; leaf < PART_LEAVES; leaf++) begin
        if (win[leaf]) begin
          part_key_d[part]  = part_key_d[part] | entry_key[leaf];
          part_slot_d[part] = part_slot_d[part] | entry_slot[leaf];
        end
      end
    end

    `RHM_ASSERT_ONEHOT0(part_one_winner, win)
  end

  for (genvar mid = 0; mid < MIDS; mid++) begin : g_mid
    pick_t entry_valid;
    key_t [PICK_W-1:0] entry_key;
    slot_t [MID_PARTS-1:0] entry_slot;
    pick_t win;

    always_comb begin
      entry_valid = '0;
      entry_key   = '0;
      for (int leaf = 0; leaf < MID_PARTS; leaf++) begin
        entry_valid[leaf] = part_valid_q[mid*MID_PARTS+leaf];
        entry_key[leaf]   = part_key_q[mid*MID_PARTS+leaf];
        entry_slot[leaf]  = part_slot_q[mid*MID_PARTS+leaf];
      end

      win = pick_highest(entry_valid, entry_key);

      mid_valid_d[mid] = |entry_valid;
      mid_key_d[mid] = '0;
      mid_slot_d[mid] = '0;
      for (int leaf = 0; leaf < MID_PARTS; leaf++) begin
        if (win[leaf]) begin
          mid_key_d[mid]  = mid_key_d[mid] | entry_key[leaf];
          mid_slot_d[mid] = mid_slot_d[mid] | entry_slot[leaf];
        end
      end
    end

    `RHM_ASSERT_ONEHOT0(mid_one_winner, win)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= '0;
      part_key_q   <= '0;
      part_slot_q  <= '0;
      mid_valid_q  <= '0;
      mid_key_q    <= '0;
      mid_slot_q   <= '0;
    end else begin
      part_valid_q <= part_valid_d;
      part_key_q   <= part_key_d;
      part_slot_q  <= part_slot_d;
      mid_valid_q  <= mid_valid_d;
      mid_key_q    <= mid_key_d;
      mid_slot_q   <= mid_slot_d;
    end
  end

  // Final compare across the groups of parts
  logic  best_valid;
  key_t  best_key;
  slot_t best_slot;

  always_comb begin
    best_valid = mid_valid_q[0];
    best_key   = mid_key_q[0];
    best_slot  = mid_slot_q[0];
    for (int mid = 1; mid < MIDS; mid++) begin
      if (mid_valid_q[mid] && (!best_valid || key_above(mid_key_q[mid], best_key))) begin
        best_valid = 1'b1;
        best_key   = mid_key_q[mid];
        best_slot  = mid_slot_q[mid];
      end
    end
  end

  // A slot number past the queue reads as an empty slot
  slot_entry_t best_entry;

  logic unused_best_age;

  assign best_entry = (best_slot < slot_t'(CAPACITY)) ? slot_q[best_slot] : '0;
  assign unused_best_age = ^best_entry.age;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_o <= 1'b0;
      offer_due_o   <= 1'b0;
      offer_slot_o  <= '0;
      offer_row_o   <= '0;
      offer_count_o <= '0;
      offer_epoch_o <= '0;
      offer_table_o <= 1'b0;
    end else begin
      offer_valid_o <= best_valid && best_entry.valid;
      offer_due_o   <= best_entry.due;
      offer_slot_o  <= best_slot;
      offer_row_o   <= best_entry.row;
      offer_count_o <= best_entry.count;
      offer_epoch_o <= best_entry.epoch;
      offer_table_o <= best_entry.table_row;
    end
  end

  // Throttle: ACTs since the oldest pending mitigation, and possible seeds.
  // The start value of an event is taken from its unreduced count, and a due
  // slot is seen from the cycle after it is written, so that the throttle
  // stays off the placement path. Both err towards holding. A dispatch comes
  // late in the cycle and selects between two precomputed values.
  acc_t since_d, since_q;
  logic pending_d, pending_q;
  logic [3:0] seeds_d, seeds_q;
  acc_t since_base;
  acc_t since_base_next;
  acc_t floor_next;
  logic take_floor;
  logic base_zero;
  acc_t base;
  acc_t base_job;
  acc_t base_next;
  acc_t base_job_next;
  acc_t since_other;
  acc_t since_job;
  logic pending_other;
  acc_t bound_floor;
  logic idle;
  logic [ACC_W+1:0] exposure;
  logic [ACC_W+1:0] exposure_stage0;
  logic [ACC_W+1:0] exposure_stage1;
  logic hold_bound;
  logic hold_seed;
  logic allow_d, allow_q;

  always_comb begin
    pending_other = jobs_busy_i || (evt_valid_i && evt_floor_i != '0);
    for (int slot = 0; slot < CAPACITY; slot++) begin
      pending_other = pending_other || (slot_q[slot].valid && slot_q[slot].due);
    end

    // Both increments are formed beside the compare that picks between them
    since_base = pending_q ? since_q : '0;
    since_base_next = !pending_q ? acc_t'(1) : (since_q != ACC_MAX) ? since_q + acc_t'(1) : since_q;
    floor_next = (evt_floor_i != ACC_MAX) ? evt_floor_i + acc_t'(1) : evt_floor_i;
    take_floor = evt_valid_i && evt_floor_i > since_base;
    base = take_floor ? evt_floor_i : since_base;
    base_next = take_floor ? floor_next : since_base_next;
    base_zero = !take_floor && (!pending_q || since_q == '0);
    base_job = base_zero ? acc_t'(1) : base;
    base_job_next = base_zero ? acc_t'(2) : base_next;

    since_other = '0;
    if (pending_other) begin
      since_other = obs_act_i ? base_next : base;
    end
    since_job = obs_act_i ? base_job_next : base_job;

    since_d = job_start_i ? since_job : since_other;
    pending_d = job_start_i || pending_other;

    // max(since, floor) + U against the limit, as one sum for each term
    bound_floor = pending_q ? since_q : '0;
    exposure = (ACC_W + 2)'(bound_floor) + (ACC_W + 2)'(unres_i);
    exposure_stage0 = (ACC_W + 2)'(stage0_floor_i) + (ACC_W + 2)'(unres_i);
    exposure_stage1 = (ACC_W + 2)'(stage1_floor_i) + (ACC_W + 2)'(unres_i);
    hold_bound = $signed({1'b0, exposure}) >= limit_i ||
        $signed({1'b0, exposure_stage0}) >= limit_i || $signed({1'b0, exposure_stage1}) >= limit_i;

    idle = !pending_q && unres_i == '0 && !pipe_busy_i;
    if (idle) begin
      seeds_d = {3'b000, obs_seed_i};
    end else if (obs_seed_i && seeds_q != 4'hf) begin
      seeds_d = seeds_q + 4'd1;
    end else begin
      seeds_d = seeds_q;
    end
    hold_seed = seeds_q >= seed_limit_i;

    allow_d   = !(hold_bound || hold_seed || hold_i || (failsafe_i && !idle));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q   <= '0;
      pending_q <= 1'b0;
      seeds_q   <= '0;
      allow_q   <= 1'b0;
    end else begin
      since_q   <= since_d;
      pending_q <= pending_d;
      seeds_q   <= seeds_d;
      allow_q   <= allow_d;
    end
  end

  assign act_allow_o = allow_q;
  assign pending_o   = pending_q;

  // Invariants
  logic [CAPACITY-1:0] duplicate;

  always_comb begin
    for (int slot = 0; slot < CAPACITY; slot++) begin
      duplicate[slot] = 1'b0;
      for (int other = slot + 1; other < CAPACITY; other++) begin
        duplicate[slot] = duplicate[slot] ||
            (slot_q[slot].valid && slot_q[other].valid && slot_q[slot].row == slot_q[other].row);
      end
    end
  end

  `RHM_ASSERT(no_duplicate_row, duplicate == '0)
  `RHM_ASSERT(overflow_never_full, !evt_stall_o)
  `RHM_ASSERT_ONEHOT0(one_match, match)
  `RHM_ASSERT_KNOWN(act_allow_known, act_allow_o)

  `RHM_ASSERT_IMPLY(throttle_follows_bound, $past(hold_bound || hold_seed) && $past(rst_ni),
                    !act_allow_o)

  // A due slot leaves only by dispatch or by an event of its own row
  for (genvar slot = 0; slot < CAPACITY; slot++) begin : g_due_check
    `RHM_ASSERT_IMPLY(due_slot_kept, slot_q[slot].valid && slot_q[slot].due,
                      (slot_d[slot].valid && slot_d[slot].row == slot_q[slot].row) ||
                      remove_at[slot] ||
                      (evt_valid_i && match[slot]))
  end

  for (genvar slot = QUEUE_ENTRIES; slot < CAPACITY; slot++) begin : g_overflow_check
    `RHM_ASSERT_IMPLY(overflow_holds_due, slot_q[slot].valid, slot_q[slot].due)
  end

endmodule
