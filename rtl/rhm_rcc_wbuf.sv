// Row-count cache write slots of one rank
//
// A slot holds a one-byte write-back of an evicted count or a value write
// (group initialization or line repair) until rhm_meta acknowledges it. Writes
// to one line leave in the order they were created and one at a time, which an
// age matrix and a same-line matrix decide. An acknowledgement is registered
// and frees or requeues its slot one cycle later. A write that fails is
// repaired in place with t_h - 1 and sent again until it lands, and queued
// writes of an earlier epoch are dropped.
`include "rhm_assert.svh"

module rhm_rcc_wbuf
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_rcc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ebit_i,

    // Lookup from S1
    input  rcc_line_t look_line_i,
    input  byte_idx_t look_byte_i,
    input  logic      look_ebit_i,
    output slot_vec_t look_match_o,
    output logic      look_serve_o,
    output count_t    look_value_o,

    // Free slots
    output slot_idx_t                next_free_o,
    output logic      [WB_CNT_W-1:0] free_count_o,
    output slot_vec_t                busy_o,
    output slot_vec_t                free_o,

    // Writes created in S2
    input logic       create_valid_i,
    input logic       create_single_i,
    input rcc_line_t  create_line_i,
    input byte_idx_t  create_byte_i,
    input count_t     create_value_i,
    input byte_mask_t create_mask_i,
    input logic       create_ebit_i,

    // Repair of a line whose read failed
    input  logic                     repair_valid_i,
    input  rcc_line_t                repair_line_i,
    input  logic                     repair_ebit_i,
    input  logic      [WB_CNT_W-1:0] repair_reserve_i,
    output logic                     repair_ready_o,

    // Issue to the metadata port
    output logic                       issue_valid_o,
    output slot_idx_t                  issue_idx_o,
    output rcc_line_t                  issue_line_o,
    output logic       [LINE_BITS-1:0] issue_data_o,
    output byte_mask_t                 issue_mask_o,
    input  logic                       issue_take_i,

    // Acknowledgements
    input  logic      ack_valid_i,
    input  slot_idx_t ack_idx_i,
    input  logic      ack_bad_i,
    input  count_t    bad_value_i,
    output logic      failed_o
);

  typedef enum logic [1:0] {
    WS_FREE   = 2'd0,
    WS_QUEUED = 2'd1,
    WS_ISSUED = 2'd2
  } slot_state_e;

  slot_state_e state_q[WB_SLOTS];
  slot_state_e state_d[WB_SLOTS];
  slot_state_e state_kept[WB_SLOTS];
  logic [WB_SLOTS-1:0] single_q;
  logic [WB_SLOTS-1:0] single_d;
  rcc_line_t line_q[WB_SLOTS];
  rcc_line_t line_d[WB_SLOTS];
  byte_idx_t byte_q[WB_SLOTS];
  byte_idx_t byte_d[WB_SLOTS];
  count_t value_q[WB_SLOTS];
  count_t value_d[WB_SLOTS];
  byte_mask_t mask_q[WB_SLOTS];
  byte_mask_t mask_d[WB_SLOTS];
  logic [WB_SLOTS-1:0] ebit_q;
  logic [WB_SLOTS-1:0] ebit_d;
  // older_q[i][j]: slot j was created before slot i
  slot_vec_t older_q[WB_SLOTS];
  slot_vec_t older_d[WB_SLOTS];
  // same_q[i][j]: slots i and j write the same line
  slot_vec_t same_q[WB_SLOTS];
  slot_vec_t same_d[WB_SLOTS];

  slot_vec_t busy;
  slot_vec_t queued;
  slot_vec_t issued;
  slot_vec_t blocked;
  slot_vec_t create_same;
  slot_vec_t repair_same;
  slot_vec_t look_full;
  byte_mask_t repair_other_bytes;
  byte_mask_t ack_other_bytes;
  slot_idx_t repair_idx;
  logic repair_go;
  logic ack_repair;
  count_t ack_value;

  // The acknowledgement comes from the response register, and its decode left
  // no time for the slot update behind it, so we act on it one cycle later.
  // The slot stays issued meanwhile, which only holds its line one cycle longer.
  // The slot is also kept decoded, so that each slot decides alone whether
  // it is freed or requeued.
  logic ack_q;
  slot_idx_t ack_idx_q;
  slot_vec_t ack_hot_q;
  logic ack_bad_q;
  slot_vec_t ack_requeue;
  slot_vec_t ack_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      ack_hot_q <= '0;
    end else begin
      ack_q <= ack_valid_i;
      ack_hot_q <= ack_valid_i ? slot_vec_t'(1) << ack_idx_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    ack_idx_q <= ack_idx_i;
    ack_bad_q <= ack_bad_i;
  end

  always_comb begin
    for (int i = 0; i < WB_SLOTS; i++) begin
      ack_requeue[i] = ack_hot_q[i] && ack_bad_q && (ebit_q[i] == ebit_i);
      ack_free[i] = ack_hot_q[i] && !ack_requeue[i];
    end
  end

  // A repair leaves out the bytes of the one-byte write-backs of its line that
  // are in the slots when it is placed. We finish its mask from those slots
  // in the next cycle, because the line compare behind the placement leaves
  // no time for it, and the repair is neither sent nor serves a miss before.
  logic repair_new_q;
  slot_idx_t repair_new_idx_q;
  slot_vec_t repair_keep_q;
  slot_vec_t unfinished;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_new_q <= 1'b0;
    end else begin
      repair_new_q <= repair_go;
    end
  end

  always_ff @(posedge clk_i) begin
    repair_new_idx_q <= repair_idx;
    repair_keep_q <= repair_same & single_q;
  end

  always_comb begin
    unfinished = '0;
    unfinished[repair_new_idx_q] = repair_new_q;
  end

  // Slot classes
  always_comb begin
    for (int i = 0; i < WB_SLOTS; i++) begin
      busy[i] = state_q[i] != WS_FREE;
      queued[i] = state_q[i] == WS_QUEUED;
      issued[i] = state_q[i] == WS_ISSUED;
      look_match_o[i] = busy[i] && (line_q[i] == look_line_i);
      look_full[i] = look_match_o[i] && !single_q[i] && !unfinished[i] &&
          (ebit_q[i] == look_ebit_i) && mask_q[i][look_byte_i];
      create_same[i] = busy[i] && (line_q[i] == create_line_i);
      repair_same[i] = busy[i] && (line_q[i] == repair_line_i);
    end
  end

  // A write waits for an outstanding or older queued write to its line
  always_comb begin
    for (int i = 0; i < WB_SLOTS; i++) begin
      blocked[i] = unfinished[i] || |(same_q[i] & busy & (issued | (queued & older_q[i])));
    end
  end
  assign busy_o = busy;

  // Serve a miss from a value write only when it is the one write to the line
  always_comb begin
    look_serve_o = (look_match_o != '0) && ((look_match_o & (look_match_o - 1'b1)) == '0) &&
        ((look_full & look_match_o) == look_match_o);
    look_value_o = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      if (look_full[i]) begin
        look_value_o = value_q[i];
      end
    end
  end

  // Free slots. We register the count and the first free slot, both taken
  // from the next state, because working them out from the busy slots ahead
  // of every slot write missed the clock.
  logic [WB_CNT_W-1:0] free_count_q;
  logic [WB_CNT_W-1:0] free_count_d;
  logic [WB_CNT_W-1:0] free_count_now;
  slot_idx_t next_free_q;
  slot_idx_t next_free_d;
  slot_idx_t next_free_now;

  assign free_count_o = free_count_q;
  assign next_free_o = next_free_q;

  // S2 has the free slot first
  assign repair_ready_o = repair_valid_i && !create_valid_i && (free_count_o > repair_reserve_i);
  assign repair_go = repair_ready_o;
  assign repair_idx = next_free_o;

  // Bytes held by one-byte write-backs of a line, which a repair leaves alone
  always_comb begin
    repair_other_bytes = '0;
    ack_other_bytes = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      if (repair_keep_q[i]) begin
        repair_other_bytes[byte_q[i]] = 1'b1;
      end
      if (busy[i] && same_q[ack_idx_q][i] && single_q[i] && slot_idx_t'(i) != ack_idx_q) begin
        ack_other_bytes[byte_q[i]] = 1'b1;
      end
    end
  end

  // Issue the oldest unblocked write of each line. The unblocked writes are
  // registered from the next state, because the arbiter and the miss entries
  // behind issue_valid_o left no time for the line blocking.
  slot_vec_t issuable_q;
  slot_vec_t issuable_d;

  always_comb begin
    issue_valid_o = issuable_q != '0;
    issue_idx_o   = '0;
    for (int i = WB_SLOTS - 1; i >= 0; i--) begin
      if (issuable_q[i]) begin
        issue_idx_o = slot_idx_t'(i);
      end
    end
    issue_line_o = line_q[issue_idx_o];
    issue_data_o = {LINE_BYTES{value_q[issue_idx_o]}};
    issue_mask_o = mask_q[issue_idx_o];
  end

  // A failed repair is repaired again rather than given up, because the line
  // then holds counts we no longer know. Until it lands its value serves the
  // misses of the line like any repair.
  assign ack_repair = ack_requeue != '0;
  assign ack_value  = (value_q[ack_idx_q] > bad_value_i) ? value_q[ack_idx_q] : bad_value_i;
  assign failed_o   = ack_repair;

  // Next state
  always_comb begin
    free_o = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      state_kept[i] = state_q[i];
      single_d[i] = single_q[i];
      line_d[i] = line_q[i];
      byte_d[i] = byte_q[i];
      value_d[i] = value_q[i];
      mask_d[i] = mask_q[i];
      ebit_d[i] = ebit_q[i];
      older_d[i] = older_q[i];
      same_d[i] = same_q[i];
    end

    if (issue_take_i) begin
      state_kept[issue_idx_o] = WS_ISSUED;
    end

    // Queued writes of an earlier epoch
    for (int i = 0; i < WB_SLOTS; i++) begin
      if (queued[i] && ebit_q[i] != ebit_i && !(issue_take_i && issue_idx_o == slot_idx_t'(i)))
          begin
        state_kept[i] = WS_FREE;
        free_o[i] = 1'b1;
      end
    end

    // Acknowledgement, or a repair created now in the same slot
    for (int i = 0; i < WB_SLOTS; i++) begin
      if (ack_requeue[i]) begin
        state_kept[i] = WS_QUEUED;
        single_d[i] = 1'b0;
        value_d[i] = ack_value;
        mask_d[i] = ~ack_other_bytes;
        older_d[i] = busy & ~ack_hot_q;
      end
      if (ack_free[i]) begin
        state_kept[i] = WS_FREE;
        free_o[i] = 1'b1;
      end
      if (ack_repair) begin
        older_d[i] = older_d[i] & ~ack_hot_q;
      end
    end

    // Mask of the repair placed in the cycle before
    if (repair_new_q) begin
      mask_d[repair_new_idx_q] = ~repair_other_bytes;
    end

    // New write from S2
    if (create_valid_i) begin
      single_d[next_free_o] = create_single_i;
      line_d[next_free_o]   = create_line_i;
      byte_d[next_free_o]   = create_byte_i;
      value_d[next_free_o]  = create_value_i;
      // An initialization overwrites whatever an earlier epoch left in its bytes
      mask_d[next_free_o]   = create_single_i ? (byte_mask_t'(1) << create_byte_i) : create_mask_i;
      ebit_d[next_free_o]   = create_ebit_i;
      older_d[next_free_o]  = busy;
      same_d[next_free_o]   = create_same;
      for (int i = 0; i < WB_SLOTS; i++) begin
        older_d[i][next_free_o] = 1'b0;
        same_d[i][next_free_o]  = create_same[i];
      end
    end

    // Repair of a failed read
    if (repair_go) begin
      single_d[repair_idx] = 1'b0;
      line_d[repair_idx]   = repair_line_i;
      byte_d[repair_idx]   = '0;
      value_d[repair_idx]  = bad_value_i;
      mask_d[repair_idx]   = '1;
      ebit_d[repair_idx]   = repair_ebit_i;
      older_d[repair_idx]  = busy;
      same_d[repair_idx]   = repair_same;
      for (int i = 0; i < WB_SLOTS; i++) begin
        older_d[i][repair_idx] = 1'b0;
        same_d[i][repair_idx]  = repair_same[i];
      end
    end
  end

  // A new write and a repair both take the first free slot, which nothing
  // else changes in that cycle. The take of the metadata port and the
  // placement come late, so the free slots and the unblocked writes of the
  // next state are formed for both outcomes of the take, without the
  // placement, and picked last. The placed slot then comes off the count and
  // the first free slot, and is the only slot whose unblocked bit it changes:
  // a new write is the youngest of its line and is queued, so it blocks no
  // other write.
  logic place;
  slot_vec_t issue_hot;
  slot_vec_t place_hot;
  slot_vec_t stale;
  slot_vec_t requeued;
  slot_vec_t [1:0] free_next;
  slot_vec_t [1:0] busy_next;
  slot_vec_t [1:0] queued_next;
  slot_vec_t [1:0] issued_next;
  slot_vec_t [1:0] issuable_next;
  logic [1:0] placed_clear;
  logic [1:0][1:0][WB_CNT_W-1:0] free_count_next;
  slot_idx_t [1:0][1:0] next_free_next;

  assign place = create_valid_i || repair_go;

  always_comb begin
    issue_hot = '0;
    issue_hot[issue_idx_o] = issue_valid_o;
    place_hot = '0;
    place_hot[next_free_o] = 1'b1;
    for (int i = 0; i < WB_SLOTS; i++) begin
      state_d[i] = (place && next_free_o == slot_idx_t'(i)) ? WS_QUEUED : state_kept[i];
      stale[i] = queued[i] && (ebit_q[i] != ebit_i);
      requeued[i] = ack_requeue[i];
    end

    // Index 0 without the take, 1 with it
    free_next[0] = ~busy | stale | ack_free;
    busy_next[0] = ~free_next[0];
    issued_next[0] = issued & ~ack_hot_q;
    queued_next[0] = (queued & ~stale) | requeued;
    free_next[1] = free_next[0] & ~issue_hot;
    busy_next[1] = busy_next[0] | issue_hot;
    issued_next[1] = issued_next[0] | issue_hot;
    queued_next[1] = queued_next[0] & ~issue_hot;

    for (int t = 0; t < 2; t++) begin
      for (int i = 0; i < WB_SLOTS; i++) begin
        slot_vec_t older_kept;
        older_kept = requeued[i] ? (busy & ~ack_hot_q) : (older_q[i] & ~(ack_repair ? ack_hot_q : '0));
        issuable_next[t][i] = queued_next[t][i] &&
            (same_q[i] & busy_next[t] & (issued_next[t] | (queued_next[t] & older_kept))) == '0;
      end
      placed_clear[t] = (create_same & busy_next[t]) == '0;
    end
  end

  function automatic logic [WB_CNT_W-1:0] count_free(input slot_vec_t free);
    count_free = '0;
    for (int i = 0; i < WB_SLOTS; i++) begin
      count_free = count_free + WB_CNT_W'(free[i]);
    end
  endfunction

  function automatic slot_idx_t first_free(input slot_vec_t free);
    first_free = '0;
    for (int i = WB_SLOTS - 1; i >= 0; i--) begin
      if (free[i]) begin
        first_free = slot_idx_t'(i);
      end
    end
  endfunction

  always_comb begin
    free_count_now = count_free(~busy);
    next_free_now  = first_free(~busy);
    for (int t = 0; t < 2; t++) begin
      for (int p = 0; p < 2; p++) begin
        slot_vec_t left;
        left = free_next[t] & ~(p == 1 ? place_hot : '0);
        free_count_next[t][p] = count_free(left);
        next_free_next[t][p] = first_free(left);
      end
    end
    free_count_d = free_count_next[issue_take_i][place];
    next_free_d  = next_free_next[issue_take_i][place];
  end

  // Unblocked writes of the next state. A repair placed now finishes its mask
  // first. With no slot free, next_free_o names a busy slot, which keeps its
  // own bit.
  always_comb begin
    issuable_d = issuable_next[issue_take_i];
    if (free_count_o != '0) begin
      issuable_d[next_free_o] = create_valid_i && placed_clear[issue_take_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < WB_SLOTS; i++) begin
        state_q[i] <= WS_FREE;
      end
      free_count_q <= WB_CNT_W'(WB_SLOTS);
      next_free_q  <= '0;
      issuable_q   <= '0;
    end else begin
      for (int i = 0; i < WB_SLOTS; i++) begin
        state_q[i] <= state_d[i];
      end
      free_count_q <= free_count_d;
      next_free_q  <= next_free_d;
      issuable_q   <= issuable_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WB_SLOTS; i++) begin
      single_q[i] <= single_d[i];
      line_q[i]   <= line_d[i];
      byte_q[i]   <= byte_d[i];
      value_q[i]  <= value_d[i];
      mask_q[i]   <= mask_d[i];
      ebit_q[i]   <= ebit_d[i];
      older_q[i]  <= older_d[i];
      same_q[i]   <= same_d[i];
    end
  end

  // One write per line outstanding
  logic one_per_line;
  always_comb begin
    one_per_line = 1'b1;
    for (int i = 0; i < WB_SLOTS; i++) begin
      if (issued[i] && ((same_q[i] & issued) & ~(slot_vec_t'(1) << i)) != '0) begin
        one_per_line = 1'b0;
      end
    end
  end

  `RHM_ASSERT(OneWritePerLine, one_per_line)
  `RHM_ASSERT(FreeCountExact, free_count_q == free_count_now)
  `RHM_ASSERT(NextFreeExact, next_free_q == next_free_now)
  `RHM_ASSERT(IssuableExact, issuable_q == (queued & ~blocked))
  `RHM_ASSERT_IMPLY(PlaceOne, place, !(create_valid_i && repair_go) && state_kept[next_free_o] == WS_FREE)
  `RHM_ASSERT_IMPLY(TakeNotAcked, issue_take_i, !ack_hot_q[issue_idx_o])
  `RHM_ASSERT_IMPLY(NewRepairQueued, repair_new_q, queued[repair_new_idx_q])
  `RHM_ASSERT_IMPLY(CreateHasFree, create_valid_i, !busy[next_free_o])
  `RHM_ASSERT_IMPLY(AckIssued, ack_q, issued[ack_idx_q])
  `RHM_ASSERT(AckDecoded, ack_hot_q == (ack_q ? slot_vec_t'(1) << ack_idx_q : '0))
  `RHM_ASSERT_IMPLY(TakeValid, issue_take_i, issue_valid_o)
  `RHM_ASSERT_IMPLY(RepairSlotFree, repair_go, !busy[repair_idx])
  `RHM_ASSERT_KNOWN(IssueValidKnown, issue_valid_o)

endmodule
