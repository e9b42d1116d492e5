// Ordered lists of tracker numbers
//
// Every list is a singly linked FIFO through one next-pointer array shared by
// all lists, because a tracker sits in at most one list of the set at a time.
// Each cycle takes at most one push, anywhere, and one pop per pop port, each
// on a different list. A pop and a push of the same list in one cycle are
// allowed, also when the list holds a single entry.

module lc_trk_list #(
    parameter  int unsigned NumLists   = 8,
    parameter  int unsigned NumEntries = 128,
    parameter  int unsigned NumPops    = 2,
    localparam int unsigned EntryWidth = (NumEntries > 1) ? $clog2(NumEntries) : 1,
    localparam int unsigned ListWidth  = (NumLists > 1) ? $clog2(NumLists) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  push_valid_i,
    input logic [ ListWidth-1:0] push_list_i,
    input logic [EntryWidth-1:0] push_entry_i,

    input logic [NumPops-1:0]                pop_valid_i,
    input logic [NumPops-1:0][ListWidth-1:0] pop_list_i,

    output logic [NumLists-1:0]                 nonempty_o,
    output logic [NumLists-1:0][EntryWidth-1:0] head_o
);

  logic [EntryWidth-1:0] next_q[NumEntries];
  logic [NumLists-1:0] nonempty_q;
  logic [NumLists-1:0][EntryWidth-1:0] head_q;
  logic [NumLists-1:0][EntryWidth-1:0] tail_q;

  // Successor of the head at each pop port
  logic [NumPops-1:0][EntryWidth-1:0] successor;

  always_comb begin
    for (int p = 0; p < NumPops; p++) begin
      successor[p] = next_q[head_q[pop_list_i[p]]];
    end
  end

  // Push and pop of each list
  logic [NumLists-1:0] push_hit;
  logic [NumLists-1:0] pop_hit;
  logic [NumLists-1:0][EntryWidth-1:0] pop_successor;

  always_comb begin
    push_hit = '0;
    pop_hit = '0;
    pop_successor = '0;
    for (int l = 0; l < NumLists; l++) begin
      push_hit[l] = push_valid_i && (push_list_i == ListWidth'(l));
      for (int p = 0; p < NumPops; p++) begin
        if (pop_valid_i[p] && (pop_list_i[p] == ListWidth'(l))) begin
          pop_hit[l] = 1'b1;
          pop_successor[l] = successor[p];
        end
      end
    end
  end

  // Head, tail and occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      for (int l = 0; l < NumLists; l++) begin
        if (pop_hit[l] && (head_q[l] == tail_q[l])) begin
          if (push_hit[l]) begin
            head_q[l] <= push_entry_i;
            tail_q[l] <= push_entry_i;
          end else begin
            nonempty_q[l] <= 1'b0;
          end
        end else if (pop_hit[l]) begin
          head_q[l] <= pop_successor[l];
          if (push_hit[l]) tail_q[l] <= push_entry_i;
        end else if (push_hit[l]) begin
          if (!nonempty_q[l]) begin
            head_q[l] <= push_entry_i;
            nonempty_q[l] <= 1'b1;
          end
          tail_q[l] <= push_entry_i;
        end
      end
    end
  end

  // Links are written before they are followed, so they need no reset
  always_ff @(posedge clk_i) begin
    if (push_valid_i && nonempty_q[push_list_i]) begin
      next_q[tail_q[push_list_i]] <= push_entry_i;
    end
  end

  assign nonempty_o = nonempty_q;
  assign head_o = head_q;

`ifndef SYNTHESIS
  // The checks sample rst_ni synchronously to disable themselves
  // verilator lint_off SYNCASYNCNET

  // Membership, kept for the checks only
  logic [NumEntries-1:0] member_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      member_q <= '0;
    end else begin
      for (int p = 0; p < NumPops; p++) begin
        if (pop_valid_i[p]) member_q[head_q[pop_list_i[p]]] <= 1'b0;
      end
      if (push_valid_i) member_q[push_entry_i] <= 1'b1;
    end
  end

  for (genvar p = 0; p < NumPops; p++) begin : g_pop_check
    a_pop_nonempty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop_valid_i[p] |-> nonempty_q[pop_list_i[p]])
    else $error("lc_trk_list: pop of an empty list");

    for (genvar q = p + 1; q < NumPops; q++) begin : g_pair
      a_pop_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pop_valid_i[p] && pop_valid_i[q] |-> pop_list_i[p] != pop_list_i[q])
      else $error("lc_trk_list: two pops of one list");
    end
  end

  a_push_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> !member_q[push_entry_i])
  else $error("lc_trk_list: entry pushed while already listed");

  a_push_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> {1'b0, push_entry_i} < (EntryWidth + 1)'(NumEntries))
  else $error("lc_trk_list: entry out of range");

  a_push_list_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_valid_i |-> {1'b0, push_list_i} < (ListWidth + 1)'(NumLists))
  else $error("lc_trk_list: list out of range");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
