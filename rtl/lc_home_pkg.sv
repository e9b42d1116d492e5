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
  } lc_home_head_t;

  // Finished operation waiting for its response slot
  typedef struct packed {
    tracker_t tracker;
    lc_resp_e resp;
  } lc_home_done_t;

  // Write queue entries, byte mask above the line
  localparam int unsigned WriteEntryWidth = LineBytes + LineWidth;

  // True when a arrived before b
  function automatic logic order_before(input order_t a, input order_t b);
    order_t distance;
    distance = b - a;
    return !distance[OrderWidth-1];
  endfunction

endpackage
