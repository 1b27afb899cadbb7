// Cold and warm start of the pointer tables
//
// A cold start writes both tables empty through rhm_quar_cold. A warm start
// scans every RPT line twice through a pointer-access unit: the first scan makes both FPT copies of every row that
// RPT names agree with the entry read, the second makes both RPT copies agree
// with FPT, sends the filter bit of every kept entry to rhm_remap and counts
// the occupied slots of each half.
`include "rhm_assert.svh"

module rhm_quar_start
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_quar_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input static_cfg_t cfg_i,

    input  logic            enable_i,
    input  logic            warm_i,
    output logic            done_o,
    output logic            open_o,
    output slot_cnt_t [1:0] occupied_o,
    output logic      [1:0] lost_o,
    output logic      [1:0] rpt_lost_o,
    output logic            loss_o,
    output logic            repair_o,

    // Filter bits of the kept entries
    output logic     install_valid_o,
    input  logic     install_ready_i,
    output install_t install_o,

    // Metadata client CLIENT_INIT
    output logic       req_valid_o,
    input  logic       req_ready_i,
    output meta_creq_t req_o,
    input  logic       rsp_valid_i,
    input  meta_crsp_t rsp_i
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_COLD,
    ST_LINE,
    ST_LINE_WAIT,
    ST_ENTRY,
    ST_FPT_READ,
    ST_FPT_WAIT,
    ST_CHECK_READ,
    ST_CHECK_WAIT,
    ST_FPT_WRITE,
    ST_FPT_WRITE_WAIT,
    ST_TARGET,
    ST_RPT_WRITE,
    ST_RPT_WRITE_WAIT,
    ST_INSTALL,
    ST_NEXT,
    ST_DONE
  } state_e;

  state_e state_q, state_d;

  // The start runs once, when the block is first enabled after reset
  logic started_q;
  logic open_q;
  logic start;

  assign start = enable_i && !started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      open_q    <= 1'b0;
    end else begin
      if (start) begin
        started_q <= 1'b1;
      end
      if (done_o) begin
        open_q <= 1'b1;
      end
    end
  end

  assign open_o = open_q;

  // Pointer-access unit
  logic ptr_valid;
  logic ptr_ready;
  ptr_cmd_t ptr_cmd;
  logic ptr_done;
  logic ptr_lost;
  line_t ptr_line_a;
  line_t ptr_line_b;
  entry_t ptr_entry;
  logic ptr_req_valid;
  logic ptr_req_ready;
  meta_creq_t ptr_req;
  logic cold_q;

  rhm_quar_ptr u_ptr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .quar_base_i(cfg_i.quar_base),
      .cmd_valid_i(ptr_valid),
      .cmd_ready_o(ptr_ready),
      .cmd_i      (ptr_cmd),
      .done_o     (ptr_done),
      .lost_o     (ptr_lost),
      .line_a_o   (ptr_line_a),
      .line_b_o   (ptr_line_b),
      .entry_a_o  (ptr_entry),
      .repair_o   (repair_o),
      .req_valid_o(ptr_req_valid),
      .req_ready_i(ptr_req_ready),
      .req_o      (ptr_req),
      .rsp_valid_i(rsp_valid_i && !cold_q),
      .rsp_i      (rsp_i)
  );

  // Cold start writer
  logic cold_done;
  logic cold_loss;
  logic cold_req_valid;
  meta_creq_t cold_req;

  rhm_quar_cold u_cold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .table_base_i(cfg_i.table_base),
      .start_i     (state_q == ST_IDLE && start && !warm_i),
      .done_o      (cold_done),
      .loss_o      (cold_loss),
      .req_valid_o (cold_req_valid),
      .req_ready_i (req_ready_i && cold_q),
      .req_o       (cold_req),
      .rsp_valid_i (rsp_valid_i && cold_q),
      .rsp_i       (rsp_i)
  );

  // Port
  assign req_valid_o = cold_q ? cold_req_valid : ptr_req_valid;
  assign req_o = cold_q ? cold_req : ptr_req;
  assign ptr_req_ready = req_ready_i && !cold_q;

  // Warm scan position: round, RPT column, bank, entry and candidate
  logic round_q;
  rpt_col_t scan_col_q;
  bank_t scan_bank_q;
  entry_idx_t entry_q;
  logic cand_q;
  line_t scan_a_q;
  line_t scan_b_q;
  entry_t entry_a_q;
  entry_t entry_b_q;
  entry_t ea;
  entry_t eb;
  rpt_entry_t rpt_a;
  rpt_entry_t rpt_b;
  logic has_two;
  slot_t scan_slot;
  row_addr_t cand_row;
  row_addr_t cand_row_q;
  line_addr_t cand_fpt_a;
  line_addr_t cand_fpt_b;
  fpt_entry_t fpt_read_q;
  logic [1:0] match_q;
  logic unsure_q;
  logic cand_next;
  entry_t target;
  slot_cnt_t [1:0] occupied_q;
  logic [1:0] lost_q;
  logic [1:0] rpt_lost_q;
  logic lost_line_q;
  logic fault;
  logic scan_lost;
  logic last_line;
  logic check_ok;
  fpt_entry_t fpt_now;
  rpt_entry_t check_a;
  rpt_entry_t check_b;

  assign ea = entry_a_q;
  assign eb = entry_b_q;
  assign rpt_a = rpt_entry_t'(ea);
  assign rpt_b = rpt_entry_t'(eb);
  assign has_two = rpt_a.valid && rpt_b.valid && rpt_a.home != rpt_b.home;
  assign scan_slot = rpt_slot(scan_col_q, entry_q, scan_bank_q);
  assign cand_row = cand_row_q;
  assign fpt_now = fpt_entry_t'(ptr_entry);
  assign check_a = rpt_entry_t'(line_entry(ptr_line_a, fpt_read_q.slot[BANK_W+:PTR_PER_LINE_W]));
  assign check_b = rpt_entry_t'(line_entry(ptr_line_b, fpt_read_q.slot[BANK_W+:PTR_PER_LINE_W]));
  assign check_ok = !ptr_lost && ((check_a.valid && check_a.home == cand_row) ||
                                  (check_b.valid && check_b.home == cand_row));
  assign last_line = scan_col_q == rpt_col_t'(RPT_COLS - 1) &&
      scan_bank_q == bank_t'(NUM_BANKS - 1);

  always_comb begin
    if (match_q[0]) begin
      target = rpt_a.valid ? ea : eb;
    end else if (match_q[1]) begin
      target = eb;
    end else begin
      target = '0;
    end
  end

  // Commands of the scan
  always_comb begin
    ptr_valid = 1'b0;
    ptr_cmd   = '0;
    case (state_q)
      ST_LINE: begin
        ptr_valid = 1'b1;
        ptr_cmd.op = PTR_READ_BOTH;
        ptr_cmd.rpt = 1'b1;
        ptr_cmd.line_a = rpt_line(scan_slot, 1'b0, cfg_i.table_base);
        ptr_cmd.line_b = rpt_line(scan_slot, 1'b1, cfg_i.table_base);
      end
      ST_FPT_READ: begin
        ptr_valid = 1'b1;
        ptr_cmd.op = PTR_READ;
        ptr_cmd.line_a = cand_fpt_a;
        ptr_cmd.line_b = cand_fpt_b;
        ptr_cmd.entry = cand_row.row[PTR_PER_LINE_W-1:0];
      end
      ST_CHECK_READ: begin
        ptr_valid = 1'b1;
        ptr_cmd.op = PTR_READ_BOTH;
        ptr_cmd.rpt = 1'b1;
        ptr_cmd.line_a = rpt_line(fpt_read_q.slot, 1'b0, cfg_i.table_base);
        ptr_cmd.line_b = rpt_line(fpt_read_q.slot, 1'b1, cfg_i.table_base);
      end
      ST_FPT_WRITE: begin
        ptr_valid = 1'b1;
        ptr_cmd.op = PTR_WRITE;
        ptr_cmd.line_a = cand_fpt_a;
        ptr_cmd.line_b = cand_fpt_b;
        ptr_cmd.entry = cand_row.row[PTR_PER_LINE_W-1:0];
        ptr_cmd.value = entry_t'(fpt_read_q);
      end
      ST_RPT_WRITE: begin
        ptr_valid = 1'b1;
        ptr_cmd.op = PTR_WRITE;
        ptr_cmd.rpt = 1'b1;
        ptr_cmd.line_a = rpt_line(scan_slot, 1'b0, cfg_i.table_base);
        ptr_cmd.line_b = rpt_line(scan_slot, 1'b1, cfg_i.table_base);
        ptr_cmd.entry = entry_q;
        ptr_cmd.value = target;
      end
      default: begin
      end
    endcase
  end

  // Filter bits: in the first scan the row of a failed check, at the slot
  // that its FPT entry names; in the second the kept rows of the entry, the
  // first candidate before the second
  row_addr_t first_home;
  row_addr_t install_row;

  assign first_home = rpt_a.valid ? rpt_a.home : rpt_b.home;
  assign install_row = match_q[0] ? first_home : rpt_b.home;
  assign install_valid_o = state_q == ST_INSTALL;
  assign install_o = round_q ?
      '{kind: INSTALL_FILTER, row: install_row, slot: scan_slot} :
      '{kind: INSTALL_FILTER, row: cand_row, slot: fpt_read_q.slot};

  // Scan sequencer
  always_comb begin
    state_d = state_q;
    fault = 1'b0;
    scan_lost = 1'b0;
    case (state_q)
      ST_IDLE: begin
        if (start) begin
          state_d = warm_i ? ST_LINE : ST_COLD;
        end
      end
      ST_COLD: begin
        if (cold_done) begin
          state_d = ST_DONE;
        end
      end
      ST_LINE: begin
        if (ptr_ready) begin
          state_d = ST_LINE_WAIT;
        end
      end
      ST_LINE_WAIT: begin
        if (ptr_done) begin
          scan_lost = ptr_lost;
          state_d   = ptr_lost ? ST_NEXT : ST_ENTRY;
        end
      end
      ST_ENTRY: begin
        if (rpt_a.valid || rpt_b.valid) begin
          state_d = ST_FPT_READ;
        end else begin
          state_d = ST_NEXT;
        end
      end
      ST_FPT_READ: begin
        if (ptr_ready) begin
          state_d = ST_FPT_WAIT;
        end
      end
      // A lost FPT line leaves its row as it is, but the scan goes on to the
      // other candidate, and in the second scan the row keeps its filter bit
      ST_FPT_WAIT: begin
        if (ptr_done && ptr_lost) begin
          fault = 1'b1;
          if (has_two && !cand_q) begin
            state_d = ST_FPT_READ;
          end else begin
            state_d = round_q ? ST_TARGET : ST_NEXT;
          end
        end else if (ptr_done && !round_q) begin
          state_d = fpt_now.valid ? ST_CHECK_READ : ST_FPT_WRITE;
        end else if (ptr_done && has_two && !cand_q) begin
          state_d = ST_FPT_READ;
        end else if (ptr_done) begin
          state_d = ST_TARGET;
        end
      end
      ST_CHECK_READ: begin
        if (ptr_ready) begin
          state_d = ST_CHECK_WAIT;
        end
      end
      ST_CHECK_WAIT: begin
        if (ptr_done && check_ok) begin
          state_d = ST_FPT_WRITE;
        end else if (ptr_done) begin
          fault   = 1'b1;
          state_d = ST_INSTALL;
        end
      end
      ST_FPT_WRITE: begin
        if (ptr_ready) begin
          state_d = ST_FPT_WRITE_WAIT;
        end
      end
      ST_FPT_WRITE_WAIT: begin
        if (ptr_done && has_two && !cand_q) begin
          state_d = ST_FPT_READ;
        end else if (ptr_done) begin
          state_d = ST_NEXT;
        end
      end
      // An entry with a row of unknown place, or with two rows whose FPT names
      // the slot, is left as it is and keeps the filter bits of those rows
      ST_TARGET: begin
        if (unsure_q || match_q == 2'b11) begin
          fault   = !unsure_q;
          state_d = ST_INSTALL;
        end else if (target != ea || target != eb) begin
          state_d = ST_RPT_WRITE;
        end else begin
          state_d = (target != '0) ? ST_INSTALL : ST_NEXT;
        end
      end
      ST_RPT_WRITE: begin
        if (ptr_ready) begin
          state_d = ST_RPT_WRITE_WAIT;
        end
      end
      ST_RPT_WRITE_WAIT: begin
        if (ptr_done) begin
          state_d = (target != '0) ? ST_INSTALL : ST_NEXT;
        end
      end
      ST_INSTALL: begin
        if (install_ready_i && !round_q && has_two && !cand_q) begin
          state_d = ST_FPT_READ;
        end else if (install_ready_i && !(round_q && match_q == 2'b11)) begin
          state_d = ST_NEXT;
        end
      end
      ST_NEXT: begin
        if (entry_q != entry_idx_t'(PTR_PER_LINE - 1) && !lost_line_q) begin
          state_d = ST_ENTRY;
        end else if (!last_line) begin
          state_d = ST_LINE;
        end else if (!round_q) begin
          state_d = ST_LINE;
        end else begin
          state_d = ST_DONE;
        end
      end
      default: begin
        state_d = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_IDLE;
      cold_q      <= 1'b0;
      round_q     <= 1'b0;
      scan_col_q  <= '0;
      scan_bank_q <= '0;
      entry_q     <= '0;
      cand_q      <= 1'b0;
      fpt_read_q  <= '0;
      match_q     <= '0;
      unsure_q    <= 1'b0;
      occupied_q  <= '0;
      lost_q      <= '0;
      rpt_lost_q  <= '0;
      lost_line_q <= 1'b0;
      done_o      <= 1'b0;
      loss_o      <= 1'b0;
    end else begin
      state_q <= state_d;
      done_o  <= state_q == ST_DONE;
      loss_o  <= fault || scan_lost || cold_loss;
      if (state_q == ST_IDLE && start) begin
        cold_q      <= !warm_i;
        round_q     <= 1'b0;
        scan_col_q  <= '0;
        scan_bank_q <= '0;
        occupied_q  <= '0;
        lost_q      <= '0;
        rpt_lost_q  <= '0;
      end
      if (state_q == ST_DONE) begin
        cold_q <= 1'b0;
      end

      // Line read: a lost line loses its half
      if (state_q == ST_LINE_WAIT && ptr_done) begin
        entry_q     <= '0;
        cand_q      <= 1'b0;
        match_q     <= '0;
        unsure_q    <= 1'b0;
        lost_line_q <= ptr_lost;
        if (ptr_lost) begin
          lost_q[scan_col_q>=rpt_col_t'(COLS_PER_HALF)]     <= 1'b1;
          rpt_lost_q[scan_col_q>=rpt_col_t'(COLS_PER_HALF)] <= 1'b1;
        end
      end
      if (state_q == ST_FPT_WAIT && ptr_done) begin
        fpt_read_q <= fpt_now;
        if (round_q) begin
          match_q[cand_q] <= ptr_lost || (fpt_now.valid && fpt_now.slot == scan_slot);
        end
        if (round_q && ptr_lost) begin
          unsure_q <= 1'b1;
        end
      end
      if (cand_next) begin
        cand_q <= 1'b1;
      end
      if (cold_loss) begin
        lost_q <= '1;
      end
      if (fault) begin
        lost_q[slot_half(scan_slot)] <= 1'b1;
        if (state_q == ST_CHECK_WAIT) begin
          lost_q[slot_half(fpt_read_q.slot)] <= 1'b1;
        end
      end
      // A slot is counted once, at its last install
      if (state_q == ST_INSTALL && install_ready_i && round_q && match_q == 2'b11) begin
        match_q[0] <= 1'b0;
      end
      if (state_q == ST_INSTALL && install_ready_i && round_q && match_q != 2'b11) begin
        occupied_q[slot_half(scan_slot)] <= occupied_q[slot_half(scan_slot)] + 1'b1;
      end

      // Next entry, line or round
      if (state_q == ST_NEXT) begin
        cand_q   <= 1'b0;
        match_q  <= '0;
        unsure_q <= 1'b0;
        if (entry_q != entry_idx_t'(PTR_PER_LINE - 1) && !lost_line_q) begin
          entry_q <= entry_q + 1'b1;
        end else begin
          lost_line_q <= 1'b0;
          if (scan_bank_q != bank_t'(NUM_BANKS - 1)) begin
            scan_bank_q <= scan_bank_q + 1'b1;
          end else begin
            scan_bank_q <= '0;
            scan_col_q  <= (scan_col_q == rpt_col_t'(RPT_COLS - 1)) ? '0 : scan_col_q + 1'b1;
          end
          if (last_line) begin
            round_q <= 1'b1;
          end
        end
      end
    end
  end

  // Lines of the scan are data, not control. They load in every cycle of
  // ST_LINE_WAIT, the last of which has the lines read, so that the wide
  // enable does not wait for the done. The entries of entry_q are kept in
  // registers of their own, selected as entry_q steps, so that the
  // candidate's FPT line address starts from a flop.
  always_ff @(posedge clk_i) begin
    if (state_q == ST_LINE_WAIT) begin
      scan_a_q  <= ptr_line_a;
      scan_b_q  <= ptr_line_b;
      entry_a_q <= line_entry(ptr_line_a, '0);
      entry_b_q <= line_entry(ptr_line_b, '0);
    end else if (state_q == ST_NEXT) begin
      entry_a_q <= line_entry(scan_a_q, entry_q + 1'b1);
      entry_b_q <= line_entry(scan_b_q, entry_q + 1'b1);
    end
  end

  // Candidate row and its FPT lines. The first candidate is chosen in
  // ST_ENTRY, the second where cand_q is set, and neither changes until the
  // next choice. The FPT lines of both entries are registered in ST_ENTRY,
  // and the choice only selects between them, so that neither the adds nor
  // the pointer unit's command decode wait for the choice.
  logic cand_load;
  logic cand_pick_b;
  logic cand_pick_b_q;
  line_addr_t [1:0] home_fpt_a;
  line_addr_t [1:0] home_fpt_b;
  line_addr_t [1:0] home_fpt_a_q;
  line_addr_t [1:0] home_fpt_b_q;

  assign cand_next = has_two && !cand_q &&
      ((state_q == ST_FPT_WAIT && ptr_done && (round_q || ptr_lost)) ||
       (state_q == ST_FPT_WRITE_WAIT && ptr_done) ||
       (state_q == ST_INSTALL && install_ready_i && !round_q));

  always_comb begin
    cand_load   = 1'b0;
    cand_pick_b = !rpt_a.valid;
    if (state_q == ST_ENTRY) begin
      cand_load = 1'b1;
    end
    if (cand_next) begin
      cand_load   = 1'b1;
      cand_pick_b = 1'b1;
    end
  end

  for (genvar copy = 0; copy < 2; copy++) begin : gen_home_fpt
    row_addr_t home;

    assign home = copy ? rpt_b.home : rpt_a.home;
    assign home_fpt_a[copy] = fpt_line(
        bank_t'({home.rank, home.bg, home.ba}), home.row, 1'b0, cfg_i.table_base
    );
    assign home_fpt_b[copy] = fpt_line(
        bank_t'({home.rank, home.bg, home.ba}), home.row, 1'b1, cfg_i.table_base
    );
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_ENTRY) begin
      home_fpt_a_q <= home_fpt_a;
      home_fpt_b_q <= home_fpt_b;
    end
    if (cand_load) begin
      cand_row_q    <= cand_pick_b ? rpt_b.home : rpt_a.home;
      cand_pick_b_q <= cand_pick_b;
    end
  end

  assign cand_fpt_a = home_fpt_a_q[cand_pick_b_q];
  assign cand_fpt_b = home_fpt_b_q[cand_pick_b_q];

  assign occupied_o = occupied_q;
  assign lost_o = lost_q;
  assign rpt_lost_o = rpt_lost_q;

  logic unused_fields;
  assign unused_fields = ^{cfg_i, rpt_a, rpt_b, check_a, check_b};

  // States that work on the candidate row
  logic cand_used;

  assign cand_used = state_q inside {ST_FPT_READ, ST_FPT_WAIT, ST_CHECK_READ, ST_CHECK_WAIT,
                                     ST_FPT_WRITE, ST_FPT_WRITE_WAIT} ||
      (state_q == ST_INSTALL && !round_q);

  `RHM_ASSERT_HANDSHAKE(req_hs, req_valid_o, req_ready_i, req_o)
  `RHM_ASSERT_HANDSHAKE(install_hs, install_valid_o, install_ready_i, install_o)
  `RHM_ASSERT_KNOWN(req_valid_known, req_valid_o)
  `RHM_ASSERT_IMPLY(start_once, start, state_q == ST_IDLE)
  `RHM_ASSERT_IMPLY(entries_current, state_q inside {ST_ENTRY, ST_TARGET, ST_INSTALL},
                    ea == line_entry(scan_a_q, entry_q) && eb == line_entry(scan_b_q, entry_q))
  `RHM_ASSERT_IMPLY(cand_row_current, cand_used,
                    cand_row_q == ((cand_q || !rpt_a.valid) ? rpt_b.home : rpt_a.home))
  `RHM_ASSERT_IMPLY(install_kept_row, state_q == ST_INSTALL && round_q, match_q != '0)
  `RHM_ASSERT_IMPLY(unsure_kept_row, unsure_q, round_q && match_q != '0)
  `RHM_ASSERT(rpt_lost_half_lost, (rpt_lost_q & ~lost_q) == '0)

endmodule
