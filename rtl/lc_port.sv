// Cluster ingress: AXI slave, coherent port and line requests to lc_trk
//
// AR and AW are accepted under their domain's own can-accept flag, classified
// in a fixed-latency pipeline and split into line requests. Reads wait in the
// domain's read queue, and write data is merged into the domain's staging
// area. Each domain offers one line request in its own rotation cycle, and R,
// B and coherent answers leave in the domain's response turns.

module lc_port
  import lc_pkg::*;
  import lc_port_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type line_req_t = lc_line_req_t,
    parameter type line_rsp_t = lc_line_rsp_t,
    parameter type coh_req_t = lc_coh_req_t,
    parameter type coh_rsp_t = lc_coh_rsp_t,
    parameter type snp_t = lc_snp_t,
    parameter type snp_rsp_t = lc_snp_rsp_t,
    parameter type home_snp_t = lc_home_snp_t,
    parameter type home_snp_rsp_t = lc_home_snp_rsp_t,
    parameter type local_wb_t = lc_local_wb_t,
    parameter type coh_line_req_t = lc_coh_line_req_t,
    parameter type coh_line_rsp_t = lc_coh_line_rsp_t
) (
    input logic       clk_i,
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic       die_id_i,
    input lc_time_t   time_i,
    input lc_tables_t tables_i,
    input logic       init_done_i,

    // AXI4 slave
    input  logic                   s_axi_awvalid_i,
    output logic                   s_axi_awready_o,
    input  logic [ AxiIdWidth-1:0] s_axi_awid_i,
    input  logic [  AddrWidth-1:0] s_axi_awaddr_i,
    input  logic [            7:0] s_axi_awlen_i,
    input  logic [            2:0] s_axi_awsize_i,
    input  logic [            1:0] s_axi_awburst_i,
    // Lock and cache attributes are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   s_axi_awlock_i,
    input  logic [            3:0] s_axi_awcache_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [            2:0] s_axi_awprot_i,
    input  logic [PartIdWidth-1:0] s_axi_awuser_i,
    input  logic                   s_axi_wvalid_i,
    output logic                   s_axi_wready_o,
    input  logic [  DataWidth-1:0] s_axi_wdata_i,
    input  logic [  StrbWidth-1:0] s_axi_wstrb_i,
    input  logic                   s_axi_wlast_i,
    output logic                   s_axi_bvalid_o,
    input  logic                   s_axi_bready_i,
    output logic [ AxiIdWidth-1:0] s_axi_bid_o,
    output logic [            1:0] s_axi_bresp_o,
    input  logic                   s_axi_arvalid_i,
    output logic                   s_axi_arready_o,
    input  logic [ AxiIdWidth-1:0] s_axi_arid_i,
    input  logic [  AddrWidth-1:0] s_axi_araddr_i,
    input  logic [            7:0] s_axi_arlen_i,
    input  logic [            2:0] s_axi_arsize_i,
    input  logic [            1:0] s_axi_arburst_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   s_axi_arlock_i,
    input  logic [            3:0] s_axi_arcache_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [            2:0] s_axi_arprot_i,
    input  logic [PartIdWidth-1:0] s_axi_aruser_i,
    output logic                   s_axi_rvalid_o,
    input  logic                   s_axi_rready_i,
    output logic [ AxiIdWidth-1:0] s_axi_rid_o,
    output logic [  DataWidth-1:0] s_axi_rdata_o,
    output logic [            1:0] s_axi_rresp_o,
    output logic                   s_axi_rlast_o,
    output logic [ MaxDomains-1:0] s_axi_ar_can_accept_o,
    output logic [ MaxDomains-1:0] s_axi_aw_can_accept_o,

    // Coherent port
    input  logic                      coh_req_valid_i,
    output logic                      coh_req_ready_o,
    input  coh_req_t                  coh_req_i,
    output logic     [MaxDomains-1:0] coh_req_can_accept_o,
    output logic                      coh_rsp_valid_o,
    input  logic                      coh_rsp_ready_i,
    output coh_rsp_t                  coh_rsp_o,
    output logic                      coh_snp_valid_o,
    input  logic                      coh_snp_ready_i,
    output snp_t                      coh_snp_o,
    input  logic                      coh_snp_rsp_valid_i,
    input  snp_rsp_t                  coh_snp_rsp_i,

    // Local home: write-backs of lines homed here, snoops and their answers
    output logic                                            local_wb_valid_o,
    output local_wb_t                                       local_wb_o,
    input  logic                                            local_wb_free_valid_i,
    input  domain_t                                         local_wb_free_domain_i,
    input  logic          [$clog2(LocalWriteBackSlots)-1:0] local_wb_free_slot_i,
    input  logic                                            home_snp_valid_i,
    input  home_snp_t                                       home_snp_i,
    output logic                                            home_snp_rsp_valid_o,
    output home_snp_rsp_t                                   home_snp_rsp_o,

    // Line requests to lc_trk
    output logic                       req_valid_o,
    output line_req_t                  req_o,
    input  logic      [MaxDomains-1:0] req_ready_i,
    input  logic      [MaxDomains-1:0] req_spare_i,

    // Coherent requests to lc_trk, on the line request's ready, and their
    // responses
    output logic                           coh_line_req_valid_o,
    output coh_line_req_t                  coh_line_req_o,
    input  logic                           coh_line_rsp_valid_i,
    input  coh_line_rsp_t                  coh_line_rsp_i,
    output logic          [MaxDomains-1:0] coh_line_rsp_ready_o,
    output logic                           coh_line_delivered_o,

    // Snoops from the link and the grants the cluster has taken, from lc_trk
    input logic                            link_snp_valid_i,
    input home_snp_t                       link_snp_i,
    input logic      [           7:0]      link_snp_grants_i,
    input logic      [MaxDomains-1:0][7:0] grants_delivered_i,

    // Read lines and write completions from lc_trk
    input  logic      rd_rsp_valid_i,
    input  line_rsp_t rd_rsp_i,
    output logic      rd_rsp_room_o,
    input  logic      wr_rsp_valid_i,
    input  line_rsp_t wr_rsp_i,
    output logic      wr_rsp_room_o,

    // Failed bursts
    output logic      fault_valid_o,
    output lc_fault_t fault_o,

    // Stalled response channels, 0 R, 1 B and 2 coherent answers
    output logic      [2:0] stall_fault_valid_o,
    output lc_fault_t [2:0] stall_fault_o,

    // Stalled snoops
    output logic      snoop_fault_valid_o,
    output lc_fault_t snoop_fault_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned ReadQueueDepth = 4;
  localparam int unsigned CohQueueDepth = 4;

  // Request domains and flags
  domain_t ar_domain;
  domain_t aw_domain;
  logic ar_accept;
  logic aw_accept;
  logic [MaxDomains-1:0] read_can_accept;
  logic [MaxDomains-1:0] write_can_accept;

  assign ar_domain = request_domain(tables_i, s_axi_aruser_i, Cfg.partition_entries);
  assign aw_domain = request_domain(tables_i, s_axi_awuser_i, Cfg.partition_entries);

  assign s_axi_ar_can_accept_o = init_done_i ? read_can_accept : '0;
  assign s_axi_aw_can_accept_o = init_done_i ? write_can_accept : '0;
  assign s_axi_arready_o = s_axi_ar_can_accept_o[ar_domain];
  assign s_axi_awready_o = s_axi_aw_can_accept_o[aw_domain];
  assign ar_accept = s_axi_arvalid_i && s_axi_arready_o;
  assign aw_accept = s_axi_awvalid_i && s_axi_awready_o;

  // Classification
  logic   ar_class_valid;
  burst_t ar_class;
  logic   aw_class_valid;
  burst_t aw_class;

  lc_port_classify #(
      .Cfg(Cfg)
  ) u_ar_classify (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .die_id_i(die_id_i),
      .tables_i(tables_i),
      .valid_i (ar_accept),
      .domain_i(ar_domain),
      .id_i    (s_axi_arid_i),
      .addr_i  (s_axi_araddr_i),
      .len_i   (s_axi_arlen_i),
      .size_i  (s_axi_arsize_i),
      .burst_i (s_axi_arburst_i),
      .prot_i  (s_axi_arprot_i),
      .pid_i   (s_axi_aruser_i),
      .valid_o (ar_class_valid),
      .burst_o (ar_class)
  );

  lc_port_classify #(
      .Cfg    (Cfg),
      .IsWrite(1'b1)
  ) u_aw_classify (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .die_id_i(die_id_i),
      .tables_i(tables_i),
      .valid_i (aw_accept),
      .domain_i(aw_domain),
      .id_i    (s_axi_awid_i),
      .addr_i  (s_axi_awaddr_i),
      .len_i   (s_axi_awlen_i),
      .size_i  (s_axi_awsize_i),
      .burst_i (s_axi_awburst_i),
      .prot_i  (s_axi_awprot_i),
      .pid_i   (s_axi_awuser_i),
      .valid_o (aw_class_valid),
      .burst_o (aw_class)
  );

  // Read queues
  logic [NumDomains-1:0] take_read;
  logic [MaxDomains-1:0] read_valid;
  line_head_t [MaxDomains-1:0] read_head;

  for (genvar d = 0; d < MaxDomains; d++) begin : g_read
    if (d < NumDomains) begin : g_used
      lc_port_rdq #(
          .Depth(ReadQueueDepth)
      ) u_rdq (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .accept_i    (ar_accept && ar_domain == domain_t'(d)),
          .push_i      (ar_class_valid && ar_class.domain == domain_t'(d)),
          .burst_i     (ar_class),
          .take_i      (take_read[d]),
          .can_accept_o(read_can_accept[d]),
          .cand_valid_o(read_valid[d]),
          .cand_o      (read_head[d])
      );
    end else begin : g_unused
      assign read_can_accept[d] = 1'b0;
      assign read_valid[d] = 1'b0;
      assign read_head[d] = '0;
    end
  end

  // Write staging
  logic [MaxDomains-1:0] take_write;
  logic [MaxDomains-1:0] write_valid;
  line_head_t [MaxDomains-1:0] write_head;
  line_mask_t [MaxDomains-1:0] write_mask;
  line_data_t [MaxDomains-1:0] write_data;

  lc_port_wstage #(
      .Cfg(Cfg)
  ) u_wstage (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .aw_accept_i   (aw_accept),
      .aw_domain_i   (aw_domain),
      .aw_addr_i     (s_axi_awaddr_i[PageAddrWidth-1:0]),
      .aw_len_i      (s_axi_awlen_i),
      .aw_size_i     (s_axi_awsize_i),
      .aw_burst_i    (s_axi_awburst_i),
      .ctx_valid_i   (aw_class_valid),
      .ctx_i         (aw_class),
      .s_axi_wvalid_i(s_axi_wvalid_i),
      .s_axi_wready_o(s_axi_wready_o),
      .s_axi_wdata_i (s_axi_wdata_i),
      .s_axi_wstrb_i (s_axi_wstrb_i),
      .s_axi_wlast_i (s_axi_wlast_i),
      .take_i        (take_write),
      .can_accept_o  (write_can_accept),
      .cand_valid_o  (write_valid),
      .cand_o        (write_head),
      .cand_mask_o   (write_mask),
      .cand_data_o   (write_data)
  );

  // Rotation offer, reads and writes of the domain in turn, and coherent
  // requests in turn with both. A snoop answer goes first, because the peer's
  // home may be waiting for it while the domain's requests wait for trackers.
  logic [MaxDomains-1:0] answer_cand;
  logic offer_answer;
  coh_line_req_t answer_req;
  coh_line_req_t tracked_req;
  domain_t offer_domain;
  logic offer_read;
  logic offer_write;
  logic offer_coh;
  logic pick_write;
  logic pick_coh;
  logic take;
  logic coh_take;
  line_head_t offer;
  logic [MaxDomains-1:0] prefer_write_q;
  logic [MaxDomains-1:0] prefer_coh_q;
  logic [MaxDomains-1:0] coh_cand;

  assign offer_domain = time_i.turn_cycle;
  assign offer_read = time_i.run && read_valid[offer_domain];
  assign offer_write = time_i.run && write_valid[offer_domain];
  assign offer_answer = time_i.run && answer_cand[offer_domain];
  // A coherent read or upgrade is offered only with a spare tracker, which
  // keeps the domain's last tracker for write-backs and evicts
  assign offer_coh = time_i.run && coh_cand[offer_domain] && !offer_answer &&
      (tracked_req.op inside {LC_COH_WRITE_BACK, LC_COH_EVICT} || req_spare_i[offer_domain]);
  assign pick_write = offer_write && (!offer_read || prefer_write_q[offer_domain]);
  assign pick_coh = offer_coh && (!(offer_read || offer_write) || prefer_coh_q[offer_domain]);
  assign offer = pick_write ? write_head[offer_domain] : read_head[offer_domain];

  assign req_valid_o = (offer_read || offer_write) && !pick_coh && !offer_answer;
  assign take = req_valid_o && req_ready_i[offer_domain];
  assign coh_line_req_valid_o = pick_coh || offer_answer;
  assign coh_line_req_o = offer_answer ? answer_req : tracked_req;
  assign coh_take = pick_coh && req_ready_i[offer_domain];

  always_comb begin
    req_o = '0;
    req_o.domain = offer_domain;
    req_o.write = pick_write;
    req_o.axi_id = offer.id;
    req_o.line = offer.line;
    req_o.pid = offer.pid;
    req_o.prot = offer.prot;
    req_o.remote = offer.remote;
    req_o.err = offer.err;
    req_o.sem = offer.sem;
    req_o.burst_last = offer.burst_last;
    req_o.beats = offer.beats;
    req_o.lane = offer.lanes;
    req_o.mask = pick_write ? write_mask[offer_domain] : '0;
    req_o.data = pick_write ? write_data[offer_domain] : '0;
  end

  for (genvar d = 0; d < MaxDomains; d++) begin : g_take
    if (d < NumDomains) begin : g_used
      assign take_read[d] = take && !pick_write && offer_domain == domain_t'(d);
    end
    assign take_write[d] = take && pick_write && offer_domain == domain_t'(d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prefer_write_q <= '0;
    else if (take) prefer_write_q[offer_domain] <= !pick_write;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prefer_coh_q <= '0;
    else if (take || coh_take) prefer_coh_q[offer_domain] <= !pick_coh;
  end

  // One fault per failed burst, when its first line leaves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      fault_valid_o <= take && offer.first && offer.err != LC_RESP_OKAY;
      if (take) begin
        fault_o.kind   <= (offer.err == LC_RESP_DECERR) ? LC_FAULT_DECODE : LC_FAULT_REGION;
        fault_o.domain <= offer_domain;
        fault_o.pid    <= offer.pid;
        fault_o.line   <= offer.line;
      end
    end
  end

  // Responses
  lc_port_rsp #(
      .Cfg       (Cfg),
      .line_rsp_t(line_rsp_t)
  ) u_rsp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .tables_i      (tables_i),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_i      (rd_rsp_i),
      .rd_rsp_room_o (rd_rsp_room_o),
      .wr_rsp_valid_i(wr_rsp_valid_i),
      .wr_rsp_i      (wr_rsp_i),
      .wr_rsp_room_o (wr_rsp_room_o),
      .s_axi_rvalid_o(s_axi_rvalid_o),
      .s_axi_rready_i(s_axi_rready_i),
      .s_axi_rid_o   (s_axi_rid_o),
      .s_axi_rdata_o (s_axi_rdata_o),
      .s_axi_rresp_o (s_axi_rresp_o),
      .s_axi_rlast_o (s_axi_rlast_o),
      .s_axi_bvalid_o(s_axi_bvalid_o),
      .s_axi_bready_i(s_axi_bready_i),
      .s_axi_bid_o   (s_axi_bid_o),
      .s_axi_bresp_o (s_axi_bresp_o),
      .fault_valid_o (stall_fault_valid_o[1:0]),
      .fault_o       (stall_fault_o[1:0])
  );

  // Coherent port
  logic [7:0] release_count;
  domain_t release_domain;
  line_offset_t release_line;

  lc_port_coh #(
      .Cfg           (Cfg),
      .coh_req_t     (coh_req_t),
      .coh_rsp_t     (coh_rsp_t),
      .local_wb_t    (local_wb_t),
      .coh_line_req_t(coh_line_req_t),
      .coh_line_rsp_t(coh_line_rsp_t),
      .Depth         (CohQueueDepth)
  ) u_coh (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .die_id_i              (die_id_i),
      .time_i                (time_i),
      .tables_i              (tables_i),
      .init_done_i           (init_done_i),
      .coh_req_valid_i       (coh_req_valid_i),
      .coh_req_ready_o       (coh_req_ready_o),
      .coh_req_i             (coh_req_i),
      .coh_req_can_accept_o  (coh_req_can_accept_o),
      .coh_rsp_valid_o       (coh_rsp_valid_o),
      .coh_rsp_ready_i       (coh_rsp_ready_i),
      .coh_rsp_o             (coh_rsp_o),
      .local_wb_valid_o      (local_wb_valid_o),
      .local_wb_o            (local_wb_o),
      .local_wb_free_valid_i (local_wb_free_valid_i),
      .local_wb_free_domain_i(local_wb_free_domain_i),
      .local_wb_free_slot_i  (local_wb_free_slot_i),
      .trk_cand_o            (coh_cand),
      .trk_take_i            (coh_take),
      .trk_req_o             (tracked_req),
      .trk_rsp_valid_i       (coh_line_rsp_valid_i),
      .trk_rsp_i             (coh_line_rsp_i),
      .trk_rsp_ready_o       (coh_line_rsp_ready_o),
      .trk_delivered_o       (coh_line_delivered_o),
      .answer_domain_i       (release_domain),
      .answer_line_i         (release_line),
      .answer_releases_o     (release_count),
      .fault_valid_o         (stall_fault_valid_o[2]),
      .fault_o               (stall_fault_o[2])
  );

  lc_port_snp #(
      .Cfg           (Cfg),
      .coh_line_req_t(coh_line_req_t),
      .snp_t         (snp_t),
      .snp_rsp_t     (snp_rsp_t),
      .home_snp_t    (home_snp_t),
      .home_snp_rsp_t(home_snp_rsp_t)
  ) u_snp (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .time_i              (time_i),
      .tables_i            (tables_i),
      .home_snp_valid_i    (home_snp_valid_i),
      .home_snp_i          (home_snp_i),
      .home_snp_rsp_valid_o(home_snp_rsp_valid_o),
      .home_snp_rsp_o      (home_snp_rsp_o),
      .link_snp_valid_i    (link_snp_valid_i),
      .link_snp_i          (link_snp_i),
      .link_snp_grants_i   (link_snp_grants_i),
      .grants_delivered_i  (grants_delivered_i),
      .release_domain_o    (release_domain),
      .release_line_o      (release_line),
      .release_count_i     (release_count),
      .answer_cand_o       (answer_cand),
      .answer_take_i       (offer_answer),
      .answer_o            (answer_req),
      .coh_snp_valid_o     (coh_snp_valid_o),
      .coh_snp_ready_i     (coh_snp_ready_i),
      .coh_snp_o           (coh_snp_o),
      .coh_snp_rsp_valid_i (coh_snp_rsp_valid_i),
      .coh_snp_rsp_i       (coh_snp_rsp_i),
      .fault_valid_o       (snoop_fault_valid_o),
      .fault_o             (snoop_fault_o)
  );

`ifndef SYNTHESIS
  a_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o |-> time_i.run && time_i.turn_cycle == req_o.domain &&
      32'(req_o.domain) < NumDomains)
  else $error("lc_port: line request outside its domain's rotation cycle");

  a_flags_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_i |-> s_axi_ar_can_accept_o == '0 && s_axi_aw_can_accept_o == '0 &&
      !s_axi_wready_o)
  else $error("lc_port: request flag raised before initialization");

  a_coh_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_line_req_valid_o |-> !req_valid_o && time_i.run &&
      time_i.turn_cycle == coh_line_req_o.domain)
  else $error("lc_port: coherent request outside its rotation cycle or beside a line request");

  a_line_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o |-> req_o.beats != '0 && req_o.beats <= 3'(LineBeats))
  else $error("lc_port: line request with no beats or more than four");

  a_error_local :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_o && req_o.err != LC_RESP_OKAY |-> !req_o.remote)
  else $error("lc_port: failed line marked remote");
`endif

endmodule
