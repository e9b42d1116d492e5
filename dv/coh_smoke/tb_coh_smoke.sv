// Directed check of the requester side of coherence, lc_port and lc_trk
//
// A behavioral home stands in for lc_home and for the peer: it answers local
// coherent requests, snoops the cluster through lc_port, takes write-backs,
// answers packets to the peer with grants and done packets and snoops the
// cluster over the link. A small cluster model keeps a MESI state per line,
// issues one request per line, checks every response by tag and answers
// snoops from its own state. The peer also returns ANSWER_WRITTEN for kept
// answers and resets once, after which the orphaned write-backs and
// RECOVERED are checked.

module tb_coh_smoke;
  import lc_pkg::*;

  localparam lc_cfg_t Cfg = LcDefaultCfg;
  localparam int unsigned SnoopAnswerDelay = Cfg.snoop_bound + SnoopAnswerSlack;
  localparam int unsigned HomeLatency = 20;
  localparam int unsigned PeerLatency = 30;
  localparam logic [PageWidth-1:0] LocalPage = 16'h0010;
  localparam logic [PageWidth-1:0] RemotePage = 16'h0110;

  bit clk;
  bit rst_n;
  longint cycle = 0;
  int errors = 0;

  initial forever #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Time base without holds
  lc_time_t time_now;
  int frame_cycle = 0;

  always @(posedge clk) frame_cycle <= (frame_cycle + 1) % FrameCycles;

  always_comb begin
    time_now = '0;
    time_now.run = 1'b1;
    time_now.frame_cycle = FrameCycleWidth'(frame_cycle);
    time_now.slot = SlotIndexWidth'(frame_cycle / 5);
    time_now.beat = BeatIndexWidth'(frame_cycle % 5);
    time_now.turn = TurnIndexWidth'(frame_cycle / 4);
    time_now.turn_cycle = TurnCycleWidth'(frame_cycle % 4);
  end

  // Tables: a coherent region homed here and one homed at the peer, domain 0
  lc_tables_t tables;

  initial begin
    tables = lc_default_tables();
    tables.region[0] = '{
        valid: 1'b1,
        cls: LC_CLASS_COHERENT,
        domain_mask: 4'b0001,
        home_die: 1'b0,
        base_page: 16'h0000,
        limit_page: 16'h00FF
    };
    tables.region[1] = '{
        valid: 1'b1,
        cls: LC_CLASS_COHERENT,
        domain_mask: 4'b0001,
        home_die: 1'b1,
        base_page: 16'h0100,
        limit_page: 16'h01FF
    };
    tables.partition[0] = '{valid: 1'b1, domain: 2'd0, label_index: 8'd0};
  end

  // Nets between the units and the models
  logic coh_req_valid;
  logic coh_req_ready;
  lc_coh_req_t coh_req;
  logic [MaxDomains-1:0] coh_can_accept;
  logic coh_rsp_valid;
  lc_coh_rsp_t coh_rsp;
  logic coh_snp_valid;
  lc_snp_t coh_snp;
  logic coh_snp_rsp_valid;
  lc_snp_rsp_t coh_snp_rsp;

  logic local_wb_valid;
  lc_local_wb_t local_wb;
  logic local_wb_free_valid;
  domain_t local_wb_free_domain;
  logic [$clog2(LocalWriteBackSlots)-1:0] local_wb_free_slot;
  logic home_snp_valid;
  lc_home_snp_t home_snp;
  logic home_snp_rsp_valid;
  lc_home_snp_rsp_t home_snp_rsp;

  logic port_req_valid;
  lc_line_req_t port_req;
  logic [MaxDomains-1:0] port_req_ready;
  logic [MaxDomains-1:0] port_req_spare;
  logic coh_line_req_valid;
  lc_coh_line_req_t coh_line_req;
  logic coh_line_rsp_valid;
  lc_coh_line_rsp_t coh_line_rsp;
  logic [MaxDomains-1:0] coh_line_rsp_ready;
  logic coh_line_delivered;
  logic rd_rsp_valid;
  lc_line_rsp_t rd_rsp;
  logic rd_rsp_room;
  logic wr_rsp_valid;
  lc_line_rsp_t wr_rsp;
  logic wr_rsp_room;

  logic home_req_valid;
  lc_home_req_t home_req;
  logic home_rsp_valid;
  lc_home_rsp_t home_rsp;
  logic [MaxDomains-1:0] home_rsp_ready;
  logic tx_valid;
  lc_tx_pkt_t tx_pkt;
  logic rx_valid;
  lc_rx_pkt_t rx_pkt;
  logic coh_delivered_valid;
  domain_t coh_delivered_domain;
  tracker_t coh_delivered_tracker;

  logic session_reset;
  logic peer_fresh;
  logic [MaxDomains-1:0] coh_recovery;
  logic link_snp_valid;
  lc_home_snp_t link_snp;
  logic [7:0] link_snp_grants;
  logic [MaxDomains-1:0][7:0] grants_delivered;
  logic unused_outputs;

  lc_port u_port (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .die_id_i              (1'b0),
      .time_i                (time_now),
      .tables_i              (tables),
      .init_done_i           (1'b1),
      .s_axi_awvalid_i       (1'b0),
      .s_axi_awready_o       (),
      .s_axi_awid_i          ('0),
      .s_axi_awaddr_i        ('0),
      .s_axi_awlen_i         ('0),
      .s_axi_awsize_i        ('0),
      .s_axi_awburst_i       ('0),
      .s_axi_awlock_i        (1'b0),
      .s_axi_awcache_i       ('0),
      .s_axi_awprot_i        ('0),
      .s_axi_awuser_i        ('0),
      .s_axi_wvalid_i        (1'b0),
      .s_axi_wready_o        (),
      .s_axi_wdata_i         ('0),
      .s_axi_wstrb_i         ('0),
      .s_axi_wlast_i         (1'b0),
      .s_axi_bvalid_o        (),
      .s_axi_bready_i        (1'b1),
      .s_axi_bid_o           (),
      .s_axi_bresp_o         (),
      .s_axi_arvalid_i       (1'b0),
      .s_axi_arready_o       (),
      .s_axi_arid_i          ('0),
      .s_axi_araddr_i        ('0),
      .s_axi_arlen_i         ('0),
      .s_axi_arsize_i        ('0),
      .s_axi_arburst_i       ('0),
      .s_axi_arlock_i        (1'b0),
      .s_axi_arcache_i       ('0),
      .s_axi_arprot_i        ('0),
      .s_axi_aruser_i        ('0),
      .s_axi_rvalid_o        (),
      .s_axi_rready_i        (1'b1),
      .s_axi_rid_o           (),
      .s_axi_rdata_o         (),
      .s_axi_rresp_o         (),
      .s_axi_rlast_o         (),
      .s_axi_ar_can_accept_o (),
      .s_axi_aw_can_accept_o (),
      .coh_req_valid_i       (coh_req_valid),
      .coh_req_ready_o       (coh_req_ready),
      .coh_req_i             (coh_req),
      .coh_req_can_accept_o  (coh_can_accept),
      .coh_rsp_valid_o       (coh_rsp_valid),
      .coh_rsp_ready_i       (1'b1),
      .coh_rsp_o             (coh_rsp),
      .coh_snp_valid_o       (coh_snp_valid),
      .coh_snp_ready_i       (1'b1),
      .coh_snp_o             (coh_snp),
      .coh_snp_rsp_valid_i   (coh_snp_rsp_valid),
      .coh_snp_rsp_i         (coh_snp_rsp),
      .local_wb_valid_o      (local_wb_valid),
      .local_wb_o            (local_wb),
      .local_wb_free_valid_i (local_wb_free_valid),
      .local_wb_free_domain_i(local_wb_free_domain),
      .local_wb_free_slot_i  (local_wb_free_slot),
      .home_snp_valid_i      (home_snp_valid),
      .home_snp_i            (home_snp),
      .home_snp_rsp_valid_o  (home_snp_rsp_valid),
      .home_snp_rsp_o        (home_snp_rsp),
      .coh_line_req_valid_o  (coh_line_req_valid),
      .coh_line_req_o        (coh_line_req),
      .coh_line_rsp_valid_i  (coh_line_rsp_valid),
      .coh_line_rsp_i        (coh_line_rsp),
      .coh_line_rsp_ready_o  (coh_line_rsp_ready),
      .coh_line_delivered_o  (coh_line_delivered),
      .link_snp_valid_i      (link_snp_valid),
      .link_snp_i            (link_snp),
      .link_snp_grants_i     (link_snp_grants),
      .grants_delivered_i    (grants_delivered),
      .req_valid_o           (port_req_valid),
      .req_o                 (port_req),
      .req_ready_i           (port_req_ready),
      .req_spare_i           (port_req_spare),
      .rd_rsp_valid_i        (rd_rsp_valid),
      .rd_rsp_i              (rd_rsp),
      .rd_rsp_room_o         (rd_rsp_room),
      .wr_rsp_valid_i        (wr_rsp_valid),
      .wr_rsp_i              (wr_rsp),
      .wr_rsp_room_o         (wr_rsp_room),
      .fault_valid_o         (),
      .fault_o               (),
      .stall_fault_valid_o   (),
      .stall_fault_o         (),
      .snoop_fault_valid_o   (),
      .snoop_fault_o         ()
  );

  // Link stand-in: each dirty answer is stored as a fresh data slot in the
  // cycle after it is queued and acknowledged two cycles later
  logic store_valid_q;
  domain_t store_domain_q;
  lc_pkt_t store_pkt_q;
  lc_slot_ctrl_t store_ctrl;
  seq_t [MaxDomains-1:0] oldest_seq_q;
  seq_t [MaxDomains-1:0] next_seq_q;

  always_comb begin
    store_ctrl = '0;
    store_ctrl.kind = LC_SLOT_DATA;
    store_ctrl.seq = next_seq_q[store_domain_q];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || session_reset) begin
      store_valid_q <= 1'b0;
      store_domain_q <= '0;
      store_pkt_q <= '0;
      oldest_seq_q <= '0;
      next_seq_q <= '0;
    end else begin
      store_valid_q <= tx_valid && tx_pkt.pkt.opcode == LC_OP_SNP_RSP_DAT;
      store_domain_q <= tx_pkt.domain;
      store_pkt_q <= tx_pkt.pkt;
      oldest_seq_q <= next_seq_q;
      if (store_valid_q) next_seq_q[store_domain_q] <= next_seq_q[store_domain_q] + 1'b1;
    end
  end

  lc_trk u_trk (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .time_i                 (time_now),
      .tables_i               (tables),
      .link_up_i              (1'b1),
      .session_reset_i        (session_reset),
      .session_timeout_i      (1'b0),
      .peer_fresh_i           (peer_fresh),
      .req_valid_i            (port_req_valid),
      .req_i                  (port_req),
      .req_ready_o            (port_req_ready),
      .req_spare_o            (port_req_spare),
      .coh_req_valid_i        (coh_line_req_valid),
      .coh_req_i              (coh_line_req),
      .coh_rsp_valid_o        (coh_line_rsp_valid),
      .coh_rsp_o              (coh_line_rsp),
      .coh_rsp_ready_i        (coh_line_rsp_ready),
      .coh_delivered_i        (coh_line_delivered),
      .coh_delivered_valid_o  (coh_delivered_valid),
      .coh_delivered_domain_o (coh_delivered_domain),
      .coh_delivered_tracker_o(coh_delivered_tracker),
      .link_snp_valid_o       (link_snp_valid),
      .link_snp_o             (link_snp),
      .link_snp_grants_o      (link_snp_grants),
      .grants_delivered_o     (grants_delivered),
      .rd_rsp_valid_o         (rd_rsp_valid),
      .rd_rsp_o               (rd_rsp),
      .rd_rsp_room_i          (rd_rsp_room),
      .wr_rsp_valid_o         (wr_rsp_valid),
      .wr_rsp_o               (wr_rsp),
      .wr_rsp_room_i          (wr_rsp_room),
      .home_req_valid_o       (home_req_valid),
      .home_req_o             (home_req),
      .home_req_ready_i       ('1),
      .home_rsp_valid_i       (home_rsp_valid),
      .home_rsp_i             (home_rsp),
      .home_rsp_ready_o       (home_rsp_ready),
      .sem_req_valid_o        (),
      .sem_req_o              (),
      .sem_rsp_valid_i        (1'b0),
      .sem_rsp_i              ('0),
      .tx_valid_o             (tx_valid),
      .tx_pkt_o               (tx_pkt),
      .tx_ready_i             ('1),
      .rx_valid_i             (rx_valid),
      .rx_pkt_i               (rx_pkt),
      .group_drained_o        (),
      .coh_recovery_i         (coh_recovery),
      .rply_store_valid_i     (store_valid_q),
      .rply_store_domain_i    (store_domain_q),
      .rply_store_seq_i       (next_seq_q[store_domain_q]),
      .rply_store_beat_i      ('0),
      .rply_store_data_i      ({store_ctrl, store_pkt_q}),
      .rply_oldest_seq_i      (oldest_seq_q),
      .rply_next_seq_i        (next_seq_q)
  );

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic line_data_t pattern(line_offset_t line, int salt);
    line_data_t data;
    for (int w = 0; w < LineWidth / 32; w++) data[32*w+:32] = {line[15:0], 8'(salt), 8'(w)};
    return data;
  endfunction

  function automatic logic [AddrWidth-1:0] line_addr(logic [PageWidth-1:0] page, int line);
    return AddrWidth'({page, 6'(line), 6'd0});
  endfunction

  // Cluster: requests and the responses expected for them, by tag
  typedef struct {
    bit           valid;
    lc_resp_e     resp;
    lc_mesi_e     state;
    bit           has_data;
    line_data_t   data;
    int           min_delay;
    longint       accept_cycle;
    line_offset_t line;
  } expect_t;

  // Cluster state per line, and the cycle each tag's response was delivered
  lc_mesi_e cluster_state[line_offset_t];
  longint delivered_cycle[256];

  expect_t expected[256];
  lc_coh_req_t pending[$];
  int responses = 0;

  always @(posedge clk) begin
    if (coh_req_valid && coh_req_ready) begin
      expected[coh_req.tag].accept_cycle = cycle;
      if (coh_req.op inside {LC_COH_WRITE_BACK, LC_COH_EVICT})
        cluster_state[coh_req.addr[WindowOffsetWidth-1-:LineOffsetWidth]] = LC_MESI_I;
      void'(pending.pop_front());
    end
    if (coh_rsp_valid) begin
      expect_t e;
      e = expected[coh_rsp.tag];
      responses++;
      if (!e.valid) fail($sformatf("response for tag %02h that is not outstanding", coh_rsp.tag));
      else begin
        if (coh_rsp.resp != e.resp || coh_rsp.state != e.state || coh_rsp.has_data != e.has_data)
          fail($sformatf(
               "tag %02h: resp %0d state %0d data %0d, expected %0d %0d %0d",
               coh_rsp.tag,
               coh_rsp.resp,
               coh_rsp.state,
               coh_rsp.has_data,
               e.resp,
               e.state,
               e.has_data
               ));
        if (e.has_data && coh_rsp.data != e.data)
          fail($sformatf("tag %02h: wrong line", coh_rsp.tag));
        if (cycle - e.accept_cycle < e.min_delay)
          fail($sformatf(
               "tag %02h: answered %0d cycles after acceptance, at least %0d",
               coh_rsp.tag,
               cycle - e.accept_cycle,
               e.min_delay
               ));
        if (time_now.turn_cycle != 2'd0 || tables.rsp_owner[time_now.turn] != 2'd0)
          fail($sformatf(
               "tag %02h: response outside the first cycle of a domain 0 turn", coh_rsp.tag));
        expected[coh_rsp.tag].valid  = 0;
        delivered_cycle[coh_rsp.tag] = cycle;
        if (coh_rsp.resp == LC_RESP_OKAY && coh_rsp.state != LC_MESI_I)
          cluster_state[e.line] = coh_rsp.state;
      end
    end
  end

  always_comb begin
    coh_req_valid = pending.size() != 0 && coh_can_accept[0];
    coh_req = pending.size() != 0 ? pending[0] : '0;
  end

  task automatic request(lc_coh_op_e op, logic [7:0] tag, logic [AddrWidth-1:0] addr,
                         lc_resp_e resp, lc_mesi_e state, bit has_data, line_data_t data,
                         int min_delay = 4, line_data_t wb_data = '0);
    lc_coh_req_t r;
    r = '{op: op, tag: tag, addr: addr, pid: 4'd0, data: wb_data};
    expected[tag] = '{
        valid: 1,
        resp: resp,
        state: state,
        has_data: has_data,
        data: data,
        min_delay: min_delay,
        accept_cycle: -1,
        line: addr[WindowOffsetWidth-1:6]
    };
    pending.push_back(r);
  endtask

  // Local home: coherent responses after a fixed latency, in the domain's
  // rotation cycle, and the delivered pulse that must follow each of them
  typedef struct {
    longint       due;
    lc_home_rsp_t rsp;
  } home_item_t;

  home_item_t home_q[$];
  int delivered_wanted[$];
  int delivered_seen = 0;

  always @(posedge clk) begin
    if (home_req_valid) begin
      home_item_t item;
      if (!home_req.coh) fail("non-coherent local request");
      item.due = cycle + HomeLatency;
      item.rsp = '0;
      item.rsp.domain = home_req.domain;
      item.rsp.tracker = home_req.tracker;
      item.rsp.coh = 1'b1;
      item.rsp.resp = LC_RESP_OKAY;
      item.rsp.has_data = 1'b1;
      item.rsp.data = pattern(home_req.line, 1);
      unique case (home_req.coh_op)
        LC_COH_RD_SHARED: item.rsp.state = LC_MESI_S;
        LC_COH_RD_UNIQUE: item.rsp.state = LC_MESI_E;
        LC_COH_CLEAN_UNIQUE: item.rsp.state = LC_MESI_M;
        default: fail($sformatf("local request of kind %0d", home_req.coh_op));
      endcase
      home_q.push_back(item);
      delivered_wanted.push_back(int'(home_req.tracker));
    end
    if (home_rsp_valid && home_rsp_ready[home_rsp.domain]) void'(home_q.pop_front());
    if (coh_delivered_valid) begin
      if (delivered_wanted.size() == 0 || delivered_wanted[0] != int'(coh_delivered_tracker))
        fail($sformatf("delivered pulse for tracker %0d out of order", coh_delivered_tracker));
      else void'(delivered_wanted.pop_front());
      delivered_seen++;
    end
  end

  always_comb begin
    home_rsp_valid = home_q.size() != 0 && cycle >= home_q[0].due &&
        time_now.turn_cycle == home_q[0].rsp.domain;
    home_rsp = home_q.size() != 0 ? home_q[0].rsp : '0;
  end

  // Local write-backs: the home frees each slot some cycles after hand-over
  typedef struct {
    longint due;
    domain_t domain;
    logic [$clog2(LocalWriteBackSlots)-1:0] slot;
  } free_item_t;

  free_item_t free_q[$];
  line_data_t wb_expected[$];
  int local_wbs = 0;

  always @(posedge clk) begin
    local_wb_free_valid <= 1'b0;
    if (local_wb_valid) begin
      local_wbs++;
      if (wb_expected.size() == 0 || local_wb.data != wb_expected[0])
        fail("local write-back with the wrong line");
      if (wb_expected.size() != 0) void'(wb_expected.pop_front());
      free_q.push_back('{due: cycle + 60, domain: local_wb.domain, slot: local_wb.slot});
    end
    if (free_q.size() != 0 && cycle >= free_q[0].due) begin
      local_wb_free_valid  <= 1'b1;
      local_wb_free_domain <= free_q[0].domain;
      local_wb_free_slot   <= free_q[0].slot;
      void'(free_q.pop_front());
    end
  end

  // Link answers expected on the transmit side, by home transaction number
  typedef struct {
    bit         valid;
    lc_answer_e answer;
    bit         probe;
    line_data_t data;
  } link_expect_t;

  link_expect_t link_expected[128];
  // Peer home: grants for reads, done packets for write-backs and evicts
  typedef struct {
    longint     due;
    lc_rx_pkt_t pkt;
  } rx_item_t;

  rx_item_t rx_q[$];
  int packets = 0;
  int lost_lines = 0;
  int link_answers = 0;
  line_data_t remote_wb_expected;
  htn_field_t link_htn[line_offset_t];

  typedef struct {
    lc_opcode_e   opcode;
    line_offset_t line;
    htn_field_t   htn;
  } tx_seen_t;

  tx_seen_t tx_log[$];

  // Answers to requests for these lines wait in held_q until the test lets them go
  bit held_lines[line_offset_t];
  rx_item_t held_q[$];

  // Orphaned write-backs wanted after the peer reset, by line. The answer
  // buffer number must be below AnswerBuffers for a kept answer (kind 1) and
  // at or above it for a dirty answer the port gave after the reset (kind 2).
  typedef struct {
    int         slot_kind;
    line_data_t data;
  } orphan_want_t;

  orphan_want_t orphans_wanted[line_offset_t];
  bit stale_lines[line_offset_t];
  int orphans = 0;
  int recovered = 0;
  longint orphan_last = -1;
  longint recovered_at = -1;
  longint done_rx_last = -1;
  longint peer_reset_at = -1;

  function automatic rx_item_t link_snoop(lc_opcode_e opcode, line_offset_t line, htn_field_t htn,
                                          longint due);
    rx_item_t item;
    lc_snp_body_t body;
    item.due = due;
    item.pkt = '0;
    item.pkt.domain = 2'd0;
    item.pkt.pkt.opcode = opcode;
    item.pkt.pkt.tracker = htn;
    body = '0;
    body.line = line;
    if (opcode != LC_OP_PROBE) item.pkt.pkt.body = body;
    return item;
  endfunction

  always @(posedge clk) begin
    if (tx_valid) begin
      rx_item_t item;
      lc_grant_body_t body;
      lc_req_body_t req_body;
      packets++;
      req_body = lc_req_body_t'(tx_pkt.pkt.body);
      tx_log.push_back('{opcode: tx_pkt.pkt.opcode, line: req_body.line, htn: tx_pkt.pkt.tracker
                       });
      body = '0;
      item.due = cycle + PeerLatency;
      item.pkt = '0;
      item.pkt.domain = tx_pkt.domain;
      item.pkt.pkt.tracker = tx_pkt.pkt.tracker;
      body.resp = LC_RESP_OKAY;
      unique case (tx_pkt.pkt.opcode)
        LC_OP_RD_SHARED, LC_OP_RD_UNIQUE: begin
          item.pkt.pkt.opcode = LC_OP_COH_RSP_DAT;
          body.grant = (tx_pkt.pkt.opcode == LC_OP_RD_SHARED) ? LC_GRANT_S : LC_GRANT_E;
          item.pkt.data = pattern(req_body.line, 2);
        end
        LC_OP_CLEAN_UNIQ: begin
          item.pkt.pkt.opcode = LC_OP_COH_RSP;
          body.grant = LC_GRANT_UNIQUE;
        end
        LC_OP_WRITE_BACK, LC_OP_EVICT: begin
          if (tx_pkt.pkt.opcode == LC_OP_WRITE_BACK && tx_pkt.data != remote_wb_expected)
            fail("write-back packet with the wrong line");
          item.pkt.pkt.opcode = LC_OP_COH_DONE;
          item.pkt.pkt.tracker = '0;
          body.returned[0] = '{valid: 1'b1, tracker: tx_pkt.pkt.tracker};
        end
        LC_OP_SNP_RSP, LC_OP_SNP_RSP_DAT, LC_OP_PROBE_RSP: begin
          link_expect_t want;
          lc_answer_body_t answer_body;
          answer_body = lc_answer_body_t'(tx_pkt.pkt.body);
          want = link_expected[tx_pkt.pkt.tracker];
          link_answers++;
          if (!want.valid)
            fail($sformatf("answer for htn %0d that no snoop asked for", tx_pkt.pkt.tracker));
          else if (want.probe != (tx_pkt.pkt.opcode == LC_OP_PROBE_RSP) ||
                   (!want.probe && (answer_body.answer != want.answer ||
                    (tx_pkt.pkt.opcode == LC_OP_SNP_RSP_DAT) != (want.answer == LC_ANSWER_DIRTY))))
            fail($sformatf(
                 "answer for htn %0d: opcode %0d answer %0d, expected answer %0d",
                 tx_pkt.pkt.tracker,
                 tx_pkt.pkt.opcode,
                 answer_body.answer,
                 want.answer
                 ));
          else if (want.answer == LC_ANSWER_DIRTY && tx_pkt.data != want.data)
            fail($sformatf("dirty answer for htn %0d with the wrong line", tx_pkt.pkt.tracker));
          link_expected[tx_pkt.pkt.tracker].valid = 0;
          if (tx_pkt.pkt.opcode == LC_OP_SNP_RSP_DAT && tx_pkt.pkt.tracker == 7'd24) begin
            rx_item_t written;
            written = link_snoop(LC_OP_ANSWER_WRITTEN, '0, 7'd24, cycle + PeerLatency);
            written.pkt.pkt.body = '0;
            rx_q.push_back(written);
          end
        end
        LC_OP_ORPHAN_WB: begin
          orphans++;
          orphan_last = cycle;
          if (peer_reset_at < 0) fail("orphaned write-back before the peer reset");
          if (!orphans_wanted.exists(req_body.line))
            fail($sformatf("orphaned write-back of line %06h that was not wanted", req_body.line));
          else begin
            if (tx_pkt.data != orphans_wanted[req_body.line].data)
              fail($sformatf("orphaned write-back of line %06h with the wrong line", req_body.line));
            if ((int'(tx_pkt.pkt.tracker) < AnswerBuffers) != (orphans_wanted[req_body.line].slot_kind == 1))
              fail($sformatf("orphaned write-back of line %06h with buffer number %0d",
                             req_body.line, tx_pkt.pkt.tracker));
            orphans_wanted.delete(req_body.line);
          end
        end
        LC_OP_RECOVERED: begin
          recovered++;
          recovered_at = cycle;
          if (tx_pkt.pkt.tracker != '0 || tx_pkt.pkt.body != '0) fail("RECOVERED with fields set");
        end
        default: fail($sformatf("packet with opcode %0d", tx_pkt.pkt.opcode));
      endcase
      // The peer resets before it answers the first packets for lines 10 and 11,
      // and it returns the write-back sent again late, after the other recovery
      if (req_body.line inside {{RemotePage, 6'd10}, {RemotePage, 6'd11}} &&
          tx_pkt.pkt.opcode inside {LC_OP_WRITE_BACK, LC_OP_RD_SHARED}) begin
        lost_lines++;
        if (lost_lines <= 2) item.due = -1;
        else item.due = cycle + 200;
      end
      if (!(tx_pkt.pkt.opcode inside {LC_OP_SNP_RSP, LC_OP_SNP_RSP_DAT, LC_OP_PROBE_RSP,
                                      LC_OP_ORPHAN_WB, LC_OP_RECOVERED}) &&
          item.due >= 0) begin
        item.pkt.pkt.body = body;
        if (held_lines.exists(req_body.line)) held_q.push_back(item);
        else rx_q.push_back(item);
      end
      // A grant to line 8 is followed at once by a snoop of it
      if (tx_pkt.pkt.opcode == LC_OP_RD_UNIQUE && req_body.line == {RemotePage, 6'd8}) begin
        link_htn[req_body.line] = 7'd20;
        rx_q.push_back(link_snoop(LC_OP_SNP_INV, req_body.line, 7'd20, cycle + PeerLatency));
      end
    end
  end

  // One packet every five cycles, like header slots at their fastest with data
  always @(posedge clk) begin
    rx_valid <= 1'b0;
    if (rx_q.size() != 0 && cycle >= rx_q[0].due && cycle % 5 == 0) begin
      if (rx_q[0].pkt.pkt.opcode == LC_OP_COH_DONE) done_rx_last = cycle;
      rx_valid <= 1'b1;
      rx_pkt   <= rx_q[0].pkt;
      void'(rx_q.pop_front());
    end
  end

  // Home snoops of the cluster and the answers that must come back
  typedef struct {
    longint     due;
    lc_answer_e answer;
    line_data_t data;
    htn_field_t htn;
  } snoop_item_t;

  snoop_item_t snoop_wanted[$];
  longint issue_cycle[$];
  int snoop_answers = 0;
  lc_snp_rsp_t cluster_answer_q[$];
  longint cluster_answer_due[$];

  typedef struct {
    line_offset_t line;
    longint       at;
  } snoop_seen_t;

  snoop_seen_t snoop_log[$];

  int cluster_snoops = 0;

  function automatic line_data_t dirty_line(line_offset_t line);
    return pattern(line, 9);
  endfunction

  always @(posedge clk) begin
    coh_snp_rsp_valid <= 1'b0;
    if (coh_snp_valid) begin
      lc_snp_rsp_t a;
      line_offset_t line;
      lc_mesi_e now;
      cluster_snoops++;
      if (time_now.turn_cycle != coh_snp.domain) fail("snoop outside its rotation cycle");
      line = coh_snp.addr[WindowOffsetWidth-1:6];
      now = cluster_state.exists(line) ? cluster_state[line] : LC_MESI_I;
      a = '0;
      a.id = coh_snp.id;
      a.hit = now != LC_MESI_I;
      a.dirty = now == LC_MESI_M;
      if (a.dirty) a.data = dirty_line(line);
      if (now != LC_MESI_I)
        cluster_state[line] = (coh_snp.op == LC_SNP_SHARED) ? LC_MESI_S : LC_MESI_I;
      if (line[LineOffsetWidth-1-:PageWidth] == RemotePage) begin
        if (!link_htn.exists(line)) fail("snoop of a remote line that the peer did not send");
        else if (stale_lines.exists(line)) begin
          if (a.dirty) orphans_wanted[line] = '{slot_kind: 2, data: a.data};
        end else
          link_expected[link_htn[line]] = '{
              valid: 1,
              answer: !a.hit ? LC_ANSWER_MISS : (a.dirty ? LC_ANSWER_DIRTY : LC_ANSWER_CLEAN),
              probe: 0,
              data: a.data
          };
      end
      cluster_answer_q.push_back(a);
      cluster_answer_due.push_back(cycle + 12);
      issue_cycle.push_back(cycle);
      snoop_log.push_back('{line: line, at: cycle});
    end
    if (cluster_answer_q.size() != 0 && cycle >= cluster_answer_due[0]) begin
      coh_snp_rsp_valid <= 1'b1;
      coh_snp_rsp <= cluster_answer_q.pop_front();
      void'(cluster_answer_due.pop_front());
    end
    if (home_snp_rsp_valid) begin
      snoop_answers++;
      if (snoop_wanted.size() == 0) fail("snoop answer without a snoop");
      else begin
        if (home_snp_rsp.htn != snoop_wanted[0].htn || home_snp_rsp.answer != snoop_wanted[0].answer)
          fail($sformatf(
               "snoop answer htn %0d answer %0d, expected %0d %0d",
               home_snp_rsp.htn,
               home_snp_rsp.answer,
               snoop_wanted[0].htn,
               snoop_wanted[0].answer
               ));
        if (home_snp_rsp.data != snoop_wanted[0].data) fail("snoop answer with the wrong line");
        void'(snoop_wanted.pop_front());
      end
    end
  end

  // Every answer comes exactly SnoopAnswerDelay cycles after the domain's
  // issue cycle, one issue per rotation
  longint home_snp_cycle  [$];
  longint last_issue = -4;

  always @(posedge clk) begin
    if (home_snp_valid) begin
      longint issued;
      issued = cycle + 1;
      while (issued % 4 != 0 || issued < last_issue + 4) issued++;
      last_issue = issued;
      home_snp_cycle.push_back(issued);
    end
    if (home_snp_rsp_valid) begin
      longint issued;
      issued = home_snp_cycle.pop_front();
      if (cycle != issued + SnoopAnswerDelay)
        fail($sformatf(
             "snoop answer %0d cycles after issue, expected %0d", cycle - issued, SnoopAnswerDelay
             ));
    end
  end

  task automatic send_home_snoop(lc_home_snp_op_e op, line_offset_t line, htn_field_t htn,
                                 lc_answer_e answer, line_data_t data);
    @(negedge clk);
    home_snp_valid = 1'b1;
    home_snp = '{domain: 2'd0, op: op, line: line, htn: htn};
    snoop_wanted.push_back('{due: 0, answer: answer, data: data, htn: htn});
    @(negedge clk);
    home_snp_valid = 1'b0;
  endtask

  assign unused_outputs = ^{rd_rsp_valid, rd_rsp, wr_rsp_valid, wr_rsp, coh_delivered_domain};

  initial begin
    line_data_t wb_line;
    home_snp_valid = 1'b0;
    home_snp = '0;
    session_reset = 1'b0;
    peer_fresh = 1'b0;
    coh_recovery = '0;
    // Reset must fall before the first edge, or the flops keep their random
    // start values for one cycle and the models sample them
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (20) @(posedge clk);

    // The first session finds the peer fresh, as at every bring-up, and
    // recovery done after it is ignored
    @(negedge clk);
    session_reset = 1'b1;
    peer_fresh = 1'b1;
    @(negedge clk);
    session_reset = 1'b0;
    peer_fresh = 1'b0;
    coh_recovery = 4'b0001;
    @(negedge clk);
    coh_recovery = '0;

    // Reads and upgrades homed here and at the peer
    request(LC_COH_RD_SHARED, 8'h01, line_addr(LocalPage, 1), LC_RESP_OKAY, LC_MESI_S, 1, pattern(
            {LocalPage, 6'd1}, 1));
    request(LC_COH_RD_UNIQUE, 8'h02, line_addr(LocalPage, 2), LC_RESP_OKAY, LC_MESI_E, 1, pattern(
            {LocalPage, 6'd2}, 1));
    request(LC_COH_CLEAN_UNIQUE, 8'h03, line_addr(LocalPage, 3), LC_RESP_OKAY, LC_MESI_M, 1,
            pattern({LocalPage, 6'd3}, 1));
    request(LC_COH_RD_SHARED, 8'h11, line_addr(RemotePage, 1), LC_RESP_OKAY, LC_MESI_S, 1, pattern(
            {RemotePage, 6'd1}, 2));
    request(LC_COH_RD_UNIQUE, 8'h12, line_addr(RemotePage, 2), LC_RESP_OKAY, LC_MESI_E, 1, pattern(
            {RemotePage, 6'd2}, 2));
    request(LC_COH_CLEAN_UNIQUE, 8'h13, line_addr(RemotePage, 3), LC_RESP_OKAY, LC_MESI_E, 0, '0);

    // Releases: here they end at the port, at the peer they wait for the number
    wb_line = pattern(22'h3FFF, 7);
    wb_expected.push_back(wb_line);
    request(LC_COH_WRITE_BACK, 8'h21, line_addr(LocalPage, 4), LC_RESP_OKAY, LC_MESI_I, 0, '0, 8,
            wb_line);
    request(LC_COH_EVICT, 8'h22, line_addr(LocalPage, 6), LC_RESP_OKAY, LC_MESI_I, 0, '0);
    remote_wb_expected = pattern(22'h2AAA, 8);
    request(LC_COH_WRITE_BACK, 8'h23, line_addr(RemotePage, 4), LC_RESP_OKAY, LC_MESI_I, 0, '0, 4,
            remote_wb_expected);
    request(LC_COH_EVICT, 8'h24, line_addr(RemotePage, 6), LC_RESP_OKAY, LC_MESI_I, 0, '0);

    // Classification errors
    request(LC_COH_RD_SHARED, 8'h31, 48'h1_0000_0000, LC_RESP_DECERR, LC_MESI_I, 0, '0);
    request(LC_COH_RD_SHARED, 8'h32, line_addr(16'h0300, 0), LC_RESP_DECERR, LC_MESI_I, 0, '0);
    request(lc_coh_op_e'(3'd6), 8'h33, line_addr(LocalPage, 7), LC_RESP_SLVERR, LC_MESI_I, 0, '0);

    // Snoops of the cluster for the local home: a line it does not hold and a probe
    repeat (7) @(posedge clk);
    send_home_snoop(LC_HOME_SNP_INV, {LocalPage, 6'd5}, 7'd5, LC_ANSWER_MISS, '0);
    send_home_snoop(LC_HOME_SNP_PROBE, {LocalPage, 6'd5}, 7'd6, LC_ANSWER_MISS, '0);

    repeat (400) @(posedge clk);

    // A home snoop of a line the cluster holds in M
    send_home_snoop(LC_HOME_SNP_INV, {LocalPage, 6'd3}, 7'd7, LC_ANSWER_DIRTY, dirty_line(
                    {LocalPage, 6'd3}));

    // Snoops from the peer: one right behind the grant it must follow, one
    // that meets the cluster's write-back of the line, one of a dirty line
    // and a probe
    request(LC_COH_RD_UNIQUE, 8'h41, line_addr(RemotePage, 8), LC_RESP_OKAY, LC_MESI_E, 1, pattern(
            {RemotePage, 6'd8}, 2));
    cluster_state[{RemotePage, 6'd2}] = LC_MESI_M;
    cluster_state[{RemotePage, 6'd3}] = LC_MESI_M;
    remote_wb_expected = dirty_line({RemotePage, 6'd2});
    request(LC_COH_WRITE_BACK, 8'h42, line_addr(RemotePage, 2), LC_RESP_OKAY, LC_MESI_I, 0, '0, 4,
            remote_wb_expected);
    wait (expected[8'h42].accept_cycle >= 0);
    link_htn[{RemotePage, 6'd2}] = 7'd21;
    link_htn[{RemotePage, 6'd3}] = 7'd22;
    rx_q.push_back(link_snoop(LC_OP_SNP_SHARED, {RemotePage, 6'd2}, 7'd21, cycle));
    rx_q.push_back(link_snoop(LC_OP_SNP_INV, {RemotePage, 6'd3}, 7'd22, cycle));
    link_expected[7'd23] = '{valid: 1, answer: LC_ANSWER_MISS, probe: 1, data: '0};
    rx_q.push_back(link_snoop(LC_OP_PROBE, '0, 7'd23, cycle));

    repeat (600) @(posedge clk);

    // The snoop of line 8 reached the cluster only after the grant
    foreach (snoop_log[i])
    if (snoop_log[i].line == {RemotePage, 6'd8} && snoop_log[i].at <= delivered_cycle[8'h41])
      fail("snoop from the peer overtook the grant before it");

    // The write-back left before the answer to the snoop that met it
    begin
      int wb_at;
      int answer_at;
      wb_at = -1;
      answer_at = -1;
      foreach (tx_log[i]) begin
        if (tx_log[i].opcode == LC_OP_WRITE_BACK && tx_log[i].line == {RemotePage, 6'd2}) wb_at = i;
        if (tx_log[i].opcode == LC_OP_SNP_RSP && tx_log[i].htn == 7'd21) answer_at = i;
      end
      if (wb_at < 0 || answer_at < 0 || answer_at < wb_at)
        fail($sformatf("write-back at packet %0d, the answer that met it at %0d", wb_at, answer_at
             ));
    end
    for (int h = 0; h < 128; h++)
    if (link_expected[h].valid) fail($sformatf("no answer for htn %0d", h));

    // Snoop-shared of two lines the cluster holds in M. Both dirty answers
    // are kept, the peer writes the first and the second waits for the reset.
    cluster_state[{RemotePage, 6'd12}] = LC_MESI_M;
    cluster_state[{RemotePage, 6'd13}] = LC_MESI_M;
    link_htn[{RemotePage, 6'd12}] = 7'd24;
    link_htn[{RemotePage, 6'd13}] = 7'd25;
    orphans_wanted[{RemotePage, 6'd13}] = '{slot_kind: 1, data: dirty_line({RemotePage, 6'd13})};
    rx_q.push_back(link_snoop(LC_OP_SNP_SHARED, {RemotePage, 6'd12}, 7'd24, cycle));
    rx_q.push_back(link_snoop(LC_OP_SNP_SHARED, {RemotePage, 6'd13}, 7'd25, cycle));
    repeat (300) @(posedge clk);

    // Every tracker of domain 0 held. The peer holds back 24 reads and an
    // evict, and the last read waits because the last tracker is kept for
    // releases, which the evict then takes. A write-back queued without a
    // tracker must hold back the answer of a snoop of its own line only.
    for (int i = 0; i < 24; i++) begin
      held_lines[{RemotePage, 6'(32+i)}] = 1;
      request(LC_COH_RD_SHARED, 8'(8'h60 + i), line_addr(RemotePage, 32 + i), LC_RESP_OKAY,
              LC_MESI_S, 1, pattern({RemotePage, 6'(32 + i)}, 2));
    end
    wait (expected[8'h77].accept_cycle >= 0);
    repeat (40) @(posedge clk);
    held_lines[{RemotePage, 6'd56}] = 1;
    cluster_state[{RemotePage, 6'd56}] = LC_MESI_S;
    request(LC_COH_EVICT, 8'h80, line_addr(RemotePage, 56), LC_RESP_OKAY, LC_MESI_I, 0, '0);
    wait (expected[8'h80].accept_cycle >= 0);
    repeat (40) @(posedge clk);
    cluster_state[{RemotePage, 6'd57}] = LC_MESI_M;
    cluster_state[{RemotePage, 6'd58}] = LC_MESI_M;
    remote_wb_expected = dirty_line({RemotePage, 6'd57});
    request(LC_COH_WRITE_BACK, 8'h81, line_addr(RemotePage, 57), LC_RESP_OKAY, LC_MESI_I, 0, '0, 4,
            remote_wb_expected);
    wait (expected[8'h81].accept_cycle >= 0);
    link_htn[{RemotePage, 6'd57}] = 7'd28;
    link_htn[{RemotePage, 6'd58}] = 7'd29;
    rx_q.push_back(link_snoop(LC_OP_SNP_INV, {RemotePage, 6'd57}, 7'd28, cycle));
    rx_q.push_back(link_snoop(LC_OP_SNP_INV, {RemotePage, 6'd58}, 7'd29, cycle));
    repeat (300) @(posedge clk);
    begin
      int reads_out;
      int evict_at;
      int wb_at;
      int answer_own_at;
      int answer_other_at;
      reads_out = 0;
      evict_at = -1;
      wb_at = -1;
      answer_own_at = -1;
      answer_other_at = -1;
      foreach (tx_log[i]) begin
        if (tx_log[i].opcode == LC_OP_RD_SHARED && held_lines.exists(tx_log[i].line)) reads_out++;
        if (tx_log[i].opcode == LC_OP_EVICT && tx_log[i].line == {RemotePage, 6'd56}) evict_at = i;
        if (tx_log[i].opcode == LC_OP_WRITE_BACK && tx_log[i].line == {RemotePage, 6'd57}) wb_at = i;
        if (tx_log[i].htn == 7'd28 && tx_log[i].opcode inside {LC_OP_SNP_RSP, LC_OP_SNP_RSP_DAT})
          answer_own_at = i;
        if (tx_log[i].htn == 7'd29 && tx_log[i].opcode == LC_OP_SNP_RSP_DAT) answer_other_at = i;
      end
      if (reads_out != 23 || evict_at < 0 || wb_at >= 0 || answer_own_at >= 0 || answer_other_at < 0)
        fail($sformatf(
             "trackers held: %0d reads, evict %0d, write-back %0d, answers %0d (own line) %0d",
             reads_out, evict_at, wb_at, answer_own_at, answer_other_at));
    end
    foreach (held_q[i]) begin
      held_q[i].due = cycle + PeerLatency;
      rx_q.push_back(held_q[i]);
    end
    held_q.delete();
    held_lines.delete();
    repeat (600) @(posedge clk);
    begin
      int wb_at;
      int answer_own_at;
      wb_at = -1;
      answer_own_at = -1;
      foreach (tx_log[i]) begin
        if (tx_log[i].opcode == LC_OP_WRITE_BACK && tx_log[i].line == {RemotePage, 6'd57}) wb_at = i;
        if (tx_log[i].htn == 7'd28 && tx_log[i].opcode == LC_OP_SNP_RSP) answer_own_at = i;
      end
      if (wb_at < 0 || answer_own_at < wb_at)
        fail($sformatf("write-back at packet %0d, the answer for its line at %0d", wb_at,
                       answer_own_at));
    end

    // The peer die resets with a write-back and a read outstanding: the read
    // ends with SLVERR and the write-back is sent again
    cluster_state[{RemotePage, 6'd10}] = LC_MESI_M;
    remote_wb_expected = dirty_line({RemotePage, 6'd10});
    request(LC_COH_WRITE_BACK, 8'h51, line_addr(RemotePage, 10), LC_RESP_OKAY, LC_MESI_I, 0, '0, 4,
            remote_wb_expected);
    request(LC_COH_RD_SHARED, 8'h52, line_addr(RemotePage, 11), LC_RESP_SLVERR, LC_MESI_I, 0, '0);
    wait (lost_lines == 2);
    repeat (10) @(posedge clk);

    // Two snoops reach the port just before the reset and are answered after
    // it. The dirty answer leaves as an orphaned write-back, the clean one
    // is dropped.
    cluster_state[{RemotePage, 6'd14}] = LC_MESI_M;
    cluster_state[{RemotePage, 6'd15}] = LC_MESI_E;
    link_htn[{RemotePage, 6'd14}] = 7'd26;
    link_htn[{RemotePage, 6'd15}] = 7'd27;
    stale_lines[{RemotePage, 6'd14}] = 1;
    stale_lines[{RemotePage, 6'd15}] = 1;
    rx_q.push_back(link_snoop(LC_OP_SNP_INV, {RemotePage, 6'd14}, 7'd26, cycle));
    rx_q.push_back(link_snoop(LC_OP_SNP_SHARED, {RemotePage, 6'd15}, 7'd27, cycle));
    wait (rx_q.size() == 0);
    repeat (2) @(posedge clk);
    @(negedge clk);
    session_reset = 1'b1;
    peer_fresh = 1'b1;
    peer_reset_at = cycle;
    @(negedge clk);
    session_reset = 1'b0;
    peer_fresh = 1'b0;

    // Software declares recovery done at once, so RECOVERED must wait for the
    // orphaned write-backs and the write-back sent again
    repeat (5) @(posedge clk);
    @(negedge clk);
    coh_recovery = 4'b0001;
    @(negedge clk);
    coh_recovery = '0;
    repeat (300) @(posedge clk);
    for (int h = 0; h < 128; h++)
    if (link_expected[h].valid) fail($sformatf("no answer for htn %0d", h));
    if (orphans != 2 || orphans_wanted.size() != 0)
      fail($sformatf("%0d orphaned write-backs, %0d wanted lines left", orphans, orphans_wanted.size()));
    if (recovered != 1) fail($sformatf("%0d RECOVERED packets, expected 1", recovered));
    else if (recovered_at <= orphan_last || recovered_at <= done_rx_last ||
             done_rx_last <= peer_reset_at)
      fail($sformatf("RECOVERED in cycle %0d, last orphan %0d, last done packet %0d",
                     recovered_at, orphan_last, done_rx_last));
    if (lost_lines != 3) fail($sformatf("%0d packets for lines 10 and 11, expected 3", lost_lines));
    for (int t = 0; t < 256; t++)
    if (expected[t].valid) fail($sformatf("no response for tag %02h", t));
    if (delivered_wanted.size() != 0) fail("local responses without a delivered pulse");
    if (snoop_wanted.size() != 0) fail("home snoops without an answer");
    if (cluster_snoops != 11)
      fail($sformatf("%0d snoops reached the cluster, expected 11", cluster_snoops));
    if (local_wbs != 1) fail($sformatf("%0d local write-backs handed over, expected 1", local_wbs));
    $display(
        "responses %0d, packets %0d, delivered pulses %0d, snoop answers %0d, link answers %0d",
        responses, packets, delivered_seen, snoop_answers, link_answers);
    if (errors == 0 && responses == 43 && packets == 47 && delivered_seen == 3 &&
        snoop_answers == 3 && link_answers == 8)
      $display("TEST PASSED coh_smoke");
    else $display("TEST FAILED coh_smoke, %0d errors", errors);
    $finish;
  end

endmodule
