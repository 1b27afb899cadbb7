// Victim refresh engine
//
// A job names an aggressor row. We map it to physical adjacency through the
// rank's swizzle, take the neighbors at distance 1 (and 2 with blast radius 2)
// that lie inside the bank, map them back to logical rows and issue one
// refresh-row injection per victim, inner victims first, against the rank's
// injection credits. Jobs of table rows come on a port of their own, have ids
// above JOB_SLOTS, their own credits and the injection register first, so
// they never wait behind refreshes that wait on the row-count cache. A job
// retires once each of its refresh ACTs has been seen on the observed stream;
// the job table is indexed by job id.
`include "rhm_assert.svh"

module rhm_vref
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Observed commands
    input logic obs_valid_i,
    input obs_t obs_i,

    // Thresholds and static configuration
    input thr_t        thr_i,
    input static_cfg_t cfg_i,

    // Jobs from the queue, table rows apart
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  mit_job_t job_i,
    input  logic     table_job_valid_i,
    output logic     table_job_ready_o,
    input  mit_job_t table_job_i,
    output logic     done_valid_o,
    output job_id_t  done_id_o,

    // Injection port
    output logic inj_valid_o,
    input  logic inj_ready_i,
    output inj_t inj_o,

    // Injection ACTs still held by the tracker per rank, all and those to exact rows
    input evt_cnt_t [NUM_RANKS-1:0] fifo_inj_i,
    input evt_cnt_t [NUM_RANKS-1:0] fifo_inj_exact_i,

    output stat_vec_t stat_o
);

  localparam int unsigned VICTIMS = 2 * BLAST_MAX;
  localparam int unsigned VIC_W = $clog2(VICTIMS);
  localparam int unsigned MATCHES = ALL_JOB_SLOTS * VICTIMS;
  localparam int unsigned MATCH_W = $clog2(MATCHES);
  localparam int unsigned CREDIT_W = $clog2(INJ_CREDITS + TABLE_INJ_CREDITS + 1) + 1;
  localparam int unsigned SUM_W = EVT_CNT_W + 2;

  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [SUM_W-1:0] credit_sum_t;
  typedef logic [ROW_W:0] wide_row_t;

  typedef struct packed {
    logic valid;
    logic ready;
    bank_addr_t bank;
    row_t [VICTIMS-1:0] row;
    logic [VICTIMS-1:0] present;
    logic [VICTIMS-1:0] issued;
    logic [VICTIMS-1:0] seen;
  } job_entry_t;

  // Swizzle inverse per rank, rebuilt every cycle from the static registers
  bit_idx_t [NUM_RANKS-1:0][ROW_W-1:0] inverse_q;

  always_ff @(posedge clk_i) begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int bit_pos = 0; bit_pos < ROW_W; bit_pos++) begin
        inverse_q[rank][cfg_i.swizzle[rank].perm[bit_pos]] <= bit_idx_t'(bit_pos);
      end
    end
  end

  // Intake, physical aggressor and its neighbors
  logic intake_valid_q;
  mit_job_t intake_q;
  logic physical_valid_q;
  job_id_t physical_id_q;
  bank_addr_t physical_bank_q;
  row_t physical_row_q;
  logic neighbor_valid_q;
  job_id_t neighbor_id_q;
  bank_addr_t neighbor_bank_q;
  row_t [VICTIMS-1:0] neighbor_row_q;
  logic [VICTIMS-1:0] neighbor_present_q;
  logic ready_q;
  wide_row_t [VICTIMS-1:0] candidate;
  logic [VICTIMS-1:0] candidate_present;
  bank_addr_t intake_bank;

  // A table job takes the intake first
  assign table_job_ready_o = ready_q;
  assign job_ready_o = ready_q && !table_job_valid_i;
  assign intake_bank = bank_addr_t'(intake_q.bank);

  // Victim order: distance 1 below and above, then distance 2
  always_comb begin
    candidate[0] = {1'b0, physical_row_q} - wide_row_t'(1);
    candidate[1] = {1'b0, physical_row_q} + wide_row_t'(1);
    candidate[2] = {1'b0, physical_row_q} - wide_row_t'(2);
    candidate[3] = {1'b0, physical_row_q} + wide_row_t'(2);
    for (int victim = 0; victim < VICTIMS; victim++) begin
      candidate_present[victim] = !candidate[victim][ROW_W];
    end
    if (!thr_i.blast2) begin
      candidate_present[3:2] = 2'b00;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q          <= 1'b0;
      intake_valid_q   <= 1'b0;
      physical_valid_q <= 1'b0;
      neighbor_valid_q <= 1'b0;
    end else begin
      ready_q          <= 1'b1;
      intake_valid_q   <= (job_valid_i || table_job_valid_i) && ready_q;
      physical_valid_q <= intake_valid_q;
      neighbor_valid_q <= physical_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_job_valid_i && ready_q) begin
      intake_q <= table_job_i;
    end else if (job_valid_i && ready_q) begin
      intake_q <= job_i;
    end
    if (intake_valid_q) begin
      physical_id_q   <= intake_q.id;
      physical_bank_q <= intake_bank;
      physical_row_q  <= swizzle_to_physical(intake_q.row, cfg_i.swizzle[intake_bank.rank]);
    end
    if (physical_valid_q) begin
      neighbor_id_q   <= physical_id_q;
      neighbor_bank_q <= physical_bank_q;
      for (int victim = 0; victim < VICTIMS; victim++) begin
        neighbor_row_q[victim] <= candidate[victim][ROW_W-1:0];
      end
      neighbor_present_q <= candidate_present;
    end
  end

  // Job table
  job_entry_t [ALL_JOB_SLOTS-1:0] table_d, table_q;

  // Injection credits, per rank and lane (0 other jobs, 1 table rows)
  credit_t [1:0][NUM_RANKS-1:0] inflight_d, inflight_q;
  logic [1:0][NUM_RANKS-1:0] inject_seen_q;
  logic [1:0][NUM_RANKS-1:0] credit_ok_d, credit_ok_q;

  // Issue choice: next victim of each job, round robin over jobs
  logic inj_valid_q;
  inj_t inj_q;
  logic out_free;
  logic [ALL_JOB_SLOTS-1:0] issue_ready;
  logic [ALL_JOB_SLOTS-1:0] issue_upper;
  logic [ALL_JOB_SLOTS-1:0] issue_pick;
  logic [ALL_JOB_SLOTS-1:0] issue_grant;
  logic [ALL_JOB_SLOTS-1:0][VIC_W-1:0] issue_victim;
  logic [ALL_JOB_SLOTS-1:0] table_lane;
  logic issue_fire;
  logic issue_table;
  job_id_t issue_id;
  inj_t issue_inj;
  job_id_t issue_pointer_q;

  assign out_free = !inj_valid_q || inj_ready_i;
  assign inj_valid_o = inj_valid_q;
  assign inj_o = inj_q;

  always_comb begin
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      table_lane[slot]   = slot >= JOB_SLOTS;
      issue_ready[slot]  = 1'b0;
      issue_victim[slot] = '0;
      for (int victim = VICTIMS - 1; victim >= 0; victim--) begin
        if (table_q[slot].present[victim] && !table_q[slot].issued[victim]) begin
          issue_ready[slot]  = 1'b1;
          issue_victim[slot] = VIC_W'(victim);
        end
      end
      issue_ready[slot] = issue_ready[slot] && table_q[slot].valid &&
          credit_ok_q[table_lane[slot]][table_q[slot].bank.rank];
      issue_upper[slot] = issue_ready[slot] && (job_id_t'(slot) >= issue_pointer_q);
    end

    // Table jobs first. Round robin: the lowest ready slot at or above the
    // pointer, else the lowest.
    issue_table = (issue_ready & table_lane) != '0;
    if (issue_table) begin
      issue_pick = ((issue_upper & table_lane) != '0) ? (issue_upper & table_lane) :
          (issue_ready & table_lane);
    end else begin
      issue_pick = (issue_upper != '0) ? issue_upper : issue_ready;
    end
    issue_grant = '0;
    for (int slot = ALL_JOB_SLOTS - 1; slot >= 0; slot--) begin
      if (issue_pick[slot]) begin
        issue_grant = '0;
        issue_grant[slot] = 1'b1;
      end
    end
    issue_fire = out_free && (issue_ready != '0);

    issue_id   = '0;
    issue_inj  = '0;
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      if (issue_grant[slot]) begin
        issue_id |= job_id_t'(slot);
        issue_inj.rank |= table_q[slot].bank.rank;
        issue_inj.bg |= table_q[slot].bank.bg;
        issue_inj.ba |= table_q[slot].bank.ba;
        issue_inj.row |= table_q[slot].row[issue_victim[slot]];
      end
    end
    issue_inj.kind = INJ_REF_ROW;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_valid_q     <= 1'b0;
      issue_pointer_q <= '0;
    end else begin
      if (out_free) begin
        inj_valid_q <= issue_fire;
      end
      if (issue_fire) begin
        issue_pointer_q <= (32'(issue_id) == ALL_JOB_SLOTS - 1) ? '0 : issue_id + job_id_t'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      inj_q <= issue_inj;
    end
  end

  // Refresh ACTs seen: match one issued, unseen victim per ACT
  logic obs_inject_q;
  obs_t obs_q;
  logic [MATCHES-1:0] address_match_q;
  logic [MATCHES-1:0] match;
  logic match_fire;
  logic [MATCH_W-1:0] match_index;
  logic match_table;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_inject_q <= 1'b0;
    end else begin
      obs_inject_q <= obs_valid_i && obs_i.cmd == CMD_ACT && obs_i.src == SRC_INJECT;
    end
  end

  // The address compare is registered with the command, so the priority pick
  // behind it has the cycle. An entry written in the cycle of the compare has
  // no victim issued yet, so its stale compare is never used.
  always_ff @(posedge clk_i) begin
    if (obs_valid_i) begin
      obs_q <= obs_i;
      for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
        for (int victim = 0; victim < VICTIMS; victim++) begin
          address_match_q[slot*VICTIMS+victim] <= table_q[slot].bank.rank == obs_i.rank &&
              table_q[slot].bank.bg == obs_i.bg && table_q[slot].bank.ba == obs_i.ba &&
              table_q[slot].row[victim] == obs_i.row;
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      for (int victim = 0; victim < VICTIMS; victim++) begin
        match[slot*VICTIMS+victim] = obs_inject_q && table_q[slot].valid &&
            table_q[slot].issued[victim] && !table_q[slot].seen[victim] &&
            address_match_q[slot*VICTIMS+victim];
      end
    end
    match_fire  = |match;
    match_index = '0;
    for (int index = MATCHES - 1; index >= 0; index--) begin
      if (match[index]) begin
        match_index = MATCH_W'(index);
      end
    end
    match_table = 32'(match_index[MATCH_W-1:VIC_W]) >= JOB_SLOTS;
  end

  // Retirement
  logic [ALL_JOB_SLOTS-1:0] complete;
  logic retire_fire;
  job_id_t retire_id;
  logic done_valid_q;
  job_id_t done_id_q;

  always_comb begin
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      complete[slot] = table_q[slot].valid && table_q[slot].ready &&
          ((table_q[slot].present & ~table_q[slot].seen) == '0);
    end
    retire_fire = |complete;
    retire_id   = '0;
    for (int slot = ALL_JOB_SLOTS - 1; slot >= 0; slot--) begin
      if (complete[slot]) begin
        retire_id = job_id_t'(slot);
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_id_o = done_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_id_q    <= '0;
    end else begin
      done_valid_q <= retire_fire;
      done_id_q    <= retire_id;
    end
  end

  // Table update
  always_comb begin
    table_d = table_q;

    if (neighbor_valid_q) begin
      table_d[neighbor_id_q].valid   = 1'b1;
      table_d[neighbor_id_q].ready   = 1'b0;
      table_d[neighbor_id_q].bank    = neighbor_bank_q;
      table_d[neighbor_id_q].present = neighbor_present_q;
      table_d[neighbor_id_q].issued  = '0;
      table_d[neighbor_id_q].seen    = '0;
      for (int victim = 0; victim < VICTIMS; victim++) begin
        table_d[neighbor_id_q].row[victim] = swizzle_to_logical(
          neighbor_row_q[victim],
          cfg_i.swizzle[neighbor_bank_q.rank].xor_mask,
          inverse_q[neighbor_bank_q.rank]
        );
      end
    end

    // Ready one cycle after the write, so no victim is issued from a half-written entry
    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      if (table_q[slot].valid && !(neighbor_valid_q && neighbor_id_q == job_id_t'(slot))) begin
        table_d[slot].ready = 1'b1;
      end
    end

    for (int slot = 0; slot < ALL_JOB_SLOTS; slot++) begin
      if (issue_fire && issue_grant[slot]) begin
        table_d[slot].issued[issue_victim[slot]] = 1'b1;
      end
    end

    if (match_fire) begin
      table_d[match_index[MATCH_W-1:VIC_W]].seen[match_index[VIC_W-1:0]] = 1'b1;
    end

    if (retire_fire) begin
      table_d[retire_id].valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
    end else begin
      table_q <= table_d;
    end
  end

  // Credit counts; an injection leaves ours three cycles after its ACT is
  // observed. The credit check is registered, so it compares our next count
  // with this cycle's tracker count, prepared for both outcomes of the issue.
  // The tracker counts an ACT from the cycle it is observed, so the check
  // sees every injection in at least one of the two counts. Other jobs count
  // every injected ACT the tracker holds, table jobs only those to exact rows,
  // which never wait on the row-count cache.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        credit_t     kept;
        credit_sum_t used;
        credit_sum_t limit;
        logic        issued;
        kept = inflight_q[lane][rank];
        if (inject_seen_q[lane][rank] && kept != '0) begin
          kept = kept - credit_t'(1);
        end
        issued = issue_fire && (issue_table == lane[0]) && (issue_inj.rank == rank_t'(rank));
        inflight_d[lane][rank] = issued ? kept + credit_t'(1) : kept;
        used = credit_sum_t'(kept) +
            (lane == 0 ? credit_sum_t'(fifo_inj_i[rank]) : credit_sum_t'(fifo_inj_exact_i[rank]));
        limit = credit_sum_t'(lane == 0 ? INJ_CREDITS : TABLE_INJ_CREDITS);
        credit_ok_d[lane][rank] = issued ? (used + credit_sum_t'(1) < limit) : (used < limit);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q    <= '0;
      inject_seen_q <= '0;
      credit_ok_q   <= '0;
    end else begin
      inflight_q  <= inflight_d;
      credit_ok_q <= credit_ok_d;
      for (int lane = 0; lane < 2; lane++) begin
        for (int rank = 0; rank < NUM_RANKS; rank++) begin
          inject_seen_q[lane][rank] <= match_fire && (match_table == lane[0]) &&
              obs_q.rank == rank_t'(rank);
        end
      end
    end
  end

  assign stat_o = '0;

  // Only the swizzles, the blast radius and the job's address are read
  logic unused_fields;
  assign unused_fields = ^{thr_i, cfg_i, intake_q, obs_q};

  // Invariants
  `RHM_ASSERT_HANDSHAKE(inj_hs, inj_valid_o, inj_ready_i, inj_o)
  `RHM_ASSERT_KNOWN(inj_valid_known, inj_valid_o)
  `RHM_ASSERT_KNOWN(done_valid_known, done_valid_o)
  `RHM_ASSERT_KNOWN(job_ready_known, job_ready_o)
  `RHM_ASSERT_IMPLY(
      job_id_free, job_valid_i && job_ready_o,
      !table_q[job_i.id].valid && !(intake_valid_q && intake_q.id == job_i.id) && !(physical_valid_q && physical_id_q == job_i.id) && !(neighbor_valid_q && neighbor_id_q == job_i.id))
  `RHM_ASSERT_IMPLY(
      table_job_id_free, table_job_valid_i && table_job_ready_o,
      !table_q[table_job_i.id].valid && !(intake_valid_q && intake_q.id == table_job_i.id) && !(physical_valid_q && physical_id_q == table_job_i.id) && !(neighbor_valid_q && neighbor_id_q == table_job_i.id))
  `RHM_ASSERT_IMPLY(job_is_vref, job_valid_i && job_ready_o, job_i.kind == MIT_VREF)
  `RHM_ASSERT_IMPLY(job_lane, job_valid_i && job_ready_o, 32'(job_i.id) < JOB_SLOTS)
  `RHM_ASSERT_IMPLY(table_job_lane, table_job_valid_i && table_job_ready_o,
                    32'(table_job_i.id) >= JOB_SLOTS && table_job_i.table_row)
  for (genvar slot = 0; slot < ALL_JOB_SLOTS; slot++) begin : g_match_check
    for (genvar victim = 0; victim < VICTIMS; victim++) begin : g_victim
      `RHM_ASSERT_IMPLY(address_match_current, obs_inject_q && table_q[slot].issued[victim],
                        address_match_q[slot*VICTIMS+victim] == (table_q[slot].bank.rank == obs_q.rank && table_q[slot].bank.bg == obs_q.bg && table_q[slot].bank.ba == obs_q.ba && table_q[slot].row[victim] == obs_q.row))
    end
  end
  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_credit_check
    `RHM_ASSERT(credit_bound, inflight_q[0][rank] <= credit_t'(INJ_CREDITS))
    `RHM_ASSERT(table_credit_bound, inflight_q[1][rank] <= credit_t'(TABLE_INJ_CREDITS))
  end

endmodule
