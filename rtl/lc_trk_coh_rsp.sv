// Coherent responses and snoops from the peer
//
// Snoops and probes from the peer go straight to lc_port with the count of
// the domain's grants that arrived before them. Coherent responses are
// chosen one per response turn, from the peer's grants in arrival order or
// from a lowest-number pick of the other completed coherent trackers, and
// offered in the cycle before the turn. The port then holds the response
// until the cluster has taken it.

module lc_trk_coh_rsp
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type rx_pkt_t = lc_rx_pkt_t,
    parameter type coh_line_rsp_t = lc_coh_line_rsp_t,
    localparam int unsigned NumTrackers = Cfg.num_trackers,
    localparam int unsigned IndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the rotation fields of the time base are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic session_reset_i,

    // Snoops from the peer, to lc_port
    input  logic                               rx_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_pkt_t                            rx_pkt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               link_snp_valid_o,
    output lc_home_snp_t                       link_snp_o,
    output logic         [           7:0]      link_snp_grants_o,
    output logic         [MaxDomains-1:0][7:0] grants_delivered_o,

    // Trackers and their coherent fields
    input domain_t                        select_domain_i,
    input domain_t      [NumTrackers-1:0] tracker_domain_i,
    input logic         [NumTrackers-1:0] done_i,
    input logic         [NumTrackers-1:0] coh_i,
    input logic         [NumTrackers-1:0] coh_local_i,
    input logic         [NumTrackers-1:0] coh_has_data_i,
    input logic         [CohTagWidth-1:0] coh_tag_i       [NumTrackers],
    input line_offset_t [NumTrackers-1:0] line_i,
    input part_id_t     [NumTrackers-1:0] pid_i,
    input lc_resp_e                       resp_i          [NumTrackers],
    input lc_mesi_e                       coh_state_i     [NumTrackers],
    input logic                           alloc_i,
    input logic         [ IndexWidth-1:0] alloc_index_i,
    input logic                           rx_grant_hit_i,
    input logic         [ IndexWidth-1:0] rx_index_i,

    // Inbound buffer read in turn cycle 1
    output logic                        coh_read_o,
    output logic       [IndexWidth-1:0] coh_choice_index_o,
    input  line_data_t                  inbound_rdata_i,

    // Response taken by the port, and the tracker the port holds
    output logic                  coh_take_o,
    output logic [IndexWidth-1:0] coh_index_o,
    output logic                  port_valid_o,
    output logic [IndexWidth-1:0] port_index_o,

    // Coherent responses to lc_port and their delivery to the cluster
    output logic                           coh_rsp_valid_o,
    output coh_line_rsp_t                  coh_rsp_o,
    input  logic          [MaxDomains-1:0] coh_rsp_ready_i,
    input  logic                           coh_delivered_i,

    // Local coherent response delivered, to lc_home
    output logic     coh_delivered_valid_o,
    output domain_t  coh_delivered_domain_o,
    output tracker_t coh_delivered_tracker_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned DomainListWidth = (NumDomains > 1) ? $clog2(NumDomains) : 1;
  localparam int unsigned GroupSize = Cfg.tracker_group;
  localparam int unsigned NumGroups = (NumTrackers + GroupSize - 1) / GroupSize;
  localparam int unsigned OffsetWidth = (GroupSize > 1) ? $clog2(GroupSize) : 1;
  localparam int unsigned GroupPickWidth = (NumGroups > 1) ? $clog2(NumGroups) : 1;
  localparam logic [TurnCycleWidth-1:0] LastCycle = TurnCycleWidth'(Cfg.turn_cycles - 1);
  localparam logic [TurnCycleWidth-1:0] SelectCycle = TurnCycleWidth'(Cfg.turn_cycles - 2);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [DomainListWidth-1:0] domain_list_t;

  function automatic logic domain_live(domain_t domain);
    return int'(domain) < int'(NumDomains);
  endfunction

  logic   present_cycle;
  logic   coh_read;
  index_t coh_choice_index;

  assign present_cycle = time_i.run && (time_i.turn_cycle == LastCycle);

  // Snoops and probes from the peer go to lc_port with the count of the
  // domain's grants that arrived before them
  logic [NumDomains-1:0][7:0] grants_arrived_q;
  logic [NumDomains-1:0][7:0] grants_delivered_q;
  // Only the line of a snoop body is defined
  /* verilator lint_off UNUSEDSIGNAL */
  lc_snp_body_t snp_body;
  /* verilator lint_on UNUSEDSIGNAL */

  assign snp_body = lc_snp_body_t'(rx_pkt_i.pkt.body);
  assign link_snp_valid_o = rx_valid_i && !session_reset_i &&
      (rx_pkt_i.pkt.opcode inside {LC_OP_SNP_SHARED, LC_OP_SNP_INV, LC_OP_PROBE});

  always_comb begin
    link_snp_o = '0;
    link_snp_o.domain = rx_pkt_i.domain;
    link_snp_o.htn = rx_pkt_i.pkt.tracker;
    unique case (rx_pkt_i.pkt.opcode)
      LC_OP_SNP_SHARED: link_snp_o.op = LC_HOME_SNP_SHARED;
      LC_OP_SNP_INV: link_snp_o.op = LC_HOME_SNP_INV;
      default: link_snp_o.op = LC_HOME_SNP_PROBE;
    endcase
    if (rx_pkt_i.pkt.opcode != LC_OP_PROBE) link_snp_o.line = snp_body.line;
    link_snp_grants_o  = grants_arrived_q[domain_list_t'(rx_pkt_i.domain)];
    grants_delivered_o = '0;
    for (int d = 0; d < NumDomains; d++) grants_delivered_o[d] = grants_delivered_q[d];
  end

  // Coherent responses. Grants from the peer leave in arrival order, because
  // a snoop from the peer waits for the grants that arrived before it. Local
  // grants and completed write-backs and evicts need no order and are found
  // by a pick of the lowest number. In turn cycle 1 before a response turn of
  // s we choose between the two, alternating when both have a response, and
  // read its line, in turn cycle 3 we offer it, and the tracker waits for the
  // cluster to take it once the port has. The inbound buffer's read port is
  // free in turn cycle 1.
  logic coh_select_cycle;
  logic coh_found;
  index_t coh_found_index;
  logic coh_found_data;
  logic [NumDomains-1:0] grant_nonempty;
  index_t [NumDomains-1:0] grant_head;
  index_t list_head;
  logic [NumTrackers-1:0] coh_listed_q;
  logic [NumDomains-1:0] prefer_list_q;
  logic list_ready;
  logic use_list;
  logic coh_from_list_q;
  logic port_listed_q;
  logic coh_pick;
  logic coh_read_q;
  logic coh_sel_q;
  index_t coh_index_q;
  domain_t coh_domain_q;
  line_data_t coh_line_q;
  logic coh_take;
  logic port_valid_q;
  index_t port_index_q;

  assign coh_select_cycle = time_i.run && (time_i.turn_cycle == SelectCycle - 1'b1);

  // The lowest-number pick is made in two steps. Every group picks its own
  // lowest tracker from flops alone, so only the pick among the groups of the
  // selected domain waits for the ownership table, which is an input. Every
  // tracker of a group has the group's owner.
  logic [NumGroups-1:0] group_request;
  index_t [NumGroups-1:0] group_index;
  logic [NumGroups-1:0] group_has_data;
  logic [GroupPickWidth-1:0] found_group;

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    localparam int unsigned First = g * GroupSize;
    localparam int unsigned Size = (First + GroupSize <= NumTrackers) ? GroupSize :
        NumTrackers - First;

    logic [GroupSize-1:0] request;
    logic [GroupSize-1:0] has_data;
    logic found;
    logic [OffsetWidth-1:0] offset;

    always_comb begin
      request  = '0;
      has_data = '0;
      for (int i = 0; i < Size; i++) begin
        request[i]  = done_i[First+i] && coh_i[First+i] && !coh_listed_q[First+i];
        has_data[i] = coh_has_data_i[First+i];
      end
    end

    lc_trk_pick #(
        .Width(GroupSize)
    ) u_pick (
        .request_i(request),
        .valid_o  (found),
        .index_o  (offset)
    );

    assign group_request[g]  = found && tracker_domain_i[First] == select_domain_i;
    assign group_index[g]    = index_t'(First) + index_t'(offset);
    assign group_has_data[g] = has_data[offset];
  end

  lc_trk_pick #(
      .Width(NumGroups)
  ) u_coh_pick (
      .request_i(group_request),
      .valid_o  (coh_found),
      .index_o  (found_group)
  );

  assign coh_found_index = group_index[found_group];
  assign coh_found_data = group_has_data[found_group];

  assign list_head = grant_head[domain_list_t'(select_domain_i)];
  assign list_ready = grant_nonempty[domain_list_t'(select_domain_i)] && done_i[list_head];
  assign use_list = list_ready && (!coh_found || prefer_list_q[domain_list_t'(select_domain_i)]);
  assign coh_choice_index = use_list ? list_head : coh_found_index;
  assign coh_pick = coh_select_cycle && domain_live(select_domain_i) && (list_ready || coh_found);
  assign coh_read = coh_pick && (use_list ? coh_has_data_i[list_head] : coh_found_data);
  assign coh_rsp_valid_o = coh_sel_q && present_cycle;
  assign coh_take = coh_rsp_valid_o && coh_rsp_ready_i[coh_domain_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_read_q   <= 1'b0;
      coh_sel_q    <= 1'b0;
      coh_index_q  <= '0;
      coh_domain_q <= '0;
      port_valid_q <= 1'b0;
      port_index_q <= '0;
      coh_from_list_q <= 1'b0;
      port_listed_q <= 1'b0;
      prefer_list_q <= '0;
      coh_listed_q <= '0;
      grants_arrived_q <= '0;
      grants_delivered_q <= '0;
    end else begin
      coh_read_q <= coh_read;
      if (coh_pick) begin
        coh_sel_q    <= 1'b1;
        coh_index_q  <= coh_choice_index;
        coh_domain_q <= select_domain_i;
        coh_from_list_q <= use_list;
        if (list_ready && coh_found) prefer_list_q[domain_list_t'(select_domain_i)] <= !use_list;
      end else if (present_cycle) begin
        coh_sel_q <= 1'b0;
      end
      if (coh_take) begin
        port_valid_q  <= 1'b1;
        port_index_q  <= coh_index_q;
        port_listed_q <= coh_from_list_q;
      end else if (coh_delivered_i) begin
        port_valid_q <= 1'b0;
      end
      if (coh_delivered_i && port_listed_q)
        grants_delivered_q[domain_list_t'(tracker_domain_i[port_index_q])] <=
            grants_delivered_q[domain_list_t'(tracker_domain_i[port_index_q])] + 1'b1;
      if (rx_grant_hit_i) begin
        coh_listed_q[rx_index_i] <= 1'b1;
        grants_arrived_q[domain_list_t'(rx_pkt_i.domain)] <=
            grants_arrived_q[domain_list_t'(rx_pkt_i.domain)] + 1'b1;
      end
      if (alloc_i) coh_listed_q[alloc_index_i] <= 1'b0;
    end
  end

  // Grants from the peer in arrival order, per domain
  lc_trk_list #(
      .NumLists  (NumDomains),
      .NumEntries(NumTrackers),
      .NumPops   (1)
  ) u_grant_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rx_grant_hit_i),
      .push_list_i (domain_list_t'(rx_pkt_i.domain)),
      .push_entry_i(rx_index_i),
      .pop_valid_i (coh_take && coh_from_list_q),
      .pop_list_i  (domain_list_t'(coh_domain_q)),
      .nonempty_o  (grant_nonempty),
      .head_o      (grant_head)
  );

  always_ff @(posedge clk_i) begin
    if (coh_read_q) coh_line_q <= inbound_rdata_i;
  end

  always_comb begin
    coh_rsp_o = '0;
    coh_rsp_o.domain = coh_domain_q;
    coh_rsp_o.tag = coh_tag_i[coh_index_q];
    coh_rsp_o.line = line_i[coh_index_q];
    coh_rsp_o.pid = pid_i[coh_index_q];
    coh_rsp_o.resp = resp_i[coh_index_q];
    coh_rsp_o.state = coh_state_i[coh_index_q];
    coh_rsp_o.has_data = coh_has_data_i[coh_index_q];
    if (coh_has_data_i[coh_index_q]) coh_rsp_o.data = coh_line_q;
  end

  assign coh_delivered_valid_o = coh_delivered_i && port_valid_q && coh_local_i[port_index_q];
  assign coh_delivered_domain_o = tracker_domain_i[port_index_q];
  assign coh_delivered_tracker_o = tracker_t'(port_index_q);

  // Outputs
  assign coh_read_o = coh_read;
  assign coh_choice_index_o = coh_choice_index;
  assign coh_take_o = coh_take;
  assign coh_index_o = coh_index_q;
  assign port_valid_o = port_valid_q;
  assign port_index_o = port_index_q;

`ifndef SYNTHESIS
  // The two-step pick against a pick over every tracker
  logic [NumTrackers-1:0] flat_request;
  logic flat_found;
  index_t flat_index;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      flat_request[t] = done_i[t] && coh_i[t] && (tracker_domain_i[t] == select_domain_i) &&
          !coh_listed_q[t];
    end
  end

  lc_trk_pick #(
      .Width(NumTrackers)
  ) u_flat_pick (
      .request_i(flat_request),
      .valid_o  (flat_found),
      .index_o  (flat_index)
  );

  a_group_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_found == flat_found && (!flat_found || coh_found_index == flat_index))
  else $error("lc_trk_coh_rsp: group pick differs from the pick over every tracker");

  for (genvar t = 0; t < NumTrackers; t++) begin : g_group_owner
    a_group_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tracker_domain_i[t] == tracker_domain_i[(t/GroupSize)*GroupSize])
    else $error("lc_trk_coh_rsp: tracker %0d has an owner other than its group", t);
  end
`endif

endmodule
