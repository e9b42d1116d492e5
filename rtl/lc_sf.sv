// Snoop filter, home transaction tables and the home pipeline that starts
// coherent operations
//
// The home offers one operation per home turn cycle. Stage 0 looks its line
// up and reads the filter set, stage 1 forwards the recent writes into the
// set and decides, stage 2 waits for the label check, and stage 3 writes the
// filter and hands the actions back. Each filter way is its own RAM bank of
// words that pack four sets, so a domain reads and writes only the banks of
// the ways SF_WAYS gives it, and a word holds one domain's entries. A
// way with its drain bit set takes no new line, and a walk in turn cycle 3
// back-invalidates the lines left in it. A region recall uses the same walk
// to find the peer's lines of one region.

module lc_sf
  import lc_pkg::*;
  import lc_sf_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter int unsigned Entries = SfEntries,
    parameter int unsigned HoldSlots = SfHoldSlots,
    parameter int unsigned Queries = 2,
    parameter int unsigned EventPorts = 4,
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned AnswerBuffers = 2,
    /* verilator lint_on VARHIDDEN */
    parameter type req_t = lc_sf_req_t,
    parameter type start_t = lc_sf_start_t,
    parameter type cancel_t = lc_sf_cancel_t,
    parameter type label_t = lc_sf_label_t,
    parameter type act_t = lc_sf_act_t,
    parameter type event_t = lc_sf_event_t,
    parameter type hold_t = lc_sf_hold_t,
    parameter type query_t = lc_sf_query_t,
    parameter type entry_t = lc_sf_entry_t,
    parameter type back_inv_t = lc_sf_back_inv_t,
    parameter type region_walk_t = lc_sf_region_walk_t,
    parameter type region_find_t = lc_sf_region_find_t,
    parameter type fields_t = lc_sf_fields_t,
    localparam int unsigned HoldPorts = 2
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input lc_time_t                    time_i,
    input lc_tables_t                  tables_i,
    input logic       [MaxDomains-1:0] recovery_i,

    // Sweeps
    output logic                  init_done_o,
    input  logic [MaxDomains-1:0] sweep_start_i,
    output logic [MaxDomains-1:0] sweep_busy_o,
    output logic [   MaxWays-1:0] drained_o,
    input  logic [MaxDomains-1:0] drain_room_i,

    // Region recall walk
    input  region_walk_t region_walk_i,
    output region_find_t region_find_o,

    // Stage 0
    input  logic   req_valid_i,
    input  req_t   req_i,
    output start_t start_o,

    // Stage 1
    output logic    cancel_valid_o,
    output cancel_t cancel_o,

    // Stage 3
    input  label_t label_i,
    output logic   act_valid_o,
    output act_t   act_o,

    // Back-invalidations that waited for their line's peer read
    output logic      [MaxDomains-1:0] back_inv_valid_o,
    output back_inv_t [MaxDomains-1:0] back_inv_o,
    input  logic      [MaxDomains-1:0] back_inv_take_i,

    // Table events, and the entries whose confirmation the peer has acknowledged
    input logic   [EventPorts-1:0]              event_valid_i,
    input event_t [EventPorts-1:0]              event_i,
    input logic   [MaxDomains-1:0][Entries-1:0] confirmed_i,

    // Held write-backs and evicts
    input logic       [HoldPorts-1:0] hold_valid_i,
    input hold_t      [HoldPorts-1:0] hold_i,
    input logic       [HoldPorts-1:0] release_valid_i,
    input hold_slot_t [HoldPorts-1:0] release_slot_i,

    // Line lookups
    input  domain_t      [Queries-1:0] query_domain_i,
    input  line_offset_t [Queries-1:0] query_line_i,
    output query_t       [Queries-1:0] query_o,

    output entry_t  [MaxDomains-1:0][Entries-1:0] entry_o,
    output fields_t                               fields_o
);

  localparam int unsigned Domains = Cfg.num_domains;
  localparam int unsigned Sets = Cfg.sf_sets;
  localparam int unsigned Ways = Cfg.sf_ways;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned FilterTagWidth = LineOffsetWidth - SetWidth;
  localparam int unsigned WayWidth = $clog2(Ways);

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [FilterTagWidth-1:0] tag_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [Ways-1:0] way_mask_t;

  typedef struct packed {
    lc_sf_state_e state;
    tag_t         tag;
  } filter_entry_t;

  // Operation in stage 1
  typedef struct packed {
    lc_sf_operation_t operation;
    way_mask_t        own;
    way_mask_t        alloc;
    way_mask_t        sweep_mask;
    logic             region;
  } stage1_t;

  // Operation in stages 2 and 3
  typedef struct packed {
    lc_sf_operation_t operation;
    lc_sf_decision_t  decision;
    lc_sf_state_e     state;
    set_t             set;
    way_mask_t        mask;
    filter_entry_t    value;
    logic             victim;
    logic             victim_behind;
    line_offset_t     victim_line;
    htn_t             victim_htn;
    logic             buffer;
    logic             drain_last;
    way_mask_t        drain_ways;
    logic             write_ready;
  } stage_t;

  typedef struct packed {
    logic          valid;
    set_t          set;
    way_mask_t     mask;
    filter_entry_t value;
  } filter_write_t;

  // verilator lint_off UNUSEDSIGNAL
  // Only the turn, the turn cycle and two tables are read
  logic unused_inputs;
  assign unused_inputs = ^{time_i, tables_i};
  // verilator lint_on UNUSEDSIGNAL

  // Stage 1 issue, sweeps and walks
  logic init_done;
  logic s1_masked;
  logic [Domains-1:0] sweep_kill;
  logic [Domains-1:0] sweep_busy;
  way_mask_t [Domains-1:0] own;

  stage1_t s1_q;
  set_t s1_set;
  tag_t s1_tag;
  stage_t s2_q;
  stage_t s3_q;
  filter_write_t write_now;

  assign s1_set = s1_q.operation.line[SetWidth-1:0];
  assign s1_tag = s1_q.operation.line[LineOffsetWidth-1:SetWidth];

  // Stage 0: legality, lookup, allocation
  logic req_legal;
  logic req_dirty;
  logic req_read;
  logic lookup_entry_hit;
  logic lookup_hold_hit;
  logic lookup_peer_hold_hit;
  logic [1:0] free_count;
  logic alloc;
  htn_t alloc_htn;
  entry_t alloc_entry;
  lc_sf_operation_t start_operation;
  domain_t turn_owner;

  assign turn_owner = tables_i.home_owner[time_i.turn];

  lc_sf_start #(
      .Cfg    (Cfg),
      .req_t  (req_t),
      .start_t(start_t),
      .entry_t(entry_t)
  ) u_start (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (time_i.run),
      .turn_cycle_i (time_i.turn_cycle),
      .turn_owner_i (turn_owner),
      .recovery_i   (recovery_i),
      .init_done_i  (init_done),
      .sweep_busy_i (sweep_busy),
      .sweep_kill_i (sweep_kill),
      .stage1_i     (s1_q.operation),
      .req_valid_i  (req_valid_i),
      .req_i        (req_i),
      .start_o      (start_o),
      .entry_hit_i  (lookup_entry_hit),
      .hold_hit_i   (lookup_hold_hit),
      .peer_hold_hit_i(lookup_peer_hold_hit),
      .free_count_i (free_count),
      .alloc_htn_i  (alloc_htn),
      .legal_o      (req_legal),
      .dirty_o      (req_dirty),
      .alloc_o      (alloc),
      .read_o       (req_read),
      .alloc_entry_o(alloc_entry),
      .operation_o  (start_operation)
  );

  logic filter_read;
  domain_t issue_domain;
  way_mask_t issue_alloc;
  set_t read_set;
  way_mask_t read_ways;
  logic region_walked;
  logic drain_result;
  logic drain_next;
  logic drain_last;
  logic [Ways-1:0] drained;

  lc_sf_issue #(
      .Cfg     (Cfg),
      .stage1_t(stage1_t)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .turn_owner_i    (turn_owner),
      .tables_i        (tables_i),
      .recovery_i      (recovery_i),
      .start_i         (start_operation),
      .start_read_i    (req_read),
      .read_o          (filter_read),
      .read_set_o      (read_set),
      .read_ways_o     (read_ways),
      .issue_domain_o  (issue_domain),
      .issue_alloc_o   (issue_alloc),
      .stage1_o        (s1_q),
      .own_o           (own),
      .sweep_start_i   (sweep_start_i[Domains-1:0]),
      .init_done_o     (init_done),
      .sweep_kill_o    (sweep_kill),
      .sweep_busy_o    (sweep_busy),
      .masked_o        (s1_masked),
      .written_i       (write_now.valid && s3_q.operation.sweep),
      .written_init_i  (s3_q.operation.init),
      .written_domain_i(s3_q.operation.domain),
      .written_set_i   (s3_q.set),
      .drain_room_i    (drain_room_i[Domains-1:0]),
      .region_walk_i   (region_walk_i),
      .region_walked_o (region_walked),
      .walk_result_i   (drain_result),
      .walk_next_i     (drain_next),
      .walk_last_o     (drain_last),
      .walk_done_i     (s3_q.operation.valid && s3_q.operation.drain && s3_q.drain_last),
      .walk_done_ways_i(s3_q.drain_ways),
      .drained_o       (drained)
  );

  always_comb begin
    drained_o = '0;
    drained_o[Ways-1:0] = drained;
  end

  // Filter banks, forwarding, hit, free way and victim
  logic s1_op;
  logic s1_hit;
  logic s1_free;
  lc_sf_state_e s1_state;
  way_mask_t hit_mask;
  way_mask_t free_mask;
  way_t victim_way;
  way_mask_t victim_mask;
  tag_t victim_tag;
  logic use_victim;
  way_mask_t pending_ways;
  logic drain_found;
  way_t drain_way;
  tag_t drain_tag;
  tag_t drain_line_tag;
  logic drain_more;
  logic buffer_free;
  lc_sf_decision_t decision;

  assign s1_op = s1_q.operation.valid && !s1_q.operation.sweep && !s1_q.operation.drain;

  // A peer read that misses takes a new way. The filter's hit tells it apart
  // from the decision, which would wait for the state of the hit way.
  logic s1_peer_read;

  assign s1_peer_read = s1_q.operation.source == LC_SF_SRC_PEER &&
      (s1_q.operation.op == LC_SF_OP_READ_SHARED || s1_q.operation.op == LC_SF_OP_READ_UNIQUE ||
       s1_q.operation.op == LC_SF_OP_CLEAN_UNIQUE);

  // Ways that the label-pending operation in stage 2 will write in this set
  assign pending_ways = (s2_q.operation.valid && !s2_q.operation.sweep && (s2_q.set == s1_set)) ? s2_q.mask : '0;

  lc_sf_filter #(
      .Cfg(Cfg)
  ) u_filter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_i        (filter_read),
      .read_set_i    (read_set),
      .read_ways_i   (read_ways),
      .write_i       (write_now.valid),
      .write_set_i   (write_now.set),
      .write_mask_i  (write_now.mask),
      .write_value_i (write_now.value),
      .issue_domain_i(issue_domain),
      .issue_alloc_i (issue_alloc),
      .domain_i      (s1_q.operation.domain),
      .set_i         (s1_set),
      .tag_i         (s1_tag),
      .own_i         (s1_q.own),
      .alloc_i       (s1_q.alloc),
      .masked_i      (s1_masked),
      .use_victim_i  (use_victim),
      .hit_o         (s1_hit),
      .state_o       (s1_state),
      .hit_mask_o    (hit_mask),
      .free_o        (s1_free),
      .free_mask_o   (free_mask),
      .victim_way_o  (victim_way),
      .victim_mask_o (victim_mask),
      .victim_tag_o  (victim_tag),
      .drain_ways_i  (s1_q.operation.drain ? s1_q.sweep_mask : '0),
      .drain_found_o (drain_found),
      .drain_way_o   (drain_way),
      .drain_tag_o   (drain_tag),
      .drain_line_tag_o(drain_line_tag),
      .drain_more_o  (drain_more),
      .region_i      (s1_q.region),
      .region_base_i (region_walk_i.base_page),
      .region_limit_i(region_walk_i.limit_page),
      .check_i       (s1_op && decision.filter_read),
      .new_way_i     (decision.new_way),
      .pending_ways_i(pending_ways)
  );

  lc_sf_decide u_decide (
      .op_i                (s1_q.operation.op),
      .source_i            (s1_q.operation.source),
      .state_i             (s1_state),
      .recovery_i          (s1_q.operation.recovery),
      .answer_buffer_free_i(buffer_free),
      .decision_o          (decision)
  );

  logic buffer_take;
  logic victim_busy;
  logic victim_behind_ok;
  logic victim_behind;
  logic victim_free;
  logic cancel;
  logic drain_alloc;
  logic victim_alloc;
  htn_t victim_htn;
  line_offset_t victim_line;
  entry_t victim_entry;
  way_mask_t target_mask;

  assign use_victim = s1_op && s1_peer_read && !s1_hit && !s1_free;
  assign victim_line = {s1_q.operation.drain ? drain_line_tag : victim_tag, s1_set};
  assign cancel = use_victim && ((victim_busy && !victim_behind_ok) || !(|s1_q.alloc));
  assign victim_behind = use_victim && !cancel && victim_behind_ok;

  // A drain walk back-invalidates the first line left in its ways, like a
  // victim, and leaves the set once that was the last one. A busy line or a
  // full table holds the walk on the set. A region walk only reports the
  // line it found, and reads the set again once the line has started.
  assign drain_result = s1_q.operation.valid && s1_q.operation.drain;
  assign drain_alloc = drain_result && !s1_q.region && drain_found && !victim_busy && victim_free;
  assign drain_next = !drain_found || (drain_alloc && !drain_more);
  assign victim_alloc = (use_victim && !cancel && !victim_behind) || drain_alloc;

  always_comb begin
    region_find_o = '0;
    region_find_o.found = drain_result && s1_q.region && drain_found;
    region_find_o.line = {drain_tag, s1_set};
    region_find_o.walked = region_walked;
  end

  // A snoop-shared takes one of the peer port's answer buffers when decided
  assign buffer_take = s1_op && (decision.snoop_peer == LC_SF_SNP_SHARED) &&
      !sweep_kill[s1_q.operation.domain];

  always_comb begin
    if (s1_hit) target_mask = hit_mask;
    else if (s1_free) target_mask = free_mask;
    else target_mask = victim_mask;
  end

  always_comb begin
    victim_entry = '0;
    victim_entry.valid = 1'b1;
    victim_entry.line = victim_line;
    victim_entry.kind = LC_SF_KIND_BACK_INV;
    victim_entry.op = s1_q.operation.op;
    victim_entry.source = LC_SF_SRC_PEER;
    victim_entry.recovery = s1_q.operation.recovery;
    victim_entry.in_pipe = 1'b1;
  end

  always_comb begin
    cancel_o = '0;
    cancel_o.domain = s1_q.operation.domain;
    cancel_o.op = s1_q.operation.op;
    cancel_o.source = s1_q.operation.source;
    cancel_o.line = s1_q.operation.line;
    cancel_o.id = s1_q.operation.id;
  end

  assign cancel_valid_o = cancel;

  // Stage 1 result, registered
  stage_t s2_d;

  always_comb begin
    s2_d = '0;
    s2_d.operation = s1_q.operation;
    s2_d.operation.valid = s1_q.operation.valid && !cancel;
    s2_d.operation.kill = s1_q.operation.kill ||
        (!s1_q.operation.init && sweep_kill[s1_q.operation.domain]);
    s2_d.set = s1_set;
    if (s1_q.operation.drain) begin
      s2_d.drain_last = drain_last;
      s2_d.drain_ways = s1_q.region ? '0 : s1_q.sweep_mask;
      if (drain_alloc) s2_d.mask = way_mask_t'(1) << drain_way;
      s2_d.victim = drain_alloc;
      s2_d.victim_line = victim_line;
      s2_d.victim_htn = victim_htn;
    end else if (s1_q.operation.sweep) begin
      s2_d.mask = s1_q.sweep_mask;
    end else begin
      s2_d.decision = decision;
      s2_d.state = s1_state;
      if (decision.filter_write) s2_d.mask = target_mask;
      if (decision.filter_new != LC_SF_I) begin
        s2_d.value.state = decision.filter_new;
        s2_d.value.tag   = s1_tag;
      end
      s2_d.victim = victim_alloc;
      s2_d.victim_behind = victim_behind;
      s2_d.victim_line = victim_line;
      s2_d.victim_htn = victim_htn;
      s2_d.buffer = buffer_take;
    end
  end

  // Stage 2 waits for the label result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
      s3_q <= '0;
    end else begin
      s2_q <= s2_d;
      s3_q <= s2_q;
      s3_q.operation.kill <= s2_q.operation.kill || (!s2_q.operation.init && sweep_kill[s2_q.operation.domain]);
      s3_q.buffer <= s2_q.buffer && !sweep_kill[s2_q.operation.domain];
      s3_q.write_ready <= s2_q.operation.valid && (|s2_q.mask) && !s2_q.operation.kill &&
          !(!s2_q.operation.init && sweep_kill[s2_q.operation.domain]);
    end
  end

  // Stage 3: label result, filter write, actions
  logic write_valid;
  logic finish;
  logic buffer_held;
  logic buffer_keep;
  lc_sf_finish_t finish_info;

  lc_sf_act #(
      .Cfg    (Cfg),
      .stage_t(stage_t),
      .label_t(label_t),
      .act_t  (act_t)
  ) u_act (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .stage_i      (s3_q),
      .label_i      (label_i),
      .sweep_kill_i (sweep_kill),
      .write_o      (write_valid),
      .act_valid_o  (act_valid_o),
      .act_o        (act_o),
      .finish_o     (finish),
      .finish_info_o(finish_info),
      .buffer_held_o(buffer_held),
      .buffer_keep_o(buffer_keep)
  );

  always_comb begin
    write_now.valid = write_valid;
    write_now.set   = s3_q.set;
    write_now.mask  = s3_q.mask;
    write_now.value = s3_q.value;
  end

  assign init_done_o = init_done;

  logic [Domains-1:0] back_inv_valid;
  back_inv_t [Domains-1:0] back_inv;

  always_comb begin
    back_inv_valid_o = '0;
    back_inv_o = '0;
    back_inv_valid_o[Domains-1:0] = back_inv_valid;
    back_inv_o[Domains-1:0] = back_inv;
  end

  always_comb begin
    sweep_busy_o = '0;
    sweep_busy_o[Domains-1:0] = sweep_busy;
  end

  // Tables and holds
  lc_sf_table #(
      .Cfg          (Cfg),
      .Entries      (Entries),
      .HoldSlots    (HoldSlots),
      .Queries      (Queries),
      .EventPorts   (EventPorts),
      .HoldPorts    (HoldPorts),
      .AnswerBuffers(AnswerBuffers),
      .event_t      (event_t),
      .hold_t       (hold_t),
      .query_t      (query_t),
      .entry_t      (entry_t),
      .back_inv_t   (back_inv_t),
      .fields_t     (fields_t)
  ) u_table (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lookup_domain_i     (req_i.domain),
      .lookup_line_i       (req_i.line),
      .lookup_entry_hit_o  (lookup_entry_hit),
      .lookup_hold_hit_o   (lookup_hold_hit),
      .lookup_peer_hold_hit_o(lookup_peer_hold_hit),
      .free_count_o        (free_count),
      .alloc_i             (alloc),
      .alloc_entry_i       (alloc_entry),
      .alloc_htn_o         (alloc_htn),
      .dirty_start_i       (req_legal && req_dirty),
      .dirty_domain_i      (req_i.domain),
      .dirty_htn_i         (req_i.htn),
      .victim_domain_i     (s1_q.operation.domain),
      .victim_line_i       (victim_line),
      .victim_busy_o       (victim_busy),
      .victim_behind_o     (victim_behind_ok),
      .victim_free_o       (victim_free),
      .victim_alloc_i      (victim_alloc),
      .victim_behind_i     (victim_behind),
      .victim_entry_i      (victim_entry),
      .victim_htn_o        (victim_htn),
      .cancel_i            (cancel),
      .cancel_domain_i     (s1_q.operation.domain),
      .cancel_htn_i        (s1_q.operation.htn),
      .finish_i            (finish),
      .finish_info_i       (finish_info),
      .buffer_free_o       (buffer_free),
      .buffer_take_i       (buffer_take),
      .buffer_give_i       (buffer_held && !buffer_keep),
      .buffer_give_domain_i(s3_q.operation.domain),
      .buffer_reset_i      (sweep_kill),
      .back_inv_valid_o    (back_inv_valid),
      .back_inv_o          (back_inv),
      .back_inv_take_i     (back_inv_take_i[Domains-1:0]),
      .event_valid_i       (event_valid_i),
      .event_i             (event_i),
      .confirmed_i         (confirmed_i),
      .hold_valid_i        (hold_valid_i),
      .hold_i              (hold_i),
      .release_valid_i     (release_valid_i),
      .release_slot_i      (release_slot_i),
      .query_domain_i      (query_domain_i),
      .query_line_i        (query_line_i),
      .query_o             (query_o),
      .entry_o             (entry_o),
      .fields_o            (fields_o)
  );

