// Types of the metadata port and its tag table
package rhm_meta_pkg;
  import rhm_cfg_pkg::*;
  import rhm_pkg::*;

  localparam int unsigned META_CLIENT_W = clog2_min1(NUM_META_CLIENTS);
  localparam int unsigned META_STAMP_W = 17;

  typedef logic [META_TAG_W-1:0] meta_tag_t;
  typedef logic [META_CLIENT_W-1:0] meta_client_t;
  typedef logic [META_STAMP_W-1:0] meta_stamp_t;

  // Outstanding request of one tag
  typedef struct packed {
    line_addr_t line;
    meta_client_t client;
    logic [META_CTAG_W-1:0] ctag;
    meta_stamp_t stamp;
    logic opens;
  } meta_entry_t;

  // One tag on its way through the time-out scan
  typedef struct packed {
    logic same;
    meta_tag_t tag;
    meta_client_t client;
    logic [META_CTAG_W-1:0] ctag;
    rank_t rank;
    logic opens;
    meta_stamp_t age;
    logic expired;
    logic zombie;
    logic dead;
  } meta_scan_t;

endpackage
