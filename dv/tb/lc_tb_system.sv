// Two-die system: both bridges, the PHY, and each die's cluster, memory and APB master

module lc_tb_system
  import lc_pkg::*;
  import lc_tb_pkg::*;
#(
    parameter int Sys = 0
) (
    input  logic                    clk_i,
    output lc_tb_trace_t [1:0][3:0] trace_o
);

  bit   [1:0]        rst_n;
  logic [1:0][127:0] phy_tx;
  logic [1:0][127:0] phy_rx;
  logic [1:0]        phy_ready;
  logic [1:0]        deskew_req;
  logic [1:0]        deskew_done;

  function automatic lc_tb_env env();
    if (envs[Sys] == null) envs[Sys] = new(Sys);
    return envs[Sys];
  endfunction

  // Die resets follow the test. A first falling edge at time 1 lets the
  // asynchronous resets act before the first clock edge.
  initial begin
    rst_n = 2'b11;
    #1 rst_n = 2'b00;
  end

  // A die reset ends the lock on direct table writes in the model as well
  always @(negedge clk_i) begin
    for (int die = 0; die < 2; die++) if (!rst_n[die] && env().rst_n[die]) env().reset_release[die] = cycle_now;
    for (int die = 0; die < 2; die++) if (!env().rst_n[die]) env().model.cfg[die].locked = 1'b0;
    rst_n[0] = env().rst_n[0];
    rst_n[1] = env().rst_n[1];
  end

  lc_tb_phy #(
      .Sys(Sys)
  ) u_phy (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tx_i         (phy_tx),
      .rx_o         (phy_rx),
      .ready_o      (phy_ready),
      .deskew_req_i (deskew_req),
      .deskew_done_o(deskew_done)
  );

  for (genvar die = 0; die < 2; die++) begin : g_die
    logic                    s_awvalid;
    logic                    s_awready;
    logic [  AxiIdWidth-1:0] s_awid;
    logic [   AddrWidth-1:0] s_awaddr;
    logic [             7:0] s_awlen;
    logic [             2:0] s_awsize;
    logic [             1:0] s_awburst;
    logic [             2:0] s_awprot;
    logic [ PartIdWidth-1:0] s_awuser;
    logic                    s_wvalid;
    logic                    s_wready;
    logic [   DataWidth-1:0] s_wdata;
    logic [   StrbWidth-1:0] s_wstrb;
    logic                    s_wlast;
    logic                    s_bvalid;
    logic                    s_bready;
    logic [  AxiIdWidth-1:0] s_bid;
    logic [             1:0] s_bresp;
    logic                    s_arvalid;
    logic                    s_arready;
    logic [  AxiIdWidth-1:0] s_arid;
    logic [   AddrWidth-1:0] s_araddr;
    logic [             7:0] s_arlen;
    logic [             2:0] s_arsize;
    logic [             1:0] s_arburst;
    logic [             2:0] s_arprot;
    logic [ PartIdWidth-1:0] s_aruser;
    logic                    s_rvalid;
    logic                    s_rready;
    logic [  AxiIdWidth-1:0] s_rid;
    logic [   DataWidth-1:0] s_rdata;
    logic [             1:0] s_rresp;
    logic                    s_rlast;
    logic [  MaxDomains-1:0] ar_can_accept;
    logic [  MaxDomains-1:0] aw_can_accept;
    logic                    coh_req_valid;
    logic                    coh_req_ready;
    lc_coh_req_t             coh_req;
    logic [  MaxDomains-1:0] coh_req_can_accept;
    logic                    coh_rsp_valid;
    logic                    coh_rsp_ready;
    lc_coh_rsp_t             coh_rsp;
    logic                    coh_snp_valid;
    logic                    coh_snp_ready;
    lc_snp_t                 coh_snp;
    logic                    coh_snp_rsp_valid;
    lc_snp_rsp_t             coh_snp_rsp;
    logic                    m_awvalid;
    logic                    m_awready;
    logic [  MemIdWidth-1:0] m_awid;
    logic [   AddrWidth-1:0] m_awaddr;
    logic [             7:0] m_awlen;
    logic [             2:0] m_awsize;
    logic [             1:0] m_awburst;
    logic [             2:0] m_awprot;
    logic                    m_wvalid;
    logic                    m_wready;
    logic [   DataWidth-1:0] m_wdata;
    logic [   StrbWidth-1:0] m_wstrb;
    logic                    m_wlast;
    logic                    m_bvalid;
    logic                    m_bready;
    logic [  MemIdWidth-1:0] m_bid;
    logic [             1:0] m_bresp;
    logic                    m_arvalid;
    logic                    m_arready;
    logic [  MemIdWidth-1:0] m_arid;
    logic [   AddrWidth-1:0] m_araddr;
    logic [             7:0] m_arlen;
    logic [             2:0] m_arsize;
    logic [             1:0] m_arburst;
    logic [             2:0] m_arprot;
    logic                    m_rvalid;
    logic                    m_rready;
    logic [  MemIdWidth-1:0] m_rid;
    logic [   DataWidth-1:0] m_rdata;
    logic [             1:0] m_rresp;
    logic                    m_rlast;
    logic                    apb_psel;
    logic                    apb_penable;
    logic                    apb_pwrite;
    logic [ApbAddrWidth-1:0] apb_paddr;
    logic [ApbDataWidth-1:0] apb_pwdata;
    logic [             3:0] apb_pstrb;
    logic [             2:0] apb_pprot;
    logic [ PartIdWidth-1:0] apb_pid;
    logic                    apb_pready;
    logic [ApbDataWidth-1:0] apb_prdata;
    logic                    apb_pslverr;
    logic                    irq;
    logic [  MaxDomains-1:0] irq_domain;
    logic [             1:0] ar_domain;
    logic [             1:0] aw_domain;
    logic [             1:0] w_domain;
    logic [             1:0] coh_domain;
    logic [             1:0] coh_answer_domain;

    lc_bridge u_bridge (
        .clk_i                (clk_i),
        .rst_ni               (rst_n[die]),
        .die_id_i             (1'(die)),
        .s_axi_awvalid_i      (s_awvalid),
        .s_axi_awready_o      (s_awready),
        .s_axi_awid_i         (s_awid),
        .s_axi_awaddr_i       (s_awaddr),
        .s_axi_awlen_i        (s_awlen),
        .s_axi_awsize_i       (s_awsize),
        .s_axi_awburst_i      (s_awburst),
        .s_axi_awlock_i       (1'b0),
        .s_axi_awcache_i      (4'h0),
        .s_axi_awprot_i       (s_awprot),
        .s_axi_awuser_i       (s_awuser),
        .s_axi_wvalid_i       (s_wvalid),
        .s_axi_wready_o       (s_wready),
        .s_axi_wdata_i        (s_wdata),
        .s_axi_wstrb_i        (s_wstrb),
        .s_axi_wlast_i        (s_wlast),
        .s_axi_bvalid_o       (s_bvalid),
        .s_axi_bready_i       (s_bready),
        .s_axi_bid_o          (s_bid),
        .s_axi_bresp_o        (s_bresp),
        .s_axi_arvalid_i      (s_arvalid),
        .s_axi_arready_o      (s_arready),
        .s_axi_arid_i         (s_arid),
        .s_axi_araddr_i       (s_araddr),
        .s_axi_arlen_i        (s_arlen),
        .s_axi_arsize_i       (s_arsize),
        .s_axi_arburst_i      (s_arburst),
        .s_axi_arlock_i       (1'b0),
        .s_axi_arcache_i      (4'h0),
        .s_axi_arprot_i       (s_arprot),
        .s_axi_aruser_i       (s_aruser),
        .s_axi_rvalid_o       (s_rvalid),
        .s_axi_rready_i       (s_rready),
        .s_axi_rid_o          (s_rid),
        .s_axi_rdata_o        (s_rdata),
        .s_axi_rresp_o        (s_rresp),
        .s_axi_rlast_o        (s_rlast),
        .s_axi_ar_can_accept_o(ar_can_accept),
        .s_axi_aw_can_accept_o(aw_can_accept),
        .coh_req_valid_i      (coh_req_valid),
        .coh_req_ready_o      (coh_req_ready),
        .coh_req_i            (coh_req),
        .coh_req_can_accept_o (coh_req_can_accept),
        .coh_rsp_valid_o      (coh_rsp_valid),
        .coh_rsp_ready_i      (coh_rsp_ready),
        .coh_rsp_o            (coh_rsp),
        .coh_snp_valid_o      (coh_snp_valid),
        .coh_snp_ready_i      (coh_snp_ready),
        .coh_snp_o            (coh_snp),
        .coh_snp_rsp_valid_i  (coh_snp_rsp_valid),
        .coh_snp_rsp_i        (coh_snp_rsp),
        .m_axi_awvalid_o      (m_awvalid),
        .m_axi_awready_i      (m_awready),
        .m_axi_awid_o         (m_awid),
        .m_axi_awaddr_o       (m_awaddr),
        .m_axi_awlen_o        (m_awlen),
        .m_axi_awsize_o       (m_awsize),
        .m_axi_awburst_o      (m_awburst),
        .m_axi_awprot_o       (m_awprot),
        .m_axi_wvalid_o       (m_wvalid),
        .m_axi_wready_i       (m_wready),
        .m_axi_wdata_o        (m_wdata),
        .m_axi_wstrb_o        (m_wstrb),
        .m_axi_wlast_o        (m_wlast),
        .m_axi_bvalid_i       (m_bvalid),
        .m_axi_bready_o       (m_bready),
        .m_axi_bid_i          (m_bid),
        .m_axi_bresp_i        (m_bresp),
        .m_axi_arvalid_o      (m_arvalid),
        .m_axi_arready_i      (m_arready),
        .m_axi_arid_o         (m_arid),
        .m_axi_araddr_o       (m_araddr),
        .m_axi_arlen_o        (m_arlen),
        .m_axi_arsize_o       (m_arsize),
        .m_axi_arburst_o      (m_arburst),
        .m_axi_arprot_o       (m_arprot),
        .m_axi_rvalid_i       (m_rvalid),
        .m_axi_rready_o       (m_rready),
        .m_axi_rid_i          (m_rid),
        .m_axi_rdata_i        (m_rdata),
        .m_axi_rresp_i        (m_rresp),
        .m_axi_rlast_i        (m_rlast),
        .apb_psel_i           (apb_psel),
        .apb_penable_i        (apb_penable),
        .apb_pwrite_i         (apb_pwrite),
        .apb_paddr_i          (apb_paddr),
        .apb_pwdata_i         (apb_pwdata),
        .apb_pstrb_i          (apb_pstrb),
        .apb_pprot_i          (apb_pprot),
        .apb_pid_i            (apb_pid),
        .apb_pready_o         (apb_pready),
        .apb_prdata_o         (apb_prdata),
        .apb_pslverr_o        (apb_pslverr),
        .phy_tx_data_o        (phy_tx[die]),
        .phy_rx_data_i        (phy_rx[die]),
        .phy_ready_i          (phy_ready[die]),
        .phy_deskew_req_o     (deskew_req[die]),
        .phy_deskew_done_i    (deskew_done[die]),
        .irq_o                (irq),
        .irq_domain_o         (irq_domain)
    );

    lc_tb_axi_master #(
        .Sys(Sys),
        .Die(die)
    ) u_cluster (
        .clk_i               (clk_i),
        .rst_ni              (rst_n[die]),
        .awvalid_o           (s_awvalid),
        .awready_i           (s_awready),
        .awid_o              (s_awid),
        .awaddr_o            (s_awaddr),
        .awlen_o             (s_awlen),
        .awsize_o            (s_awsize),
        .awburst_o           (s_awburst),
        .awprot_o            (s_awprot),
        .awuser_o            (s_awuser),
        .wvalid_o            (s_wvalid),
        .wready_i            (s_wready),
        .wdata_o             (s_wdata),
        .wstrb_o             (s_wstrb),
        .wlast_o             (s_wlast),
        .bvalid_i            (s_bvalid),
        .bready_o            (s_bready),
        .bid_i               (s_bid),
        .bresp_i             (s_bresp),
        .arvalid_o           (s_arvalid),
        .arready_i           (s_arready),
        .arid_o              (s_arid),
        .araddr_o            (s_araddr),
        .arlen_o             (s_arlen),
        .arsize_o            (s_arsize),
        .arburst_o           (s_arburst),
        .arprot_o            (s_arprot),
        .aruser_o            (s_aruser),
        .rvalid_i            (s_rvalid),
        .rready_o            (s_rready),
        .rid_i               (s_rid),
        .rdata_i             (s_rdata),
        .rresp_i             (s_rresp),
        .rlast_i             (s_rlast),
        .ar_can_accept_i     (ar_can_accept),
        .aw_can_accept_i     (aw_can_accept),
        .ar_domain_o         (ar_domain),
        .aw_domain_o         (aw_domain),
        .w_domain_o          (w_domain)
    );

    lc_tb_coh_cluster #(
        .Sys(Sys),
        .Die(die)
    ) u_coh_cluster (
        .clk_i               (clk_i),
        .rst_ni              (rst_n[die]),
        .coh_req_valid_o     (coh_req_valid),
        .coh_req_ready_i     (coh_req_ready),
        .coh_req_o           (coh_req),
        .coh_req_can_accept_i(coh_req_can_accept),
        .coh_rsp_valid_i     (coh_rsp_valid),
        .coh_rsp_ready_o     (coh_rsp_ready),
        .coh_rsp_i           (coh_rsp),
        .coh_snp_valid_i     (coh_snp_valid),
        .coh_snp_ready_o     (coh_snp_ready),
        .coh_snp_i           (coh_snp),
        .coh_snp_rsp_valid_o (coh_snp_rsp_valid),
        .coh_snp_rsp_o       (coh_snp_rsp),
        .coh_domain_o        (coh_domain),
        .answer_domain_o     (coh_answer_domain)
    );

    lc_tb_mem #(
        .Sys(Sys),
        .Die(die)
    ) u_mem (
        .clk_i          (clk_i),
        .rst_ni         (rst_n[die]),
        .awvalid_i      (m_awvalid),
        .awready_o      (m_awready),
        .awid_i         (m_awid),
        .awaddr_i       (m_awaddr),
        .awlen_i        (m_awlen),
        .awsize_i       (m_awsize),
        .awburst_i      (m_awburst),
        .wvalid_i       (m_wvalid),
        .wready_o       (m_wready),
        .wdata_i        (m_wdata),
        .wstrb_i        (m_wstrb),
        .wlast_i        (m_wlast),
        .bvalid_o       (m_bvalid),
        .bready_i       (m_bready),
        .bid_o          (m_bid),
        .bresp_o        (m_bresp),
        .arvalid_i      (m_arvalid),
        .arready_o      (m_arready),
        .arid_i         (m_arid),
        .araddr_i       (m_araddr),
        .arlen_i        (m_arlen),
        .arsize_i       (m_arsize),
        .arburst_i      (m_arburst),
        .rvalid_o       (m_rvalid),
        .rready_i       (m_rready),
        .rid_o          (m_rid),
        .rdata_o        (m_rdata),
        .rresp_o        (m_rresp),
        .rlast_o        (m_rlast),
        .rready_expect_i(m_rready),
        .bready_expect_i(m_bready)
    );

    lc_tb_apb #(
        .Sys(Sys),
        .Die(die)
    ) u_apb (
        .clk_i    (clk_i),
        .rst_ni   (rst_n[die]),
        .psel_o   (apb_psel),
        .penable_o(apb_penable),
        .pwrite_o (apb_pwrite),
        .paddr_o  (apb_paddr),
        .pwdata_o (apb_pwdata),
        .pstrb_o  (apb_pstrb),
        .pprot_o  (apb_pprot),
        .pid_o    (apb_pid),
        .pready_i (apb_pready),
        .prdata_i (apb_prdata),
        .pslverr_i(apb_pslverr)
    );

    // Port trace of each domain, one entry per cycle
    lc_tb_trace_t [3:0] trace;
    logic [1:0] m_w_domain;
    longint since_reset;
    int in_reset;
    int reported;

    always @(posedge clk_i) begin
      lc_tb_trace_t t[4];
      int d;
      lc_tb_die_cfg cfg;
      cfg = env().model.cfg[die];
      for (int k = 0; k < 4; k++) begin
        t[k] = '0;
        t[k].flags = {ar_can_accept[k], aw_can_accept[k], coh_req_can_accept[k]};
        t[k].irq_domain = irq_domain[k];
      end
      if (s_arvalid && s_arready) begin
        d = int'(ar_domain);
        t[d].ar = 1'b1;
        t[d].ar_id = s_arid;
        t[d].ar_addr = s_araddr;
        t[d].ar_len = s_arlen;
        t[d].ar_size = s_arsize;
        t[d].ar_burst = s_arburst;
        t[d].ar_user = s_aruser;
      end
      if (s_awvalid && s_awready) begin
        d = int'(aw_domain);
        t[d].aw = 1'b1;
        t[d].aw_id = s_awid;
        t[d].aw_addr = s_awaddr;
        t[d].aw_len = s_awlen;
        t[d].aw_size = s_awsize;
        t[d].aw_burst = s_awburst;
        t[d].aw_user = s_awuser;
      end
      if (s_wvalid && s_wready) begin
        d = int'(w_domain);
        t[d].w = 1'b1;
        t[d].w_data = s_wdata;
        t[d].w_strb = s_wstrb;
        t[d].w_last = s_wlast;
      end
      if (s_rvalid && s_rready) begin
        d = int'(s_rid[7:6]);
        t[d].r = 1'b1;
        t[d].r_id = s_rid;
        t[d].r_data = s_rdata;
        t[d].r_resp = s_rresp;
        t[d].r_last = s_rlast;
      end
      if (s_bvalid && s_bready) begin
        d = int'(s_bid[7:6]);
        t[d].b = 1'b1;
        t[d].b_id = s_bid;
        t[d].b_resp = s_bresp;
      end
      if (coh_req_valid && coh_req_ready) t[coh_domain].coh_req = 1'b1;
      if (coh_rsp_valid) begin
        d = int'(coh_rsp.tag[7:6]);
        t[d].coh_rsp = 1'b1;
        t[d].coh_tag = coh_rsp.tag;
        t[d].coh_resp = coh_rsp.resp;
        t[d].coh_state = coh_rsp.state;
        t[d].coh_data = coh_rsp.has_data ? coh_rsp.data[63:0] : '0;
      end
      if (coh_snp_valid) begin
        d = int'(coh_snp.domain);
        t[d].coh_snp = 1'b1;
        t[d].coh_snp_op = coh_snp.op;
        t[d].coh_snp_addr = coh_snp.addr;
      end
      if (coh_snp_rsp_valid) begin
        d = int'(coh_answer_domain);
        t[d].coh_answer = 1'b1;
      end
      if (m_arvalid && m_arready) begin
        d = int'(cfg.group_owner[m_arid[6:3]]);
        t[d].m_ar = 1'b1;
        t[d].m_ar_id = m_arid;
        t[d].m_ar_addr = m_araddr;
      end
      if (m_awvalid && m_awready) begin
        d = int'(m_awid[1:0]);
        m_w_domain = m_awid[1:0];
        t[d].m_aw = 1'b1;
        t[d].m_aw_id = m_awid;
        t[d].m_aw_addr = m_awaddr;
      end
      if (m_wvalid && m_wready) begin
        d = int'(m_w_domain);
        t[d].m_w = 1'b1;
        t[d].m_w_data = m_wdata;
        t[d].m_w_strb = m_wstrb;
      end
      if (m_rvalid && m_rready) begin
        d = int'(cfg.group_owner[m_rid[6:3]]);
        t[d].m_r = 1'b1;
        t[d].m_r_id = m_rid;
        t[d].m_r_data = m_rdata;
      end
      if (m_bvalid && m_bready) begin
        d = int'(m_bid[1:0]);
        t[d].m_b = 1'b1;
        t[d].m_b_id = m_bid;
      end
      for (int k = 0; k < 4; k++) trace[k] <= t[k];
      env().ar_flags[die] = ar_can_accept;
      env().aw_flags[die] = aw_can_accept;
      env().coh_flags[die] = coh_req_can_accept;
      env().irq[die] = irq;
      for (int k = 0; k < 4; k++) begin
        if (irq_domain[k] && !env().irq_domain[die][k]) env().irq_rise[die][k].push_back(cycle_now);
        if (!irq_domain[k] && env().irq_domain[die][k]) env().irq_fall[die][k].push_back(cycle_now);
      end
      env().irq_domain[die] = irq_domain;
    end

    // Outputs in reset and during the tag store sweep
    always @(posedge clk_i) begin
      if (!rst_n[die]) begin
        since_reset = 0;
        in_reset++;
        if (in_reset > 2 && (s_awready || s_wready || s_bvalid || s_arready || s_rvalid || ar_can_accept != 0 ||
            aw_can_accept != 0 || coh_req_ready || coh_req_can_accept != 0 || coh_rsp_valid ||
            coh_snp_valid || m_awvalid || m_wvalid || m_bready || m_arvalid || m_rready ||
            apb_pready || deskew_req[die])) begin
          if (reported < 3)
            tb_error($sformatf("sys%0d die%0d: a valid or ready output is high in reset", Sys, die));
          reported++;
        end
      end else begin
        in_reset = 0;
        since_reset++;
        if (since_reset <= SweepCycles &&
            (s_awready || s_arready || s_wready || coh_req_ready || ar_can_accept != 0 ||
             aw_can_accept != 0 || coh_req_can_accept != 0 || apb_pready)) begin
          if (reported < 3)
            tb_error($sformatf("sys%0d die%0d: ready or can-accept high %0d cycles after reset, before the tag sweep can finish",
                               Sys, die, since_reset));
          reported++;
        end
        for (int d = 0; d < 4; d++) begin
          if (irq_domain[d] && !env().sem_irq_allowed(die, d)) begin
            if (reported < 3)
              tb_error($sformatf("sys%0d die%0d: irq_domain_o[%0d] high with no notification pending or possible",
                                 Sys, die, d));
            reported++;
          end
        end
      end
    end

    initial begin
      reported = 0;
      since_reset = 0;
      m_w_domain = '0;
    end

    assign trace_o[die] = trace;
  end

endmodule
