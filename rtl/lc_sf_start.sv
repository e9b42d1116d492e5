// Stage 0 of the home pipeline
//
// An operation starts in its turn cycle when its line has no entry (or, for
// a read or recall, no hold) and the domain's table has enough free entries.
// A peer read reserves one more for its victim, and one more again while a
// peer read or drain walk of the domain is in stage 1.

module lc_sf_start
  import lc_pkg::*;
  import lc_sf_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type req_t = lc_sf_req_t,
    parameter type start_t = lc_sf_start_t,
    parameter type entry_t = lc_sf_entry_t,
    localparam int unsigned Domains = Cfg.num_domains
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                                  run_i,
    input logic             [TurnCycleWidth-1:0] turn_cycle_i,
    input domain_t                               turn_owner_i,
    input logic             [    MaxDomains-1:0] recovery_i,
    input logic                                  init_done_i,
    input logic             [       Domains-1:0] sweep_busy_i,
    input logic             [       Domains-1:0] sweep_kill_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the kind and domain of the stage 1 operation are read
    input lc_sf_operation_t                      stage1_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic   req_valid_i,
    input  req_t   req_i,
    output start_t start_o,

    // Table lookup of the line
    input logic       entry_hit_i,
    input logic       hold_hit_i,
    input logic       peer_hold_hit_i,
    input logic [1:0] free_count_i,
    input htn_t       alloc_htn_i,

    output logic             legal_o,
    output logic             dirty_o,
    output logic             alloc_o,
    output logic             read_o,
    output entry_t           alloc_entry_o,
    output lc_sf_operation_t operation_o
);

  logic turn_ok;
  logic legal;
  logic dirty;
  logic release_op;
  logic peer;
  logic line_busy;
  logic sweep_refused;
  logic peer_read;
  logic stage1_peer_read;
  logic [1:0] needed;
  logic alloc;
  logic started;

  assign turn_ok = run_i && (turn_cycle_i == sf_turn_cycle_of(
      req_i.op
  )) && (turn_owner_i == req_i.domain);
  assign legal = req_valid_i && turn_ok && init_done_i;
  assign dirty = req_i.op == LC_SF_OP_DIRTY_WRITE;
  assign release_op = req_i.op inside {LC_SF_OP_WRITE_BACK, LC_SF_OP_EVICT};
  assign peer = req_i.source == LC_SF_SRC_PEER;

  // A write-back or evict is held on its own line, so only a table entry stops
  // it. A local write-back also waits for a peer write-back of its line, whose
  // data a snoop miss may have passed to the local cluster: the peer can send
  // that write-back again after a reset of this die, and it must not land on
  // the local one.
  assign line_busy = entry_hit_i || (hold_hit_i && !release_op) ||
      (peer_hold_hit_i && req_i.after_peer);
  assign sweep_refused = peer && (sweep_busy_i[req_i.domain] || sweep_kill_i[req_i.domain]);

  // Entries needed
  assign peer_read = sf_is_read(req_i.op) && peer;
  assign stage1_peer_read = stage1_i.valid && !stage1_i.sweep &&
      (stage1_i.domain == req_i.domain) &&
      ((sf_is_read(
      stage1_i.op
  ) && (stage1_i.source == LC_SF_SRC_PEER)) || stage1_i.drain);
  assign needed = 2'd1 + 2'(peer_read) + 2'(stage1_peer_read);

  assign alloc = legal && !dirty && !line_busy && !sweep_refused && (free_count_i >= needed);
  assign started = alloc || (legal && dirty);

  assign legal_o = legal;
  assign dirty_o = dirty;
  assign alloc_o = alloc;
  assign read_o = alloc && sf_reads_filter(req_i.op, req_i.source);

  always_comb begin
    alloc_entry_o = '0;
    alloc_entry_o.valid = 1'b1;
    alloc_entry_o.line = req_i.line;
    alloc_entry_o.kind = sf_kind_of(req_i.op, req_i.source);
    alloc_entry_o.op = req_i.op;
    alloc_entry_o.source = req_i.source;
    alloc_entry_o.recovery = recovery_i[req_i.domain];
    alloc_entry_o.in_pipe = 1'b1;
  end

  always_comb begin
    start_o = '0;
    start_o.started = started;
    start_o.busy = req_valid_i && !started && (!init_done_i ||
        (legal && !dirty && (line_busy || sweep_refused)));
    start_o.full = legal && !dirty && !line_busy && !sweep_refused && (free_count_i < needed);
    start_o.htn = dirty ? req_i.htn : alloc_htn_i;
  end

  // Operation for stage 1
  always_comb begin
    operation_o = '0;
    operation_o.valid = started;
    operation_o.kill = sweep_kill_i[req_i.domain];
    operation_o.domain = req_i.domain;
    operation_o.op = req_i.op;
    operation_o.source = req_i.source;
    operation_o.line = req_i.line;
    operation_o.htn = dirty ? req_i.htn : alloc_htn_i;
    operation_o.id = req_i.id;
    operation_o.recovery = recovery_i[req_i.domain];
  end

`ifndef SYNTHESIS
  a_start_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i && init_done_i |-> turn_ok)
  else $error("lc_sf_start: operation offered outside its turn cycle");

  a_start_excl :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {start_o.started, start_o.busy, start_o.full}
  ))
  else $error("lc_sf_start: start result not exclusive");
`endif

endmodule
