// Initialization sweep and the clearing sweeps after a peer die reset
//
// Both write one set per turn cycle 3 through the home pipeline. The
// initialization sweep clears every way and runs once after reset. A
// domain's clearing sweep clears its own ways in its own turns, and until it
// has written a set, that set reads as empty for the domain.

module lc_sf_sweep
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    localparam int unsigned Domains = Cfg.num_domains,
    localparam int unsigned SetWidth = $clog2(Cfg.sf_sets)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    config_cycle_i,
    input domain_t turn_owner_i,
    input logic [Domains-1:0] start_i,

    // Set to sweep in this cycle
    output logic                init_op_o,
    output logic                sweep_op_o,
    output logic [SetWidth-1:0] op_set_o,

    // Sweep write in stage 3
    input logic                   written_i,
    input logic                   written_init_i,
    input domain_t                written_domain_i,
    input logic    [SetWidth-1:0] written_set_i,

    // Stage 1 view of a set
    input  domain_t                view_domain_i,
    input  logic    [SetWidth-1:0] view_set_i,
    output logic                   view_masked_o,

    output logic               init_done_o,
    output logic [Domains-1:0] kill_o,
    output logic [Domains-1:0] busy_o
);

  localparam int unsigned Sets = Cfg.sf_sets;

  typedef logic [SetWidth-1:0] set_t;

  logic init_done_q;
  logic init_issued_q;
  set_t init_set_q;
  logic [Domains-1:0] busy_q;
  logic [Domains-1:0] issued_q;
  set_t [Domains-1:0] issue_set_q;
  set_t [Domains-1:0] written_set_q;

  // A start before the initialization sweep has ended changes nothing
  always_comb begin
    for (int d = 0; d < Domains; d++) kill_o[d] = start_i[d] && init_done_q;
  end

  assign init_op_o = config_cycle_i && !init_done_q && !init_issued_q;
  assign sweep_op_o = config_cycle_i && init_done_q && busy_q[turn_owner_i] &&
      !issued_q[turn_owner_i] && !kill_o[turn_owner_i];
  assign op_set_o = init_done_q ? issue_set_q[turn_owner_i] : init_set_q;

  assign view_masked_o = busy_q[view_domain_i] && (view_set_i >= written_set_q[view_domain_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_issued_q <= 1'b0;
      init_set_q <= '0;
      busy_q <= '0;
      issued_q <= '0;
      issue_set_q <= '0;
      written_set_q <= '0;
    end else begin
      if (init_op_o) begin
        init_set_q <= init_set_q + 1'b1;
        if (init_set_q == set_t'(Sets - 1)) init_issued_q <= 1'b1;
      end
      if (written_i && written_init_i && (written_set_i == set_t'(Sets - 1))) init_done_q <= 1'b1;

      if (sweep_op_o) begin
        issue_set_q[turn_owner_i] <= issue_set_q[turn_owner_i] + 1'b1;
        if (issue_set_q[turn_owner_i] == set_t'(Sets - 1)) issued_q[turn_owner_i] <= 1'b1;
      end
      if (written_i && !written_init_i) begin
        written_set_q[written_domain_i] <= written_set_q[written_domain_i] + 1'b1;
        if (written_set_i == set_t'(Sets - 1)) busy_q[written_domain_i] <= 1'b0;
      end

      // A new start restarts the sweep from set 0
      for (int d = 0; d < Domains; d++) begin
        if (kill_o[d]) begin
          busy_q[d] <= 1'b1;
          issued_q[d] <= 1'b0;
          issue_set_q[d] <= '0;
          written_set_q[d] <= '0;
        end
      end
    end
  end

  assign init_done_o = init_done_q;
  assign busy_o = busy_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_written_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      written_i && !written_init_i |-> written_set_i == written_set_q[written_domain_i])
  else $error("lc_sf_sweep: sweep writes out of order");

  a_no_init_write_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) written_i && written_init_i |-> !init_done_q)
  else $error("lc_sf_sweep: initialization write after init done");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
