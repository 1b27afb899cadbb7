// Request remap of the quarantine
//
// Every request reads both halves' Bloom filters and the pointer cache in the
// cycle it is accepted. In the next cycle (S1) it is compared with the held
// and parked rows: a negative request leaves at once, a hit goes on through S2
// (slot to location) and S3 (output register), and anything else parks. Only
// S1 parks new requests, so one row's requests meet the compare in arrival
// order. A skid register takes the request that req_ready_i refuses, and
// req_ready_o depends on no input but open_i.
`include "rhm_assert.svh"

module rhm_remap
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  static_cfg_t cfg_i,
    input  quar_cfg_t   quar_cfg_i,
    input  ram_inject_t ram_inject_i,
    // Host requests
    input  logic        req_valid_i,
    output logic        req_ready_o,
    input  req_t        req_i,
    output logic        req_valid_o,
    input  logic        req_ready_i,
    output req_out_t    req_o,
    // FPT walks, client CLIENT_WALK of rhm_meta
    output logic        walk_req_valid_o,
    input  logic        walk_req_ready_i,
    output meta_creq_t  walk_req_o,
    input  logic        walk_rsp_valid_i,
    output logic        walk_rsp_ready_o,
    input  meta_crsp_t  walk_rsp_i,
    // Control from rhm_quar
    input  logic        open_i,
    input  logic        hold_valid_i,
    input  row_addr_t   hold_row_i,
    output logic        hold_empty_o,
    input  logic        install_valid_i,
    output logic        install_ready_o,
    input  install_t    install_i,
    input  logic        clear_valid_i,
    output logic        clear_ready_o,
    input  logic        clear_half_i,
    output logic        clear_done_o,
    output logic        repair_valid_o,
    input  logic        repair_ready_i,
    output ptr_repair_t repair_o,
    output loss_vec_t   loss_o,
    output err_vec_t    err_o,
    output stat_vec_t   stat_o,

    // Halves with an RPT line that the warm start lost
    input logic [1:0] rpt_lost_i
);

  localparam int unsigned ROWID_W = $bits(row_addr_t);
  localparam int unsigned PC_INDEX_W = (ROWID_W > 13) ? 12 : ROWID_W - 1;
  localparam int unsigned PC_TAG_W = ROWID_W - PC_INDEX_W;
  localparam int unsigned PC_DEPTH = 1 << PC_INDEX_W;
  localparam int unsigned PARK_ENTRIES = 8;
  localparam int unsigned PARK_DEPTH = 4;
  localparam int unsigned BOUND_W = ROW_W + 1;

  typedef logic [PC_INDEX_W-1:0] pc_index_t;
  typedef logic [PC_TAG_W-1:0] pc_tag_t;
  typedef logic [BOUND_W-1:0] bound_t;

  typedef struct packed {
    logic valid;
    logic negative;
    pc_tag_t tag;
    slot_t slot;
  } pc_entry_t;

  `RHM_ASSERT_INIT(TagFitsIndex, PC_TAG_W <= PC_INDEX_W)

  function automatic pc_index_t pc_index(input row_addr_t row);
    return pc_index_t'(row) ^ pc_index_t'(ROWID_W'(row) >> PC_INDEX_W);
  endfunction

  function automatic pc_tag_t pc_tag(input row_addr_t row);
    return pc_tag_t'(ROWID_W'(row) >> PC_INDEX_W);
  endfunction

  function automatic logic upper_half(input slot_t slot);
    return 32'(slot) >= SLOTS_PER_HALF;
  endfunction

  // Registered configuration and open. The bases are static while requests
  // flow, and the copies keep their adds off the paths from the ports.
  logic   open_q;
  row_t   quar_base_q;
  row_t   table_base_q;
  bound_t quar_end_q;
  bound_t table_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q       <= 1'b0;
      quar_base_q  <= '0;
      table_base_q <= '0;
      quar_end_q   <= '0;
      table_end_q  <= '0;
    end else begin
      open_q       <= open_i;
      quar_base_q  <= cfg_i.quar_base;
      table_base_q <= cfg_i.table_base;
      quar_end_q   <= bound_t'(quar_base_q) + bound_t'(SLOT_ROWS);
      table_end_q  <= bound_t'(table_base_q) + bound_t'(TABLE_ROWS);
    end
  end

  // A half with an RPT line that the warm start could not read can hold rows
  // without their filter bits, so its filter reads positive for every row
  // until the next reset. The flags are set before open_i rises and come from
  // a register, so they add nothing behind the filter RAMs.
  logic [1:0] rpt_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_lost_q <= '0;
    end else begin
      rpt_lost_q <= rpt_lost_i;
    end
  end

  // Pipeline registers
  logic s1_valid_q;
  req_t s1_req_q;
  logic s1_reserved_q;
  logic s1_pc_forward_q;
  pc_entry_t s1_pc_word_q;
  logic s1_fresh_q;
  logic [1:0] s1_bloom_q;
  logic s2_valid_q;
  req_t s2_req_q;
  logic s2_negative_q;
  slot_t s2_slot_q;
  row_addr_t s2_row;
  row_addr_t s2_dest;
  logic s3_valid_q;
  logic s3_free_q;
  req_out_t s3_req_q;
  row_addr_t s3_home_q;
  logic skid_valid_q;
  req_out_t skid_req_q;
  row_addr_t skid_home_q;

  // Install register and held rows
  logic inst_valid_q;
  install_t inst_q;
  logic hold_q;
  row_addr_t hold_row_q;
  logic inst_hold_q;
  row_addr_t inst_hold_row_q;
  logic hold_empty_q;

  // Clear control
  logic clear_pend_q;
  logic clear_half_q;
  logic clear_start;

  // Input stage: reserved region, RAM reads
  logic accept;
  logic in_reserved;
  bound_t in_row;

  row_addr_t in_row_id;

  assign in_row_id = '{rank: req_i.rank, bg: req_i.bg, ba: req_i.ba, row: req_i.row};
  assign accept = req_valid_i && req_ready_o;
  assign in_row = bound_t'(req_i.row);
  assign in_reserved = ((in_row >= bound_t'(quar_base_q)) && (in_row < quar_end_q)) ||
      ((in_row >= bound_t'(table_base_q)) && (in_row < table_end_q));

  // Filters
  logic [1:0] bloom_positive;
  logic [1:0] clearing;
  logic init_busy;
  logic [11:0] init_addr;
  logic inst_set_read;
  logic inst_exec;
  logic inst_half;
  logic inst_sets_bit;

  rhm_ram_pkg::ram_err_inject_t bloom_inject;

  assign bloom_inject = '{
          multi: ram_inject_i.multi[RAMI_BLOOM],
          single: ram_inject_i.single[RAMI_BLOOM],
          bit_pos: ram_inject_i.bit_pos
      };

  rhm_remap_filter u_filter (
      .clk_i,
      .rst_ni,
      .key_seed_i   (quar_cfg_i.key_seed),
      .freeze_i     ((install_valid_i && install_ready_o) || open_i),
      .err_inject_i (bloom_inject),
      .read_i       (accept),
      .read_row_i   (in_row_id),
      .positive_o   (bloom_positive),
      .set_read_i   (inst_set_read),
      .set_i        (inst_exec && inst_sets_bit),
      .set_half_i   (inst_half),
      .set_row_i    (inst_q.row),
      .clear_start_i(clear_start),
      .clear_half_i (clear_half_q),
      .clearing_o   (clearing),
      .clear_done_o,
      .init_busy_o  (init_busy),
      .init_addr_o  (init_addr)
  );

  // Park entries and walks
  row_addr_t s1_row;
  logic s1_parked;
  logic s1_full;
  logic park_push;
  logic park_push_ok;
  logic park_room;
  logic front_push;
  req_t front_req;
  logic front_ok;
  logic rel_valid;
  req_out_t rel_req;
  row_addr_t rel_home;
  logic rel_take;
  logic fill;
  row_addr_t fill_row;
  logic fill_negative;
  slot_t fill_slot;
  logic fatal;
  logic walk_issued;
  row_addr_t inst_dest;

  rhm_remap_park #(
      .ENTRIES(PARK_ENTRIES),
      .DEPTH  (PARK_DEPTH)
  ) u_park (
      .clk_i,
      .rst_ni,
      .quar_base_i    (quar_base_q),
      .table_base_i   (table_base_q),
      .cmp_valid_i    (s1_valid_q),
      .cmp_row_i      (s1_row),
      .load_i         (accept),
      .load_row_i     (in_row_id),
      .cmp_hit_o      (s1_parked),
      .push_i         (park_push),
      .push_req_i     (s1_req_q),
      .push_ok_o      (park_push_ok),
      .cmp_full_o     (s1_full),
      .room_o         (park_room),
      .front_i        (front_push),
      .front_req_i    (front_req),
      .front_ok_o     (front_ok),
      .hold_i         (hold_q),
      .hold_row_i     (hold_row_q),
      .inst_hold_i    (inst_hold_q),
      .inst_hold_row_i(inst_hold_row_q),
      .hold_next_row_i(hold_row_i),
      .inst_next_row_i(inst_q.row),
      .inst_i         (inst_exec && (inst_q.kind != INSTALL_FILTER)),
      .inst_row_i     (inst_q.row),
      .inst_dest_i    (inst_dest),
      .rel_valid_o    (rel_valid),
      .rel_req_o      (rel_req),
      .rel_home_o     (rel_home),
      .rel_take_i     (rel_take),
      .fill_o         (fill),
      .fill_row_o     (fill_row),
      .fill_negative_o(fill_negative),
      .fill_slot_o    (fill_slot),
      .walk_req_valid_o,
      .walk_req_ready_i,
      .walk_req_o,
      .walk_rsp_valid_i,
      .walk_rsp_ready_o,
      .walk_rsp_i,
      .repair_valid_o,
      .repair_ready_i,
      .repair_o,
      .fatal_o        (fatal),
      .walk_o         (walk_issued)
  );

  // Pointer cache: start-up clear, then fills, then installs
  logic pc_write;
  pc_index_t pc_write_index;
  pc_entry_t pc_write_word;
  pc_index_t pc_read_index;
  pc_entry_t pc_read_word;
  logic pc_read_error;
  logic pc_read_corrected;

  always_comb begin
    pc_write = 1'b1;
    pc_write_index = pc_index(inst_q.row);
    pc_write_word = '{
        valid: 1'b1,
        negative: inst_q.kind == INSTALL_RETURN,
        tag: pc_tag(inst_q.row),
        slot: inst_q.slot
    };
    if (init_busy) begin
      pc_write_index = init_addr[PC_INDEX_W-1:0];
      pc_write_word  = '0;
    end else if (fill) begin
      pc_write_index = pc_index(fill_row);
      pc_write_word = '{
          valid: 1'b1,
          negative: fill_negative,
          tag: pc_tag(fill_row),
          slot: fill_slot
      };
    end else if (!(inst_exec && (inst_q.kind != INSTALL_FILTER))) begin
      pc_write = 1'b0;
    end
  end

  assign pc_read_index = pc_index(in_row_id);

  // A read of the entry being written takes the written word. The read index
  // is compared with each write source before the late fill picks one.
  logic pc_forward;

  always_comb begin
    if (init_busy) begin
      pc_forward = init_addr[PC_INDEX_W-1:0] == pc_read_index;
    end else if (fill) begin
      pc_forward = pc_index(fill_row) == pc_read_index;
    end else begin
      pc_forward = inst_exec && (inst_q.kind != INSTALL_FILTER) &&
          (pc_index(inst_q.row) == pc_read_index);
    end
  end

  rhm_ram_pkg::ram_err_inject_t pcache_inject;

  assign pcache_inject = '{
          multi: ram_inject_i.multi[RAMI_PCACHE],
          single: ram_inject_i.single[RAMI_PCACHE],
          bit_pos: ram_inject_i.bit_pos
      };

  rhm_ram_1r1w #(
      .WIDTH($bits(pc_entry_t)),
      .DEPTH(PC_DEPTH)
  ) u_pcache (
      .clk_i,
      .rst_ni,
      .re_i        (accept),
      .raddr_i     (pc_read_index),
      .rdata_o     (pc_read_word),
      .rcorr_o     (pc_read_corrected),
      .rerr_o      (pc_read_error),
      .we_i        (pc_write),
      .waddr_i     (pc_write_index),
      .wdata_i     (pc_write_word),
      .err_inject_i(pcache_inject)
  );

  logic unused_pc_corrected;
  assign unused_pc_corrected = pc_read_corrected;

  // Install: reads the filter words of its row in a cycle in which no request
  // is accepted, then writes them and the cache entry once no fill takes the
  // cache write port
  logic inst_read_q;
  logic inst_word_q;
  logic inst_read_want;

  assign inst_half = upper_half(inst_q.slot);
  assign inst_sets_bit = inst_q.kind != INSTALL_RETURN;
  assign inst_read_want = inst_valid_q && inst_sets_bit && !inst_read_q && !clearing[inst_half];
  assign inst_set_read = inst_read_want;
  assign inst_exec = inst_valid_q && !fill && (!inst_sets_bit || inst_word_q);
  assign inst_dest = (inst_q.kind == INSTALL_MOVE) ? slot_location(
      inst_q.slot, quar_base_q
  ) : inst_q.row;
  assign install_ready_o = !init_busy && !inst_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_valid_q <= 1'b0;
      inst_read_q  <= 1'b0;
      inst_word_q  <= 1'b0;
    end else if (install_valid_i && install_ready_o) begin
      inst_valid_q <= 1'b1;
      inst_read_q  <= 1'b0;
      inst_word_q  <= 1'b0;
    end else if (inst_exec) begin
      inst_valid_q <= 1'b0;
      inst_read_q  <= 1'b0;
      inst_word_q  <= 1'b0;
    end else begin
      inst_read_q <= inst_read_q || inst_set_read;
      inst_word_q <= inst_word_q || inst_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_valid_i && install_ready_o) begin
      inst_q <= install_i;
    end
  end

  // S1: filter and cache results, compare with held and parked rows
  logic s1_held;
  logic s1_held_q;
  logic [1:0] s1_bloom;
  logic s1_positive;
  pc_entry_t s1_pc_word;
  pc_tag_t s1_tag;
  logic s1_hit;
  logic s1_leave_want;
  logic s1_hit_want;
  logic s1_park_want;
  logic s1_leave;
  logic s1_to_s2;
  logic s1_advance;
  req_out_t s1_out;

  assign s1_row = '{rank: s1_req_q.rank, bg: s1_req_q.bg, ba: s1_req_q.ba, row: s1_req_q.row};
  assign s1_held = s1_held_q;
  // A request waiting in S1 keeps its filter result, because an install may
  // read the filter words meanwhile. Otherwise the install would wait for a
  // front end that can itself wait for the install's move.
  assign s1_bloom = s1_fresh_q ? (bloom_positive | rpt_lost_q) : s1_bloom_q;
  assign s1_positive = |s1_bloom;
  assign s1_pc_word = s1_pc_forward_q ? s1_pc_word_q : pc_read_word;
  assign s1_tag = pc_tag(s1_row);
  assign s1_hit = (s1_pc_forward_q || !pc_read_error) && s1_pc_word.valid &&
      (s1_pc_word.tag == s1_tag);

  assign s1_leave_want = s1_reserved_q || (!s1_positive && !s1_held && !s1_parked);
  assign s1_hit_want = !s1_reserved_q && s1_positive && s1_hit && !s1_held && !s1_parked;
  assign s1_park_want = !s1_reserved_q && (s1_held || s1_parked || (s1_positive && !s1_hit));

  always_comb begin
    s1_out = '{
        rank: s1_req_q.rank,
        bg: s1_req_q.bg,
        ba: s1_req_q.ba,
        row: s1_req_q.row,
        col: s1_req_q.col,
        tag: s1_req_q.tag,
        write: s1_req_q.write,
        error: s1_reserved_q
    };
  end

  // Output: skid register, then S3, then S1
  logic s3_advance;
  logic s3_free;
  logic s2_advance;
  logic s2_free;
  logic to_skid;
  row_addr_t out_home;
  logic s2_held;
  logic s3_held;
  logic s2_hold_eq_q;
  logic s3_hold_eq_q;
  logic s2_to_park;
  logic s3_to_park;

  // The valid is written so that only the filter result of a fresh S1
  // request comes after the filter RAMs, with one gate behind it. Everything
  // else it needs is ready early in the cycle.
  logic out_early;
  logic out_if_negative;

  assign out_early = skid_valid_q || s3_valid_q || (s1_valid_q && s1_reserved_q) ||
      (s1_valid_q && !s1_fresh_q && s1_bloom_q == '0 && !s1_held && !s1_parked);
  assign out_if_negative = s1_valid_q && s1_fresh_q && !s1_held && !s1_parked && (rpt_lost_q == '0);
  assign req_valid_o = out_early || (out_if_negative && bloom_positive == '0);
  assign req_o = skid_valid_q ? skid_req_q : (s3_valid_q ? s3_req_q : s1_out);
  assign out_home = skid_valid_q ? skid_home_q : (s3_valid_q ? s3_home_q : s1_row);
  assign to_skid = req_valid_o && !req_ready_i && !skid_valid_q;

  // Requests to the held row in S2, or in S3 behind a full skid register,
  // are not yet offered on req_o, so they go back to the head of the row's
  // park queue, S2 first because it is the younger. Only the skid register
  // and an offered S3 then keep hold_empty_o low.
  assign s2_held = hold_q && s2_valid_q && s2_hold_eq_q;
  assign s3_held = hold_q && s3_valid_q && skid_valid_q && s3_hold_eq_q;
  assign front_push = (s2_held || s3_held) && front_ok;
  assign s2_to_park = front_push && s2_held;
  assign s3_to_park = front_push && !s2_held;

  always_comb begin
    front_req = s2_req_q;
    if (!s2_held) begin
      front_req = '{
          rank: s3_home_q.rank,
          bg: s3_home_q.bg,
          ba: s3_home_q.ba,
          row: s3_home_q.row,
          col: s3_req_q.col,
          tag: s3_req_q.tag,
          write: s3_req_q.write
      };
    end
  end

  // S3's load enable is registered from the next state, because its fanout
  // over S3's fields missed the clock when it was taken from the valid bits
  logic s3_valid_d;
  logic skid_valid_d;

  assign s3_advance = s3_valid_q && !skid_valid_q;
  assign s3_free = s3_free_q;
  assign s2_advance = s2_valid_q && !s2_to_park && (!s3_valid_q || s3_advance);
  assign s2_free = !s2_valid_q || s2_advance || s2_to_park;
  assign s1_leave = s1_valid_q && s1_leave_want && !skid_valid_q && !s3_valid_q;
  assign s1_to_s2 = s1_valid_q && s1_hit_want && s2_free;
  assign park_push = s1_valid_q && s1_park_want && park_push_ok && !front_push;
  assign s1_advance = s1_leave || s1_to_s2 || park_push;
  // S3 always moves on while the skid register is empty, so a release can
  // follow the previous one in the next cycle
  assign rel_take = rel_valid && !s2_valid_q && !skid_valid_q;

  assign s3_valid_d = s2_advance || rel_take || (s3_valid_q && !s3_advance && !s3_to_park);
  assign skid_valid_d = to_skid || (skid_valid_q && !req_ready_i);

  // Ready from registers and open_i
  logic pipe_blocked;

  assign pipe_blocked = skid_valid_q || s2_valid_q || (s1_valid_q && s3_valid_q) || rel_valid ||
      (s1_valid_q && s1_full);
  assign req_ready_o = open_i && open_q && !init_busy && !clear_pend_q && !pipe_blocked &&
      park_room && !inst_read_want;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_fresh_q   <= 1'b0;
      s1_bloom_q   <= '0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      s3_free_q    <= 1'b1;
      skid_valid_q <= 1'b0;
    end else begin
      s1_valid_q   <= accept || (s1_valid_q && !s1_advance);
      s1_fresh_q   <= accept;
      s1_bloom_q   <= s1_bloom;
      s2_valid_q   <= s1_to_s2 || (s2_valid_q && !s2_advance && !s2_to_park);
      s3_valid_q   <= s3_valid_d;
      s3_free_q    <= !s3_valid_d || !skid_valid_d;
      skid_valid_q <= skid_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      s1_req_q        <= req_i;
      s1_reserved_q   <= in_reserved;
      s1_pc_forward_q <= pc_forward;
      s1_pc_word_q    <= pc_write_word;
    end
    if (s1_to_s2) begin
      s2_req_q      <= s1_req_q;
      s2_negative_q <= s1_pc_word.negative;
      s2_slot_q     <= s1_pc_word.slot;
    end
    // S3 loads whenever it frees, so that the late release choice only
    // steers its valid bit
    if (s3_free && s2_valid_q) begin
      s3_req_q <= '{
          rank: s2_dest.rank,
          bg: s2_dest.bg,
          ba: s2_dest.ba,
          row: s2_dest.row,
          col: s2_req_q.col,
          tag: s2_req_q.tag,
          write: s2_req_q.write,
          error: 1'b0
      };
      s3_home_q <= s2_row;
    end else if (s3_free) begin
      s3_req_q  <= rel_req;
      s3_home_q <= rel_home;
    end
    if (to_skid) begin
      skid_req_q  <= req_o;
      skid_home_q <= out_home;
    end
  end

  // S2: slot to location
  assign s2_row  = '{rank: s2_req_q.rank, bg: s2_req_q.bg, ba: s2_req_q.ba, row: s2_req_q.row};
  assign s2_dest = s2_negative_q ? s2_row : slot_location(s2_slot_q, quar_base_q);

  // Held compares of S1's, S2's and S3's rows in the next cycle, from the
  // hold and install registers of the next cycle, so that neither the request
  // valid nor the head push waits for them. As with the park compare, the
  // late moves only steer which compare is kept. The hold row of the next
  // cycle is taken as hold_row_i, because it counts only when hold_valid_i is
  // high.
  logic [1:0] next_held;

  always_comb begin
    for (int unsigned load = 0; load < 2; load++) begin
      row_addr_t row;
      row = (load != 0) ? in_row_id : s1_row;
      next_held[load] = (hold_valid_i && (row == hold_row_i)) ||
          (inst_valid_q && (inst_q.kind != INSTALL_FILTER) && (row == inst_q.row));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_held_q    <= 1'b0;
      s2_hold_eq_q <= 1'b0;
      s3_hold_eq_q <= 1'b0;
    end else begin
      s1_held_q    <= next_held[accept];
      s2_hold_eq_q <= s1_to_s2 ? (s1_row == hold_row_i) : (s2_row == hold_row_i);
      if (s3_free && s2_valid_q) begin
        s3_hold_eq_q <= s2_row == hold_row_i;
      end else if (s3_free) begin
        s3_hold_eq_q <= rel_home == hold_row_i;
      end else begin
        s3_hold_eq_q <= s3_home_q == hold_row_i;
      end
    end
  end

  // Hold of a moved row, kept until the cycle after the install's writes
  logic out_hold_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q          <= 1'b0;
      hold_row_q      <= '0;
      inst_hold_q     <= 1'b0;
      inst_hold_row_q <= '0;
      hold_empty_q    <= 1'b0;
    end else begin
      hold_q <= hold_valid_i;
      if (hold_valid_i) begin
        hold_row_q <= hold_row_i;
      end
      inst_hold_q     <= inst_valid_q && (inst_q.kind != INSTALL_FILTER);
      inst_hold_row_q <= inst_q.row;
      hold_empty_q    <= hold_valid_i && hold_q && !out_hold_match;
    end
  end

  // S3 and the skid register keep the row id besides the translated row
  assign out_hold_match = (s2_valid_q && (s2_row == hold_row_q)) ||
      (s3_valid_q && (s3_home_q == hold_row_q)) ||
      (skid_valid_q && (skid_home_q == hold_row_q));

  assign hold_empty_o = hold_empty_q;

  // Clear: wait for an empty pipeline, then start
  assign clear_start = clear_pend_q && !s1_valid_q && !s2_valid_q && !s3_valid_q && !skid_valid_q &&
      !inst_valid_q;
  assign clear_ready_o = clear_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_pend_q <= 1'b0;
      clear_half_q <= 1'b0;
    end else if (clear_start) begin
      clear_pend_q <= 1'b0;
    end else if (clear_valid_i && !clear_pend_q && !init_busy && (clearing == 2'b00)) begin
      clear_pend_q <= 1'b1;
      clear_half_q <= clear_half_i;
    end
  end

  // Event pulses
  stat_vec_t stat_d, stat_q;

  always_comb begin
    stat_d = '0;
    if (s1_advance && !s1_reserved_q) begin
      stat_d[STAT_BLOOM_NEG]   = !s1_positive;
      stat_d[STAT_BLOOM_POS]   = s1_positive;
      stat_d[STAT_PCACHE_HIT]  = s1_positive && s1_hit;
      stat_d[STAT_PCACHE_MISS] = s1_positive && !s1_hit;
    end
    stat_d[STAT_WALK] = walk_issued;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q <= stat_d;
    end
  end

  always_comb begin
    loss_o = '0;
    err_o = '0;
    loss_o[LOSS_PTR] = fatal;
    err_o[ERR_PTR_FATAL] = fatal;
  end

  assign stat_o = stat_q;

  logic unused_inputs;

  assign unused_inputs = ^{cfg_i, quar_cfg_i, ram_inject_i, init_addr};

  // Checks
  `RHM_ASSERT_HANDSHAKE(ReqOut, req_valid_o, req_ready_i, req_o)
  `RHM_ASSERT_HANDSHAKE(Install, install_valid_i, install_ready_o, install_i)
  `RHM_ASSERT_HANDSHAKE(Clear, clear_valid_i, clear_ready_o, clear_half_i)
  `RHM_ASSERT_IMPLY(AcceptIntoFreeS1, accept, !s1_valid_q || s1_advance)
  `RHM_ASSERT_IMPLY(S1WaitsOnOwnRow, s1_valid_q && s1_park_want && !park_push_ok, s1_parked)
  `RHM_ASSERT(S3FreeCurrent, s3_free_q == (!s3_valid_q || s3_advance))
  `RHM_ASSERT_IMPLY(FrontNotOffered, s3_to_park, skid_valid_q && !s2_to_park)
  `RHM_ASSERT_IMPLY(HoldRowStable, hold_valid_i && hold_q, hold_row_i == hold_row_q)
  `RHM_ASSERT_IMPLY(NoAcceptClosed, accept, open_q)
  `RHM_ASSERT(ForwardCompare, pc_forward == (pc_write && (pc_write_index == pc_read_index)))
  `RHM_ASSERT_IMPLY(RptLostBeforeOpen, open_q, rpt_lost_i == rpt_lost_q)
  `RHM_ASSERT(RptLostNotCleared, (rpt_lost_q & clearing) == '0)
  `RHM_ASSERT_IMPLY(S2HeldEarly, hold_q && s2_valid_q, s2_hold_eq_q == (s2_row == hold_row_q))
  `RHM_ASSERT_IMPLY(S3HeldEarly, hold_q && s3_valid_q, s3_hold_eq_q == (s3_home_q == hold_row_q))
  `RHM_ASSERT_IMPLY(
      S1HeldEarly, s1_valid_q,
      s1_held == ((hold_q && (s1_row == hold_row_q)) || (inst_hold_q && (s1_row == inst_hold_row_q))))
  `RHM_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `RHM_ASSERT(ReqValidSplit,
              req_valid_o == (skid_valid_q || s3_valid_q || (s1_valid_q && s1_leave_want)))
  `RHM_ASSERT_KNOWN(ReqReadyKnown, req_ready_o)
  `RHM_ASSERT_IMPLY(ReqOutKnown, req_valid_o, !$isunknown(req_o))

endmodule
