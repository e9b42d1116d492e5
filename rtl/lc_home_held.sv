// Peer writes that arrived while the home was disabled
//
// A peer write or write-back that arrives while HOME_CTRL.enable is low is
// marked by its tracker number and counted in its domain until its memory B.
// The domain's local reads wait while its count is not zero, so none of them
// overtakes a held write to its line. A new session drops the marks, because
// the home then drops the peer's unstarted plain writes and a peer write-back
// keeps its line blocked in the snoop filter until it is written.

module lc_home_held
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    localparam int unsigned NumDomains = Cfg.num_domains
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic home_enable_i,
    input logic session_reset_i,

    // Peer write or write-back delivered
    input logic     arrive_i,
    input domain_t  arrive_domain_i,
    input tracker_t arrive_tracker_i,

    // Memory B of a peer write or write-back
    input logic     done_i,
    input domain_t  done_domain_i,
    input tracker_t done_tracker_i,

    output logic [NumDomains-1:0] wait_o
);

  localparam int unsigned NumNumbers = 1 << TrackerWidth;
  localparam int unsigned CountWidth = $clog2(NumNumbers + 1);

  logic [NumNumbers-1:0] held_q;
  logic [NumDomains-1:0][CountWidth-1:0] count_q;
  logic mark;
  logic unmark;

  assign mark   = arrive_i && !home_enable_i;
  assign unmark = done_i && held_q[done_tracker_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (session_reset_i) begin
      held_q <= '0;
    end else begin
      if (unmark) held_q[done_tracker_i] <= 1'b0;
      if (mark) held_q[arrive_tracker_i] <= 1'b1;
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_count
    logic add;
    logic remove;

    assign add = mark && arrive_domain_i == domain_t'(d);
    assign remove = unmark && done_domain_i == domain_t'(d);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[d] <= '0;
      end else if (session_reset_i) begin
        count_q[d] <= '0;
      end else if (add && !remove) begin
        count_q[d] <= count_q[d] + 1'b1;
      end else if (remove && !add) begin
        count_q[d] <= count_q[d] - 1'b1;
      end
    end

    assign wait_o[d] = count_q[d] != '0;
  end

`ifndef SYNTHESIS
  // A tracker number is marked at most once, and a count never wraps
  a_mark_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark && !session_reset_i |-> !held_q[arrive_tracker_i] ||
      (unmark && done_tracker_i == arrive_tracker_i))
  else $error("lc_home_held: a held tracker number arrived again");

  for (genvar d = 0; d < NumDomains; d++) begin : g_count_check
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q[d]) <= NumNumbers)
    else $error("lc_home_held: count of domain %0d out of range", d);

    a_count_nonzero :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        unmark && done_domain_i == domain_t'(d) |-> count_q[d] != '0)
    else $error("lc_home_held: B of a held write with no count in domain %0d", d);
  end
`endif

endmodule
