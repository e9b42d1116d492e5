// Home agent
//
// Local requests from lc_trk and requests from the peer wait in per-domain
// queues until a home turn of their domain. In the cycle before turn cycle 0
// we prepare the owner's next read (local and remote in turn), and in the
// cycle before turn cycle 1 its oldest write. The read's AR and the label
// check go out in turn cycle 0, the write's check in turn cycle 1 and its AW
// and W beats three cycles later. The check is announced to lc_label a cycle
// ahead, from the same candidates the preparation takes. A coherent read also
// starts in lc_sf in its read cycle and goes out only if lc_sf takes it.
// Finished operations wait in per-domain response queues and leave on the
// rotation channels.

module lc_home
  import lc_pkg::*;
  import lc_home_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type home_req_t = lc_home_req_t,
    parameter type home_rsp_t = lc_home_rsp_t,
    parameter type tx_pkt_t = lc_tx_pkt_t,
    parameter type rx_pkt_t = lc_rx_pkt_t,
    parameter type label_req_t = lc_label_req_t,
    parameter type label_rsp_t = lc_label_rsp_t,
    parameter type home_snp_t = lc_home_snp_t,
    parameter type home_snp_rsp_t = lc_home_snp_rsp_t,
    parameter type local_wb_t = lc_local_wb_t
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

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned HomeTurns = Cfg.home_turns;
  localparam int unsigned TrackerIndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;
  localparam int unsigned LineBufferEntries = 2 * NumTrackers;
  localparam int unsigned LocalReadDepth = 4;
  localparam int unsigned LocalWriteDepth = 4;
  localparam int unsigned LocalSlotWidth = $clog2(LocalWriteDepth);
  localparam int unsigned ReadResponseDepth = 32;
  localparam int unsigned WriteResponseDepth = 16;
  localparam int unsigned MaxOutstandingWrites = 16;
  localparam int unsigned ReadCycle = 0;
  localparam int unsigned WriteCycle = 1;
  localparam int unsigned ConfigCycle = 3;
  localparam int unsigned WindowBaseBit = WindowOffsetWidth;
  localparam logic [7:0] BurstLength = 8'(LineBeats - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(StrbWidth));

  // verilator lint_off UNUSEDSIGNAL
  // The non-coherent home needs no die number, and only part of the time base
  // and tables.
  logic unused_inputs;
  assign unused_inputs = ^{die_id_i, time_i, tables_i};
  // verilator lint_on UNUSEDSIGNAL

  // Nothing starts before lc_label has swept its tables, because the peer may
  // already send requests during the sweep
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) out_of_reset_q <= 1'b0;
    else out_of_reset_q <= 1'b1;
  end

  assign m_axi_rready_o = out_of_reset_q;
  assign m_axi_bready_o = out_of_reset_q;

  // Calendar of the next cycle
  logic [TurnCycleWidth-1:0] next_turn_cycle;
  logic [TurnIndexWidth-1:0] next_turn;
  domain_t next_owner;
  domain_t owner;
  logic next_owner_ok;

  assign next_turn_cycle = time_i.run ? time_i.turn_cycle + 1'b1 : time_i.turn_cycle;
  always_comb begin
    next_turn = time_i.turn;
    if (time_i.run && (time_i.turn_cycle == TurnCycleWidth'(ConfigCycle))) begin
      next_turn = (time_i.turn == TurnIndexWidth'(HomeTurns - 1)) ? '0 : time_i.turn + 1'b1;
    end
  end
  assign next_owner = tables_i.home_owner[next_turn];

  // Read cycle of the turn, decoded a cycle ahead for the remote list heads
  logic read_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_cycle_q <= 1'b1;
    else read_cycle_q <= next_turn_cycle == TurnCycleWidth'(ReadCycle);
  end

  assign owner = tables_i.home_owner[time_i.turn];
  assign next_owner_ok = {1'b0, next_owner} < (DomainWidth + 1)'(NumDomains);

  // Write arrival order. Only local writes are counted. A remote write takes
  // the count of the local writes that arrived before it, and wins a tie,
  // which also puts it first when both arrive in one cycle.
  order_t [NumDomains-1:0] order_q;
  logic local_write;
  order_t rx_order;
  order_t local_order;

  assign local_write = req_valid_i && req_i.write && req_ready_o[req_i.domain] &&
      ({1'b0, req_i.domain} < (DomainWidth + 1)'(NumDomains));
  assign rx_order = order_q[rx_pkt_i.domain];
  assign local_order = order_q[req_i.domain];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '0;
    end else begin
      for (int d = 0; d < NumDomains; d++) begin
        order_q[d] <= order_q[d] + OrderWidth'(local_write && (req_i.domain == domain_t'(d)));
      end
    end
  end

  // Local queues
  logic [NumDomains-1:0] local_read_valid;
  lc_home_head_t [NumDomains-1:0] local_read_head;
  logic [NumDomains-1:0] local_write_valid;
  lc_home_head_t [NumDomains-1:0] local_write_head;
  logic [NumDomains-1:0][LocalSlotWidth-1:0] local_write_slot;
  logic local_read_pop;
  logic local_write_pop;
  logic local_line_read;
  logic [WriteEntryWidth-1:0] local_line;

  // Remote entries
  logic [NumDomains-1:0] remote_read_valid;
  lc_home_head_t [NumDomains-1:0] remote_read_head;
  logic [NumDomains-1:0] remote_write_valid;
  lc_home_head_t [NumDomains-1:0] remote_write_head;
  logic remote_read_pop;
  logic remote_write_pop;
  logic remote_line_read;
  logic [WriteEntryWidth-1:0] remote_line;

  // Prepared operations
  // verilator lint_off UNUSEDSIGNAL
  // The arrival order only chooses between the write heads.
  logic read_prep_valid_q;
  domain_t read_prep_domain_q;
  logic read_prep_remote_q;
  lc_home_head_t read_prep_head_q;
  logic read_prep_retry_q;
  logic write_prep_valid_q;
  domain_t write_prep_domain_q;
  logic write_prep_remote_q;
  lc_home_head_t write_prep_head_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [LocalSlotWidth-1:0] write_prep_slot_q;
  lc_home_wr_kind_e write_prep_kind_q;

  logic read_ready;
  logic read_start;
  logic read_first;
  logic write_start;

  lc_home_local #(
      .Cfg       (Cfg),
      .home_req_t(home_req_t),
      .ReadDepth (LocalReadDepth),
      .WriteDepth(LocalWriteDepth)
  ) u_local (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_i),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .req_ready_o       (req_ready_o),
      .req_order_i       (local_order),
      .read_valid_o      (local_read_valid),
      .read_head_o       (local_read_head),
      .read_pop_i        (local_read_pop),
      .read_pop_domain_i (read_prep_domain_q),
      .write_valid_o     (local_write_valid),
      .write_head_o      (local_write_head),
      .write_slot_o      (local_write_slot),
      .write_pop_i       (local_write_pop),
      .write_pop_domain_i(write_prep_domain_q),
      .line_read_i       (local_line_read),
      .line_domain_i     (write_prep_domain_q),
      .line_slot_i       (write_prep_slot_q),
      .line_o            (local_line)
  );

  lc_home_remote #(
      .Cfg     (Cfg),
      .rx_pkt_t(rx_pkt_t)
  ) u_remote (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .session_reset_i   (session_reset_i),
      .rx_valid_i        (rx_valid_i),
      .rx_pkt_i          (rx_pkt_i),
      .rx_order_i        (rx_order),
      .read_cycle_i      (read_cycle_q),
      .read_valid_o      (remote_read_valid),
      .read_head_o       (remote_read_head),
      .read_pop_i        (remote_read_pop),
      .read_pop_domain_i (read_prep_domain_q),
      .write_valid_o     (remote_write_valid),
      .write_head_o      (remote_write_head),
      .write_pop_i       (remote_write_pop),
      .write_pop_domain_i(write_prep_domain_q),
      .write_tracker_i   (write_prep_head_q.tracker),
      .line_read_i       (remote_line_read),
      .line_tracker_i    (write_prep_head_q.tracker),
      .line_o            (remote_line)
  );

  // Room for the response and for the memory operation
  logic [NumDomains-1:0][1:0] read_room;
  logic [NumDomains-1:0][1:0] write_room;
  logic [NumDomains-1:0] outstanding_room;
  logic [LineBufferEntries-1:0] line_busy;
  logic [LineBufferEntries-1:0] line_reading;
  logic [NumDomains-1:0] coh_room;
  logic [NumDomains-1:0] coh_clearing;
  logic [(1 << (TrackerWidth + 1))-1:0] coh_dropped;
  logic [NumDomains-1:0] coh_retry_valid;
  lc_home_head_t [NumDomains-1:0] coh_retry_head;

  // Coherent writes that do not come from the queues: local write-backs and
  // the dirty data of open transactions
  logic [NumDomains-1:0] coh_write_valid;
  lc_home_head_t [NumDomains-1:0] coh_write_head;
  lc_home_wr_kind_e [NumDomains-1:0] coh_write_kind;

  // Peer writes held while the home was disabled, and the writes' B
  logic write_done_valid;
  domain_t write_done_domain;
  logic write_done_remote;
  lc_home_done_t write_done;
  lc_home_wr_kind_e write_done_kind;
  logic held_arrive;
  logic held_done;
  logic [NumDomains-1:0] local_wait;

  assign held_arrive = rx_valid_i && ({1'b0, rx_pkt_i.domain} < (DomainWidth + 1)'(NumDomains)) &&
      (rx_pkt_i.pkt.opcode inside {LC_OP_WR, LC_OP_WRITE_BACK});
  assign held_done = write_done_valid && write_done_remote &&
      (write_done_kind inside {LC_HOME_WR_PLAIN, LC_HOME_WR_PEER_WB});

  lc_home_held #(
      .Cfg(Cfg)
  ) u_held (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .home_enable_i   (home_enable_i),
      .session_reset_i (session_reset_i),
      .arrive_i        (held_arrive),
      .arrive_domain_i (rx_pkt_i.domain),
      .arrive_tracker_i(rx_pkt_i.pkt.tracker),
      .done_i          (held_done),
      .done_domain_i   (write_done_domain),
      .done_tracker_i  (write_done.tracker),
      .wait_o          (local_wait)
  );

  // Candidates and the prepared operation of the turn's owner
  logic write_ready;
  logic coh_write_offer;
  logic coh_write_started;

  lc_home_pick #(
      .Cfg           (Cfg),
      .label_req_t   (label_req_t),
      .WriteSlotWidth(LocalSlotWidth)
  ) u_pick (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_done_i         (init_done_i),
      .home_enable_i       (home_enable_i),
      .session_reset_i     (session_reset_i),
      .local_wait_i        (local_wait),
      .next_turn_cycle_i   (next_turn_cycle),
      .next_owner_i        (next_owner),
      .next_owner_ok_i     (next_owner_ok),
      .local_read_valid_i  (local_read_valid),
      .local_read_head_i   (local_read_head),
      .local_write_valid_i (local_write_valid),
      .local_write_head_i  (local_write_head),
      .local_write_slot_i  (local_write_slot),
      .remote_read_valid_i (remote_read_valid),
      .remote_read_head_i  (remote_read_head),
      .remote_write_valid_i(remote_write_valid),
      .remote_write_head_i (remote_write_head),
      .read_room_i         (read_room),
      .write_room_i        (write_room),
      .outstanding_room_i  (outstanding_room),
      .line_busy_i         (line_busy),
      .coh_room_i          (coh_room),
      .coh_clearing_i      (coh_clearing),
      .coh_dropped_i       (coh_dropped),
      .coh_retry_valid_i   (coh_retry_valid),
      .coh_retry_head_i    (coh_retry_head),
      .coh_write_valid_i   (coh_write_valid),
      .coh_write_head_i    (coh_write_head),
      .coh_write_kind_i    (coh_write_kind),
      .recall_hold_valid_i (recall_hold_valid_i),
      .recall_hold_base_i  (recall_hold_base_i),
      .recall_hold_limit_i (recall_hold_limit_i),
      .read_offer_i        (read_ready),
      .write_offer_i       (write_ready),
      .write_started_i     (write_start),
      .read_prep_valid_o   (read_prep_valid_q),
      .read_prep_domain_o  (read_prep_domain_q),
      .read_prep_remote_o  (read_prep_remote_q),
      .read_prep_head_o    (read_prep_head_q),
      .read_prep_retry_o   (read_prep_retry_q),
      .write_prep_valid_o  (write_prep_valid_q),
      .write_prep_domain_o (write_prep_domain_q),
      .write_prep_remote_o (write_prep_remote_q),
      .write_prep_head_o   (write_prep_head_q),
      .write_prep_slot_o   (write_prep_slot_q),
      .write_prep_kind_o   (write_prep_kind_q),
      .label_ahead_valid_o (label_ahead_valid_o),
      .label_ahead_o       (label_ahead_o)
  );

  // Start
  //
  // A coherent read goes out only if lc_sf starts it, so its AR waits for the
  // line search of lc_sf in the same cycle. A retried read sends its AR again
  // but keeps its response place and pops no queue.
  logic ar_hold_q;
  logic write_path_ready;
  logic coh_offer;
  logic coh_started;
  logic coh_write_drop;
  logic plain_write_start;

  assign read_ready = read_prep_valid_q && time_i.run &&
      (time_i.turn_cycle == TurnCycleWidth'(ReadCycle)) && !ar_hold_q &&
      !(read_prep_remote_q && session_reset_i);
  assign coh_offer = read_ready && read_prep_head_q.coh;
  assign read_start = read_ready && (!read_prep_head_q.coh || coh_started);
  assign read_first = read_start && !read_prep_retry_q;
  assign write_ready = write_prep_valid_q && time_i.run &&
      (time_i.turn_cycle == TurnCycleWidth'(WriteCycle)) && write_path_ready &&
      !(write_prep_remote_q && session_reset_i);
  assign coh_write_offer = write_ready && (write_prep_kind_q != LC_HOME_WR_PLAIN);
  assign write_start = write_ready &&
      ((write_prep_kind_q == LC_HOME_WR_PLAIN) || coh_write_started);
  assign plain_write_start = write_start && (write_prep_kind_q == LC_HOME_WR_PLAIN);

  assign local_read_pop = read_first && !read_prep_remote_q;
  assign remote_read_pop = read_first && read_prep_remote_q;
  assign local_write_pop = plain_write_start && !write_prep_remote_q;
  assign remote_write_pop = write_start && write_prep_remote_q;
  assign local_line_read = local_write_pop;
  assign remote_line_read = remote_write_pop;

  // Memory read address channel
  //
  // MEM_BASE is 256 MiB aligned, so the line address is a concatenation.
  logic [MemIdWidth-1:0] ar_hold_id_q;
  line_offset_t ar_hold_line_q;
  logic [2:0] ar_hold_prot_q;
  line_offset_t ar_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q <= '0;
    end else if (read_start && !m_axi_arready_i) begin
      ar_hold_q <= 1'b1;
    end else if (m_axi_arready_i) begin
      ar_hold_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_start) begin
      ar_hold_id_q   <= m_axi_arid_o;
      ar_hold_line_q <= read_prep_head_q.line;
      ar_hold_prot_q <= read_prep_head_q.prot;
    end
  end

  assign ar_line = ar_hold_q ? ar_hold_line_q : read_prep_head_q.line;
  assign m_axi_arvalid_o = read_start || ar_hold_q;
  assign m_axi_arid_o = ar_hold_q ? ar_hold_id_q : {read_prep_remote_q, read_prep_head_q.tracker};
  assign m_axi_araddr_o = {
    tables_i.mem_base[AddrWidth-1:WindowBaseBit],
    ar_line,
    {(WindowBaseBit - LineOffsetWidth) {1'b0}}
  };
  assign m_axi_arlen_o = BurstLength;
  assign m_axi_arsize_o = BurstSize;
  assign m_axi_arburst_o = LC_BURST_INCR;
  assign m_axi_arprot_o = ar_hold_q ? ar_hold_prot_q : read_prep_head_q.prot;

  // Label check, issued with the operation
  always_comb begin
    label_req_o = '0;
    label_req_o.ownership = !write_start && read_prep_head_q.coh &&
        (read_prep_head_q.op inside {LC_COH_RD_UNIQUE, LC_COH_CLEAN_UNIQUE});
    if (write_start) begin
      label_req_o.domain = write_prep_domain_q;
      label_req_o.write  = 1'b1;
      label_req_o.line   = write_prep_head_q.line;
      label_req_o.pid    = write_prep_head_q.pid;
    end else begin
      label_req_o.domain = read_prep_domain_q;
      label_req_o.write  = 1'b0;
      label_req_o.line   = read_prep_head_q.line;
      label_req_o.pid    = read_prep_head_q.pid;
    end
  end

  // The home's own writes (dirty snoop answers and orphaned write-backs) carry
  // no requester partition, so they send no check. They still take the result
  // cycle of the pipe below and are allowed there, which keeps their timing.
  logic own_write;
  assign own_write = write_prep_kind_q inside {LC_HOME_WR_DIRTY, LC_HOME_WR_ORPHAN};
  assign label_req_valid_o = read_start || (write_start && !own_write);

  // Operations waiting for their label result
  logic [LabelLatency-1:0] check_valid_q;
  logic [LabelLatency-1:0] check_write_q;
  logic [LabelLatency-1:0] check_dirty_q;
  logic [LabelLatency-1:0] check_drop_q;
  domain_t [LabelLatency-1:0] check_domain_q;
  logic [LabelLatency-1:0] check_remote_q;
  tracker_t [LabelLatency-1:0] check_tracker_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= '0;
    end else begin
      check_valid_q <= {check_valid_q[LabelLatency-2:0], read_start || write_start};
    end
  end

  always_ff @(posedge clk_i) begin
    check_write_q <= {check_write_q[LabelLatency-2:0], write_start};
    check_drop_q <= {check_drop_q[LabelLatency-2:0], write_start && coh_write_drop};
    check_dirty_q <= {check_dirty_q[LabelLatency-2:0], write_start && own_write};
    check_domain_q <= {check_domain_q[LabelLatency-2:0], label_req_o.domain};
    check_remote_q <= {
      check_remote_q[LabelLatency-2:0], write_start ? write_prep_remote_q : read_prep_remote_q
    };
    check_tracker_q <= {
      check_tracker_q[LabelLatency-2:0],
      write_start ? write_prep_head_q.tracker : read_prep_head_q.tracker
    };
  end

  logic read_result;
  logic write_result;
  assign read_result  = check_valid_q[LabelLatency-1] && !check_write_q[LabelLatency-1];
  assign write_result = check_valid_q[LabelLatency-1] && check_write_q[LabelLatency-1];

  // Our own tables must agree with the requester's, or the request is denied
  logic table_pass;
  logic label_allow;
  logic label_write_allow;

  lc_home_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .die_id_i      (die_id_i),
      .tables_i      (tables_i),
      .read_start_i  (read_start),
      .read_domain_i (read_prep_domain_q),
      .read_head_i   (read_prep_head_q),
      .write_head_i  (write_prep_head_q),
      .write_start_i (write_start),
      .write_plain_i (write_prep_kind_q == LC_HOME_WR_PLAIN),
      .write_domain_i(write_prep_domain_q),
      .result_valid_i(check_valid_q[LabelLatency-1]),
      .label_allow_i (label_rsp_i.allow),
      .pass_o        (table_pass),
      .fault_valid_o (fault_valid_o),
      .fault_o       (fault_o)
  );

  assign label_allow = (label_rsp_i.allow || check_dirty_q[LabelLatency-1]) && table_pass;
  assign label_write_allow = (label_rsp_i.write_allow || check_dirty_q[LabelLatency-1]) &&
      table_pass;

  // Read line buffer
  logic read_done_valid;
  domain_t read_done_domain;
  logic read_done_remote;
  lc_home_done_t read_done;
  logic read_push_valid;
  domain_t read_push_domain;
  logic read_push_remote;
  lc_home_done_t read_push;
  logic fetch;
  logic fetch_remote;
  tracker_t fetch_tracker;
  line_data_t fetch_line;
  logic release_entry;
  logic release_remote;
  tracker_t release_tracker;

  lc_home_rdbuf #(
      .Cfg(Cfg)
  ) u_rdbuf (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .session_reset_i  (session_reset_i),
      .start_i          (read_start),
      .start_retry_i    (read_prep_retry_q),
      .start_remote_i   (read_prep_remote_q),
      .start_tracker_i  (read_prep_head_q.tracker),
      .start_domain_i   (read_prep_domain_q),
      .result_i         (read_result),
      .result_remote_i  (check_remote_q[LabelLatency-1]),
      .result_tracker_i (check_tracker_q[LabelLatency-1]),
      .result_allow_i   (label_allow),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .done_valid_o     (read_done_valid),
      .done_domain_o    (read_done_domain),
      .done_remote_o    (read_done_remote),
      .done_o           (read_done),
      .fetch_i          (fetch),
      .fetch_remote_i   (fetch_remote),
      .fetch_tracker_i  (fetch_tracker),
      .fetch_line_o     (fetch_line),
      .release_i        (release_entry),
      .release_remote_i (release_remote),
      .release_tracker_i(release_tracker),
      .busy_o           (line_busy),
      .reading_o        (line_reading)
  );

  // Write path
  logic [WriteEntryWidth-1:0] coh_line;

  lc_home_wrpath #(
      .Cfg           (Cfg),
      .MaxOutstanding(MaxOutstandingWrites)
  ) u_wrpath (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .session_reset_i(session_reset_i),
      .mem_base_i(tables_i.mem_base),
      .start_i(write_start),
      .start_domain_i(write_prep_domain_q),
      .start_remote_i(write_prep_remote_q),
      .start_tracker_i(write_prep_head_q.tracker),
      .start_line_i(write_prep_head_q.line),
      .start_prot_i(write_prep_head_q.prot),
      .start_kind_i(write_prep_kind_q),
      .ready_o(write_path_ready),
      .room_o(outstanding_room),
      .local_line_i(local_line),
      .remote_line_i(remote_line),
      .coh_line_i(coh_line),
      .result_i(write_result),
      .result_domain_i(check_domain_q[LabelLatency-1]),
      .result_allow_i(label_allow && !check_drop_q[LabelLatency-1]),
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
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .done_valid_o(write_done_valid),
      .done_domain_o(write_done_domain),
      .done_remote_o(write_done_remote),
      .done_o(write_done),
      .done_kind_o(write_done_kind)
  );

  // Response queues and rotation channels
  logic rsp_tx_valid;
  tx_pkt_t rsp_tx_pkt;
  logic [MaxDomains-1:0] rsp_tx_ready;
  logic coh_fetch_select;
  line_data_t coh_fetch_line;

  lc_home_rsp #(
      .Cfg       (Cfg),
      .home_rsp_t(home_rsp_t),
      .tx_pkt_t  (tx_pkt_t),
      .ReadDepth (ReadResponseDepth),
      .WriteDepth(WriteResponseDepth)
  ) u_rsp (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .session_reset_i     (session_reset_i),
      .time_i              (time_i),
      .next_valid_i        (1'b1),
      .next_domain_i       (domain_t'(next_turn_cycle)),
      .read_start_i        (read_first),
      .read_start_domain_i (read_prep_domain_q),
      .read_start_remote_i (read_prep_remote_q),
      .write_start_i       (plain_write_start),
      .write_start_domain_i(write_prep_domain_q),
      .write_start_remote_i(write_prep_remote_q),
      .read_room_o         (read_room),
      .write_room_o        (write_room),
      .read_done_valid_i   (read_push_valid),
      .read_done_domain_i  (read_push_domain),
      .read_done_remote_i  (read_push_remote),
      .read_done_i         (read_push),
      .write_done_valid_i  (write_done_valid && (write_done_kind == LC_HOME_WR_PLAIN)),
      .write_done_domain_i (write_done_domain),
      .write_done_remote_i (write_done_remote),
      .write_done_i        (write_done),
      .fetch_o             (fetch),
      .fetch_remote_o      (fetch_remote),
      .fetch_tracker_o     (fetch_tracker),
      .fetch_line_i        (coh_fetch_select ? coh_fetch_line : fetch_line),
      .release_o           (release_entry),
      .release_remote_o    (release_remote),
      .release_tracker_o   (release_tracker),
      .rsp_valid_o         (rsp_valid_o),
      .rsp_o               (rsp_o),
      .rsp_ready_i         (rsp_ready_i),
      .tx_valid_o          (rsp_tx_valid),
      .tx_pkt_o            (rsp_tx_pkt),
      .tx_ready_i          (rsp_tx_ready)
  );

  // Coherent part
  logic [NumDomains-1:0] coh_tx_ready;
  tx_pkt_t [NumDomains-1:0] coh_tx_pkt;
  logic [NumDomains-1:0] coh_tx_pop;
  logic [NumDomains-1:0] coh_tx_first;

  lc_home_coh #(
      .Cfg           (Cfg),
      .tx_pkt_t      (tx_pkt_t),
      .rx_pkt_t      (rx_pkt_t),
      .home_snp_t    (home_snp_t),
      .home_snp_rsp_t(home_snp_rsp_t),
      .local_wb_t    (local_wb_t)
  ) u_coh (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .time_i                 (time_i),
      .tables_i               (tables_i),
      .session_reset_i        (session_reset_i),
      .peer_fresh_i           (peer_fresh_i),
      .home_enable_i          (home_enable_i),
      .dropped_o              (coh_dropped),
      .offer_i                (coh_offer),
      .offer_domain_i         (read_prep_domain_q),
      .offer_remote_i         (read_prep_remote_q),
      .offer_head_i           (read_prep_head_q),
      .offer_retry_i          (read_prep_retry_q),
      .line_reading_i         (line_reading),
      .retry_valid_o          (coh_retry_valid),
      .retry_head_o           (coh_retry_head),
      .started_o              (coh_started),
      .room_o                 (coh_room),
      .clearing_o             (coh_clearing),
      .write_offer_i          (coh_write_offer),
      .write_domain_i         (write_prep_domain_q),
      .write_kind_i           (write_prep_kind_q),
      .write_head_i           (write_prep_head_q),
      .write_started_o        (coh_write_started),
      .write_drop_o           (coh_write_drop),
      .write_valid_o          (coh_write_valid),
      .write_head_o           (coh_write_head),
      .write_kind_o           (coh_write_kind),
      .write_line_o           (coh_line),
      .write_done_valid_i     (write_done_valid && (write_done_kind != LC_HOME_WR_PLAIN)),
      .write_done_domain_i    (write_done_domain),
      .write_done_kind_i      (write_done_kind),
      .write_done_i           (write_done),
      .fetch_i                (fetch),
      .fetch_remote_i         (fetch_remote),
      .fetch_tracker_i        (fetch_tracker),
      .fetch_select_o         (coh_fetch_select),
      .fetch_line_o           (coh_fetch_line),
      .label_allow_i          (label_allow),
      .label_write_allow_i    (label_write_allow),
      .done_valid_i           (read_done_valid),
      .done_domain_i          (read_done_domain),
      .done_remote_i          (read_done_remote),
      .done_i                 (read_done),
      .push_valid_o           (read_push_valid),
      .push_domain_o          (read_push_domain),
      .push_remote_o          (read_push_remote),
      .push_o                 (read_push),
      .release_i              (release_entry),
      .release_remote_i       (release_remote),
      .release_tracker_i      (release_tracker),
      .home_snp_valid_o       (home_snp_valid_o),
      .home_snp_o             (home_snp_o),
      .home_snp_rsp_valid_i   (home_snp_rsp_valid_i),
      .home_snp_rsp_i         (home_snp_rsp_i),
      .local_wb_valid_i       (local_wb_valid_i),
      .local_wb_i             (local_wb_i),
      .local_wb_free_valid_o  (local_wb_free_valid_o),
      .local_wb_free_domain_o (local_wb_free_domain_o),
      .local_wb_free_slot_o   (local_wb_free_slot_o),
      .coh_delivered_valid_i  (coh_delivered_valid_i),
      .coh_delivered_domain_i (coh_delivered_domain_i),
      .coh_delivered_tracker_i(coh_delivered_tracker_i),
      .rx_valid_i             (rx_valid_i),
      .rx_pkt_i               (rx_pkt_i),
      .tx_ready_o             (coh_tx_ready),
      .tx_pkt_o               (coh_tx_pkt),
      .tx_pop_i               (coh_tx_pop),
      .tx_first_o             (coh_tx_first),
      .sf_drained_o           (sf_drained_o),
      .recall_offer_i         (recall_offer_i),
      .recall_line_i          (recall_line_i),
      .recall_started_o       (recall_started_o),
      .recall_open_o          (recall_open_o),
      .region_walk_i          (region_walk_i),
      .region_find_o          (region_find_o),
      .rply_store_valid_i     (rply_store_valid_i),
      .rply_store_domain_i    (rply_store_domain_i),
      .rply_store_seq_i       (rply_store_seq_i),
      .rply_store_beat_i      (rply_store_beat_i),
      .rply_store_data_i      (rply_store_data_i),
      .rply_oldest_seq_i      (rply_oldest_seq_i),
      .rply_next_seq_i        (rply_next_seq_i)
  );

  // Peer snoops take the domain's rotation cycle when no response is offered,
  // or ahead of the response during a run of snoops or right after a data
  // response, so that the snoop rides in that response's data slot. A
  // response held back that way is offered again in a later rotation cycle.
  // A run of snoops does not go ahead of a data response, because its header
  // slot would cost the domain a slot while the snoops could ride in grants.
  domain_t rotation_domain;
  logic coh_tx_valid;
  logic coh_tx_first_now;
  logic rsp_tx_send;
  logic [NumDomains-1:0] after_data_q;

  assign rotation_domain = domain_t'(time_i.turn_cycle);
  assign coh_tx_first_now = time_i.run &&
      ({1'b0, rotation_domain} < (DomainWidth + 1)'(NumDomains)) &&
      ((coh_tx_first[rotation_domain] && !(rsp_tx_valid && rsp_tx_pkt.has_data)) ||
       after_data_q[rotation_domain]) &&
      coh_tx_ready[rotation_domain];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_data_q <= '0;
    end else begin
      for (int d = 0; d < NumDomains; d++) begin
        if (rsp_tx_send && rotation_domain == domain_t'(d) && tx_ready_i[d]) begin
          after_data_q[d] <= rsp_tx_pkt.has_data;
        end else if (coh_tx_pop[d]) begin
          after_data_q[d] <= 1'b0;
        end
      end
    end
  end
  assign rsp_tx_send = rsp_tx_valid && !coh_tx_first_now;

  always_comb begin
    rsp_tx_ready = tx_ready_i;
    if (coh_tx_first_now) rsp_tx_ready[rotation_domain] = 1'b0;
  end

  assign coh_tx_valid = !rsp_tx_send && time_i.run &&
      ({1'b0, rotation_domain} < (DomainWidth + 1)'(NumDomains)) && coh_tx_ready[rotation_domain];

  always_comb begin
    coh_tx_pop = '0;
    coh_tx_pop[rotation_domain] = coh_tx_valid && tx_ready_i[rotation_domain];
  end

  assign tx_valid_o = rsp_tx_send || coh_tx_valid;
  assign tx_pkt_o   = rsp_tx_send ? rsp_tx_pkt : coh_tx_pkt[rotation_domain];

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  // Memory ready rule
  a_arready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid_o |-> m_axi_arready_i)
  else $error("lc_home: memory dropped ARREADY");

  a_ready_out_of_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_of_reset_q |-> m_axi_rready_o && m_axi_bready_o)
  else $error("lc_home: RREADY or BREADY low out of reset");

  // One read and one write per turn, of the owner only
  a_read_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_start |-> time_i.run && (time_i.turn_cycle == TurnCycleWidth'(ReadCycle)) &&
          (read_prep_domain_q == owner) && init_done_i)
  else $error("lc_home: read started outside a read cycle of its domain");

  a_write_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_start |-> time_i.run && (time_i.turn_cycle == TurnCycleWidth'(WriteCycle)) &&
          (write_prep_domain_q == owner) && init_done_i)
  else $error("lc_home: write started outside a write cycle of its domain");

  a_read_cycle_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_cycle_q == (time_i.turn_cycle == TurnCycleWidth'(ReadCycle)))
  else $error("lc_home: read cycle decoded ahead differs from the frame time");

  a_ar_with_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o && m_axi_arready_i && !ar_hold_q |-> read_start)
  else $error("lc_home: AR without a read start");

  a_aw_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_start |-> ##LabelLatency m_axi_awvalid_o &&
          (m_axi_awid_o == MemIdWidth'($past(
      write_prep_domain_q, LabelLatency
  ))))
  else $error("lc_home: AW not LabelLatency cycles after its write started");

  // Checks never use the configuration cycle
  a_no_check_in_config :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      label_req_valid_o |-> time_i.turn_cycle != TurnCycleWidth'(ConfigCycle))
  else $error("lc_home: label check in the configuration cycle");

  // Label result exactly LabelLatency cycles after the check
  // Every check was announced in the cycle before
  label_req_t label_ahead_q;
  logic label_ahead_valid_q;

  always_ff @(posedge clk_i) begin
    label_ahead_q <= label_ahead_o;
    label_ahead_valid_q <= label_ahead_valid_o;
  end

  a_label_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      label_req_valid_o |-> label_ahead_valid_q && (label_req_o == label_ahead_q))
  else $error("lc_home: label check not announced a cycle ahead");

  a_label_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (check_valid_q[LabelLatency-1] && !check_dirty_q[LabelLatency-1]) == label_rsp_valid_i)
  else $error("lc_home: label result not LabelLatency cycles after its check");

  // Outstanding reads fit the line buffer, one per ID. A retry issues its AR
  // again on the entry it holds, after the first AR's data is back.
  a_read_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_first |-> !line_busy[{
    read_prep_remote_q, read_prep_head_q.tracker[TrackerIndexWidth-1:0]
  }])
  else $error("lc_home: read issued on an ID already outstanding");

  a_retry_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_start && read_prep_retry_q |-> read_prep_remote_q &&
          line_busy[{read_prep_remote_q, read_prep_head_q.tracker[TrackerIndexWidth-1:0]}] &&
          !line_reading[{read_prep_remote_q, read_prep_head_q.tracker[TrackerIndexWidth-1:0]}])
  else $error("lc_home: retried read issued while its first AR is outstanding");

  a_write_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_start |-> outstanding_room[write_prep_domain_q])
  else $error("lc_home: more than 16 writes outstanding in a domain");

  a_mem_base_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_arvalid_o || m_axi_awvalid_o |-> tables_i.mem_base[WindowBaseBit-1:0] == '0)
  else $error("lc_home: MEM_BASE not 256 MiB aligned");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
