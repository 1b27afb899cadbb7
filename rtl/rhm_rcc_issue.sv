// Row-count cache issue stage of one rank (S0)
//
// Each cycle S0 picks one of the GCT op, a fill, a decrement and the scrub
// step, in that order, except that the GCT takes turns with the others when
// both wait, and the scrub takes turns with the other three. Late reports of
// miss entries of the previous epoch go before fills and decrements, and the
// GCT op waits while one is left, so that each such report reaches S2 before
// any operation of the new epoch. An op is picked only when its line is not
// in S1 and the miss entries, write slots and event FIFO have room for it and
// for every op ahead of it, so the later stages never stall. An RCC_INIT is
// issued once per line.
`include "rhm_assert.svh"

module rhm_rcc_issue
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_rcc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic ebit_i,
    input logic hold_i,

    // Candidates
    input logic      op_valid_i,
    input rcc_op_t   op_i,
    input logic      fill_valid_i,
    input miss_idx_t fill_idx_i,
    input rbank_t    fill_bank_i,
    input row_t      fill_row_i,
    input logic      fill_ebit_i,
    input logic      dec_valid_i,
    input dec_t      dec_i,
    input logic      scrub_valid_i,
    input set_t      scrub_set_i,
    input logic      late_valid_i,
    input rbank_t    late_bank_i,
    input row_t      late_row_i,
    input logic      late_ebit_i,
    input count_t    late_incs_i,

    // Ops ahead and the room left
    input logic                            s1_valid_i,
    input pipe_kind_e                      s1_kind_i,
    input rcc_line_t                       s1_line_i,
    input logic                            s2_valid_i,
    input pipe_kind_e                      s2_kind_i,
    input logic       [    MISS_CNT_W-1:0] miss_free_i,
    input logic       [      WB_CNT_W-1:0] slot_free_i,
    input logic       [RCC_EVT_USED_W-1:0] evt_used_i,
    input logic                            repair_wait_i,

    // Pick
    output logic               take_gct_o,
    output logic               take_fill_o,
    output logic               take_dec_o,
    output logic               take_scrub_o,
    output logic               take_late_o,
    output logic               gct_last_part_o,
    output logic               issue_o,
    output rcc_pipe_op_t       issue_op_o,
    output logic         [1:0] inflight_write_o
);

  localparam int unsigned PART_FIELD = (GROUP_LINES - 1) << BYTE_W;

  logic take_gct;
  logic take_fill;
  logic take_dec;
  logic take_scrub;
  logic take_late;
  logic issue;
  rcc_pipe_op_t issue_op;
  logic gct_last_part;

  logic [1:0] inflight_alloc;
  logic [1:0] inflight_write;
  logic [1:0] inflight_event;
  logic gct_first_q;
  logic scrub_first_q;
  logic [PART_W-1:0] part_q;
  rcc_pipe_op_t gct_cand;
  rcc_pipe_op_t fill_cand;
  rcc_pipe_op_t dec_cand;
  rcc_pipe_op_t scrub_cand;
  rcc_pipe_op_t late_cand;
  logic late_ok;
  logic gct_ok;
  logic fill_ok;
  logic dec_ok;
  logic scrub_ok;
  row_t part_row;

  function automatic logic may_alloc(input pipe_kind_e kind);
    return kind inside {PK_INC, PK_DEC};
  endfunction

  function automatic logic may_write(input pipe_kind_e kind);
    return !(kind inside {PK_SCRUB, PK_LATE});
  endfunction

  function automatic logic may_event(input pipe_kind_e kind);
    return kind != PK_SCRUB;
  endfunction

  always_comb begin
    inflight_alloc = 2'(s1_valid_i && may_alloc(s1_kind_i)) +
        2'(s2_valid_i && may_alloc(s2_kind_i));
    inflight_write = 2'(s1_valid_i && may_write(s1_kind_i)) +
        2'(s2_valid_i && may_write(s2_kind_i));
    inflight_event = 2'(s1_valid_i && may_event(s1_kind_i)) +
        2'(s2_valid_i && may_event(s2_kind_i));
  end

  // Room for one more op of each class behind the ops in S1 and S2
  logic alloc_room;
  logic write_room;
  logic event_room;

  assign alloc_room = 32'(miss_free_i) > 32'(inflight_alloc);
  assign write_room = 32'(slot_free_i) > 32'(inflight_write) + 32'(repair_wait_i);
  assign event_room = RCC_EVT_DEPTH - 32'(evt_used_i) > 32'(inflight_event);

  function automatic logic credits_ok(input pipe_kind_e kind, input logic alloc_ok,
                                      input logic write_ok, input logic event_ok);
    return (!may_alloc(kind) || alloc_ok) && (!may_write(kind) || write_ok) &&
        (!may_event(kind) || event_ok);
  endfunction

  // Ops to one line stay two cycles apart
  function automatic logic stall(input pipe_kind_e kind, input rcc_line_t line,
                                 input logic s1_valid, input pipe_kind_e s1_kind,
                                 input rcc_line_t s1_line);
    return s1_valid && (s1_kind != PK_SCRUB) && (kind != PK_SCRUB) && (line == s1_line);
  endfunction

  // Candidates
  always_comb begin
    part_row = (op_i.row & ~row_t'(PART_FIELD)) | row_t'(32'(part_q) << BYTE_W);
    gct_last_part = (op_i.op != RCC_INIT) || (32'(part_q) == GROUP_LINES - 1);

    gct_cand = '0;
    gct_cand.kind = (op_i.op == RCC_INIT) ? PK_INIT : PK_INC;
    gct_cand.bank = op_i.bank;
    gct_cand.row = op_i.row;
    gct_cand.line = line_of(op_i.bank, (op_i.op == RCC_INIT) ? part_row : op_i.row);
    gct_cand.set = set_of(op_i.bank, op_i.row);
    gct_cand.tag = tag_of(op_i.bank, op_i.row);
    gct_cand.value = op_i.init_value;
    gct_cand.ebit = op_i.epoch_bit;
    gct_cand.last_part = gct_last_part;

    fill_cand = '0;
    fill_cand.kind = PK_FILL;
    fill_cand.bank = fill_bank_i;
    fill_cand.row = fill_row_i;
    fill_cand.line = line_of(fill_bank_i, fill_row_i);
    fill_cand.set = set_of(fill_bank_i, fill_row_i);
    fill_cand.tag = tag_of(fill_bank_i, fill_row_i);
    fill_cand.ebit = fill_ebit_i;
    fill_cand.midx = fill_idx_i;

    dec_cand = '0;
    dec_cand.kind = PK_DEC;
    dec_cand.bank = dec_i.bank[RBANK_W-1:0];
    dec_cand.row = dec_i.row;
    dec_cand.line = line_of(dec_i.bank[RBANK_W-1:0], dec_i.row);
    dec_cand.set = set_of(dec_i.bank[RBANK_W-1:0], dec_i.row);
    dec_cand.tag = tag_of(dec_i.bank[RBANK_W-1:0], dec_i.row);
    dec_cand.value = dec_i.amount;
    dec_cand.epoch = dec_i.epoch;
    dec_cand.ebit = dec_i.epoch[0];
    dec_cand.ack = job_mask_t'(1) << dec_i.id;

    late_cand = '0;
    late_cand.kind = PK_LATE;
    late_cand.bank = late_bank_i;
    late_cand.row = late_row_i;
    late_cand.line = line_of(late_bank_i, late_row_i);
    late_cand.set = set_of(late_bank_i, late_row_i);
    late_cand.tag = tag_of(late_bank_i, late_row_i);
    late_cand.value = late_incs_i;
    late_cand.ebit = late_ebit_i;

    scrub_cand = '0;
    scrub_cand.kind = PK_SCRUB;
    scrub_cand.set = scrub_set_i;
    scrub_cand.ebit = ebit_i;
  end

  assign gct_ok = !hold_i && op_valid_i && !late_valid_i && !stall(
      gct_cand.kind, gct_cand.line, s1_valid_i, s1_kind_i, s1_line_i
  ) && credits_ok(
      gct_cand.kind, alloc_room, write_room, event_room
  );
  assign fill_ok = !hold_i && fill_valid_i && !stall(
      fill_cand.kind, fill_cand.line, s1_valid_i, s1_kind_i, s1_line_i
  ) && credits_ok(
      PK_FILL, alloc_room, write_room, event_room
  );
  assign dec_ok = !hold_i && dec_valid_i && !stall(
      dec_cand.kind, dec_cand.line, s1_valid_i, s1_kind_i, s1_line_i
  ) && credits_ok(
      PK_DEC, alloc_room, write_room, event_room
  );
  assign scrub_ok = !hold_i && scrub_valid_i;
  assign late_ok = !hold_i && late_valid_i && !stall(
      late_cand.kind, late_cand.line, s1_valid_i, s1_kind_i, s1_line_i
  ) && credits_ok(
      PK_LATE, alloc_room, write_room, event_room
  );

  // The GCT and the other sources take turns when both are ready. The other
  // sources are decided without the GCT op, whose line compare settles last,
  // and the GCT op is muxed in at the end. The scrub step also takes turns
  // with late reports, fills and decrements, so that a scrub pass ends within
  // 4 x RCC_SETS cycles of its boundary whatever else waits. The epoch
  // tracker's hold on REFs in fail-safe mode rests on that bound.
  logic other_valid;
  logic scrub_wins;
  logic gct_wins;
  rcc_pipe_op_t other_op;

  always_comb begin
    other_valid = late_ok || fill_ok || dec_ok || scrub_ok;
    scrub_wins = scrub_ok && (scrub_first_q || !(late_ok || fill_ok || dec_ok));
    other_op = scrub_cand;
    if (!scrub_wins) begin
      if (dec_ok) other_op = dec_cand;
      if (fill_ok) other_op = fill_cand;
      if (late_ok) other_op = late_cand;
    end
    gct_wins = gct_ok && (gct_first_q || !other_valid);
    take_gct = gct_wins;
    take_scrub = !gct_wins && scrub_wins;
    take_late = !gct_wins && !scrub_wins && late_ok;
    take_fill = !gct_wins && !scrub_wins && !late_ok && fill_ok;
    take_dec = !gct_wins && !scrub_wins && !late_ok && !fill_ok && dec_ok;
    issue = gct_wins || other_valid;
    issue_op = gct_wins ? gct_cand : other_op;
  end

  assign take_gct_o = take_gct;
  assign take_fill_o = take_fill;
  assign take_dec_o = take_dec;
  assign take_scrub_o = take_scrub;
  assign take_late_o = take_late;
  assign gct_last_part_o = gct_last_part;
  assign issue_o = issue;
  assign issue_op_o = issue_op;
  assign inflight_write_o = inflight_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gct_first_q <= 1'b1;
      scrub_first_q <= 1'b0;
      part_q <= '0;
    end else begin
      if (take_scrub) begin
        scrub_first_q <= 1'b0;
      end else if (take_late || take_fill || take_dec) begin
        scrub_first_q <= 1'b1;
      end
      if (take_gct) begin
        gct_first_q <= 1'b0;
      end else if (take_late || take_fill || take_dec || take_scrub) begin
        gct_first_q <= 1'b1;
      end
      if (take_gct && op_i.op == RCC_INIT) begin
        part_q <= gct_last_part ? '0 : part_q + 1'b1;
      end
    end
  end

  `RHM_ASSERT_ONEHOT0(OneTake, {take_gct, take_late, take_fill, take_dec, take_scrub})
  `RHM_ASSERT_IMPLY(NoTakeHeld, hold_i, !issue)

endmodule
