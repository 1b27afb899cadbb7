// Quarantine halves and admission
//
// Each half has a state, a counter of the slots taken since it became free
// and a count of its occupied slots. The current half is bit 0 of the epoch.
// The admission test compares the moves of this epoch and the returns still
// owed with a budget of moves for the REFs left in the epoch, counted per
// rank from the observed stream.
`include "rhm_assert.svh"

module rhm_quar_halves
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_quar_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input static_cfg_t cfg_i,
    input epoch_info_t epoch_i,
    input logic        obs_valid_i,
    input obs_t        obs_i,

    // Events of the sequencer
    input logic            allocate_i,
    input logic            move_done_i,
    input logic            move_into_i,
    input slot_t           move_dst_i,
    input logic            move_from_i,
    input slot_t           move_src_i,
    input logic            drain_end_i,
    input logic            drain_lost_i,
    input logic            drain_half_i,
    input logic            clear_take_i,
    input logic            clear_sent_i,
    input logic            clear_done_i,
    input logic            start_done_i,
    input slot_cnt_t [1:0] start_occupied_i,
    input logic      [1:0] start_lost_i,

    output logic        clear_pick_o,
    output logic        clear_half_o,
    output half_e [1:0] half_o,
    output slot_t       next_slot_o,
    output logic        move_ok_o,
    output logic        full_o
);

  localparam int unsigned BPG_W = $clog2(BANKS_PER_GROUP);
  localparam int unsigned UNITS_W = REF_CNT_W + BPG_W + 1;
  localparam int unsigned BUDGET_W = REF_CNT_W + 3;

  typedef logic [UNITS_W-1:0] units_t;
  typedef logic [REF_CNT_W-1:0] refs_t;
  typedef logic [BUDGET_W-1:0] budget_t;

  logic cur;
  half_e [1:0] half_q, half_d;
  slot_cnt_t [1:0] alloc_q, alloc_d;
  slot_cnt_t [1:0] occupied_q, occupied_d;
  slot_t [1:0] slot_q, slot_d;
  logic half_open;
  logic half_full;
  logic skip_q;

  // Each half keeps its next slot beside its count, so no add lies between the
  // count and the slot
  function automatic slot_t half_base(input logic half);
    return half ? slot_t'(SLOTS_PER_HALF) : '0;
  endfunction

  assign cur = epoch_i.epoch[0];
  assign half_open = half_q[cur] inside {HALF_FREE, HALF_USED};
  assign half_full = alloc_q[cur] == slot_cnt_t'(SLOTS_PER_HALF);

  // Admission: REF units per rank, the epoch's REFs, the REFs left, the move
  // budget, then the compare, one register each
  units_t [NUM_RANKS-1:0] units_q;
  units_t elapsed_q;
  refs_t left_q;
  budget_t budget_q;
  budget_t need_q;
  logic admit_q;
  logic [REF_CNT_W:0] left_diff;
  slot_cnt_t owed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      units_q <= '0;
    end else begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        if (epoch_i.boundary) begin
          units_q[rank] <= '0;
        end else if (obs_valid_i && obs_i.rank == rank_t'(rank) && obs_i.cmd == CMD_REFAB) begin
          units_q[rank] <= units_q[rank] + units_t'(BANKS_PER_GROUP);
        end else if (obs_valid_i && obs_i.rank == rank_t'(rank) && obs_i.cmd == CMD_REFSB) begin
          units_q[rank] <= units_q[rank] + 1'b1;
        end
      end
    end
  end

  units_t units_max;

  always_comb begin
    units_max = units_q[0];
    for (int rank = 1; rank < NUM_RANKS; rank++) begin
      if (units_q[rank] > units_max) begin
        units_max = units_q[rank];
      end
    end
  end

  assign left_diff = {1'b0, cfg_i.refs_per_epoch} - (REF_CNT_W + 1)'(elapsed_q >> BPG_W);
  assign owed = (half_q[!cur] == HALF_DRAIN) ? occupied_q[!cur] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
      left_q    <= '0;
      budget_q  <= '0;
      need_q    <= '0;
      admit_q   <= 1'b0;
    end else begin
      elapsed_q <= units_max;
      left_q <= left_diff[REF_CNT_W] ? '0 : left_diff[REF_CNT_W-1:0];
      if (cfg_i.fgr) begin
        budget_q <= (budget_t'(left_q) << 1) + (budget_t'(left_q) >> 2);
      end else begin
        budget_q <= (budget_t'(left_q) << 2) + (budget_t'(left_q) >> 1);
      end
      need_q  <= budget_t'(alloc_q[cur]) + budget_t'(owed) + 1'b1;
      admit_q <= need_q <= budget_q;
    end
  end

  // Filter clear of a drained half, one at a time
  logic clear_half_q;
  logic clear_sent_q;

  assign clear_pick_o = !clear_sent_q && (half_q[0] == HALF_CLEAR || half_q[1] == HALF_CLEAR);
  assign clear_half_o = clear_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_half_q <= 1'b0;
      clear_sent_q <= 1'b0;
    end else begin
      if (clear_take_i) begin
        clear_half_q <= half_q[1] == HALF_CLEAR && half_q[0] != HALF_CLEAR;
      end
      if (clear_sent_i) begin
        clear_sent_q <= 1'b1;
      end
      if (clear_done_i) begin
        clear_sent_q <= 1'b0;
      end
    end
  end

  // Half states, slot counters and occupancy
  logic [1:0] occupied_up;
  logic [1:0] occupied_down;
  slot_cnt_t [1:0] occupied_step;
  slot_cnt_t [1:0] occupied_step_q;

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      occupied_up[half]   = move_done_i && move_into_i && slot_half(move_dst_i) == half[0];
      occupied_down[half] = move_done_i && move_from_i && slot_half(move_src_i) == half[0];
      if (occupied_up[half] == occupied_down[half]) begin
        occupied_step[half] = '0;
      end else if (occupied_up[half]) begin
        occupied_step[half] = slot_cnt_t'(1);
      end else begin
        occupied_step[half] = '1;
      end
    end
  end

  always_comb begin
    half_d = half_q;
    alloc_d = alloc_q;
    slot_d = slot_q;
    occupied_d = occupied_q;

    if (epoch_i.boundary) begin
      for (int half = 0; half < 2; half++) begin
        if (half_q[half] == HALF_USED) begin
          half_d[half] = HALF_DRAIN;
        end else if (half_q[half] == HALF_WAIT) begin
          half_d[half] = HALF_FREE;
        end
      end
    end

    if (allocate_i) begin
      half_d[cur]  = HALF_USED;
      alloc_d[cur] = alloc_q[cur] + 1'b1;
      slot_d[cur]  = slot_q[cur] + 1'b1;
    end

    // Occupancy follows the install of a move that completed, one cycle
    // later, with one add per half
    for (int half = 0; half < 2; half++) begin
      occupied_d[half] = occupied_q[half] + occupied_step_q[half];
    end

    if (drain_end_i) begin
      half_d[drain_half_i] = (occupied_q[drain_half_i] == '0) ? HALF_CLEAR : HALF_DRAIN;
    end
    if (drain_lost_i) begin
      half_d[drain_half_i] = HALF_LOST;
    end
    if (clear_done_i) begin
      half_d[clear_half_q]  = HALF_FREE;
      alloc_d[clear_half_q] = '0;
      slot_d[clear_half_q]  = half_base(clear_half_q);
    end

    if (start_done_i) begin
      for (int half = 0; half < 2; half++) begin
        alloc_d[half] = '0;
        slot_d[half] = half_base(half[0]);
        occupied_d[half] = start_occupied_i[half];
        if (start_lost_i[half]) begin
          half_d[half] = HALF_LOST;
        end else if (start_occupied_i[half] != '0) begin
          half_d[half] = HALF_DRAIN;
        end else begin
          half_d[half] = HALF_WAIT;
        end
      end
    end
  end

  // A half that its epoch finds still draining or clearing sits that epoch
  // out, even when its clear ends early, so that its slots are not reused
  // within one refresh window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
    end else if (start_done_i) begin
      skip_q <= 1'b0;
    end else if (epoch_i.boundary) begin
      skip_q <= half_q[cur] inside {HALF_DRAIN, HALF_CLEAR};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q          <= {HALF_WAIT, HALF_WAIT};
      alloc_q         <= '0;
      occupied_q      <= '0;
      occupied_step_q <= '0;
      slot_q          <= {half_base(1'b1), half_base(1'b0)};
    end else begin
      half_q          <= half_d;
      alloc_q         <= alloc_d;
      occupied_q      <= occupied_d;
      occupied_step_q <= occupied_step;
      slot_q          <= slot_d;
    end
  end


  // The admission test follows the current half a few cycles late, so nothing
  // is allocated in the boundary cycle
  assign move_ok_o = !epoch_i.boundary && !skip_q && half_open && !half_full && admit_q;
  assign full_o = half_open && half_full;
  assign half_o = half_q;
  assign next_slot_o = slot_q[cur];

  logic unused_fields;
  assign unused_fields = ^{cfg_i, epoch_i, obs_i};

  `RHM_ASSERT(
      slots_in_half,
      alloc_q[0] <= slot_cnt_t'(SLOTS_PER_HALF) && alloc_q[1] <= slot_cnt_t'(SLOTS_PER_HALF))
  `RHM_ASSERT(
      occupied_in_half,
      occupied_q[0] <= slot_cnt_t'(SLOTS_PER_HALF) && occupied_q[1] <= slot_cnt_t'(SLOTS_PER_HALF))
  `RHM_ASSERT(
      slot_follows_count,
      slot_q[0] == slot_t'(alloc_q[0]) && slot_q[1] == slot_t'(alloc_q[1]) + slot_t'(SLOTS_PER_HALF))
  `RHM_ASSERT_IMPLY(allocate_allowed, allocate_i, move_ok_o)
  `RHM_ASSERT_IMPLY(drain_end_settled, drain_end_i || start_done_i, occupied_step_q == '0)
  `RHM_ASSERT_IMPLY(clear_done_sent, clear_done_i, clear_sent_q)

endmodule
