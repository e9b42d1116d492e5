// Liatris-C2C chip-to-chip bridge, one instance per die

module lc_bridge
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type line_req_t = lc_line_req_t,
    parameter type line_rsp_t = lc_line_rsp_t,
    parameter type home_req_t = lc_home_req_t,
    parameter type home_rsp_t = lc_home_rsp_t,
    parameter type tx_pkt_t = lc_tx_pkt_t,
    parameter type rx_pkt_t = lc_rx_pkt_t,
    parameter type label_req_t = lc_label_req_t,
    parameter type label_rsp_t = lc_label_rsp_t,
    parameter type coh_req_t = lc_coh_req_t,
    parameter type coh_rsp_t = lc_coh_rsp_t,
    parameter type snp_t = lc_snp_t,
    parameter type snp_rsp_t = lc_snp_rsp_t,
    parameter type sem_req_t = lc_sem_req_t,
    parameter type sem_rsp_t = lc_sem_rsp_t,
    parameter type home_snp_t = lc_home_snp_t,
    parameter type home_snp_rsp_t = lc_home_snp_rsp_t,
    parameter type local_wb_t = lc_local_wb_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic die_id_i,

    // AXI4 slave, cluster side
    input  logic                    s_axi_awvalid_i,
    output logic                    s_axi_awready_o,
    input  logic [  AxiIdWidth-1:0] s_axi_awid_i,
    input  logic [   AddrWidth-1:0] s_axi_awaddr_i,
    input  logic [             7:0] s_axi_awlen_i,
    input  logic [             2:0] s_axi_awsize_i,
    input  logic [             1:0] s_axi_awburst_i,
    input  logic                    s_axi_awlock_i,
    input  logic [             3:0] s_axi_awcache_i,
    input  logic [             2:0] s_axi_awprot_i,
    input  logic [ PartIdWidth-1:0] s_axi_awuser_i,
    input  logic                    s_axi_wvalid_i,
    output logic                    s_axi_wready_o,
    input  logic [   DataWidth-1:0] s_axi_wdata_i,
    input  logic [   StrbWidth-1:0] s_axi_wstrb_i,
    input  logic                    s_axi_wlast_i,
    output logic                    s_axi_bvalid_o,
    input  logic                    s_axi_bready_i,
    output logic [  AxiIdWidth-1:0] s_axi_bid_o,
    output logic [             1:0] s_axi_bresp_o,
    input  logic                    s_axi_arvalid_i,
    output logic                    s_axi_arready_o,
    input  logic [  AxiIdWidth-1:0] s_axi_arid_i,
    input  logic [   AddrWidth-1:0] s_axi_araddr_i,
    input  logic [             7:0] s_axi_arlen_i,
    input  logic [             2:0] s_axi_arsize_i,
    input  logic [             1:0] s_axi_arburst_i,
    input  logic                    s_axi_arlock_i,
    input  logic [             3:0] s_axi_arcache_i,
    input  logic [             2:0] s_axi_arprot_i,
    input  logic [ PartIdWidth-1:0] s_axi_aruser_i,
    output logic                    s_axi_rvalid_o,
    input  logic                    s_axi_rready_i,
    output logic [  AxiIdWidth-1:0] s_axi_rid_o,
    output logic [   DataWidth-1:0] s_axi_rdata_o,
    output logic [             1:0] s_axi_rresp_o,
    output logic                    s_axi_rlast_o,
    output logic [  MaxDomains-1:0] s_axi_ar_can_accept_o,
    output logic [  MaxDomains-1:0] s_axi_aw_can_accept_o,

    // Coherent port, cluster side
    input  logic                  coh_req_valid_i,
    output logic                  coh_req_ready_o,
    input  coh_req_t              coh_req_i,
    output logic [MaxDomains-1:0] coh_req_can_accept_o,
    output logic                  coh_rsp_valid_o,
    input  logic                  coh_rsp_ready_i,
    output coh_rsp_t              coh_rsp_o,
    output logic                  coh_snp_valid_o,
    input  logic                  coh_snp_ready_i,
    output snp_t                  coh_snp_o,
    input  logic                  coh_snp_rsp_valid_i,
    input  snp_rsp_t              coh_snp_rsp_i,

    // AXI4 master, local memory
    output logic                    m_axi_awvalid_o,
    input  logic                    m_axi_awready_i,
    output logic [  MemIdWidth-1:0] m_axi_awid_o,
    output logic [   AddrWidth-1:0] m_axi_awaddr_o,
    output logic [             7:0] m_axi_awlen_o,
    output logic [             2:0] m_axi_awsize_o,
    output logic [             1:0] m_axi_awburst_o,
    output logic [             2:0] m_axi_awprot_o,
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [   DataWidth-1:0] m_axi_wdata_o,
    output logic [   StrbWidth-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,
    input  logic                    m_axi_bvalid_i,
    output logic                    m_axi_bready_o,
    input  logic [  MemIdWidth-1:0] m_axi_bid_i,
    input  logic [             1:0] m_axi_bresp_i,
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    output logic [  MemIdWidth-1:0] m_axi_arid_o,
    output logic [   AddrWidth-1:0] m_axi_araddr_o,
    output logic [             7:0] m_axi_arlen_o,
    output logic [             2:0] m_axi_arsize_o,
    output logic [             1:0] m_axi_arburst_o,
    output logic [             2:0] m_axi_arprot_o,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o,
    input  logic [  MemIdWidth-1:0] m_axi_rid_i,
    input  logic [   DataWidth-1:0] m_axi_rdata_i,
    input  logic [             1:0] m_axi_rresp_i,
    input  logic                    m_axi_rlast_i,

    // APB4 slave, configuration
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    input  logic [ PartIdWidth-1:0] apb_pid_i,
    output logic                    apb_pready_o,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,

    // PHY parallel interface
    output logic [DataWidth-1:0] phy_tx_data_o,
    input  logic [DataWidth-1:0] phy_rx_data_i,
    input  logic                 phy_ready_i,
    output logic                 phy_deskew_req_o,
    input  logic                 phy_deskew_done_i,

    // Interrupts
    output logic                  irq_o,
    output logic [MaxDomains-1:0] irq_domain_o
);

  // Time base and tables
  lc_time_t time_now;
  logic run_next;
  lc_tables_t tables;
  lc_tables_t shadow_tables;
  lc_link_state_e link_state;
  logic link_up;
  logic session_reset;
  logic session_timeout;
  logic [MaxDomains-1:0] coh_recovery;
  logic home_enable;
  logic init_done;

  // lc_port and lc_trk
  logic port_req_valid;
  logic coh_line_req_valid;
  lc_coh_line_req_t coh_line_req;
  logic coh_line_rsp_valid;
  lc_coh_line_rsp_t coh_line_rsp;
  logic [MaxDomains-1:0] coh_line_rsp_ready;
  logic coh_line_delivered;
  logic link_snp_valid;
  lc_home_snp_t link_snp;
  logic [7:0] link_snp_grants;
  logic [MaxDomains-1:0][7:0] grants_delivered;
  line_req_t port_req;
  logic [MaxDomains-1:0] port_req_ready;
  logic [MaxDomains-1:0] port_req_spare;
  logic trk_rd_rsp_valid;
  line_rsp_t trk_rd_rsp;
  logic trk_rd_rsp_room;
  logic trk_wr_rsp_valid;
  line_rsp_t trk_wr_rsp;
  logic trk_wr_rsp_room;

  // lc_trk and lc_home
  logic trk_home_req_valid;
  home_req_t trk_home_req;
  logic [MaxDomains-1:0] trk_home_req_ready;
  logic home_trk_rsp_valid;
  home_rsp_t home_trk_rsp;
  logic [MaxDomains-1:0] home_trk_rsp_ready;

  // lc_trk and lc_sem
  logic trk_sem_req_valid;
  sem_req_t trk_sem_req;
  logic sem_trk_rsp_valid;
  sem_rsp_t sem_trk_rsp;

  // Coherent home channels: snoops and write-backs with lc_port, delivery
  // pulses from lc_trk
  logic home_snp_valid;
  home_snp_t home_snp;
  logic home_snp_rsp_valid;
  home_snp_rsp_t home_snp_rsp;
  logic local_wb_valid;
  local_wb_t local_wb;
  logic local_wb_free_valid;
  domain_t local_wb_free_domain;
  logic [$clog2(LocalWriteBackSlots)-1:0] local_wb_free_slot;
  logic coh_delivered_valid;
  domain_t coh_delivered_domain;
  tracker_t coh_delivered_tracker;

  // Transmit queue producers: 0 lc_trk requests, 1 lc_home responses,
  // 2 lc_sem answers and notifications
  localparam int unsigned NumProducers = 3;
  logic [NumProducers-1:0] tx_valid;
  tx_pkt_t [NumProducers-1:0] tx_pkt;
  logic [NumProducers-1:0][MaxDomains-1:0] tx_ready;

  // Receive delivery
  logic rx_valid;
  rx_pkt_t rx_pkt;

  // Slot build, lc_sched to lc_link
  logic build_valid;
  logic [DataWidth-1:0] build_beat;
  logic [BeatIndexWidth-1:0] build_beat_index;
  logic [SlotIndexWidth-1:0] build_slot;
  domain_t build_owner;
  logic build_train;
  lc_train_t train_tx;

  // Acknowledgement state
  seq_t [MaxDomains-1:0] rx_ack_seq;
  logic [MaxDomains-1:0] rx_ack_valid;
  logic [MaxDomains-1:0] rx_nak;
  logic [MaxDomains-1:0] ack_sent;
  logic [MaxDomains-1:0] nak_sent;
  seq_t [MaxDomains-1:0] rx_expected_seq;
  logic peer_ack_valid;
  domain_t peer_ack_domain;
  seq_t peer_ack_seq;
  logic peer_nak;

  // Replay buffer, lc_sched to lc_rply
  logic rply_store_valid;
  domain_t rply_store_domain;
  seq_t rply_store_seq;
  logic [BeatIndexWidth-1:0] rply_store_beat;
  logic [DataWidth-1:0] rply_store_data;
  logic rply_load_valid;
  domain_t rply_load_domain;
  seq_t rply_load_seq;
  logic [BeatIndexWidth-1:0] rply_load_beat;
  logic [DataWidth-1:0] rply_load_data;
  logic [MaxDomains-1:0] rply_pending;
  seq_t [MaxDomains-1:0] rply_resend_seq;
  seq_t [MaxDomains-1:0] rply_next_seq;
  seq_t [MaxDomains-1:0] rply_oldest_seq;
  logic [MaxDomains-1:0] rply_window_full;
  logic rply_resent_valid;
  domain_t rply_resent_domain;
  logic [MaxDomains-1:0] rply_event;

  // Link receive status
  logic rx_locked;
  logic [FrameCycleWidth-1:0] rx_frame_cycle;
  logic rx_train_valid;
  lc_train_t rx_train;
  logic align_search;
  logic rx_slot_done;
  logic rx_slot_ok;
  logic [MaxDomains-1:0] crc_error;
  lc_link_status_t link_status;
  logic retrain;
  logic [31:0] link_down_count;

  // Label check and configuration access
  logic label_req_valid;
  label_req_t label_req;
  logic label_ahead_valid;
  label_req_t label_ahead;
  logic label_rsp_valid;
  label_rsp_t label_rsp;
  logic lbl_cfg_valid;
  lc_lbl_cfg_req_t lbl_cfg_req;
  logic lbl_cfg_ready;
  logic lbl_cfg_rsp_valid;
  logic [63:0] lbl_cfg_rdata;
  logic lbl_cfg_allow;
  logic label_swap;
  logic label_busy;
  logic [MaxWays-1:0] sf_drained;

  // Page tag recall
  logic recall_start;
  lc_lbl_cfg_req_t recall_req;
  logic [63:0] recall_old;
  logic recall_busy;
  logic [TagsPerWord-1:0] recall_pages;
  logic recall_hold_valid;
  logic [PageWidth-1:0] recall_hold_base;
  logic [PageWidth-1:0] recall_hold_limit;
  logic recall_offer;
  line_offset_t recall_line;
  logic recall_started;
  logic recall_open;
  logic recall_apply_valid;
  lc_lbl_cfg_req_t recall_apply;
  logic recall_apply_done;

  // Region recall
  logic region_start;
  logic [$clog2(MaxRegions)-1:0] region_index;
  logic region_end;
  logic region_busy;
  logic region_done;
  logic [$clog2(MaxRegions)-1:0] region_last;
  lc_sf_pkg::lc_sf_region_walk_t region_walk;
  lc_sf_pkg::lc_sf_region_find_t region_find;

  // Fault reports: 0 lc_port failed bursts, 1 lc_label, 2 to 4 lc_port stalls
  // of R, B and coherent answers, 5 and 6 lc_sem (link, local), 7 lc_lctl,
  // 8 lc_port snoop stalls
  localparam int unsigned NumFaultSources = 10;
  logic [NumFaultSources-1:0] fault_valid;
  lc_fault_t [NumFaultSources-1:0] fault;

  // Table switch
  logic switch_armed;
  logic [EpochWidth-1:0] switch_epoch;
  logic [2*MaxSlots-1:0] switch_schedule;
  logic switch_go;
  logic switch_refuse;
  logic [SwitchReasonWidth-1:0] switch_reason;
  logic switch_rx;
  logic [CtlWordWidth-1:0] ctl_word;
  logic [CtlWordWidth-1:0] peer_word;
  logic [TableSumWidth-1:0] table_sum;
  logic [TableSumWidth-1:0] shadow_sum;
  logic rx_ctl_valid;
  logic rx_ctl_ok;
  logic rx_ctl_bit;
  logic [SlotIndexWidth-1:0] rx_ctl_slot;
  logic [MaxGroups-1:0] group_drained;

  // Semaphore registers and partition labels
  logic [MaxPartitions-1:0][31:0] part_label;
  logic [ApbAddrWidth-1:0] sem_reg_raddr;
  logic [ApbDataWidth-1:0] sem_reg_rdata;
  logic sem_reg_write;
  logic [ApbAddrWidth-1:0] sem_reg_waddr;
  logic [ApbDataWidth-1:0] sem_reg_wdata;

  // Cluster ingress
  lc_port #(
      .Cfg       (Cfg),
      .line_req_t(line_req_t),
      .line_rsp_t(line_rsp_t),
      .coh_req_t (coh_req_t),
      .coh_rsp_t (coh_rsp_t),
      .snp_t     (snp_t),
      .snp_rsp_t (snp_rsp_t),
      .home_snp_t(home_snp_t),
      .home_snp_rsp_t(home_snp_rsp_t),
      .local_wb_t(local_wb_t)
  ) u_port (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .die_id_i             (die_id_i),
      .time_i               (time_now),
      .tables_i             (tables),
      .init_done_i          (init_done),
      .s_axi_awvalid_i      (s_axi_awvalid_i),
      .s_axi_awready_o      (s_axi_awready_o),
      .s_axi_awid_i         (s_axi_awid_i),
      .s_axi_awaddr_i       (s_axi_awaddr_i),
      .s_axi_awlen_i        (s_axi_awlen_i),
      .s_axi_awsize_i       (s_axi_awsize_i),
      .s_axi_awburst_i      (s_axi_awburst_i),
      .s_axi_awlock_i       (s_axi_awlock_i),
      .s_axi_awcache_i      (s_axi_awcache_i),
      .s_axi_awprot_i       (s_axi_awprot_i),
      .s_axi_awuser_i       (s_axi_awuser_i),
      .s_axi_wvalid_i       (s_axi_wvalid_i),
      .s_axi_wready_o       (s_axi_wready_o),
      .s_axi_wdata_i        (s_axi_wdata_i),
      .s_axi_wstrb_i        (s_axi_wstrb_i),
      .s_axi_wlast_i        (s_axi_wlast_i),
      .s_axi_bvalid_o       (s_axi_bvalid_o),
      .s_axi_bready_i       (s_axi_bready_i),
      .s_axi_bid_o          (s_axi_bid_o),
      .s_axi_bresp_o        (s_axi_bresp_o),
      .s_axi_arvalid_i      (s_axi_arvalid_i),
      .s_axi_arready_o      (s_axi_arready_o),
      .s_axi_arid_i         (s_axi_arid_i),
      .s_axi_araddr_i       (s_axi_araddr_i),
      .s_axi_arlen_i        (s_axi_arlen_i),
      .s_axi_arsize_i       (s_axi_arsize_i),
      .s_axi_arburst_i      (s_axi_arburst_i),
      .s_axi_arlock_i       (s_axi_arlock_i),
      .s_axi_arcache_i      (s_axi_arcache_i),
      .s_axi_arprot_i       (s_axi_arprot_i),
      .s_axi_aruser_i       (s_axi_aruser_i),
      .s_axi_rvalid_o       (s_axi_rvalid_o),
      .s_axi_rready_i       (s_axi_rready_i),
      .s_axi_rid_o          (s_axi_rid_o),
      .s_axi_rdata_o        (s_axi_rdata_o),
      .s_axi_rresp_o        (s_axi_rresp_o),
      .s_axi_rlast_o        (s_axi_rlast_o),
      .s_axi_ar_can_accept_o(s_axi_ar_can_accept_o),
      .s_axi_aw_can_accept_o(s_axi_aw_can_accept_o),
      .coh_req_valid_i      (coh_req_valid_i),
      .coh_req_ready_o      (coh_req_ready_o),
      .coh_req_i            (coh_req_i),
      .coh_req_can_accept_o (coh_req_can_accept_o),
      .coh_rsp_valid_o      (coh_rsp_valid_o),
      .coh_rsp_ready_i      (coh_rsp_ready_i),
      .coh_rsp_o            (coh_rsp_o),
      .coh_snp_valid_o      (coh_snp_valid_o),
      .coh_snp_ready_i      (coh_snp_ready_i),
      .coh_snp_o            (coh_snp_o),
      .coh_snp_rsp_valid_i  (coh_snp_rsp_valid_i),
      .coh_snp_rsp_i        (coh_snp_rsp_i),
      .local_wb_valid_o     (local_wb_valid),
      .local_wb_o           (local_wb),
      .local_wb_free_valid_i(local_wb_free_valid),
      .local_wb_free_domain_i(local_wb_free_domain),
      .local_wb_free_slot_i (local_wb_free_slot),
      .home_snp_valid_i     (home_snp_valid),
      .home_snp_i           (home_snp),
      .home_snp_rsp_valid_o (home_snp_rsp_valid),
      .home_snp_rsp_o       (home_snp_rsp),
      .coh_line_req_valid_o (coh_line_req_valid),
      .coh_line_req_o       (coh_line_req),
      .coh_line_rsp_valid_i (coh_line_rsp_valid),
      .coh_line_rsp_i       (coh_line_rsp),
      .coh_line_rsp_ready_o (coh_line_rsp_ready),
      .coh_line_delivered_o (coh_line_delivered),
      .link_snp_valid_i     (link_snp_valid),
      .link_snp_i           (link_snp),
      .link_snp_grants_i    (link_snp_grants),
      .grants_delivered_i   (grants_delivered),
      .req_valid_o          (port_req_valid),
      .req_o                (port_req),
      .req_ready_i          (port_req_ready),
      .req_spare_i          (port_req_spare),
      .rd_rsp_valid_i       (trk_rd_rsp_valid),
      .rd_rsp_i             (trk_rd_rsp),
      .rd_rsp_room_o        (trk_rd_rsp_room),
      .wr_rsp_valid_i       (trk_wr_rsp_valid),
      .wr_rsp_i             (trk_wr_rsp),
      .wr_rsp_room_o        (trk_wr_rsp_room),
      .fault_valid_o        (fault_valid[0]),
      .fault_o              (fault[0]),
      .stall_fault_valid_o  (fault_valid[4:2]),
      .stall_fault_o        (fault[4:2]),
      .snoop_fault_valid_o  (fault_valid[8]),
      .snoop_fault_o        (fault[8])
  );

  // Outbound trackers
  lc_trk #(
      .Cfg       (Cfg),
      .line_req_t(line_req_t),
      .line_rsp_t(line_rsp_t),
      .home_req_t(home_req_t),
      .home_rsp_t(home_rsp_t),
      .tx_pkt_t  (tx_pkt_t),
      .rx_pkt_t  (rx_pkt_t),
      .sem_req_t (sem_req_t),
      .sem_rsp_t (sem_rsp_t)
  ) u_trk (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_i            (time_now),
      .tables_i          (tables),
      .link_up_i         (link_up),
      .session_reset_i   (session_reset),
      .session_timeout_i (session_timeout),
      .peer_fresh_i      (link_status.peer_fresh),
      .req_valid_i       (port_req_valid),
      .req_i             (port_req),
      .req_ready_o       (port_req_ready),
      .req_spare_o       (port_req_spare),
      .coh_req_valid_i   (coh_line_req_valid),
      .coh_req_i         (coh_line_req),
      .coh_rsp_valid_o   (coh_line_rsp_valid),
      .coh_rsp_o         (coh_line_rsp),
      .coh_rsp_ready_i   (coh_line_rsp_ready),
      .coh_delivered_i   (coh_line_delivered),
      .coh_delivered_valid_o(coh_delivered_valid),
      .coh_delivered_domain_o(coh_delivered_domain),
      .coh_delivered_tracker_o(coh_delivered_tracker),
      .link_snp_valid_o  (link_snp_valid),
      .link_snp_o        (link_snp),
      .link_snp_grants_o (link_snp_grants),
      .grants_delivered_o(grants_delivered),
      .rd_rsp_valid_o    (trk_rd_rsp_valid),
      .rd_rsp_o          (trk_rd_rsp),
      .rd_rsp_room_i     (trk_rd_rsp_room),
      .wr_rsp_valid_o    (trk_wr_rsp_valid),
      .wr_rsp_o          (trk_wr_rsp),
      .wr_rsp_room_i     (trk_wr_rsp_room),
      .home_req_valid_o  (trk_home_req_valid),
      .home_req_o        (trk_home_req),
      .home_req_ready_i  (trk_home_req_ready),
      .home_rsp_valid_i  (home_trk_rsp_valid),
      .home_rsp_i        (home_trk_rsp),
      .home_rsp_ready_o  (home_trk_rsp_ready),
      .sem_req_valid_o   (trk_sem_req_valid),
      .sem_req_o         (trk_sem_req),
      .sem_rsp_valid_i   (sem_trk_rsp_valid),
      .sem_rsp_i         (sem_trk_rsp),
      .tx_valid_o        (tx_valid[0]),
      .tx_pkt_o          (tx_pkt[0]),
      .tx_ready_i        (tx_ready[0]),
      .rx_valid_i        (rx_valid),
      .rx_pkt_i          (rx_pkt),
      .group_drained_o   (group_drained),
      .coh_recovery_i    (coh_recovery),
      .rply_store_valid_i(rply_store_valid),
      .rply_store_domain_i(rply_store_domain),
      .rply_store_seq_i(rply_store_seq),
      .rply_store_beat_i(rply_store_beat),
      .rply_store_data_i(rply_store_data),
      .rply_oldest_seq_i(rply_oldest_seq),
      .rply_next_seq_i(rply_next_seq)
  );

  // Home agent
  lc_home #(
      .Cfg        (Cfg),
      .home_req_t (home_req_t),
      .home_rsp_t (home_rsp_t),
      .tx_pkt_t   (tx_pkt_t),
      .rx_pkt_t   (rx_pkt_t),
      .label_req_t(label_req_t),
      .label_rsp_t(label_rsp_t),
      .home_snp_t (home_snp_t),
      .home_snp_rsp_t(home_snp_rsp_t),
      .local_wb_t (local_wb_t)
  ) u_home (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .die_id_i           (die_id_i),
      .time_i             (time_now),
      .tables_i           (tables),
      .session_reset_i    (session_reset),
      .peer_fresh_i       (link_status.peer_fresh),
      .init_done_i        (init_done),
      .home_enable_i      (home_enable),
      .req_valid_i        (trk_home_req_valid),
      .req_i              (trk_home_req),
      .req_ready_o        (trk_home_req_ready),
      .rsp_valid_o        (home_trk_rsp_valid),
      .rsp_o              (home_trk_rsp),
      .rsp_ready_i        (home_trk_rsp_ready),
      .rx_valid_i         (rx_valid),
      .rx_pkt_i           (rx_pkt),
      .tx_valid_o         (tx_valid[1]),
      .tx_pkt_o           (tx_pkt[1]),
      .tx_ready_i         (tx_ready[1]),
      .home_snp_valid_o   (home_snp_valid),
      .home_snp_o         (home_snp),
      .home_snp_rsp_valid_i(home_snp_rsp_valid),
      .home_snp_rsp_i     (home_snp_rsp),
      .local_wb_valid_i   (local_wb_valid),
      .local_wb_i         (local_wb),
      .local_wb_free_valid_o(local_wb_free_valid),
      .local_wb_free_domain_o(local_wb_free_domain),
      .local_wb_free_slot_o(local_wb_free_slot),
      .coh_delivered_valid_i(coh_delivered_valid),
      .coh_delivered_domain_i(coh_delivered_domain),
      .coh_delivered_tracker_i(coh_delivered_tracker),
      .recall_hold_valid_i(recall_hold_valid),
      .recall_hold_base_i (recall_hold_base),
      .recall_hold_limit_i(recall_hold_limit),
      .recall_offer_i     (recall_offer),
      .recall_line_i      (recall_line),
      .recall_started_o   (recall_started),
      .recall_open_o      (recall_open),
      .region_walk_i      (region_walk),
      .region_find_o      (region_find),
      .rply_store_valid_i (rply_store_valid),
      .rply_store_domain_i(rply_store_domain),
      .rply_store_seq_i   (rply_store_seq),
      .rply_store_beat_i  (rply_store_beat),
      .rply_store_data_i  (rply_store_data),
      .rply_oldest_seq_i  (rply_oldest_seq),
      .rply_next_seq_i    (rply_next_seq),
      .label_req_valid_o  (label_req_valid),
      .label_req_o        (label_req),
      .label_ahead_valid_o(label_ahead_valid),
      .label_ahead_o      (label_ahead),
      .label_rsp_valid_i  (label_rsp_valid),
      .label_rsp_i        (label_rsp),
      .m_axi_awvalid_o    (m_axi_awvalid_o),
      .m_axi_awready_i    (m_axi_awready_i),
      .m_axi_awid_o       (m_axi_awid_o),
      .m_axi_awaddr_o     (m_axi_awaddr_o),
      .m_axi_awlen_o      (m_axi_awlen_o),
      .m_axi_awsize_o     (m_axi_awsize_o),
      .m_axi_awburst_o    (m_axi_awburst_o),
      .m_axi_awprot_o     (m_axi_awprot_o),
      .m_axi_wvalid_o     (m_axi_wvalid_o),
      .m_axi_wready_i     (m_axi_wready_i),
      .m_axi_wdata_o      (m_axi_wdata_o),
      .m_axi_wstrb_o      (m_axi_wstrb_o),
      .m_axi_wlast_o      (m_axi_wlast_o),
      .m_axi_bvalid_i     (m_axi_bvalid_i),
      .m_axi_bready_o     (m_axi_bready_o),
      .m_axi_bid_i        (m_axi_bid_i),
      .m_axi_bresp_i      (m_axi_bresp_i),
      .m_axi_arvalid_o    (m_axi_arvalid_o),
      .m_axi_arready_i    (m_axi_arready_i),
      .m_axi_arid_o       (m_axi_arid_o),
      .m_axi_araddr_o     (m_axi_araddr_o),
      .m_axi_arlen_o      (m_axi_arlen_o),
      .m_axi_arsize_o     (m_axi_arsize_o),
      .m_axi_arburst_o    (m_axi_arburst_o),
      .m_axi_arprot_o     (m_axi_arprot_o),
      .m_axi_rvalid_i     (m_axi_rvalid_i),
      .m_axi_rready_o     (m_axi_rready_o),
      .m_axi_rid_i        (m_axi_rid_i),
      .m_axi_rdata_i      (m_axi_rdata_i),
      .m_axi_rresp_i      (m_axi_rresp_i),
      .m_axi_rlast_i      (m_axi_rlast_i),
      .sf_drained_o       (sf_drained),
      .fault_valid_o      (fault_valid[9]),
      .fault_o            (fault[9])
  );

  // Semaphores homed here
  lc_sem #(
      .Cfg      (Cfg),
      .sem_req_t(sem_req_t),
      .sem_rsp_t(sem_rsp_t),
      .tx_pkt_t (tx_pkt_t),
      .rx_pkt_t (rx_pkt_t)
  ) u_sem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .die_id_i       (die_id_i),
      .time_i         (time_now),
      .tables_i       (tables),
      .part_label_i   (part_label),
      .session_reset_i(session_reset),
      .peer_fresh_i   (link_status.peer_fresh),
      .req_valid_i    (trk_sem_req_valid),
      .req_i          (trk_sem_req),
      .rsp_valid_o    (sem_trk_rsp_valid),
      .rsp_o          (sem_trk_rsp),
      .rx_valid_i     (rx_valid),
      .rx_pkt_i       (rx_pkt),
      .tx_valid_o     (tx_valid[2]),
      .tx_pkt_o       (tx_pkt[2]),
      .tx_ready_i     (tx_ready[2]),
      .reg_raddr_i    (sem_reg_raddr),
      .reg_rdata_o    (sem_reg_rdata),
      .reg_write_i    (sem_reg_write),
      .reg_waddr_i    (sem_reg_waddr),
      .reg_wdata_i    (sem_reg_wdata),
      .fault_valid_o  (fault_valid[6:5]),
      .fault_o        (fault[6:5]),
      .irq_domain_o   (irq_domain_o)
  );

  // Label check pipeline
  lc_label #(
      .Cfg        (Cfg),
      .label_req_t(label_req_t),
      .label_rsp_t(label_rsp_t)
  ) u_label (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .time_i             (time_now),
      .tables_i           (tables),
      .run_next_i         (run_next),
      .check_valid_i      (label_req_valid),
      .check_i            (label_req),
      .check_ahead_valid_i(label_ahead_valid),
      .check_ahead_i      (label_ahead),
      .result_valid_o     (label_rsp_valid),
      .result_o           (label_rsp),
      .cfg_req_valid_i    (lbl_cfg_valid),
      .cfg_req_i          (lbl_cfg_req),
      .cfg_req_ready_o    (lbl_cfg_ready),
      .cfg_rsp_valid_o    (lbl_cfg_rsp_valid),
      .cfg_rsp_rdata_o    (lbl_cfg_rdata),
      .cfg_rsp_allow_o    (lbl_cfg_allow),
      .label_swap_i       (label_swap),
      .label_copy_busy_o  (label_busy),
      .init_done_o        (init_done),
      .apply_valid_i      (recall_apply_valid),
      .apply_i            (recall_apply),
      .apply_done_o       (recall_apply_done),
      .fault_valid_o      (fault_valid[1]),
      .fault_o            (fault[1])
  );

  // Page tag recall sequencer
  lc_home_recall #(
      .Cfg(Cfg)
  ) u_recall (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .die_id_i       (die_id_i),
      .time_i         (time_now),
      .tables_i       (tables),
      .start_i        (recall_start),
      .start_req_i    (recall_req),
      .start_old_i    (recall_old),
      .region_start_i (region_start),
      .region_i       (region_index),
      .region_end_i   (region_end),
      .busy_o         (recall_busy),
      .pages_o        (recall_pages),
      .region_busy_o  (region_busy),
      .region_done_o  (region_done),
      .region_last_o  (region_last),
      .walk_o         (region_walk),
      .find_i         (region_find),
      .hold_valid_o   (recall_hold_valid),
      .hold_base_o    (recall_hold_base),
      .hold_limit_o   (recall_hold_limit),
      .offer_valid_o  (recall_offer),
      .offer_line_o   (recall_line),
      .offer_started_i(recall_started),
      .open_i         (recall_open),
      .apply_valid_o  (recall_apply_valid),
      .apply_o        (recall_apply),
      .apply_done_i   (recall_apply_done)
  );

  // Time-division packer
  lc_sched #(
      .Cfg         (Cfg),
      .NumProducers(NumProducers),
      .tx_pkt_t    (tx_pkt_t)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .time_i             (time_now),
      .tables_i           (tables),
      .link_state_i       (link_state),
      .session_reset_i    (session_reset),
      .prod_valid_i       (tx_valid),
      .prod_pkt_i         (tx_pkt),
      .prod_ready_o       (tx_ready),
      .train_tx_i         (train_tx),
      .rx_ack_seq_i       (rx_ack_seq),
      .rx_ack_valid_i     (rx_ack_valid),
      .rx_nak_i           (rx_nak),
      .ack_sent_o         (ack_sent),
      .nak_sent_o         (nak_sent),
      .rply_store_valid_o (rply_store_valid),
      .rply_store_domain_o(rply_store_domain),
      .rply_store_seq_o   (rply_store_seq),
      .rply_store_beat_o  (rply_store_beat),
      .rply_store_data_o  (rply_store_data),
      .rply_load_valid_o  (rply_load_valid),
      .rply_load_domain_o (rply_load_domain),
      .rply_load_seq_o    (rply_load_seq),
      .rply_load_beat_o   (rply_load_beat),
      .rply_load_data_i   (rply_load_data),
      .rply_pending_i     (rply_pending),
      .rply_resend_seq_i  (rply_resend_seq),
      .rply_next_seq_i    (rply_next_seq),
      .rply_window_full_i (rply_window_full),
      .rply_resent_valid_o (rply_resent_valid),
      .rply_resent_domain_o(rply_resent_domain),
      .build_valid_o      (build_valid),
      .build_beat_o       (build_beat),
      .build_beat_index_o (build_beat_index),
      .build_slot_o       (build_slot),
      .build_owner_o      (build_owner),
      .build_train_o      (build_train)
  );

  // Per-domain replay buffers
  lc_rply #(
      .Cfg(Cfg)
  ) u_rply (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .time_i           (time_now),
      .tables_i         (tables),
      .link_state_i     (link_state),
      .session_reset_i  (session_reset),
      .store_valid_i    (rply_store_valid),
      .store_domain_i   (rply_store_domain),
      .store_seq_i      (rply_store_seq),
      .store_beat_i     (rply_store_beat),
      .store_data_i     (rply_store_data),
      .load_valid_i     (rply_load_valid),
      .load_domain_i    (rply_load_domain),
      .load_seq_i       (rply_load_seq),
      .load_beat_i      (rply_load_beat),
      .load_data_o      (rply_load_data),
      .peer_ack_valid_i (peer_ack_valid),
      .peer_ack_domain_i(peer_ack_domain),
      .peer_ack_seq_i   (peer_ack_seq),
      .peer_nak_i       (peer_nak),
      .resent_valid_i   (rply_resent_valid),
      .resent_domain_i  (rply_resent_domain),
      .pending_o        (rply_pending),
      .resend_seq_o     (rply_resend_seq),
      .next_seq_o       (rply_next_seq),
      .oldest_seq_o     (rply_oldest_seq),
      .window_full_o    (rply_window_full),
      .replay_event_o   (rply_event)
  );

  // Framing, CRC and receive delivery
  lc_link #(
      .Cfg     (Cfg),
      .rx_pkt_t(rx_pkt_t)
  ) u_link (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_i            (time_now),
      .tables_i          (tables),
      .link_state_i      (link_state),
      .session_reset_i   (session_reset),
      .phy_tx_data_o     (phy_tx_data_o),
      .phy_rx_data_i     (phy_rx_data_i),
      .build_valid_i     (build_valid),
      .build_beat_i      (build_beat),
      .build_beat_index_i(build_beat_index),
      .build_slot_i      (build_slot),
      .build_owner_i     (build_owner),
      .build_train_i     (build_train),
      .ctl_word_i        (ctl_word),
      .rx_ctl_valid_o    (rx_ctl_valid),
      .rx_ctl_ok_o       (rx_ctl_ok),
      .rx_ctl_bit_o      (rx_ctl_bit),
      .rx_ctl_slot_o     (rx_ctl_slot),
      .align_search_i    (align_search),
      .rx_locked_o       (rx_locked),
      .rx_frame_cycle_o  (rx_frame_cycle),
      .rx_train_valid_o  (rx_train_valid),
      .rx_train_o        (rx_train),
      .rx_slot_done_o    (rx_slot_done),
      .rx_slot_ok_o      (rx_slot_ok),
      .ack_seq_o         (rx_ack_seq),
      .ack_valid_o       (rx_ack_valid),
      .nak_o             (rx_nak),
      .ack_sent_i        (ack_sent),
      .nak_sent_i        (nak_sent),
      .expected_seq_o    (rx_expected_seq),
      .peer_ack_valid_o  (peer_ack_valid),
      .peer_ack_domain_o (peer_ack_domain),
      .peer_ack_seq_o    (peer_ack_seq),
      .peer_nak_o        (peer_nak),
      .rx_valid_o        (rx_valid),
      .rx_pkt_o          (rx_pkt),
      .crc_error_o       (crc_error)
  );

  // Link control and time base
  lc_lctl #(
      .Cfg(Cfg)
  ) u_lctl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .die_id_i         (die_id_i),
      .tables_i         (tables),
      .shadow_i         (shadow_tables),
      .home_enable_i    (home_enable),
      .phy_ready_i      (phy_ready_i),
      .phy_deskew_req_o (phy_deskew_req_o),
      .phy_deskew_done_i(phy_deskew_done_i),
      .retrain_i        (retrain),
      .time_o           (time_now),
      .run_next_o       (run_next),
      .link_state_o     (link_state),
      .link_up_o        (link_up),
      .session_reset_o  (session_reset),
      .session_timeout_o(session_timeout),
      .train_tx_o       (train_tx),
      .expected_seq_i   (rx_expected_seq),
      .align_search_o   (align_search),
      .rx_locked_i      (rx_locked),
      .rx_frame_cycle_i (rx_frame_cycle),
      .rx_train_valid_i (rx_train_valid),
      .rx_train_i       (rx_train),
      .rx_slot_done_i   (rx_slot_done),
      .rx_slot_ok_i     (rx_slot_ok),
      .switch_armed_i   (switch_armed),
      .switch_epoch_i   (switch_epoch),
      .switch_schedule_i(switch_schedule),
      .rx_ctl_valid_i   (rx_ctl_valid),
      .rx_ctl_ok_i      (rx_ctl_ok),
      .rx_ctl_bit_i     (rx_ctl_bit),
      .rx_ctl_slot_i    (rx_ctl_slot),
      .ctl_word_o       (ctl_word),
      .switch_go_o      (switch_go),
      .switch_refuse_o  (switch_refuse),
      .switch_reason_o  (switch_reason),
      .switch_rx_o      (switch_rx),
      .peer_word_o      (peer_word),
      .table_sum_o      (table_sum),
      .shadow_sum_o     (shadow_sum),
      .status_o         (link_status),
      .link_down_count_o(link_down_count),
      .fault_valid_o    (fault_valid[7]),
      .fault_o          (fault[7])
  );

  // Registers, fault log and interrupts
  lc_cfg #(
      .Cfg           (Cfg),
      .NumFaultSources(NumFaultSources)
  ) u_cfg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .die_id_i         (die_id_i),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pprot_i      (apb_pprot_i),
      .apb_pid_i        (apb_pid_i),
      .apb_pready_o     (apb_pready_o),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .tables_o         (tables),
      .shadow_o         (shadow_tables),
      .time_i           (time_now),
      .init_done_i      (init_done),
      .lbl_req_valid_o  (lbl_cfg_valid),
      .lbl_req_o        (lbl_cfg_req),
      .lbl_req_ready_i  (lbl_cfg_ready),
      .lbl_rsp_valid_i  (lbl_cfg_rsp_valid),
      .lbl_rsp_rdata_i  (lbl_cfg_rdata),
      .lbl_rsp_allow_i  (lbl_cfg_allow),
      .link_status_i    (link_status),
      .link_down_count_i(link_down_count),
      .crc_error_i      (crc_error),
      .replay_event_i   (rply_event),
      .retrain_o        (retrain),
      .fault_valid_i    (fault_valid),
      .fault_i          (fault),
      .part_label_o     (part_label),
      .sem_reg_raddr_o  (sem_reg_raddr),
      .sem_reg_rdata_i  (sem_reg_rdata),
      .sem_reg_write_o  (sem_reg_write),
      .sem_reg_waddr_o  (sem_reg_waddr),
      .sem_reg_wdata_o  (sem_reg_wdata),
      .switch_armed_o   (switch_armed),
      .switch_epoch_o   (switch_epoch),
      .switch_schedule_o(switch_schedule),
      .switch_go_i      (switch_go),
      .switch_refuse_i  (switch_refuse),
      .switch_reason_i  (switch_reason),
      .switch_rx_i      (switch_rx),
      .peer_word_i      (peer_word),
      .table_sum_i      (table_sum),
      .shadow_sum_i     (shadow_sum),
      .group_drained_i  (group_drained),
      .sf_drained_i     (sf_drained),
      .label_swap_o     (label_swap),
      .label_busy_i     (label_busy),
      .recall_start_o   (recall_start),
      .recall_o         (recall_req),
      .recall_old_o     (recall_old),
      .recall_busy_i    (recall_busy),
      .recall_pages_i   (recall_pages),
      .region_start_o   (region_start),
      .region_o         (region_index),
      .region_end_o     (region_end),
      .region_busy_i    (region_busy),
      .region_done_i    (region_done),
      .region_last_i    (region_last),
      .irq_o            (irq_o),
      .coh_recovery_o   (coh_recovery),
      .home_enable_o    (home_enable)
  );

endmodule
