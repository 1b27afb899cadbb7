// Dispatch of the mitigation queue
//
// A registered two-level round-robin tree picks one bank among the 64
// summaries: due rows first, then proactive ones after a REF, one job in
// flight per bank. A dispatch loads the job, the decrement and the removal of
// the slot, and reaches the per-bank counts one cycle later.
`include "rhm_assert.svh"

module rhm_mitq_dispatch
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_mitq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Bank summaries and their state
    input summary_t [NUM_BANKS-1:0] summary_i,
    input logic     [NUM_BANKS-1:0] stale_i,
    input jobs_t    [NUM_BANKS-1:0] jobs_i,
    input logic     [NUM_BANKS-1:0] refresh_hit_i,
    input count_t                   n_pro_i,
    input logic                     boundary_i,
    input logic                     failsafe_i,

    // Free job id
    input logic    id_free_any_i,
    input job_id_t id_free_i,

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
    output logic [NUM_BANKS-1:0] start_bank_o
);

  localparam int unsigned GROUP_BANKS = NUM_BANKS < 8 ? NUM_BANKS : 8;
  localparam int unsigned GROUPS = NUM_BANKS / GROUP_BANKS;
  localparam int unsigned MEMBER_W = clog2_min1(GROUP_BANKS);
  localparam int unsigned GROUP_SEL_W = clog2_min1(GROUPS);
  localparam int unsigned BANK_INDEX_W = clog2_min1(NUM_BANKS);

  typedef logic [BANK_INDEX_W-1:0] bank_index_t;
  typedef logic [GROUP_SEL_W-1:0] group_t;

  logic remove_valid_q;
  logic remove_issued_q;
  removal_t remove_q;
  logic dispatch_q;
  logic [NUM_BANKS-1:0] start_bank_q;
  logic [NUM_BANKS-1:0] pro_request_q;
  logic [NUM_BANKS-1:0][2:0] pro_age_q;

  // Eligibility: a due summary, or the top slot after a REF
  logic [NUM_BANKS-1:0] eligible_due;
  logic [NUM_BANKS-1:0] eligible_pro;
  logic [NUM_BANKS-1:0] bank_free;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_free[bank] = jobs_i[bank] < jobs_t'(JOBS_PER_BANK) && !stale_i[bank];
      eligible_due[bank] = summary_i[bank].valid && summary_i[bank].due && bank_free[bank];
      eligible_pro[bank] = summary_i[bank].valid && !summary_i[bank].due && pro_request_q[bank] &&
          summary_i[bank].count >= n_pro_i && bank_free[bank] && !boundary_i;
    end
  end

  // First tree level: one candidate per group of banks, round robin over the
  // due banks if there are any
  logic [GROUPS-1:0] group_valid_q;
  summary_t [GROUPS-1:0] group_q;
  logic [GROUPS-1:0][MEMBER_W-1:0] group_member_q;
  logic [GROUPS-1:0][MEMBER_W-1:0] group_pointer_q;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [GROUP_BANKS-1:0] due_banks;
    logic [GROUP_BANKS-1:0] pro_banks;
    logic [GROUP_BANKS-1:0] candidates;
    logic member_any;
    logic [MEMBER_W-1:0] member_index;

    assign due_banks  = eligible_due[group*GROUP_BANKS+:GROUP_BANKS];
    assign pro_banks  = eligible_pro[group*GROUP_BANKS+:GROUP_BANKS];
    assign candidates = (due_banks != '0) ? due_banks : pro_banks;

    always_comb begin
      member_any   = 1'b0;
      member_index = '0;
      for (int step = GROUP_BANKS - 1; step >= 0; step--) begin
        logic [MEMBER_W-1:0] member;
        member = MEMBER_W'((32'(group_pointer_q[group]) + step) % GROUP_BANKS);
        if (candidates[member]) begin
          member_any   = 1'b1;
          member_index = member;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_valid_q[group]  <= 1'b0;
        group_q[group]        <= '0;
        group_member_q[group] <= '0;
      end else begin
        group_valid_q[group]  <= member_any;
        group_q[group]        <= summary_i[group*GROUP_BANKS+32'(member_index)];
        group_member_q[group] <= member_index;
      end
    end
  end

  // Second tree level. A candidate is still current when its bank is free
  // and its summary has not changed since it was registered, which the stale
  // bits show, so only single bits are selected by the candidate's bank.
  logic  [GROUPS-1:0] group_live;
  logic  [GROUPS-1:0] group_due;
  bank_t [GROUPS-1:0] group_bank;

  for (genvar group = 0; group < GROUPS; group++) begin : g_live
    bank_index_t member;

    assign member = bank_index_t'(group * GROUP_BANKS) + bank_index_t'(group_member_q[group]);
    assign group_bank[group] = bank_t'(member);
    assign group_live[group] = group_valid_q[group] && bank_free[member] &&
        (group_q[group].due || pro_request_q[member]);
    assign group_due[group] = group_live[group] && group_q[group].due;
  end

  group_t global_pointer_q;
  logic pick_any;
  logic pick_is_due;
  group_t pick_group;
  bank_t pick_bank;
  summary_t pick;
  logic vref_free;
  logic quar_free;
  logic dec_free;
  logic to_quar;
  logic dispatch;

  logic vref_valid_q;
  mit_job_t vref_q;
  logic quar_valid_q;
  mit_job_t quar_q;
  logic dec_rcc_valid_q;
  dec_t dec_rcc_q;
  logic dec_gct_valid_q;
  dec_t dec_gct_q;

  always_comb begin
    pick_any    = 1'b0;
    pick_is_due = 1'b0;
    pick_group  = '0;
    for (int step = GROUPS - 1; step >= 0; step--) begin
      group_t member;
      member = group_t'((32'(global_pointer_q) + step) % GROUPS);
      if (group_live[member]) begin
        pick_any   = 1'b1;
        pick_group = member;
      end
    end
    // A due candidate anywhere wins over a proactive one
    for (int step = GROUPS - 1; step >= 0; step--) begin
      group_t member;
      member = group_t'((32'(global_pointer_q) + step) % GROUPS);
      if (group_due[member]) begin
        pick_group  = member;
        pick_is_due = 1'b1;
      end
    end
    pick = group_q[pick_group];
    pick_bank = group_bank[pick_group];

    vref_free = !vref_valid_q || vref_job_ready_i;
    quar_free = !quar_valid_q || quar_job_ready_i;
    dec_free = pick.table_row ? (!dec_gct_valid_q || dec_gct_ready_i) :
                                (!dec_rcc_valid_q || dec_rcc_ready_i);
    to_quar = quar_job_ready_i && quar_job_take_i && pick.due && !pick.table_row && !failsafe_i;

    // One removal is pending at a time
    dispatch = pick_any && !remove_valid_q && id_free_any_i && dec_free &&
        (to_quar ? quar_free : vref_free);
  end

  // Dispatch registers
  mit_job_t job;

  always_comb begin
    job.id = id_free_i;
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
      global_pointer_q <= '0;
      group_pointer_q  <= '0;
      vref_valid_q     <= 1'b0;
      vref_q           <= '0;
      quar_valid_q     <= 1'b0;
      quar_q           <= '0;
      dec_rcc_valid_q  <= 1'b0;
      dec_rcc_q        <= '0;
      dec_gct_valid_q  <= 1'b0;
      dec_gct_q        <= '0;
      remove_valid_q   <= 1'b0;
      remove_issued_q  <= 1'b0;
      remove_q         <= '0;
      dispatch_q       <= 1'b0;
      start_bank_q     <= '0;
    end else begin
      if (vref_job_ready_i) begin
        vref_valid_q <= 1'b0;
      end
      if (quar_job_ready_i) begin
        quar_valid_q <= 1'b0;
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
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        start_bank_q[bank] <= pick_bank == bank_t'(bank);
      end

      if (dispatch) begin
        global_pointer_q <= group_t'((32'(pick_group) + 1) % GROUPS);
        group_pointer_q[pick_group] <= MEMBER_W'((32'(pick_bank) % GROUP_BANKS + 1) % GROUP_BANKS);
        if (to_quar) begin
          quar_valid_q <= 1'b1;
          quar_q       <= job;
        end else begin
          vref_valid_q <= 1'b1;
          vref_q       <= job;
        end
        if (job.table_row) begin
          dec_gct_valid_q <= 1'b1;
          dec_gct_q       <= '{bank: job.bank, row: job.row, amount: job.count, epoch: job.epoch};
        end else begin
          dec_rcc_valid_q <= 1'b1;
          dec_rcc_q       <= '{bank: job.bank, row: job.row, amount: job.count, epoch: job.epoch};
        end
        remove_valid_q <= 1'b1;
        remove_issued_q <= 1'b0;
        remove_q <= '{
            bank: job.bank,
            slot: pick.slot,
            row: job.row,
            count: job.count,
            epoch: job.epoch
        };
      end
    end
  end

  assign vref_job_valid_o = vref_valid_q;
  assign vref_job_o = vref_q;
  assign quar_job_valid_o = quar_valid_q;
  assign quar_job_o = quar_q;
  assign dec_rcc_valid_o = dec_rcc_valid_q;
  assign dec_rcc_o = dec_rcc_q;
  assign dec_gct_valid_o = dec_gct_valid_q;
  assign dec_gct_o = dec_gct_q;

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
        end else if (dispatch_q && start_bank_q[bank]) begin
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
  assign start_bank_o = start_bank_q;

  // Fields read only in part
  logic unused_pick;
  assign unused_pick = ^{pick, pro_age_q};

  // Invariants
  `RHM_ASSERT_HANDSHAKE(vref_job_hs, vref_job_valid_o, vref_job_ready_i, vref_job_o)
  `RHM_ASSERT_HANDSHAKE(quar_job_hs, quar_job_valid_o, quar_job_ready_i, quar_job_o)
  `RHM_ASSERT_HANDSHAKE(dec_rcc_hs, dec_rcc_valid_o, dec_rcc_ready_i, dec_rcc_o)
  `RHM_ASSERT_HANDSHAKE(dec_gct_hs, dec_gct_valid_o, dec_gct_ready_i, dec_gct_o)
  `RHM_ASSERT_KNOWN(vref_valid_known, vref_job_valid_o)
  `RHM_ASSERT_IMPLY(dispatch_bank_free, dispatch,
                    jobs_i[bank_index_t'(job.bank)] < jobs_t'(JOBS_PER_BANK))
  `RHM_ASSERT_IMPLY(dispatch_due_first, dispatch && job.proactive, !pick_is_due)
  `RHM_ASSERT_IMPLY(dispatch_one_removal, dispatch, !remove_valid_q)
  `RHM_ASSERT_IMPLY(start_bank_decoded, dispatch_q, $onehot(start_bank_q))

endmodule
