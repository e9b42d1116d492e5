// Read and write rules of the page and semaphore labels

package lc_label_pkg;

  import lc_pkg::*;

  localparam int unsigned LabelWidth = 2 * LabelHalfWidth;

  typedef logic [LabelHalfWidth-1:0] half_t;
  typedef logic [LabelWidth-1:0] label_t;

  // Every bit set in inner is set in outer
  function automatic logic subset(input half_t inner, input half_t outer);
    return (inner & ~outer) == '0;
  endfunction

  // Data labelled resource may flow to the requester
  function automatic logic may_read(input label_t resource, input label_t requester);
    return subset(resource[LabelWidth-1-:LabelHalfWidth], requester[LabelWidth-1-:LabelHalfWidth])
        && subset(requester[LabelHalfWidth-1:0], resource[LabelHalfWidth-1:0]);
  endfunction

  // Data of the requester may flow to resource
  function automatic logic may_write(input label_t resource, input label_t requester);
    return subset(requester[LabelWidth-1-:LabelHalfWidth], resource[LabelWidth-1-:LabelHalfWidth])
        && subset(resource[LabelHalfWidth-1:0], requester[LabelHalfWidth-1:0]);
  endfunction

endpackage
