// Scheduler model: closed-page DDR5 command issue on the observed stream
module rhm_tb_sched
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_tb_pkg::*;
(
  input logic clk_i,

  input  logic     req_valid_i,
  output logic     req_ready_o,
  input  req_out_t req_i,

  input logic [NUM_BANKS-1:0] act_allow_i,
  input logic [NUM_BANKS-1:0] act_stop_i,

  input  logic inj_valid_i,
  output logic inj_ready_o,
  input  inj_t inj_i,

  output logic obs_valid_o,
  output obs_t obs_o
);

  typedef enum int {
    RANK_ACTIVE,
    RANK_SELF_REFRESH,
    RANK_POWER_DOWN
  } rank_state_e;

  // Bank state
  bit open[NUM_BANKS];
  bit auto_pre[NUM_BANKS];
  src_e open_src[NUM_BANKS];
  longint unsigned pre_at[NUM_BANKS];
  longint unsigned next_act[NUM_BANKS];
  longint unsigned idle_at[NUM_BANKS];

  // Rank state
  rank_state_e rank_state[NUM_RANKS];
  longint unsigned rank_ready_at[NUM_RANKS];
  longint unsigned state_until[NUM_RANKS];
  longint unsigned last_act_rank[NUM_RANKS];
  longint unsigned faw_window[NUM_RANKS][$];
  longint unsigned ref_next[NUM_RANKS];
  int unsigned ref_owed[NUM_RANKS];
  int unsigned sb_owed[NUM_RANKS][BANKS_PER_GROUP];
  longint unsigned last_act_any;

  // Work queues
  req_out_t demand_q[NUM_BANKS][$];
  int unsigned pending;
  inj_t inj_act_q[NUM_BANKS][$];
  longint unsigned inj_act_at[NUM_BANKS][$];
  longint unsigned inj_offered_at[NUM_BANKS][$];
  longint unsigned inj_release[NUM_BANKS][$];
  inj_t inj_rfm_q[NUM_RANKS][$];
  int unsigned demand_rr;
  longint unsigned burst_completed = 0;

  // Throttle history. A command chosen at a clock edge is shown in the next
  // cycle c, so the inputs read at that edge are from c - 1, index 0 holds
  // c - 2 and index 1 holds c - 3.
  logic [NUM_BANKS-1:0] allow_hist[2];
  logic [NUM_BANKS-1:0] stop_hist[2];

  bit started = 1'b0;

  // Late mode: the legal worst case of the interface's injection bound. Every
  // rank postpones its REFs to the limit and works them off back to back, and
  // each refresh-row injection is shown as late as the bound allows. The
  // bound is our own sum of the interface's terms over our timings: a row
  // burst closed, the REF burst, the RFMab of one back-off at tRFC each, and
  // the ACTs of the injections that twice the credits let in ahead of it.
  // LATE_GUARD leaves room after the release for a metadata row burst that
  // holds the bank, for those ACTs and for tRRD.
  localparam int unsigned LATE_GUARD = 512;
  bit late_mode = 1'b0;
  // An RFM offer is taken only after it has been valid for this many cycles
  // (0: at once). Ready then waits for a valid offer that is not just taken,
  // so no RFM is taken in the first cycle of its valid.
  int unsigned rfm_hold = 0;
  int unsigned ref_burst_left[NUM_RANKS];
  bit inj_offered = 1'b0;
  longint unsigned inj_offered_cycle;
  longint unsigned inj_wait_longest = 0;
  longint unsigned inj_late_acts = 0;

  // RFMab offers taken, per rank, and the first cycle of the last one's valid
  longint unsigned rfm_ab_offers[NUM_RANKS];
  longint unsigned rfm_ab_offered_at[NUM_RANKS];

  function automatic longint unsigned inj_bound();
    return 2 * LINES_PER_ROW + knobs.timing.rp + (knobs.postpone_max + 1) * knobs.timing.rfc +
        4 * knobs.timing.rfc + (2 * (INJ_CREDITS + TABLE_INJ_CREDITS) - 1) * knobs.timing.rc;
  endfunction

  // Release of an injection offered in cycle offered and accepted in cycle
  // now. When its ACT could fall into the rank's next REF burst, it goes
  // right after the burst if that is still in time, else before the burst.
  function automatic longint unsigned late_release(input int unsigned b,
                                                   input longint unsigned offered,
                                                   input longint unsigned now);
    int unsigned r;
    int unsigned refs;
    longint unsigned deadline;
    longint unsigned go_at;
    longint unsigned burst_start;
    longint unsigned burst_end;
    r = rank_of_bank(b);
    deadline = offered + inj_bound();
    go_at = deadline - LATE_GUARD;
    if (ref_burst_left[r] != 0 || ref_owed[r] > knobs.postpone_max) begin
      burst_start = now;
      refs = (ref_burst_left[r] > ref_owed[r]) ? ref_burst_left[r] : ref_owed[r];
    end else begin
      burst_start = ref_next[r] + longint'(knobs.postpone_max - ref_owed[r]) * knobs.timing.refi;
      refs = knobs.postpone_max + 1;
    end
    burst_end = burst_start + knobs.timing.rc + refs * knobs.timing.rfc + 8;
    if (go_at + LATE_GUARD > burst_start && go_at < burst_end) begin
      if (burst_end + LATE_GUARD <= deadline) begin
        go_at = burst_end;
      end else begin
        go_at = (burst_start > now + LATE_GUARD) ? burst_start - LATE_GUARD : now;
      end
    end
    return (go_at < now) ? now : go_at;
  endfunction

  // Edge ACT: a demand ACT to one row held back until the cycle before a
  // REFab of edge_ref_rank, which then follows in the next cycle. The REF
  // waits up to EDGE_WAIT cycles for the ACT to become legal.
  localparam int unsigned EDGE_WAIT = 256;
  bit edge_hold = 1'b0;
  int unsigned edge_bank;
  int unsigned edge_row;
  int edge_ref_rank = -1;
  longint unsigned edge_waited;
  longint unsigned edge_act_at = 0;
  longint unsigned refab_at[NUM_RANKS];

  // Open row of each bank, for the suspension of a metadata row burst
  int unsigned open_row[NUM_BANKS];
  int unsigned open_id[NUM_BANKS];
  longint unsigned open_at[NUM_BANKS];
  longint unsigned stat_suspends = 0;

  // Suspended row bursts by ACT id, until their row is activated again
  typedef struct {
    int unsigned bank;
    int unsigned row;
    longint unsigned suspended_at;
    longint unsigned rfm_at;
  } suspension_t;

  suspension_t suspended[int unsigned];
  longint unsigned stat_resumes = 0;
  longint unsigned stat_resumes_after_rfm = 0;
  longint unsigned stat_power_downs = 0;

  function automatic bit bank_idle(input int unsigned b, input longint unsigned now);
    return !open[b] && now >= idle_at[b];
  endfunction

  function automatic bit rank_idle(input int unsigned r, input longint unsigned now);
    for (int unsigned k = 0; k < BANKS_PER_RANK; k++) begin
      if (!bank_idle(r * BANKS_PER_RANK + k, now)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit sb_idle(input int unsigned r, input int unsigned ba,
                                 input longint unsigned now);
    for (int unsigned g = 0; g < BANK_GROUPS; g++) begin
      if (!bank_idle(bank_index(r, g, ba), now)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit rank_has_demand(input int unsigned r);
    for (int unsigned k = 0; k < BANKS_PER_RANK; k++) begin
      if (demand_q[r*BANKS_PER_RANK+k].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit rank_has_work(input int unsigned r);
    if (ref_owed[r] != 0 || sb_draining(r) >= 0 || inj_rfm_q[r].size() != 0) return 1'b1;
    if (sr_request[r] != 0 || rank_has_demand(r)) return 1'b1;
    for (int unsigned k = 0; k < BANKS_PER_RANK; k++) begin
      if (inj_act_q[r*BANKS_PER_RANK+k].size() != 0) return 1'b1;
    end
    foreach (meta_act_q[i]) begin
      if (rank_of_bank(meta_act_q[i].bank) == r) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Rank work that needs every bank closed: refresh, RFMab, power states
  function automatic bit rank_draining(input int unsigned r);
    if (late_mode) begin
      if (ref_burst_left[r] != 0) return 1'b1;
    end else if (ref_owed[r] != 0) begin
      if (!knobs.postpone || ref_owed[r] > knobs.postpone_max || !rank_has_demand(r)) begin
        return 1'b1;
      end
    end
    return inj_rfm_q[r].size() != 0 && inj_rfm_q[r][0].kind == INJ_RFMAB ||
        sr_request[r] != 0 || pd_request[r] != 0;
  endfunction

  function automatic int sb_draining(input int unsigned r);
    for (int unsigned ba = 0; ba < BANKS_PER_GROUP; ba++) begin
      if (sb_owed[r][ba] != 0) return int'(ba);
    end
    if (inj_rfm_q[r].size() != 0 && inj_rfm_q[r][0].kind == INJ_RFMSB) begin
      return int'(inj_rfm_q[r][0].ba);
    end
    return -1;
  endfunction

  function automatic bit act_ok(input int unsigned b, input longint unsigned now);
    int unsigned r;
    int sb;
    r = rank_of_bank(b);
    if (rank_state[r] != RANK_ACTIVE || now < rank_ready_at[r]) return 1'b0;
    if (rank_draining(r)) return 1'b0;
    sb = sb_draining(r);
    if (sb >= 0 && int'(ba_of_bank(b)) == sb) return 1'b0;
    if (open[b] || now < next_act[b] || now < idle_at[b]) return 1'b0;
    if (now < last_act_rank[r] + knobs.timing.rrd) return 1'b0;
    if (now < last_act_any + knobs.act_gap) return 1'b0;
    if (faw_window[r].size() >= 4 && now < faw_window[r][0] + knobs.timing.faw) return 1'b0;
    if (throttle_value(act_stop_i, stop_hist, b)) return 1'b0;
    return 1'b1;
  endfunction

  // The value of act_allow or act_stop from allow_lat cycles before the ACT
  function automatic bit throttle_value(input logic [NUM_BANKS-1:0] now_value,
                                        input logic [NUM_BANKS-1:0] hist[2],
                                        input int unsigned b);
    case (knobs.allow_lat)
      0, 1: return now_value[b];
      2: return hist[0][b];
      default: return hist[1][b];
    endcase
  endfunction

  function automatic bit demand_allowed(input int unsigned b);
    return throttle_value(act_allow_i, allow_hist, b);
  endfunction

  function automatic bit edge_held(input int unsigned b);
    return edge_hold && b == edge_bank && demand_q[b].size() != 0 &&
        demand_q[b][0].row == row_t'(edge_row);
  endfunction

  function automatic bit edge_ready(input longint unsigned now);
    return edge_held(edge_bank) && demand_allowed(edge_bank) && act_ok(edge_bank, now);
  endfunction

  function automatic obs_t make_obs(input cmd_e cmd, input src_e src, input int unsigned bank,
                                    input int unsigned row);
    obs_t o;
    o.cmd = cmd;
    o.src = src;
    o.rank = rank_t'(rank_of_bank(bank));
    o.bg = bg_t'(bg_of_bank(bank));
    o.ba = ba_t'(ba_of_bank(bank));
    o.row = row_t'(row);
    return o;
  endfunction

  function automatic void do_act(input int unsigned b, input int unsigned row, input src_e src,
                                 input int unsigned hold, input longint unsigned now,
                                 output obs_t o);
    int unsigned r;
    r = rank_of_bank(b);
    open[b] = 1'b1;
    auto_pre[b] = 1'b0;
    open_src[b] = src;
    open_row[b] = row;
    open_at[b] = now;
    pre_at[b] = now + ((hold > knobs.timing.ras) ? hold : knobs.timing.ras);
    next_act[b] = now + knobs.timing.rc;
    last_act_rank[r] = now;
    last_act_any = now;
    faw_window[r].push_back(now);
    if (faw_window[r].size() > 4) void'(faw_window[r].pop_front());
    stat_acts[src]++;
    stat_bank_acts[b][src]++;
    o = make_obs(CMD_ACT, src, b, row);
  endfunction

  function automatic void busy_banks(input int unsigned r, input int ba,
                                     input longint unsigned end_cycle);
    for (int unsigned k = 0; k < BANKS_PER_RANK; k++) begin
      int unsigned b;
      b = r * BANKS_PER_RANK + k;
      if (ba < 0 || int'(ba_of_bank(b)) == ba) begin
        if (idle_at[b] < end_cycle) idle_at[b] = end_cycle;
      end
    end
  endfunction

  // A row burst's ACT first completes the demand transfers to its row that
  // wait here, inside that activation and whatever act_allow says
  function automatic void complete_in_burst(input int unsigned b, input int unsigned row);
    for (int i = demand_q[b].size() - 1; i >= 0; i--) begin
      if (demand_q[b][i].row == row_t'(row)) begin
        demand_q[b].delete(i);
        pending--;
        served_bank[b]++;
        burst_completed++;
      end
    end
  endfunction

  // Cold start of the scheduler
  task automatic clear_state();
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      open[b] = 1'b0;
      auto_pre[b] = 1'b0;
      pre_at[b] = 0;
      next_act[b] = 0;
      idle_at[b] = 0;
      demand_q[b].delete();
      inj_act_q[b].delete();
      inj_act_at[b].delete();
      inj_offered_at[b].delete();
      inj_release[b].delete();
    end
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      rank_state[r] = RANK_ACTIVE;
      rank_ready_at[r] = 0;
      last_act_rank[r] = 0;
      faw_window[r].delete();
      ref_next[r] = cycle + knobs.timing.refi / NUM_RANKS * (r + 1);
      ref_owed[r] = 0;
      ref_burst_left[r] = 0;
      for (int unsigned ba = 0; ba < BANKS_PER_GROUP; ba++) sb_owed[r][ba] = 0;
      inj_rfm_q[r].delete();
    end
    suspended.delete();
    inj_offered = 1'b0;
    pending = 0;
    last_act_any = 0;
    demand_rr = 0;
  endtask

  initial begin
    req_ready_o = 1'b0;
    inj_ready_o = 1'b0;
    obs_valid_o = 1'b0;
    obs_o = '0;
  end

  // Start of the scheduler, called once knobs are set
  task automatic start();
    clear_state();
    started = 1'b1;
  endtask

  always @(posedge clk_i) begin
    longint unsigned now;
    bit issued;
    obs_t o;
    now = cycle + 1;
    issued = 1'b0;
    o = '0;

    if (started) begin
      suspend_meta_bursts(now);

      // Accepted transfers of the cycle that ended
      if (req_valid_i && req_ready_o) begin
        if (!req_i.error) begin
          demand_q[bank_index(req_i.rank, req_i.bg, req_i.ba)].push_back(req_i);
          pending++;
        end else begin
          served_bank[bank_index(req_i.rank, req_i.bg, req_i.ba)]++;
        end
      end
      if (inj_valid_i && !inj_offered) begin
        inj_offered = 1'b1;
        inj_offered_cycle = cycle;
      end
      if (!inj_valid_i) inj_offered = 1'b0;
      if (inj_valid_i && inj_ready_o) begin
        stat_inj++;
        inj_offered = 1'b0;
        if (inj_i.kind == INJ_REF_ROW) begin
          int unsigned b;
          longint unsigned go_at;
          b = bank_index(inj_i.rank, inj_i.bg, inj_i.ba);
          go_at = late_mode ? late_release(b, inj_offered_cycle, now) : now;
          // An earlier injection of the bank never goes after a later one
          foreach (inj_release[b][i]) begin
            if (inj_release[b][i] > go_at) inj_release[b][i] = go_at;
          end
          inj_act_q[b].push_back(inj_i);
          inj_act_at[b].push_back(now);
          inj_offered_at[b].push_back(inj_offered_cycle);
          inj_release[b].push_back(go_at);
        end else begin
          inj_rfm_q[inj_i.rank].push_back(inj_i);
          if (inj_i.kind == INJ_RFMAB) begin
            rfm_ab_offers[inj_i.rank]++;
            rfm_ab_offered_at[inj_i.rank] = inj_offered_cycle;
          end
        end
      end

      // Refresh interval timers
      for (int unsigned r = 0; r < NUM_RANKS; r++) begin
        if (rank_state[r] == RANK_SELF_REFRESH) begin
          ref_next[r] = now + knobs.timing.refi;
        end else if (now >= ref_next[r]) begin
          ref_next[r] += knobs.timing.refi;
          if (knobs.ref_sb) begin
            for (int unsigned ba = 0; ba < BANKS_PER_GROUP; ba++) sb_owed[r][ba]++;
          end else begin
            ref_owed[r]++;
          end
        end
        if (late_mode && ref_burst_left[r] == 0 && ref_owed[r] > knobs.postpone_max) begin
          ref_burst_left[r] = ref_owed[r];
        end
        if (knobs.pd_percent != 0 && rank_state[r] == RANK_ACTIVE && pd_request[r] == 0 &&
            !rank_has_demand(r) && chance(knobs.pd_percent) && (now % 64) == 0) begin
          pd_request[r] = urange(8, 40);
        end
      end

      // Rank commands first: exits, refresh, RFM, entries
      for (int unsigned r = 0; r < NUM_RANKS && !issued; r++) begin
        int sb;
        if (rank_state[r] == RANK_SELF_REFRESH) begin
          if (now >= state_until[r]) begin
            rank_state[r] = RANK_ACTIVE;
            rank_ready_at[r] = now + knobs.timing.xs;
            ref_next[r] = now + knobs.timing.refi;
            o = make_obs(CMD_SRX, SRC_DEMAND, r * BANKS_PER_RANK, 0);
            issued = 1'b1;
          end
          continue;
        end
        if (rank_state[r] == RANK_POWER_DOWN) begin
          if (now >= state_until[r] || rank_has_work(r)) begin
            rank_state[r] = RANK_ACTIVE;
            rank_ready_at[r] = now + knobs.timing.xp;
            o = make_obs(CMD_PDX, SRC_DEMAND, r * BANKS_PER_RANK, 0);
            issued = 1'b1;
          end
          continue;
        end
        if (now < rank_ready_at[r]) continue;

        sb = sb_draining(r);
        if (edge_ref_rank == int'(r) && ref_owed[r] != 0 && rank_draining(r) &&
            rank_idle(r, now)) begin
          if (edge_ready(now)) begin
            req_out_t req;
            req = demand_q[edge_bank].pop_front();
            pending--;
            served_bank[edge_bank]++;
            do_act(edge_bank, req.row, SRC_DEMAND, 0, now, o);
            auto_pre[edge_bank] = knobs.auto_precharge;
            edge_hold = 1'b0;
            edge_ref_rank = -1;
            edge_act_at = now;
            issued = 1'b1;
            continue;
          end
          if (edge_waited < EDGE_WAIT) begin
            edge_waited++;
            continue;
          end
          edge_ref_rank = -1;
        end
        if (ref_owed[r] != 0 && rank_draining(r) && rank_idle(r, now)) begin
          refab_at[r] = now;
          ref_owed[r]--;
          if (ref_burst_left[r] != 0) ref_burst_left[r]--;
          busy_banks(r, -1, now + knobs.timing.rfc);
          o = make_obs(CMD_REFAB, SRC_DEMAND, r * BANKS_PER_RANK, 0);
          stat_refs++;
          issued = 1'b1;
        end else if (sb >= 0 && sb_owed[r][sb] != 0 && sb_idle(r, sb, now)) begin
          sb_owed[r][sb]--;
          busy_banks(r, sb, now + knobs.timing.rfc_sb);
          o = make_obs(CMD_REFSB, SRC_DEMAND, bank_index(r, 0, sb), 0);
          stat_refs++;
          issued = 1'b1;
        end else if (inj_rfm_q[r].size() != 0 && inj_rfm_q[r][0].kind == INJ_RFMAB &&
                     rank_idle(r, now)) begin
          void'(inj_rfm_q[r].pop_front());
          busy_banks(r, -1, now + knobs.timing.rfm_ab);
          foreach (suspended[id]) begin
            if (rank_of_bank(suspended[id].bank) == r && suspended[id].rfm_at == 0) begin
              suspended[id].rfm_at = now;
            end
          end
          o = make_obs(CMD_RFMAB, SRC_INJECT, r * BANKS_PER_RANK, 0);
          issued = 1'b1;
        end else if (inj_rfm_q[r].size() != 0 && inj_rfm_q[r][0].kind == INJ_RFMSB &&
                     sb_owed[r][inj_rfm_q[r][0].ba] == 0 &&
                     sb_idle(r, inj_rfm_q[r][0].ba, now)) begin
          inj_t rfm;
          rfm = inj_rfm_q[r].pop_front();
          busy_banks(r, int'(rfm.ba), now + knobs.timing.rfm_sb);
          o = make_obs(CMD_RFMSB, SRC_INJECT, bank_index(r, 0, rfm.ba), 0);
          issued = 1'b1;
        end else if (ref_owed[r] == 0 && sr_request[r] != 0 && rank_idle(r, now)) begin
          rank_state[r] = RANK_SELF_REFRESH;
          state_until[r] = now + sr_request[r];
          sr_request[r] = 0;
          o = make_obs(CMD_SRE, SRC_DEMAND, r * BANKS_PER_RANK, 0);
          issued = 1'b1;
        end else if (ref_owed[r] == 0 && sr_request[r] == 0 && pd_request[r] != 0 &&
                     rank_idle(r, now) && inj_rfm_q[r].size() == 0) begin
          rank_state[r] = RANK_POWER_DOWN;
          state_until[r] = now + pd_request[r];
          pd_request[r] = 0;
          o = make_obs(CMD_PDE, SRC_DEMAND, r * BANKS_PER_RANK, 0);
          stat_power_downs++;
          issued = 1'b1;
        end
      end

      // ACTs: injected and metadata ones oldest first, so that neither
      // starves the other, then demand
      if (!issued) begin
        int inj_bank;
        int meta_index;
        inj_bank = -1;
        meta_index = -1;
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          if (inj_act_q[b].size() != 0 && now >= inj_release[b][0] && act_ok(b, now) &&
              (inj_bank < 0 || inj_act_at[b][0] < inj_act_at[inj_bank][0])) begin
            inj_bank = b;
          end
        end
        foreach (meta_act_q[i]) begin
          if (now >= meta_act_not_before && act_ok(meta_act_q[i].bank, now) &&
              (meta_index < 0 || meta_act_q[i].asked < meta_act_q[meta_index].asked)) begin
            meta_index = i;
          end
        end
        if (meta_index >= 0 &&
            (inj_bank < 0 || meta_act_q[meta_index].asked < inj_act_at[inj_bank][0])) begin
          open_id[meta_act_q[meta_index].bank] = meta_act_q[meta_index].id;
          if (suspended.exists(meta_act_q[meta_index].id)) begin
            stat_resumes++;
            if (suspended[meta_act_q[meta_index].id].rfm_at != 0) stat_resumes_after_rfm++;
            suspended.delete(meta_act_q[meta_index].id);
          end
          do_act(meta_act_q[meta_index].bank, meta_act_q[meta_index].row, SRC_META,
                 meta_act_q[meta_index].hold, now, o);
          meta_act_done[meta_act_q[meta_index].id] = now;
          if (meta_act_q[meta_index].burst) begin
            complete_in_burst(meta_act_q[meta_index].bank, meta_act_q[meta_index].row);
          end
          meta_act_q.delete(meta_index);
          issued = 1'b1;
        end else if (inj_bank >= 0) begin
          inj_t inj;
          inj = inj_act_q[inj_bank].pop_front();
          void'(inj_act_at[inj_bank].pop_front());
          void'(inj_release[inj_bank].pop_front());
          begin
            longint unsigned waited;
            waited = now - inj_offered_at[inj_bank].pop_front();
            if (waited > inj_wait_longest) inj_wait_longest = waited;
            if (late_mode && waited + LATE_GUARD >= inj_bound()) inj_late_acts++;
          end
          do_act(inj_bank, inj.row, SRC_INJECT, 0, now, o);
          issued = 1'b1;
        end
      end
      if (!issued) begin
        for (int unsigned k = 0; k < NUM_BANKS && !issued; k++) begin
          int unsigned b;
          b = (demand_rr + k) % NUM_BANKS;
          if (demand_q[b].size() != 0 && demand_allowed(b) && act_ok(b, now) &&
              !edge_held(b)) begin
            req_out_t req;
            req = demand_q[b].pop_front();
            pending--;
            served_bank[b]++;
            do_act(b, req.row, SRC_DEMAND, 0, now, o);
            auto_pre[b] = knobs.auto_precharge;
            demand_rr = b + 1;
            issued = 1'b1;
          end
        end
      end

      // Rows closed by auto-precharge need no command
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (open[b] && auto_pre[b] && now >= pre_at[b]) begin
          open[b] = 1'b0;
          auto_pre[b] = 1'b0;
          idle_at[b] = now + knobs.timing.rp;
          if (next_act[b] < idle_at[b]) next_act[b] = idle_at[b];
        end
      end

      // PRE of the oldest row due to close
      if (!issued) begin
        int best;
        best = -1;
        for (int unsigned b = 0; b < NUM_BANKS; b++) begin
          if (open[b] && !auto_pre[b] && now >= pre_at[b] &&
              (best < 0 || pre_at[b] < pre_at[best])) begin
            best = b;
          end
        end
        if (best >= 0) begin
          open[best] = 1'b0;
          idle_at[best] = now + knobs.timing.rp;
          if (next_act[best] < idle_at[best]) next_act[best] = idle_at[best];
          o = make_obs(CMD_PRE, open_src[best], best, 0);
          issued = 1'b1;
        end
      end

      allow_hist[1] = allow_hist[0];
      allow_hist[0] = act_allow_i;
      stop_hist[1] = stop_hist[0];
      stop_hist[0] = act_stop_i;

      obs_valid_o <= issued;
      obs_o <= o;
      req_ready_o <= pending < knobs.pending_max && !chance(knobs.req_bp_percent);
      if (rfm_hold == 0) begin
        inj_ready_o <= !chance(knobs.inj_bp_percent);
      end else begin
        inj_ready_o <= inj_valid_i && !inj_ready_o &&
            (inj_i.kind == INJ_REF_ROW || cycle + 1 - inj_offered_cycle >= rfm_hold);
      end
    end
  end

  // A metadata row burst whose bank act_stop stops is closed as soon as tRAS
  // allows, and the rest of its hold waits for a new ACT of the same row. The
  // lines not yet answered wait for that ACT too.
  function automatic void suspend_meta_bursts(input longint unsigned now);
    if (act_stop_i == '0) return;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      longint unsigned close_at;
      if (!open[b] || auto_pre[b] || open_src[b] != SRC_META || act_stop_i[b] !== 1'b1) continue;
      close_at = open_at[b] + knobs.timing.ras;
      if (close_at < now) close_at = now;
      if (pre_at[b] > close_at) begin
        meta_act_t resume;
        resume.id = open_id[b];
        resume.bank = b;
        resume.row = open_row[b];
        resume.hold = int'(pre_at[b] - close_at);
        resume.asked = now;
        meta_act_q.push_back(resume);
        meta_act_done.delete(open_id[b]);
        pre_at[b] = close_at;
        stat_suspends++;
        suspended[open_id[b]] = '{b, open_row[b], now, 0};
      end
    end
  endfunction

  // Every rank idle and every queue empty
  function automatic bit quiet();
    if (pending != 0 || meta_act_q.size() != 0) return 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (inj_act_q[b].size() != 0 || open[b]) return 1'b0;
    end
    for (int unsigned r = 0; r < NUM_RANKS; r++) begin
      if (inj_rfm_q[r].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

endmodule
