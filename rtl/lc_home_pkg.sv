// Home agent internal types

package lc_home_pkg;

  import lc_pkg::*;

  // Arrival order of a domain's writes, wide enough for every write that can wait
  localparam int unsigned OrderWidth = 9;
  typedef logic [OrderWidth-1:0] order_t;

  // Request waiting for its turn
  typedef struct packed {
    tracker_t     tracker;
    line_offset_t line;
    part_id_t     pid;
    logic [2:0]   prot;
    order_t       order;
    logic         coh;
    lc_coh_op_e   op;
  } lc_home_head_t;

  // Finished operation waiting for its response slot
  // A coherent read also carries its grant, and data unless the grant is
  // unique without data
  typedef struct packed {
    tracker_t  tracker;
    lc_resp_e  resp;
    logic      coh;
    lc_grant_e grant;
    logic      has_data;
    logic      modified;
  } lc_home_done_t;

  // Memory writes: plain writes and the four coherent kinds. The tracker
  // field of a coherent write names its local write line, orphan buffer or
  // table entry.
  typedef enum logic [2:0] {
    LC_HOME_WR_PLAIN    = 3'd0,
    LC_HOME_WR_PEER_WB  = 3'd1,
    LC_HOME_WR_LOCAL_WB = 3'd2,
    LC_HOME_WR_DIRTY    = 3'd3,
    LC_HOME_WR_ORPHAN   = 3'd4
  } lc_home_wr_kind_e;

  // Hold slots of lc_sf: peer tracker numbers first, then the local
  // write-back slots of each domain, then the orphan places of each domain
  localparam int unsigned LocalHoldBase = 128;
  localparam int unsigned LocalHoldSlots = MaxDomains * LocalWriteBackSlots;
  localparam int unsigned OrphanHoldBase = LocalHoldBase + LocalHoldSlots;

  // Write queue entries, byte mask above the line
  localparam int unsigned WriteEntryWidth = LineBytes + LineWidth;

  // True when a arrived before b
  function automatic logic order_before(input order_t a, input order_t b);
    order_t distance;
    distance = b - a;
    return !distance[OrderWidth-1];
  endfunction

endpackage
