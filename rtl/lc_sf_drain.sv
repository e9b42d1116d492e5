// Filter walk for way handover drains and region recalls
//
// While a domain owns ways with the drain bit set, it walks the filter sets
// in turn cycle 3 of its own home turns, one set per operation, and moves on
// once stage 1 reports the set clear of lines in those ways. A way reads
// drained once a walk that covered it has passed the last set, until its
// drain bit falls, and a change of the domain's draining ways restarts the
// walk at set 0. A region recall walks the domain's own ways the same way,
// matching lines of the region instead of lines in draining ways.

module lc_sf_drain
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    localparam int unsigned Domains = Cfg.num_domains,
    localparam int unsigned Ways = Cfg.sf_ways,
    localparam int unsigned SetWidth = $clog2(Cfg.sf_sets)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                            config_cycle_i,
    input domain_t                         turn_owner_i,
    input logic                            issue_ok_i,
    input logic    [Domains-1:0][Ways-1:0] draining_i,
    input logic    [   Ways-1:0]           drain_i,
    input logic    [Domains-1:0][Ways-1:0] own_i,

    // Region recall walk
    input  logic    region_i,
    input  domain_t region_domain_i,
    input  logic    region_wait_i,
    output logic    region_walked_o,

    // Walk operation of this cycle
    output logic                op_o,
    output logic [SetWidth-1:0] op_set_o,
    output logic [    Ways-1:0] op_ways_o,
    output logic                op_region_o,

    // Stage 1 result of a walk operation
    input  logic                   result_i,
    input  domain_t                result_domain_i,
    input  logic    [SetWidth-1:0] result_set_i,
    input  logic                   result_next_i,
    output logic                   result_last_o,

    // Stage 3 end of a walk
    input logic            done_i,
    input logic [Ways-1:0] done_ways_i,

    output logic [Ways-1:0] drained_o
);

  localparam int unsigned Sets = Cfg.sf_sets;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [Ways-1:0] way_mask_t;

  way_mask_t [Domains-1:0] mask_q;
  set_t [Domains-1:0] set_q;
  logic [Domains-1:0] walking_q;
  logic [Domains-1:0] region_q;
  logic [Domains-1:0] region_want;
  way_mask_t drained_q;
  logic [Domains-1:0] changed;

  always_comb begin
    for (int d = 0; d < Domains; d++) begin
      region_want[d] = region_i && (region_domain_i == domain_t'(d));
      changed[d] = (draining_i[d] != mask_q[d]) || (region_want[d] != region_q[d]);
    end
  end

  assign result_last_o = result_i && result_next_i && !changed[result_domain_i] &&
      (result_set_i == set_t'(Sets - 1));

  // A region walk reads whatever ways the domain owns at the time
  assign op_o = config_cycle_i && issue_ok_i && walking_q[turn_owner_i] &&
      !changed[turn_owner_i] && !(region_q[turn_owner_i] && region_wait_i);
  assign op_set_o = set_q[turn_owner_i];
  assign op_ways_o = region_q[turn_owner_i] ? own_i[turn_owner_i] : mask_q[turn_owner_i];
  assign op_region_o = region_q[turn_owner_i];

  assign region_walked_o = region_q[region_domain_i] && !walking_q[region_domain_i] &&
      !changed[region_domain_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
      set_q <= '0;
      walking_q <= '0;
      region_q <= '0;
      drained_q <= '0;
    end else begin
      if (result_i && result_next_i && !changed[result_domain_i]) begin
        if (result_set_i == set_t'(Sets - 1)) walking_q[result_domain_i] <= 1'b0;
        else set_q[result_domain_i] <= result_set_i + 1'b1;
      end

      for (int d = 0; d < Domains; d++) begin
        if (changed[d]) begin
          mask_q[d] <= draining_i[d];
          region_q[d] <= region_want[d];
          set_q[d] <= '0;
          walking_q[d] <= (|draining_i[d]) || region_want[d];
        end
      end

      drained_q <= (drained_q | (done_i ? done_ways_i : '0)) & drain_i;
    end
  end

  assign drained_o = drained_q & drain_i;

`ifndef SYNTHESIS
  a_result_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_i && !changed[result_domain_i] |-> walking_q[result_domain_i] &&
      (result_set_i == set_q[result_domain_i]))
  else $error("lc_sf_drain: walk result for a set other than the current one");

  a_op_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_o && !op_region_o |-> op_ways_o != '0)
  else $error("lc_sf_drain: walk operation without a draining way");

  a_region_not_draining :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      region_q[turn_owner_i] |-> mask_q[turn_owner_i] == '0)
  else $error("lc_sf_drain: region walk in a domain that drains ways");
`endif

endmodule
