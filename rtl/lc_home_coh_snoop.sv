// Snoops of the coherent home and their answers
//
// Local snoops leave to the port in stage 3 of their operation, and peer
// snoops, probes and back-invalidations are formed here for the domain's
// transmit queue. We count each domain's snoops from issue to answer, which
// gives the room a read or a drain walk needs, and decode the answers from
// the port and from the link.

module lc_home_coh_snoop
  import lc_pkg::*;
  import lc_sf_pkg::lc_sf_act_t;
  import lc_sf_pkg::lc_sf_back_inv_t;
  import lc_sf_pkg::lc_sf_fields_t;
  import lc_sf_pkg::htn_t;
  import lc_sf_pkg::SfEntries;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type rx_pkt_t = lc_rx_pkt_t,
    parameter type home_snp_t = lc_home_snp_t,
    parameter type home_snp_rsp_t = lc_home_snp_rsp_t,
    localparam int unsigned NumDomains = Cfg.num_domains
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic peer_reset_i,

    // Stage 3 actions
    input lc_sf_act_t act_i,
    input logic       act_local_snoop_i,
    input logic       act_peer_snoop_i,

    // Back-invalidations that waited for their line's peer read
    input  logic            [MaxDomains-1:0] back_inv_valid_i,
    input  lc_sf_back_inv_t [MaxDomains-1:0] back_inv_i,
    output logic            [MaxDomains-1:0] back_inv_take_o,

    // Local snoops, port side
    output logic          home_snp_valid_o,
    output home_snp_t     home_snp_o,
    input  logic          home_snp_rsp_valid_i,
    input  home_snp_rsp_t home_snp_rsp_i,

    // Peer snoops for the transmit queues
    output logic    [NumDomains-1:0] snoop_push_o,
    output lc_pkt_t [NumDomains-1:0] snoop_pkt_o,

    // Room for the snoops of a read, and of a drain walk
    output logic [NumDomains-1:0] room_o,
    output logic [MaxDomains-1:0] drain_room_o,

    // Packets from the peer and the stand-in misses for a reset peer
    input logic                                          rx_valid_i,
    input rx_pkt_t                                       rx_pkt_i,
    input logic                                          rx_domain_ok_i,
    input logic          [MaxDomains-1:0][SfEntries-1:0] peer_snoop_i,
    input lc_sf_fields_t                                 fields_i,
    input logic                                          lost_miss_i,
    input domain_t                                       lost_miss_domain_i,
    input htn_t                                          lost_miss_htn_i,

    // Answers
    output logic    local_answer_o,
    output domain_t local_answer_domain_o,
    output htn_t    local_answer_htn_o,
    output logic    local_answer_dirty_o,
    output logic    local_answer_miss_o,
    output logic    rx_answer_o,
    output logic    peer_answer_o,
    output domain_t peer_answer_domain_o,
    output htn_t    peer_answer_htn_o,
    output logic    peer_answer_dirty_o,
    output logic    peer_answer_miss_o
);

  localparam int unsigned LocalCountWidth = $clog2(LocalSnoopLimit + 1);
  localparam int unsigned PeerCountWidth = $clog2(PeerSnoopLimit + 1);

  function automatic lc_home_snp_op_e local_op_of(input lc_sf_pkg::lc_sf_snoop_e snoop);
    unique case (snoop)
      lc_sf_pkg::LC_SF_SNP_SHARED: return LC_HOME_SNP_SHARED;
      lc_sf_pkg::LC_SF_SNP_INV: return LC_HOME_SNP_INV;
      default: return LC_HOME_SNP_PROBE;
    endcase
  endfunction

  function automatic lc_opcode_e peer_op_of(input lc_sf_pkg::lc_sf_snoop_e snoop);
    unique case (snoop)
      lc_sf_pkg::LC_SF_SNP_SHARED: return LC_OP_SNP_SHARED;
      lc_sf_pkg::LC_SF_SNP_INV: return LC_OP_SNP_INV;
      default: return LC_OP_PROBE;
    endcase
  endfunction

  // Local snoops leave in stage 3
  assign home_snp_valid_o = act_local_snoop_i;
  always_comb begin
    home_snp_o        = '0;
    home_snp_o.domain = act_i.domain;
    home_snp_o.op     = local_op_of(act_i.snoop_local);
    home_snp_o.line   = act_i.line;
    home_snp_o.htn    = htn_field_t'(act_i.htn);
  end

  // A back-invalidation snoops the victim line under the victim's own entry
  lc_pkt_t peer_snoop;
  lc_snp_body_t peer_snoop_body;

  always_comb begin
    peer_snoop_body = '0;
    peer_snoop = '0;
    if (act_i.victim) begin
      peer_snoop_body.line = act_i.victim_line;
      peer_snoop.opcode    = peer_op_of(act_i.victim_snoop);
      peer_snoop.tracker   = tracker_t'(act_i.victim_htn);
    end else begin
      peer_snoop_body.line = act_i.line;
      peer_snoop.opcode    = peer_op_of(act_i.snoop_peer);
      peer_snoop.tracker   = tracker_t'(act_i.htn);
    end
    if (peer_snoop.opcode != LC_OP_PROBE) peer_snoop.body = peer_snoop_body;
  end

  // Back-invalidations behind a peer read, under that read's entry
  lc_pkt_t [NumDomains-1:0] back_inv_snoop;
  lc_snp_body_t [NumDomains-1:0] back_inv_body;

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      back_inv_body[d] = '0;
      back_inv_body[d].line = back_inv_i[d].line;
      back_inv_snoop[d] = '0;
      back_inv_snoop[d].tracker = tracker_t'(back_inv_i[d].htn);
      if (back_inv_i[d].probe) begin
        back_inv_snoop[d].opcode = LC_OP_PROBE;
      end else begin
        back_inv_snoop[d].opcode = LC_OP_SNP_INV;
        back_inv_snoop[d].body   = back_inv_body[d];
      end
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_snoop_push
    assign snoop_push_o[d] = (act_peer_snoop_i && (act_i.domain == domain_t'(d)) &&
                              !peer_reset_i) || back_inv_take_o[d];
    assign snoop_pkt_o[d] = back_inv_take_o[d] ? back_inv_snoop[d] : peer_snoop;
  end

  // Local answers
  assign local_answer_o = home_snp_rsp_valid_i;
  assign local_answer_domain_o = home_snp_rsp_i.domain;
  assign local_answer_htn_o = htn_t'(home_snp_rsp_i.htn);
  assign local_answer_dirty_o = local_answer_o && (home_snp_rsp_i.answer == LC_ANSWER_DIRTY);
  assign local_answer_miss_o = local_answer_o && (home_snp_rsp_i.answer == LC_ANSWER_MISS);

  // A snoop lost with a reset peer is answered as a miss in a cycle without
  // a peer answer from the link. An answer for an entry without a peer snoop
  // is one sent again after a new session and is dropped.
  // verilator lint_off UNUSEDSIGNAL
  // Reserved body bits are zero and ignored.
  lc_answer_body_t peer_answer_body;
  // verilator lint_on UNUSEDSIGNAL

  assign peer_answer_body = lc_answer_body_t'(rx_pkt_i.pkt.body);
  assign rx_answer_o = rx_valid_i && rx_domain_ok_i &&
      (rx_pkt_i.pkt.opcode inside {LC_OP_SNP_RSP, LC_OP_SNP_RSP_DAT, LC_OP_PROBE_RSP}) &&
      peer_snoop_i[rx_pkt_i.domain][htn_t'(rx_pkt_i.pkt.tracker)];
  assign peer_answer_o = rx_answer_o || lost_miss_i;
  assign peer_answer_domain_o = rx_answer_o ? rx_pkt_i.domain : lost_miss_domain_i;
  assign peer_answer_htn_o = rx_answer_o ? htn_t'(rx_pkt_i.pkt.tracker) : lost_miss_htn_i;
  assign peer_answer_dirty_o = rx_answer_o && (rx_pkt_i.pkt.opcode == LC_OP_SNP_RSP_DAT);
  assign peer_answer_miss_o =
      (lost_miss_i && !fields_i.denied[{lost_miss_domain_i, lost_miss_htn_i}]) ||
      (rx_answer_o && (rx_pkt_i.pkt.opcode == LC_OP_SNP_RSP) &&
       (peer_answer_body.answer == LC_ANSWER_MISS));

  // Snoops outstanding per domain, counted from issue to answer
  logic [NumDomains-1:0][LocalCountWidth-1:0] local_count_q;
  logic [NumDomains-1:0][ PeerCountWidth-1:0] peer_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_count_q <= '0;
      peer_count_q  <= '0;
    end else begin
      for (int d = 0; d < NumDomains; d++) begin
        local_count_q[d] <= local_count_q[d] +
            LocalCountWidth'(act_local_snoop_i && (act_i.domain == domain_t'(d))) -
            LocalCountWidth'(local_answer_o && (local_answer_domain_o == domain_t'(d)));
        peer_count_q[d] <= peer_count_q[d] +
            PeerCountWidth'(act_peer_snoop_i && (act_i.domain == domain_t'(d))) +
            PeerCountWidth'(back_inv_take_o[d]) -
            PeerCountWidth'(peer_answer_o && (peer_answer_domain_o == domain_t'(d)));
      end
    end
  end

  // The home decides on a read two cycles before its start, and its snoop is
  // counted after stage 3. With two turns of a domain back to back, two of its
  // reads can be past that decision and not yet counted, so a read needs two
  // free places.
  for (genvar d = 0; d < NumDomains; d++) begin : g_room
    assign room_o[d] = ({1'b0, local_count_q[d]} + (LocalCountWidth + 1)'(2) <=
                        (LocalCountWidth + 1)'(LocalSnoopLimit)) &&
        ({1'b0, peer_count_q[d]} + (PeerCountWidth + 1)'(2) <=
         (PeerCountWidth + 1)'(PeerSnoopLimit));
  end

  // A back-invalidation that waited for its line's peer read leaves when no
  // stage 3 snoop of the domain is queued in the same cycle, and keeps the two
  // places of the reads that may not be counted yet. It is not taken in the
  // cycle of a peer reset, because the snoop queues drop what they get then
  // and the lost-snoop marks only see stage 3 snoops.
  for (genvar d = 0; d < MaxDomains; d++) begin : g_back_inv_take
    if (d < NumDomains) begin : g_domain
      assign back_inv_take_o[d] = back_inv_valid_i[d] && !peer_reset_i &&
          !(act_peer_snoop_i && (act_i.domain == domain_t'(d))) &&
          ({1'b0, peer_count_q[d]} + (PeerCountWidth + 1)'(2) < (PeerCountWidth + 1)'(PeerSnoopLimit));
    end else begin : g_none
      assign back_inv_take_o[d] = 1'b0;
    end
  end

  // A drain walk in turn cycle 3 sends its snoop after the reads of this turn
  // and of the next one may have started, so it needs three free places
  always_comb begin
    drain_room_o = '0;
    for (int d = 0; d < NumDomains; d++) begin
      drain_room_o[d] = peer_count_q[d] <= PeerCountWidth'(PeerSnoopLimit - 3);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // Only the fields of a snoop and the headers of answers are used here
  logic unused_inputs;
  assign unused_inputs = ^{act_i, home_snp_rsp_i.data, rx_pkt_i.data, fields_i};
  // verilator lint_on UNUSEDSIGNAL

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  for (genvar d = 0; d < NumDomains; d++) begin : g_limit_check
    a_local_snoop_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        local_count_q[d] <= LocalCountWidth'(LocalSnoopLimit))
    else $error("lc_home_coh_snoop: more than LocalSnoopLimit local snoops outstanding");

    a_peer_snoop_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        peer_count_q[d] <= PeerCountWidth'(PeerSnoopLimit))
    else $error("lc_home_coh_snoop: more than PeerSnoopLimit peer snoops outstanding");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
