// Dispatch of the mitigation queue
//
// A registered two-level round-robin tree picks one bank among the 64
// summaries: due table rows first, on a lane of their own with their own job
// ids and one job in flight per bank, then other due rows, then proactive ones
// after a REF, one job in flight per bank. A dispatch loads the job, the
// decrement and the removal of the slot, and reaches the per-bank counts one
// cycle later.
`include "rhm_assert.svh"

module rhm_mitq_dispatch
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_mitq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Bank summaries and their state, for the table rows and for the rest
    input summary_t [NUM_BANKS-1:0] summary_i,
    input logic     [NUM_BANKS-1:0] stale_i,
    input jobs_t    [NUM_BANKS-1:0] jobs_i,
    input summary_t [NUM_BANKS-1:0] table_summary_i,
    input logic     [NUM_BANKS-1:0] table_stale_i,
    input logic     [NUM_BANKS-1:0] table_busy_i,
    input logic     [NUM_BANKS-1:0] refresh_hit_i,
    input count_t                   n_pro_i,
    input logic                     boundary_i,
    input logic                     failsafe_i,

    // Free job ids of each lane
    input logic    id_free_any_i,
    input job_id_t id_free_i,
    input logic    table_id_free_any_i,
    input job_id_t table_id_free_i,

    // Decrements
    output logic dec_rcc_valid_o,
    input  logic dec_rcc_ready_i,
    output dec_t dec_rcc_o,
    output logic dec_gct_valid_o,
    input  logic dec_gct_ready_i,
    output dec_t dec_gct_o,

    // Jobs
    output logic     vref_job_valid_o,
    input  logic     vref_job_ready_i,
    output mit_job_t vref_job_o,
    output logic     quar_job_valid_o,
    input  logic     quar_job_ready_i,
    input  logic     quar_job_take_i,
    output mit_job_t quar_job_o,
    output logic     table_job_valid_o,
    input  logic     table_job_ready_i,
    output mit_job_t table_job_o,

    // This cycle's dispatch
    output logic     dispatch_o,
    output logic     to_quar_o,
    output mit_job_t job_o,

    // Removal of the dispatched slot, until the update pipeline applies it
    output logic     remove_valid_o,
    output removal_t remove_o,
    input  logic     remove_issued_i,
    output logic     remove_issued_o,
    input  logic     remove_done_i,

    // Dispatch of the previous cycle, decoded
    output logic                 start_o,
    output logic                 start_table_o,
    output logic [NUM_BANKS-1:0] start_bank_o
);

  localparam int unsigned GROUP_BANKS = NUM_BANKS < 8 ? NUM_BANKS : 8;
  localparam int unsigned GROUPS = NUM_BANKS / GROUP_BANKS;
  localparam int unsigned MEMBER_W = clog2_min1(GROUP_BANKS);
  localparam int unsigned BANK_INDEX_W = clog2_min1(NUM_BANKS);

  typedef logic [BANK_INDEX_W-1:0] bank_index_t;

  logic remove_valid_q;
  logic remove_issued_q;
  removal_t remove_q;
  logic dispatch_q;
  logic dispatch_table_q;
  logic [NUM_BANKS-1:0] start_bank_q;
  logic [NUM_BANKS-1:0] pro_request_q;
  logic [NUM_BANKS-1:0][2:0] pro_age_q;
  logic table_open_q;

  // Eligibility: a due table row, a due summary, or the top slot after a REF
  logic [NUM_BANKS-1:0] eligible_table;
  logic [NUM_BANKS-1:0] eligible_due;
  logic [NUM_BANKS-1:0] eligible_pro;
  logic [NUM_BANKS-1:0] bank_free;
  logic [NUM_BANKS-1:0] table_free;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      table_free[bank] = !table_busy_i[bank] && !table_stale_i[bank];
      eligible_table[bank] = table_summary_i[bank].valid && table_summary_i[bank].due &&
          table_free[bank];
      bank_free[bank] = jobs_i[bank] < jobs_t'(JOBS_PER_BANK) && !stale_i[bank];
      eligible_due[bank] = summary_i[bank].valid && summary_i[bank].due && bank_free[bank];
      eligible_pro[bank] = summary_i[bank].valid && !summary_i[bank].due && pro_request_q[bank] &&
          summary_i[bank].count >= n_pro_i && bank_free[bank] && !boundary_i;
    end
  end

  // First tree level: one candidate per group of banks, round robin over the
  // due banks if there are any. As in the second level, each pointer is kept
  // as the mask of the members at or after it and the pick is one-hot.
  logic [GROUPS-1:0] group_valid_q;
  logic [GROUPS-1:0] group_lane_q;
  summary_t [GROUPS-1:0] group_q;
  logic [GROUPS-1:0][MEMBER_W-1:0] group_member_q;
  logic [GROUPS-1:0][GROUP_BANKS-1:0] group_mask_q;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [GROUP_BANKS-1:0] table_banks;
    logic [GROUP_BANKS-1:0] due_banks;
    logic [GROUP_BANKS-1:0] pro_banks;
    logic [GROUP_BANKS-1:0] candidates;
    logic lane;
    logic [GROUP_BANKS-1:0] after_member;
    logic [GROUP_BANKS-1:0] member_hot;
    logic member_any;
    logic [MEMBER_W-1:0] member_index;
    summary_t member_summary;

    assign table_banks = eligible_table[group*GROUP_BANKS+:GROUP_BANKS];
    assign due_banks = eligible_due[group*GROUP_BANKS+:GROUP_BANKS];
    assign pro_banks = eligible_pro[group*GROUP_BANKS+:GROUP_BANKS];
    assign lane = table_banks != '0 && table_open_q;
    assign candidates = lane ? table_banks : ((due_banks != '0) ? due_banks : pro_banks);

    always_comb begin
      after_member = candidates & group_mask_q[group];
      if (after_member == '0) begin
        after_member = candidates;
      end
      member_any = 1'b0;
      member_index = '0;
      member_hot = '0;
      member_summary = '0;
      for (int member = 0; member < GROUP_BANKS; member++) begin
        if (after_member[member] && !member_any) begin
          member_hot[member] = 1'b1;
          member_index = MEMBER_W'(member);
        end
        member_any = member_any || after_member[member];
      end
      for (int member = 0; member < GROUP_BANKS; member++) begin
        if (member_hot[member]) begin
          member_summary = member_summary | (lane ? table_summary_i[group*GROUP_BANKS+member] :
              summary_i[group*GROUP_BANKS+member]);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_valid_q[group]  <= 1'b0;
        group_lane_q[group]   <= 1'b0;
        group_q[group]        <= '0;
        group_member_q[group] <= '0;
      end else begin
        group_valid_q[group]  <= member_any;
        group_lane_q[group]   <= lane;
        group_q[group]        <= member_summary;
        group_member_q[group] <= member_index;
      end
    end
  end

  // Second tree level. A candidate is still current when its bank is free
  // and its summary has not changed since it was registered, which the stale
  // bits show, so only single bits are selected by the candidate's bank.
  logic  [GROUPS-1:0] group_live;
  logic  [GROUPS-1:0] group_table;
  logic  [GROUPS-1:0] group_due;
  bank_t [GROUPS-1:0] group_bank;

  for (genvar group = 0; group < GROUPS; group++) begin : g_live
    bank_index_t member;

    assign member = bank_index_t'(group * GROUP_BANKS) + bank_index_t'(group_member_q[group]);
    assign group_bank[group] = bank_t'(member);
    assign group_live[group] = group_valid_q[group] &&
        (group_lane_q[group] ? (table_free[member] && table_open_q) : bank_free[member]) &&
        (group_q[group].due || pro_request_q[member]);
    assign group_table[group] = group_live[group] && group_lane_q[group];
    assign group_due[group] = group_live[group] && group_q[group].due;
  end

  logic [GROUPS-1:0] global_mask_q;
  logic [GROUPS-1:0] group_candidates;
  logic [GROUPS-1:0] after_pointer;
  logic [GROUPS-1:0] pick_hot;
  logic [GROUPS-1:0] pick_above;
  logic [GROUPS-1:0] group_to_quar;
  logic [GROUPS-1:0] group_ready;
  logic found;
  logic pick_is_table;
  logic pick_is_due;
  bank_t pick_bank;
  summary_t pick;
  logic vref_free;
  logic quar_free;
  logic table_job_free;
  logic to_quar;
  logic dispatch;

  logic vref_valid_q;
  mit_job_t vref_q;
  logic quar_valid_q;
  mit_job_t quar_q;
  logic table_valid_q;
  mit_job_t table_q;
  logic dec_rcc_valid_q;
  dec_t dec_rcc_q;
  logic dec_gct_valid_q;
  dec_t dec_gct_q;

  // The round-robin pointer is kept as the mask of the groups at or after it,
  // and the pick is one-hot. Whether the outputs can take each group's
  // candidate is formed beside the pick, so that the pick only selects it.
  always_comb begin
    pick_is_table = group_table != '0;
    pick_is_due = group_due != '0;
    group_candidates = pick_is_table ? group_table : (pick_is_due ? group_due : group_live);
    after_pointer = group_candidates & global_mask_q;
    if (after_pointer == '0) begin
      after_pointer = group_candidates;
    end

    found = 1'b0;
    for (int group = 0; group < GROUPS; group++) begin
      pick_hot[group] = after_pointer[group] && !found;
      found = found || after_pointer[group];
      pick_above[group] = found;
    end

    pick = '0;
    pick_bank = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (pick_hot[group]) begin
        pick = pick | group_q[group];
        pick_bank = pick_bank | group_bank[group];
      end
    end

    vref_free = !vref_valid_q || vref_job_ready_i;
    quar_free = !quar_valid_q || quar_job_ready_i;
    table_job_free = !table_valid_q || table_job_ready_i;
    // The decrement registers do not pass their ready through, because the
    // tracker forms it late in its own cycle. A dispatch waits two cycles for
    // the removal of the last one anyway, so this costs a cycle only when the
    // tracker was not ready at once.
    // Exact rows, the table rows among them, take their decrement to the
    // tracker's own counters
    for (int group = 0; group < GROUPS; group++) begin
      group_to_quar[group] = quar_job_ready_i && quar_job_take_i && group_q[group].due &&
          !group_lane_q[group] && !group_q[group].table_row && !failsafe_i;
      group_ready[group] = (group_q[group].exact ? !dec_gct_valid_q : !dec_rcc_valid_q) &&
          (group_lane_q[group] ? (table_job_free && table_id_free_any_i) :
           ((group_to_quar[group] ? quar_free : vref_free) && id_free_any_i));
    end
    to_quar  = (pick_hot & group_to_quar) != '0;

    // One removal is pending at a time
    dispatch = (pick_hot & group_ready) != '0 && !remove_valid_q;
  end

  // Dispatch registers
  mit_job_t job;

  always_comb begin
    job.id = pick_is_table ? table_id_free_i : id_free_i;
    job.bank = pick_bank;
    job.row = pick.row;
    job.count = pick.count;
    job.epoch = pick.epoch;
    job.kind = to_quar ? MIT_QUAR : MIT_VREF;
    job.proactive = !pick.due;
    job.table_row = pick.table_row;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_mask_q    <= '1;
      group_mask_q     <= '1;
      vref_valid_q     <= 1'b0;
      vref_q           <= '0;
      quar_valid_q     <= 1'b0;
      quar_q           <= '0;
      table_valid_q    <= 1'b0;
      table_q          <= '0;
      dec_rcc_valid_q  <= 1'b0;
      dec_rcc_q        <= '0;
      dec_gct_valid_q  <= 1'b0;
      dec_gct_q        <= '0;
      remove_valid_q   <= 1'b0;
      remove_issued_q  <= 1'b0;
      remove_q         <= '0;
      dispatch_q       <= 1'b0;
      dispatch_table_q <= 1'b0;
      start_bank_q     <= '0;
    end else begin
      if (vref_job_ready_i) begin
        vref_valid_q <= 1'b0;
      end
      if (quar_job_ready_i) begin
        quar_valid_q <= 1'b0;
      end
      if (table_job_ready_i) begin
        table_valid_q <= 1'b0;
      end
      if (dec_rcc_ready_i) begin
        dec_rcc_valid_q <= 1'b0;
      end
      if (dec_gct_ready_i) begin
        dec_gct_valid_q <= 1'b0;
      end
      if (remove_issued_i) begin
        remove_issued_q <= 1'b1;
      end
      if (remove_done_i) begin
        remove_valid_q <= 1'b0;
      end

      // The dispatched bank reaches the per-bank state one cycle later, from
      // a decoded register, to keep the round robin off those paths
      dispatch_q <= dispatch;
      dispatch_table_q <= dispatch && pick_is_table;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        start_bank_q[bank] <= pick_bank == bank_t'(bank);
      end

      // A register that holds nothing takes the pick in every cycle, and only
      // the valid bits wait for the dispatch, which keeps the dispatch off
      // some 200 enables
      if (vref_free) begin
        vref_q <= job;
      end
      if (quar_free) begin
        quar_q <= job;
      end
      if (table_job_free) begin
        table_q <= job;
      end
      if (!dec_gct_valid_q) begin
        dec_gct_q <= '{
            id: job.id,
            bank: job.bank,
            row: job.row,
            amount: job.count,
            epoch: job.epoch
        };
      end
      if (!dec_rcc_valid_q) begin
        dec_rcc_q <= '{
            id: job.id,
            bank: job.bank,
            row: job.row,
            amount: job.count,
            epoch: job.epoch
        };
      end
      if (!remove_valid_q) begin
        remove_q <= '{
            bank: job.bank,
            slot: pick.slot,
            row: job.row,
            count: job.count,
            epoch: job.epoch
        };
      end

      if (dispatch) begin
        // Every group after the pick; none after the last wraps to all
        global_mask_q <= GROUPS'({pick_above, 1'b0});
        for (int group = 0; group < GROUPS; group++) begin
          if (pick_hot[group]) begin
            group_mask_q[group] <= {GROUP_BANKS{1'b1}} << (32'(group_member_q[group]) + 1);
          end
        end
        if (pick_is_table) begin
          table_valid_q <= 1'b1;
        end else if (to_quar) begin
          quar_valid_q <= 1'b1;
        end else begin
          vref_valid_q <= 1'b1;
        end
        if (pick.exact) begin
          dec_gct_valid_q <= 1'b1;
        end else begin
          dec_rcc_valid_q <= 1'b1;
        end
        remove_valid_q  <= 1'b1;
        remove_issued_q <= 1'b0;
      end
    end
  end

  assign vref_job_valid_o = vref_valid_q;
  assign vref_job_o = vref_q;
  assign quar_job_valid_o = quar_valid_q;
  assign quar_job_o = quar_q;
  assign table_job_valid_o = table_valid_q;
  assign table_job_o = table_q;
  assign dec_rcc_valid_o = dec_rcc_valid_q;
  assign dec_rcc_o = dec_rcc_q;
  assign dec_gct_valid_o = dec_gct_valid_q;
  assign dec_gct_o = dec_gct_q;

  // The table lane is offered to the tree only while it has a free id and a
  // free job register. A fail-safe chain through the table region keeps every
  // table id busy for thousands of cycles, and a tree that kept picking the
  // waiting table lane would hold the other lane, and with it the table's
  // neighbors, for the whole chain. The flag is registered to keep the id
  // search off the tree.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_open_q <= 1'b0;
    end else begin
      table_open_q <= table_id_free_any_i && table_job_free;
    end
  end

  // Proactive requests: set by a REF, cleared by a dispatch or when the top
  // slot is below the limit once the summary reflects the state after the REF
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pro_request_q <= '0;
      pro_age_q     <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (refresh_hit_i[bank]) begin
          pro_request_q[bank] <= 1'b1;
          pro_age_q[bank]     <= '0;
        end else if (dispatch_q && !dispatch_table_q && start_bank_q[bank]) begin
          pro_request_q[bank] <= 1'b0;
        end else if (pro_request_q[bank]) begin
          if (pro_age_q[bank] != 3'd7) begin
            pro_age_q[bank] <= pro_age_q[bank] + 3'd1;
          end
          if (pro_age_q[bank] >= 3'd4 && bank_free[bank] && !eligible_pro[bank] && !boundary_i &&
              !remove_valid_q && !(summary_i[bank].valid && summary_i[bank].due)) begin
            pro_request_q[bank] <= 1'b0;
          end
        end
      end
    end
  end

  assign dispatch_o = dispatch;
  assign to_quar_o = to_quar;
  assign job_o = job;
  assign remove_valid_o = remove_valid_q;
  assign remove_o = remove_q;
  assign remove_issued_o = remove_issued_q;
  assign start_o = dispatch_q;
  assign start_table_o = dispatch_table_q;
  assign start_bank_o = start_bank_q;

  // Fields read only in part
  logic unused_pick;
  assign unused_pick = ^{pick, pro_age_q};

  // Invariants
  `RHM_ASSERT_HANDSHAKE(vref_job_hs, vref_job_valid_o, vref_job_ready_i, vref_job_o)
  `RHM_ASSERT_HANDSHAKE(quar_job_hs, quar_job_valid_o, quar_job_ready_i, quar_job_o)
  `RHM_ASSERT_HANDSHAKE(table_job_hs, table_job_valid_o, table_job_ready_i, table_job_o)
  `RHM_ASSERT_HANDSHAKE(dec_rcc_hs, dec_rcc_valid_o, dec_rcc_ready_i, dec_rcc_o)
  `RHM_ASSERT_HANDSHAKE(dec_gct_hs, dec_gct_valid_o, dec_gct_ready_i, dec_gct_o)
  `RHM_ASSERT_KNOWN(vref_valid_known, vref_job_valid_o)
  `RHM_ASSERT_IMPLY(dispatch_bank_free, dispatch && !pick_is_table,
                    jobs_i[bank_index_t'(job.bank)] < jobs_t'(JOBS_PER_BANK))
  `RHM_ASSERT_IMPLY(dispatch_table_free, dispatch && pick_is_table,
                    !table_busy_i[bank_index_t'(job.bank)])
  `RHM_ASSERT_IMPLY(dispatch_table_lane, dispatch && pick_is_table, job.table_row && !job.proactive)
  `RHM_ASSERT_IMPLY(dispatch_due_first, dispatch && job.proactive, !pick_is_due && !pick_is_table)
  `RHM_ASSERT_IMPLY(dispatch_one_removal, dispatch, !remove_valid_q)
  `RHM_ASSERT_IMPLY(table_lane_yields, pick_is_table, table_open_q)
  `RHM_ASSERT_IMPLY(start_bank_decoded, dispatch_q, $onehot(start_bank_q))

endmodule
