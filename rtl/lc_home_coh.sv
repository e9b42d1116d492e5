// Coherent home: snoop filter, snoops, coherent writes and the hold-back of
// coherent responses
//
// A coherent read starts like any read of the home turn, through lc_sf in the
// same cycle, and lc_sf hands back its snoops and grant three cycles later.
// We send local snoops to the port and peer snoops into the domain's transmit
// queue, keep the read's line buffer entry as its place, and release its
// finished response to the response queues only once every snoop of the
// transaction has been answered. Write-backs and the dirty data of snoop
// answers go through the home's write path in turn cycle 1, and peer evicts
// start here in turn cycle 2.

module lc_home_coh
  import lc_pkg::*;
  import lc_home_pkg::*;
  import lc_sf_pkg::lc_sf_req_t;
  import lc_sf_pkg::lc_sf_start_t;
  import lc_sf_pkg::lc_sf_cancel_t;
  import lc_sf_pkg::lc_sf_label_t;
  import lc_sf_pkg::lc_sf_act_t;
  import lc_sf_pkg::lc_sf_event_t;
  import lc_sf_pkg::lc_sf_hold_t;
  import lc_sf_pkg::lc_sf_query_t;
  import lc_sf_pkg::lc_sf_entry_t;
  import lc_sf_pkg::lc_sf_back_inv_t;
  import lc_sf_pkg::lc_sf_fields_t;
  import lc_sf_pkg::hold_slot_t;
  import lc_sf_pkg::htn_t;
  import lc_sf_pkg::SfEntries;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type tx_pkt_t = lc_tx_pkt_t,
    parameter type rx_pkt_t = lc_rx_pkt_t,
    parameter type home_snp_t = lc_home_snp_t,
    parameter type home_snp_rsp_t = lc_home_snp_rsp_t,
    parameter type local_wb_t = lc_local_wb_t,
    localparam int unsigned NumDomains = Cfg.num_domains,
    localparam int unsigned IdWidth = TrackerWidth + 1,
    localparam int unsigned LocalSlotWidth = $clog2(LocalWriteBackSlots),
    localparam int unsigned LineBufferEntries = 2 * Cfg.num_trackers
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input lc_time_t time_i,
    input lc_tables_t tables_i,
    input logic session_reset_i,
    input logic peer_fresh_i,
    input logic home_enable_i,
    output logic [(1 << IdWidth)-1:0] dropped_o,

    // Coherent read offered in a read cycle, started in the same cycle
    input  logic                                  offer_i,
    input  domain_t                               offer_domain_i,
    input  logic                                  offer_remote_i,
    input  lc_home_head_t                         offer_head_i,
    input  logic                                  offer_retry_i,
    input  logic          [LineBufferEntries-1:0] line_reading_i,
    output logic          [       NumDomains-1:0] retry_valid_o,
    output lc_home_head_t [       NumDomains-1:0] retry_head_o,
    output logic                                  started_o,
    output logic          [       NumDomains-1:0] room_o,
    output logic          [       NumDomains-1:0] clearing_o,

    // Coherent write offered in a write cycle, started in the same cycle
    input  logic                                   write_offer_i,
    input  domain_t                                write_domain_i,
    input  lc_home_wr_kind_e                       write_kind_i,
    input  lc_home_head_t                          write_head_i,
    output logic                                   write_started_o,
    output logic                                   write_drop_o,
    output logic             [     NumDomains-1:0] write_valid_o,
    output lc_home_head_t    [     NumDomains-1:0] write_head_o,
    output lc_home_wr_kind_e [     NumDomains-1:0] write_kind_o,
    output logic             [WriteEntryWidth-1:0] write_line_o,

    // Completed coherent writes
    input logic             write_done_valid_i,
    input domain_t          write_done_domain_i,
    input lc_home_wr_kind_e write_done_kind_i,
    input lc_home_done_t    write_done_i,

    // Line read for a response, replaced by snoop data where that was dirty
    input  logic       fetch_i,
    input  logic       fetch_remote_i,
    input  tracker_t   fetch_tracker_i,
    output logic       fetch_select_o,
    output line_data_t fetch_line_o,

    // Label result of the check started three cycles earlier
    input logic label_allow_i,
    input logic label_write_allow_i,

    // Finished reads from the line buffer, and what goes on to the queues
    input  logic          done_valid_i,
    input  domain_t       done_domain_i,
    input  logic          done_remote_i,
    input  lc_home_done_t done_i,
    output logic          push_valid_o,
    output domain_t       push_domain_o,
    output logic          push_remote_o,
    output lc_home_done_t push_o,

    // Line buffer entry released when its response leaves
    input logic     release_i,
    input logic     release_remote_i,
    input tracker_t release_tracker_i,

    // Local snoops, port side
    output logic          home_snp_valid_o,
    output home_snp_t     home_snp_o,
    input  logic          home_snp_rsp_valid_i,
    input  home_snp_rsp_t home_snp_rsp_i,

    // Local write-backs, port side
    input  logic                           local_wb_valid_i,
    input  local_wb_t                      local_wb_i,
    output logic                           local_wb_free_valid_o,
    output domain_t                        local_wb_free_domain_o,
    output logic      [LocalSlotWidth-1:0] local_wb_free_slot_o,

    // Local response delivered to the cluster
    input logic     coh_delivered_valid_i,
    input domain_t  coh_delivered_domain_i,
    input tracker_t coh_delivered_tracker_i,

    // Packets from the peer, and coherent packets to it
    input  logic                     rx_valid_i,
    input  rx_pkt_t                  rx_pkt_i,
    output logic    [NumDomains-1:0] tx_ready_o,
    output tx_pkt_t [NumDomains-1:0] tx_pkt_o,
    input  logic    [NumDomains-1:0] tx_pop_i,
    output logic    [NumDomains-1:0] tx_first_o,

    // Filter ways drained for a handover
    output logic [MaxWays-1:0] sf_drained_o,

    // Page recall line starts, offered in turn cycle 2 of their domain
    input  logic         recall_offer_i,
    input  line_offset_t recall_line_i,
    output logic         recall_started_o,
    output logic         recall_open_o,

    // Region recall walk of the filter
    input  lc_sf_pkg::lc_sf_region_walk_t region_walk_i,
    output lc_sf_pkg::lc_sf_region_find_t region_find_o,

    // Fresh slots stored in the replay buffer and the replay windows, for the
    // acknowledgement of our confirmations to the peer
    input logic                         rply_store_valid_i,
    input domain_t                      rply_store_domain_i,
    input seq_t                         rply_store_seq_i,
    input logic    [BeatIndexWidth-1:0] rply_store_beat_i,
    input logic    [     DataWidth-1:0] rply_store_data_i,
    input seq_t    [    MaxDomains-1:0] rply_oldest_seq_i,
    input seq_t    [    MaxDomains-1:0] rply_next_seq_i
);

  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned TrackerIndexWidth = $clog2(NumTrackers);
  localparam int unsigned AnswerAddrWidth = $clog2(MaxDomains * SfEntries);
  localparam int unsigned NoMemoryCycle = 2;
  localparam int unsigned EventPorts = 9;

  typedef logic [TrackerIndexWidth-1:0] tracker_index_t;

  // verilator lint_off UNUSEDSIGNAL
  // Heads carry fields that only the queues and the label check use
  logic unused_inputs;
  assign unused_inputs = ^{offer_head_i.order, offer_head_i.coh, write_head_i, write_done_i};
  // verilator lint_on UNUSEDSIGNAL

  function automatic lc_sf_pkg::lc_sf_op_e op_of(input lc_coh_op_e op);
    unique case (op)
      LC_COH_RD_UNIQUE: return lc_sf_pkg::LC_SF_OP_READ_UNIQUE;
      LC_COH_CLEAN_UNIQUE: return lc_sf_pkg::LC_SF_OP_CLEAN_UNIQUE;
      default: return lc_sf_pkg::LC_SF_OP_READ_SHARED;
    endcase
  endfunction

  // Received packets
  // verilator lint_off UNUSEDSIGNAL
  // Reserved body bits are zero and ignored.
  lc_req_body_t rx_body;
  // verilator lint_on UNUSEDSIGNAL
  logic rx_domain_ok;
  logic rx_evict;
  logic rx_write_back;
  logic rx_orphan;

  assign rx_body = lc_req_body_t'(rx_pkt_i.pkt.body);
  assign rx_domain_ok = {1'b0, rx_pkt_i.domain} < (DomainWidth + 1)'(NumDomains);
  assign rx_evict = rx_valid_i && rx_domain_ok && (rx_pkt_i.pkt.opcode == LC_OP_EVICT);
  assign rx_write_back = rx_valid_i && rx_domain_ok && (rx_pkt_i.pkt.opcode == LC_OP_WRITE_BACK);
  assign rx_orphan = rx_valid_i && rx_domain_ok && (rx_pkt_i.pkt.opcode == LC_OP_ORPHAN_WB);

  // Releases of a reset peer start as local ones, without the filter
  logic [NumTrackers-1:0] old_peer;
  tracker_index_t write_tracker;

  assign write_tracker = tracker_index_t'(write_head_i.tracker);

  // Recovery mode and the snoops lost with a reset peer
  logic peer_reset;
  logic sweep_start;
  logic [MaxDomains-1:0] recovery;
  logic lost_miss;
  domain_t lost_miss_domain;
  htn_t lost_miss_htn;

  // Peer evicts wait per domain for turn cycle 2
  domain_t owner;
  logic [NumDomains-1:0] evict_valid;
  tracker_t [NumDomains-1:0] evict_head;
  line_offset_t evict_line_q[NumTrackers];
  logic evict_offer;
  logic recall_offer;
  logic [NumDomains-1:0] evict_turn_q;

  assign owner = tables_i.home_owner[time_i.turn];

  for (genvar d = 0; d < NumDomains; d++) begin : g_evict_queue
    logic push;
    logic pop;
    logic empty;
    logic unused_full;

    assign push = rx_evict && (rx_pkt_i.domain == domain_t'(d));
    assign pop  = evict_offer && started_o && (owner == domain_t'(d));

    lc_home_fifo #(
        .Width(TrackerWidth),
        .Depth(NumTrackers)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (push),
        .push_data_i(rx_pkt_i.pkt.tracker),
        .pop_i      (pop),
        .head_o     (evict_head[d]),
        .empty_o    (empty),
        .full_o     (unused_full)
    );

    assign evict_valid[d] = !empty && home_enable_i;
  end

  always_ff @(posedge clk_i) begin
    if (rx_evict) evict_line_q[tracker_index_t'(rx_pkt_i.pkt.tracker)] <= rx_body.line;
  end

  assign evict_offer = time_i.run && (time_i.turn_cycle == TurnCycleWidth'(NoMemoryCycle)) &&
      ({1'b0, owner} < (DomainWidth + 1)'(NumDomains)) && evict_valid[owner] && !recall_offer;

  // Recall line starts take turn cycle 2 in turn with waiting peer evicts
  assign recall_offer = recall_offer_i && ({1'b0, owner} < (DomainWidth + 1)'(NumDomains)) &&
      room_o[owner] && !(evict_valid[owner] && evict_turn_q[owner]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_turn_q <= '0;
    end else if (recall_offer) begin
      evict_turn_q[owner] <= 1'b1;
    end else if (evict_offer) begin
      evict_turn_q[owner] <= 1'b0;
    end
  end

  // Snoop filter
  lc_sf_req_t sf_req;
  lc_sf_start_t sf_start;
  logic sf_cancel_valid;
  lc_sf_cancel_t sf_cancel;
  lc_sf_label_t sf_label;
  logic act_valid;
  lc_sf_act_t act;
  logic [MaxDomains-1:0] drain_room;
  logic [EventPorts-1:0] event_valid;
  lc_sf_event_t [EventPorts-1:0] events;
  logic [1:0] hold_valid;
  lc_sf_hold_t [1:0] holds;
  logic [1:0] release_valid;
  hold_slot_t [1:0] release_slots;
  domain_t [1:0] query_domain;
  line_offset_t [1:0] query_line;
  lc_sf_query_t [1:0] query;
  lc_sf_entry_t [MaxDomains-1:0][SfEntries-1:0] entries;
  lc_sf_fields_t sf_fields;
  logic [MaxDomains-1:0] back_inv_valid;
  lc_sf_back_inv_t [MaxDomains-1:0] back_inv;
  logic [MaxDomains-1:0] back_inv_take;
  logic sf_init_done;
  logic [MaxDomains-1:0] sweep_busy;
  logic [MaxDomains-1:0][SfEntries-1:0] confirmed;

  // One request port, used by reads in turn cycle 0, writes in 1 and evicts in 2
  always_comb begin
    sf_req = '0;
    if (write_offer_i) begin
      sf_req.domain = write_domain_i;
      sf_req.line = write_head_i.line;
      sf_req.id = {write_kind_i == LC_HOME_WR_PEER_WB, write_head_i.tracker};
      sf_req.htn = htn_t'(write_head_i.tracker);
      sf_req.after_peer = write_kind_i == LC_HOME_WR_LOCAL_WB;
      if (write_kind_i == LC_HOME_WR_DIRTY) begin
        sf_req.op = lc_sf_pkg::LC_SF_OP_DIRTY_WRITE;
        sf_req.source = lc_sf_pkg::LC_SF_SRC_LOCAL;
      end else begin
        sf_req.op = lc_sf_pkg::LC_SF_OP_WRITE_BACK;
        sf_req.source = (write_kind_i == LC_HOME_WR_PEER_WB) ? lc_sf_pkg::LC_SF_SRC_PEER :
            lc_sf_pkg::LC_SF_SRC_LOCAL;
      end
      if (write_kind_i == LC_HOME_WR_ORPHAN) sf_req.source = lc_sf_pkg::LC_SF_SRC_ORPHAN;
      if ((write_kind_i == LC_HOME_WR_PEER_WB) && old_peer[write_tracker]) begin
        sf_req.source = lc_sf_pkg::LC_SF_SRC_LOCAL;
      end
    end else if (evict_offer) begin
      sf_req.domain = owner;
      sf_req.op = lc_sf_pkg::LC_SF_OP_EVICT;
      sf_req.source = old_peer[tracker_index_t'(evict_head[owner])] ? lc_sf_pkg::LC_SF_SRC_LOCAL :
          lc_sf_pkg::LC_SF_SRC_PEER;
      sf_req.line = evict_line_q[tracker_index_t'(evict_head[owner])];
      sf_req.id = {1'b1, evict_head[owner]};
    end else if (recall_offer) begin
      sf_req.domain = owner;
      sf_req.op = lc_sf_pkg::LC_SF_OP_RECALL;
      sf_req.source = lc_sf_pkg::LC_SF_SRC_LOCAL;
      sf_req.line = recall_line_i;
    end else begin
      sf_req.domain = offer_domain_i;
      sf_req.op = op_of(offer_head_i.op);
      sf_req.source = offer_remote_i ? lc_sf_pkg::LC_SF_SRC_PEER : lc_sf_pkg::LC_SF_SRC_LOCAL;
      sf_req.line = offer_head_i.line;
      sf_req.id = {offer_remote_i, offer_head_i.tracker};
    end
  end

  assign sf_label.allow = label_allow_i;
  assign sf_label.write_allow = label_write_allow_i;

  lc_sf #(
      .Cfg          (Cfg),
      .EventPorts   (EventPorts),
      .AnswerBuffers(AnswerBuffers)
  ) u_sf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .tables_i        (tables_i),
      .recovery_i      (recovery),
      .init_done_o     (sf_init_done),
      .sweep_start_i   ({MaxDomains{sweep_start}}),
      .sweep_busy_o    (sweep_busy),
      .drained_o       (sf_drained_o),
      .drain_room_i    (drain_room),
      .region_walk_i   (region_walk_i),
      .region_find_o   (region_find_o),
      .req_valid_i     (offer_i || write_offer_i || evict_offer || recall_offer),
      .req_i           (sf_req),
      .start_o         (sf_start),
      .cancel_valid_o  (sf_cancel_valid),
      .cancel_o        (sf_cancel),
      .label_i         (sf_label),
      .act_valid_o     (act_valid),
      .act_o           (act),
      .back_inv_valid_o(back_inv_valid),
      .back_inv_o      (back_inv),
      .back_inv_take_i (back_inv_take),
      .event_valid_i   (event_valid),
      .event_i         (events),
      .confirmed_i     (confirmed),
      .hold_valid_i    (hold_valid),
      .hold_i          (holds),
      .release_valid_i (release_valid),
      .release_slot_i  (release_slots),
      .query_domain_i  (query_domain),
      .query_line_i    (query_line),
      .query_o         (query),
      .entry_o         (entries),
      .fields_o        (sf_fields)
  );

  assign started_o = sf_start.started;
  assign write_started_o = sf_start.started;
  assign recall_started_o = recall_offer && sf_start.started;

  // Open recall transactions, for the end of the recall
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recall_open_o <= 1'b0;
    end else begin
      recall_open_o <= 1'b0;
      for (int d = 0; d < MaxDomains; d++) begin
        for (int h = 0; h < SfEntries; h++) begin
          if (entries[d][h].valid && (entries[d][h].kind == lc_sf_pkg::LC_SF_KIND_RECALL)) begin
            recall_open_o <= 1'b1;
          end
        end
      end
    end
  end

  // Peer coherent requests wait while their domain's filter clearing runs
  assign clearing_o = sweep_busy[NumDomains-1:0];

  // verilator lint_off UNUSEDSIGNAL
  // Only parts of the start and action records are used here
  logic unused_sf;
  assign unused_sf = ^{sf_init_done, sweep_busy, sf_cancel, sf_start, act};
  // verilator lint_on UNUSEDSIGNAL

  // Actions of stage 3
  logic act_read;
  logic act_evict;
  logic act_local_snoop;
  logic act_peer_snoop;

  assign act_read = act_valid && (act.op inside {
    lc_sf_pkg::LC_SF_OP_READ_SHARED, lc_sf_pkg::LC_SF_OP_READ_UNIQUE,
    lc_sf_pkg::LC_SF_OP_CLEAN_UNIQUE
  });
  assign act_evict = act_valid && (act.op == lc_sf_pkg::LC_SF_OP_EVICT);
  assign act_local_snoop = act_valid && (act.snoop_local != lc_sf_pkg::LC_SF_SNP_NONE);
  assign act_peer_snoop = act_valid &&
      ((act.snoop_peer != lc_sf_pkg::LC_SF_SNP_NONE) || act.victim);

  // Snoops and answers
  logic [MaxDomains-1:0][SfEntries-1:0] peer_snoop_flags;
  logic [NumDomains-1:0] snoop_push;
  lc_pkt_t [NumDomains-1:0] snoop_pkt;
  logic local_answer;
  domain_t local_answer_domain;
  htn_t local_answer_htn;
  logic local_answer_dirty;
  logic local_answer_miss;
  logic rx_answer;
  logic peer_answer;
  domain_t peer_answer_domain;
  htn_t peer_answer_htn;
  logic peer_answer_dirty;
  logic peer_answer_miss;

  always_comb begin
    for (int d = 0; d < MaxDomains; d++) begin
      for (int e = 0; e < SfEntries; e++) peer_snoop_flags[d][e] = entries[d][e].peer_snoop;
    end
  end

  lc_home_coh_snoop #(
      .Cfg           (Cfg),
      .rx_pkt_t      (rx_pkt_t),
      .home_snp_t    (home_snp_t),
      .home_snp_rsp_t(home_snp_rsp_t)
  ) u_snoop (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .peer_reset_i         (peer_reset),
      .act_i                (act),
      .act_local_snoop_i    (act_local_snoop),
      .act_peer_snoop_i     (act_peer_snoop),
      .back_inv_valid_i     (back_inv_valid),
      .back_inv_i           (back_inv),
      .back_inv_take_o      (back_inv_take),
      .home_snp_valid_o     (home_snp_valid_o),
      .home_snp_o           (home_snp_o),
      .home_snp_rsp_valid_i (home_snp_rsp_valid_i),
      .home_snp_rsp_i       (home_snp_rsp_i),
      .snoop_push_o         (snoop_push),
      .snoop_pkt_o          (snoop_pkt),
      .room_o               (room_o),
      .drain_room_o         (drain_room),
      .rx_valid_i           (rx_valid_i),
      .rx_pkt_i             (rx_pkt_i),
      .rx_domain_ok_i       (rx_domain_ok),
      .peer_snoop_i         (peer_snoop_flags),
      .fields_i             (sf_fields),
      .lost_miss_i          (lost_miss),
      .lost_miss_domain_i   (lost_miss_domain),
      .lost_miss_htn_i      (lost_miss_htn),
      .local_answer_o       (local_answer),
      .local_answer_domain_o(local_answer_domain),
      .local_answer_htn_o   (local_answer_htn),
      .local_answer_dirty_o (local_answer_dirty),
      .local_answer_miss_o  (local_answer_miss),
      .rx_answer_o          (rx_answer),
      .peer_answer_o        (peer_answer),
      .peer_answer_domain_o (peer_answer_domain),
      .peer_answer_htn_o    (peer_answer_htn),
      .peer_answer_dirty_o  (peer_answer_dirty),
      .peer_answer_miss_o   (peer_answer_miss)
  );

  // Recovery mode and stand-in misses
  logic answer_busy;

  lc_home_recover #(
      .Cfg     (Cfg),
      .rx_pkt_t(rx_pkt_t)
  ) u_recover (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .session_reset_i    (session_reset_i),
      .peer_fresh_i       (peer_fresh_i),
      .rx_valid_i         (rx_valid_i),
      .rx_pkt_i           (rx_pkt_i),
      .peer_reset_o       (peer_reset),
      .sweep_start_o      (sweep_start),
      .recovery_o         (recovery),
      .peer_snoop_i       (peer_snoop_flags),
      .snoop_sent_i       (act_peer_snoop),
      .snoop_sent_domain_i(act.domain),
      .snoop_sent_htn_i   (act.victim ? act.victim_htn : act.htn),
      .answer_busy_i      (answer_busy),
      .miss_valid_o       (lost_miss),
      .miss_domain_o      (lost_miss_domain),
      .miss_htn_o         (lost_miss_htn)
  );

  // Write-back store
  logic local_merge;
  logic peer_merge;
  logic orphan_take;
  logic local_direct;
  logic peer_direct;
  line_data_t local_merge_line;
  line_data_t peer_merge_line;
  line_data_t orphan_merge_line;
  line_data_t dirty_line;
  htn_t write_done_htn;
  logic answer_written;
  logic wb_return;
  logic evict_return;

  lc_home_coh_wb #(
      .Cfg       (Cfg),
      .rx_pkt_t  (rx_pkt_t),
      .local_wb_t(local_wb_t)
  ) u_wb (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .home_enable_i         (home_enable_i),
      .peer_reset_i          (peer_reset),
      .rx_write_back_i       (rx_write_back),
      .rx_evict_i            (rx_evict),
      .rx_orphan_i           (rx_orphan),
      .rx_pkt_i              (rx_pkt_i),
      .rx_line_i             (rx_body.line),
      .local_wb_valid_i      (local_wb_valid_i),
      .local_wb_i            (local_wb_i),
      .local_wb_free_valid_o (local_wb_free_valid_o),
      .local_wb_free_domain_o(local_wb_free_domain_o),
      .local_wb_free_slot_o  (local_wb_free_slot_o),
      .local_answer_miss_i   (local_answer_miss),
      .local_answer_domain_i (local_answer_domain),
      .local_answer_i        (local_answer),
      .peer_answer_i         (peer_answer),
      .peer_answer_miss_i    (peer_answer_miss),
      .peer_answer_dirty_i   (peer_answer_dirty),
      .rx_answer_i           (rx_answer),
      .query_i               (query),
      .local_merge_o         (local_merge),
      .peer_merge_o          (peer_merge),
      .orphan_take_o         (orphan_take),
      .local_direct_o        (local_direct),
      .peer_direct_o         (peer_direct),
      .local_merge_line_o    (local_merge_line),
      .peer_merge_line_o     (peer_merge_line),
      .orphan_merge_line_o   (orphan_merge_line),
      .write_offer_i         (write_offer_i),
      .write_domain_i        (write_domain_i),
      .write_kind_i          (write_kind_i),
      .write_head_i          (write_head_i),
      .started_i             (sf_start.started),
      .start_htn_i           (sf_start.htn),
      .write_drop_o          (write_drop_o),
      .write_valid_o         (write_valid_o),
      .write_head_o          (write_head_o),
      .write_kind_o          (write_kind_o),
      .dirty_line_i          (dirty_line),
      .write_line_o          (write_line_o),
      .write_done_valid_i    (write_done_valid_i),
      .write_done_domain_i   (write_done_domain_i),
      .write_done_kind_i     (write_done_kind_i),
      .write_done_i          (write_done_i),
      .write_done_htn_o      (write_done_htn),
      .answer_written_o      (answer_written),
      .entries_i             (entries),
      .fields_i              (sf_fields),
      .act_evict_i           (act_evict),
      .act_tracker_i         (act.id[TrackerWidth-1:0]),
      .hold_valid_o          (hold_valid),
      .holds_o               (holds),
      .release_valid_o       (release_valid),
      .release_slots_o       (release_slots),
      .old_peer_o            (old_peer),
      .wb_return_o           (wb_return),
      .evict_return_o        (evict_return)
  );

  // Answer store
  logic local_merge_pop;
  domain_t local_merge_domain;
  htn_t local_merge_htn;
  logic peer_merge_pop;
  domain_t peer_merge_domain;
  htn_t peer_merge_htn;
  logic [AnswerAddrWidth-1:0] fetch_answer_addr;

  lc_home_coh_answer u_answer (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .local_answer_domain_i(local_answer_domain),
      .local_answer_htn_i   (local_answer_htn),
      .local_answer_dirty_i (local_answer_dirty),
      .local_answer_data_i  (home_snp_rsp_i.data),
      .peer_answer_domain_i (peer_answer_domain),
      .peer_answer_htn_i    (peer_answer_htn),
      .peer_answer_dirty_i  (peer_answer_dirty),
      .peer_answer_data_i   (rx_pkt_i.data),
      .rx_domain_i          (rx_pkt_i.domain),
      .rx_htn_i             (htn_t'(rx_pkt_i.pkt.tracker)),
      .rx_answer_i          (rx_answer),
      .local_merge_i        (local_merge),
      .peer_merge_i         (peer_merge),
      .orphan_take_i        (orphan_take),
      .local_merge_line_i   (local_merge_line),
      .peer_merge_line_i    (peer_merge_line),
      .orphan_merge_line_i  (orphan_merge_line),
      .local_merge_pop_o    (local_merge_pop),
      .local_merge_domain_o (local_merge_domain),
      .local_merge_htn_o    (local_merge_htn),
      .peer_merge_pop_o     (peer_merge_pop),
      .peer_merge_domain_o  (peer_merge_domain),
      .peer_merge_htn_o     (peer_merge_htn),
      .answer_busy_o        (answer_busy),
      .fetch_i              (fetch_i),
      .fetch_addr_i         (fetch_answer_addr),
      .fetch_line_o         (fetch_line_o),
      .write_offer_i        (write_offer_i),
      .write_addr_i         ({write_domain_i, htn_t'(write_head_i.tracker)}),
      .dirty_line_o         (dirty_line)
  );

  // Coherent packets to the peer
  //
  // A dirty answer kept in an answer buffer is confirmed by its answer
  // written. Any other dirty answer is confirmed by the domain's next new
  // slot, so lc_home_coh_confirm only needs to know that it was taken.
  logic [NumDomains-1:0] written_sent;
  htn_t [NumDomains-1:0] written_htn;
  logic [NumDomains-1:0] taken_request;
  logic [NumDomains-1:0] taken_sent;

  // Answers taken without an answer buffer
  //
  // We register the answer and read its entry's buffer flag a cycle later,
  // to keep the filter table select off the path from the link's delivery.
  // The flag cannot change in between, because a dirty answer keeps its
  // buffer until the memory write that follows it.
  logic taken_answer_q;
  domain_t taken_domain_q;
  htn_t taken_htn_q;
  logic taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) taken_answer_q <= 1'b0;
    else taken_answer_q <= peer_direct && peer_answer_dirty && !session_reset_i;
  end

  always_ff @(posedge clk_i) begin
    taken_domain_q <= peer_answer_domain;
    taken_htn_q    <= peer_answer_htn;
  end

  assign taken = taken_answer_q && !sf_fields.answer_buffer[{taken_domain_q, taken_htn_q}];

  lc_home_coh_tx #(
      .Cfg     (Cfg),
      .tx_pkt_t(tx_pkt_t)
  ) u_tx (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .peer_reset_i          (peer_reset),
      .snoop_push_i          (snoop_push),
      .snoop_pkt_i           (snoop_pkt),
      .written_push_i        (answer_written),
      .written_domain_i      (write_done_domain_i),
      .written_htn_i         (htn_t'(write_done_i.tracker)),
      .taken_request_i       (taken_request),
      .taken_sent_o          (taken_sent),
      .wb_return_i           (wb_return),
      .wb_return_domain_i    (write_done_domain_i),
      .wb_return_tracker_i   (write_done_i.tracker),
      .evict_return_i        (evict_return),
      .evict_return_domain_i (act.domain),
      .evict_return_tracker_i(act.id[TrackerWidth-1:0]),
      .tx_ready_o            (tx_ready_o),
      .tx_pkt_o              (tx_pkt_o),
      .tx_pop_i              (tx_pop_i),
      .tx_first_o            (tx_first_o),
      .written_sent_o        (written_sent),
      .written_htn_o         (written_htn)
  );

  // Confirmations acknowledged by the link
  lc_home_coh_confirm #(
      .Cfg(Cfg)
  ) u_confirm (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .session_reset_i    (session_reset_i),
      .wb_return_i        (wb_return),
      .wb_return_tracker_i(write_done_i.tracker),
      .wb_return_htn_i    (write_done_htn),
      .taken_i            (taken),
      .taken_domain_i     (taken_domain_q),
      .taken_htn_i        (taken_htn_q),
      .taken_request_o    (taken_request),
      .taken_sent_i       (taken_sent),
      .store_valid_i      (rply_store_valid_i),
      .store_domain_i     (rply_store_domain_i),
      .store_seq_i        (rply_store_seq_i),
      .store_beat_i       (rply_store_beat_i),
      .store_data_i       (rply_store_data_i),
      .oldest_seq_i       (rply_oldest_seq_i),
      .next_seq_i         (rply_next_seq_i),
      .confirmed_o        (confirmed)
  );

  // Coherent reads held back and retried
  htn_t delivered_htn;
  logic grant_sent;
  domain_t grant_domain;
  htn_t grant_htn;
  logic drop_done;
  domain_t drop_domain;
  htn_t drop_htn;

  lc_home_coh_hold #(
      .Cfg(Cfg)
  ) u_hold (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .session_reset_i      (session_reset_i),
      .dropped_o            (dropped_o),
      .offer_i              (offer_i),
      .offer_domain_i       (offer_domain_i),
      .offer_remote_i       (offer_remote_i),
      .offer_head_i         (offer_head_i),
      .offer_retry_i        (offer_retry_i),
      .line_reading_i       (line_reading_i),
      .start_i              (sf_start),
      .retry_valid_o        (retry_valid_o),
      .retry_head_o         (retry_head_o),
      .sf_cancel_valid_i    (sf_cancel_valid),
      .sf_cancel_i          (sf_cancel),
      .act_read_i           (act_read),
      .act_i                (act),
      .local_direct_i       (local_direct),
      .local_answer_domain_i(local_answer_domain),
      .local_answer_htn_i   (local_answer_htn),
      .local_answer_dirty_i (local_answer_dirty),
      .peer_direct_i        (peer_direct),
      .peer_answer_domain_i (peer_answer_domain),
      .peer_answer_htn_i    (peer_answer_htn),
      .peer_answer_dirty_i  (peer_answer_dirty),
      .local_merge_pop_i    (local_merge_pop),
      .local_merge_domain_i (local_merge_domain),
      .local_merge_htn_i    (local_merge_htn),
      .peer_merge_pop_i     (peer_merge_pop),
      .peer_merge_domain_i  (peer_merge_domain),
      .peer_merge_htn_i     (peer_merge_htn),
      .fields_i             (sf_fields),
      .done_valid_i         (done_valid_i),
      .done_domain_i        (done_domain_i),
      .done_remote_i        (done_remote_i),
      .done_i               (done_i),
      .push_valid_o         (push_valid_o),
      .push_domain_o        (push_domain_o),
      .push_remote_o        (push_remote_o),
      .push_o               (push_o),
      .release_i            (release_i),
      .release_remote_i     (release_remote_i),
      .release_tracker_i    (release_tracker_i),
      .fetch_i              (fetch_i),
      .fetch_remote_i       (fetch_remote_i),
      .fetch_tracker_i      (fetch_tracker_i),
      .fetch_select_o       (fetch_select_o),
      .fetch_addr_o         (fetch_answer_addr),
      .delivered_tracker_i  (coh_delivered_tracker_i),
      .delivered_htn_o      (delivered_htn),
      .grant_sent_o         (grant_sent),
      .grant_domain_o       (grant_domain),
      .grant_htn_o          (grant_htn),
      .drop_done_o          (drop_done),
      .drop_domain_o        (drop_domain),
      .drop_htn_o           (drop_htn)
  );

  // Table events
  domain_t written_domain;
  always_comb begin
    written_domain = '0;
    for (int d = NumDomains - 1; d >= 0; d--) begin
      if (written_sent[d]) written_domain = domain_t'(d);
    end
  end

  always_comb begin
    event_valid = '0;
    events = '0;
    event_valid[0] = local_direct;
    events[0].domain = local_answer_domain;
    events[0].htn = local_answer_htn;
    events[0].kind = lc_sf_pkg::LC_SF_EV_LOCAL_ANSWER;
    events[0].dirty = local_answer_dirty;
    event_valid[1] = peer_direct;
    events[1].domain = peer_answer_domain;
    events[1].htn = peer_answer_htn;
    events[1].kind = lc_sf_pkg::LC_SF_EV_PEER_ANSWER;
    events[1].dirty = peer_answer_dirty;
    events[1].confirm = peer_answer_dirty;
    event_valid[2] = coh_delivered_valid_i;
    events[2].domain = coh_delivered_domain_i;
    events[2].htn = delivered_htn;
    events[2].kind = lc_sf_pkg::LC_SF_EV_DONE;
    event_valid[3] = grant_sent;
    events[3].domain = grant_domain;
    events[3].htn = grant_htn;
    events[3].kind = lc_sf_pkg::LC_SF_EV_DONE;
    event_valid[4] = write_done_valid_i && !answer_written;
    events[4].domain = write_done_domain_i;
    events[4].htn = write_done_htn;
    events[4].kind = lc_sf_pkg::LC_SF_EV_WRITE_DONE;
    events[4].confirm = wb_return;
    event_valid[5] = |written_sent;
    events[5].domain = written_domain;
    events[5].htn = written_htn[written_domain];
    events[5].kind = lc_sf_pkg::LC_SF_EV_WRITE_DONE;
    event_valid[6] = local_merge_pop;
    events[6].domain = local_merge_domain;
    events[6].htn = local_merge_htn;
    events[6].kind = lc_sf_pkg::LC_SF_EV_LOCAL_ANSWER;
    events[6].dirty = 1'b1;
    event_valid[7] = peer_merge_pop;
    events[7].domain = peer_merge_domain;
    events[7].htn = peer_merge_htn;
    events[7].kind = lc_sf_pkg::LC_SF_EV_PEER_ANSWER;
    events[7].dirty = 1'b1;
    events[7].miss = 1'b1;
    event_valid[8] = drop_done;
    events[8].domain = drop_domain;
    events[8].htn = drop_htn;
    events[8].kind = lc_sf_pkg::LC_SF_EV_DONE;
  end

  // Lines of the misses, looked up among the holds
  always_comb begin
    query_domain[0] = local_answer_domain;
    query_line[0]   = sf_fields.line[{local_answer_domain, local_answer_htn}];
    query_domain[1] = peer_answer_domain;
    query_line[1]   = sf_fields.line[{peer_answer_domain, peer_answer_htn}];
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  a_local_answer_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      local_answer |-> entries[local_answer_domain][local_answer_htn].valid &&
          entries[local_answer_domain][local_answer_htn].local_snoop)
  else $error("lc_home_coh: local answer without a local snoop outstanding");

  a_peer_answer_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peer_answer |-> entries[peer_answer_domain][peer_answer_htn].valid &&
          entries[peer_answer_domain][peer_answer_htn].peer_snoop)
  else $error("lc_home_coh: peer answer without a peer snoop outstanding");

  a_denied_no_state_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      act_valid && act.denied |-> !act.filter_write &&
          (act.snoop_local inside {lc_sf_pkg::LC_SF_SNP_NONE, lc_sf_pkg::LC_SF_SNP_PROBE}) &&
          (act.snoop_peer inside {lc_sf_pkg::LC_SF_SNP_NONE, lc_sf_pkg::LC_SF_SNP_PROBE}))
  else $error("lc_home_coh: denied operation changes state");

  a_delivered_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_delivered_valid_i |-> entries[coh_delivered_domain_i][delivered_htn].rsp_pending)
  else $error("lc_home_coh: delivery of a local response with no open transaction");

  // The buffer flag read a cycle after the answer is the one it met
  logic answer_buffer_met;

  assign answer_buffer_met = sf_fields.answer_buffer[{peer_answer_domain, peer_answer_htn}];

  a_taken_flag_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      taken_answer_q |->
      sf_fields.answer_buffer[{taken_domain_q, taken_htn_q}] == $past(
      answer_buffer_met
  ))
  else $error("lc_home_coh: answer buffer flag changed under an answer taken");

  a_one_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {offer_i, write_offer_i, evict_offer, recall_offer}
  ))
  else $error("lc_home_coh: two snoop filter requests in one cycle");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
