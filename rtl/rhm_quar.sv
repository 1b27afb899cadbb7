// Migration engine of the quarantine
//
// Jobs from rhm_mitq name a due location. We send each job to victim refresh
// as soon as we take it, then read what the location holds and, if a row may
// move, move it into the next slot of the current half. A move holds the row
// in rhm_remap, copies it through the copy buffer, writes the pointer tables
// in the order that keeps a warm start safe, installs the new translation and
// releases the row. Between jobs the sequencer rewrites
// pointer lines that rhm_remap found bad, clears drained halves and returns
// the rows of the half drained in this epoch, one move at a time.
`include "rhm_assert.svh"

module rhm_quar
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_quar_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input static_cfg_t cfg_i,
    input quar_cfg_t   quar_cfg_i,
    input epoch_info_t epoch_i,
    input ram_inject_t ram_inject_i,
    input logic        obs_valid_i,
    input obs_t        obs_i,

    // Jobs from rhm_mitq
    input  logic     job_valid_i,
    output logic     job_ready_o,
    output logic     job_take_o,
    input  mit_job_t job_i,

    // Victim refresh
    input  logic     mitq_vref_valid_i,
    output logic     mitq_vref_ready_o,
    input  mit_job_t mitq_vref_i,
    output logic     vref_valid_o,
    input  logic     vref_ready_i,
    output mit_job_t vref_o,

    // Metadata clients CLIENT_COPY and CLIENT_INIT
    output logic       copy_req_valid_o,
    input  logic       copy_req_ready_i,
    output meta_creq_t copy_req_o,
    input  logic       copy_rsp_valid_i,
    output logic       copy_rsp_ready_o,
    input  meta_crsp_t copy_rsp_i,
    output logic       init_req_valid_o,
    input  logic       init_req_ready_i,
    output meta_creq_t init_req_o,
    input  logic       init_rsp_valid_i,
    output logic       init_rsp_ready_o,
    input  meta_crsp_t init_rsp_i,

    // rhm_remap control
    output logic        open_o,
    output logic        hold_valid_o,
    output row_addr_t   hold_row_o,
    input  logic        hold_empty_i,
    output logic        install_valid_o,
    input  logic        install_ready_i,
    output install_t    install_o,
    output logic        clear_valid_o,
    input  logic        clear_ready_i,
    output logic        clear_half_o,
    input  logic        clear_done_i,
    input  logic        repair_valid_i,
    output logic        repair_ready_o,
    input  ptr_repair_t repair_i,

    // Halves with an RPT line that the warm start lost
    output logic [1:0] rpt_lost_o,

    // Reports
    output loss_vec_t loss_o,
    output err_vec_t  err_o,
    output stat_vec_t stat_o
);



  typedef enum logic [4:0] {
    Q_IDLE,
    Q_LOOKUP,
    Q_LOOKUP_WAIT,
    Q_HOLD,
    Q_COPY_READ,
    Q_COPY_WRITE,
    Q_RPT_NEW,
    Q_RPT_NEW_WAIT,
    Q_FPT,
    Q_FPT_WAIT,
    Q_INSTALL,
    Q_RELEASE,
    Q_RPT_OLD,
    Q_RPT_OLD_WAIT,
    Q_VICTIM,
    Q_REPAIR,
    Q_REPAIR_WAIT,
    Q_CLEAR,
    Q_DRAIN,
    Q_DRAIN_WAIT
  } seq_e;

  // Ports accept nothing in reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign copy_rsp_ready_o = alive_q;
  assign init_rsp_ready_o = alive_q;

  // Start, once after reset
  logic open_q;
  logic start_done;
  slot_cnt_t [1:0] start_occupied;
  logic [1:0] start_lost;
  logic start_loss;
  logic start_repair;
  logic start_install_valid;
  install_t start_install;

  assign open_o = open_q;

  rhm_quar_start u_start (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .enable_i       (alive_q && cfg_i.enable),
      .warm_i         (quar_cfg_i.warm),
      .done_o         (start_done),
      .open_o         (open_q),
      .occupied_o     (start_occupied),
      .lost_o         (start_lost),
      .rpt_lost_o     (rpt_lost_o),
      .loss_o         (start_loss),
      .repair_o       (start_repair),
      .install_valid_o(start_install_valid),
      .install_ready_i(install_ready_i && !open_q),
      .install_o      (start_install),
      .req_valid_o    (init_req_valid_o),
      .req_ready_i    (init_req_ready_i),
      .req_o          (init_req_o),
      .rsp_valid_i    (init_rsp_valid_i && alive_q),
      .rsp_i          (init_rsp_i)
  );

  seq_e state_q, state_d;

  // Job and repair registers
  logic job_valid_q;
  mit_job_t job_q;
  logic job_slot_q;
  slot_t job_slot_index_q;
  logic job_in;
  logic job_out;
  logic repair_valid_q;
  ptr_repair_t repair_q;
  logic repair_rpt_q;
  logic repair_out;

  assign job_out = state_q == Q_IDLE && open_q && job_valid_q;

  rhm_quar_intake u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alive_i         (alive_q),
      .quar_base_i     (cfg_i.quar_base),
      .table_base_i    (cfg_i.table_base),
      .job_valid_i     (job_valid_i),
      .job_ready_o     (job_ready_o),
      .job_i           (job_i),
      .job_in_o        (job_in),
      .job_out_i       (job_out),
      .job_valid_o     (job_valid_q),
      .job_o           (job_q),
      .job_slot_o      (job_slot_q),
      .job_slot_index_o(job_slot_index_q),
      .repair_valid_i  (repair_valid_i),
      .repair_ready_o  (repair_ready_o),
      .repair_i        (repair_i),
      .repair_out_i    (repair_out),
      .repair_valid_o  (repair_valid_q),
      .repair_o        (repair_q),
      .repair_rpt_o    (repair_rpt_q)
  );

  // Halves and admission
  logic cur;
  half_e [1:0] half;
  logic clear_pick;
  logic clear_half;
  logic half_ok;
  logic half_full;
  logic can_move;
  logic can_refuse;
  slot_t next_slot;
  logic drain_end;
  logic drain_lost;

  assign cur = epoch_i.epoch[0];

  // Pointer-access unit and copy engine on CLIENT_COPY
  logic ptr_valid;
  logic ptr_ready;
  ptr_cmd_t ptr_cmd;
  logic ptr_done;
  logic ptr_lost;
  line_t ptr_line_a;
  line_t ptr_line_b;
  entry_t ptr_entry;
  logic ptr_repair;
  logic ptr_req_valid;
  meta_creq_t ptr_req;
  logic copy_start;
  copy_op_e copy_op;
  row_addr_t copy_row;
  logic copy_done;
  logic copy_failed;
  logic copy_req_valid;
  meta_creq_t copy_req;
  logic copy_sel_q;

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
      .repair_o   (ptr_repair),
      .req_valid_o(ptr_req_valid),
      .req_ready_i(copy_req_ready_i && !copy_sel_q),
      .req_o      (ptr_req),
      .rsp_valid_i(copy_rsp_valid_i && alive_q && !copy_sel_q),
      .rsp_i      (copy_rsp_i)
  );

  rhm_ram_pkg::ram_err_inject_t copy_inject;

  assign copy_inject = '{
          multi: ram_inject_i.multi[RAMI_COPY],
          single: ram_inject_i.single[RAMI_COPY],
          bit_pos: ram_inject_i.bit_pos
      };

  rhm_quar_copy u_copy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ram_inject_i(copy_inject),
      .start_i     (copy_start),
      .op_i        (copy_op),
      .row_i       (copy_row),
      .done_o      (copy_done),
      .failed_o    (copy_failed),
      .req_valid_o (copy_req_valid),
      .req_ready_i (copy_req_ready_i && copy_sel_q),
      .req_o       (copy_req),
      .rsp_valid_i (copy_rsp_valid_i && alive_q && copy_sel_q),
      .rsp_i       (copy_rsp_i)
  );

  assign copy_req_valid_o = copy_sel_q ? copy_req_valid : ptr_req_valid;
  assign copy_req_o = copy_sel_q ? copy_req : ptr_req;

  // Move record
  row_addr_t move_row_q;
  logic move_src_slot_q;
  slot_t move_src_q;
  slot_t move_dst_q;
  logic move_return_q;
  logic move_job_q;
  logic move_failed_q;
  logic moved_q;
  mit_job_t move_mit_q;
  logic job_owed_q;
  row_addr_t src_row;
  row_addr_t dst_row;

  assign src_row = move_src_slot_q ? slot_location(move_src_q, cfg_i.quar_base) : move_row_q;
  assign dst_row = move_return_q ? move_row_q : slot_location(move_dst_q, cfg_i.quar_base);

  // Pointer lines and entries of the row being moved
  bank_t move_bank;
  line_addr_t move_fpt_line;
  line_addr_t move_fpt_mirror;
  entry_idx_t move_entry;
  fpt_entry_t fpt_new;
  rpt_entry_t rpt_new;
  entry_t fpt_value;

  assign move_bank = bank_of(move_row_q.rank, move_row_q.bg, move_row_q.ba);
  assign move_fpt_line = fpt_line(move_bank, move_row_q.row, 1'b0, cfg_i.table_base);
  assign move_fpt_mirror = fpt_line(move_bank, move_row_q.row, 1'b1, cfg_i.table_base);
  assign move_entry = move_row_q.row[PTR_PER_LINE_W-1:0];
  assign fpt_new = '{valid: 1'b1, unused: '0, slot: move_dst_q};
  assign rpt_new = '{valid: 1'b1, unused: '0, home: move_row_q};
  assign fpt_value = move_return_q ? '0 : entry_t'(fpt_new);

  // Lookup of the job's location. The pointer unit selects the command's
  // entry, which is the RPT entry of a slot or the FPT entry of a row.
  fpt_entry_t lookup_fpt;
  rpt_entry_t lookup_rpt;
  logic want_move;
  row_addr_t want_row;

  assign lookup_fpt = fpt_entry_t'(ptr_entry);
  assign lookup_rpt = rpt_entry_t'(ptr_entry);
  assign want_move  = !ptr_lost && (move_src_slot_q ? lookup_rpt.valid : !lookup_fpt.valid);
  assign want_row   = move_src_slot_q ? lookup_rpt.home : move_row_q;

  // Drain position
  logic drain_pick;
  logic drain_found;
  logic drain_half;
  slot_t drain_slot;
  slot_t drain_return_slot;
  row_addr_t drain_return_row;
  logic drain_read_done;

  assign drain_read_done = state_q == Q_DRAIN_WAIT && ptr_done;

  rhm_quar_drain u_drain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .half_i       (half),
      .cur_i        (cur),
      .pick_o       (drain_pick),
      .start_i      (state_q == Q_IDLE && state_d == Q_DRAIN),
      .line_slot_o  (drain_slot),
      .read_done_i  (drain_read_done),
      .read_lost_i  (ptr_lost),
      .line_i       (ptr_line_a),
      .found_o      (drain_found),
      .return_slot_o(drain_return_slot),
      .return_row_o (drain_return_row),
      .half_o       (drain_half),
      .end_o        (drain_end),
      .lost_o       (drain_lost)
  );

  // Victim refresh: own jobs first, then rhm_mitq's
  logic own_busy;
  logic own_push;

  rhm_quar_vref u_vref (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alive_i     (alive_q),
      .own_push_i  (own_push),
      .own_i       (move_mit_q),
      .own_busy_o  (own_busy),
      .mitq_valid_i(mitq_vref_valid_i),
      .mitq_ready_o(mitq_vref_ready_o),
      .mitq_i      (mitq_vref_i),
      .vref_valid_o(vref_valid_o),
      .vref_ready_i(vref_ready_i),
      .vref_o      (vref_o)
  );

  // Sequencer
  logic stat_refused;
  logic stat_migrate;
  logic stat_return;
  logic allocate;

  rhm_quar_halves u_halves (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .epoch_i         (epoch_i),
      .obs_valid_i     (obs_valid_i),
      .obs_i           (obs_i),
      .allocate_i      (allocate),
      .move_done_i     (state_q == Q_INSTALL && install_ready_i && !move_failed_q),
      .move_into_i     (!move_return_q),
      .move_dst_i      (move_dst_q),
      .move_from_i     (move_src_slot_q),
      .move_src_i      (move_src_q),
      .drain_end_i     (drain_end),
      .drain_lost_i    (drain_lost),
      .drain_half_i    (drain_half),
      .clear_take_i    (state_q == Q_IDLE && state_d == Q_CLEAR),
      .clear_sent_i    (state_q == Q_CLEAR && clear_ready_i),
      .clear_done_i    (clear_done_i),
      .start_done_i    (start_done),
      .start_occupied_i(start_occupied),
      .start_lost_i    (start_lost),
      .clear_pick_o    (clear_pick),
      .clear_half_o    (clear_half),
      .half_o          (half),
      .next_slot_o     (next_slot),
      .move_ok_o       (half_ok),
      .full_o          (half_full)
  );

  assign can_move   = !epoch_i.failsafe && quar_cfg_i.enable && half_ok;

  // Jobs keep coming while the current half is full, so that the lookup
  // refuses them and the refusal is counted
  assign can_refuse = !epoch_i.failsafe && quar_cfg_i.enable && half_full;
  assign own_push   = job_owed_q && !own_busy;

  // Take: routing a job here is worth it now. rhm_mitq answers a take one
  // cycle late, so other work starts only in a cycle after take has fallen
  // and no job came. A job then never waits in the register while the engine
  // waits on the request path, which that job's bank may be holding up.
  logic take_q;
  logic take_last_q;
  logic other_work;
  logic other_start;
  logic take_d;

  assign other_work = repair_valid_q || clear_pick || drain_pick;
  assign other_start = state_q == Q_IDLE && open_q && !job_valid_q && !job_in && !take_q &&
      other_work && (take_last_q || !(can_move || can_refuse));
  assign take_d = open_q && (can_move || can_refuse) && state_q == Q_IDLE && !job_valid_q &&
      !job_in && !other_start && !(take_q && other_work);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q      <= 1'b0;
      take_last_q <= 1'b0;
    end else begin
      take_q      <= take_d;
      take_last_q <= take_q;
    end
  end

  assign job_take_o = take_q;

  always_comb begin
    state_d = state_q;
    ptr_valid = 1'b0;
    ptr_cmd = '0;
    copy_start = 1'b0;
    copy_op = COPY_READ;
    copy_row = src_row;
    stat_refused = 1'b0;
    stat_migrate = 1'b0;
    stat_return = 1'b0;
    allocate = 1'b0;
    repair_out = 1'b0;

    case (state_q)
      Q_IDLE: begin
        if (open_q && job_valid_q) begin
          state_d = Q_LOOKUP;
        end else if (other_start && repair_valid_q) begin
          state_d = Q_REPAIR;
        end else if (other_start && clear_pick) begin
          state_d = Q_CLEAR;
        end else if (other_start) begin
          state_d = Q_DRAIN;
        end
      end

      Q_LOOKUP: begin
        ptr_valid = 1'b1;
        ptr_cmd = move_src_slot_q ? rpt_cmd(PTR_READ, move_src_q, cfg_i.table_base, '0) :
            fpt_cmd(PTR_READ, move_fpt_line, move_fpt_mirror, move_entry, '0);
        if (ptr_ready) begin
          state_d = Q_LOOKUP_WAIT;
        end
      end

      Q_LOOKUP_WAIT: begin
        if (ptr_done) begin
          if (want_move && can_move) begin
            allocate = 1'b1;
            state_d  = Q_HOLD;
          end else begin
            stat_refused = want_move;
            state_d = Q_VICTIM;
          end
        end
      end

      Q_HOLD: begin
        if (hold_empty_i) begin
          copy_start = 1'b1;
          state_d = Q_COPY_READ;
        end
      end

      // The read is done once its last line is sent, and a line that came
      // back bad is reported with the write's done
      Q_COPY_READ: begin
        if (copy_done) begin
          copy_start = 1'b1;
          copy_op = COPY_WRITE;
          copy_row = dst_row;
          state_d = Q_COPY_WRITE;
        end
      end

      Q_COPY_WRITE: begin
        if (copy_done && !copy_failed) begin
          state_d = move_return_q ? Q_FPT : Q_RPT_NEW;
        end else if (copy_done) begin
          state_d = Q_INSTALL;
        end
      end

      Q_RPT_NEW: begin
        ptr_valid = 1'b1;
        ptr_cmd   = rpt_cmd(PTR_WRITE, move_dst_q, cfg_i.table_base, entry_t'(rpt_new));
        if (ptr_ready) begin
          state_d = Q_RPT_NEW_WAIT;
        end
      end

      Q_RPT_NEW_WAIT: begin
        if (ptr_done) begin
          state_d = Q_FPT;
        end
      end

      Q_FPT: begin
        ptr_valid = 1'b1;
        ptr_cmd   = fpt_cmd(PTR_WRITE, move_fpt_line, move_fpt_mirror, move_entry, fpt_value);
        if (ptr_ready) begin
          state_d = Q_FPT_WAIT;
        end
      end

      Q_FPT_WAIT: begin
        if (ptr_done) begin
          state_d = Q_INSTALL;
        end
      end

      Q_INSTALL: begin
        if (install_ready_i) begin
          state_d = Q_RELEASE;
        end
      end

      // The hold falls in the cycle after the install
      Q_RELEASE: begin
        state_d = (move_src_slot_q && !move_failed_q) ? Q_RPT_OLD : Q_VICTIM;
      end

      Q_RPT_OLD: begin
        ptr_valid = 1'b1;
        ptr_cmd   = rpt_cmd(PTR_WRITE, move_src_q, cfg_i.table_base, '0);
        if (ptr_ready) begin
          state_d = Q_RPT_OLD_WAIT;
        end
      end

      Q_RPT_OLD_WAIT: begin
        if (ptr_done) begin
          state_d = Q_VICTIM;
        end
      end

      // End of a move, or victim refresh instead of one
      Q_VICTIM: begin
        if (!job_owed_q || !own_busy) begin
          stat_return = !move_job_q && moved_q && !move_failed_q;
          stat_migrate = move_job_q && moved_q && !move_failed_q;
          state_d = Q_IDLE;
        end
      end

      Q_REPAIR: begin
        ptr_valid = 1'b1;
        ptr_cmd.op = PTR_READ;
        ptr_cmd.rpt = repair_rpt_q;
        ptr_cmd.force_b = 1'b1;
        ptr_cmd.line_a = repair_q.good_line;
        ptr_cmd.line_b = repair_q.bad_line;
        if (ptr_ready) begin
          repair_out = 1'b1;
          state_d = Q_REPAIR_WAIT;
        end
      end

      Q_REPAIR_WAIT: begin
        if (ptr_done) begin
          state_d = Q_IDLE;
        end
      end

      Q_CLEAR: begin
        if (clear_ready_i) begin
          state_d = Q_IDLE;
        end
      end

      Q_DRAIN: begin
        ptr_valid = 1'b1;
        ptr_cmd   = rpt_cmd(PTR_READ, drain_slot, cfg_i.table_base, '0);
        if (ptr_ready) begin
          state_d = Q_DRAIN_WAIT;
        end
      end

      Q_DRAIN_WAIT: begin
        if (ptr_done && !ptr_lost && drain_found) begin
          state_d = Q_HOLD;
        end else if (ptr_done) begin
          state_d = Q_IDLE;
        end
      end

      default: begin
        state_d = Q_IDLE;
      end
    endcase
  end

  assign hold_valid_o = state_q inside {Q_HOLD, Q_COPY_READ, Q_COPY_WRITE, Q_RPT_NEW,
                                        Q_RPT_NEW_WAIT, Q_FPT, Q_FPT_WAIT, Q_INSTALL};
  assign hold_row_o = move_row_q;

  // Install: the new location, or the present one of a move that failed
  install_t move_install;

  always_comb begin
    move_install.row  = move_row_q;
    move_install.slot = move_dst_q;
    move_install.kind = INSTALL_MOVE;
    if (move_failed_q) begin
      move_install.slot = move_src_q;
      move_install.kind = move_src_slot_q ? INSTALL_MOVE : INSTALL_RETURN;
    end else if (move_return_q) begin
      move_install.slot = '0;
      move_install.kind = INSTALL_RETURN;
    end
  end

  assign install_valid_o = open_q ? state_q == Q_INSTALL : start_install_valid;
  assign install_o = open_q ? move_install : start_install;

  assign clear_valid_o = state_q == Q_CLEAR;
  assign clear_half_o = clear_half;

  // Sequencer and move registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= Q_IDLE;
      move_row_q      <= '0;
      move_src_slot_q <= 1'b0;
      move_src_q      <= '0;
      move_dst_q      <= '0;
      move_return_q   <= 1'b0;
      move_job_q      <= 1'b0;
      move_failed_q   <= 1'b0;
      moved_q         <= 1'b0;
      move_mit_q      <= '0;
      job_owed_q      <= 1'b0;
      copy_sel_q      <= 1'b0;
    end else begin
      state_q <= state_d;

      if (copy_start) begin
        copy_sel_q <= 1'b1;
      end else if (copy_done) begin
        copy_sel_q <= 1'b0;
      end

      // A job names the location to look up
      if (state_q == Q_IDLE && state_d == Q_LOOKUP) begin
        move_mit_q      <= job_q;
        move_job_q      <= 1'b1;
        move_return_q   <= 1'b0;
        move_failed_q   <= 1'b0;
        moved_q         <= 1'b0;
        move_src_slot_q <= job_slot_q;
        move_src_q      <= job_slot_index_q;
        move_row_q      <= row_addr_t'({job_q.bank, job_q.row});
      end
      if (allocate) begin
        moved_q    <= 1'b1;
        move_row_q <= want_row;
        move_dst_q <= next_slot;
      end

      if (state_q == Q_COPY_WRITE && copy_done && copy_failed) begin
        move_failed_q <= 1'b1;
      end

      // The job's victim refresh leaves as soon as the job is taken, before
      // its lookup. Until the job retires its bank's demand waits, and the
      // lookup, the pointer writes and the hold can all be waiting on that.
      if (state_q == Q_IDLE && state_d == Q_LOOKUP) begin
        job_owed_q <= 1'b1;
      end else if (own_push) begin
        job_owed_q <= 1'b0;
      end

      // A drain read that finds a row starts its return
      if (drain_read_done && !ptr_lost && drain_found) begin
        move_job_q      <= 1'b0;
        move_return_q   <= 1'b1;
        move_failed_q   <= 1'b0;
        moved_q         <= 1'b1;
        move_src_slot_q <= 1'b1;
        move_src_q      <= drain_return_slot;
        move_row_q      <= drain_return_row;
      end
    end
  end



  // Reports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_o <= '0;
      err_o  <= '0;
      stat_o <= '0;
    end else begin
      loss_o <= '0;
      err_o <= '0;
      stat_o <= '0;
      loss_o[LOSS_PTR] <= (ptr_done && ptr_lost) || start_loss;
      err_o[ERR_PTR_FATAL] <= (ptr_done && ptr_lost) || start_loss;
      stat_o[STAT_MIGRATE] <= stat_migrate;
      stat_o[STAT_RETURN] <= stat_return;
      stat_o[STAT_PTR_REPAIR] <= ptr_repair || start_repair;
      stat_o[STAT_QUAR_REFUSED] <= stat_refused;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{cfg_i, quar_cfg_i.key_seed, epoch_i, ram_inject_i, obs_i,
                           ptr_line_b, lookup_fpt, lookup_rpt};

  `RHM_ASSERT_INIT(whole_rpt_lines, QUAR_ROWS_PER_HALF % PTR_PER_LINE == 0)
  `RHM_ASSERT_INIT(every_bank_index_used, NUM_BANKS == (1 << BANK_W))
  `RHM_ASSERT_HANDSHAKE(copy_req_hs, copy_req_valid_o, copy_req_ready_i, copy_req_o)
  `RHM_ASSERT_HANDSHAKE(init_req_hs, init_req_valid_o, init_req_ready_i, init_req_o)
  `RHM_ASSERT_HANDSHAKE(install_hs, install_valid_o, install_ready_i, install_o)
  `RHM_ASSERT_HANDSHAKE(clear_hs, clear_valid_o, clear_ready_i, clear_half_o)
  `RHM_ASSERT_KNOWN(copy_req_valid_known, copy_req_valid_o)
  `RHM_ASSERT_KNOWN(hold_valid_known, hold_valid_o)
  `RHM_ASSERT_IMPLY(hold_row_stable, hold_valid_o && $past(hold_valid_o), $stable(hold_row_o))
  `RHM_ASSERT_IMPLY(no_take_in_failsafe, epoch_i.failsafe && $past(epoch_i.failsafe), !job_take_o)
  `RHM_ASSERT_IMPLY(copy_one_user, copy_sel_q, !ptr_req_valid)
  `RHM_ASSERT_IMPLY(copy_read_never_fails, state_q == Q_COPY_READ && copy_done, !copy_failed)
  `RHM_ASSERT_IMPLY(closed_idle, !open_q, state_q == Q_IDLE)
  `RHM_ASSERT_IMPLY(job_in_idle, job_in, state_q == Q_IDLE)
  `RHM_ASSERT_IMPLY(owed_job_taken, job_owed_q, move_job_q)

endmodule