`ifndef SYNTHESIS
  a_own_ways_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_now.valid && !s3_q.operation.init |-> (write_now.mask & ~own[s3_q.operation.domain]) == '0)
  else $error("lc_sf: filter write to a way of another domain");

  a_cancel_busy_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cancel_valid_o |-> use_victim && (victim_busy || s1_q.alloc == '0))
  else $error("lc_sf: cancel without a busy victim");

  a_victim_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      victim_alloc && !s1_q.operation.drain |-> s1_q.alloc[victim_way])
  else $error("lc_sf: victim way not owned or draining");

  a_no_line_to_draining_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_op && decision.new_way && !s1_hit && !cancel |-> (s2_d.mask & ~s1_q.alloc) == '0)
  else $error("lc_sf: new line placed in a draining way");

  a_drain_in_own_ways :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_alloc |-> s1_q.sweep_mask[drain_way] && (s1_q.sweep_mask & ~s1_q.own) == '0)
  else $error("lc_sf: drain walk outside the domain's draining ways");

  a_new_way_from_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_op |-> decision.new_way == (s1_peer_read && !s1_hit))
  else $error("lc_sf: new way differs from the decision");

  a_ways_fit_groups :
  assert property (@(posedge clk_i) Ways <= MaxGroups && Entries <= (1 << lc_sf_pkg::HtnWidth) &&
      HoldSlots <= (1 << HoldSlotWidth))
  else $error("lc_sf: configuration does not fit the fixed widths");
`endif

endmodule
