// Directed test of the coherent home on its own: lc_home with a label model,
// a memory, a snoop-answering port and a scripted peer

module tb_home_coh;
  import lc_pkg::*;

  localparam lc_cfg_t Cfg = LcDefaultCfg;
  localparam int unsigned SnoopDelay = Cfg.snoop_bound + SnoopAnswerSlack;
  localparam int unsigned MemLatency = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Calendar
  lc_time_t now;
  int unsigned frame_cycle;
  longint unsigned cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_cycle <= 0;
      cycle <= 0;
    end else begin
      frame_cycle <= (frame_cycle == FrameCycles - 1) ? 0 : frame_cycle + 1;
      cycle <= cycle + 1;
    end
  end

  always_comb begin
    now = '0;
    now.run = rst_n;
    now.frame_cycle = FrameCycleWidth'(frame_cycle);
    now.slot = SlotIndexWidth'(frame_cycle / 5);
    now.beat = BeatIndexWidth'(frame_cycle % 5);
    now.turn = TurnIndexWidth'(frame_cycle / 4);
    now.turn_cycle = TurnCycleWidth'(frame_cycle % 4);
  end

  lc_tables_t tables;
  logic session_reset = 1'b0;
  logic peer_fresh = 1'b0;
  // Coherent lines below 0x20000 and plain lines above, every domain, all
  // homed here, and partition d of domain d, so the home's own table check
  // passes every request the script sends
  initial begin
    tables = lc_default_tables();
    tables.region[0] = '{
        valid: 1'b1,
        cls: LC_CLASS_COHERENT,
        domain_mask: '1,
        home_die: 1'b0,
        base_page: 16'h0000,
        limit_page: 16'h07FF
    };
    tables.region[1] = '{
        valid: 1'b1,
        cls: LC_CLASS_NONCOH,
        domain_mask: '1,
        home_die: 1'b0,
        base_page: 16'h0800,
        limit_page: 16'hFFFF
    };
    for (int p = 0; p < MaxDomains; p++) begin
      tables.partition[p] = '{valid: 1'b1, domain: domain_t'(p), label_index: '0};
    end
  end

  // Set once the tables are in place, as software would
  logic home_enable = 1'b0;

  // Home
  logic req_valid;
  lc_home_req_t req;
  logic [MaxDomains-1:0] req_ready;
  logic rsp_valid;
  lc_home_rsp_t rsp;
  logic rx_valid;
  lc_rx_pkt_t rx_pkt;
  logic tx_valid;
  lc_tx_pkt_t tx_pkt;
  logic label_req_valid;
  lc_label_req_t label_req;
  logic label_ahead_valid;
  lc_label_req_t label_ahead;
  logic label_rsp_valid;
  lc_label_rsp_t label_rsp;
  logic home_snp_valid;
  lc_home_snp_t home_snp;
  logic home_snp_rsp_valid;
  lc_home_snp_rsp_t home_snp_rsp;
  logic local_wb_valid;
  lc_local_wb_t local_wb;
  logic local_wb_free_valid;
  domain_t local_wb_free_domain;
  logic [1:0] local_wb_free_slot;
  logic delivered_valid;
  logic table_fault_valid;
  domain_t delivered_domain;
  tracker_t delivered_tracker;

  logic awvalid, wvalid, wlast, bvalid, arvalid, rvalid, rlast;
  logic [7:0] awid, bid, arid, rid, awlen, arlen;
  logic [47:0] awaddr, araddr;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [127:0] wdata, rdata;
  logic [15:0] wstrb;
  logic rready, bready;

  logic rply_store_valid;
  domain_t rply_store_domain;
  seq_t rply_store_seq;
  logic [BeatIndexWidth-1:0] rply_store_beat;
  logic [DataWidth-1:0] rply_store_data;
  seq_t [MaxDomains-1:0] rply_oldest_seq;
  seq_t [MaxDomains-1:0] rply_next_seq;

  lc_home #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .die_id_i               (1'b0),
      .time_i                 (now),
      .tables_i               (tables),
      .session_reset_i        (session_reset),
      .peer_fresh_i           (peer_fresh),
      .init_done_i            (cycle > 20),
      .home_enable_i          (home_enable),
      .req_valid_i            (req_valid),
      .req_i                  (req),
      .req_ready_o            (req_ready),
      .rsp_valid_o            (rsp_valid),
      .rsp_o                  (rsp),
      .rsp_ready_i            ('1),
      .rx_valid_i             (rx_valid),
      .rx_pkt_i               (rx_pkt),
      .tx_valid_o             (tx_valid),
      .tx_pkt_o               (tx_pkt),
      .tx_ready_i             ('1),
      .home_snp_valid_o       (home_snp_valid),
      .home_snp_o             (home_snp),
      .home_snp_rsp_valid_i   (home_snp_rsp_valid),
      .home_snp_rsp_i         (home_snp_rsp),
      .local_wb_valid_i       (local_wb_valid),
      .local_wb_i             (local_wb),
      .local_wb_free_valid_o  (local_wb_free_valid),
      .local_wb_free_domain_o (local_wb_free_domain),
      .local_wb_free_slot_o   (local_wb_free_slot),
      .coh_delivered_valid_i  (delivered_valid),
      .coh_delivered_domain_i (delivered_domain),
      .coh_delivered_tracker_i(delivered_tracker),
      .recall_hold_valid_i    (1'b0),
      .recall_hold_base_i     ('0),
      .recall_hold_limit_i    ('0),
      .recall_offer_i         (1'b0),
      .recall_line_i          ('0),
      .recall_started_o       (),
      .recall_open_o          (),
      .region_walk_i          ('0),
      .region_find_o          (),
      .rply_store_valid_i     (rply_store_valid),
      .rply_store_domain_i    (rply_store_domain),
      .rply_store_seq_i       (rply_store_seq),
      .rply_store_beat_i      (rply_store_beat),
      .rply_store_data_i      (rply_store_data),
      .rply_oldest_seq_i      (rply_oldest_seq),
      .rply_next_seq_i        (rply_next_seq),
      .label_req_valid_o      (label_req_valid),
      .label_req_o            (label_req),
      .label_ahead_valid_o    (label_ahead_valid),
      .label_ahead_o          (label_ahead),
      .label_rsp_valid_i      (label_rsp_valid),
      .label_rsp_i            (label_rsp),
      .m_axi_awvalid_o        (awvalid),
      .m_axi_awready_i        (1'b1),
      .m_axi_awid_o           (awid),
      .m_axi_awaddr_o         (awaddr),
      .m_axi_awlen_o          (awlen),
      .m_axi_awsize_o         (awsize),
      .m_axi_awburst_o        (awburst),
      .m_axi_awprot_o         (awprot),
      .m_axi_wvalid_o         (wvalid),
      .m_axi_wready_i         (1'b1),
      .m_axi_wdata_o          (wdata),
      .m_axi_wstrb_o          (wstrb),
      .m_axi_wlast_o          (wlast),
      .m_axi_bvalid_i         (bvalid),
      .m_axi_bready_o         (bready),
      .m_axi_bid_i            (bid),
      .m_axi_bresp_i          (bresp),
      .m_axi_arvalid_o        (arvalid),
      .m_axi_arready_i        (1'b1),
      .m_axi_arid_o           (arid),
      .m_axi_araddr_o         (araddr),
      .m_axi_arlen_o          (arlen),
      .m_axi_arsize_o         (arsize),
      .m_axi_arburst_o        (arburst),
      .m_axi_arprot_o         (arprot),
      .m_axi_rvalid_i         (rvalid),
      .m_axi_rready_o         (rready),
      .m_axi_rid_i            (rid),
      .m_axi_rdata_i          (rdata),
      .m_axi_rresp_i          (rresp),
      .m_axi_rlast_i          (rlast),
      .fault_valid_o          (table_fault_valid),
      .fault_o                ()
  );

  // The tables agree with every request, so the home refuses none
  always @(negedge clk) begin
    if (rst_n && table_fault_valid) fail("the home's table check refused a request");
  end

  // Memory content is a function of the line, so every read is predictable
  function automatic line_data_t memory_line(input line_offset_t line);
    line_data_t data;
    for (int w = 0; w < 16; w++) data[w*32+:32] = {10'(w), line};
    return data;
  endfunction

  // Memory: reads only, each AR answered after a fixed latency
  typedef struct {
    longint unsigned due;
    logic [7:0] id;
    line_offset_t line;
  } mem_read_t;
  mem_read_t reads[$];
  int beat;

  // Writes are taken at their last W beat and answered a few cycles later
  line_data_t memory[line_offset_t];
  line_offset_t write_line;
  int write_beat;
  line_data_t write_data;
  typedef struct {
    longint unsigned due;
    logic [7:0] id;
  } mem_b_t;
  mem_b_t bs[$];
  line_offset_t written[$];
  line_data_t written_data[line_offset_t][$];

  function automatic line_data_t memory_read(input line_offset_t line);
    return memory.exists(line) ? memory[line] : memory_line(line);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      write_beat <= 0;
    end else begin
      bvalid <= 1'b0;
      if (awvalid) begin
        write_line <= awaddr[27:6];
        write_data = memory_read(awaddr[27:6]);
        bs.push_back('{cycle + 64'(12), awid});
      end
      if (wvalid) begin
        for (int b = 0; b < 16; b++) begin
          if (wstrb[b]) write_data[write_beat*128+b*8+:8] = wdata[b*8+:8];
        end
        write_beat <= (write_beat + 1) % 4;
        if (wlast) begin
          memory[awvalid?awaddr[27:6] : write_line] = write_data;
          written.push_back(awvalid ? awaddr[27:6] : write_line);
          written_data[awvalid?awaddr[27:6] : write_line].push_back(write_data);
        end
      end
      if (bs.size() != 0 && bs[0].due <= cycle) begin
        bvalid <= 1'b1;
        bid <= bs[0].id;
        bresp <= LC_RESP_OKAY;
        void'(bs.pop_front());
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
      beat   <= 0;
    end else begin
      if (arvalid) reads.push_back('{cycle + 64'(MemLatency), arid, araddr[27:6]});
      rvalid <= 1'b0;
      if (reads.size() != 0 && reads[0].due <= cycle) begin
        line_data_t data;
        data = memory_read(reads[0].line);
        rvalid <= 1'b1;
        rid    <= reads[0].id;
        rdata  <= data[beat*128+:128];
        rresp  <= LC_RESP_OKAY;
        rlast  <= (beat == 3);
        if (beat == 3) begin
          beat <= 0;
          void'(reads.pop_front());
        end else begin
          beat <= beat + 1;
        end
      end
    end
  end

  // Label model: lines listed in deny_lines are denied, writes allowed
  // unless listed in read_only_lines. A read that asks for ownership needs
  // both rules.
  bit deny_lines[line_offset_t];
  bit read_only_lines[line_offset_t];
  logic [LabelLatency-1:0] check_valid_q;
  logic [LabelLatency-1:0] check_ownership_q;
  line_offset_t check_line_q[LabelLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= '0;
      check_ownership_q <= '0;
    end else begin
      check_valid_q   <= {check_valid_q[LabelLatency-2:0], label_req_valid};
      check_ownership_q <= {check_ownership_q[LabelLatency-2:0],
                            label_req_valid && label_req.ownership};
      check_line_q[0] <= label_req.line;
      for (int i = 1; i < LabelLatency; i++) check_line_q[i] <= check_line_q[i-1];
    end
  end

  assign label_rsp_valid = check_valid_q[LabelLatency-1];
  always_comb begin
    label_rsp = '0;
    label_rsp.write_allow = !deny_lines.exists(check_line_q[LabelLatency-1]) &&
        !read_only_lines.exists(check_line_q[LabelLatency-1]);
    label_rsp.allow = !deny_lines.exists(check_line_q[LabelLatency-1]) &&
        (!check_ownership_q[LabelLatency-1] || label_rsp.write_allow);
  end

  // Port model: every local snoop is answered after the fixed delay with the
  // answer the script set for its line (clean unless told)
  lc_answer_e local_answer_of [line_offset_t];
  line_data_t local_dirty_data[line_offset_t];
  typedef struct {
    longint unsigned due;
    lc_home_snp_t snoop;
  } snoop_t;
  snoop_t local_snoops[$];
  lc_home_snp_t seen_local[$];

  always_ff @(posedge clk) begin
    if (rst_n && home_snp_valid) begin
      local_snoops.push_back('{cycle + 64'(SnoopDelay), home_snp});
      seen_local.push_back(home_snp);
    end
    if (local_snoops.size() != 0 && local_snoops[0].due == cycle) void'(local_snoops.pop_front());
  end

  always_comb begin
    home_snp_rsp_valid = 1'b0;
    home_snp_rsp = '0;
    if (local_snoops.size() != 0 && local_snoops[0].due == cycle) begin
      home_snp_rsp_valid = 1'b1;
      home_snp_rsp.domain = local_snoops[0].snoop.domain;
      home_snp_rsp.htn = local_snoops[0].snoop.htn;
      home_snp_rsp.answer = (local_snoops[0].snoop.op == LC_HOME_SNP_PROBE) ? LC_ANSWER_MISS :
          (local_answer_of.exists(local_snoops[0].snoop.line) ?
          local_answer_of[local_snoops[0].snoop.line] : LC_ANSWER_CLEAN);
      if (local_dirty_data.exists(local_snoops[0].snoop.line)) begin
        home_snp_rsp.data = local_dirty_data[local_snoops[0].snoop.line];
      end
    end
  end


  // Responses and delivery, one cycle after the response is taken
  lc_home_rsp_t local_rsps[$];
  lc_tx_pkt_t tx_pkts[$];
  logic [3:0] freed[$];

  always_ff @(posedge clk) begin
    if (rst_n && local_wb_free_valid) freed.push_back({local_wb_free_domain, local_wb_free_slot});
  end

  // Deliveries follow the response by a cycle unless the script holds them
  bit hold_delivery = 1'b0;
  logic [8:0] deliveries[$];

  // Cycles of the last dirty answer from the peer and of each ANSWER_TAKEN
  // handed over
  longint unsigned dirty_answer_cycle;
  longint unsigned taken_handover[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_valid <= 1'b0;
    end else begin
      if (rsp_valid && rsp.coh) deliveries.push_back({rsp.domain, rsp.tracker});
      delivered_valid <= 1'b0;
      if (!hold_delivery && deliveries.size() != 0) begin
        delivered_valid <= 1'b1;
        {delivered_domain, delivered_tracker} <= deliveries.pop_front();
      end
      if (rsp_valid) local_rsps.push_back(rsp);
      if (tx_valid) tx_pkts.push_back(tx_pkt);
      if (tx_valid && tx_pkt.pkt.opcode == LC_OP_ANSWER_TAKEN) taken_handover.push_back(cycle);
      if (rx_valid && rx_pkt.pkt.opcode == LC_OP_SNP_RSP_DAT) dirty_answer_cycle <= cycle;
    end
  end

  // Transmit side
  //
  // Each packet handed over waits in its domain's queue and leaves in the
  // domain's next slot of the default schedule, packed as lc_sched packs it:
  // up to five header packets in a header slot, or a data packet with the
  // next header packet riding in its beat 0. Every beat of a fresh slot goes
  // to the home as lc_sched stores it, and the link acknowledges each slot
  // ack_delay cycles after its last beat unless the script holds the domain.
  localparam int unsigned Beats = Cfg.beats_per_slot;
  localparam int unsigned ReplayWindow = Cfg.replay_depth;

  int unsigned ack_delay = 64;
  bit [MaxDomains-1:0] ack_hold = '0;
  bit [MaxDomains-1:0] slot_hold = '0;

  typedef struct {
    domain_t domain;
    lc_pkt_t pkt;
    seq_t seq;
    bit rider;
    bit acked;
    bit dropped;
    longint unsigned acked_cycle;
  } confirmation_t;
  confirmation_t confirmations[$];

  // Every new slot, with the cycle in which its beat 0 goes to the home
  typedef struct {
    domain_t domain;
    seq_t seq;
    longint unsigned stored;
    bit acked;
    bit dropped;
    longint unsigned acked_cycle;
  } slot_record_t;
  slot_record_t slot_records[$];

  lc_tx_pkt_t unsent[MaxDomains][$];
  longint unsigned ack_due[MaxDomains][$];
  logic [DataWidth-1:0] slot_data[Beats];
  int unsigned slot_beat;

  function automatic void note_confirmation(input domain_t domain, input lc_pkt_t pkt,
                                            input seq_t seq, input bit rider);
    if (pkt.opcode inside {LC_OP_COH_DONE, LC_OP_ANSWER_WRITTEN, LC_OP_ANSWER_TAKEN}) begin
      confirmations.push_back('{domain, pkt, seq, rider, 1'b0, 1'b0, 0});
    end
  endfunction

  function automatic void build_slot(input domain_t domain, input seq_t seq);
    lc_slot_ctrl_t ctrl;
    lc_tx_pkt_t first;
    ctrl = '0;
    ctrl.seq = seq;
    first = unsent[domain].pop_front();
    foreach (slot_data[b]) slot_data[b] = '0;
    if (first.has_data) begin
      short_pkt_t rider = '0;
      ctrl.kind = LC_SLOT_DATA;
      if (unsent[domain].size() != 0 && !unsent[domain][0].has_data &&
          lc_pkt_short(unsent[domain][0].pkt)) begin
        lc_tx_pkt_t following = unsent[domain].pop_front();
        rider = lc_pkt_to_short(following.pkt);
        note_confirmation(domain, following.pkt, seq, 1'b1);
      end
      slot_data[0] = {ctrl, lc_pkt_to_short(first.pkt), rider};
      for (int b = 1; b < Beats; b++) slot_data[b] = first.data[(b-1)*DataWidth+:DataWidth];
    end else begin
      ctrl.kind = LC_SLOT_HEADER;
      slot_data[0] = {ctrl, first.pkt};
      note_confirmation(domain, first.pkt, seq, 1'b0);
      for (int b = 1; b < Beats; b++) begin
        if (unsent[domain].size() != 0 && !unsent[domain][0].has_data) begin
          lc_tx_pkt_t following = unsent[domain].pop_front();
          slot_data[b] = {SlotCtrlWidth'(0), following.pkt};
          note_confirmation(domain, following.pkt, seq, 1'b0);
        end
      end
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rply_store_valid <= 1'b0;
      rply_oldest_seq <= '0;
      rply_next_seq <= '0;
      slot_beat = Beats;
    end else if (session_reset) begin
      // A new session empties the transmit queues and the replay windows
      rply_store_valid <= 1'b0;
      rply_oldest_seq <= '0;
      rply_next_seq <= '0;
      slot_beat = Beats;
      for (int d = 0; d < MaxDomains; d++) begin
        unsent[d].delete();
        ack_due[d].delete();
      end
      foreach (confirmations[i]) begin
        if (!confirmations[i].acked) confirmations[i].dropped = 1'b1;
      end
      foreach (slot_records[i]) begin
        if (!slot_records[i].acked) slot_records[i].dropped = 1'b1;
      end
    end else begin
      if (tx_valid) unsent[tx_pkt.domain].push_back(tx_pkt);

      // Cumulative acknowledgements
      for (int d = 0; d < MaxDomains; d++) begin
        seq_t oldest;
        oldest = rply_oldest_seq[d];
        while (!ack_hold[d] && ack_due[d].size() != 0 && ack_due[d][0] <= cycle) begin
          void'(ack_due[d].pop_front());
          foreach (confirmations[i]) begin
            if (confirmations[i].domain == domain_t'(d) && confirmations[i].seq == oldest &&
                !confirmations[i].acked && !confirmations[i].dropped) begin
              confirmations[i].acked = 1'b1;
              confirmations[i].acked_cycle = cycle;
            end
          end
          foreach (slot_records[i]) begin
            if (slot_records[i].domain == domain_t'(d) && slot_records[i].seq == oldest &&
                !slot_records[i].acked && !slot_records[i].dropped) begin
              slot_records[i].acked = 1'b1;
              slot_records[i].acked_cycle = cycle;
            end
          end
          oldest = oldest + 1'b1;
        end
        rply_oldest_seq[d] <= oldest;
      end

      // New slot at the first beat of each slot position
      if (now.beat == '0) begin
        domain_t owner;
        owner = tables.slot_owner[now.slot];
        slot_beat = Beats;
        if (!slot_hold[owner] && unsent[owner].size() != 0 &&
            seq_t'(rply_next_seq[owner] - rply_oldest_seq[owner]) < seq_t'(ReplayWindow)) begin
          build_slot(owner, rply_next_seq[owner]);
          slot_records.push_back('{owner, rply_next_seq[owner], cycle + 1, 1'b0, 1'b0, 0});
          rply_store_domain <= owner;
          rply_store_seq <= rply_next_seq[owner];
          rply_next_seq[owner] <= rply_next_seq[owner] + 1'b1;
          ack_due[owner].push_back(cycle + 64'(Beats) - 1 + 64'(ack_delay));
          slot_beat = 0;
        end
      end
      rply_store_valid <= slot_beat < Beats;
      if (slot_beat < Beats) begin
        rply_store_beat <= BeatIndexWidth'(slot_beat);
        rply_store_data <= slot_data[slot_beat];
        slot_beat++;
      end
    end
  end

  // Cancels of the snoop filter, seen from outside to check the retry path ran
  int cancels = 0;
  always_ff @(posedge clk) begin
    if (rst_n && dut.u_coh.sf_cancel_valid) cancels <= cancels + 1;
  end

  // Peer reads of domain 0 offered in a read cycle and not started by lc_sf
  int refused_remote = 0;
  int refused_retries = 0;
  always_ff @(posedge clk) begin
    if (rst_n && dut.read_ready && !dut.read_start && dut.read_prep_remote_q &&
        dut.read_prep_domain_q == 2'd0) begin
      if (dut.read_prep_retry_q) refused_retries <= refused_retries + 1;
      else refused_remote <= refused_remote + 1;
    end
  end

  // Stimulus
  int errors = 0;

  task automatic fail(input string what);
    $display("TEST FAILED home_coh: %s (cycle %0d)", what, cycle);
    errors++;
  endtask

  task automatic send_local(input domain_t domain, input tracker_t tracker, input lc_coh_op_e op,
                            input line_offset_t line);
    @(negedge clk);
    while (!(now.turn_cycle == domain && req_ready[domain])) @(negedge clk);
    req_valid = 1'b1;
    req = '0;
    req.domain = domain;
    req.tracker = tracker;
    req.pid = part_id_t'(domain);
    req.coh = 1'b1;
    req.coh_op = op;
    req.line = line;
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  task automatic send_peer(input domain_t domain, input lc_opcode_e opcode, input tracker_t tracker,
                           input lc_pkt_t body_pkt, input line_data_t data = '0);
    @(negedge clk);
    rx_valid = 1'b1;
    rx_pkt = '0;
    rx_pkt.domain = domain;
    rx_pkt.pkt = body_pkt;
    rx_pkt.pkt.opcode = opcode;
    rx_pkt.pkt.tracker = tracker;
    rx_pkt.data = data;
    @(negedge clk);
    rx_valid = 1'b0;
  endtask

  task automatic peer_request(input domain_t domain, input lc_opcode_e opcode,
                              input tracker_t tracker, input line_offset_t line);
    lc_req_body_t body;
    lc_pkt_t pkt;
    body = '0;
    body.line = line;
    body.pid = part_id_t'(domain);
    pkt = '0;
    pkt.body = body;
    send_peer(domain, opcode, tracker, pkt);
  endtask

  task automatic peer_answer(input domain_t domain, input tracker_t htn, input lc_opcode_e opcode,
                             input lc_answer_e answer, input line_data_t data = '0);
    lc_answer_body_t body;
    lc_pkt_t pkt;
    body = '0;
    body.answer = answer;
    pkt = '0;
    pkt.body = body;
    send_peer(domain, opcode, htn, pkt, data);
  endtask

  task automatic peer_write_back(input domain_t domain, input lc_opcode_e opcode,
                                 input tracker_t tracker, input line_offset_t line,
                                 input line_data_t data);
    lc_req_body_t body;
    lc_pkt_t pkt;
    body = '0;
    body.line = line;
    pkt = '0;
    pkt.body = body;
    send_peer(domain, opcode, tracker, pkt, data);
  endtask

  task automatic local_write_back(input domain_t domain, input logic [1:0] slot,
                                  input line_offset_t line, input line_data_t data);
    @(negedge clk);
    while (now.turn_cycle != domain) @(negedge clk);
    local_wb_valid = 1'b1;
    local_wb = '0;
    local_wb.domain = domain;
    local_wb.slot = slot;
    local_wb.line = line;
    local_wb.data = data;
    @(negedge clk);
    local_wb_valid = 1'b0;
  endtask

  task automatic expect_written(input string step, input line_offset_t line,
                                input line_data_t data);
    int unsigned limit = 2000;
    while (written.size() == 0 && limit != 0) begin
      @(negedge clk);
      limit--;
    end
    if (written.size() == 0) begin
      fail($sformatf("%s: no memory write", step));
    end else begin
      line_offset_t got;
      got = written.pop_front();
      if (got != line || memory[line] != data) begin
        fail($sformatf("%s: memory write of line %h, data ok %0b", step, got, memory[got] == data));
      end
    end
  endtask

  // Plain full-line writes, local through the request port and remote from the peer
  function automatic lc_home_req_t local_write(input domain_t domain, input tracker_t tracker,
                                               input line_offset_t line, input line_data_t data);
    lc_home_req_t write;
    write = '0;
    write.domain = domain;
    write.tracker = tracker;
    write.pid = part_id_t'(domain);
    write.write = 1'b1;
    write.line = line;
    write.mask = '1;
    write.data = data;
    return write;
  endfunction

  function automatic lc_rx_pkt_t peer_write(input domain_t domain, input tracker_t tracker,
                                            input line_offset_t line, input line_data_t data);
    lc_req_body_t body;
    lc_rx_pkt_t   write;
    body = '0;
    body.line = line;
    body.pid = part_id_t'(domain);
    write = '0;
    write.domain = domain;
    write.pkt.opcode = LC_OP_WR;
    write.pkt.tracker = tracker;
    write.pkt.body = body;
    write.data = data;
    return write;
  endfunction

  // A local write is taken in a rotation cycle of its domain, and a peer write
  // in any cycle, so both can arrive together
  task automatic send_writes(input logic send_local, input lc_home_req_t local_req,
                             input logic send_remote, input lc_rx_pkt_t remote_pkt);
    @(negedge clk);
    while (!(now.turn_cycle == local_req.domain && req_ready[local_req.domain])) @(negedge clk);
    req_valid = send_local;
    req = local_req;
    rx_valid = send_remote;
    rx_pkt = remote_pkt;
    @(negedge clk);
    req_valid = 1'b0;
    rx_valid  = 1'b0;
  endtask

  task automatic expect_done(input string step, input domain_t domain, input lc_returned_t first,
                             input lc_returned_t second);
    lc_tx_pkt_t got;
    lc_grant_body_t body;
    wait_tx(got);
    body = lc_grant_body_t'(got.pkt.body);
    if (got.domain != domain || got.pkt.opcode != LC_OP_COH_DONE || got.has_data ||
        body.returned[0] != first || body.returned[1] != second) begin
      fail($sformatf(
           "%s: done packet opcode %0d returned %h %h",
           step,
           got.pkt.opcode,
           body.returned[0],
           body.returned[1]
           ));
    end
  endtask

  task automatic expect_answer_written(input string step, input domain_t domain,
                                       input tracker_t htn);
    lc_tx_pkt_t got;
    wait_tx(got);
    if (got.domain != domain || got.pkt.opcode != LC_OP_ANSWER_WRITTEN || got.pkt.tracker != htn) begin
      fail($sformatf("%s: answer written opcode %0d htn %0d", step, got.pkt.opcode, got.pkt.tracker
           ));
    end
  endtask

  task automatic expect_answer_taken(input string step, input domain_t domain,
                                     input tracker_t htn);
    lc_tx_pkt_t got;
    wait_tx(got);
    if (got.domain != domain || got.pkt.opcode != LC_OP_ANSWER_TAKEN || got.pkt.tracker != htn ||
        got.pkt.body != '0 || got.has_data) begin
      fail($sformatf("%s: answer taken opcode %0d htn %0d", step, got.pkt.opcode, got.pkt.tracker));
    end
  endtask

  // The peer takes a line unique from memory, and the local cluster is snooped
  task automatic peer_takes_unique(input string step, input tracker_t tracker,
                                   input line_offset_t line);
    peer_request(2'd0, LC_OP_RD_UNIQUE, tracker, line);
    expect_grant(step, 2'd0, tracker, LC_RESP_OKAY, LC_GRANT_E, 1'b1, memory_line(line));
    expect_local_snoop(step, LC_HOME_SNP_INV, line);
    expect_quiet(step);
  endtask

  // The peer owns a line and writes it back while its acknowledgements are
  // held. A local read-unique of the line then waits behind the COH_DONE.
  task automatic held_write_back(input string step, input tracker_t tracker,
                                 input line_offset_t line, input line_data_t data,
                                 input tracker_t reader, input int unsigned cycles,
                                 output int found);
    peer_takes_unique({"owner before ", step}, tracker, line);
    ack_hold[0] = 1'b1;
    peer_write_back(2'd0, LC_OP_WRITE_BACK, tracker, line, data);
    expect_written(step, line, data);
    expect_done(step, 2'd0, '{valid: 1'b1, tracker: tracker}, '0);
    wait_confirmation(step, 2'd0, LC_OP_COH_DONE, tracker, found);
    send_local(2'd0, reader, LC_COH_RD_UNIQUE, line);
    expect_closed({"read behind ", step}, line, cycles);
  endtask

  // The slot of a confirmation that waits for its acknowledgement, as the
  // transmit model stored it. A COH_DONE is named by its first returned number.
  task automatic wait_confirmation(input string step, input domain_t domain,
                                   input lc_opcode_e opcode, input tracker_t tracker,
                                   output int found);
    int unsigned limit = 2000;
    found = -1;
    while (found < 0 && limit != 0) begin
      foreach (confirmations[i]) begin
        lc_grant_body_t body;
        body = lc_grant_body_t'(confirmations[i].pkt.body);
        if (!confirmations[i].acked && !confirmations[i].dropped &&
            confirmations[i].domain == domain && confirmations[i].pkt.opcode == opcode &&
            (opcode == LC_OP_COH_DONE ? body.returned[0].tracker : confirmations[i].pkt.tracker) ==
            tracker) begin
          found = i;
        end
      end
      if (found < 0) begin
        @(negedge clk);
        limit--;
      end
    end
    if (found < 0) fail($sformatf("%s: confirmation %0d of %0d never stored in a slot", step,
                                  opcode, tracker));
  endtask

  // A line that must stay closed: nothing is read or written there, and the
  // home answers nothing and sends nothing meanwhile
  task automatic expect_closed(input string step, input line_offset_t line,
                               input int unsigned cycles);
    bit read = 1'b0;
    bit wrote = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      read |= arvalid && araddr[27:6] == line;
      wrote |= awvalid && awaddr[27:6] == line;
    end
    if (read) fail($sformatf("%s: line read while closed", step));
    if (wrote) fail($sformatf("%s: line written while closed", step));
    if (seen_local.size() != 0) fail($sformatf("%s: local snoop while closed", step));
    if (tx_pkts.size() != 0) fail($sformatf("%s: packet to the peer while closed", step));
    if (local_rsps.size() != 0) fail($sformatf("%s: local response while closed", step));
    if (written.size() != 0) fail($sformatf("%s: memory write while closed", step));
    if (freed.size() != 0) fail($sformatf("%s: local write line freed while closed", step));
  endtask

  task automatic wait_write_start(input string step, input line_offset_t line,
                                  output longint unsigned started);
    int unsigned limit = 2000;
    while (!(awvalid && awaddr[27:6] == line) && limit != 0) begin
      @(negedge clk);
      limit--;
    end
    if (!(awvalid && awaddr[27:6] == line)) fail($sformatf("%s: no write of line %h", step, line));
    started = cycle;
  endtask

  // The line may open only after the link has acknowledged the slot of its
  // confirmation
  task automatic expect_opened_after(input string step, input int found,
                                     input longint unsigned opened);
    if (found < 0) return;
    if (!confirmations[found].acked) begin
      fail($sformatf("%s: line opened before its confirmation was acknowledged", step));
    end else if (confirmations[found].acked_cycle >= opened) begin
      fail($sformatf("%s: line opened in cycle %0d, acknowledged in %0d", step, opened,
                     confirmations[found].acked_cycle));
    end
  endtask

  // The first new slot of a domain whose beat 0 reaches the home after the
  // given cycle
  task automatic wait_slot_after(input string step, input domain_t domain,
                                 input longint unsigned after, output int found);
    int unsigned limit = 2000;
    found = -1;
    while (found < 0 && limit != 0) begin
      foreach (slot_records[i]) begin
        if (found < 0 && slot_records[i].domain == domain && slot_records[i].stored > after) begin
          found = i;
        end
      end
      if (found < 0) begin
        @(negedge clk);
        limit--;
      end
    end
    if (found < 0) fail($sformatf("%s: no new slot of domain %0d after cycle %0d", step, domain,
                                  after));
  endtask

  task automatic expect_opened_after_slot(input string step, input int found,
                                          input longint unsigned opened);
    if (found < 0) return;
    if (!slot_records[found].acked) begin
      fail($sformatf("%s: line opened before the slot after the answer was acknowledged", step));
    end else if (slot_records[found].acked_cycle >= opened) begin
      fail($sformatf("%s: line opened in cycle %0d, slot acknowledged in %0d", step, opened,
                     slot_records[found].acked_cycle));
    end
  endtask

  // Beat 0 cycle of the domain's last new slot before the given cycle
  function automatic longint unsigned last_slot_before(input domain_t domain,
                                                       input longint unsigned limit);
    longint unsigned last = 0;
    foreach (slot_records[i]) begin
      if (slot_records[i].domain == domain && slot_records[i].stored < limit) begin
        last = slot_records[i].stored;
      end
    end
    return last;
  endfunction

  task automatic wait_local_rsp(output lc_home_rsp_t got);
    int unsigned limit = 2000;
    while (local_rsps.size() == 0 && limit != 0) begin
      @(negedge clk);
      limit--;
    end
    if (local_rsps.size() == 0) begin
      fail("no local response");
      got = '0;
    end else begin
      got = local_rsps.pop_front();
    end
  endtask

  task automatic wait_tx(output lc_tx_pkt_t got);
    int unsigned limit = 2000;
    while (tx_pkts.size() == 0 && limit != 0) begin
      @(negedge clk);
      limit--;
    end
    if (tx_pkts.size() == 0) begin
      fail("no packet to the peer");
      got = '0;
    end else begin
      got = tx_pkts.pop_front();
    end
  endtask

  task automatic expect_local(input string step, input tracker_t tracker, input lc_resp_e resp,
                              input lc_mesi_e state, input line_data_t data);
    lc_home_rsp_t got;
    wait_local_rsp(got);
    if (!got.coh || got.write || got.tracker != tracker || got.resp != resp ||
        got.state != state || !got.has_data || got.data != data) begin
      fail($sformatf(
           "%s: local response tracker %0d resp %0d state %0d data ok %0b",
           step,
           got.tracker,
           got.resp,
           got.state,
           got.data == data
           ));
    end
  endtask

  task automatic expect_grant(input string step, input domain_t domain, input tracker_t tracker,
                              input lc_resp_e resp, input lc_grant_e grant, input logic has_data,
                              input line_data_t data);
    lc_tx_pkt_t got;
    lc_grant_body_t body;
    wait_tx(got);
    body = lc_grant_body_t'(got.pkt.body);
    if (got.domain != domain || got.pkt.tracker != tracker || body.resp != resp ||
        body.grant != grant || got.has_data != has_data ||
        got.pkt.opcode != (has_data ? LC_OP_COH_RSP_DAT : LC_OP_COH_RSP) ||
        (has_data && got.data != data)) begin
      fail($sformatf(
           "%s: grant opcode %0d tracker %0d resp %0d grant %0d data ok %0b",
           step,
           got.pkt.opcode,
           got.pkt.tracker,
           body.resp,
           body.grant,
           got.data == data
           ));
    end
  endtask

  task automatic expect_peer_snoop(input string step, input domain_t domain, input lc_opcode_e op,
                                   input line_offset_t line, output tracker_t htn);
    lc_tx_pkt_t   got;
    lc_snp_body_t body;
    wait_tx(got);
    body = lc_snp_body_t'(got.pkt.body);
    htn  = got.pkt.tracker;
    if (got.domain != domain || got.pkt.opcode != op || got.has_data ||
        (op != LC_OP_PROBE && body.line != line) || (op == LC_OP_PROBE && body != 0)) begin
      fail($sformatf("%s: peer snoop opcode %0d line %h", step, got.pkt.opcode, body.line));
    end
  endtask

  task automatic expect_local_snoop(input string step, input lc_home_snp_op_e op,
                                    input line_offset_t line);
    if (seen_local.size() == 0) begin
      fail($sformatf("%s: no local snoop", step));
    end else begin
      lc_home_snp_t got;
      got = seen_local.pop_front();
      if (got.op != op || got.line != line) begin
        fail($sformatf("%s: local snoop op %0d line %h", step, got.op, got.line));
      end
    end
  endtask

  // The home turns of a domain come from HOME_CAL. A local read must issue its
  // AR within the given number of the domain's read cycles after acceptance.
  task automatic expect_read_start(input string step, input domain_t domain,
                                   input line_offset_t line, input int unsigned turns);
    int unsigned seen = 0;
    bit started = 1'b0;
    while (!started && seen < turns) begin
      @(negedge clk);
      if (now.turn_cycle == TurnCycleWidth'(0) && tables.home_owner[now.turn] == domain) seen++;
      started = arvalid && araddr[27:6] == line;
    end
    if (!started)
      fail($sformatf("%s: no read start in %0d home turns of domain %0d", step, turns, domain));
  endtask

  task automatic expect_quiet(input string step);
    repeat (200) @(negedge clk);
    if (seen_local.size() != 0) fail($sformatf("%s: unexpected local snoop", step));
    if (tx_pkts.size() != 0) fail($sformatf("%s: unexpected packet to the peer", step));
    if (local_rsps.size() != 0) fail($sformatf("%s: unexpected local response", step));
    if (written.size() != 0) fail($sformatf("%s: unexpected memory write", step));
    if (freed.size() != 0) fail($sformatf("%s: unexpected local write line freed", step));
  endtask

  // Peer copies of three lines of one set of domain 0, then local reads of
  // them whose responses are held, so that every victim way of the set is busy
  task automatic fill_busy_set(input string what, input line_offset_t filled[3],
                               input int unsigned peer_tracker, input int unsigned local_tracker);
    for (int i = 0; i < 3; i++) begin
      peer_request(2'd0, LC_OP_RD_SHARED, 7'(peer_tracker + i), filled[i]);
      expect_grant({"fill for ", what}, 2'd0, 7'(peer_tracker + i), LC_RESP_OKAY, LC_GRANT_S,
                   1'b1, memory_line(filled[i]));
      expect_local_snoop({"fill for ", what}, LC_HOME_SNP_SHARED, filled[i]);
    end
    expect_quiet({"fill for ", what});
    hold_delivery = 1'b1;
    for (int i = 0; i < 3; i++) begin
      send_local(2'd0, 7'(local_tracker + i), LC_COH_RD_SHARED, filled[i]);
      expect_local({"busy victims for ", what}, 7'(local_tracker + i), LC_RESP_OKAY, LC_MESI_S,
                   memory_line(filled[i]));
    end
  endtask

  // The peer read just requested must be cancelled within 400 cycles, that
  // is the cancel count must pass the count taken before its request
  task automatic wait_cancel(input string step, input int unsigned count_before);
    int unsigned limit;
    limit = 400;
    while (cancels == count_before && limit != 0) begin
      @(negedge clk);
      limit--;
    end
    if (cancels == count_before) fail($sformatf("%s: the peer read was never cancelled", step));
  endtask

  // A peer read-shared of domain 0 whose set was filled by fill_busy_set
  // back-invalidates one of the filled lines and is granted S with the data
  // given, after a shared snoop of the local cluster
  task automatic expect_retry_grant(input string step, input line_offset_t filled[3],
                                    input tracker_t tracker, input line_offset_t line,
                                    input line_data_t data);
    lc_tx_pkt_t got;
    lc_snp_body_t snoop;
    tracker_t victim_htn;
    wait_tx(got);
    snoop = lc_snp_body_t'(got.pkt.body);
    victim_htn = got.pkt.tracker;
    if (got.domain != 2'd0 || got.pkt.opcode != LC_OP_SNP_INV || !(snoop.line inside {filled})) begin
      fail($sformatf("%s: back-invalidation opcode %0d line %h", step, got.pkt.opcode,
                     snoop.line));
    end
    expect_grant(step, 2'd0, tracker, LC_RESP_OKAY, LC_GRANT_S, 1'b1, data);
    expect_local_snoop(step, LC_HOME_SNP_SHARED, line);
    peer_answer(2'd0, victim_htn, LC_OP_SNP_RSP, LC_ANSWER_CLEAN);
    expect_quiet(step);
  endtask

  // Lines of the script, each in its own filter set
  localparam line_offset_t LineA = 22'h01234;
  localparam line_offset_t LineB = 22'h05678;
  localparam line_offset_t LineC = 22'h0abcd;
  localparam line_offset_t LineD = 22'h00042;
  localparam line_offset_t LineE = 22'h10111;
  localparam line_offset_t LineF = 22'h10222;
  localparam line_offset_t LineG = 22'h10333;
  localparam line_offset_t LineH = 22'h10044;
  localparam line_offset_t LineJ = 22'h10155;
  localparam line_offset_t LineK = 22'h10266;
  localparam line_offset_t LineL = 22'h10377;
  localparam line_offset_t LineM = 22'h10088;
  localparam line_offset_t LineQ = 22'h10199;
  localparam line_offset_t LineR = 22'h102aa;
  localparam line_offset_t LineP1 = 22'h005ab;
  localparam line_offset_t LineP2 = 22'h009ab;
  localparam line_offset_t LineP3 = 22'h00dab;
  localparam line_offset_t LineP4 = 22'h011ab;
  localparam line_offset_t LineS = 22'h103bb;
  localparam line_offset_t LineT = 22'h103cc;
  localparam line_offset_t LineU = 22'h103dd;
  localparam line_offset_t LineW = 22'h20456;
  localparam line_offset_t LineX = 22'h20567;
  localparam line_offset_t LineN1 = 22'h006ee;
  localparam line_offset_t LineN2 = 22'h00aee;
  localparam line_offset_t LineN3 = 22'h00eee;
  localparam line_offset_t LineN4 = 22'h012ee;
  localparam line_offset_t LineV1 = 22'h001f0;
  localparam line_offset_t LineV2 = 22'h005f0;
  localparam line_offset_t LineV3 = 22'h009f0;
  localparam line_offset_t LineV4 = 22'h00df0;
  localparam line_offset_t LineV5 = 22'h00321;
  localparam line_offset_t LineV6 = 22'h00332;
  localparam line_offset_t LineY1 = 22'h002c7;
  localparam line_offset_t LineY2 = 22'h006c7;
  localparam line_offset_t LineY3 = 22'h00ac7;
  localparam line_offset_t LineY4 = 22'h00ec7;
  localparam line_offset_t LineZ1 = 22'h000a1;
  localparam line_offset_t LineZ2 = 22'h000b2;
  localparam line_offset_t LineZ3 = 22'h000c3;
  localparam line_offset_t LineK1 = 22'h001e7;
  localparam line_offset_t LineK2 = 22'h005e7;
  localparam line_offset_t LineK3 = 22'h009e7;
  localparam line_offset_t LineK4 = 22'h00de7;
  localparam line_offset_t LineK5 = 22'h000d4;
  localparam line_offset_t LineHeld = 22'h10301;
  localparam line_offset_t LineTaken = 22'h10302;
  localparam line_offset_t LineRider = 22'h10303;
  localparam line_offset_t LineKept = 22'h10304;
  localparam line_offset_t LineCrossing = 22'h10305;
  localparam line_offset_t LineReset = 22'h10306;
  localparam line_offset_t LineIdle = 22'h10307;
  localparam line_offset_t LinePlain = 22'h20678;
  localparam line_data_t DataT = {16{32'h5a5a_0006}};
  localparam line_data_t DataU = {16{32'h5a5a_0007}};
  localparam line_data_t DataV = {16{32'h5a5a_0001}};
  localparam line_data_t DataW = {16{32'h5a5a_0002}};
  localparam line_data_t DataX = {16{32'h5a5a_0003}};
  localparam line_data_t DataY = {16{32'h5a5a_0004}};
  localparam line_data_t DataZ = {16{32'h5a5a_0005}};

  initial begin
    tracker_t htn;
    req_valid = 1'b0;
    req = '0;
    rx_valid = 1'b0;
    rx_pkt = '0;
    local_wb_valid = 1'b0;
    local_wb = '0;
    // The link's round trip is about 70 cycles. Below 8 an acknowledgement
    // could overtake the home's own look at the slot, which the link never does.
    void'($value$plusargs("ack_delay=%d", ack_delay));
    if (ack_delay < 8) fail($sformatf("ack_delay %0d is below 8 cycles", ack_delay));
    read_only_lines[LineC] = 1'b1;
    read_only_lines[LineT] = 1'b1;
    deny_lines[LineD] = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    // The filter's initialization sweep takes 4,096 cycles
    repeat (4200) @(negedge clk);
    home_enable = 1'b1;

    // The home starts in recovery. A local read snoops the peer although the
    // filter is empty, and an orphaned write-back of the line that arrives
    // before a clean answer is taken as the data. The read-only requester
    // gets S, memory is written, and the orphan itself writes nothing.
    send_local(2'd0, 7'd2, LC_COH_RD_SHARED, LineT);
    expect_peer_snoop("read in recovery", 2'd0, LC_OP_SNP_INV, LineT, htn);
    peer_write_back(2'd0, LC_OP_ORPHAN_WB, 7'd0, LineT, DataT);
    peer_answer(2'd0, htn, LC_OP_SNP_RSP, LC_ANSWER_CLEAN);
    expect_local("orphan meets a clean answer", 7'd2, LC_RESP_OKAY, LC_MESI_S, DataT);
    expect_written("orphan meets a clean answer", LineT, DataT);
    expect_written("orphan after its merge", LineT, DataT);
    expect_quiet("orphan meets a clean answer");

    // An orphaned write-back on its own is written and answered with nothing
    peer_write_back(2'd1, LC_OP_ORPHAN_WB, 7'd1, LineU, DataU);
    expect_written("orphan alone", LineU, DataU);
    expect_quiet("orphan alone");

    // Recovery done for every domain
    for (int d = 0; d < 4; d++) send_peer(domain_t'(d), LC_OP_RECOVERED, 7'd0, '0);
    expect_quiet("recovery done");

    // Local read-unique, no peer copy: E with memory data
    send_local(2'd0, 7'd3, LC_COH_RD_UNIQUE, LineA);
    expect_local("local read-unique", 7'd3, LC_RESP_OKAY, LC_MESI_E, memory_line(LineA));
    expect_quiet("local read-unique");

    // Peer read-shared: local snoop-shared, grant S, filter S
    peer_request(2'd0, LC_OP_RD_SHARED, 7'd5, LineA);
    expect_grant("peer read-shared", 2'd0, 7'd5, LC_RESP_OKAY, LC_GRANT_S, 1'b1, memory_line(LineA
                 ));
    expect_local_snoop("peer read-shared", LC_HOME_SNP_SHARED, LineA);
    expect_quiet("peer read-shared");

    // Local read-shared with the filter S: S, no snoop
    send_local(2'd0, 7'd3, LC_COH_RD_SHARED, LineA);
    expect_local("local read-shared of S", 7'd3, LC_RESP_OKAY, LC_MESI_S, memory_line(LineA));
    expect_quiet("local read-shared of S");

    // Local read-unique with the filter S: peer snoop-invalidate, E after a clean answer
    send_local(2'd0, 7'd4, LC_COH_RD_UNIQUE, LineA);
    expect_peer_snoop("local read-unique of S", 2'd0, LC_OP_SNP_INV, LineA, htn);
    repeat (100) @(negedge clk);
    if (local_rsps.size() != 0) fail("local read-unique of S: response before the peer answer");
    peer_answer(2'd0, htn, LC_OP_SNP_RSP, LC_ANSWER_CLEAN);
    expect_local("local read-unique of S", 7'd4, LC_RESP_OKAY, LC_MESI_E, memory_line(LineA));
    expect_quiet("local read-unique of S");

    // Filter now I: a local read-shared gets E
    send_local(2'd0, 7'd4, LC_COH_RD_SHARED, LineA);
    expect_local("local read-shared of I", 7'd4, LC_RESP_OKAY, LC_MESI_E, memory_line(LineA));
    expect_quiet("local read-shared of I");

    // Peer read-unique of domain 1: local snoop-invalidate, E, filter U
    peer_request(2'd1, LC_OP_RD_UNIQUE, 7'd9, LineB);
    expect_grant("peer read-unique", 2'd1, 7'd9, LC_RESP_OKAY, LC_GRANT_E, 1'b1, memory_line(LineB
                 ));
    expect_local_snoop("peer read-unique", LC_HOME_SNP_INV, LineB);
    expect_quiet("peer read-unique");

    // Local read-shared with the filter U: snoop-shared to the peer, S
    send_local(2'd1, 7'd12, LC_COH_RD_SHARED, LineB);
    expect_peer_snoop("local read-shared of U", 2'd1, LC_OP_SNP_SHARED, LineB, htn);
    peer_answer(2'd1, htn, LC_OP_SNP_RSP, LC_ANSWER_CLEAN);
    expect_local("local read-shared of U", 7'd12, LC_RESP_OKAY, LC_MESI_S, memory_line(LineB));
    expect_quiet("local read-shared of U");

    // Peer clean-unique with the filter S: unique without data
    peer_request(2'd1, LC_OP_CLEAN_UNIQ, 7'd9, LineB);
    expect_grant("peer clean-unique of S", 2'd1, 7'd9, LC_RESP_OKAY, LC_GRANT_UNIQUE, 1'b0, '0);
    expect_local_snoop("peer clean-unique of S", LC_HOME_SNP_INV, LineB);
    expect_quiet("peer clean-unique of S");

    // Denied local read-unique with the filter U: peer probe, SLVERR, filter
    // still U, so a later allowed read snoops the peer again
    deny_lines[LineB] = 1'b1;
    send_local(2'd1, 7'd13, LC_COH_RD_UNIQUE, LineB);
    expect_peer_snoop("denied local read of U", 2'd1, LC_OP_PROBE, LineB, htn);
    peer_answer(2'd1, htn, LC_OP_PROBE_RSP, LC_ANSWER_MISS);
    expect_local("denied local read of U", 7'd13, LC_RESP_SLVERR, LC_MESI_I, '0);
    expect_quiet("denied local read of U");
    deny_lines.delete(LineB);
    send_local(2'd1, 7'd13, LC_COH_RD_UNIQUE, LineB);
    expect_peer_snoop("local read of U after denial", 2'd1, LC_OP_SNP_INV, LineB, htn);
    peer_answer(2'd1, htn, LC_OP_SNP_RSP, LC_ANSWER_CLEAN);
    expect_local("local read of U after denial", 7'd13, LC_RESP_OKAY, LC_MESI_E, memory_line(LineB
                 ));
    expect_quiet("local read of U after denial");

    // A local read-shared without write permission gets S where E would do
    send_local(2'd0, 7'd6, LC_COH_RD_SHARED, LineC);
    expect_local("read-only local read-shared", 7'd6, LC_RESP_OKAY, LC_MESI_S, memory_line(LineC));
    expect_quiet("read-only local read-shared");

    // Ownership without write permission is denied, from either die
    send_local(2'd0, 7'd6, LC_COH_CLEAN_UNIQUE, LineC);
    expect_local("read-only local clean-unique", 7'd6, LC_RESP_SLVERR, LC_MESI_I, '0);
    expect_quiet("read-only local clean-unique");
    peer_request(2'd0, LC_OP_RD_UNIQUE, 7'd2, LineC);
    expect_grant("read-only peer read-unique", 2'd0, 7'd2, LC_RESP_SLVERR, LC_GRANT_NONE, 1'b1,
                 '0);
    expect_local_snoop("read-only peer read-unique", LC_HOME_SNP_PROBE, LineC);
    expect_quiet("read-only peer read-unique");

    // Denied local read: SLVERR, zero data, no state
    send_local(2'd0, 7'd7, LC_COH_RD_UNIQUE, LineD);
    expect_local("denied local read", 7'd7, LC_RESP_SLVERR, LC_MESI_I, '0);
    expect_quiet("denied local read");

    // Denied peer read-unique: local probe, error with zero data
    peer_request(2'd0, LC_OP_RD_UNIQUE, 7'd2, LineD);
    expect_grant("denied peer read", 2'd0, 7'd2, LC_RESP_SLVERR, LC_GRANT_NONE, 1'b1, '0);
    expect_local_snoop("denied peer read", LC_HOME_SNP_PROBE, LineD);
    expect_quiet("denied peer read");

    // The denied read left the filter I: a local read-unique snoops nothing
    deny_lines.delete(LineD);
    send_local(2'd0, 7'd7, LC_COH_RD_UNIQUE, LineD);
    expect_local("after denied peer read", 7'd7, LC_RESP_OKAY, LC_MESI_E, memory_line(LineD));
    expect_quiet("after denied peer read");

    // Peer write-back of an owned line: memory write, tracker number returned
    peer_request(2'd0, LC_OP_RD_UNIQUE, 7'd20, LineE);
    expect_grant("peer read-unique before write-back", 2'd0, 7'd20, LC_RESP_OKAY, LC_GRANT_E, 1'b1,
                 memory_line(LineE));
    expect_local_snoop("peer read-unique before write-back", LC_HOME_SNP_INV, LineE);
    expect_quiet("peer read-unique before write-back");
    peer_write_back(2'd0, LC_OP_WRITE_BACK, 7'd20, LineE, DataX);
    expect_written("peer write-back", LineE, DataX);
    expect_done("peer write-back", 2'd0, '{valid: 1'b1, tracker: 7'd20}, '0);
    expect_quiet("peer write-back");
    send_local(2'd0, 7'd8, LC_COH_RD_SHARED, LineE);
    expect_local("read after peer write-back", 7'd8, LC_RESP_OKAY, LC_MESI_E, DataX);
    expect_quiet("read after peer write-back");

    // Peer evict of a shared line: tracker number returned, filter I
    peer_request(2'd0, LC_OP_RD_SHARED, 7'd21, LineF);
    expect_grant("peer read-shared before evict", 2'd0, 7'd21, LC_RESP_OKAY, LC_GRANT_S, 1'b1,
                 memory_line(LineF));
    expect_local_snoop("peer read-shared before evict", LC_HOME_SNP_SHARED, LineF);
    expect_quiet("peer read-shared before evict");
    peer_write_back(2'd0, LC_OP_EVICT, 7'd21, LineF, '0);
    expect_done("peer evict", 2'd0, '0, '{valid: 1'b1, tracker: 7'd21});
    expect_quiet("peer evict");
    send_local(2'd0, 7'd8, LC_COH_RD_UNIQUE, LineF);
    expect_local("read after peer evict", 7'd8, LC_RESP_OKAY, LC_MESI_E, memory_line(LineF));
    expect_quiet("read after peer evict");

    // Dirty peer answer to a local read-unique: M with the peer's data
    peer_request(2'd0, LC_OP_RD_UNIQUE, 7'd22, LineG);
    expect_grant("peer read-unique before dirty", 2'd0, 7'd22, LC_RESP_OKAY, LC_GRANT_E, 1'b1,
                 memory_line(LineG));
    expect_local_snoop("peer read-unique before dirty", LC_HOME_SNP_INV, LineG);
    expect_quiet("peer read-unique before dirty");
    send_local(2'd0, 7'd9, LC_COH_RD_UNIQUE, LineG);
    expect_peer_snoop("local read-unique of dirty U", 2'd0, LC_OP_SNP_INV, LineG, htn);
    peer_answer(2'd0, htn, LC_OP_SNP_RSP_DAT, LC_ANSWER_DIRTY, DataY);
    expect_local("local read-unique of dirty U", 7'd9, LC_RESP_OKAY, LC_MESI_M, DataY);
    expect_answer_taken("local read-unique of dirty U", 2'd0, 7'd0);
    taken_handover.delete();
    expect_quiet("local read-unique of dirty U");

    // Dirty snoop-shared answer: S with the data, memory write, answer written
    peer_request(2'd0, LC_OP_RD_UNIQUE, 7'd23, LineH);
    expect_grant("peer read-unique before shared", 2'd0, 7'd23, LC_RESP_OKAY, LC_GRANT_E, 1'b1,
                 memory_line(LineH));
    expect_local_snoop("peer read-unique before shared", LC_HOME_SNP_INV, LineH);
    expect_quiet("peer read-unique before shared");
    send_local(2'd0, 7'd10, LC_COH_RD_SHARED, LineH);
    expect_peer_snoop("local read-shared of dirty U", 2'd0, LC_OP_SNP_SHARED, LineH, htn);
    peer_answer(2'd0, htn, LC_OP_SNP_RSP_DAT, LC_ANSWER_DIRTY, DataZ);
    expect_local("local read-shared of dirty U", 7'd10, LC_RESP_OKAY, LC_MESI_S, DataZ);
    expect_written("local read-shared of dirty U", LineH, DataZ);
    expect_answer_written("local read-shared of dirty U", 2'd0, htn);
    expect_quiet("local read-shared of dirty U");

    // Dirty local answer to a peer read: grant with the data, memory write
    local_answer_of[LineJ]  = LC_ANSWER_DIRTY;
    local_dirty_data[LineJ] = DataW;
    peer_request(2'd0, LC_OP_RD_SHARED, 7'd24, LineJ);
    expect_grant("peer read-shared of local dirty", 2'd0, 7'd24, LC_RESP_OKAY, LC_GRANT_S, 1'b1,
                 DataW);
    expect_local_snoop("peer read-shared of local dirty", LC_HOME_SNP_SHARED, LineJ);
    expect_written("peer read-shared of local dirty", LineJ, DataW);
    expect_quiet("peer read-shared of local dirty");

    // Local write-back: memory write, then its line slot is freed
    local_write_back(2'd0, 2'd1, LineK, DataV);
    expect_written("local write-back", LineK, DataV);
    repeat (40) @(negedge clk);
    if (freed.size() != 1) fail("local write-back: slot not freed once");
    else if (freed.pop_front() != {2'd0, 2'd1}) fail("local write-back: wrong slot freed");
    expect_quiet("local write-back");
    send_local(2'd0, 7'd11, LC_COH_RD_UNIQUE, LineK);
    expect_local("read after local write-back", 7'd11, LC_RESP_OKAY, LC_MESI_E, DataV);
    expect_quiet("read after local write-back");

    // A local write-back staged after a peer read started: the local miss
    // takes its data, the grant carries it and memory is written, and the
    // write-back itself then goes out with every strobe low
    local_answer_of[LineL] = LC_ANSWER_MISS;
    peer_request(2'd0, LC_OP_RD_UNIQUE, 7'd25, LineL);
    while (seen_local.size() == 0) @(negedge clk);
    local_write_back(2'd0, 2'd2, LineL, DataU);
    expect_grant("local write-back crossing a peer read", 2'd0, 7'd25, LC_RESP_OKAY, LC_GRANT_E,
                 1'b1, DataU);
    expect_local_snoop("local write-back crossing a peer read", LC_HOME_SNP_INV, LineL);
    expect_written("local write-back crossing a peer read", LineL, DataU);
    expect_written("merged local write-back", LineL, DataU);
    repeat (40) @(negedge clk);
    if (freed.size() != 1) fail("merged local write-back: slot not freed once");
    else if (freed.pop_front() != {2'd0, 2'd2}) fail("merged local write-back: wrong slot freed");
    expect_quiet("merged local write-back");

    // A peer write-back crossing a local read's snoop: the miss takes its
    // data as M, and the write-back returns its number without writing
    peer_request(2'd0, LC_OP_RD_UNIQUE, 7'd26, LineM);
    expect_grant("peer read-unique before crossing", 2'd0, 7'd26, LC_RESP_OKAY, LC_GRANT_E, 1'b1,
                 memory_line(LineM));
    expect_local_snoop("peer read-unique before crossing", LC_HOME_SNP_INV, LineM);
    expect_quiet("peer read-unique before crossing");
    send_local(2'd0, 7'd14, LC_COH_RD_UNIQUE, LineM);
    expect_peer_snoop("peer write-back crossing a local read", 2'd0, LC_OP_SNP_INV, LineM, htn);
    peer_write_back(2'd0, LC_OP_WRITE_BACK, 7'd26, LineM, DataT);
    peer_answer(2'd0, htn, LC_OP_SNP_RSP, LC_ANSWER_MISS);
    expect_local("peer write-back crossing a local read", 7'd14, LC_RESP_OKAY, LC_MESI_M, DataT);
    expect_written("merged peer write-back", LineM, memory_line(LineM));
    expect_done("merged peer write-back", 2'd0, '{valid: 1'b1, tracker: 7'd26}, '0);
    expect_quiet("merged peer write-back");

    // A peer write-back keeps its line closed after its B until the slot of
    // its COH_DONE is acknowledged. A local read-unique waits for it.
    begin
      int found;
      longint unsigned started;
      held_write_back("a held write-back", 7'd90, LineHeld, DataV, 7'd40, 800, found);
      ack_hold[0] = 1'b0;
      expect_read_start("read after the done acknowledgement", 2'd0, LineHeld, 3);
      started = cycle;
      expect_opened_after("read after the done acknowledgement", found, started);
      expect_local("read after the done acknowledgement", 7'd40, LC_RESP_OKAY, LC_MESI_E, DataV);
      expect_quiet("read after the done acknowledgement");
    end

    // A dirty answer to a snoop-invalidate is confirmed by the domain's next
    // new slot. A peer read-shared goes ahead of the local read-unique, so
    // its grant follows the snoop's slot within a frame, and the peer answers
    // in between, once the read's memory data is back. The grant's data slot is then the first new slot after the
    // take, and no ANSWER_TAKEN may be sent. The local read gets M without
    // waiting, and its write-back waits for that slot's acknowledgement.
    begin
      int found;
      int snoop_slot;
      longint unsigned asked;
      longint unsigned read_back;
      longint unsigned answered;
      longint unsigned started;
      peer_takes_unique("owner before an answer taken", 7'd91, LineTaken);
      asked = cycle;
      peer_request(2'd0, LC_OP_RD_SHARED, 7'd92, LineRider);
      send_local(2'd0, 7'd41, LC_COH_RD_UNIQUE, LineTaken);
      while (!(arvalid && araddr[27:6] == LineTaken)) @(negedge clk);
      read_back = cycle + 64'(MemLatency) + 8;
      expect_peer_snoop("answer taken", 2'd0, LC_OP_SNP_INV, LineTaken, htn);
      wait_slot_after("snoop before an answer taken", 2'd0, asked, snoop_slot);
      ack_hold[0] = 1'b1;
      while (snoop_slot >= 0 && (cycle <= slot_records[snoop_slot].stored || cycle < read_back)) begin
        @(negedge clk);
      end
      peer_answer(2'd0, htn, LC_OP_SNP_RSP_DAT, LC_ANSWER_DIRTY, DataY);
      answered = dirty_answer_cycle;
      expect_local("answer taken", 7'd41, LC_RESP_OKAY, LC_MESI_M, DataY);
      // The read's data is back, so the response leaves within three
      // rotation cycles of the domain, acknowledgement or not
      if (cycle - answered > 12) begin
        fail($sformatf("answer taken: response %0d cycles after the answer", cycle - answered));
      end
      // A stray ANSWER_TAKEN is reported and then taken out, so the later
      // steps still run
      if (taken_handover.size() != 0) begin
        fail("answer taken: ANSWER_TAKEN sent although the domain's slots are busy");
        taken_handover.delete();
        tx_pkts = tx_pkts.find(p) with (p.pkt.opcode != LC_OP_ANSWER_TAKEN);
      end
      expect_grant("grant behind an answer taken", 2'd0, 7'd92, LC_RESP_OKAY, LC_GRANT_S, 1'b1,
                   memory_line(LineRider));
      expect_local_snoop("grant behind an answer taken", LC_HOME_SNP_SHARED, LineRider);
      wait_slot_after("answer taken", 2'd0, answered, found);
      if (found >= 0 && snoop_slot >= 0) begin
        $display("home_coh: answer taken %0d cycles after the snoop's slot, next slot after %0d",
                 answered - slot_records[snoop_slot].stored,
                 slot_records[found].stored - slot_records[snoop_slot].stored);
        if (slot_records[found].stored - slot_records[snoop_slot].stored >= 64'(FrameCycles)) begin
          fail("answer taken: the domain had a frame without a new slot, the step missed its case");
        end
      end
      local_write_back(2'd0, 2'd0, LineTaken, DataW);
      expect_closed("write-back behind an answer taken", LineTaken, 800);
      if (taken_handover.size() != 0) begin
        fail("answer taken: ANSWER_TAKEN sent although a new slot followed the answer");
      end
      ack_hold[0] = 1'b0;
      wait_write_start("write-back after the slot acknowledgement", LineTaken, started);
      expect_opened_after_slot("write-back after the slot acknowledgement", found, started);
      expect_written("write-back after the slot acknowledgement", LineTaken, DataW);
      repeat (40) @(negedge clk);
      if (freed.size() != 1) fail("write-back after the slot acknowledgement: slot not freed once");
      else if (freed.pop_front() != {2'd0, 2'd0}) begin
        fail("write-back after the slot acknowledgement: wrong slot freed");
      end
      expect_quiet("write-back after the slot acknowledgement");
    end

    // With nothing else to send in the domain, the answer gets an
    // ANSWER_TAKEN of its own, with tracker field zero, once a frame has
    // passed without a new slot of the domain. The answer comes ten cycles
    // after the snoop's slot, so the packet waits for the rest of the frame.
    // The line opens once the slot of the ANSWER_TAKEN is acknowledged.
    begin
      int found;
      int snoop_slot;
      longint unsigned asked;
      longint unsigned last;
      longint unsigned started;
      peer_takes_unique("owner before an idle answer", 7'd97, LineIdle);
      asked = cycle;
      send_local(2'd0, 7'd46, LC_COH_RD_UNIQUE, LineIdle);
      expect_peer_snoop("idle answer", 2'd0, LC_OP_SNP_INV, LineIdle, htn);
      wait_slot_after("snoop before an idle answer", 2'd0, asked, snoop_slot);
      ack_hold[0] = 1'b1;
      while (snoop_slot >= 0 && cycle < slot_records[snoop_slot].stored + 10) @(negedge clk);
      peer_answer(2'd0, htn, LC_OP_SNP_RSP_DAT, LC_ANSWER_DIRTY, DataV);
      expect_local("idle answer", 7'd46, LC_RESP_OKAY, LC_MESI_M, DataV);
      expect_answer_taken("idle answer", 2'd0, 7'd0);
      // The home hands a packet over only in its domain's rotation cycle,
      // one in four, and we allow two of them after the frame
      if (taken_handover.size() != 1) begin
        fail($sformatf("idle answer: %0d ANSWER_TAKEN packets", taken_handover.size()));
      end else begin
        last = last_slot_before(2'd0, taken_handover[0]);
        $display("home_coh: idle ANSWER_TAKEN handed over %0d cycles after the last slot",
                 taken_handover[0] - last);
        if (taken_handover[0] < last + 64'(FrameCycles)) begin
          fail($sformatf("idle answer: ANSWER_TAKEN %0d cycles after the last slot",
                         taken_handover[0] - last));
        end else if (taken_handover[0] > last + 64'(FrameCycles) + 8) begin
          fail($sformatf("idle answer: ANSWER_TAKEN as late as %0d cycles after the last slot",
                         taken_handover[0] - last));
        end
      end
      wait_confirmation("idle answer", 2'd0, LC_OP_ANSWER_TAKEN, 7'd0, found);
      local_write_back(2'd0, 2'd0, LineIdle, DataW);
      expect_closed("write-back behind an idle answer", LineIdle, 800);
      ack_hold[0] = 1'b0;
      wait_write_start("write-back after the answer taken acknowledgement", LineIdle, started);
      expect_opened_after("write-back after the answer taken acknowledgement", found, started);
      expect_written("write-back after the answer taken acknowledgement", LineIdle, DataW);
      repeat (40) @(negedge clk);
      if (freed.size() != 1) fail("write-back after an idle answer: slot not freed once");
      else if (freed.pop_front() != {2'd0, 2'd0}) fail("write-back after an idle answer: wrong slot");
      taken_handover.delete();
      expect_quiet("write-back after the answer taken acknowledgement");
    end

    // A dirty answer kept for a snoop-shared is confirmed by ANSWER_WRITTEN,
    // and the line stays closed until that slot is acknowledged
    begin
      int found;
      longint unsigned started;
      peer_takes_unique("owner before a kept answer", 7'd93, LineKept);
      send_local(2'd0, 7'd42, LC_COH_RD_SHARED, LineKept);
      expect_peer_snoop("kept answer", 2'd0, LC_OP_SNP_SHARED, LineKept, htn);
      ack_hold[0] = 1'b1;
      peer_answer(2'd0, htn, LC_OP_SNP_RSP_DAT, LC_ANSWER_DIRTY, DataZ);
      expect_local("kept answer", 7'd42, LC_RESP_OKAY, LC_MESI_S, DataZ);
      expect_written("kept answer", LineKept, DataZ);
      expect_answer_written("kept answer", 2'd0, htn);
      wait_confirmation("kept answer", 2'd0, LC_OP_ANSWER_WRITTEN, htn, found);
      send_local(2'd0, 7'd43, LC_COH_RD_UNIQUE, LineKept);
      expect_closed("read behind a kept answer", LineKept, 800);
      ack_hold[0] = 1'b0;
      expect_read_start("read after the written acknowledgement", 2'd0, LineKept, 3);
      started = cycle;
      expect_opened_after("read after the written acknowledgement", found, started);
      expect_peer_snoop("read after the written acknowledgement", 2'd0, LC_OP_SNP_INV, LineKept,
                        htn);
      peer_answer(2'd0, htn, LC_OP_SNP_RSP, LC_ANSWER_CLEAN);
      expect_local("read after the written acknowledgement", 7'd43, LC_RESP_OKAY, LC_MESI_E, DataZ);
      expect_quiet("read after the written acknowledgement");
    end

    // A local read-unique's snoop misses on a held peer write-back and takes
    // its data as M. The cluster's write-back of the line, handed over at
    // once, must reach memory after the peer's (written with every strobe
    // low) and after its COH_DONE is acknowledged. A plain peer write of the
    // domain behind them still gets its write cycles.
    begin
      int found;
      longint unsigned started;
      lc_tx_pkt_t got[2];
      bit responded;
      bit returned;
      peer_takes_unique("owner before a crossing", 7'd94, LineCrossing);
      send_local(2'd0, 7'd44, LC_COH_RD_UNIQUE, LineCrossing);
      expect_peer_snoop("crossing", 2'd0, LC_OP_SNP_INV, LineCrossing, htn);
      ack_hold[0] = 1'b1;
      responded = 1'b0;
      returned = 1'b0;
      peer_write_back(2'd0, LC_OP_WRITE_BACK, 7'd94, LineCrossing, DataT);
      peer_answer(2'd0, htn, LC_OP_SNP_RSP, LC_ANSWER_MISS);
      expect_local("crossing", 7'd44, LC_RESP_OKAY, LC_MESI_M, DataT);
      local_write_back(2'd0, 2'd1, LineCrossing, DataU);
      @(negedge clk);
      rx_valid = 1'b1;
      rx_pkt = peer_write(2'd0, 7'd95, LinePlain, DataX);
      @(negedge clk);
      rx_valid = 1'b0;
      expect_written("peer write-back of a crossing", LineCrossing, memory_line(LineCrossing));
      expect_written("plain write beside a waiting write-back", LinePlain, DataX);
      // The B responses of the two writes may return in either order
      wait_tx(got[0]);
      wait_tx(got[1]);
      foreach (got[i]) begin
        lc_grant_body_t body;
        body = lc_grant_body_t'(got[i].pkt.body);
        if (got[i].domain == 2'd0 && got[i].pkt.opcode == LC_OP_WR_RSP && got[i].pkt.tracker == 7'd95)
          responded = 1'b1;
        if (got[i].domain == 2'd0 && got[i].pkt.opcode == LC_OP_COH_DONE &&
            body.returned[0] == '{valid: 1'b1, tracker: 7'd94} && !body.returned[1].valid)
          returned = 1'b1;
      end
      if (!responded) fail("plain write beside a waiting write-back: no write response");
      if (!returned) fail("peer write-back of a crossing: no done packet");
      wait_confirmation("peer write-back of a crossing", 2'd0, LC_OP_COH_DONE, 7'd94, found);
      expect_closed("local write-back behind the peer's", LineCrossing, 800);
      ack_hold[0] = 1'b0;
      wait_write_start("local write-back after the done acknowledgement", LineCrossing, started);
      expect_opened_after("local write-back after the done acknowledgement", found, started);
      expect_written("local write-back after the done acknowledgement", LineCrossing, DataU);
      repeat (40) @(negedge clk);
      if (freed.size() != 1) fail("local write-back after a crossing: slot not freed once");
      else if (freed.pop_front() != {2'd0, 2'd1}) fail("local write-back after a crossing: wrong slot");
      expect_quiet("local write-back after the done acknowledgement");
    end

    // Domain 0 owns three ways. With a set full of peer copies and the first
    // victim busy under a local read, a fourth peer read is cancelled, tried
    // again in a later turn and then back-invalidates the next way
    peer_request(2'd0, LC_OP_RD_SHARED, 7'd30, LineP1);
    expect_grant("fill way 0", 2'd0, 7'd30, LC_RESP_OKAY, LC_GRANT_S, 1'b1, memory_line(LineP1));
    expect_local_snoop("fill way 0", LC_HOME_SNP_SHARED, LineP1);
    peer_request(2'd0, LC_OP_RD_SHARED, 7'd31, LineP2);
    expect_grant("fill way 1", 2'd0, 7'd31, LC_RESP_OKAY, LC_GRANT_S, 1'b1, memory_line(LineP2));
    expect_local_snoop("fill way 1", LC_HOME_SNP_SHARED, LineP2);
    peer_request(2'd0, LC_OP_RD_SHARED, 7'd32, LineP3);
    expect_grant("fill way 2", 2'd0, 7'd32, LC_RESP_OKAY, LC_GRANT_S, 1'b1, memory_line(LineP3));
    expect_local_snoop("fill way 2", LC_HOME_SNP_SHARED, LineP3);
    expect_quiet("fill the set");
    hold_delivery = 1'b1;
    send_local(2'd0, 7'd15, LC_COH_RD_SHARED, LineP1);
    expect_local("local read of the busy victim", 7'd15, LC_RESP_OKAY, LC_MESI_S, memory_line(LineP1
                 ));
    peer_request(2'd0, LC_OP_RD_SHARED, 7'd33, LineP4);
    begin
      tracker_t victim_htn;
      expect_peer_snoop("back-invalidation after retry", 2'd0, LC_OP_SNP_INV, LineP2, victim_htn);
      expect_grant("peer read after retry", 2'd0, 7'd33, LC_RESP_OKAY, LC_GRANT_S, 1'b1,
                   memory_line(LineP4));
      expect_local_snoop("peer read after retry", LC_HOME_SNP_SHARED, LineP4);
      if (cancels == 0) fail("victim busy: no cancel");
      peer_answer(2'd0, victim_htn, LC_OP_SNP_RSP, LC_ANSWER_CLEAN);
    end
    hold_delivery = 1'b0;
    expect_quiet("victim busy");

    // A new session while a peer read waits for its local snoop: the grant is
    // dropped and the entry closes, so the line and the tracker number serve
    // again. The filter keeps the U written at the start.
    peer_request(2'd0, LC_OP_RD_UNIQUE, 7'd40, LineQ);
    while (seen_local.size() == 0) @(negedge clk);
    session_reset = 1'b1;
    @(negedge clk);
    session_reset = 1'b0;
    expect_local_snoop("session during a peer read", LC_HOME_SNP_INV, LineQ);
    expect_quiet("session during a peer read");
    peer_request(2'd0, LC_OP_RD_SHARED, 7'd40, LineR);
    expect_grant("tracker number after a session", 2'd0, 7'd40, LC_RESP_OKAY, LC_GRANT_S, 1'b1,
                 memory_line(LineR));
    expect_local_snoop("tracker number after a session", LC_HOME_SNP_SHARED, LineR);
    expect_quiet("tracker number after a session");
    send_local(2'd0, 7'd16, LC_COH_RD_UNIQUE, LineQ);
    expect_peer_snoop("line after a session", 2'd0, LC_OP_SNP_INV, LineQ, htn);
    peer_answer(2'd0, htn, LC_OP_SNP_RSP, LC_ANSWER_MISS);
    expect_local("line after a session", 7'd16, LC_RESP_OKAY, LC_MESI_E, memory_line(LineQ));
    expect_quiet("line after a session");

    // A peer die reset while a local read-shared waits for its snoop-shared
    // and the peer's write-back of the line is held. The lost snoop is
    // answered as a miss that takes the write-back, the write-back finishes
    // during the clearing sweep, and neither answer written nor the
    // write-back's number goes to the new peer.
    peer_request(2'd0, LC_OP_RD_UNIQUE, 7'd50, LineS);
    expect_grant("owner before the peer reset", 2'd0, 7'd50, LC_RESP_OKAY, LC_GRANT_E, 1'b1,
                 memory_line(LineS));
    expect_local_snoop("owner before the peer reset", LC_HOME_SNP_INV, LineS);
    expect_quiet("owner before the peer reset");
    send_local(2'd0, 7'd17, LC_COH_RD_SHARED, LineS);
    expect_peer_snoop("read before the peer reset", 2'd0, LC_OP_SNP_SHARED, LineS, htn);
    peer_write_back(2'd0, LC_OP_WRITE_BACK, 7'd51, LineS, DataV);
    repeat (20) @(negedge clk);
    peer_fresh = 1'b1;
    session_reset = 1'b1;
    @(negedge clk);
    session_reset = 1'b0;
    peer_fresh = 1'b0;
    expect_local("read across the peer reset", 7'd17, LC_RESP_OKAY, LC_MESI_S, DataV);
    expect_written("read across the peer reset", LineS, DataV);
    expect_written("old write-back during the sweep", LineS, DataV);
    expect_quiet("read across the peer reset");
    if (!dut.u_coh.sweep_busy[0]) fail("no clearing sweep after the peer reset");

    // A peer read of domain 0 waits for the clearing and is not offered until
    // it ends, although the local read before it leaves the domain preferring
    // the peer. A second local read must start within two read cycles of the
    // domain, and no peer read may be offered and refused meanwhile.
    begin
      int unsigned refused_before;
      send_local(2'd0, 7'd19, LC_COH_RD_SHARED, LineZ1);
      expect_local("local read during the clearing", 7'd19, LC_RESP_OKAY, LC_MESI_E,
                   memory_line(LineZ1));
      refused_before = refused_remote;
      peer_request(2'd0, LC_OP_RD_SHARED, 7'd61, LineZ3);
      repeat (400) @(negedge clk);
      send_local(2'd0, 7'd39, LC_COH_RD_SHARED, LineZ2);
      expect_read_start("local read beside a waiting peer read", 2'd0, LineZ2, 2);
      expect_local("local read beside a waiting peer read", 7'd39, LC_RESP_OKAY, LC_MESI_E,
                   memory_line(LineZ2));
      expect_quiet("peer read during the clearing");
      if (refused_remote != refused_before)
        fail($sformatf("peer read during the clearing: offered and refused %0d times",
                       refused_remote - refused_before));
    end
    while (dut.u_coh.sweep_busy[0]) @(negedge clk);
    expect_grant("peer read after the clearing", 2'd0, 7'd61, LC_RESP_OKAY, LC_GRANT_S, 1'b1,
                 memory_line(LineZ3));
    expect_local_snoop("peer read after the clearing", LC_HOME_SNP_SHARED, LineZ3);
    expect_quiet("peer read after the clearing");

    // The filter entry is gone: a local read-unique of the line snoops nothing
    send_local(2'd0, 7'd18, LC_COH_RD_UNIQUE, LineS);
    expect_local("line after the peer reset", 7'd18, LC_RESP_OKAY, LC_MESI_E, DataV);
    expect_quiet("line after the peer reset");

    // Writes of one domain to one line reach memory in arrival order, local
    // and remote mixed, and a remote write wins over a local write that
    // arrives in the same cycle. The writes queue up behind the first, so
    // the write pick compares a local and a remote head each time.
    begin
      line_data_t expected[$];
      int unsigned limit;
      send_writes(1'b1, local_write(2'd2, 7'd60, LineW, DataV), 1'b0, '0);
      send_writes(1'b0, local_write(2'd2, 7'd0, LineW, '0), 1'b1,
                  peer_write(2'd2, 7'd40, LineW, DataW));
      send_writes(1'b1, local_write(2'd2, 7'd61, LineW, DataX), 1'b0, '0);
      send_writes(1'b1, local_write(2'd2, 7'd62, LineW, DataY), 1'b1,
                  peer_write(2'd2, 7'd41, LineW, DataZ));
      send_writes(1'b0, local_write(2'd2, 7'd0, LineW, '0), 1'b1,
                  peer_write(2'd2, 7'd42, LineW, DataT));
      send_writes(1'b1, local_write(2'd2, 7'd63, LineW, DataU), 1'b0, '0);
      expected = '{DataV, DataW, DataX, DataZ, DataY, DataT, DataU};
      limit = 2000;
      while (written.size() < expected.size() && limit != 0) begin
        @(negedge clk);
        limit--;
      end
      if (!written_data.exists(LineW) || written_data[LineW].size() != expected.size()) begin
        fail("write order: writes missing");
      end else begin
        for (int i = 0; i < expected.size(); i++) begin
          if (written_data[LineW][i] != expected[i]) begin
            fail($sformatf("write order: write %0d out of arrival order", i));
          end
        end
      end
      repeat (200) @(negedge clk);
      if (local_rsps.size() != 4) fail("write order: local responses missing");
      if (tx_pkts.size() != 3) fail("write order: peer responses missing");
      foreach (tx_pkts[i]) begin
        if (tx_pkts[i].pkt.opcode != LC_OP_WR_RSP) fail("write order: peer response kind");
      end
      local_rsps.delete();
      tx_pkts.delete();
      written.delete();
      expect_quiet("write order");
    end

    // Local writes of domain 3, which has two home turns in 20, queue up at
    // the home, and a remote write of the line arrives behind them. Memory
    // must take every local write that arrived first before the remote one,
    // and the local write that arrives after it last.
    begin
      line_data_t sent[$];
      line_data_t data;
      int unsigned written_at_arrival;
      int unsigned limit;
      for (int i = 0; i < 4; i++) begin
        data = {16{32'h6b00_0000 | 32'(i)}};
        send_writes(1'b1, local_write(2'd3, 7'(70 + i), LineX, data), 1'b0, '0);
        sent.push_back(data);
      end
      send_writes(1'b0, local_write(2'd3, 7'd0, LineX, '0), 1'b1,
                  peer_write(2'd3, 7'd44, LineX, DataW));
      written_at_arrival = written_data.exists(LineX) ? written_data[LineX].size() : 0;
      sent.push_back(DataW);
      send_writes(1'b1, local_write(2'd3, 7'd74, LineX, DataX), 1'b0, '0);
      sent.push_back(DataX);
      if (written_at_arrival >= 4)
        fail("write order behind local writes: no local write waited when the remote one arrived");
      limit = 4000;
      while (written.size() < sent.size() && limit != 0) begin
        @(negedge clk);
        limit--;
      end
      if (!written_data.exists(LineX) || written_data[LineX].size() != sent.size()) begin
        fail("write order behind local writes: writes missing");
      end else begin
        for (int i = 0; i < sent.size(); i++) begin
          if (written_data[LineX][i] != sent[i]) begin
            fail($sformatf("write order behind local writes: write %0d out of arrival order", i));
          end
        end
      end
      repeat (200) @(negedge clk);
      if (local_rsps.size() != 5) fail("write order behind local writes: local responses missing");
      if (tx_pkts.size() != 1 || tx_pkts[0].pkt.opcode != LC_OP_WR_RSP ||
          tx_pkts[0].pkt.tracker != 7'd44) begin
        fail("write order behind local writes: peer response missing");
      end
      local_rsps.delete();
      tx_pkts.delete();
      written.delete();
      expect_quiet("write order behind local writes");
    end

    // A new session while a cancelled peer read waits for its retry. The
    // three ways of domain 0 in a set hold peer copies, and local reads keep
    // every one of them busy, so a fourth peer read is cancelled. The new
    // session drops the read without a response, and its tracker number then
    // serves a new read of the line, which back-invalidates one of the three.
    begin
      line_offset_t filled[3];
      int unsigned cancels_before;
      filled = '{LineN1, LineN2, LineN3};
      fill_busy_set("the session retry", filled, 34, 20);
      cancels_before = cancels;
      peer_request(2'd0, LC_OP_RD_SHARED, 7'd37, LineN4);
      wait_cancel("session retry", cancels_before);
      session_reset = 1'b1;
      @(negedge clk);
      session_reset = 1'b0;
      repeat (100) @(negedge clk);
      hold_delivery = 1'b0;
      expect_quiet("session while a cancelled read waits");

      peer_request(2'd0, LC_OP_RD_SHARED, 7'd37, LineN4);
      expect_retry_grant("read after the session retry", filled, 7'd37, LineN4,
                         memory_line(LineN4));
    end

    // A new session in the very cycle in which lc_sf cancels a peer read. The
    // read has already given its filter entry back, so the home must close it
    // at once, without a done event and without a retry. A new peer read with
    // the same tracker number then takes the same lowest free entry and must
    // complete, and a later session during a read of that tracker must still
    // close its entry, so that a local read of the line gets its response.
    begin
      line_offset_t filled[3];
      tracker_t cancelled_htn;
      int unsigned limit;
      filled = '{LineV1, LineV2, LineV3};
      fill_busy_set("the cancel cycle", filled, 52, 24);

      // The read's AR leaves in its start cycle, and lc_sf cancels it in the next
      peer_request(2'd0, LC_OP_RD_SHARED, 7'd55, LineV4);
      limit = 400;
      while (!(arvalid && araddr[27:6] == LineV4) && limit != 0) begin
        @(negedge clk);
        limit--;
      end
      if (limit == 0) fail("cancel cycle: the peer read never started");
      cancelled_htn = tracker_t'(dut.u_coh.sf_start.htn);
      @(negedge clk);
      if (!dut.u_coh.sf_cancel_valid) fail("cancel cycle: the peer read was not cancelled");
      session_reset = 1'b1;
      @(negedge clk);
      session_reset = 1'b0;
      expect_quiet("session in the cancel cycle");

      // The victims stay busy, so the new read's entry is the lowest free one
      peer_request(2'd0, LC_OP_RD_SHARED, 7'd55, LineV5);
      expect_grant("read on the cancelled read's entry", 2'd0, 7'd55, LC_RESP_OKAY, LC_GRANT_S,
                   1'b1, memory_line(LineV5));
      if (seen_local.size() != 0 && seen_local[0].htn != cancelled_htn) begin
        fail($sformatf(
             "read on the cancelled read's entry: HTN %0d, the cancelled read had %0d",
             seen_local[0].htn,
             cancelled_htn
             ));
      end
      expect_local_snoop("read on the cancelled read's entry", LC_HOME_SNP_SHARED, LineV5);
      expect_quiet("read on the cancelled read's entry");
      hold_delivery = 1'b0;
      expect_quiet("victims after the cancel cycle");

      peer_request(2'd0, LC_OP_RD_SHARED, 7'd55, LineV6);
      while (seen_local.size() == 0) @(negedge clk);
      session_reset = 1'b1;
      @(negedge clk);
      session_reset = 1'b0;
      expect_local_snoop("session after the cancel cycle", LC_HOME_SNP_SHARED, LineV6);
      expect_quiet("session after the cancel cycle");
      send_local(2'd0, 7'd27, LC_COH_RD_UNIQUE, LineV6);
      expect_peer_snoop("line after the cancel cycle", 2'd0, LC_OP_SNP_INV, LineV6, htn);
      peer_answer(2'd0, htn, LC_OP_SNP_RSP, LC_ANSWER_MISS);
      expect_local("line after the cancel cycle", 7'd27, LC_RESP_OKAY, LC_MESI_E, memory_line(LineV6
                   ));
      expect_quiet("line after the cancel cycle");
    end

    // A local write-back between a peer read's cancel and its retry. The
    // cluster owns the line, the three ways of domain 0 in its set hold peer
    // copies under open local reads, and the peer reads the line. Its AR
    // leaves before the cancel, and the cluster then writes the line back,
    // which reaches memory while the read waits. The retry must read memory
    // again, so the grant carries the written-back data.
    begin
      line_offset_t filled[3];
      int unsigned cancels_before;
      int unsigned limit;
      filled = '{LineY1, LineY2, LineY3};
      send_local(2'd0, 7'd28, LC_COH_RD_UNIQUE, LineY4);
      expect_local("owner before the retry", 7'd28, LC_RESP_OKAY, LC_MESI_E, memory_line(LineY4));
      expect_quiet("owner before the retry");
      fill_busy_set("the write-back retry", filled, 56, 29);

      // The cluster has dropped the line by the time the retry snoops it
      local_answer_of[LineY4] = LC_ANSWER_MISS;
      cancels_before = cancels;
      peer_request(2'd0, LC_OP_RD_SHARED, 7'd59, LineY4);
      limit = 400;
      while (!(arvalid && araddr[27:6] == LineY4) && limit != 0) begin
        @(negedge clk);
        limit--;
      end
      if (limit == 0) fail("write-back retry: the peer read never started");
      local_write_back(2'd0, 2'd3, LineY4, DataV);
      if (cancels == cancels_before) fail("write-back retry: the peer read was not cancelled");
      expect_written("write-back before the retry", LineY4, DataV);
      repeat (40) @(negedge clk);
      if (freed.size() != 1) fail("write-back before the retry: slot not freed once");
      else if (freed.pop_front() != {2'd0, 2'd3}) fail("write-back before the retry: wrong slot");
      if (tx_pkts.size() != 0) fail("write-back before the retry: packet to the peer");
      hold_delivery = 1'b0;

      expect_retry_grant("peer read retried after a write-back", filled, 7'd59, LineY4,
                         memory_read(LineY4));
    end

    // A cancelled peer read whose line is then taken by a local read with its
    // delivery held, so lc_sf refuses the retry in every read cycle of domain
    // 0. A later local read of the domain must start in the next read cycle
    // or the one after, because the retry takes only every other one.
    begin
      line_offset_t filled[3];
      int unsigned cancels_before;
      int unsigned refused_before;
      int unsigned limit;
      filled = '{LineK1, LineK2, LineK3};
      fill_busy_set("the refused retry", filled, 64, 32);
      cancels_before = cancels;
      peer_request(2'd0, LC_OP_RD_SHARED, 7'd67, LineK4);
      wait_cancel("refused retry", cancels_before);
      send_local(2'd0, 7'd35, LC_COH_RD_SHARED, LineK4);
      expect_local("local read of the retry's line", 7'd35, LC_RESP_OKAY, LC_MESI_E,
                   memory_line(LineK4));
      refused_before = refused_retries;
      limit = 400;
      while (refused_retries == refused_before && limit != 0) begin
        @(negedge clk);
        limit--;
      end
      if (refused_retries == refused_before) fail("refused retry: the retry was never refused");
      send_local(2'd0, 7'd36, LC_COH_RD_SHARED, LineK5);
      expect_read_start("local read behind a refused retry", 2'd0, LineK5, 2);
      expect_local("local read behind a refused retry", 7'd36, LC_RESP_OKAY, LC_MESI_E,
                   memory_line(LineK5));
      expect_quiet("local read behind a refused retry");

      hold_delivery = 1'b0;
      expect_retry_grant("retry once its line is free", filled, 7'd67, LineK4,
                         memory_line(LineK4));
    end

    // A peer die reset while a COH_DONE waits for its acknowledgement opens
    // the line at once, because the peer has nothing left to send again
    begin
      int found;
      held_write_back("a write-back before a peer reset", 7'd96, LineReset, DataW, 7'd45, 400,
                      found);
      peer_fresh = 1'b1;
      session_reset = 1'b1;
      @(negedge clk);
      session_reset = 1'b0;
      peer_fresh = 1'b0;
      expect_read_start("read across a peer reset", 2'd0, LineReset, 2);
      if (found >= 0 && confirmations[found].acked) begin
        fail("read across a peer reset: the done packet was acknowledged");
      end
      expect_local("read across a peer reset", 7'd45, LC_RESP_OKAY, LC_MESI_E, DataW);
      expect_quiet("read across a peer reset");
      ack_hold[0] = 1'b0;
    end

    if (errors == 0) $display("TEST PASSED home_coh");
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED home_coh: timeout");
    $finish;
  end

endmodule
