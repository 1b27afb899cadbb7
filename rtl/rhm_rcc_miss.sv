// Row-count cache miss entries of one rank
//
// Each entry holds one row in flight with the increments and the decrement
// merged into it. An entry either owns the read of its RCT line, shares the
// read of another entry, or waits until the writes to its line are
// acknowledged. Responses fill one waiting entry per cycle, and entries of an
// earlier epoch are dropped one per cycle or wait for their read as zombies.
// The owner of a failed read stays after its fill to place the line's repair.
// An entry of an earlier epoch that merged increments first sends them as a
// late report through the pipeline, which makes the row due in its epoch.
`include "rhm_assert.svh"

module rhm_rcc_miss
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_rcc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ebit_i,

    // Lookup from S1
    input  rbank_t    look_bank_i,
    input  row_t      look_row_i,
    input  logic      look_ebit_i,
    output logic      look_row_hit_o,
    output miss_idx_t look_row_idx_o,
    output logic      look_line_hit_o,
    output miss_idx_t look_line_owner_o,
    output logic      look_repair_hit_o,

    // Entry read for a fill in S1
    input  miss_idx_t fill_read_idx_i,
    output count_t    fill_incs_o,
    output count_t    fill_dec_o,
    output count_t    fill_base_o,
    output job_mask_t fill_ack_o,

    // Updates from S2
    input  logic                       alloc_valid_i,
    input  pipe_act_e                  alloc_act_i,
    input  rbank_t                     alloc_bank_i,
    input  row_t                       alloc_row_i,
    input  logic                       alloc_ebit_i,
    input  count_t                     alloc_incs_i,
    input  count_t                     alloc_dec_i,
    input  job_mask_t                  alloc_ack_i,
    input  miss_idx_t                  alloc_owner_i,
    input  slot_vec_t                  alloc_wait_i,
    input  logic                       merge_valid_i,
    input  miss_idx_t                  merge_idx_i,
    input  logic                       merge_inc_i,
    input  count_t                     merge_amount_i,
    input  job_mask_t                  merge_ack_i,
    input  logic                       done_valid_i,
    input  miss_idx_t                  done_idx_i,
    output logic      [MISS_CNT_W-1:0] free_count_o,

    // Fill candidates for S0
    output logic      fill_valid_o,
    output miss_idx_t fill_idx_o,
    output rbank_t    fill_bank_o,
    output row_t      fill_row_o,
    output logic      fill_ebit_o,
    input  logic      fill_take_i,

    // Reports of entries of the previous epoch that hold increments
    output logic      late_valid_o,
    output miss_idx_t late_idx_o,
    output rbank_t    late_bank_o,
    output row_t      late_row_o,
    output logic      late_ebit_o,
    output count_t    late_incs_o,
    input  logic      late_take_i,

    // Line reads
    output logic      read_valid_o,
    output miss_idx_t read_idx_o,
    output rcc_line_t read_line_o,
    input  logic      read_take_i,

    // Repairs of failed lines waiting for a write slot
    output logic      repair_valid_o,
    output rcc_line_t repair_line_o,
    output logic      repair_ebit_o,
    input  logic      repair_take_i,

    // Read response held by the top
    input  logic                      rsp_valid_i,
    input  miss_idx_t                 rsp_idx_i,
    input  logic                      rsp_bad_i,
    input  logic      [LINE_BITS-1:0] rsp_data_i,
    input  count_t                    rsp_bad_value_i,
    output logic                      rsp_done_o,

    // Write slots
    input slot_vec_t slot_busy_i,
    input slot_vec_t slot_free_i,

    // Entries dropped at an epoch boundary
    output logic   drop_valid_o,
    output rbank_t drop_bank_o,
    output count_t drop_acts_o
);

  miss_state_e state_q[RANK_MISS];
  miss_state_e state_d[RANK_MISS];
  miss_state_e state_rest[RANK_MISS];
  logic [RANK_MISS-1:0] read_taken;
  rbank_t bank_q[RANK_MISS];
  rbank_t bank_d[RANK_MISS];
  row_t row_q[RANK_MISS];
  row_t row_d[RANK_MISS];
  logic [RANK_MISS-1:0] ebit_q;
  logic [RANK_MISS-1:0] ebit_d;
  miss_idx_t owner_q[RANK_MISS];
  miss_idx_t owner_d[RANK_MISS];
  count_t incs_q[RANK_MISS];
  count_t incs_d[RANK_MISS];
  count_t dec_q[RANK_MISS];
  count_t dec_d[RANK_MISS];
  job_mask_t ack_q[RANK_MISS];
  job_mask_t ack_d[RANK_MISS];
  count_t base_q[RANK_MISS];
  count_t base_d[RANK_MISS];
  logic [RANK_MISS-1:0] lost_base_q;
  logic [RANK_MISS-1:0] lost_base_d;
  slot_vec_t wait_q[RANK_MISS];
  slot_vec_t wait_d[RANK_MISS];
  slot_vec_t wait_kept[RANK_MISS];
  miss_state_e state_placed[RANK_MISS];
  miss_state_e alloc_state;
  logic alloc_clear;
  logic alloc_reads;
  logic [RANK_MISS-1:0] line_clear;
  logic [RANK_MISS-1:0] repair_q;
  logic [RANK_MISS-1:0] repair_d;
  logic [RANK_MISS-1:0] late_q;
  logic [RANK_MISS-1:0] late_d;
  logic [RANK_MISS-1:0] late_ready;
  logic [RANK_MISS-1:0] fill_first;
  logic [RANK_MISS-1:0] late_first;
  logic [RANK_MISS-1:0] repairing;
  logic [RANK_MISS-1:0] repair_match;
  logic [RANK_MISS-1:0] repair_first;
  miss_idx_t repair_idx;

  logic [RANK_MISS-1:0] active;
  logic [RANK_MISS-1:0] row_match;
  logic [RANK_MISS-1:0] line_match;
  logic [RANK_MISS-1:0] is_free;
  logic [RANK_MISS-1:0] fill_ready;
  logic [RANK_MISS-1:0] read_req;
  logic [RANK_MISS-1:0] waiter;
  logic [RANK_MISS-1:0] dropping;
  miss_idx_t alloc_idx;
  miss_idx_t drop_idx;
  logic waiter_any;
  logic drop_any;
  count_t waiter_byte;
  logic share_ok;
  logic rsp_zombie;

  // A fill taken in S0 marks its entry busy one cycle later, which keeps the
  // pick in S0 off the entry state. The entry is no fill candidate meanwhile.
  // The take is also kept decoded, so that the candidates of the next cycle
  // test one bit instead of comparing the index, which starts the longest
  // paths of the rank.
  logic fill_taken_q;
  miss_idx_t fill_taken_idx_q;
  logic [RANK_MISS-1:0] fill_taken_hot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_taken_q <= 1'b0;
      fill_taken_idx_q <= '0;
      fill_taken_hot_q <= '0;
    end else begin
      fill_taken_q <= fill_take_i;
      fill_taken_idx_q <= fill_idx_o;
      fill_taken_hot_q <= fill_take_i ? fill_first : '0;
    end
  end

  // A late report taken in S0 clears its flag one cycle later, for the same
  // reason, and the entry is no candidate meanwhile
  logic late_taken_q;
  miss_idx_t late_taken_idx_q;
  logic [RANK_MISS-1:0] late_taken_hot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_taken_q <= 1'b0;
      late_taken_idx_q <= '0;
      late_taken_hot_q <= '0;
    end else begin
      late_taken_q <= late_take_i;
      late_taken_idx_q <= late_idx_o;
      late_taken_hot_q <= late_take_i ? late_first : '0;
    end
  end

  // The owner of a repair placed in a write slot is freed one cycle later, so
  // that the slot count deciding the placement does not reach the entry
  // state. The repair is in its slot from the first cycle. The owner is kept
  // decoded, because the lookup of S1 and the next repair test it per entry.
  logic [RANK_MISS-1:0] repair_placed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_placed <= '0;
    end else begin
      repair_placed <= repair_take_i ? repair_first : '0;
    end
  end

  // Entry classes
  always_comb begin
    for (int i = 0; i < RANK_MISS; i++) begin
      active[i] = state_q[i] inside {MS_WAIT_LINE, MS_READ_REQ, MS_WAIT_RSP, MS_FILL_READY,
                                      MS_FILL_BUSY};
      row_match[i] = active[i] && (ebit_q[i] == look_ebit_i) && (bank_q[i] == look_bank_i) &&
          (row_q[i] == look_row_i);
      line_match[i] = (state_q[i] inside {MS_READ_REQ, MS_WAIT_RSP}) &&
          (ebit_q[i] == look_ebit_i) &&
          (line_of(bank_q[i], row_q[i]) == line_of(look_bank_i, look_row_i));
      is_free[i] = state_q[i] == MS_FREE;
      fill_ready[i] = (state_q[i] == MS_FILL_READY) && !fill_taken_hot_q[i];
      read_req[i] = state_q[i] == MS_READ_REQ;
      waiter[i] = (state_q[i] == MS_WAIT_RSP) && (owner_q[i] == rsp_idx_i);
      // An entry waits with its late report, which carries its ACTs
      dropping[i] = (state_q[i] == MS_DROP) && !late_q[i];
      late_ready[i] = late_q[i] && !late_taken_hot_q[i];
      repairing[i] = (state_q[i] == MS_REPAIR) && (ebit_q[i] == ebit_i) && !repair_placed[i];
      // The repair of a failed read is pending from the response on: while
      // its owner still fills, and then until the repair is in a write slot
      repair_match[i] = ((state_q[i] == MS_REPAIR && !repair_placed[i]) ||
          (repair_q[i] && state_q[i] inside {MS_FILL_READY, MS_FILL_BUSY})) &&
          (ebit_q[i] == look_ebit_i) &&
          (line_of(bank_q[i], row_q[i]) == line_of(look_bank_i, look_row_i));
    end
  end

  // Lookup
  always_comb begin
    look_row_hit_o = |row_match;
    look_row_idx_o = '0;
    look_line_hit_o = |line_match;
    look_line_owner_o = '0;
    look_repair_hit_o = |repair_match;
    for (int i = RANK_MISS - 1; i >= 0; i--) begin
      if (row_match[i]) begin
        look_row_idx_o = miss_idx_t'(i);
      end
      if (line_match[i]) begin
        look_line_owner_o = owner_q[i];
      end
    end
  end

  assign fill_incs_o = incs_q[fill_read_idx_i];
  // A base of t_h - 1 from a failed read already stands for the lost count,
  // so decrements merged into that entry are ignored rather than taken off it
  assign fill_dec_o  = lost_base_q[fill_read_idx_i] ? '0 : dec_q[fill_read_idx_i];
  assign fill_base_o = base_q[fill_read_idx_i];
  assign fill_ack_o  = ack_q[fill_read_idx_i];

  // Free entries
  always_comb begin
    free_count_o = '0;
    alloc_idx = '0;
    for (int i = RANK_MISS - 1; i >= 0; i--) begin
      if (is_free[i]) begin
        alloc_idx = miss_idx_t'(i);
      end
    end
    for (int i = 0; i < RANK_MISS; i++) begin
      free_count_o = free_count_o + MISS_CNT_W'(is_free[i]);
    end
  end

  // Read candidate. Whether any entry requests a read is registered from the
  // next state, because the request arbiter of both ranks, and the state of
  // every entry behind its take, wait for it. The take comes from that
  // arbiter late in the cycle, so both outcomes are formed without it, and it
  // only picks one: a take removes exactly the lowest requesting entry.
  logic read_any_q;
  logic read_any_d;
  logic read_any_kept;
  logic read_any_taken;
  logic [RANK_MISS-1:0] read_req_next;

  // A new entry is free now, so it is never the one whose read is taken, and
  // its request is counted without finding the entry.
  always_comb begin
    for (int i = 0; i < RANK_MISS; i++) begin
      read_req_next[i] = (state_rest[i] == MS_READ_REQ) ||
          (state_rest[i] == MS_WAIT_LINE && line_clear[i]);
    end
    alloc_reads = alloc_valid_i &&
        (alloc_state == MS_READ_REQ || (alloc_state == MS_WAIT_LINE && alloc_clear));
    read_any_kept  = read_req_next != '0 || alloc_reads;
    read_any_taken = (read_req_next & ~lowest(read_req)) != '0 || alloc_reads;
    read_any_d     = read_take_i ? read_any_taken : read_any_kept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_any_q <= 1'b0;
    end else begin
      read_any_q <= read_any_d;
    end
  end

  always_comb begin
    read_valid_o = read_any_q;
    read_idx_o   = '0;
    for (int i = RANK_MISS - 1; i >= 0; i--) begin
      if (read_req[i]) begin
        read_idx_o = miss_idx_t'(i);
      end
    end
    read_line_o = line_of(bank_q[read_idx_o], row_q[read_idx_o]);
  end

  // Fill and late-report candidates. S0 takes the lowest ready entry, and
  // picking it from the entry state was the longest path of the rank. We
  // register the two lowest entries of the next state instead, with their
  // fields, and take the second when S0 has just taken the first. This gives
  // exactly the lowest entry that is ready and not just taken.
  function automatic logic [RANK_MISS-1:0] lowest(input logic [RANK_MISS-1:0] entries);
    logic [RANK_MISS-1:0] first;
    for (int i = 0; i < RANK_MISS; i++) begin
      first[i] = entries[i] && ((entries & ((RANK_MISS'(1) << i) - 1'b1)) == '0);
    end
    return first;
  endfunction

  assign read_taken = read_take_i ? lowest(read_req) : '0;

  function automatic miss_idx_t index_of(input logic [RANK_MISS-1:0] onehot);
    miss_idx_t index;
    index = '0;
    for (int i = 0; i < RANK_MISS; i++) begin
      if (onehot[i]) begin
        index |= miss_idx_t'(i);
      end
    end
    return index;
  endfunction

  logic [RANK_MISS-1:0] fill_next;
  logic [RANK_MISS-1:0] late_next;
  logic [1:0][RANK_MISS-1:0] fill_pick_d;
  logic [1:0][RANK_MISS-1:0] late_pick_d;
  logic [1:0][RANK_MISS-1:0] late_pick_q;
  rbank_t [1:0] late_bank_q;
  row_t [1:0] late_row_q;
  logic [1:0] late_ebit_q;
  count_t [1:0] late_incs_q;
  logic late_second;

  // An entry is ready to fill in the next cycle when it is ready now and was
  // not taken, or takes its byte from the response now, and stays in this
  // epoch. This is state_d, written out so that it skips the other updates.
  logic [RANK_MISS-1:0] filled_now;
  logic [RANK_MISS-1:0] sharer;
  logic [RANK_MISS-1:0] served;

  // The entry that takes the byte comes from the response register late in
  // the cycle, so the two lowest entries that stay ready are found first,
  // and that entry is only placed among them. It is kept one-hot: the lowest
  // sharer, else the owner, which is then the only waiter. It is never an
  // entry that is ready already.
  logic [RANK_MISS-1:0] fill_stay;
  logic [1:0][RANK_MISS-1:0] stay_pick;
  logic [RANK_MISS-1:0] filled_next;
  logic filled_first;
  logic filled_second;

  always_comb begin
    served = (sharer != '0) ? lowest(sharer) : waiter;
    filled_now = (rsp_valid_i && !rsp_zombie) ? served : '0;
    for (int i = 0; i < RANK_MISS; i++) begin
      fill_stay[i] = (ebit_q[i] == ebit_i) && (state_q[i] == MS_FILL_READY) && !fill_taken_hot_q[i];
      filled_next[i] = (ebit_q[i] == ebit_i) && filled_now[i];
    end
    fill_next = fill_stay | filled_next;
    stay_pick[0] = lowest(fill_stay);
    stay_pick[1] = lowest(fill_stay & ~stay_pick[0]);
    filled_first = (filled_next & (stay_pick[0] - 1'b1)) != '0;
    filled_second = (filled_next & (stay_pick[1] - 1'b1)) != '0;
    fill_pick_d[0] = filled_first ? filled_next : stay_pick[0];
    fill_pick_d[1] = filled_first ? stay_pick[0] : (filled_second ? filled_next : stay_pick[1]);
    late_next = late_d;
    late_pick_d[0] = lowest(late_next);
    late_pick_d[1] = lowest(late_next & ~late_pick_d[0]);
  end

  // The fill candidates are registered apart, the filled entry and the two
  // lowest staying entries, each with its fields, index and valid bit. The
  // choice among them is registered one-hot, so the response and the take
  // only reach a few flops, and the candidate is picked right after them.
  // The choice is copied for the entry and for its fields to halve the load.
  logic [RANK_MISS-1:0] cand_hot_q[3];
  logic [2:0] cand_any_q;
  miss_idx_t cand_idx_q[3];
  rbank_t cand_bank_q[3];
  row_t cand_row_q[3];
  logic [2:0] cand_ebit_q;
  logic [RANK_MISS-1:0] cand_hot_d[3];
  rbank_t cand_bank_d[3];
  row_t cand_row_d[3];
  logic [2:0] cand_ebit_d;
  logic [2:0] use_d;
  (* keep *) logic [2:0] use_entry_q;
  (* keep *) logic [2:0] use_field_q;
  logic fill_second_next;

  // S0 takes the second next time when it takes the lowest staying entry now
  // and no filled entry goes below it
  assign fill_second_next = fill_take_i && !filled_first && ((stay_pick[0] & fill_first) != '0);

  always_comb begin
    cand_hot_d[0] = filled_next;
    cand_hot_d[1] = stay_pick[0];
    cand_hot_d[2] = stay_pick[1];
    use_d[0] = fill_second_next ? filled_second : filled_first;
    use_d[1] = !fill_second_next && !filled_first;
    use_d[2] = fill_second_next && !filled_second;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < 3; k++) begin
        cand_hot_q[k] <= '0;
      end
      cand_any_q  <= '0;
      use_entry_q <= 3'b010;
      use_field_q <= 3'b010;
      late_pick_q <= '0;
    end else begin
      for (int k = 0; k < 3; k++) begin
        cand_hot_q[k] <= cand_hot_d[k];
        cand_any_q[k] <= cand_hot_d[k] != '0;
      end
      use_entry_q <= use_d;
      use_field_q <= use_d;
      late_pick_q <= late_pick_d;
    end
  end

  // Fields of the candidates, selected one-hot. Neither kind of entry is
  // allocated, so only the count can change.
  rbank_t [1:0] late_bank_d;
  row_t [1:0] late_row_d;
  logic [1:0] late_ebit_d;
  count_t [1:0] late_incs_d;

  always_comb begin
    late_bank_d = '0;
    late_row_d = '0;
    late_ebit_d = '0;
    late_incs_d = '0;
    for (int k = 0; k < 3; k++) begin
      cand_bank_d[k] = '0;
      cand_row_d[k]  = '0;
      cand_ebit_d[k] = 1'b0;
      for (int i = 0; i < RANK_MISS; i++) begin
        cand_bank_d[k] |= cand_hot_d[k][i] ? bank_q[i] : '0;
        cand_row_d[k]  |= cand_hot_d[k][i] ? row_q[i] : '0;
        cand_ebit_d[k] |= cand_hot_d[k][i] && ebit_q[i];
      end
    end
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < RANK_MISS; i++) begin
        late_bank_d[k] |= late_pick_d[k][i] ? bank_q[i] : '0;
        late_row_d[k] |= late_pick_d[k][i] ? row_q[i] : '0;
        late_ebit_d[k] |= late_pick_d[k][i] && ebit_q[i];
        late_incs_d[k] |= late_pick_d[k][i] ? incs_d[i] : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 3; k++) begin
      cand_idx_q[k]  <= index_of(cand_hot_d[k]);
      cand_bank_q[k] <= cand_bank_d[k];
      cand_row_q[k]  <= cand_row_d[k];
    end
    cand_ebit_q <= cand_ebit_d;
    late_bank_q <= late_bank_d;
    late_row_q  <= late_row_d;
    late_ebit_q <= late_ebit_d;
    late_incs_q <= late_incs_d;
  end

  // The late report's choice of its second entry is registered as well,
  // because its fanout over the report's fields sat ahead of S0's pick. A
  // copy of it selects the fields, and the valid bits are kept per entry.
  (* keep *) logic late_second_q;
  (* keep *) logic late_second_field_q;
  logic late_second_d;
  logic [1:0] late_any_q;

  assign late_second_d = late_take_i && ((late_pick_d[0] & late_first) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_second_q <= 1'b0;
      late_second_field_q <= 1'b0;
      late_any_q <= '0;
    end else begin
      late_second_q <= late_second_d;
      late_second_field_q <= late_second_d;
      for (int k = 0; k < 2; k++) begin
        late_any_q[k] <= late_pick_d[k] != '0;
      end
    end
  end

  assign late_second = late_second_q;

  always_comb begin
    fill_first   = '0;
    fill_valid_o = 1'b0;
    fill_idx_o   = '0;
    fill_bank_o  = '0;
    fill_row_o   = '0;
    fill_ebit_o  = 1'b0;
    for (int k = 0; k < 3; k++) begin
      fill_first   |= use_entry_q[k] ? cand_hot_q[k] : '0;
      fill_valid_o |= use_entry_q[k] && cand_any_q[k];
      fill_idx_o   |= use_entry_q[k] ? cand_idx_q[k] : '0;
      fill_bank_o  |= use_field_q[k] ? cand_bank_q[k] : '0;
      fill_row_o   |= use_field_q[k] ? cand_row_q[k] : '0;
      fill_ebit_o  |= use_field_q[k] && cand_ebit_q[k];
    end
    late_first   = late_pick_q[late_second];
    late_valid_o = late_any_q[late_second];
    late_idx_o   = index_of(late_first);
    late_bank_o  = late_bank_q[late_second_field_q];
    late_row_o   = late_row_q[late_second_field_q];
    late_ebit_o  = late_ebit_q[late_second_field_q];
    late_incs_o  = late_incs_q[late_second_field_q];
  end

  // Response waiters, one per cycle. The owner is served last: once it fills
  // it can be freed and allocated again, and its tag must not be reused while
  // sharers still wait on the held response.

  // The entry served is kept one-hot, and its byte and its update are
  // selected with it directly, which keeps an index encode and decode off
  // the response path.
  byte_idx_t served_byte;

  always_comb begin
    sharer = waiter;
    sharer[rsp_idx_i] = 1'b0;
    waiter_any = |waiter;
    drop_any = |dropping;
    drop_idx = '0;
    served_byte = '0;
    for (int i = RANK_MISS - 1; i >= 0; i--) begin
      if (dropping[i]) begin
        drop_idx = miss_idx_t'(i);
      end
    end
    for (int i = 0; i < RANK_MISS; i++) begin
      served_byte |= served[i] ? byte_of(row_q[i]) : '0;
    end
    waiter_byte = rsp_data_i[served_byte*COUNT_W+:COUNT_W];
  end

  assign rsp_zombie = state_q[rsp_idx_i] == MS_ZOMBIE;
  assign rsp_done_o = rsp_valid_i && (rsp_zombie || !waiter_any);

  // Repairs
  always_comb begin
    repair_idx = '0;
    for (int i = RANK_MISS - 1; i >= 0; i--) begin
      if (repairing[i]) begin
        repair_idx = miss_idx_t'(i);
      end
    end
  end

  // The line of the lowest repair is selected one-hot, without its index,
  // because S1 compares it with its own line late in the cycle
  always_comb begin
    repair_first = lowest(repairing);
    repair_line_o = '0;
    repair_ebit_o = 1'b0;
    for (int i = 0; i < RANK_MISS; i++) begin
      repair_line_o |= repair_first[i] ? line_of(bank_q[i], row_q[i]) : '0;
      repair_ebit_o |= repair_first[i] && ebit_q[i];
    end
  end

  assign repair_valid_o = |repairing;

  // A dropped entry's ACTs leave the unresolved count a cycle after it is
  // freed, which only overstates the count for that cycle
  logic   drop_valid_q;
  rbank_t drop_bank_q;
  count_t drop_acts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q <= 1'b0;
    end else begin
      drop_valid_q <= drop_any;
    end
  end

  always_ff @(posedge clk_i) begin
    drop_bank_q <= bank_q[drop_idx];
    drop_acts_q <= incs_q[drop_idx];
  end

  assign drop_valid_o = drop_valid_q;
  assign drop_bank_o = drop_bank_q;
  assign drop_acts_o = drop_acts_q;

  // A sharer joins only an owner whose response has not been handled yet
  assign share_ok = (alloc_act_i == ACT_SHARE) &&
      (state_q[alloc_owner_i] inside {MS_READ_REQ, MS_WAIT_RSP});

  // Next state
  always_comb begin
    for (int i = 0; i < RANK_MISS; i++) begin
      state_rest[i] = state_q[i];
      bank_d[i] = bank_q[i];
      row_d[i] = row_q[i];
      ebit_d[i] = ebit_q[i];
      owner_d[i] = owner_q[i];
      incs_d[i] = incs_q[i];
      dec_d[i] = dec_q[i];
      ack_d[i] = ack_q[i];
      base_d[i] = base_q[i];
      lost_base_d[i] = lost_base_q[i];
      wait_kept[i] = wait_q[i];
      repair_d[i] = repair_q[i];
      late_d[i] = late_q[i];
    end

    // Response
    if (rsp_valid_i && rsp_zombie) begin
      state_rest[rsp_idx_i] = MS_DROP;
    end else if (rsp_valid_i) begin
      for (int i = 0; i < RANK_MISS; i++) begin
        if (served[i]) begin
          state_rest[i] = MS_FILL_READY;
          base_d[i] = rsp_bad_i ? rsp_bad_value_i : waiter_byte;
          lost_base_d[i] = rsp_bad_i;
        end
      end
    end

    // The owner of a failed read of this epoch repairs the line after its fill
    if (rsp_valid_i && rsp_bad_i && state_q[rsp_idx_i] == MS_WAIT_RSP &&
        ebit_q[rsp_idx_i] == ebit_i) begin
      repair_d[rsp_idx_i] = 1'b1;
    end
    for (int i = 0; i < RANK_MISS; i++) begin
      if (repair_placed[i]) begin
        state_rest[i] = MS_FREE;
      end
    end

    // Candidates taken. The read taken and the writes acknowledged are
    // applied last, below.
    if (fill_taken_q) begin
      state_rest[fill_taken_idx_q] = MS_FILL_BUSY;
    end

    // S2
    if (merge_valid_i) begin
      if (merge_inc_i) begin
        incs_d[merge_idx_i] = (incs_q[merge_idx_i] == count_t'(COUNT_MAX)) ?
            incs_q[merge_idx_i] : incs_q[merge_idx_i] + 1'b1;
      end else begin
        dec_d[merge_idx_i] = (32'(dec_q[merge_idx_i]) + 32'(merge_amount_i) > COUNT_MAX) ?
            count_t'(COUNT_MAX) : dec_q[merge_idx_i] + merge_amount_i;
        ack_d[merge_idx_i] = ack_q[merge_idx_i] | merge_ack_i;
      end
    end
    if (done_valid_i) begin
      state_rest[done_idx_i] = repair_q[done_idx_i] ? MS_REPAIR : MS_FREE;
      incs_d[done_idx_i] = '0;
    end
    if (alloc_valid_i) begin
      bank_d[alloc_idx] = alloc_bank_i;
      row_d[alloc_idx] = alloc_row_i;
      ebit_d[alloc_idx] = alloc_ebit_i;
      incs_d[alloc_idx] = alloc_incs_i;
      dec_d[alloc_idx] = alloc_dec_i;
      ack_d[alloc_idx] = alloc_ack_i;
      lost_base_d[alloc_idx] = 1'b0;
      wait_kept[alloc_idx] = alloc_wait_i & slot_busy_i;
      repair_d[alloc_idx] = 1'b0;
      owner_d[alloc_idx] = share_ok ? alloc_owner_i : alloc_idx;
    end

    // Entries of an earlier epoch: an owner whose read is out waits for it
    for (int i = 0; i < RANK_MISS; i++) begin
      if (state_q[i] == MS_REPAIR && ebit_q[i] != ebit_i) begin
        state_rest[i] = MS_DROP;
      end
      if (active[i] && ebit_q[i] != ebit_i) begin
        // Increments of the ended epoch are reported, never dropped
        late_d[i] = late_q[i] || (incs_q[i] != '0);
        if (state_q[i] == MS_WAIT_RSP && owner_q[i] == miss_idx_t'(i)) begin
          state_rest[i] = MS_ZOMBIE;
        end else begin
          state_rest[i] = MS_DROP;
        end
      end
    end
    if (drop_any) begin
      state_rest[drop_idx] = MS_FREE;
    end

    // A late report sent: its ACTs now leave with its count event
    if (late_taken_q) begin
      late_d[late_taken_idx_q] = 1'b0;
      incs_d[late_taken_idx_q] = '0;
    end
  end

  // The read take and the slots freed come from the request arbiter late in
  // the cycle, so they only pick between the next state without them and
  // the state of the entries they touch. An entry that waits for writes,
  // new or not, leaves for a read once its last slot is free, and nothing
  // else updates it in that cycle but the epoch, which is already in
  // state_rest. Nothing else updates an entry whose read is taken, and one
  // of an ended epoch waits for that read as a zombie.
  // The new entry's state is placed here as well, because the decode of the
  // first free entry loads every field of that entry. Nothing else updates
  // a free entry.
  always_comb begin
    if (share_ok) begin
      alloc_state = MS_WAIT_RSP;
    end else if (alloc_act_i == ACT_WAIT && (alloc_wait_i & slot_busy_i) != '0) begin
      alloc_state = MS_WAIT_LINE;
    end else begin
      alloc_state = MS_READ_REQ;
    end
    alloc_clear = (alloc_wait_i & slot_busy_i & ~slot_free_i) == '0;
    for (int i = 0; i < RANK_MISS; i++) begin
      state_placed[i] = (alloc_valid_i && alloc_idx == miss_idx_t'(i)) ? alloc_state : state_rest[i];
      wait_d[i] = wait_kept[i] & ~slot_free_i;
      line_clear[i] = wait_d[i] == '0;
      state_d[i] = state_placed[i];
      if (state_placed[i] == MS_WAIT_LINE && line_clear[i]) begin
        state_d[i] = MS_READ_REQ;
      end
      if (read_taken[i]) begin
        state_d[i] = (active[i] && ebit_q[i] != ebit_i) ? MS_ZOMBIE : MS_WAIT_RSP;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < RANK_MISS; i++) begin
        state_q[i] <= MS_FREE;
      end
      late_q <= '0;
    end else begin
      for (int i = 0; i < RANK_MISS; i++) begin
        state_q[i] <= state_d[i];
      end
      late_q <= late_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < RANK_MISS; i++) begin
      bank_q[i] <= bank_d[i];
      row_q[i] <= row_d[i];
      ebit_q[i] <= ebit_d[i];
      owner_q[i] <= owner_d[i];
      incs_q[i] <= incs_d[i];
      dec_q[i] <= dec_d[i];
      ack_q[i] <= ack_d[i];
      base_q[i] <= base_d[i];
      lost_base_q[i] <= lost_base_d[i];
      wait_q[i] <= wait_d[i];
      repair_q[i] <= repair_d[i];
    end
  end

  // Invariants
  logic [RANK_MISS-1:0] late_state_ok;
  logic [RANK_MISS-1:0] fill_state_next;
  logic [RANK_MISS-1:0] read_state_next;
  logic [RANK_MISS-1:0] alloc_read_hot;

  assign alloc_read_hot = alloc_reads ? RANK_MISS'(1) << alloc_idx : '0;

  always_comb begin
    for (int i = 0; i < RANK_MISS; i++) begin
      fill_state_next[i] = state_d[i] == MS_FILL_READY;
      read_state_next[i] = state_d[i] == MS_READ_REQ;
    end
  end

  always_comb begin
    for (int i = 0; i < RANK_MISS; i++) begin
      // A fill taken in the boundary cycle marks its entry busy once more
      late_state_ok[i] = state_q[i] inside {MS_DROP, MS_ZOMBIE, MS_FILL_BUSY};
    end
  end

  `RHM_ASSERT_ONEHOT0(RowInFlightOnce, row_match)
  `RHM_ASSERT_IMPLY(AllocHasFree, alloc_valid_i, is_free != '0)
  `RHM_ASSERT_IMPLY(MergeActive, merge_valid_i, active[merge_idx_i])
  `RHM_ASSERT_IMPLY(MergeNoSaturation, merge_valid_i && merge_inc_i,
                    incs_q[merge_idx_i] != count_t'(COUNT_MAX))
  `RHM_ASSERT_IMPLY(DoneIsFilling, done_valid_i, state_q[done_idx_i] == MS_FILL_BUSY)
  `RHM_ASSERT_IMPLY(FillTakeValid, fill_take_i, fill_valid_o)
  `RHM_ASSERT_IMPLY(ReadTakeValid, read_take_i, read_valid_o)
  `RHM_ASSERT(LateSecondCurrent, late_second_q == ((late_pick_q[0] & late_taken_hot_q) != '0))
  `RHM_ASSERT(FillPickNext, fill_pick_d[0] == lowest(fill_next) && fill_pick_d[1] == lowest(
              fill_next & ~lowest(fill_next)))
  `RHM_ASSERT(FilledNotReady, (filled_next & fill_stay) == '0)
  `RHM_ASSERT_IMPLY(
      ReadTakenAlone, read_take_i,
      read_taken == (RANK_MISS'(1) << read_idx_o) && !(done_valid_i && done_idx_i == read_idx_o))
  `RHM_ASSERT_IMPLY(RepairTakeValid, repair_take_i, repair_valid_o)
  `RHM_ASSERT_IMPLY(RepairTakeLowest, repair_take_i, lowest(repairing) == (RANK_MISS'(1) << repair_idx))
  `RHM_ASSERT_IMPLY(RepairFields, repair_valid_o,
                    {repair_line_o, repair_ebit_o} == {line_of(bank_q[repair_idx], row_q[repair_idx]), ebit_q[repair_idx]})
  `RHM_ASSERT_ONEHOT0(RepairPlacedOne, repair_placed)
  `RHM_ASSERT_IMPLY(LateTakeValid, late_take_i, late_valid_o)
  `RHM_ASSERT(FillTakenDecoded,
              fill_taken_hot_q == (fill_taken_q ? RANK_MISS'(1) << fill_taken_idx_q : '0))
  `RHM_ASSERT(LateTakenDecoded,
              late_taken_hot_q == (late_taken_q ? RANK_MISS'(1) << late_taken_idx_q : '0))
  `RHM_ASSERT(LateOnlyDropped, (late_q & ~late_state_ok) == '0)
  `RHM_ASSERT(FillPickLowest, fill_first == lowest(fill_ready))
  `RHM_ASSERT(LateSecondCopy, late_second_field_q == late_second_q)
  `RHM_ASSERT(FillUseOneHot, $onehot(use_entry_q) && use_field_q == use_entry_q)
  `RHM_ASSERT(FillNextIsState, fill_next == fill_state_next)
  `RHM_ASSERT(LatePickLowest, late_first == lowest(late_ready))
  `RHM_ASSERT_IMPLY(
      FillFields, fill_valid_o,
      {fill_bank_o, fill_row_o, fill_ebit_o} == {bank_q[fill_idx_o], row_q[fill_idx_o], ebit_q[fill_idx_o]})
  `RHM_ASSERT_IMPLY(
      LateFields, late_valid_o,
      {late_bank_o, late_row_o, late_ebit_o, late_incs_o} == {bank_q[late_idx_o], row_q[late_idx_o], ebit_q[late_idx_o], incs_q[late_idx_o]})
  `RHM_ASSERT_IMPLY(
      ResponseHasOwner, rsp_valid_i,
      state_q[rsp_idx_i] inside {MS_WAIT_RSP, MS_FILL_READY, MS_FILL_BUSY, MS_ZOMBIE, MS_DROP, MS_FREE})
  `RHM_ASSERT_KNOWN(FillValidKnown, fill_valid_o)
  `RHM_ASSERT_KNOWN(ReadValidKnown, read_valid_o)
  `RHM_ASSERT(ReadAnyCurrent, read_any_q == (read_req != '0))
  `RHM_ASSERT(ReadReqNext, ((read_req_next | alloc_read_hot) & ~read_taken) == read_state_next)

endmodule
