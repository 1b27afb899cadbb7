// Park entries of the remap: one per row that waits, with its FPT walk
//
// A request that misses in the pointer cache, or meets a held or parked row,
// joins the queue of its row's entry. A request to the held row that is taken
// back from the cache stages joins at the head instead, because it passed S1
// ahead of every request still queued for its row. An entry without a
// translation walks the primary FPT line and, when that read is bad, the
// mirror. A walk in flight when its row's hold starts is discarded on return,
// and the install of the move gives the translation instead. An entry releases
// its requests in order once it has a translation, no walk in flight, and its
// row is not held.
`include "rhm_assert.svh"

module rhm_remap_park
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned INDEX_W = $clog2(ENTRIES),
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned QCOUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input row_t quar_base_i,
    input row_t table_base_i,

    // Compare and park from S1. The compare is made a cycle ahead, with the
    // row that S1 holds in the next cycle.
    input  logic      cmp_valid_i,
    input  row_addr_t cmp_row_i,
    input  logic      load_i,
    input  row_addr_t load_row_i,
    output logic      cmp_hit_o,
    input  logic      push_i,
    input  req_t      push_req_i,
    output logic      push_ok_o,
    output logic      cmp_full_o,
    output logic      room_o,

    // Push at the head of the held row's queue
    input  logic front_i,
    input  req_t front_req_i,
    output logic front_ok_o,

    // Held rows: the move's hold and the install being written, and their
    // rows in the next cycle
    input logic      hold_i,
    input row_addr_t hold_row_i,
    input logic      inst_hold_i,
    input row_addr_t inst_hold_row_i,
    input row_addr_t hold_next_row_i,
    input row_addr_t inst_next_row_i,

    // Translation given by an install
    input logic      inst_i,
    input row_addr_t inst_row_i,
    input row_addr_t inst_dest_i,

    // Release into S3
    output logic      rel_valid_o,
    output req_out_t  rel_req_o,
    output row_addr_t rel_home_o,
    input  logic      rel_take_i,

    // Pointer-cache fill
    output logic      fill_o,
    output row_addr_t fill_row_o,
    output logic      fill_negative_o,
    output slot_t     fill_slot_o,

    // FPT walks
    output logic       walk_req_valid_o,
    input  logic       walk_req_ready_i,
    output meta_creq_t walk_req_o,
    input  logic       walk_rsp_valid_i,
    output logic       walk_rsp_ready_o,
    input  meta_crsp_t walk_rsp_i,

    // Repairs, losses and walk count
    output logic        repair_valid_o,
    input  logic        repair_ready_i,
    output ptr_repair_t repair_o,
    output logic        fatal_o,
    output logic        walk_o
);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [QCOUNT_W-1:0] count_t;

  localparam int unsigned PTR_BITS = PTR_BYTES * 8;
  localparam count_t FULL_COUNT = count_t'(DEPTH);

  `RHM_ASSERT_INIT(EntriesPow2, ENTRIES >= 2 && (1 << INDEX_W) == ENTRIES)
  `RHM_ASSERT_INIT(DepthPow2, DEPTH >= 2 && (1 << PTR_W) == DEPTH)
  `RHM_ASSERT_INIT(CtagWidth, INDEX_W <= META_CTAG_W)

  // Entry state
  logic [ENTRIES-1:0] valid_d, valid_q;
  logic [ENTRIES-1:0] hold_seen_d, hold_seen_q;  // the hold of the row has been applied
  logic [ENTRIES-1:0] busy_d, busy_q;
  logic [ENTRIES-1:0] mirror_d, mirror_q;
  logic [ENTRIES-1:0] discard_d, discard_q;
  logic [ENTRIES-1:0] done_d, done_q;
  logic [ENTRIES-1:0] error_d, error_q;
  row_addr_t row_d[ENTRIES];
  row_addr_t row_q[ENTRIES];
  row_addr_t dest_d[ENTRIES];
  row_addr_t dest_q[ENTRIES];
  ptr_t head_d[ENTRIES];
  ptr_t head_q[ENTRIES];
  ptr_t tail_d[ENTRIES];
  ptr_t tail_q[ENTRIES];
  count_t count_d[ENTRIES];
  count_t count_q[ENTRIES];
  req_t store_q[ENTRIES][DEPTH];

  // Row compares
  logic [ENTRIES-1:0] match;
  logic [ENTRIES-1:0] hold_match;
  logic [ENTRIES-1:0] hold_row_match;
  logic [ENTRIES-1:0] inst_row_match;
  logic [ENTRIES-1:0] held;
  logic [ENTRIES-1:0] want_walk;
  logic [ENTRIES-1:0] can_release;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_cmp
    assign match[entry] = valid_q[entry] && (row_q[entry] == cmp_row_i);
    assign hold_match[entry] = hold_i && hold_row_match[entry];
    assign held[entry] = hold_match[entry] || (inst_hold_i && inst_row_match[entry]);
    assign want_walk[entry] = valid_q[entry] && !done_q[entry] && !busy_q[entry] && !held[entry];
    assign can_release[entry] = valid_q[entry] && done_q[entry] && !busy_q[entry] && !held[entry] &&
        (count_q[entry] != '0);
  end

  // S1's compare from registers, so that neither the request valid nor the
  // push waits for it. The rows are compared a cycle ahead, against the
  // entries' rows and against the rows that a push (S1's row) or a head push
  // (the held row) would place in a free entry. The late accept only steers
  // which row is compared, and the entries' valid bits of the next cycle
  // tell which compare applies.
  logic [ENTRIES-1:0] row_match_q;
  logic [ENTRIES-1:0] valid_last_q;
  logic new_match_q;
  logic [ENTRIES-1:0] early_match;

  // The held rows are compared a cycle ahead in the same way, so that the
  // holds of the entries, and through them the releases and the head push,
  // start from flops
  logic [ENTRIES-1:0] hold_eq_q;
  logic [ENTRIES-1:0] inst_eq_q;
  logic hold_new_eq_q;
  logic inst_new_eq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_eq_q     <= '0;
      inst_eq_q     <= '0;
      hold_new_eq_q <= 1'b0;
      inst_new_eq_q <= 1'b0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        hold_eq_q[entry] <= row_q[entry] == hold_next_row_i;
        inst_eq_q[entry] <= row_q[entry] == inst_next_row_i;
      end
      hold_new_eq_q <= push_i ? (cmp_row_i == hold_next_row_i) : (hold_row_i == hold_next_row_i);
      inst_new_eq_q <= push_i ? (cmp_row_i == inst_next_row_i) : (hold_row_i == inst_next_row_i);
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_held_early
    assign hold_row_match[entry] = valid_last_q[entry] ? hold_eq_q[entry] : hold_new_eq_q;
    assign inst_row_match[entry] = valid_last_q[entry] ? inst_eq_q[entry] : inst_new_eq_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_match_q  <= '0;
      valid_last_q <= '0;
      new_match_q  <= 1'b0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        row_match_q[entry] <= load_i ? (row_q[entry] == load_row_i) : (row_q[entry] == cmp_row_i);
      end
      valid_last_q <= valid_q;
      if (push_i) begin
        new_match_q <= !load_i || (cmp_row_i == load_row_i);
      end else begin
        new_match_q <= load_i ? (hold_row_i == load_row_i) : (hold_row_i == cmp_row_i);
      end
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_early
    assign early_match[entry] = valid_q[entry] &&
        (valid_last_q[entry] ? row_match_q[entry] : new_match_q);
  end

  assign cmp_hit_o = |early_match;

  // Lowest set bit of a vector
  function automatic index_t first_set(input logic [ENTRIES-1:0] vector);
    first_set = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (vector[entry]) begin
        first_set = index_t'(entry);
      end
    end
  endfunction

  // Full queues
  logic [ENTRIES-1:0] full;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_full
    assign full[entry] = count_q[entry] == FULL_COUNT;
  end

  // Push target: the row's own entry, else the lowest free one. No two valid
  // entries share a row, so at most one entry matches, and the full check
  // masks with the match vector instead of waiting for its index.
  index_t match_idx;
  index_t free_idx;
  index_t push_idx;
  logic   full_match;

  assign match_idx  = first_set(early_match);
  assign free_idx   = first_set(~valid_q);
  assign push_idx   = cmp_hit_o ? match_idx : free_idx;
  assign full_match = |(early_match & full);
  assign push_ok_o  = cmp_hit_o ? !full_match : !(&valid_q);
  assign cmp_full_o = full_match;

  // A free entry for the request in S1 and one more. A full queue of S1's
  // row makes S1 wait, but never a lack of entries, so a waiting request
  // always stays in the compare of an entry that cannot be freed before it.
  logic [INDEX_W:0] free_count;

  always_comb begin
    free_count = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      free_count += (INDEX_W + 1)'(!valid_q[entry]);
    end
  end

  assign room_o = free_count >= (INDEX_W + 1)'(2);

  // Head push target: the held row's entry, else a free one that leaves one
  // for S1. The held row has at most one entry, masked as for the push.
  logic [ENTRIES-1:0] hold_entry;
  index_t hold_idx;
  index_t front_idx;

  assign hold_entry = valid_q & hold_match;
  assign hold_idx   = first_set(hold_entry);
  assign front_idx  = (|hold_entry) ? hold_idx : free_idx;
  assign front_ok_o = hold_i && !(|(hold_entry & full)) && ((|hold_entry) || room_o);

  // Release of the lowest ready entry, selected one-hot so that the release's
  // fields need no index decode
  logic [ENTRIES-1:0] rel_pick;
  req_t rel_head;
  row_addr_t rel_dest;
  logic rel_error;

  always_comb begin
    logic lower;
    lower = 1'b0;
    rel_head = '0;
    rel_dest = '0;
    rel_home_o = '0;
    rel_error = 1'b0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      rel_pick[entry] = can_release[entry] && !lower;
      lower |= can_release[entry];
    end
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      rel_head |= rel_pick[entry] ? store_q[entry][head_q[entry]] : '0;
      rel_dest |= rel_pick[entry] ? dest_q[entry] : '0;
      rel_home_o |= rel_pick[entry] ? row_q[entry] : '0;
      rel_error |= rel_pick[entry] && error_q[entry];
    end
  end

  assign rel_valid_o = |can_release;

  always_comb begin
    rel_req_o = '{
        rank: rel_dest.rank,
        bg: rel_dest.bg,
        ba: rel_dest.ba,
        row: rel_dest.row,
        col: rel_head.col,
        tag: rel_head.tag,
        write: rel_head.write,
        error: rel_error
    };
  end

  // Walk request register
  logic pick_valid_q;
  index_t pick_idx_q;
  row_addr_t pick_row_q;
  logic pick_mirror_q;
  logic pick_load;
  index_t pick_idx;
  logic repair_room;

  assign pick_idx  = first_set(want_walk);
  assign pick_load = (!pick_valid_q || walk_req_ready_i) && (|want_walk) && repair_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
    end else if (!pick_valid_q || walk_req_ready_i) begin
      pick_valid_q <= pick_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_load) begin
      pick_idx_q <= pick_idx;
      pick_row_q <= row_q[pick_idx];
      pick_mirror_q <= mirror_q[pick_idx];
    end
  end

  assign walk_req_valid_o = pick_valid_q;

  always_comb begin
    walk_req_o = '{
        op: META_RD,
        addr:
        fpt_line
        (
          bank_of
          (
            pick_row_q.rank, pick_row_q.bg, pick_row_q.ba
          ),
          pick_row_q.row,
          pick_mirror_q,
          table_base_i
        ),
        data: '0,
        mask: '0,
        poison: 1'b0,
        burst: BURST_NONE,
        ctag: META_CTAG_W'(pick_idx_q)
    };
  end

  // Response capture: the entry's word of the line
  logic rsp_valid_q;
  index_t rsp_idx_q;
  crsp_status_e rsp_status_q;
  fpt_entry_t rsp_word_q;
  row_addr_t rsp_row_q;
  index_t capture_idx;
  logic [PTR_PER_LINE_W-1:0] capture_pos;

  assign walk_rsp_ready_o = 1'b1;
  assign capture_idx = index_t'(walk_rsp_i.ctag);
  assign capture_pos = PTR_PER_LINE_W'(row_q[capture_idx].row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= walk_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_rsp_valid_i) begin
      rsp_idx_q <= capture_idx;
      rsp_row_q <= row_q[capture_idx];
      rsp_status_q <= walk_rsp_i.status;
      rsp_word_q <= fpt_entry_t'(walk_rsp_i.data[capture_pos*PTR_BITS+:PTR_BITS]);
    end
  end

  // Response evaluation
  row_addr_t eval_row;
  logic eval_discard;
  logic eval_mirror;
  logic eval_good;
  logic eval_fill;
  logic eval_fatal;
  row_addr_t eval_dest;

  // The row is taken with the response, so that the repair's line adds
  // start from a flop. A busy entry keeps its row.
  assign eval_row = rsp_row_q;
  assign eval_discard = discard_q[rsp_idx_q];
  assign eval_mirror = mirror_q[rsp_idx_q];
  assign eval_good = ((rsp_status_q == CRSP_OK) || (rsp_status_q == CRSP_CORRECTED)) &&
      (!rsp_word_q.valid || (32'(rsp_word_q.slot) < 2 * SLOTS_PER_HALF));
  assign eval_fill = rsp_valid_q && !eval_discard && eval_good;
  assign eval_fatal = rsp_valid_q && !eval_discard && !eval_good && eval_mirror;
  assign eval_dest = rsp_word_q.valid ? slot_location(rsp_word_q.slot, quar_base_i) : eval_row;

  assign fill_o = eval_fill;
  assign fill_row_o = eval_row;
  assign fill_negative_o = !rsp_word_q.valid;
  assign fill_slot_o = rsp_word_q.slot;

  // Entry updates, in the order response, install, hold, pick, release, park.
  // The free entry that S1 would push to takes S1's row in every cycle, so
  // that the late push stays off the row registers. Nothing reads the row of
  // a free entry, and a head push into it writes over it.
  always_comb begin
    valid_d = valid_q;
    hold_seen_d = hold_match & valid_q;
    busy_d = busy_q;
    mirror_d = mirror_q;
    discard_d = discard_q;
    done_d = done_q;
    error_d = error_q;
    row_d = row_q;
    dest_d = dest_q;
    head_d = head_q;
    tail_d = tail_q;
    count_d = count_q;

    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (!valid_q[entry] && (push_idx == index_t'(entry))) begin
        row_d[entry] = cmp_row_i;
      end

      if (rsp_valid_q && (rsp_idx_q == index_t'(entry))) begin
        busy_d[entry] = 1'b0;
        if (eval_discard) begin
          discard_d[entry] = 1'b0;
          mirror_d[entry]  = 1'b0;
        end else if (eval_good) begin
          done_d[entry]   = 1'b1;
          error_d[entry]  = 1'b0;
          dest_d[entry]   = eval_dest;
          mirror_d[entry] = 1'b0;
        end else if (!eval_mirror) begin
          mirror_d[entry] = 1'b1;
        end else begin
          done_d[entry]   = 1'b1;
          error_d[entry]  = 1'b1;
          dest_d[entry]   = row_q[entry];
          mirror_d[entry] = 1'b0;
        end
      end

      if (inst_i && valid_q[entry] && (row_q[entry] == inst_row_i)) begin
        done_d[entry]  = 1'b1;
        error_d[entry] = 1'b0;
        dest_d[entry]  = inst_dest_i;
        if (busy_d[entry]) begin
          discard_d[entry] = 1'b1;
        end
      end

      // First cycle of a hold: forget the translation, discard the walk
      if (valid_q[entry] && hold_match[entry] && !hold_seen_q[entry]) begin
        done_d[entry] = 1'b0;
        if (busy_d[entry]) begin
          discard_d[entry] = 1'b1;
        end
      end

      if (pick_load && (pick_idx == index_t'(entry))) begin
        busy_d[entry] = 1'b1;
      end

      if (rel_take_i && rel_pick[entry]) begin
        head_d[entry]  = head_q[entry] + ptr_t'(1);
        count_d[entry] = count_d[entry] - count_t'(1);
      end

      if (front_i && (front_idx == index_t'(entry))) begin
        if (!valid_q[entry]) begin
          valid_d[entry]     = 1'b1;
          hold_seen_d[entry] = 1'b1;
          busy_d[entry]      = 1'b0;
          mirror_d[entry]    = 1'b0;
          discard_d[entry]   = 1'b0;
          done_d[entry]      = 1'b0;
          error_d[entry]     = 1'b0;
          row_d[entry]       = hold_row_i;
        end
        head_d[entry]  = head_q[entry] - ptr_t'(1);
        count_d[entry] = count_d[entry] + count_t'(1);
      end

      if (push_i && (push_idx == index_t'(entry))) begin
        if (!valid_q[entry]) begin
          valid_d[entry]     = 1'b1;
          hold_seen_d[entry] = hold_i && (cmp_row_i == hold_row_i);
          busy_d[entry]      = 1'b0;
          mirror_d[entry]    = 1'b0;
          discard_d[entry]   = 1'b0;
          done_d[entry]      = 1'b0;
          error_d[entry]     = 1'b0;
        end
        tail_d[entry]  = tail_q[entry] + ptr_t'(1);
        count_d[entry] = count_d[entry] + count_t'(1);
      end

      if (valid_d[entry] && (count_d[entry] == '0) && !busy_d[entry]) begin
        valid_d[entry] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      hold_seen_q    <= '0;
      busy_q    <= '0;
      mirror_q  <= '0;
      discard_q <= '0;
      done_q    <= '0;
      error_q   <= '0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        row_q[entry]   <= '0;
        head_q[entry]  <= '0;
        tail_q[entry]  <= '0;
        count_q[entry] <= '0;
      end
    end else begin
      valid_q     <= valid_d;
      hold_seen_q <= hold_seen_d;
      busy_q      <= busy_d;
      mirror_q    <= mirror_d;
      discard_q   <= discard_d;
      done_q      <= done_d;
      error_q     <= error_d;
      row_q       <= row_d;
      head_q      <= head_d;
      tail_q      <= tail_d;
      count_q     <= count_d;
    end
  end

  // Translations and queued requests, not reset. The request at the push
  // target's tail is written whenever that place is free, pushed or not,
  // because push_i comes late and would otherwise enable every place of the
  // store. Only the tail and count follow push_i.
  always_ff @(posedge clk_i) begin
    dest_q <= dest_d;
    if (front_i) begin
      store_q[front_idx][head_q[front_idx]-ptr_t'(1)] <= front_req_i;
    end else if (cmp_valid_i && push_ok_o) begin
      store_q[push_idx][tail_q[push_idx]] <= push_req_i;
    end
  end

  // Repair queue. A walk is picked only while the queue has room for a repair
  // from every walk in flight and the new one, so no repair is ever dropped
  // and walk_rsp_ready_o can stay high.
  localparam int unsigned REPAIR_COUNT_W = $clog2(ENTRIES + 1);

  logic repair_push;
  ptr_repair_t repair_new;
  logic [REPAIR_COUNT_W-1:0] repair_count;
  logic [INDEX_W:0] busy_count;
  logic repair_push_ok;

  assign repair_push = eval_fill && eval_mirror;

  always_comb begin
    repair_new.bad_line = fpt_line(bank_of(eval_row.rank, eval_row.bg, eval_row.ba), eval_row.row,
                                   1'b0, table_base_i);
    repair_new.good_line = fpt_line(bank_of(eval_row.rank, eval_row.bg, eval_row.ba), eval_row.row,
                                    1'b1, table_base_i);
  end

  always_comb begin
    busy_count = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      busy_count += (INDEX_W + 1)'(busy_q[entry]);
    end
  end

  assign repair_room = (32'(repair_count) + 32'(busy_count)) < ENTRIES;

  rhm_fifo #(
      .WIDTH($bits(ptr_repair_t)),
      .DEPTH(ENTRIES)
  ) u_repair (
      .clk_i,
      .rst_ni,
      .flush_i    (1'b0),
      .in_valid_i (repair_push),
      .in_ready_o (repair_push_ok),
      .in_data_i  (repair_new),
      .out_valid_o(repair_valid_o),
      .out_ready_i(repair_ready_i),
      .out_data_o (repair_o),
      .count_o    (repair_count)
  );

  // Event pulses
  logic fatal_q;
  logic walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
      walk_q  <= 1'b0;
    end else begin
      fatal_q <= eval_fatal;
      walk_q  <= walk_req_valid_o && walk_req_ready_i;
    end
  end

  assign fatal_o = fatal_q;
  assign walk_o  = walk_q;

  logic unused_fields;

  assign unused_fields = ^{rel_head, rsp_word_q};

  // Checks
  `RHM_ASSERT_HANDSHAKE(WalkReq, walk_req_valid_o, walk_req_ready_i, walk_req_o)
  `RHM_ASSERT_HANDSHAKE(Repair, repair_valid_o, repair_ready_i, repair_o)
  `RHM_ASSERT_IMPLY(RepairNeverDropped, repair_push, repair_push_ok)
  `RHM_ASSERT_IMPLY(PushHasRoom, push_i, push_ok_o)
  `RHM_ASSERT_IMPLY(EarlyMatch, cmp_valid_i, early_match == match)
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_held_check
    `RHM_ASSERT_IMPLY(HoldRowEarly, valid_q[entry] && hold_i,
                      hold_row_match[entry] == (row_q[entry] == hold_row_i))
    `RHM_ASSERT_IMPLY(InstRowEarly, valid_q[entry] && inst_hold_i,
                      inst_row_match[entry] == (row_q[entry] == inst_hold_row_i))
  end
  `RHM_ASSERT_IMPLY(FrontHasRoom, front_i, front_ok_o)
  `RHM_ASSERT_IMPLY(OnePushPerCycle, front_i, !push_i && !rel_take_i)
  `RHM_ASSERT_IMPLY(RspTagInRange, walk_rsp_valid_i, 32'(walk_rsp_i.ctag) < ENTRIES)
  `RHM_ASSERT_IMPLY(RspRowKept, rsp_valid_q, rsp_row_q == row_q[rsp_idx_q])
  `RHM_ASSERT_IMPLY(RspToBusyEntry, walk_rsp_valid_i, busy_q[capture_idx] && valid_q[capture_idx])
  `RHM_ASSERT_IMPLY(ReleaseReady, rel_take_i, rel_valid_o)
  `RHM_ASSERT_IMPLY(PushStored, push_i, cmp_valid_i && push_ok_o && !front_i)
  `RHM_ASSERT_ONEHOT0(OneEntryPerRow, match)
  `RHM_ASSERT_ONEHOT0(OneEarlyMatch, early_match)
  `RHM_ASSERT_ONEHOT0(OneHeldEntry, hold_entry)
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : gen_check
    `RHM_ASSERT_IMPLY(EmptyQueuePointers, count_q[entry] == '0, head_q[entry] == tail_q[entry])
    `RHM_ASSERT_IMPLY(FreeEntryIdle, !valid_q[entry], !busy_q[entry] && (count_q[entry] == '0))
  end
  `RHM_ASSERT_KNOWN(WalkReqValidKnown, walk_req_valid_o)
  `RHM_ASSERT_KNOWN(RepairValidKnown, repair_valid_o)

endmodule
