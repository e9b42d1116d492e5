// Recovery mode of the home and the snoop answers lost with a reset peer
//
// A domain's home is in recovery from reset until the peer sends recovery
// done for the domain, or until a session starts with a fresh peer, which
// holds no copies. When the peer die resets, every peer snoop still
// outstanding is marked, and we answer the marked snoops as misses one per
// cycle, in cycles with no peer answer from the link and no merge in flight.
// The filter is cleared only after a session of the old peer, because before
// the first session nothing can have entered it.

module lc_home_recover
  import lc_pkg::*;
  import lc_sf_pkg::htn_t;
  import lc_sf_pkg::SfEntries;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type rx_pkt_t = lc_rx_pkt_t,
    localparam int unsigned NumDomains = Cfg.num_domains
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input  logic                     session_reset_i,
    input  logic                     peer_fresh_i,
    input  logic                     rx_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the opcode and domain are read
    input  rx_pkt_t                  rx_pkt_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     peer_reset_o,
    output logic                     sweep_start_o,
    output logic    [MaxDomains-1:0] recovery_o,

    // Peer snoops outstanding, and the one the home sends in this cycle
    input logic    [MaxDomains-1:0][SfEntries-1:0] peer_snoop_i,
    input logic                                    snoop_sent_i,
    input domain_t                                 snoop_sent_domain_i,
    input htn_t                                    snoop_sent_htn_i,

    // Stand-in miss answers
    input  logic    answer_busy_i,
    output logic    miss_valid_o,
    output domain_t miss_domain_o,
    output htn_t    miss_htn_o
);

  logic peer_reset;
  logic rx_recovered;

  assign peer_reset = session_reset_i && peer_fresh_i;
  assign rx_recovered = rx_valid_i && (rx_pkt_i.pkt.opcode == LC_OP_RECOVERED) &&
      ({1'b0, rx_pkt_i.domain} < (DomainWidth + 1)'(NumDomains));

  // Recovery flags
  logic [NumDomains-1:0] recovery_q;
  logic session_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      session_seen_q <= 1'b0;
    end else if (session_reset_i) begin
      session_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recovery_q <= '1;
    end else if (peer_reset) begin
      recovery_q <= '0;
    end else if (rx_recovered) begin
      recovery_q[rx_pkt_i.domain] <= 1'b0;
    end
  end

  always_comb begin
    recovery_o = '0;
    recovery_o[NumDomains-1:0] = recovery_q;
  end

  assign peer_reset_o  = peer_reset;
  assign sweep_start_o = peer_reset && session_seen_q;

  // Snoops lost with the peer. A mark drops as soon as its snoop is no longer
  // outstanding, so a later snoop on a reused entry is never answered here.
  logic [NumDomains-1:0][SfEntries-1:0] lost_q;
  logic [NumDomains-1:0][SfEntries-1:0] lost_d;

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      for (int e = 0; e < SfEntries; e++) begin
        if (peer_reset) begin
          lost_d[d][e] = peer_snoop_i[d][e] ||
              (snoop_sent_i && (snoop_sent_domain_i == domain_t'(d)) &&
               (snoop_sent_htn_i == htn_t'(e)));
        end else begin
          lost_d[d][e] = lost_q[d][e] && peer_snoop_i[d][e];
        end
      end
    end
  end

  // Pick one marked snoop, lowest domain first
  logic [NumDomains-1:0] domain_any;
  logic pick_any;
  domain_t pick_domain;
  logic pick_found;
  htn_t pick_htn;

  always_comb begin
    pick_any = 1'b0;
    pick_domain = '0;
    for (int d = NumDomains - 1; d >= 0; d--) begin
      domain_any[d] = |lost_q[d];
      if (domain_any[d]) begin
        pick_any = 1'b1;
        pick_domain = domain_t'(d);
      end
    end
  end

  lc_trk_pick #(
      .Width(SfEntries)
  ) u_pick (
      .request_i(lost_q[pick_domain]),
      .valid_o  (pick_found),
      .index_o  (pick_htn)
  );

  // The picked answer waits in a register for a free cycle
  logic miss_valid_q;
  domain_t miss_domain_q;
  htn_t miss_htn_q;
  logic miss_live;
  logic miss_taken;
  logic load;

  assign miss_live = miss_valid_q && peer_snoop_i[miss_domain_q][miss_htn_q];
  assign miss_taken = miss_live && !answer_busy_i && !peer_reset;
  assign load = pick_any && !peer_reset && (!miss_valid_q || miss_taken || !miss_live);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
      miss_valid_q <= 1'b0;
    end else begin
      lost_q <= lost_d;
      if (load) lost_q[pick_domain][pick_htn] <= 1'b0;
      if (peer_reset) miss_valid_q <= 1'b0;
      else if (load) miss_valid_q <= 1'b1;
      else if (miss_taken || !miss_live) miss_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      miss_domain_q <= pick_domain;
      miss_htn_q <= pick_htn;
    end
  end

  assign miss_valid_o  = miss_taken;
  assign miss_domain_o = miss_domain_q;
  assign miss_htn_o    = miss_htn_q;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_pick_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_any |-> pick_found)
  else $error("lc_home_recover: a domain with a lost snoop and none found");

  a_no_recovered_from_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(peer_reset && rx_recovered))
  else $error("lc_home_recover: recovery done in the cycle of a new session");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
