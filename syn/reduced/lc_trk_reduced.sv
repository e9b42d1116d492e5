// lc_trk with 12 trackers for its layout

module lc_trk_reduced
  import lc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t time_i,
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic link_up_i,
    input logic session_reset_i,
    input logic session_timeout_i,
    input logic peer_fresh_i,

    // Line and coherent requests from lc_port
    input  logic                              req_valid_i,
    input  lc_line_req_t                      req_i,
    output logic             [MaxDomains-1:0] req_ready_o,
    output logic             [MaxDomains-1:0] req_spare_o,
    input  logic                              coh_req_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lc_coh_line_req_t                  coh_req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Snoops from the peer
    output logic                               link_snp_valid_o,
    output lc_home_snp_t                       link_snp_o,
    output logic         [           7:0]      link_snp_grants_o,
    output logic         [MaxDomains-1:0][7:0] grants_delivered_o,

    // Coherent responses
    output logic                              coh_rsp_valid_o,
    output lc_coh_line_rsp_t                  coh_rsp_o,
    input  logic             [MaxDomains-1:0] coh_rsp_ready_i,
    input  logic                              coh_delivered_i,
    output logic                              coh_delivered_valid_o,
    output domain_t                           coh_delivered_domain_o,
    output tracker_t                          coh_delivered_tracker_o,

    // Read lines and write completions
    output logic         rd_rsp_valid_o,
    output lc_line_rsp_t rd_rsp_o,
    input  logic         rd_rsp_room_i,
    output logic         wr_rsp_valid_o,
    output lc_line_rsp_t wr_rsp_o,
    input  logic         wr_rsp_room_i,

    // Local home
    output logic                          home_req_valid_o,
    output lc_home_req_t                  home_req_o,
    input  logic         [MaxDomains-1:0] home_req_ready_i,
    input  logic                          home_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  lc_home_rsp_t                  home_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [MaxDomains-1:0] home_rsp_ready_o,

    // Semaphores
    output logic        sem_req_valid_o,
    output lc_sem_req_t sem_req_o,
    input  logic        sem_rsp_valid_i,
    input  lc_sem_rsp_t sem_rsp_i,

    // Link
    output logic                        tx_valid_o,
    output lc_tx_pkt_t                  tx_pkt_o,
    input  logic       [MaxDomains-1:0] tx_ready_i,
    input  logic                        rx_valid_i,
    input  lc_rx_pkt_t                  rx_pkt_i,

    // Groups, recovery and replay
    output logic    [     MaxGroups-1:0] group_drained_o,
    input  logic    [    MaxDomains-1:0] coh_recovery_i,
    input  logic                         rply_store_valid_i,
    input  domain_t                      rply_store_domain_i,
    input  seq_t                         rply_store_seq_i,
    input  logic    [BeatIndexWidth-1:0] rply_store_beat_i,
    input  logic    [     DataWidth-1:0] rply_store_data_i,
    input  seq_t    [    MaxDomains-1:0] rply_oldest_seq_i,
    input  seq_t    [    MaxDomains-1:0] rply_next_seq_i
);

  // Four groups of three trackers, so every domain can own one. Twelve lines
  // of the inbound buffer still take a RAM macro, as at full size. A replay
  // depth of 2 and the PeerSnoopLimit of 4 set in syn/config.mk shrink the
  // dirty line slots and snoop answer pools, which do not scale with the
  // trackers.
  function automatic lc_cfg_t reduced_cfg();
    lc_cfg_t cfg;
    cfg = LcDefaultCfg;
    cfg.num_trackers = 12;
    cfg.tracker_group = 3;
    cfg.replay_depth = 2;
    return cfg;
  endfunction

  localparam lc_cfg_t ReducedCfg = reduced_cfg();

  lc_trk #(
      .Cfg(ReducedCfg)
  ) u_trk (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .time_i                 (time_i),
      .tables_i               (tables_i),
      .link_up_i              (link_up_i),
      .session_reset_i        (session_reset_i),
      .session_timeout_i      (session_timeout_i),
      .peer_fresh_i           (peer_fresh_i),
      .req_valid_i            (req_valid_i),
      .req_i                  (req_i),
      .req_ready_o            (req_ready_o),
      .req_spare_o            (req_spare_o),
      .coh_req_valid_i        (coh_req_valid_i),
      .coh_req_i              (coh_req_i),
      .link_snp_valid_o       (link_snp_valid_o),
      .link_snp_o             (link_snp_o),
      .link_snp_grants_o      (link_snp_grants_o),
      .grants_delivered_o     (grants_delivered_o),
      .coh_rsp_valid_o        (coh_rsp_valid_o),
      .coh_rsp_o              (coh_rsp_o),
      .coh_rsp_ready_i        (coh_rsp_ready_i),
      .coh_delivered_i        (coh_delivered_i),
      .coh_delivered_valid_o  (coh_delivered_valid_o),
      .coh_delivered_domain_o (coh_delivered_domain_o),
      .coh_delivered_tracker_o(coh_delivered_tracker_o),
      .rd_rsp_valid_o         (rd_rsp_valid_o),
      .rd_rsp_o               (rd_rsp_o),
      .rd_rsp_room_i          (rd_rsp_room_i),
      .wr_rsp_valid_o         (wr_rsp_valid_o),
      .wr_rsp_o               (wr_rsp_o),
      .wr_rsp_room_i          (wr_rsp_room_i),
      .home_req_valid_o       (home_req_valid_o),
      .home_req_o             (home_req_o),
      .home_req_ready_i       (home_req_ready_i),
      .home_rsp_valid_i       (home_rsp_valid_i),
      .home_rsp_i             (home_rsp_i),
      .home_rsp_ready_o       (home_rsp_ready_o),
      .sem_req_valid_o        (sem_req_valid_o),
      .sem_req_o              (sem_req_o),
      .sem_rsp_valid_i        (sem_rsp_valid_i),
      .sem_rsp_i              (sem_rsp_i),
      .tx_valid_o             (tx_valid_o),
      .tx_pkt_o               (tx_pkt_o),
      .tx_ready_i             (tx_ready_i),
      .rx_valid_i             (rx_valid_i),
      .rx_pkt_i               (rx_pkt_i),
      .group_drained_o        (group_drained_o),
      .coh_recovery_i         (coh_recovery_i),
      .rply_store_valid_i     (rply_store_valid_i),
      .rply_store_domain_i    (rply_store_domain_i),
      .rply_store_seq_i       (rply_store_seq_i),
      .rply_store_beat_i      (rply_store_beat_i),
      .rply_store_data_i      (rply_store_data_i),
      .rply_oldest_seq_i      (rply_oldest_seq_i),
      .rply_next_seq_i        (rply_next_seq_i)
  );

endmodule
