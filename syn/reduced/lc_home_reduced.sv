// Home agent with its coherent part at a reduced size, for its layout

module lc_home_reduced
  import lc_pkg::*;
  import lc_home_pkg::*;
#(
    localparam lc_cfg_t ReducedCfg = reduced_cfg(),
    localparam type home_req_t = lc_home_req_t,
    localparam type home_rsp_t = lc_home_rsp_t,
    localparam type tx_pkt_t = lc_tx_pkt_t,
    localparam type rx_pkt_t = lc_rx_pkt_t,
    localparam type label_req_t = lc_label_req_t,
    localparam type label_rsp_t = lc_label_rsp_t,
    localparam type home_snp_t = lc_home_snp_t,
    localparam type home_snp_rsp_t = lc_home_snp_rsp_t,
    localparam type local_wb_t = lc_local_wb_t
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       die_id_i,
    input lc_time_t   time_i,
    input lc_tables_t tables_i,
    input logic       session_reset_i,
    input logic       peer_fresh_i,
    input logic       init_done_i,
    input logic       home_enable_i,

    // Local requests and responses, lc_trk
    input  logic                       req_valid_i,
    input  home_req_t                  req_i,
    output logic      [MaxDomains-1:0] req_ready_o,
    output logic                       rsp_valid_o,
    output home_rsp_t                  rsp_o,
    input  logic      [MaxDomains-1:0] rsp_ready_i,

    // Link delivery and transmit queues
    input  logic                     rx_valid_i,
    input  rx_pkt_t                  rx_pkt_i,
    output logic                     tx_valid_o,
    output tx_pkt_t                  tx_pkt_o,
    input  logic    [MaxDomains-1:0] tx_ready_i,

    // Snoops of the local cluster, lc_port
    output logic          home_snp_valid_o,
    output home_snp_t     home_snp_o,
    input  logic          home_snp_rsp_valid_i,
    input  home_snp_rsp_t home_snp_rsp_i,

    // Local write-backs, lc_port
    input  logic                                        local_wb_valid_i,
    input  local_wb_t                                   local_wb_i,
    output logic                                        local_wb_free_valid_o,
    output domain_t                                     local_wb_free_domain_o,
    output logic      [$clog2(LocalWriteBackSlots)-1:0] local_wb_free_slot_o,

    // Local coherent response delivered, lc_trk
    input logic     coh_delivered_valid_i,
    input domain_t  coh_delivered_domain_i,
    input tracker_t coh_delivered_tracker_i,

    // Tag and region recalls: held pages, line starts and open recall
    // transactions
    input  logic                         recall_hold_valid_i,
    input  logic         [PageWidth-1:0] recall_hold_base_i,
    input  logic         [PageWidth-1:0] recall_hold_limit_i,
    input  logic                         recall_offer_i,
    input  line_offset_t                 recall_line_i,
    output logic                         recall_started_o,
    output logic                         recall_open_o,

    // Region recall walk of the filter
    input  lc_sf_pkg::lc_sf_region_walk_t region_walk_i,
    output lc_sf_pkg::lc_sf_region_find_t region_find_o,

    // Fresh slots stored in the replay buffer and the replay windows, for the
    // acknowledgement of coherent confirmations to the peer
    input logic                         rply_store_valid_i,
    input domain_t                      rply_store_domain_i,
    input seq_t                         rply_store_seq_i,
    input logic    [BeatIndexWidth-1:0] rply_store_beat_i,
    input logic    [     DataWidth-1:0] rply_store_data_i,
    input seq_t    [    MaxDomains-1:0] rply_oldest_seq_i,
    input seq_t    [    MaxDomains-1:0] rply_next_seq_i,

    // Label check, and the check that may start in the next cycle
    output logic       label_req_valid_o,
    output label_req_t label_req_o,
    output logic       label_ahead_valid_o,
    output label_req_t label_ahead_o,
    input  logic       label_rsp_valid_i,
    input  label_rsp_t label_rsp_i,

    // AXI4 master, local memory
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [MemIdWidth-1:0] m_axi_awid_o,
    output logic [ AddrWidth-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [ DataWidth-1:0] m_axi_wdata_o,
    output logic [ StrbWidth-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    input  logic [MemIdWidth-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [MemIdWidth-1:0] m_axi_arid_o,
    output logic [ AddrWidth-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           2:0] m_axi_arprot_o,
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [MemIdWidth-1:0] m_axi_rid_i,
    input  logic [ DataWidth-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,

    // Filter ways drained for a handover
    output logic [MaxWays-1:0] sf_drained_o,

    // Requests that our tables refuse
    output logic      fault_valid_o,
    output lc_fault_t fault_o
);

  function automatic lc_cfg_t reduced_cfg();
    lc_cfg_t cfg;
    cfg = LcDefaultCfg;
    cfg.num_trackers = 16;
    cfg.sf_ways = 8;
    return cfg;
  endfunction

  lc_home #(
      .Cfg(ReducedCfg)
  ) u_home (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .die_id_i(die_id_i),
      .time_i(time_i),
      .tables_i(tables_i),
      .session_reset_i(session_reset_i),
      .peer_fresh_i(peer_fresh_i),
      .init_done_i(init_done_i),
      .home_enable_i(home_enable_i),
      .req_valid_i(req_valid_i),
      .req_i(req_i),
      .req_ready_o(req_ready_o),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o(rsp_o),
      .rsp_ready_i(rsp_ready_i),
      .rx_valid_i(rx_valid_i),
      .rx_pkt_i(rx_pkt_i),
      .tx_valid_o(tx_valid_o),
      .tx_pkt_o(tx_pkt_o),
      .tx_ready_i(tx_ready_i),
      .home_snp_valid_o(home_snp_valid_o),
      .home_snp_o(home_snp_o),
      .home_snp_rsp_valid_i(home_snp_rsp_valid_i),
      .home_snp_rsp_i(home_snp_rsp_i),
      .local_wb_valid_i(local_wb_valid_i),
      .local_wb_i(local_wb_i),
      .local_wb_free_valid_o(local_wb_free_valid_o),
      .local_wb_free_domain_o(local_wb_free_domain_o),
      .local_wb_free_slot_o(local_wb_free_slot_o),
      .coh_delivered_valid_i(coh_delivered_valid_i),
      .coh_delivered_domain_i(coh_delivered_domain_i),
      .coh_delivered_tracker_i(coh_delivered_tracker_i),
      .recall_hold_valid_i(recall_hold_valid_i),
      .recall_hold_base_i(recall_hold_base_i),
      .recall_hold_limit_i(recall_hold_limit_i),
      .recall_offer_i(recall_offer_i),
      .recall_line_i(recall_line_i),
      .recall_started_o(recall_started_o),
      .recall_open_o(recall_open_o),
      .region_walk_i(region_walk_i),
      .region_find_o(region_find_o),
      .rply_store_valid_i(rply_store_valid_i),
      .rply_store_domain_i(rply_store_domain_i),
      .rply_store_seq_i(rply_store_seq_i),
      .rply_store_beat_i(rply_store_beat_i),
      .rply_store_data_i(rply_store_data_i),
      .rply_oldest_seq_i(rply_oldest_seq_i),
      .rply_next_seq_i(rply_next_seq_i),
      .label_req_valid_o(label_req_valid_o),
      .label_req_o(label_req_o),
      .label_ahead_valid_o(label_ahead_valid_o),
      .label_ahead_o(label_ahead_o),
      .label_rsp_valid_i(label_rsp_valid_i),
      .label_rsp_i(label_rsp_i),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awprot_o(m_axi_awprot_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arprot_o(m_axi_arprot_o),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .sf_drained_o(sf_drained_o),
      .fault_valid_o(fault_valid_o),
      .fault_o(fault_o)
  );

endmodule
