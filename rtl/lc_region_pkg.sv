// Page range compare of the region table, for every unit that matches pages

package lc_region_pkg;

  import lc_pkg::*;

  // True when page lies between base and limit, both included
  function automatic logic page_in_range(input logic [PageWidth-1:0] page,
                                         input logic [PageWidth-1:0] base,
                                         input logic [PageWidth-1:0] limit);
    return (page >= base) && (page <= limit);
  endfunction

endpackage
