// Read burst queue and line splitter of one domain
//
// Classified AR bursts wait here in order. The head burst's first line comes
// precomputed from the classifier, and each later line is planned in two
// registered stages after the previous one is taken. A domain's lines are
// offered once every four cycles, so the plan is always ready in time.

module lc_port_rdq
  import lc_pkg::*;
  import lc_port_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic   accept_i,
    input  logic   push_i,
    input  burst_t burst_i,
    input  logic   take_i,
    output logic   can_accept_o,

    output logic       cand_valid_o,
    output line_head_t cand_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  // Bursts from acceptance until their last line is taken
  logic [CountWidth-1:0] owned_q;
  logic last_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) owned_q <= '0;
    else if (accept_i && !last_taken) owned_q <= owned_q + 1'b1;
    else if (!accept_i && last_taken) owned_q <= owned_q - 1'b1;
  end

  assign can_accept_o = owned_q < CountWidth'(Depth);

  // Burst queue
  burst_t burst_q[Depth];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] fill_q;
  logic pop;
  // The queue belongs to one domain, so the domain field is not read
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t head;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head = burst_q[read_ptr_q];

  always_ff @(posedge clk_i) begin
    if (push_i) burst_q[write_ptr_q] <= burst_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      fill_q      <= '0;
    end else begin
      if (push_i) write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      if (push_i && !pop) fill_q <= fill_q + 1'b1;
      else if (!push_i && pop) fill_q <= fill_q - 1'b1;
    end
  end

  // Line walk of the head burst
  logic started_q;
  page_addr_t addr_q;
  rest_t rest_q;
  beat_plan_t beats_q;
  logic beats_fresh_q;
  line_plan_t line_q;
  logic line_fresh_q;
  line_plan_t plan;

  assign plan = started_q ? line_q : head.first;
  assign last_taken = take_i && plan.last;
  assign pop = last_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      addr_q        <= '0;
      rest_q        <= '0;
      beats_fresh_q <= 1'b0;
      line_fresh_q  <= 1'b0;
    end else begin
      if (take_i) begin
        started_q <= !plan.last;
        addr_q    <= plan.next_addr;
        rest_q    <= plan.next_rest;
      end
      beats_fresh_q <= started_q && !take_i;
      line_fresh_q  <= beats_fresh_q && !take_i;
    end
  end

  // The plan registers recompute every cycle and only the fresh flags matter
  always_ff @(posedge clk_i) begin
    beats_q <= plan_beats(addr_q, rest_q, head.walk);
    line_q  <= plan_line(beats_q);
  end

  // Offer
  assign cand_valid_o = (fill_q != '0) && (!started_q || line_fresh_q);

  always_comb begin
    cand_o.id = head.id;
    cand_o.line = {head.page, plan.line_in_page};
    cand_o.pid = head.pid;
    cand_o.prot = head.prot;
    cand_o.remote = head.remote;
    cand_o.err = head.err;
    cand_o.sem = head.sem;
    cand_o.burst_last = plan.last;
    cand_o.first = !started_q;
    cand_o.beats = plan.beats;
    cand_o.lanes = plan.lanes;
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> fill_q < CountWidth'(Depth))
  else $error("lc_port_rdq: burst queue overflow");

  a_owned_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> can_accept_o)
  else $error("lc_port_rdq: burst accepted without room");

  a_queue_within_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= owned_q)
  else $error("lc_port_rdq: more queued bursts than accepted ones");

  a_take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> cand_valid_o)
  else $error("lc_port_rdq: line taken while none offered");
`endif

endmodule
