// Write-backs and evicts held at the home, with their line searches
//
// Each slot holds one line of one domain. A release and a hold on the same
// slot in one cycle leave the new hold. Stage 0, the stage 1 victim and the
// queries search every slot for a line of their domain.

module lc_sf_hold
  import lc_pkg::*;
  import lc_sf_pkg::*;
#(
    parameter int unsigned HoldSlots = SfHoldSlots,
    parameter int unsigned HoldPorts = 2,
    parameter int unsigned Queries = 2,
    parameter type hold_t = lc_sf_hold_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic       [HoldPorts-1:0] hold_valid_i,
    input hold_t      [HoldPorts-1:0] hold_i,
    input logic       [HoldPorts-1:0] release_valid_i,
    input hold_slot_t [HoldPorts-1:0] release_slot_i,

    // Stage 0 and stage 1 searches
    input  domain_t      lookup_domain_i,
    input  line_offset_t lookup_line_i,
    output logic         lookup_hit_o,
    output logic         lookup_peer_hit_o,
    input  domain_t      victim_domain_i,
    input  line_offset_t victim_line_i,
    output logic         victim_hit_o,

    // Queries
    input  domain_t      [Queries-1:0] query_domain_i,
    input  line_offset_t [Queries-1:0] query_line_i,
    output logic         [Queries-1:0] query_hit_o,
    output hold_slot_t   [Queries-1:0] query_slot_o
);

  typedef struct packed {
    logic         valid;
    domain_t      domain;
    line_offset_t line;
  } hold_entry_t;

  localparam int unsigned LocalHolds = MaxDomains * SfLocalHolds;
  localparam int unsigned TrackerHolds = HoldSlots - LocalHolds - MaxDomains * SfOrphanHolds;

  hold_entry_t [HoldSlots-1:0] holds_q;
  hold_entry_t [HoldSlots-1:0] holds_d;

  function automatic logic [HoldSlots-1:0] hold_matches(
      input hold_entry_t [HoldSlots-1:0] holds, input domain_t domain, input line_offset_t line);
    logic [HoldSlots-1:0] found;
    for (int h = 0; h < HoldSlots; h++) begin
      found[h] = holds[h].valid && (holds[h].domain == domain) && (holds[h].line == line);
    end
    return found;
  endfunction

  // Searches
  logic [HoldSlots-1:0] lookup_found;

  assign lookup_found = hold_matches(holds_q, lookup_domain_i, lookup_line_i);
  assign lookup_hit_o = |lookup_found;
  assign lookup_peer_hit_o = |lookup_found[TrackerHolds-1:0];
  assign victim_hit_o = |hold_matches(holds_q, victim_domain_i, victim_line_i);

  for (genvar q = 0; q < Queries; q++) begin : g_query
    logic [HoldSlots-1:0] found;

    assign found = hold_matches(holds_q, query_domain_i[q], query_line_i[q]);

    lc_trk_pick #(
        .Width(HoldSlots)
    ) u_pick (
        .request_i(found),
        .valid_o  (query_hit_o[q]),
        .index_o  (query_slot_o[q])
    );
  end

  // Release before hold
  //
  // Every slot decodes the ports that address it. Writing holds_d at the
  // ports' slot numbers would build a multiplexer over all slots per port.
  for (genvar h = 0; h < HoldSlots; h++) begin : g_slot
    hold_entry_t slot_d;

    always_comb begin
      slot_d = holds_q[h];
      for (int p = 0; p < HoldPorts; p++) begin
        if (release_valid_i[p] && release_slot_i[p] == hold_slot_t'(h)) slot_d.valid = 1'b0;
      end
      for (int p = 0; p < HoldPorts; p++) begin
        if (hold_valid_i[p] && hold_i[p].slot == hold_slot_t'(h)) begin
          slot_d.valid  = 1'b1;
          slot_d.domain = hold_i[p].domain;
          slot_d.line   = hold_i[p].line;
        end
      end
    end

    assign holds_d[h] = slot_d;
  end

  // Storage by holder: the peer tracker numbers, the local write lines and
  // the orphan places of each domain
  localparam int unsigned HoldGroups = 2 + MaxDomains;

  function automatic int unsigned group_base(int unsigned group);
    if (group == 0) return 0;
    if (group == 1) return TrackerHolds;
    return TrackerHolds + LocalHolds + (group - 2) * SfOrphanHolds;
  endfunction

  function automatic int unsigned group_size(int unsigned group);
    if (group == 0) return TrackerHolds;
    if (group == 1) return LocalHolds;
    return SfOrphanHolds;
  endfunction

  for (genvar g = 0; g < HoldGroups; g++) begin : g_group
    localparam int unsigned Base = group_base(g);
    localparam int unsigned Size = group_size(g);

    hold_entry_t [Size-1:0] group_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_q <= '0;
      end else begin
        group_q <= holds_d[Base+:Size];
      end
    end

    assign holds_q[Base+:Size] = group_q;
  end

`ifndef SYNTHESIS
  for (genvar p = 0; p < HoldPorts; p++) begin : g_hold_checks
    a_hold_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hold_valid_i[p] |-> !holds_q[hold_i[p].slot].valid ||
        (release_valid_i[0] && release_slot_i[0] == hold_i[p].slot) ||
        (release_valid_i[HoldPorts-1] && release_slot_i[HoldPorts-1] == hold_i[p].slot))
    else $error("lc_sf_hold: hold on an occupied slot");

    a_release_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_valid_i[p] |-> holds_q[release_slot_i[p]].valid)
    else $error("lc_sf_hold: release of a free slot");
  end

  a_groups_fit :
  assert property (@(posedge clk_i) HoldSlots > LocalHolds + MaxDomains * SfOrphanHolds)
  else $error("lc_sf_hold: no hold slots left for the peer trackers");

  a_slots_fit :
  assert property (@(posedge clk_i) HoldSlots <= (1 << HoldSlotWidth))
  else $error("lc_sf_hold: hold slots do not fit the slot number");
`endif

endmodule
