// Row-count cache lookup of one rank (S1)
//
// The way entries read in S0 are updated with the two way writes the read
// could not see, then compared with the op's tag. The row is looked up in
// the miss entries and its line in the write slots, and the op's action, its
// base count and the way it takes are chosen for S2. A set that lost a count
// (an unreadable way, or a way marked careful) serves every miss from t_h - 1.
`include "rhm_assert.svh"

module rhm_rcc_lookup
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_rcc_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   ebit_i,
    input count_t lost_value_i,

    // Op and the way read
    input logic                        valid_i,
    input rcc_pipe_op_t                op_i,
    input logic                        read_i,
    input rcc_entry_t   [RCC_WAYS-1:0] ram_rdata_i,
    input logic         [RCC_WAYS-1:0] ram_rcorr_i,
    input logic         [RCC_WAYS-1:0] ram_rerr_i,

    // Way writes of this and the last cycle
    input logic                      s2_valid_i,
    input set_t                      s2_set_i,
    input logic       [RCC_WAYS-1:0] s2_we_i,
    input rcc_entry_t [RCC_WAYS-1:0] s2_wdata_i,
    input logic       [RCC_WAYS-1:0] wprev_we_i,
    input set_t                      wprev_set_i,
    input rcc_entry_t [RCC_WAYS-1:0] wprev_data_i,
    input logic       [RCC_WAYS-1:0] rot_i,

    // Miss entries
    input logic      miss_row_hit_i,
    input logic      miss_line_hit_i,
    input logic      miss_repair_hit_i,
    input rcc_line_t miss_repair_line_i,
    input count_t    miss_fill_base_i,
    input count_t    miss_fill_dec_i,

    // Write slots, with the write S2 or a repair creates in this cycle
    input slot_vec_t wb_match_i,
    input logic      wb_serve_i,
    input count_t    wb_value_i,
    input slot_idx_t wb_next_free_i,
    input logic      wb_create_i,
    input logic      wb_create_single_i,
    input rcc_line_t wb_create_line_i,
    input logic      wb_repair_ready_i,

    // Result
    output rcc_entry_t [RCC_WAYS-1:0] ent_o,
    output logic       [RCC_WAYS-1:0] corr_o,
    output logic       [RCC_WAYS-1:0] err_o,
    output logic       [RCC_WAYS-1:0] hit_o,
    output logic       [RCC_WAYS-1:0] stale_o,
    output logic       [RCC_WAYS-1:0] way_o,
    output logic                      careful_o,
    output rcc_entry_t                victim_o,
    output row_t                      victim_row_o,
    output logic       [RCC_WAYS-1:0] victim_way_o,
    output pipe_act_e                 act_o,
    output count_t                    base_o,
    output logic                      lost_o,
    output slot_vec_t                 wait_o
);

  // Only the kind, set, tag, line and epoch bit of the op are used here
  logic unused_op;

  assign unused_op = ^op_i;

  rcc_entry_t [RCC_WAYS-1:0] ent;
  logic [RCC_WAYS-1:0] current;
  logic [RCC_WAYS-1:0] free;
  logic [RCC_WAYS-1:0] clean;
  logic [RCC_WAYS-1:0] hit_way;
  logic [RCC_WAYS-1:0] victim_way;
  logic [RCC_WAYS-1:0] marked;
  count_t hit_count;

  always_comb begin
    for (int w = 0; w < RCC_WAYS; w++) begin
      ent[w]    = ram_rdata_i[w];
      corr_o[w] = ram_rcorr_i[w] && read_i;
      err_o[w]  = ram_rerr_i[w] && read_i;
      if (wprev_we_i[w] && wprev_set_i == op_i.set) begin
        ent[w]    = wprev_data_i[w];
        corr_o[w] = 1'b0;
        err_o[w]  = 1'b0;
      end
      if (s2_we_i[w] && s2_set_i == op_i.set && s2_valid_i) begin
        ent[w]    = s2_wdata_i[w];
        corr_o[w] = 1'b0;
        err_o[w]  = 1'b0;
      end
      corr_o[w] = corr_o[w] && valid_i;
      err_o[w] = err_o[w] && valid_i;
      current[w] = ent[w].valid && (ent[w].ebit == op_i.ebit) && !err_o[w];
      hit_o[w] = current[w] && (ent[w].tag == op_i.tag);
      free[w] = !current[w];
      clean[w] = current[w] && !ent[w].dirty;
      marked[w] = ent[w].careful && (ent[w].ebit == op_i.ebit) && !err_o[w];
      stale_o[w] = (ent[w].valid || ent[w].careful) && (ent[w].ebit != ebit_i) && !err_o[w];
    end
  end

  assign careful_o = (marked != '0) || (err_o != '0);
  assign ent_o = ent;

  // First hit, else first free way, else first clean way, else the rotating
  // way. The picks are flat AND-OR terms rather than a chain over the ways,
  // because they lie on the path from the RAM read through the ECC check.
  logic [RCC_WAYS-1:0] hit_before;
  logic [RCC_WAYS-1:0] free_before;
  logic [RCC_WAYS-1:0] clean_before;
  logic free_any;
  logic clean_any;

  always_comb begin
    for (int w = 0; w < RCC_WAYS; w++) begin
      logic [RCC_WAYS-1:0] lower;
      lower = RCC_WAYS'((64'(1) << w) - 1);
      hit_before[w] = (hit_o & lower) != '0;
      free_before[w] = (free & lower) != '0;
      clean_before[w] = (clean & lower) != '0;
    end
  end

  assign free_any = free != '0;
  assign clean_any = clean != '0;

  always_comb begin
    hit_count = '0;
    victim_o = '0;
    for (int w = 0; w < RCC_WAYS; w++) begin
      hit_way[w] = hit_o[w] && !hit_before[w];
      victim_way[w] = (free[w] && !free_before[w]) ||
          (!free_any && ((clean[w] && !clean_before[w]) || (!clean_any && rot_i[w])));
      hit_count |= hit_way[w] ? ent[w].count : '0;
      victim_o |= victim_way[w] ? ent[w] : '0;
    end
    victim_row_o = row_of(op_i.set, victim_o.tag);
  end

  // Writes to the line, with the one S2 or a repair creates in this cycle. A
  // repair still waiting for a slot counts as one more value write.
  logic created;
  logic placed;
  slot_vec_t wait_kept;
  slot_vec_t wait_placed;

  assign created = s2_valid_i && wb_create_i && wb_create_single_i && wb_create_line_i == op_i.line;
  assign placed = wb_repair_ready_i && miss_repair_line_i == op_i.line;

  always_comb begin
    wait_kept = wb_match_i;
    if (created) begin
      wait_kept[wb_next_free_i] = 1'b1;
    end
    wait_placed = wb_match_i;
    wait_placed[wb_next_free_i] = 1'b1;
  end

  assign wait_o = placed ? wait_placed : wait_kept;

  // Outcome of an access that waits on writes to its line, formed for both
  // values of placed. The repair's line compare is the last input to arrive,
  // so it only picks between the two.
  typedef struct packed {
    pipe_act_e act;
    logic      from_slot;
    logic      lost;
  } line_outcome_t;

  function automatic line_outcome_t line_outcome(input slot_vec_t writes, input logic repair,
                                                 input slot_vec_t match, input logic serve,
                                                 input logic line_hit);
    line_outcome_t result;
    result = '{act: ACT_READ, from_slot: 1'b0, lost: 1'b0};
    if (writes != '0 || repair) begin
      // Serve only from the one value write to the line
      if (serve && writes == match && !repair) begin
        result.act = ACT_SERVE;
        result.from_slot = 1'b1;
      end else if (writes == '0) begin
        result.act  = ACT_SERVE;
        result.lost = 1'b1;
      end else begin
        result.act = ACT_WAIT;
      end
    end else if (line_hit) begin
      result.act = ACT_SHARE;
    end
    return result;
  endfunction

  line_outcome_t outcome_kept;
  line_outcome_t outcome_placed;
  line_outcome_t outcome;

  assign outcome_kept = line_outcome(wait_kept, miss_repair_hit_i, wb_match_i, wb_serve_i,
                                     miss_line_hit_i);
  assign outcome_placed = line_outcome(wait_placed, 1'b0, wb_match_i, wb_serve_i, miss_line_hit_i);
  assign outcome = placed ? outcome_placed : outcome_kept;

  always_comb begin
    act_o  = ACT_OTHER;
    base_o = hit_count;
    lost_o = 1'b0;
    if (op_i.kind inside {PK_INC, PK_DEC}) begin
      if (hit_o != '0) begin
        act_o = ACT_HIT;
      end else if (miss_row_hit_i) begin
        act_o = ACT_MERGE;
      end else if (careful_o) begin
        act_o  = ACT_SERVE;
        base_o = lost_value_i;
        lost_o = 1'b1;
      end else begin
        act_o = outcome.act;
        if (outcome.from_slot) begin
          base_o = wb_value_i;
        end
        if (outcome.lost) begin
          base_o = lost_value_i;
          lost_o = 1'b1;
        end
      end
    end else if (op_i.kind == PK_FILL) begin
      base_o = (miss_fill_base_i > miss_fill_dec_i) ? miss_fill_base_i - miss_fill_dec_i : '0;
    end
  end

  assign way_o = (act_o == ACT_HIT) ? hit_way : victim_way;
  assign victim_way_o = victim_way;

  // An idle cycle or an INIT still compares the words of the always-on read,
  // whose errors are masked, so only an op that read the ways has one hit
  `RHM_ASSERT_IMPLY(HitOnce, valid_i && read_i, $onehot0(hit_o))

endmodule
