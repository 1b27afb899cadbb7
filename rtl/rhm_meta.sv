// Metadata line port, the only path from the block to DRAM
//
// Every client has an input register and a head register. A head is checked
// against its client's regions and the outstanding lines in the cycle after
// it loads, and from then on it is granted by round robin once its line is
// free, its table row is not due, its rank has a credit, its bank has room in
// the mitigation queue, a tag is free and no other client holds a burst on its
// bank. Responses come back out of order by
// tag and go to the owning client. A request that times out keeps its tag and
// line as a zombie until its late response arrives or the front end is known
// to hold nothing of ours, so a late write can never land after a newer one.
// Only the zombie's own line waits, and other lines keep issuing.
`include "rhm_assert.svh"

module rhm_meta
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_meta_pkg::*;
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

    // Banks whose queue has room for one more chain
    input logic [NUM_BANKS-1:0] room_i,

    output err_vec_t  err_o,
    output stat_vec_t stat_o
);

  localparam int unsigned NC = NUM_META_CLIENTS;
  localparam int unsigned OPEN_W = META_TAG_W + 1;
  localparam int unsigned ROOM_W = clog2_min1(META_CREDITS + 1);
  localparam int unsigned CMP_W = (ROOM_W > EVT_CNT_W ? ROOM_W : EVT_CNT_W);

  typedef meta_tag_t tag_t;
  typedef meta_client_t client_t;
  typedef logic [OPEN_W-1:0] open_cnt_t;
  typedef logic [ROOM_W-1:0] room_t;
  typedef logic [CMP_W-1:0] cmp_t;

  // Credits left on a rank with a given number of requests in flight
  function automatic room_t credit_room(open_cnt_t count);
    if (count >= open_cnt_t'(META_CREDITS)) begin
      return '0;
    end
    return room_t'(open_cnt_t'(META_CREDITS) - count);
  endfunction

  function automatic bank_t bank_of_line(rank_t rank, bg_t bg, ba_t ba);
    return bank_of(rank, bg, ba);
  endfunction

  // The first request at or after client first, in turn. Each client's place
  // in the turn comes from the pointer alone, so a request meets a single
  // AND-OR of the requests ahead of it rather than a chain over the turn.
  function automatic logic [NC-1:0] round_robin(logic [NC-1:0] request, client_t first);
    logic [NC-1:0] chosen;
    client_t place[NC];
    for (int unsigned client = 0; client < NC; client++) begin
      place[client] = client_t'(client) - first;
    end
    for (int unsigned client = 0; client < NC; client++) begin
      logic ahead;
      ahead = 1'b0;
      for (int unsigned other = 0; other < NC; other++) begin
        ahead |= request[other] && (place[other] < place[client]);
      end
      chosen[client] = request[client] && (32'(place[client]) < NC) && !ahead;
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

  // Tag table
  logic [META_TAGS-1:0] ent_valid;
  logic [META_TAGS-1:0] ent_zombie;
  meta_entry_t [META_TAGS-1:0] ent;
  tag_t free_tag;
  logic free_avail;
  logic startup;
  open_cnt_t [NUM_RANKS-1:0] open_cnt_q;
  room_t [NUM_RANKS-1:0] room_q;
  logic [NUM_RANKS-1:0] credit_hint_q;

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
  logic alloc_valid;
  tag_t alloc_tag;
  meta_entry_t alloc;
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
  logic [NC-1:0] alloc_same_d;
  logic [NC-1:0] alloc_same_q;
  logic [NC-1:0] lock_blocked;
  logic [NC-1:0] room_short;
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
  meta_entry_t rsp_entry;
  logic rsp_known;
  logic rsp_live;
  logic rsp_deliver;
  logic [NC-1:0] rsp_here;
  logic rsp_drop;
  logic rsp_free;
  logic [NC-1:0] out_free;

  // Time-out scan
  meta_scan_t scan;
  logic scan_expired;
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

  // Regions and table rows of the heads
  row_t [NC-1:0] head_row;

  for (genvar client = 0; client < NC; client++) begin : g_head_row
    assign head_row[client] = head_q[client].addr.row;
  end

  rhm_meta_region u_region (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .row_i      (head_row),
      .region_ok_o(region_ok_d),
      .table_row_o(table_row_d)
  );

  // Per-client input, head and checks
  for (genvar client = 0; client < NC; client++) begin : g_client
    line_addr_t line;
    logic [META_TAGS-1:0] line_match;
    logic [NC-1:0] lock_hit;

    assign line = head_q[client].addr;
    assign continues[client] = (head_q[client].burst == BURST_NEXT) ||
        (head_q[client].burst == BURST_LAST);

    assign creq_ready_o[client] = run_q && !in_valid_q[client];
    assign accept[client] = creq_valid_i[client] && creq_ready_o[client];
    assign head_free[client] = !head_valid_q[client] || head_pop[client];
    assign head_load[client] = head_free[client] && (in_valid_q[client] || accept[client]);

    for (genvar tag = 0; tag < META_TAGS; tag++) begin : g_match
      assign line_match[tag] = ent_written[tag] && (ent[tag].line == line);
    end

    // The table holds a granted entry only from the second cycle after the
    // grant, so both compares also look at the entry still on its way
    assign conflict_d[client]   = |line_match || (alloc_valid && (alloc.line == line));
    assign conflict_now[client] = conflict_q[client] || (alloc_valid && alloc_same_q[client]);

    // The entry on its way is the head granted in the cycle before, so we
    // compare it with this client's next head in that cycle, against every
    // head that can be picked. The pick and the load only choose the result,
    // which keeps the wide line compare off the grant. The veto is left out:
    // the result is used only when the pick was granted, and then the load
    // below is the real one.
    line_addr_t next_line;
    logic [NC-1:0] same_kept;
    logic [NC-1:0] same_loaded;
    logic load_if_granted;

    assign next_line = in_valid_q[client] ? in_q[client].addr : creq_i[client].addr;
    for (genvar other = 0; other < NC; other++) begin : g_same
      assign same_kept[other]   = head_q[other].addr == line;
      assign same_loaded[other] = head_q[other].addr == next_line;
    end
    assign load_if_granted = (!head_valid_q[client] || pick[client] || refuse[client]) &&
        (in_valid_q[client] || accept[client]);
    assign alloc_same_d[client] = |(pick & (load_if_granted ? same_loaded : same_kept));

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

    // A row-opening request waits while its bank's queue lacks room for the
    // chain its ACT may start. The cache is exempt, because every injection
    // credit waits on it through the tracker.
    if (client == int'(CLIENT_RCC)) begin : g_room_exempt
      assign room_short[client] = 1'b0;
    end else begin : g_room
      assign room_short[client] = !continues[client] && !room_i[bank_of_line(
          line.rank, line.bg, line.ba
      )];
    end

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
        credit_maybe[client] && !lock_blocked[client] && !room_short[client];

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
        alloc_same_q[client] <= 1'b0;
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
        alloc_same_q[client] <= alloc_same_d[client];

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

  // The picked head's line by AND-OR of the one-hot pick, with head 0 when
  // none is picked as the index select gave
  always_comb begin
    due_line = '0;
    for (int unsigned client = 0; client < NC; client++) begin
      if (due_pick[client] || ((client == 0) && (due_pick == '0))) begin
        due_line |= head_q[client].addr;
      end
    end
  end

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
  assign can_issue = run_q && !startup && free_avail && issue_ready;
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
  // look at crsp_ready_i, which arrives late. With that register empty and no
  // response for the client, a time-out for it fires exactly when the scan
  // expires, so the refusal tests scan_expired and not timeout_fire.
  for (genvar client = 0; client < NC; client++) begin : g_refuse
    assign refuse_ready[client] = head_valid_q[client] && checked_q[client] &&
        !region_ok_q[client] && !crsp_valid_q[client] && !rsp_here[client] &&
        !(scan_expired && (scan.client == client_t'(client)));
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
        tag: free_tag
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

  // Round-robin pointer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_ptr_q <= '0;
    end else begin
      // A vetoed client also loses its turn, so a due head that is picked
      // first every cycle cannot starve the others
      if (picked) begin
        grant_ptr_q <= grant_client + 1'b1;
      end
    end
  end

  // Tag table and time-out scan
  meta_entry_t grant_entry;

  assign grant_entry = '{
          line: grant_req.addr,
          client: grant_client,
          ctag: grant_req.ctag,
          stamp: '0,
          opens: !continues[grant_client]
      };

  rhm_meta_tags u_tags (
      .clk_i,
      .rst_ni,
      .cfg_i,
      .grant_i         (granted),
      .grant_entry_i   (grant_entry),
      .free_tag_o      (free_tag),
      .free_avail_o    (free_avail),
      .ent_valid_o     (ent_valid),
      .ent_written_o   (ent_written),
      .ent_zombie_o    (ent_zombie),
      .ent_o           (ent),
      .alloc_valid_o   (alloc_valid),
      .alloc_tag_o     (alloc_tag),
      .alloc_o         (alloc),
      .rsp_valid_i     (rsp_valid),
      .rsp_tag_i       (rsp_tag),
      .rsp_free_i      (rsp_free),
      .timeout_fire_i  (timeout_fire),
      .scan_o          (scan),
      .scan_expired_o  (scan_expired),
      .drain_free_o    (drain_free),
      .meta_req_valid_i(meta_req_valid_o),
      .meta_idle_i,
      .startup_o       (startup)
  );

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
  assign rsp_entry = ent[rsp_tag];
  assign rsp_known = ent_written[rsp_tag];
  assign rsp_live = rsp_valid && !startup && rsp_known && !ent_zombie[rsp_tag];
  assign rsp_deliver = rsp_live && out_free[rsp_entry.client];

  // The response's client, compared at every tag's entry before the tag
  // selects one, which keeps the entry select off the refusal and the
  // response register loads
  for (genvar client = 0; client < NC; client++) begin : g_rsp_here
    logic [META_TAGS-1:0] owns;

    for (genvar tag = 0; tag < META_TAGS; tag++) begin : g_owns
      assign owns[tag] = ent_written[tag] && !ent_zombie[tag] &&
          (ent[tag].client == client_t'(client));
    end

    assign rsp_here[client] = rsp_valid && !startup && owns[rsp_tag];
  end
  assign rsp_drop = rsp_valid && !rsp_live;
  assign rsp_ready = rsp_deliver || rsp_drop;
  assign rsp_free = rsp_valid && rsp_known && rsp_ready;

  // A time-out waits for the client's response register, like a refusal
  assign timeout_fire = scan_expired && !crsp_valid_q[scan.client] && !rsp_here[scan.client];

  // Credits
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

    // The pick is one-hot, so each head's own rank and burst field are
    // masked with it, which keeps the picked head's index and fields off the
    // credit path
    logic [NC-1:0] opens_here;

    for (genvar client = 0; client < NC; client++) begin : g_opens
      assign opens_here[client] = !continues[client] && (head_q[client].addr.rank == rank_t'(rank));
    end

    assign pick_here = |(pick & opens_here);
    assign grant_here = pick_here && !pick_vetoed;
    assign rsp_dec = rsp_free && rsp_entry.opens && (rsp_entry.line.rank == rank_t'(rank));
    assign drain_dec = drain_free && scan.opens && (scan.rank == rank_t'(rank));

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_cnt_q    <= '0;
      room_q        <= '0;
      credit_hint_q <= '0;
    end else begin
      open_cnt_q    <= open_cnt_d;
      room_q        <= room_d;
      credit_hint_q <= credit_hint_d;
    end
  end

  // Client responses
  for (genvar client = 0; client < NC; client++) begin : g_crsp
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        crsp_valid_q[client] <= 1'b0;
      end else if (rsp_here[client] && out_free[client]) begin
        crsp_valid_q[client] <= 1'b1;
      end else if (timeout_fire && (scan.client == client_t'(client))) begin
        crsp_valid_q[client] <= 1'b1;
      end else if (refuse[client]) begin
        crsp_valid_q[client] <= 1'b1;
      end else if (crsp_ready_i[client]) begin
        crsp_valid_q[client] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rsp_here[client] && out_free[client]) begin
        crsp_q[client] <= '{
            ctag: rsp_entry.ctag,
            data: rsp.data,
            status: crsp_status_e'({1'b0, rsp.status})
        };
      end else if (timeout_fire && (scan.client == client_t'(client))) begin
        crsp_q[client] <= '{ctag: scan.ctag, data: '0, status: CRSP_TIMEOUT};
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
    err_d[ERR_META_TAG] = rsp_drop && !startup;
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

  assign unused_ok = ^{cfg_i, rsp_entry.stamp, alloc.client, alloc.ctag, alloc.stamp, alloc.opens,
                       scan.same, scan.tag, scan.age, scan.expired, scan.zombie, scan.dead,
                       due_line.col};

  // Assertions
`ifndef RHM_NO_ASSERT
  logic [META_TAGS-1:0] grant_line_match;
  logic [NUM_RANKS-1:0][META_TAGS-1:0] open_match;

  // Table as seen with the entry on its way
  for (genvar tag = 0; tag < META_TAGS; tag++) begin : g_check
    logic on_way;
    line_addr_t line;
    logic opens;

    assign on_way = alloc_valid && (alloc_tag == tag_t'(tag));
    assign line = on_way ? alloc.line : ent[tag].line;
    assign opens = on_way ? alloc.opens : ent[tag].opens;
    assign grant_line_match[tag] = ent_valid[tag] && (line == grant_req.addr);
    for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
      assign open_match[rank][tag] = ent_valid[tag] && opens && (line.rank == rank_t'(rank));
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
    `RHM_ASSERT(RspHereMatches,
                rsp_here[client] == (rsp_live && (rsp_entry.client == client_t'(client))))
    `RHM_ASSERT_IMPLY(RefuseNotAtTimeout, refuse_ready[client],
                      !(timeout_fire && (scan.client == client_t'(client))))
    `RHM_ASSERT_IMPLY(AllocSameCurrent, head_valid_q[client] && alloc_valid,
                      alloc_same_q[client] == (alloc.line == head_q[client].addr))
    `RHM_ASSERT_IMPLY(
        BurstHoldsLock,
        head_valid_q[client] && checked_q[client] && region_ok_q[client] && continues[client],
        lock_valid_q[client] && (lock_bank_q[client] == bank_of_line(
        head_q[client].addr.rank, head_q[client].addr.bg, head_q[client].addr.ba)))
  end

  `RHM_ASSERT_HANDSHAKE(RspHandshake, meta_rsp_valid_i, meta_rsp_ready_o, meta_rsp_i)
  `RHM_ASSERT_KNOWN(ReqValidKnown, meta_req_valid_o)
  `RHM_ASSERT_KNOWN(RspValidKnown, meta_rsp_valid_i)
  `RHM_ASSERT_ONEHOT0(GrantOnehot, grant)
  `RHM_ASSERT_IMPLY(NoIssueAtStartup, granted || meta_req_valid_o, !startup)
  `RHM_ASSERT_IMPLY(SkidBehindIssue, skid_valid_q, issue_valid_q)
  `RHM_ASSERT_IMPLY(NoGrantIntoFullSkid, granted, !skid_valid_q)
  `RHM_ASSERT_HANDSHAKE(ReqHandshake, meta_req_valid_o, meta_req_ready_i, meta_req_o)
  `RHM_ASSERT_IMPLY(OneRequestPerLine, granted, !(|grant_line_match))
  `RHM_ASSERT_IMPLY(OpenOnlyWithRoom,
                    granted && !continues[grant_client] && grant_client != client_t'(CLIENT_RCC),
                    room_i[bank_of_line(grant_req.addr.rank, grant_req.addr.bg, grant_req.addr.ba)])
`endif

endmodule
