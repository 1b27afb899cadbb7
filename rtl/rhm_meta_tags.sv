// Tag table and time-out scan of the metadata port
//
// A granted entry is held for one cycle in alloc_q and written to the table in
// the cycle after, so the table's write enables come from a register. A scan
// visits one tag per cycle and offers every live tag whose age has reached the
// time-out to rhm_meta, which completes it as a zombie. Zombies found at a
// quiet port are marked dead and freed as the scan passes them.
`include "rhm_assert.svh"

module rhm_meta_tags
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;
  import rhm_meta_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input static_cfg_t cfg_i,

    // Grant of a free tag
    input  logic        grant_i,
    input  meta_entry_t grant_entry_i,
    output meta_tag_t   free_tag_o,
    output logic        free_avail_o,

    // Table, with the entry still on its way
    output logic        [META_TAGS-1:0] ent_valid_o,
    output logic        [META_TAGS-1:0] ent_written_o,
    output logic        [META_TAGS-1:0] ent_zombie_o,
    output meta_entry_t [META_TAGS-1:0] ent_o,
    output logic                        alloc_valid_o,
    output meta_tag_t                   alloc_tag_o,
    output meta_entry_t                 alloc_o,

    // Responses and time-outs
    input  logic       rsp_valid_i,
    input  meta_tag_t  rsp_tag_i,
    input  logic       rsp_free_i,
    input  logic       timeout_fire_i,
    output meta_scan_t scan_o,
    output logic       scan_expired_o,
    output logic       drain_free_o,

    // Port activity
    input  logic meta_req_valid_i,
    input  logic meta_idle_i,
    output logic startup_o
);

  localparam int unsigned QUIET_W = 2;
  localparam logic [QUIET_W-1:0] QUIET_CYCLES = 2'd2;

  // Time-out, one register stage after the static configuration
  meta_stamp_t timeout_q;
  logic timeout_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_q    <= '0;
      timeout_en_q <= 1'b0;
    end else begin
      timeout_q    <= meta_stamp_t'(cfg_i.meta_timeout);
      timeout_en_q <= cfg_i.meta_timeout != '0;
    end
  end

  logic [META_TAGS-1:0] ent_valid_q;
  logic [META_TAGS-1:0] ent_zombie_q;
  meta_entry_t [META_TAGS-1:0] ent_q;
  meta_tag_t free_tag_q;
  logic free_avail_q;
  meta_stamp_t now_q;
  logic alloc_valid_q;
  meta_tag_t alloc_tag_q;
  meta_entry_t alloc_q;
  logic [META_TAGS-1:0] ent_written;
  logic startup_q;
  logic [META_TAGS-1:0] dead_q;
  logic [QUIET_W-1:0] quiet_q;
  logic port_quiet;

  // Entry on its way to the table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_valid_q <= 1'b0;
    end else begin
      alloc_valid_q <= grant_i;
    end
  end

  always_ff @(posedge clk_i) begin
    alloc_tag_q <= free_tag_q;
    alloc_q <= grant_entry_i;
    alloc_q.stamp <= now_q;
  end

  // Tags whose entry has reached the table
  always_comb begin
    ent_written = ent_valid_q;
    if (alloc_valid_q) begin
      ent_written[alloc_tag_q] = 1'b0;
    end
  end

  // Time-out scan, one tag per cycle in four stages: read the entry, take its
  // age, compare, then fire. A freed tag stays invalid for at least one cycle
  // before it is granted again, so a tag found valid in every stage still
  // holds the entry that was read. Only a response can free a tag outside
  // the scan, so a tag that meets no response in the third and last stages
  // is still valid when it fires.
  meta_tag_t scan_tag_q;
  meta_scan_t scan1_q;
  meta_scan_t scan2_q;
  meta_scan_t scan3_q;
  logic scan_same_rsp;

  assign scan_same_rsp = rsp_valid_i && (rsp_tag_i == scan3_q.tag);
  assign scan_expired_o = scan3_q.same && scan3_q.expired && !scan3_q.zombie && !scan_same_rsp;
  assign drain_free_o = scan3_q.same && scan3_q.dead && !scan_same_rsp;
  assign scan_o = scan3_q;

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
          !(rsp_valid_i && (rsp_tag_i == scan2_q.tag));
      scan3_q.zombie <= ent_zombie_q[scan2_q.tag];
      scan3_q.dead <= dead_q[scan2_q.tag];
      scan3_q.expired <= timeout_en_q && (scan2_q.age >= timeout_q);
    end
  end

  // Table update
  logic [META_TAGS-1:0] ent_valid_d;
  logic [META_TAGS-1:0] ent_zombie_d;
  logic [META_TAGS-1:0] free_mask;
  meta_tag_t free_tag_d;

  always_comb begin
    ent_valid_d  = ent_valid_q;
    ent_zombie_d = ent_zombie_q;

    if (rsp_free_i) begin
      ent_valid_d[rsp_tag_i]  = 1'b0;
      ent_zombie_d[rsp_tag_i] = 1'b0;
    end
    if (drain_free_o) begin
      ent_valid_d[scan3_q.tag]  = 1'b0;
      ent_zombie_d[scan3_q.tag] = 1'b0;
    end
    if (timeout_fire_i) begin
      ent_zombie_d[scan3_q.tag] = 1'b1;
    end
    if (grant_i) begin
      ent_valid_d[free_tag_q] = 1'b1;
    end

    // The tag offered this cycle is left out, because it may be taken now
    free_mask = ~ent_valid_q;
    free_mask[free_tag_q] = 1'b0;
    free_tag_d = '0;
    for (int tag = META_TAGS - 1; tag >= 0; tag--) begin
      if (free_mask[tag]) begin
        free_tag_d = meta_tag_t'(tag);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q  <= '0;
      ent_zombie_q <= '0;
      free_tag_q   <= '0;
      free_avail_q <= 1'b0;
    end else begin
      ent_valid_q  <= ent_valid_d;
      ent_zombie_q <= ent_zombie_d;
      free_tag_q   <= free_tag_d;
      free_avail_q <= |free_mask;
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
  assign port_quiet = !meta_req_valid_i && (quiet_q == QUIET_CYCLES) && meta_idle_i && !rsp_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      startup_q <= 1'b1;
      quiet_q   <= '0;
      dead_q    <= '0;
    end else begin
      if (meta_idle_i) begin
        startup_q <= 1'b0;
      end

      if (meta_req_valid_i) begin
        quiet_q <= '0;
      end else if (quiet_q != QUIET_CYCLES) begin
        quiet_q <= quiet_q + 1'b1;
      end

      dead_q <= (port_quiet ? ent_zombie_q : dead_q) & ent_zombie_d;
    end
  end

  assign free_tag_o = free_tag_q;
  assign free_avail_o = free_avail_q;
  assign ent_valid_o = ent_valid_q;
  assign ent_written_o = ent_written;
  assign ent_zombie_o = ent_zombie_q;
  assign ent_o = ent_q;
  assign alloc_valid_o = alloc_valid_q;
  assign alloc_tag_o = alloc_tag_q;
  assign alloc_o = alloc_q;
  assign startup_o = startup_q;

  logic unused_cfg;

  assign unused_cfg = ^{cfg_i, grant_entry_i.stamp, scan3_q.age};

  // Invariants
  `RHM_ASSERT_IMPLY(TagFree, grant_i, !ent_valid_q[free_tag_q])
  `RHM_ASSERT(ZombieIsValid, (ent_zombie_q & ~ent_valid_q) == '0)
  `RHM_ASSERT(DeadIsZombie, (dead_q & ~ent_zombie_q) == '0)
  `RHM_ASSERT_IMPLY(TimeoutIsLive, timeout_fire_i,
                    scan_expired_o && ent_valid_q[scan3_q.tag] && !ent_zombie_q[scan3_q.tag])
  `RHM_ASSERT_IMPLY(DrainIsDead, drain_free_o, ent_valid_q[scan3_q.tag] && dead_q[scan3_q.tag])
  `RHM_ASSERT_IMPLY(NoGrantAtStartup, grant_i, !startup_q)
  `RHM_ASSERT_KNOWN(IdleKnown, meta_idle_i)

endmodule
