// Metadata line port, the only path from the block to DRAM
//
// Every client has an input register and a head register. A head is checked
// against its client's regions and the outstanding lines in the cycle after
// it loads, and from then on it is granted by round robin once its line is
// free, its table row is not due, its rank has a credit, a tag is free and no
// other client holds a burst on its bank. Responses come back out of order by
// tag and go to the owning client. A request that times out keeps its tag and
// line as a zombie until its late response arrives or the front end is known
// to hold nothing of ours, so a late write can never land after a newer one.
// Only the zombie's own line waits, and other lines keep issuing.
`include "rhm_assert.svh"

module rhm_meta
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input static_cfg_t cfg_i,

    // Clients
    input  logic       [NUM_META_CLIENTS-1:0] creq_valid_i,
    output logic       [NUM_META_CLIENTS-1:0] creq_ready_o,
    input  meta_creq_t [NUM_META_CLIENTS-1:0] creq_i,
    output logic       [NUM_META_CLIENTS-1:0] crsp_valid_o,
    input  logic       [NUM_META_CLIENTS-1:0] crsp_ready_i,
    output meta_crsp_t [NUM_META_CLIENTS-1:0] crsp_o,

    // Front end
    output logic      meta_req_valid_o,
    input  logic      meta_req_ready_i,
    output meta_req_t meta_req_o,
    input  logic      meta_rsp_valid_i,
    output logic      meta_rsp_ready_o,
    input  meta_rsp_t meta_rsp_i,
    input  logic      meta_idle_i,

    // Credits and due table rows
    input  evt_cnt_t  [NUM_RANKS-1:0] fifo_meta_i,
    output logic                      due_query_valid_o,
    output row_addr_t                 due_query_o,
    input  logic                      due_hit_i,

    output err_vec_t  err_o,
    output stat_vec_t stat_o
);

  localparam int unsigned NC = NUM_META_CLIENTS;
  localparam int unsigned CLIENT_W = clog2_min1(NC);
  localparam int unsigned STAMP_W = 17;
  localparam int unsigned BOUND_W = ROW_W + 1;
  localparam int unsigned OPEN_W = META_TAG_W + 1;
  localparam int unsigned ROOM_W = clog2_min1(META_CREDITS + 1);
  localparam int unsigned CMP_W = (ROOM_W > EVT_CNT_W ? ROOM_W : EVT_CNT_W);
  localparam int unsigned RANGES = 2;
  localparam int unsigned QUIET_W = 2;
  localparam logic [QUIET_W-1:0] QUIET_CYCLES = 2'd2;

  typedef logic [META_TAG_W-1:0] tag_t;
  typedef logic [CLIENT_W-1:0] client_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [BOUND_W-1:0] bound_t;
  typedef logic [OPEN_W-1:0] open_cnt_t;
  typedef logic [ROOM_W-1:0] room_t;
  typedef logic [CMP_W-1:0] cmp_t;

  typedef struct packed {
    line_addr_t line;
    client_t client;
    logic [META_CTAG_W-1:0] ctag;
    stamp_t stamp;
    logic opens;
  } entry_t;

  // One tag on its way through the time-out scan
  typedef struct packed {
    logic same;
    tag_t tag;
    client_t client;
    logic [META_CTAG_W-1:0] ctag;
    rank_t rank;
    logic opens;
    stamp_t age;
    logic expired;
    logic zombie;
    logic dead;
  } scan_t;

  // Credits left on a rank with a given number of requests in flight
  function automatic room_t credit_room(open_cnt_t count);
    if (count >= open_cnt_t'(META_CREDITS)) begin
      return '0;
    end
    return room_t'(open_cnt_t'(META_CREDITS) - count);
  endfunction

  function automatic bound_t offset_row(row_t base, bound_t offset);
    return bound_t'(base) + offset;
  endfunction

  function automatic bank_t bank_of_line(rank_t rank, bg_t bg, ba_t ba);
    return bank_of(rank, bg, ba);
  endfunction

  function automatic logic [NC-1:0] round_robin(logic [NC-1:0] request, client_t first);
    logic [NC-1:0] chosen;
    client_t index;
    chosen = '0;
    for (int unsigned offset = 0; offset < NC; offset++) begin
      index = first + client_t'(offset);
      if (request[index] && (chosen == '0)) begin
        chosen[index] = 1'b1;
      end
    end
    return chosen;
  endfunction

  function automatic client_t client_index(logic [NC-1:0] onehot);
    client_t index;
    index = '0;
    for (int unsigned client = 0; client < NC; client++) begin
      if (onehot[client]) begin
        index = client_t'(client);
      end
    end
    return index;
  endfunction

  // Out of reset
  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Region bounds and time-out, one register stage after the static configuration
  bound_t [NC-1:0][RANGES-1:0] region_lo_q;
  bound_t [NC-1:0][RANGES-1:0] region_hi_q;
  bound_t table_lo_q;
  bound_t table_hi_q;
  stamp_t timeout_q;
  logic timeout_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_lo_q  <= '0;
      region_hi_q  <= '0;
      table_lo_q   <= '0;
      table_hi_q   <= '0;
      timeout_q    <= '0;
      timeout_en_q <= 1'b0;
    end else begin
      timeout_q <= stamp_t'(cfg_i.meta_timeout);
      timeout_en_q <= cfg_i.meta_timeout != '0;
      table_lo_q <= bound_t'(cfg_i.table_base);
      table_hi_q <= offset_row(cfg_i.table_base, bound_t'(TABLE_ROWS));

      region_lo_q[CLIENT_RCC][0] <= offset_row(cfg_i.table_base, bound_t'(RCT_ROW_OFFSET));
      region_hi_q[CLIENT_RCC][0] <= offset_row(
          cfg_i.table_base, bound_t'(RCT_ROW_OFFSET + RCT_DRAM_ROWS)
      );
      region_lo_q[CLIENT_RCC][1] <= '0;
      region_hi_q[CLIENT_RCC][1] <= '0;

      region_lo_q[CLIENT_WALK][0] <= offset_row(cfg_i.table_base, bound_t'(FPT_ROW_OFFSET));
      region_hi_q[CLIENT_WALK][0] <= offset_row(
          cfg_i.table_base, bound_t'(FPT_ROW_OFFSET + 2 * FPT_DRAM_ROWS)
      );
      region_lo_q[CLIENT_WALK][1] <= '0;
      region_hi_q[CLIENT_WALK][1] <= '0;

      // Home rows and both quarantine halves form one range from row 0
      region_lo_q[CLIENT_COPY][0] <= '0;
      region_hi_q[CLIENT_COPY][0] <= offset_row(cfg_i.quar_base, bound_t'(2 * QUAR_ROWS_PER_HALF));
      region_lo_q[CLIENT_COPY][1] <= offset_row(cfg_i.table_base, bound_t'(FPT_ROW_OFFSET));
      region_hi_q[CLIENT_COPY][1] <= offset_row(cfg_i.table_base, bound_t'(TABLE_ROWS_USED));

      region_lo_q[CLIENT_INIT][0] <= bound_t'(cfg_i.table_base);
      region_hi_q[CLIENT_INIT][0] <= offset_row(cfg_i.table_base, bound_t'(TABLE_ROWS));
      region_lo_q[CLIENT_INIT][1] <= '0;
      region_hi_q[CLIENT_INIT][1] <= '0;
    end
  end

  // Tag table
  logic [META_TAGS-1:0] ent_valid_q;
  logic [META_TAGS-1:0] ent_zombie_q;
  entry_t [META_TAGS-1:0] ent_q;
  tag_t free_tag_q;
  logic free_avail_q;
  open_cnt_t [NUM_RANKS-1:0] open_cnt_q;
  room_t [NUM_RANKS-1:0] room_q;
  logic [NUM_RANKS-1:0] credit_hint_q;
  stamp_t now_q;

  // Issue control
  logic startup_q;
  logic [META_TAGS-1:0] dead_q;
  logic [QUIET_W-1:0] quiet_q;
  logic port_quiet;

  // Client heads
  logic [NC-1:0] in_valid_q;
  meta_creq_t [NC-1:0] in_q;
  logic [NC-1:0] head_valid_q;
  meta_creq_t [NC-1:0] head_q;
  logic [NC-1:0] checked_q;
  logic [NC-1:0] region_ok_q;
  logic [NC-1:0] table_row_q;
  logic [NC-1:0] conflict_q;
  logic [NC-1:0] due_clear_q;
  logic [NC-1:0] lock_valid_q;
  bank_t [NC-1:0] lock_bank_q;
  client_t grant_ptr_q;
  client_t due_ptr_q;
  logic due_asked_q;
  client_t due_client_q;
  logic alloc_valid_q;
  tag_t alloc_tag_q;
  entry_t alloc_q;
  logic [META_TAGS-1:0] ent_written;

  logic [NC-1:0] accept;
  logic [NC-1:0] head_free;
  logic [NC-1:0] head_load;
  logic [NC-1:0] head_pop;
  logic [NC-1:0] continues;
  logic [NC-1:0] region_ok_d;
  logic [NC-1:0] table_row_d;
  logic [NC-1:0] conflict_d;
  logic [NC-1:0] conflict_now;
  logic [NC-1:0] lock_blocked;
  logic [NC-1:0] due_maybe;
  logic [NC-1:0] due_relies;
  logic [NC-1:0] due_answer;
  logic [NC-1:0] credit_maybe;
  logic [NC-1:0] credit_short;
  logic [NC-1:0] grant_request;
  logic [NC-1:0] pick;
  logic [NC-1:0] veto;
  logic [NC-1:0] grant;
  logic [NC-1:0] refuse;
  logic [NC-1:0] due_need;
  logic [NC-1:0] due_pick;
  logic [NUM_RANKS-1:0] rank_credit;
  logic can_issue;
  logic picked;
  logic pick_vetoed;
  logic granted;
  client_t grant_client;
  meta_creq_t grant_req;

  // Issue registers
  logic issue_ready;
  logic issue_free;
  logic issue_valid_q;
  logic skid_valid_q;
  logic issue_ready_q;
  meta_req_t issue_req;
  meta_req_t issue_q;
  meta_req_t skid_q;

  // Responses
  logic rsp_valid;
  logic rsp_ready;
  meta_rsp_t rsp;
  tag_t rsp_tag;
  entry_t rsp_entry;
  logic rsp_known;
  logic rsp_live;
  logic rsp_deliver;
  logic rsp_drop;
  logic rsp_free;
  logic [NC-1:0] out_free;

  // Time-out scan
  tag_t scan_tag_q;
  scan_t scan1_q;
  scan_t scan2_q;
  scan_t scan3_q;
  logic scan_now;
  logic scan_same_rsp;
  logic timeout_fire;
  logic drain_free;

  // Client responses
  logic [NC-1:0] crsp_valid_q;
  meta_crsp_t [NC-1:0] crsp_q;

  err_vec_t err_d;
  err_vec_t err_q;
  stat_vec_t stat_d;
  stat_vec_t stat_q;

  // Credits per rank. The room left by the requests in flight is kept in a
  // register, so the FIFO level meets only one short compare.
  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_credit
    assign rank_credit[rank] = cmp_t'(fifo_meta_i[rank]) < cmp_t'(room_q[rank]);
  end

  // Per-client input, head and checks
  for (genvar client = 0; client < NC; client++) begin : g_client
    line_addr_t line;
    bound_t row;
    logic [META_TAGS-1:0] line_match;
    logic [NC-1:0] lock_hit;

    assign line = head_q[client].addr;
    assign row = bound_t'(line.row);
    assign continues[client] = (head_q[client].burst == BURST_NEXT) ||
        (head_q[client].burst == BURST_LAST);

    assign creq_ready_o[client] = run_q && !in_valid_q[client];
    assign accept[client] = creq_valid_i[client] && creq_ready_o[client];
    assign head_free[client] = !head_valid_q[client] || head_pop[client];
    assign head_load[client] = head_free[client] && (in_valid_q[client] || accept[client]);

    always_comb begin
      region_ok_d[client] = 1'b0;
      for (int unsigned range = 0; range < RANGES; range++) begin
        if ((row >= region_lo_q[client][range]) && (row < region_hi_q[client][range])) begin
          region_ok_d[client] = 1'b1;
        end
      end
    end

    assign table_row_d[client] = (row >= table_lo_q) && (row < table_hi_q);

    for (genvar tag = 0; tag < META_TAGS; tag++) begin : g_match
      assign line_match[tag] = ent_written[tag] && (ent_q[tag].line == line);
    end

    // The table holds a granted entry only from the second cycle after the
    // grant, so both compares also look at the entry still on its way
    assign conflict_d[client]   = |line_match || (alloc_valid_q && (alloc_q.line == line));
    assign conflict_now[client] = conflict_q[client] || (alloc_valid_q && (alloc_q.line == line));

    for (genvar other = 0; other < NC; other++) begin : g_lock
      if (other == client) begin : g_own
        assign lock_hit[other] = 1'b0;
      end else begin : g_other
        assign lock_hit[other] = lock_valid_q[other] && (lock_bank_q[other] == bank_of_line(
            line.rank, line.bg, line.ba
        ));
      end
    end
    assign lock_blocked[client] = |lock_hit;

    // The due answer and the FIFO level arrive late, so the pick assumes a
    // clear answer and last cycle's level, and a wrong guess vetoes the grant
    assign due_answer[client] = due_asked_q && (due_client_q == client_t'(client));
    assign due_relies[client] = !continues[client] && table_row_q[client] && !due_clear_q[client];
    assign due_maybe[client] = !due_relies[client] || due_answer[client];
    assign credit_maybe[client] = continues[client] || credit_hint_q[line.rank];
    assign credit_short[client] = !continues[client] && !rank_credit[line.rank];
    assign veto[client] = (due_relies[client] && due_hit_i) || credit_short[client];

    assign grant_request[client] = head_valid_q[client] && checked_q[client] &&
        region_ok_q[client] && !conflict_now[client] && due_maybe[client] &&
        credit_maybe[client] && !lock_blocked[client];

    assign due_need[client] = head_valid_q[client] && !continues[client] &&
        (!checked_q[client] || (region_ok_q[client] && table_row_q[client]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_valid_q[client]   <= 1'b0;
        head_valid_q[client] <= 1'b0;
        checked_q[client]    <= 1'b0;
        region_ok_q[client]  <= 1'b0;
        table_row_q[client]  <= 1'b0;
        conflict_q[client]   <= 1'b0;
        due_clear_q[client]  <= 1'b0;
        lock_valid_q[client] <= 1'b0;
        lock_bank_q[client]  <= '0;
      end else begin
        in_valid_q[client] <= in_valid_q[client] ? !head_free[client] :
            (accept[client] && !head_free[client]);
        head_valid_q[client] <= head_load[client] || (head_valid_q[client] && !head_pop[client]);
        checked_q[client] <= head_valid_q[client] && !head_pop[client];
        region_ok_q[client] <= region_ok_d[client];
        table_row_q[client] <= table_row_d[client];
        conflict_q[client] <= conflict_d[client];

        if (!head_valid_q[client] || head_pop[client]) begin
          due_clear_q[client] <= 1'b0;
        end else if (due_answer[client]) begin
          due_clear_q[client] <= !due_hit_i;
        end

        // Burst lock on the bank from FIRST to LAST
        if (grant[client] && (head_q[client].burst == BURST_FIRST)) begin
          lock_valid_q[client] <= 1'b1;
          lock_bank_q[client]  <= bank_of_line(line.rank, line.bg, line.ba);
        end else if (head_pop[client] && (head_q[client].burst == BURST_LAST)) begin
          lock_valid_q[client] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (accept[client]) begin
        in_q[client] <= creq_i[client];
      end
      if (head_load[client]) begin
        head_q[client] <= in_valid_q[client] ? in_q[client] : creq_i[client];
      end
    end
  end

  // Due-row query, one client per cycle, answered in the next
  assign due_pick = round_robin(due_need, due_ptr_q);
  assign due_query_valid_o = |due_need;

  line_addr_t due_line;

  assign due_line = head_q[client_index(due_pick)].addr;
  assign due_query_o = '{
          rank: due_line.rank,
          bg: due_line.bg,
          ba: due_line.ba,
          row: due_line.row
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_asked_q  <= 1'b0;
      due_client_q <= '0;
      due_ptr_q    <= '0;
    end else begin
      due_asked_q  <= |(due_pick & ~head_pop);
      due_client_q <= client_index(due_pick);
      if (|due_need) begin
        due_ptr_q <= client_index(due_pick) + 1'b1;
      end
    end
  end

  // Grant and refusal
  assign can_issue = run_q && !startup_q && free_avail_q && issue_ready;
  assign pick = can_issue ? round_robin(grant_request, grant_ptr_q) : '0;
  assign picked = |pick;
  assign pick_vetoed = |(pick & veto);
  assign grant = pick & ~veto;
  assign granted = |grant;
  assign grant_client = client_index(pick);

  // Picked head, zero when none is picked
  always_comb begin
    grant_req = '0;
    for (int unsigned client = 0; client < NC; client++) begin
      grant_req |= pick[client] ? head_q[client] : '0;
    end
  end

  // One refusal per cycle, so that every refusal gets its own report pulse
  logic [NC-1:0] refuse_ready;

  assign refuse = round_robin(refuse_ready, grant_ptr_q);

  // Refusals and time-outs wait for an empty response register rather than
  // look at crsp_ready_i, which arrives late
  for (genvar client = 0; client < NC; client++) begin : g_refuse
    assign refuse_ready[client] = head_valid_q[client] && checked_q[client] &&
        !region_ok_q[client] && !crsp_valid_q[client] &&
        !(rsp_live && (rsp_entry.client == client_t'(client))) &&
        !(timeout_fire && (scan3_q.client == client_t'(client)));
  end

  assign head_pop = grant | refuse;

  always_comb begin
    issue_req = '{
        op: grant_req.op,
        addr: grant_req.addr,
        data: grant_req.data,
        mask: grant_req.mask,
        poison: grant_req.poison,
        burst: grant_req.burst,
        tag: free_tag_q
    };
  end

  // Issue register with a skid register behind it. Their data load in every
  // cycle they are free, from the picked head or zero, and only the valid
  // bits see the grant, so the late veto stays off the wide load enables.
  assign issue_free  = !issue_valid_q || meta_req_ready_i;
  assign issue_ready = issue_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      skid_valid_q  <= 1'b0;
      issue_ready_q <= 1'b0;
    end else if (issue_free) begin
      issue_valid_q <= skid_valid_q || granted;
      skid_valid_q  <= 1'b0;
      issue_ready_q <= 1'b1;
    end else if (granted) begin
      skid_valid_q  <= 1'b1;
      issue_ready_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_free) begin
      issue_q <= skid_valid_q ? skid_q : issue_req;
    end
    if (!issue_free && !skid_valid_q) begin
      skid_q <= issue_req;
    end
  end

  assign meta_req_valid_o = issue_valid_q;
  assign meta_req_o = issue_q;

  // Entry on its way to the tag table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_ptr_q   <= '0;
      alloc_valid_q <= 1'b0;
    end else begin
      alloc_valid_q <= granted;

      // A vetoed client also loses its turn, so a due head that is picked
      // first every cycle cannot starve the others
      if (picked) begin
        grant_ptr_q <= grant_client + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    alloc_tag_q <= free_tag_q;
    alloc_q <= '{
        line: grant_req.addr,
        client: grant_client,
        ctag: grant_req.ctag,
        stamp: now_q,
        opens: !continues[grant_client]
    };
  end

  // Tags whose entry has reached the table
  always_comb begin
    ent_written = ent_valid_q;
    if (alloc_valid_q) begin
      ent_written[alloc_tag_q] = 1'b0;
    end
  end

  // Response input
  rhm_reg_slice #(
      .WIDTH($bits(meta_rsp_t))
  ) u_rsp (
      .clk_i,
      .rst_ni,
      .in_valid_i (meta_rsp_valid_i),
      .in_ready_o (meta_rsp_ready_o),
      .in_data_i  (meta_rsp_i),
      .out_valid_o(rsp_valid),
      .out_ready_i(rsp_ready),
      .out_data_o (rsp)
  );

  for (genvar client = 0; client < NC; client++) begin : g_out_free
    assign out_free[client] = !crsp_valid_q[client] || crsp_ready_i[client];
  end

  // Responses before the front end reports idle after reset are discarded
  // without a report, because they belong to requests from before the reset.
  assign rsp_tag = rsp.tag;
  assign rsp_entry = ent_q[rsp_tag];
  assign rsp_known = ent_written[rsp_tag];
  assign rsp_live = rsp_valid && !startup_q && rsp_known && !ent_zombie_q[rsp_tag];
  assign rsp_deliver = rsp_live && out_free[rsp_entry.client];
  assign rsp_drop = rsp_valid && !rsp_live;
  assign rsp_ready = rsp_deliver || rsp_drop;
  assign rsp_free = rsp_valid && rsp_known && rsp_ready;

  // Time-out scan, one tag per cycle in four stages: read the entry, take its
  // age, compare, then fire. A freed tag stays invalid for at least one cycle
  // before it is granted again, so a tag found valid in every stage still
  // holds the entry that was read. Only a response can free a tag outside
  // the scan, so a tag that meets no response in the third and last stages
  // is still valid when it fires.
  assign scan_now = scan3_q.same;
  assign scan_same_rsp = rsp_valid && (rsp_tag == scan3_q.tag);
  assign timeout_fire = scan_now && scan3_q.expired && !scan3_q.zombie && !scan_same_rsp &&
      !crsp_valid_q[scan3_q.client] && !(rsp_live && (rsp_entry.client == scan3_q.client));
  assign drain_free = scan_now && scan3_q.dead && !scan_same_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_tag_q <= '0;
      scan1_q    <= '0;
      scan2_q    <= '0;
      scan3_q    <= '0;
      now_q      <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      scan_tag_q <= scan_tag_q + 1'b1;

      scan1_q <= '{
          same: ent_written[scan_tag_q],
          tag: scan_tag_q,
          client: ent_q[scan_tag_q].client,
          ctag: ent_q[scan_tag_q].ctag,
          rank: ent_q[scan_tag_q].line.rank,
          opens: ent_q[scan_tag_q].opens,
          age: ent_q[scan_tag_q].stamp,
          expired: 1'b0,
          zombie: 1'b0,
          dead: 1'b0
      };

      scan2_q <= scan1_q;
      scan2_q.same <= scan1_q.same && ent_valid_q[scan1_q.tag];
      scan2_q.age <= now_q - scan1_q.age;

      scan3_q <= scan2_q;
      scan3_q.same <= scan2_q.same && ent_valid_q[scan2_q.tag] &&
          !(rsp_valid && (rsp_tag == scan2_q.tag));
      scan3_q.zombie <= ent_zombie_q[scan2_q.tag];
      scan3_q.dead <= dead_q[scan2_q.tag];
      scan3_q.expired <= timeout_en_q && (scan2_q.age >= timeout_q);
    end
  end

  // Tag table update
  logic [META_TAGS-1:0] ent_valid_d;
  logic [META_TAGS-1:0] ent_zombie_d;
  logic [META_TAGS-1:0] free_mask;
  tag_t free_tag_d;
  open_cnt_t [NUM_RANKS-1:0] open_cnt_d;
  room_t [NUM_RANKS-1:0] room_d;
  logic [NUM_RANKS-1:0] credit_hint_d;

  // Requests in flight per rank. Every candidate count, its room and the
  // credit it leaves are formed from registers, and the late grant and
  // response only pick one.
  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_open
    logic pick_here;
    logic grant_here;
    logic rsp_dec;
    logic rsp_dec_q;
    logic drain_dec;
    logic [1:0] keep_step;
    logic [1:0] grow_step;
    open_cnt_t [3:0] count;
    room_t [3:0] room;
    logic [3:0] hint;

    assign pick_here = picked && !continues[grant_client] && (grant_req.addr.rank == rank_t'(rank));
    assign grant_here = pick_here && !pick_vetoed;
    assign rsp_dec = rsp_free && rsp_entry.opens && (rsp_entry.line.rank == rank_t'(rank));
    assign drain_dec = drain_free && scan3_q.opens && (scan3_q.rank == rank_t'(rank));

    for (genvar step = 0; step < 4; step++) begin : g_step
      assign count[step] = open_cnt_q[rank] + open_cnt_t'(step) - open_cnt_t'(2);
      assign room[step]  = credit_room(count[step]);
      assign hint[step]  = cmp_t'(fifo_meta_i[rank]) < cmp_t'(room[step]);
    end

    // A response takes its credit back one cycle late, because crsp_ready_i
    // arrives late and is too far from these registers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_dec_q <= 1'b0;
      end else begin
        rsp_dec_q <= rsp_dec;
      end
    end

    // The veto comes last, as the select between the two candidates
    assign keep_step = 2'd2 - 2'(rsp_dec_q) - 2'(drain_dec);
    assign grow_step = keep_step + 2'd1;
    assign open_cnt_d[rank] = grant_here ? count[grow_step] : count[keep_step];
    assign room_d[rank] = grant_here ? room[grow_step] : room[keep_step];
    assign credit_hint_d[rank] = grant_here ? hint[grow_step] : hint[keep_step];
  end

  always_comb begin
    ent_valid_d  = ent_valid_q;
    ent_zombie_d = ent_zombie_q;

    if (rsp_free) begin
      ent_valid_d[rsp_tag]  = 1'b0;
      ent_zombie_d[rsp_tag] = 1'b0;
    end
    if (drain_free) begin
      ent_valid_d[scan3_q.tag]  = 1'b0;
      ent_zombie_d[scan3_q.tag] = 1'b0;
    end
    if (timeout_fire) begin
      ent_zombie_d[scan3_q.tag] = 1'b1;
    end
    if (granted) begin
      ent_valid_d[free_tag_q] = 1'b1;
    end

    // The tag offered this cycle is left out, because it may be taken now
    free_mask = ~ent_valid_q;
    free_mask[free_tag_q] = 1'b0;
    free_tag_d = '0;
    for (int tag = META_TAGS - 1; tag >= 0; tag--) begin
      if (free_mask[tag]) begin
        free_tag_d = tag_t'(tag);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q   <= '0;
      ent_zombie_q  <= '0;
      free_tag_q    <= '0;
      free_avail_q  <= 1'b0;
      open_cnt_q    <= '0;
      room_q        <= '0;
      credit_hint_q <= '0;
    end else begin
      ent_valid_q   <= ent_valid_d;
      ent_zombie_q  <= ent_zombie_d;
      free_tag_q    <= free_tag_d;
      free_avail_q  <= |free_mask;
      open_cnt_q    <= open_cnt_d;
      room_q        <= room_d;
      credit_hint_q <= credit_hint_d;
    end
  end

  // Entries are written one cycle after the grant from alloc_q, because the
  // grant is too late to fan out to every write enable of the table
  always_ff @(posedge clk_i) begin
    if (alloc_valid_q) begin
      ent_q[alloc_tag_q] <= alloc_q;
    end
  end

  // Start-up and dead zombies. Once nothing has left the issue slice for
  // QUIET_CYCLES, the front end reports idle and no response waits in our
  // input register, every zombie of that moment can never be answered. Those
  // are marked dead and freed as the scan passes them. Zombies made later
  // wait for the next such moment.
  assign port_quiet = !meta_req_valid_o && (quiet_q == QUIET_CYCLES) && meta_idle_i && !rsp_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      startup_q <= 1'b1;
      quiet_q   <= '0;
      dead_q    <= '0;
    end else begin
      if (meta_idle_i) begin
        startup_q <= 1'b0;
      end

      if (meta_req_valid_o) begin
        quiet_q <= '0;
      end else if (quiet_q != QUIET_CYCLES) begin
        quiet_q <= quiet_q + 1'b1;
      end

      dead_q <= (port_quiet ? ent_zombie_q : dead_q) & ent_zombie_d;
    end
  end

  // Client responses
  for (genvar client = 0; client < NC; client++) begin : g_crsp
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        crsp_valid_q[client] <= 1'b0;
      end else if (rsp_deliver && (rsp_entry.client == client_t'(client))) begin
        crsp_valid_q[client] <= 1'b1;
      end else if (timeout_fire && (scan3_q.client == client_t'(client))) begin
        crsp_valid_q[client] <= 1'b1;
      end else if (refuse[client]) begin
        crsp_valid_q[client] <= 1'b1;
      end else if (crsp_ready_i[client]) begin
        crsp_valid_q[client] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rsp_deliver && (rsp_entry.client == client_t'(client))) begin
        crsp_q[client] <= '{
            ctag: rsp_entry.ctag,
            data: rsp.data,
            status: crsp_status_e'({1'b0, rsp.status})
        };
      end else if (timeout_fire && (scan3_q.client == client_t'(client))) begin
        crsp_q[client] <= '{ctag: scan3_q.ctag, data: '0, status: CRSP_TIMEOUT};
      end else if (refuse[client]) begin
        crsp_q[client] <= '{ctag: head_q[client].ctag, data: '0, status: CRSP_REFUSED};
      end
    end
  end

  assign crsp_valid_o = crsp_valid_q;
  assign crsp_o = crsp_q;

  // Reports
  always_comb begin
    err_d = '0;
    stat_d = '0;
    err_d[ERR_META_REGION] = |refuse;
    err_d[ERR_META_TAG] = rsp_drop && !startup_q;
    err_d[ERR_META_TIMEOUT] = timeout_fire;
    if (rsp_deliver) begin
      case (rsp.status)
        RSP_OK: stat_d[STAT_RSP_OK] = 1'b1;
        RSP_CORRECTED: stat_d[STAT_RSP_CORRECTED] = 1'b1;
        RSP_UNCORR: stat_d[STAT_RSP_UNCORR] = 1'b1;
        default: stat_d[STAT_RSP_POISONED] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q  <= '0;
      stat_q <= '0;
    end else begin
      err_q  <= err_d;
      stat_q <= stat_d;
    end
  end

  assign err_o  = err_q;
  assign stat_o = stat_q;

  // Fields read by other units only
  logic unused_ok;

  assign unused_ok = ^{cfg_i, rsp_entry.stamp, scan3_q.age, due_line.col};

  // Assertions
`ifndef RHM_NO_ASSERT
  logic [META_TAGS-1:0] grant_line_match;
  logic [NUM_RANKS-1:0][META_TAGS-1:0] open_match;

  // Table as seen with the entry on its way
  for (genvar tag = 0; tag < META_TAGS; tag++) begin : g_check
    logic on_way;
    line_addr_t line;
    logic opens;

    assign on_way = alloc_valid_q && (alloc_tag_q == tag_t'(tag));
    assign line = on_way ? alloc_q.line : ent_q[tag].line;
    assign opens = on_way ? alloc_q.opens : ent_q[tag].opens;
    assign grant_line_match[tag] = ent_valid_q[tag] && (line == grant_req.addr);
    for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
      assign open_match[rank][tag] = ent_valid_q[tag] && opens && (line.rank == rank_t'(rank));
    end
  end

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_credit_check
    `RHM_ASSERT(OpenCountMatches, open_cnt_q[rank] == open_cnt_t'($countones(open_match[rank]
                )) + open_cnt_t'(g_open[rank].rsp_dec_q))
    `RHM_ASSERT_IMPLY(CreditOnOpen,
                      granted && !continues[grant_client] && (grant_req.addr.rank == rank_t'(rank)),
                      (int'(open_cnt_q[rank]) + int'(fifo_meta_i[rank])) < int'(META_CREDITS))
  end

  for (genvar client = 0; client < NC; client++) begin : g_client_check
    `RHM_ASSERT_HANDSHAKE(CreqHandshake, creq_valid_i[client], creq_ready_o[client], creq_i[client])
    `RHM_ASSERT_HANDSHAKE(CrspHandshake, crsp_valid_o[client], crsp_ready_i[client], crsp_o[client])
    `RHM_ASSERT_KNOWN(CreqValidKnown, creq_valid_i[client])
    `RHM_ASSERT_KNOWN(CrspReadyKnown, crsp_ready_i[client])
    `RHM_ASSERT_IMPLY(
        BurstHoldsLock,
        head_valid_q[client] && checked_q[client] && region_ok_q[client] && continues[client],
        lock_valid_q[client] && (lock_bank_q[client] == bank_of_line(
        head_q[client].addr.rank, head_q[client].addr.bg, head_q[client].addr.ba)))
  end

  `RHM_ASSERT_HANDSHAKE(RspHandshake, meta_rsp_valid_i, meta_rsp_ready_o, meta_rsp_i)
  `RHM_ASSERT_KNOWN(ReqValidKnown, meta_req_valid_o)
  `RHM_ASSERT_KNOWN(RspValidKnown, meta_rsp_valid_i)
  `RHM_ASSERT_KNOWN(IdleKnown, meta_idle_i)
  `RHM_ASSERT_ONEHOT0(GrantOnehot, grant)
  `RHM_ASSERT_IMPLY(NoIssueAtStartup, granted || meta_req_valid_o, !startup_q)
  `RHM_ASSERT_IMPLY(SkidBehindIssue, skid_valid_q, issue_valid_q)
  `RHM_ASSERT_IMPLY(NoGrantIntoFullSkid, granted, !skid_valid_q)
  `RHM_ASSERT_HANDSHAKE(ReqHandshake, meta_req_valid_o, meta_req_ready_i, meta_req_o)
  `RHM_ASSERT_IMPLY(TagFree, granted, !ent_valid_q[free_tag_q])
  `RHM_ASSERT_IMPLY(OneRequestPerLine, granted, !(|grant_line_match))
  `RHM_ASSERT(ZombieIsValid, (ent_zombie_q & ~ent_valid_q) == '0)
  `RHM_ASSERT(DeadIsZombie, (dead_q & ~ent_zombie_q) == '0)
  `RHM_ASSERT_IMPLY(TimeoutIsLive, timeout_fire,
                    ent_valid_q[scan3_q.tag] && !ent_zombie_q[scan3_q.tag])
  `RHM_ASSERT_IMPLY(DrainIsDead, drain_free, ent_valid_q[scan3_q.tag] && dead_q[scan3_q.tag])
`endif

endmodule
