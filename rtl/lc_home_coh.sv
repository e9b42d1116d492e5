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
    localparam int unsigned LocalSlotWidth = $clog2(LocalWriteBackSlots)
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
    input  logic                           offer_i,
    input  domain_t                        offer_domain_i,
    input  logic                           offer_remote_i,
    input  lc_home_head_t                  offer_head_i,
    input  logic                           offer_retry_i,
    output logic          [NumDomains-1:0] retry_valid_o,
    output lc_home_head_t [NumDomains-1:0] retry_head_o,
    output logic                           started_o,
    output logic          [NumDomains-1:0] room_o,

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
    output lc_sf_pkg::lc_sf_region_find_t region_find_o
);

  localparam int unsigned Ids = 1 << IdWidth;
  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned TrackerIndexWidth = $clog2(NumTrackers);
  localparam int unsigned LocalCountWidth = $clog2(LocalSnoopLimit + 1);
  localparam int unsigned PeerCountWidth = $clog2(PeerSnoopLimit + 1);
  localparam int unsigned PacketWidth = $bits(lc_pkt_t);
  localparam int unsigned AnswerLines = MaxDomains * SfEntries;
  localparam int unsigned LocalLines = MaxDomains * LocalWriteBackSlots;
  localparam int unsigned LocalHoldBase = 128;
  localparam int unsigned OrphanHoldBase = LocalHoldBase + MaxDomains * LocalWriteBackSlots;
  localparam int unsigned OrphanSlots = lc_sf_pkg::SfOrphanHolds;
  localparam int unsigned OrphanLines = MaxDomains * OrphanSlots;
  localparam int unsigned OrphanSlotWidth = $clog2(OrphanSlots);
  localparam int unsigned NoMemoryCycle = 2;
  localparam int unsigned EventPorts = 9;
  // Header packets in one link slot
  localparam int unsigned SlotHeaders = 5;
  localparam int unsigned SnoopCountWidth = $clog2(PeerSnoopLimit + 1);
  localparam int unsigned MergeDepth = 4;
  localparam int unsigned RetryDepth = 8;

  typedef logic [IdWidth-1:0] id_t;
  typedef logic [$clog2(AnswerLines)-1:0] answer_addr_t;
  typedef logic [$clog2(LocalLines)-1:0] local_addr_t;
  typedef logic [TrackerIndexWidth-1:0] tracker_index_t;
  typedef logic [OrphanSlotWidth-1:0] orphan_slot_t;
  typedef logic [$clog2(OrphanLines)-1:0] orphan_addr_t;

  // A snoop miss that took a held write-back, waiting to write the answer store
  typedef struct packed {
    domain_t    domain;
    htn_t       htn;
    line_data_t data;
  } merge_t;

  typedef struct packed {
    logic [LocalSlotWidth-1:0] slot;
    line_offset_t              line;
    part_id_t                  pid;
  } local_wb_head_t;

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

  function automatic lc_grant_e grant_of(input lc_sf_pkg::lc_sf_grant_e grant);
    unique case (grant)
      lc_sf_pkg::LC_SF_GRANT_S: return LC_GRANT_S;
      lc_sf_pkg::LC_SF_GRANT_E: return LC_GRANT_E;
      lc_sf_pkg::LC_SF_GRANT_UNIQUE_ONLY: return LC_GRANT_UNIQUE;
      default: return LC_GRANT_NONE;
    endcase
  endfunction

  function automatic lc_home_snp_op_e local_op_of(input lc_sf_pkg::lc_sf_snoop_e snoop);
    unique case (snoop)
      lc_sf_pkg::LC_SF_SNP_SHARED: return LC_HOME_SNP_SHARED;
      lc_sf_pkg::LC_SF_SNP_INV: return LC_HOME_SNP_INV;
      default: return LC_HOME_SNP_PROBE;
    endcase
  endfunction

  function automatic lc_opcode_e peer_op_of(input lc_sf_pkg::lc_sf_snoop_e snoop);
    unique case (snoop)
      lc_sf_pkg::LC_SF_SNP_SHARED: return LC_OP_SNP_SHARED;
      lc_sf_pkg::LC_SF_SNP_INV: return LC_OP_SNP_INV;
      default: return LC_OP_PROBE;
    endcase
  endfunction

  function automatic hold_slot_t local_hold(input domain_t domain,
                                            input logic [LocalSlotWidth-1:0] slot);
    return hold_slot_t'(LocalHoldBase + LocalWriteBackSlots * int'(domain) + int'(slot));
  endfunction

  // Received packets
  // verilator lint_off UNUSEDSIGNAL
  // Reserved body bits are zero and ignored.
  lc_req_body_t rx_body;
  lc_answer_body_t peer_answer_body;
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

  // Releases of a reset peer start as local ones, without the filter, so
  // they finish before the new peer can reuse their tracker numbers
  logic [NumTrackers-1:0] peer_held_q;
  logic [NumTrackers-1:0] old_peer_q;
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

  // One request port, used by reads in turn cycle 0, writes in 1 and evicts in 2
  always_comb begin
    sf_req = '0;
    if (write_offer_i) begin
      sf_req.domain = write_domain_i;
      sf_req.line = write_head_i.line;
      sf_req.id = {write_kind_i == LC_HOME_WR_PEER_WB, write_head_i.tracker};
      sf_req.htn = htn_t'(write_head_i.tracker);
      if (write_kind_i == LC_HOME_WR_DIRTY) begin
        sf_req.op = lc_sf_pkg::LC_SF_OP_DIRTY_WRITE;
        sf_req.source = lc_sf_pkg::LC_SF_SRC_LOCAL;
      end else begin
        sf_req.op = lc_sf_pkg::LC_SF_OP_WRITE_BACK;
        sf_req.source = (write_kind_i == LC_HOME_WR_PEER_WB) ? lc_sf_pkg::LC_SF_SRC_PEER :
            lc_sf_pkg::LC_SF_SRC_LOCAL;
      end
      if (write_kind_i == LC_HOME_WR_ORPHAN) sf_req.source = lc_sf_pkg::LC_SF_SRC_ORPHAN;
      if ((write_kind_i == LC_HOME_WR_PEER_WB) && old_peer_q[write_tracker]) begin
        sf_req.source = lc_sf_pkg::LC_SF_SRC_LOCAL;
      end
    end else if (evict_offer) begin
      sf_req.domain = owner;
      sf_req.op = lc_sf_pkg::LC_SF_OP_EVICT;
      sf_req.source = old_peer_q[tracker_index_t'(evict_head[owner])] ? lc_sf_pkg::LC_SF_SRC_LOCAL :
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
  id_t  act_id;

  assign act_read = act_valid && (act.op inside {
    lc_sf_pkg::LC_SF_OP_READ_SHARED, lc_sf_pkg::LC_SF_OP_READ_UNIQUE,
    lc_sf_pkg::LC_SF_OP_CLEAN_UNIQUE
  });
  assign act_evict = act_valid && (act.op == lc_sf_pkg::LC_SF_OP_EVICT);
  assign act_local_snoop = act_valid && (act.snoop_local != lc_sf_pkg::LC_SF_SNP_NONE);
  assign act_peer_snoop = act_valid &&
      ((act.snoop_peer != lc_sf_pkg::LC_SF_SNP_NONE) || act.victim);
  assign act_id = id_t'(act.id);

  // Local snoops leave in stage 3
  assign home_snp_valid_o = act_local_snoop;
  always_comb begin
    home_snp_o        = '0;
    home_snp_o.domain = act.domain;
    home_snp_o.op     = local_op_of(act.snoop_local);
    home_snp_o.line   = act.line;
    home_snp_o.htn    = htn_field_t'(act.htn);
  end

  // Peer snoops wait in their domain's queue for a rotation cycle. A
  // back-invalidation snoops the victim line under the victim's own entry.
  lc_pkt_t peer_snoop;
  lc_snp_body_t peer_snoop_body;

  always_comb begin
    peer_snoop_body = '0;
    peer_snoop = '0;
    if (act.victim) begin
      peer_snoop_body.line = act.victim_line;
      peer_snoop.opcode    = peer_op_of(act.victim_snoop);
      peer_snoop.tracker   = tracker_t'(act.victim_htn);
    end else begin
      peer_snoop_body.line = act.line;
      peer_snoop.opcode    = peer_op_of(act.snoop_peer);
      peer_snoop.tracker   = tracker_t'(act.htn);
    end
    if (peer_snoop.opcode != LC_OP_PROBE) peer_snoop.body = peer_snoop_body;
  end

  // Back-invalidations behind a peer read, under that read's entry
  lc_pkt_t [NumDomains-1:0] back_inv_snoop;
  lc_snp_body_t [NumDomains-1:0] back_inv_body;

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      back_inv_body[d] = '0;
      back_inv_body[d].line = back_inv[d].line;
      back_inv_snoop[d] = '0;
      back_inv_snoop[d].tracker = tracker_t'(back_inv[d].htn);
      if (back_inv[d].probe) begin
        back_inv_snoop[d].opcode = LC_OP_PROBE;
      end else begin
        back_inv_snoop[d].opcode = LC_OP_SNP_INV;
        back_inv_snoop[d].body   = back_inv_body[d];
      end
    end
  end

  // Answers
  logic local_answer;
  domain_t local_answer_domain;
  htn_t local_answer_htn;
  logic local_answer_dirty;
  logic peer_answer;
  domain_t peer_answer_domain;
  htn_t peer_answer_htn;
  logic peer_answer_dirty;
  logic peer_answer_miss;

  assign local_answer = home_snp_rsp_valid_i;
  assign local_answer_domain = home_snp_rsp_i.domain;
  assign local_answer_htn = htn_t'(home_snp_rsp_i.htn);
  assign local_answer_dirty = local_answer && (home_snp_rsp_i.answer == LC_ANSWER_DIRTY);

  // A snoop lost with a reset peer is answered as a miss in a cycle without
  // a peer answer from the link. An answer for an entry without a peer snoop
  // is one sent again after a new session and is dropped.
  logic rx_answer;

  assign peer_answer_body = lc_answer_body_t'(rx_pkt_i.pkt.body);
  assign rx_answer = rx_valid_i && rx_domain_ok &&
      (rx_pkt_i.pkt.opcode inside {LC_OP_SNP_RSP, LC_OP_SNP_RSP_DAT, LC_OP_PROBE_RSP}) &&
      entries[rx_pkt_i.domain][htn_t'(rx_pkt_i.pkt.tracker)].peer_snoop;
  assign peer_answer = rx_answer || lost_miss;
  assign peer_answer_domain = rx_answer ? rx_pkt_i.domain : lost_miss_domain;
  assign peer_answer_htn = rx_answer ? htn_t'(rx_pkt_i.pkt.tracker) : lost_miss_htn;
  assign peer_answer_dirty = rx_answer && (rx_pkt_i.pkt.opcode == LC_OP_SNP_RSP_DAT);
  assign peer_answer_miss = (lost_miss && !sf_fields.denied[{lost_miss_domain, lost_miss_htn}]) ||
      (rx_answer && (rx_pkt_i.pkt.opcode == LC_OP_SNP_RSP) &&
       (peer_answer_body.answer == LC_ANSWER_MISS));

  // A miss that meets a held write-back of its line takes the write-back's data
  // as a dirty answer. A local snoop can only meet a local write-back and a
  // peer snoop a peer write-back or evict, and a missed evict is just a miss.
  logic local_merge;
  logic peer_merge;
  logic local_direct;
  logic peer_direct;
  logic [LocalSlotWidth-1:0] merge_local_slot;
  tracker_t merge_peer_tracker;
  logic [NumTrackers-1:0] held_write_back_q;

  assign merge_local_slot = query[0].hold_slot[LocalSlotWidth-1:0];
  assign merge_peer_tracker = tracker_t'(query[1].hold_slot);
  assign local_merge = local_answer && (home_snp_rsp_i.answer == LC_ANSWER_MISS) &&
      query[0].hold_hit && (int'(query[0].hold_slot) >= LocalHoldBase) &&
      (int'(query[0].hold_slot) < LocalHoldBase + LocalLines);
  assign peer_merge = peer_answer_miss && query[1].hold_hit &&
      (int'(query[1].hold_slot) < NumTrackers) &&
      held_write_back_q[tracker_index_t'(merge_peer_tracker)];

  // A held orphaned write-back is taken on a clean answer as well, because the
  // peer's S copy behind a kept answer answers clean. A dirty answer is newer
  // and the orphan is then dropped.
  logic orphan_hit;
  logic orphan_take;
  logic orphan_answer;
  orphan_addr_t merge_orphan_addr;

  assign orphan_answer = peer_answer_miss ||
      (rx_answer && (rx_pkt_i.pkt.opcode inside {LC_OP_SNP_RSP, LC_OP_SNP_RSP_DAT}));
  assign orphan_hit = orphan_answer && query[1].hold_hit &&
      (int'(query[1].hold_slot) >= OrphanHoldBase) &&
      (int'(query[1].hold_slot) < OrphanHoldBase + OrphanLines);
  assign orphan_take = orphan_hit && !peer_answer_dirty;
  assign merge_orphan_addr = orphan_addr_t'(int'(query[1].hold_slot) - OrphanHoldBase);

  assign local_direct = local_answer && !local_merge;
  assign peer_direct = peer_answer && !peer_merge && !orphan_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_write_back_q <= '0;
    end else begin
      if (rx_write_back) held_write_back_q[tracker_index_t'(rx_pkt_i.pkt.tracker)] <= 1'b1;
      if (rx_evict) held_write_back_q[tracker_index_t'(rx_pkt_i.pkt.tracker)] <= 1'b0;
    end
  end

  // The held line is read in the cycle of the miss and queued until the
  // answer store's write port is free
  logic local_merge_q;
  logic peer_merge_q;
  logic orphan_take_q;
  domain_t local_merge_domain_q;
  domain_t peer_merge_domain_q;
  htn_t local_merge_htn_q;
  htn_t peer_merge_htn_q;
  line_data_t local_merge_line;
  line_data_t peer_merge_line;
  line_data_t orphan_merge_line;
  line_data_t peer_merge_data;

  assign peer_merge_data = orphan_take_q ? orphan_merge_line : peer_merge_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_merge_q <= 1'b0;
      peer_merge_q  <= 1'b0;
      orphan_take_q <= 1'b0;
    end else begin
      local_merge_q <= local_merge;
      peer_merge_q  <= peer_merge;
      orphan_take_q <= orphan_take;
    end
  end

  always_ff @(posedge clk_i) begin
    local_merge_domain_q <= local_answer_domain;
    local_merge_htn_q <= local_answer_htn;
    peer_merge_domain_q <= peer_answer_domain;
    peer_merge_htn_q <= peer_answer_htn;
  end

  lc_ram_1r1w #(
      .Depth(NumTrackers),
      .Width(LineWidth)
  ) u_peer_wb_copy (
      .clk_i  (clk_i),
      .we_i   (rx_write_back),
      .waddr_i(tracker_index_t'(rx_pkt_i.pkt.tracker)),
      .wdata_i(rx_pkt_i.data),
      .re_i   (peer_merge),
      .raddr_i(tracker_index_t'(merge_peer_tracker)),
      .rdata_o(peer_merge_line)
  );

  logic local_merge_pop;
  logic peer_merge_pop;
  logic local_merge_ready;
  logic peer_merge_ready;
  merge_t local_merge_head;
  merge_t peer_merge_head;
  logic [1:0] merge_full;
  logic [1:0] merge_empty;

  lc_home_fifo #(
      .Width($bits(merge_t)),
      .Depth(MergeDepth)
  ) u_local_merge_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (local_merge_q),
      .push_data_i({local_merge_domain_q, local_merge_htn_q, local_merge_line}),
      .pop_i      (local_merge_pop),
      .head_o     (local_merge_head),
      .empty_o    (merge_empty[0]),
      .full_o     (merge_full[0])
  );

  lc_home_fifo #(
      .Width($bits(merge_t)),
      .Depth(MergeDepth)
  ) u_peer_merge_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .push_i     (peer_merge_q || orphan_take_q),
      .push_data_i({peer_merge_domain_q, peer_merge_htn_q, peer_merge_data}),
      .pop_i      (peer_merge_pop),
      .head_o     (peer_merge_head),
      .empty_o    (merge_empty[1]),
      .full_o     (merge_full[1])
  );

  assign local_merge_ready = !merge_empty[0];
  assign peer_merge_ready  = !merge_empty[1];

  // Recovery mode and stand-in misses
  logic [MaxDomains-1:0][SfEntries-1:0] peer_snoop_flags;
  logic answer_busy;

  always_comb begin
    for (int d = 0; d < MaxDomains; d++) begin
      for (int e = 0; e < SfEntries; e++) peer_snoop_flags[d][e] = entries[d][e].peer_snoop;
    end
  end

  assign answer_busy = rx_answer || peer_merge_q || orphan_take_q || peer_merge_ready;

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

  // Snoops outstanding per domain, counted from issue to answer
  logic [NumDomains-1:0][LocalCountWidth-1:0] local_count_q;
  logic [NumDomains-1:0][ PeerCountWidth-1:0] peer_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_count_q <= '0;
      peer_count_q  <= '0;
    end else begin
      for (int d = 0; d < NumDomains; d++) begin
        local_count_q[d] <= local_count_q[d] +
            LocalCountWidth'(act_local_snoop && (act.domain == domain_t'(d))) -
            LocalCountWidth'(local_answer && (local_answer_domain == domain_t'(d)));
        peer_count_q[d] <= peer_count_q[d] +
            PeerCountWidth'(act_peer_snoop && (act.domain == domain_t'(d))) +
            PeerCountWidth'(back_inv_take[d]) -
            PeerCountWidth'(peer_answer && (peer_answer_domain == domain_t'(d)));
      end
    end
  end

  // The home decides on a read two cycles before its start, and its snoop is
  // counted after stage 3. With two turns of a domain back to back, two of its
  // reads can be past that decision and not yet counted, so a read needs two
  // free places.
  for (genvar d = 0; d < NumDomains; d++) begin : g_room
    assign room_o[d] = ({1'b0, local_count_q[d]} + (LocalCountWidth + 1)'(2) <=
                        (LocalCountWidth + 1)'(LocalSnoopLimit)) &&
        ({1'b0, peer_count_q[d]} + (PeerCountWidth + 1)'(2) <=
         (PeerCountWidth + 1)'(PeerSnoopLimit));
  end

  // A back-invalidation that waited for its line's peer read leaves when no
  // stage 3 snoop of the domain is queued in the same cycle, and keeps the two
  // places of the reads that may not be counted yet. It is not taken in the
  // cycle of a peer reset, because the snoop queues drop what they get then
  // and the lost-snoop marks only see stage 3 snoops.
  for (genvar d = 0; d < MaxDomains; d++) begin : g_back_inv_take
    if (d < NumDomains) begin : g_domain
      assign back_inv_take[d] = back_inv_valid[d] && !peer_reset &&
          !(act_peer_snoop && (act.domain == domain_t'(d))) &&
          ({1'b0, peer_count_q[d]} + (PeerCountWidth + 1)'(2) < (PeerCountWidth + 1)'(PeerSnoopLimit));
    end else begin : g_none
      assign back_inv_take[d] = 1'b0;
    end
  end

  // A drain walk in turn cycle 3 sends its snoop after the reads of this turn
  // and of the next one may have started, so it needs three free places
  always_comb begin
    drain_room = '0;
    for (int d = 0; d < NumDomains; d++) begin
      drain_room[d] = peer_count_q[d] <= PeerCountWidth'(PeerSnoopLimit - 3);
    end
  end

  // Dirty answer lines, one place per table entry. Each source has two copies,
  // one read for responses and one for the memory write, because both reads
  // can fall in the same cycle for different domains.
  answer_addr_t local_answer_addr;
  answer_addr_t peer_answer_addr;
  answer_addr_t fetch_answer_addr;
  answer_addr_t write_answer_addr;
  line_data_t [1:0] local_answer_line;
  line_data_t [1:0] peer_answer_line;
  logic [MaxDomains-1:0][SfEntries-1:0] dirty_from_peer_q;

  assign local_merge_pop = local_merge_ready && !local_answer_dirty;
  assign peer_merge_pop = peer_merge_ready && !peer_answer_dirty;
  assign local_answer_addr = local_answer_dirty ? {local_answer_domain, local_answer_htn} :
      {local_merge_head.domain, local_merge_head.htn};
  assign peer_answer_addr = peer_answer_dirty ? {peer_answer_domain, peer_answer_htn} :
      {peer_merge_head.domain, peer_merge_head.htn};
  assign write_answer_addr = {write_domain_i, htn_t'(write_head_i.tracker)};

  for (genvar c = 0; c < 2; c++) begin : g_answer_ram
    lc_ram_1r1w #(
        .Depth(AnswerLines),
        .Width(LineWidth)
    ) u_local_ram (
        .clk_i  (clk_i),
        .we_i   (local_answer_dirty || local_merge_pop),
        .waddr_i(local_answer_addr),
        .wdata_i(local_answer_dirty ? home_snp_rsp_i.data : local_merge_head.data),
        .re_i   ((c == 0) ? fetch_i : write_offer_i),
        .raddr_i((c == 0) ? fetch_answer_addr : write_answer_addr),
        .rdata_o(local_answer_line[c])
    );

    lc_ram_1r1w #(
        .Depth(AnswerLines),
        .Width(LineWidth)
    ) u_peer_ram (
        .clk_i  (clk_i),
        .we_i   (peer_answer_dirty || peer_merge_pop),
        .waddr_i(peer_answer_addr),
        .wdata_i(peer_answer_dirty ? rx_pkt_i.data : peer_merge_head.data),
        .re_i   ((c == 0) ? fetch_i : write_offer_i),
        .raddr_i((c == 0) ? fetch_answer_addr : write_answer_addr),
        .rdata_o(peer_answer_line[c])
    );
  end

  // The address is the domain above the HTN, as in the flag array
  always_ff @(posedge clk_i) begin
    if (local_answer_dirty || local_merge_pop) begin
      dirty_from_peer_q[domain_t'(local_answer_addr>>$bits(htn_t))][htn_t'(local_answer_addr)] <=
          1'b0;
    end
    if (peer_answer_dirty || peer_merge_pop) begin
      dirty_from_peer_q[domain_t'(peer_answer_addr>>$bits(htn_t))][htn_t'(peer_answer_addr)] <=
          1'b1;
    end
  end

  // Local write-backs: line RAM, a queue per domain and the hold from hand-over
  logic local_wb_ok;
  logic [NumDomains-1:0] local_wb_valid;
  local_wb_head_t [NumDomains-1:0] local_wb_head;
  line_data_t local_wb_line;
  htn_t [MaxDomains-1:0][LocalWriteBackSlots-1:0] local_wb_htn_q;

  assign local_wb_ok = local_wb_valid_i &&
      ({1'b0, local_wb_i.domain} < (DomainWidth + 1)'(NumDomains));

  for (genvar d = 0; d < NumDomains; d++) begin : g_local_wb_queue
    logic push;
    logic pop;
    logic empty;
    logic unused_full;
    local_wb_head_t incoming;

    assign push = local_wb_ok && (local_wb_i.domain == domain_t'(d));
    assign pop = write_offer_i && sf_start.started && (write_kind_i == LC_HOME_WR_LOCAL_WB) &&
        (write_domain_i == domain_t'(d));
    assign incoming = '{slot: local_wb_i.slot, line: local_wb_i.line, pid: local_wb_i.pid};

    lc_home_fifo #(
        .Width($bits(local_wb_head_t)),
        .Depth(LocalWriteBackSlots)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (push),
        .push_data_i(incoming),
        .pop_i      (pop),
        .head_o     (local_wb_head[d]),
        .empty_o    (empty),
        .full_o     (unused_full)
    );

    assign local_wb_valid[d] = !empty;
  end

  lc_ram_1r1w #(
      .Depth(LocalLines),
      .Width(LineWidth)
  ) u_local_wb_ram (
      .clk_i  (clk_i),
      .we_i   (local_wb_ok),
      .waddr_i({local_wb_i.domain, local_wb_i.slot}),
      .wdata_i(local_wb_i.data),
      .re_i   (write_offer_i),
      .raddr_i({write_domain_i, write_head_i.tracker[LocalSlotWidth-1:0]}),
      .rdata_o(local_wb_line)
  );

  lc_ram_1r1w #(
      .Depth(LocalLines),
      .Width(LineWidth)
  ) u_local_wb_copy (
      .clk_i  (clk_i),
      .we_i   (local_wb_ok),
      .waddr_i({local_wb_i.domain, local_wb_i.slot}),
      .wdata_i(local_wb_i.data),
      .re_i   (local_merge),
      .raddr_i({local_answer_domain, merge_local_slot}),
      .rdata_o(local_merge_line)
  );

  // Orphaned write-backs
  orphan_addr_t orphan_in_addr;
  orphan_addr_t orphan_write_addr;
  orphan_addr_t orphan_done_addr;
  logic [NumDomains-1:0] orphan_waiting;
  orphan_slot_t [NumDomains-1:0] orphan_head_place;
  line_offset_t [NumDomains-1:0] orphan_head_line;
  logic orphan_start;
  logic orphan_done;
  logic orphan_taken;
  htn_t orphan_done_htn;
  line_data_t orphan_line;

  assign orphan_write_addr = orphan_addr_t'(OrphanSlots * int'(write_domain_i)) +
      orphan_addr_t'(write_head_i.tracker[OrphanSlotWidth-1:0]);
  assign orphan_done_addr = orphan_addr_t'(OrphanSlots * int'(write_done_domain_i)) +
      orphan_addr_t'(write_done_i.tracker[OrphanSlotWidth-1:0]);
  assign orphan_start = write_offer_i && sf_start.started && (write_kind_i == LC_HOME_WR_ORPHAN);
  assign orphan_done = write_done_valid_i && (write_done_kind_i == LC_HOME_WR_ORPHAN);

  lc_home_orphan #(
      .Cfg(Cfg)
  ) u_orphan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (home_enable_i),
      .arrive_i       (rx_orphan),
      .arrive_domain_i(rx_pkt_i.domain),
      .arrive_line_i  (rx_body.line),
      .arrive_data_i  (rx_pkt_i.data),
      .arrive_addr_o  (orphan_in_addr),
      .waiting_o      (orphan_waiting),
      .head_place_o   (orphan_head_place),
      .head_line_o    (orphan_head_line),
      .read_i         (write_offer_i && (write_kind_i == LC_HOME_WR_ORPHAN)),
      .read_domain_i  (write_domain_i),
      .read_addr_i    (orphan_write_addr),
      .read_line_o    (orphan_line),
      .read_taken_o   (orphan_taken),
      .start_i        (orphan_start),
      .start_htn_i    (sf_start.htn),
      .done_i         (orphan_done),
      .done_domain_i  (write_done_domain_i),
      .done_addr_i    (orphan_done_addr),
      .done_htn_o     (orphan_done_htn),
      .hit_i          (orphan_hit),
      .take_i         (orphan_take),
      .hit_addr_i     (merge_orphan_addr),
      .take_line_o    (orphan_merge_line)
  );

  // A merged write-back still goes through the write path to release its
  // hold and return its number, but with every strobe low
  logic [MaxDomains-1:0][LocalWriteBackSlots-1:0] local_merged_q;
  logic [NumTrackers-1:0] peer_merged_q;

  always_comb begin
    write_drop_o = 1'b0;
    if (write_kind_i == LC_HOME_WR_LOCAL_WB) begin
      write_drop_o = local_merged_q[write_domain_i][write_head_i.tracker[LocalSlotWidth-1:0]];
    end
    if (write_kind_i == LC_HOME_WR_PEER_WB) begin
      write_drop_o = peer_merged_q[tracker_index_t'(write_head_i.tracker)];
    end
    if (write_kind_i == LC_HOME_WR_ORPHAN) write_drop_o = orphan_taken;
  end

  // Write candidates: a dirty write of an open transaction first, then the
  // oldest orphaned write-back, then the oldest local write-back. Peer
  // write-backs come from the remote lists.
  for (genvar d = 0; d < NumDomains; d++) begin : g_write_candidate
    logic dirty_any;
    htn_t dirty_htn;

    always_comb begin
      dirty_any = 1'b0;
      dirty_htn = '0;
      for (int h = SfEntries - 1; h >= 0; h--) begin
        if (entries[d][h].valid && entries[d][h].write_needed && !entries[d][h].write_busy) begin
          dirty_any = 1'b1;
          dirty_htn = htn_t'(h);
        end
      end
    end

    logic orphan_any;

    assign orphan_any = orphan_waiting[d];
    assign write_valid_o[d] = dirty_any || orphan_any || local_wb_valid[d];
    always_comb begin
      if (dirty_any) write_kind_o[d] = LC_HOME_WR_DIRTY;
      else if (orphan_any) write_kind_o[d] = LC_HOME_WR_ORPHAN;
      else write_kind_o[d] = LC_HOME_WR_LOCAL_WB;
    end
    always_comb begin
      write_head_o[d] = '0;
      write_head_o[d].coh = 1'b1;
      write_head_o[d].op = LC_COH_WRITE_BACK;
      if (dirty_any) begin
        write_head_o[d].tracker = tracker_t'(dirty_htn);
        write_head_o[d].line = sf_fields.line[{domain_t'(d), dirty_htn}];
      end else if (orphan_any) begin
        write_head_o[d].tracker = tracker_t'(orphan_head_place[d]);
        write_head_o[d].line = orphan_head_line[d];
      end else begin
        write_head_o[d].tracker = tracker_t'(local_wb_head[d].slot);
        write_head_o[d].line = local_wb_head[d].line;
        write_head_o[d].pid = local_wb_head[d].pid;
      end
    end
  end

  // The line of a started coherent write, valid in the next cycle
  lc_home_wr_kind_e write_kind_q;
  logic write_from_peer_q;

  always_ff @(posedge clk_i) begin
    if (write_offer_i) begin
      write_kind_q <= write_kind_i;
      write_from_peer_q <= dirty_from_peer_q[write_domain_i][htn_t'(write_head_i.tracker)];
    end
  end

  always_comb begin
    write_line_o = {{LineBytes{1'b1}}, local_wb_line};
    if (write_kind_q == LC_HOME_WR_DIRTY) begin
      write_line_o[LineWidth-1:0] = write_from_peer_q ? peer_answer_line[1] : local_answer_line[1];
    end
    if (write_kind_q == LC_HOME_WR_ORPHAN) write_line_o[LineWidth-1:0] = orphan_line;
  end

  // Table entry of each started write-back
  htn_t [NumTrackers-1:0] peer_wb_htn_q;

  always_ff @(posedge clk_i) begin
    if (write_offer_i && sf_start.started) begin
      if (write_kind_i == LC_HOME_WR_PEER_WB) begin
        peer_wb_htn_q[tracker_index_t'(write_head_i.tracker)] <= sf_start.htn;
      end
      if (write_kind_i == LC_HOME_WR_LOCAL_WB) begin
        local_wb_htn_q[write_domain_i][write_head_i.tracker[LocalSlotWidth-1:0]] <= sf_start.htn;
      end
    end
  end

  // Holds and releases
  always_comb begin
    hold_valid = '0;
    holds = '0;
    hold_valid[0] = rx_evict || rx_write_back || rx_orphan;
    holds[0].slot = rx_orphan ? hold_slot_t'(OrphanHoldBase + int'(orphan_in_addr)) :
        hold_slot_t'(rx_pkt_i.pkt.tracker);
    holds[0].domain = rx_pkt_i.domain;
    holds[0].line = rx_body.line;
    hold_valid[1] = local_wb_ok;
    holds[1].slot = local_hold(local_wb_i.domain, local_wb_i.slot);
    holds[1].domain = local_wb_i.domain;
    holds[1].line = local_wb_i.line;
  end

  logic peer_wb_done;
  logic local_wb_done;
  logic dirty_done;
  logic [LocalSlotWidth-1:0] done_slot;
  htn_t write_done_htn;

  assign peer_wb_done = write_done_valid_i && (write_done_kind_i == LC_HOME_WR_PEER_WB);
  assign local_wb_done = write_done_valid_i && (write_done_kind_i == LC_HOME_WR_LOCAL_WB);
  assign dirty_done = write_done_valid_i && (write_done_kind_i == LC_HOME_WR_DIRTY);
  assign done_slot = write_done_i.tracker[LocalSlotWidth-1:0];

  always_comb begin
    unique case (write_done_kind_i)
      LC_HOME_WR_PEER_WB: write_done_htn = peer_wb_htn_q[tracker_index_t'(write_done_i.tracker)];
      LC_HOME_WR_LOCAL_WB: write_done_htn = local_wb_htn_q[write_done_domain_i][done_slot];
      LC_HOME_WR_ORPHAN: write_done_htn = orphan_done_htn;
      default: write_done_htn = htn_t'(write_done_i.tracker);
    endcase
  end

  always_comb begin
    release_valid = '0;
    release_slots = '0;
    release_valid[0] = peer_wb_done || local_wb_done || orphan_done;
    release_slots[0] = peer_wb_done ? hold_slot_t'(write_done_i.tracker) :
        local_hold(write_done_domain_i, done_slot);
    if (orphan_done) release_slots[0] = hold_slot_t'(OrphanHoldBase + int'(orphan_done_addr));
    release_valid[1] = act_evict;
    release_slots[1] = hold_slot_t'(act.id[TrackerWidth-1:0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_merged_q <= '0;
      peer_merged_q  <= '0;
    end else begin
      if (local_wb_done) local_merged_q[write_done_domain_i][done_slot] <= 1'b0;
      if (local_merge) local_merged_q[local_answer_domain][merge_local_slot] <= 1'b1;
      if (peer_wb_done) peer_merged_q[tracker_index_t'(write_done_i.tracker)] <= 1'b0;
      if (peer_merge) peer_merged_q[tracker_index_t'(merge_peer_tracker)] <= 1'b1;
    end
  end

  assign local_wb_free_valid_o  = local_wb_done;
  assign local_wb_free_domain_o = write_done_domain_i;
  assign local_wb_free_slot_o   = done_slot;

  // A kept dirty answer is written: answer written goes out, and the entry
  // closes only once that packet is in the transmit queue, so every later
  // packet of the line follows it
  logic answer_written;
  assign answer_written = dirty_done &&
      sf_fields.answer_buffer[{write_done_domain_i, write_done_htn}];

  // Write-backs and evicts of a reset peer still finish, but their numbers
  // are not returned to the new peer
  tracker_index_t evict_done_index;

  assign evict_done_index = tracker_index_t'(act.id[TrackerWidth-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_held_q <= '0;
      old_peer_q  <= '0;
    end else begin
      if (peer_reset) old_peer_q <= peer_held_q;
      if (rx_write_back || rx_evict) peer_held_q[tracker_index_t'(rx_pkt_i.pkt.tracker)] <= 1'b1;
      if (peer_wb_done) begin
        peer_held_q[tracker_index_t'(write_done_i.tracker)] <= 1'b0;
        old_peer_q[tracker_index_t'(write_done_i.tracker)]  <= 1'b0;
      end
      if (act_evict) begin
        peer_held_q[evict_done_index] <= 1'b0;
        old_peer_q[evict_done_index]  <= 1'b0;
      end
    end
  end

  // Answers written for the old peer are dropped from the queue after a peer
  // reset, one per cycle, and still close their entries
  logic [NumDomains-1:0] written_flush_q;
  logic [NumDomains-1:0] written_waiting;
  logic [NumDomains-1:0] written_drain;
  logic written_tx_pop;

  assign written_tx_pop = |(tx_pop_i[NumDomains-1:0] & written_waiting & ~written_flush_q);

  always_comb begin
    written_drain = '0;
    for (int d = NumDomains - 1; d >= 0; d--) begin
      if (written_flush_q[d] && written_waiting[d] && !written_tx_pop) begin
        written_drain = '0;
        written_drain[d] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_flush_q <= '0;
    end else begin
      for (int d = 0; d < NumDomains; d++) begin
        if (peer_reset) written_flush_q[d] <= 1'b1;
        else if (!written_waiting[d]) written_flush_q[d] <= 1'b0;
      end
    end
  end

  // Coherent packets per domain: answers written first, then snoops, then
  // done packets with up to two returned tracker numbers (one from a
  // write-back, one from an evict, which can come back in the same cycle)
  logic [NumDomains-1:0] written_pop;
  logic [NumDomains-1:0] written_sent;
  htn_t [NumDomains-1:0] written_htn;

  for (genvar d = 0; d < NumDomains; d++) begin : g_tx
    logic snoop_push;
    logic snoop_empty;
    logic [PacketWidth-1:0] snoop_head;
    logic written_push;
    logic written_empty;
    logic wb_return_push;
    logic wb_return_empty;
    tracker_t wb_return_head;
    logic evict_return_push;
    logic evict_return_empty;
    tracker_t evict_return_head;
    logic snoop_pop;
    logic done_pop;
    logic [3:0] unused_full;
    lc_grant_body_t done_body;

    assign snoop_push = (act_peer_snoop && (act.domain == domain_t'(d)) && !peer_reset) ||
        back_inv_take[d];
    assign written_push = answer_written && (write_done_domain_i == domain_t'(d));
    assign wb_return_push = peer_wb_done && (write_done_domain_i == domain_t'(d)) &&
        !old_peer_q[tracker_index_t'(write_done_i.tracker)] && !peer_reset;
    assign evict_return_push = act_evict && (act.domain == domain_t'(d)) &&
        !old_peer_q[evict_done_index] && !peer_reset;

    lc_home_fifo #(
        .Width(PacketWidth),
        .Depth(PeerSnoopLimit)
    ) u_snoop_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (peer_reset),
        .push_i     (snoop_push),
        .push_data_i(back_inv_take[d] ? back_inv_snoop[d] : peer_snoop),
        .pop_i      (snoop_pop),
        .head_o     (snoop_head),
        .empty_o    (snoop_empty),
        .full_o     (unused_full[0])
    );

    lc_home_fifo #(
        .Width($bits(htn_t)),
        .Depth(AnswerBuffers)
    ) u_written_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (written_push),
        .push_data_i(write_done_htn),
        .pop_i      (written_pop[d]),
        .head_o     (written_htn[d]),
        .empty_o    (written_empty),
        .full_o     (unused_full[1])
    );

    lc_home_fifo #(
        .Width(TrackerWidth),
        .Depth(NumTrackers)
    ) u_wb_return_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (peer_reset),
        .push_i     (wb_return_push),
        .push_data_i(write_done_i.tracker),
        .pop_i      (done_pop && !wb_return_empty),
        .head_o     (wb_return_head),
        .empty_o    (wb_return_empty),
        .full_o     (unused_full[2])
    );

    lc_home_fifo #(
        .Width(TrackerWidth),
        .Depth(NumTrackers)
    ) u_evict_return_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (peer_reset),
        .push_i     (evict_return_push),
        .push_data_i(act.id[TrackerWidth-1:0]),
        .pop_i      (done_pop && !evict_return_empty),
        .head_o     (evict_return_head),
        .empty_o    (evict_return_empty),
        .full_o     (unused_full[3])
    );

    logic written_offered;

    assign written_waiting[d] = !written_empty;
    assign written_offered = !written_empty && !written_flush_q[d];
    assign written_pop[d] = written_flush_q[d] ? written_drain[d] : (tx_pop_i[d] && !written_empty);
    assign written_sent[d] = written_pop[d];
    assign snoop_pop = tx_pop_i[d] && !written_offered && !snoop_empty;

    // Snoops leave in runs of a full header slot. Once SlotHeaders of them
    // wait, they go ahead of the domain's responses until the run is queued,
    // so a back-invalidation does not take a slot of its own between two
    // grants.
    logic [SnoopCountWidth-1:0] snoop_count_q;
    logic [SnoopCountWidth-1:0] run_left_q;
    logic run_start;

    assign run_start = snoop_count_q >= SnoopCountWidth'(SlotHeaders);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snoop_count_q <= '0;
        run_left_q <= '0;
      end else begin
        snoop_count_q <= snoop_count_q + SnoopCountWidth'(snoop_push) - SnoopCountWidth'(snoop_pop);
        if (snoop_pop) begin
          if (run_left_q != '0) run_left_q <= run_left_q - 1'b1;
          else if (run_start) run_left_q <= SnoopCountWidth'(SlotHeaders - 1);
        end
      end
    end

    assign tx_first_o[d] = (run_left_q != '0) || run_start;
    assign done_pop = tx_pop_i[d] && !written_offered && snoop_empty;

    always_comb begin
      done_body = '0;
      if (!wb_return_empty) done_body.returned[0] = '{valid: 1'b1, tracker: wb_return_head};
      if (!evict_return_empty) done_body.returned[1] = '{valid: 1'b1, tracker: evict_return_head};
    end

    assign tx_ready_o[d] = written_offered || !snoop_empty || !wb_return_empty ||
        !evict_return_empty;

    always_comb begin
      tx_pkt_o[d] = '0;
      tx_pkt_o[d].domain = domain_t'(d);
      if (written_offered) begin
        tx_pkt_o[d].pkt.opcode  = LC_OP_ANSWER_WRITTEN;
        tx_pkt_o[d].pkt.tracker = tracker_t'(written_htn[d]);
      end else if (!snoop_empty) begin
        tx_pkt_o[d].pkt = lc_pkt_t'(snoop_head);
      end else begin
        tx_pkt_o[d].pkt.opcode = LC_OP_COH_DONE;
        tx_pkt_o[d].pkt.body   = done_body;
      end
    end
  end

  // Cancelled peer reads wait per domain and are offered again in a later
  // turn, without a new AR
  lc_home_head_t [Ids-1:0] start_head_q;
  logic retry_full;
  logic [NumDomains-1:0] retry_fulls;
  id_t [NumDomains-1:0] retry_id;

  for (genvar d = 0; d < NumDomains; d++) begin : g_retry_queue
    logic push;
    logic pop;
    logic empty;

    assign push = sf_cancel_valid && (sf_cancel.domain == domain_t'(d));
    assign pop  = offer_i && offer_retry_i && sf_start.started && (offer_domain_i == domain_t'(d));

    lc_home_fifo #(
        .Width(IdWidth),
        .Depth(RetryDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (session_reset_i),
        .push_i     (push && !session_reset_i),
        .push_data_i(id_t'(sf_cancel.id)),
        .pop_i      (pop),
        .head_o     (retry_id[d]),
        .empty_o    (empty),
        .full_o     (retry_fulls[d])
    );

    assign retry_valid_o[d] = !empty;
    assign retry_head_o[d]  = start_head_q[retry_id[d]];
  end

  assign retry_full = retry_fulls[sf_cancel.domain];

  // Line buffer entries of coherent reads
  logic [Ids-1:0] coh_q;
  logic [Ids-1:0] waiting_q;
  logic [Ids-1:0] parked_q;
  logic [Ids-1:0] pending_q;
  logic [Ids-1:0] dirty_q;
  logic [Ids-1:0] modified_q;
  lc_resp_e [Ids-1:0] parked_resp_q;
  lc_grant_e [Ids-1:0] grant_q;
  logic [Ids-1:0] has_data_q;
  logic [Ids-1:0] denied_q;
  logic [Ids-1:0] retry_pending_q;
  logic [Ids-1:0] dropped_q;
  logic drop_any;
  id_t drop_id;
  logic drop_done;
  domain_t [Ids-1:0] domain_q;
  htn_t [Ids-1:0] htn_q;
  id_t [MaxDomains-1:0][SfEntries-1:0] id_of_htn_q;

  id_t start_id;
  id_t done_id;
  id_t release_id;
  id_t fetch_id;
  id_t local_answer_id;
  id_t peer_answer_id;
  logic local_answer_read;
  logic peer_answer_read;
  logic local_merge_read;
  logic peer_merge_read;
  id_t local_merge_id;
  id_t peer_merge_id;
  logic act_clear;

  assign start_id = {offer_remote_i, offer_head_i.tracker};
  assign done_id = {done_remote_i, done_i.tracker};
  assign release_id = {release_remote_i, release_tracker_i};
  assign fetch_id = {fetch_remote_i, fetch_tracker_i};
  assign local_answer_id = id_of_htn_q[local_answer_domain][local_answer_htn];
  assign peer_answer_id = id_of_htn_q[peer_answer_domain][peer_answer_htn];
  assign fetch_answer_addr = {domain_q[fetch_id], htn_q[fetch_id]};

  assign local_merge_id = id_of_htn_q[local_merge_head.domain][local_merge_head.htn];
  assign peer_merge_id = id_of_htn_q[peer_merge_head.domain][peer_merge_head.htn];
  assign local_merge_read = local_merge_pop &&
      (sf_fields.kind[{local_merge_head.domain, local_merge_head.htn}] ==
       lc_sf_pkg::LC_SF_KIND_PEER_READ);
  assign peer_merge_read = peer_merge_pop &&
      (sf_fields.kind[{peer_merge_head.domain, peer_merge_head.htn}] ==
       lc_sf_pkg::LC_SF_KIND_LOCAL_READ);

  // Answers to a read's own snoop, not to a back-invalidation
  assign local_answer_read = local_direct &&
      (sf_fields.kind[{local_answer_domain, local_answer_htn}] == lc_sf_pkg::LC_SF_KIND_PEER_READ);
  assign peer_answer_read = peer_direct &&
      (sf_fields.kind[{peer_answer_domain, peer_answer_htn}] == lc_sf_pkg::LC_SF_KIND_LOCAL_READ);
  assign act_clear = act_read && (act.snoop_local == lc_sf_pkg::LC_SF_SNP_NONE) &&
      (act.snoop_peer == lc_sf_pkg::LC_SF_SNP_NONE);

  function automatic logic cleared(input id_t id);
    return (act_clear && (act_id == id)) || (local_answer_read && (local_answer_id == id)) ||
        (peer_answer_read && (peer_answer_id == id)) ||
        (local_merge_read && (local_merge_id == id)) || (peer_merge_read && (peer_merge_id == id));
  endfunction

  // A finished coherent read waits while a snoop of its transaction is out
  logic done_coh;
  logic done_waits;

  assign done_coh   = done_valid_i && coh_q[done_id];
  assign done_waits = done_coh && waiting_q[done_id] && !cleared(done_id);

  // Held responses go on one per cycle, when the line buffer pushes nothing
  logic pending_any;
  id_t  pending_id;

  always_comb begin
    pending_any = 1'b0;
    pending_id  = '0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (pending_q[i] && !dropped_q[i]) begin
        pending_any = 1'b1;
        pending_id  = id_t'(i);
      end
    end
  end

  logic pending_push;
  assign pending_push = pending_any && !done_valid_i;

  // A dirty peer answer that arrives in the cycle the read's data completes
  // clears the wait and pushes the response at once, so its M is taken from
  // the answer and not from modified_q, which it sets only in the next cycle
  logic peer_answer_modified;
  logic peer_merge_modified;
  logic done_modified;

  assign peer_answer_modified = sf_fields.writable[{peer_answer_domain, peer_answer_htn}] &&
      !sf_fields.snoop_shared[{peer_answer_domain, peer_answer_htn}];
  assign peer_merge_modified =
      sf_fields.writable[{peer_merge_head.domain, peer_merge_head.htn}] &&
      !sf_fields.snoop_shared[{peer_merge_head.domain, peer_merge_head.htn}];
  assign done_modified = modified_q[done_id] ||
      (peer_answer_read && peer_answer_dirty && (peer_answer_id == done_id) &&
       peer_answer_modified) ||
      (peer_merge_read && (peer_merge_id == done_id) && peer_merge_modified);

  always_comb begin
    push_valid_o  = 1'b0;
    push_domain_o = done_domain_i;
    push_remote_o = done_remote_i;
    push_o        = done_i;
    if (done_valid_i) begin
      push_valid_o = !done_waits;
      if (done_coh) begin
        push_o.coh = 1'b1;
        if (denied_q[done_id]) push_o.resp = LC_RESP_SLVERR;
        push_o.grant    = grant_q[done_id];
        push_o.has_data = has_data_q[done_id];
        push_o.modified = done_modified;
      end
    end else if (pending_push) begin
      push_valid_o    = 1'b1;
      push_domain_o   = domain_q[pending_id];
      push_remote_o   = pending_id[IdWidth-1];
      push_o.tracker  = tracker_t'(pending_id);
      push_o.resp     = denied_q[pending_id] ? LC_RESP_SLVERR : parked_resp_q[pending_id];
      push_o.coh      = 1'b1;
      push_o.grant    = grant_q[pending_id];
      push_o.has_data = has_data_q[pending_id];
      push_o.modified = modified_q[pending_id];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_q           <= '0;
      retry_pending_q <= '0;
      dropped_q       <= '0;
      waiting_q       <= '0;
      parked_q        <= '0;
      pending_q       <= '0;
      dirty_q         <= '0;
      modified_q      <= '0;
    end else begin
      if (release_i) coh_q[release_id] <= 1'b0;
      if (sf_cancel_valid) retry_pending_q[id_t'(sf_cancel.id)] <= 1'b1;
      if (offer_i && offer_retry_i && sf_start.started) retry_pending_q[start_id] <= 1'b0;

      // A new session drops the responses of peer reads. Their memory side
      // and dirty writes finish, and the entry is closed by a done event once
      // it has left the pipeline. A read waiting for its retry holds no entry.
      if (session_reset_i) begin
        for (int i = Ids / 2; i < Ids; i++) begin
          if (coh_q[i]) begin
            if (retry_pending_q[i]) begin
              coh_q[i] <= 1'b0;
              retry_pending_q[i] <= 1'b0;
            end else begin
              dropped_q[i] <= 1'b1;
            end
          end
        end
      end
      if (drop_done) begin
        dropped_q[drop_id] <= 1'b0;
        coh_q[drop_id] <= 1'b0;
      end
      if (offer_i && sf_start.started) begin
        coh_q[start_id]     <= 1'b1;
        waiting_q[start_id] <= 1'b1;
        if (!offer_retry_i) parked_q[start_id] <= 1'b0;
        dirty_q[start_id]    <= 1'b0;
        modified_q[start_id] <= 1'b0;
      end
      for (int i = 0; i < Ids; i++) begin
        if (waiting_q[i] && cleared(id_t'(i))) begin
          waiting_q[i] <= 1'b0;
          if (parked_q[i]) pending_q[i] <= 1'b1;
        end
      end
      if (done_waits) parked_q[done_id] <= 1'b1;
      if (pending_push) begin
        pending_q[pending_id] <= 1'b0;
        parked_q[pending_id]  <= 1'b0;
      end

      // The response carries dirty snoop data, as M when lc_sf takes it so
      if (local_answer_read && local_answer_dirty) dirty_q[local_answer_id] <= 1'b1;
      if (local_merge_read) dirty_q[local_merge_id] <= 1'b1;
      if (peer_merge_read) begin
        dirty_q[peer_merge_id] <= 1'b1;
        modified_q[peer_merge_id] <= peer_merge_modified;
      end
      if (peer_answer_read && peer_answer_dirty) begin
        dirty_q[peer_answer_id] <= 1'b1;
        modified_q[peer_answer_id] <= peer_answer_modified;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (offer_i && sf_start.started) begin
      domain_q[start_id] <= offer_domain_i;
      htn_q[start_id] <= sf_start.htn;
      id_of_htn_q[offer_domain_i][sf_start.htn] <= start_id;
    end
    if (offer_i && sf_start.started && !offer_retry_i) begin
      start_head_q[start_id] <= offer_head_i;
    end
    if (act_read) begin
      denied_q[act_id]   <= act.denied;
      grant_q[act_id]    <= grant_of(act.grant);
      has_data_q[act_id] <= act.mem_data;
    end
    if (done_waits) parked_resp_q[done_id] <= done_i.resp;
  end

  // Response line from the answer store, in the cycle after the fetch
  logic fetch_peer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_select_o <= 1'b0;
    end else begin
      fetch_select_o <= fetch_i && coh_q[fetch_id] && dirty_q[fetch_id];
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_i) fetch_peer_q <= dirty_from_peer_q[domain_q[fetch_id]][htn_q[fetch_id]];
  end

  assign fetch_line_o = fetch_peer_q ? peer_answer_line[0] : local_answer_line[0];

  // Dropped peer reads close one per cycle, and their line buffer entry takes
  // no new read until then
  assign dropped_o = dropped_q;

  always_comb begin
    drop_any = 1'b0;
    drop_id  = '0;
    for (int i = Ids - 1; i >= Ids / 2; i--) begin
      if (dropped_q[i] && !sf_fields.in_pipe[{domain_q[i], htn_q[i]}]) begin
        drop_any = 1'b1;
        drop_id  = id_t'(i);
      end
    end
  end

  assign drop_done = drop_any && !session_reset_i;

  // Table events
  logic grant_sent;
  assign grant_sent = release_i && release_remote_i && coh_q[release_id];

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
    event_valid[2] = coh_delivered_valid_i;
    events[2].domain = coh_delivered_domain_i;
    events[2].htn = htn_q[{1'b0, coh_delivered_tracker_i}];
    events[2].kind = lc_sf_pkg::LC_SF_EV_DONE;
    event_valid[3] = grant_sent;
    events[3].domain = domain_q[release_id];
    events[3].htn = htn_q[release_id];
    events[3].kind = lc_sf_pkg::LC_SF_EV_DONE;
    event_valid[4] = write_done_valid_i && !answer_written;
    events[4].domain = write_done_domain_i;
    events[4].htn = write_done_htn;
    events[4].kind = lc_sf_pkg::LC_SF_EV_WRITE_DONE;
    event_valid[5] = |written_sent;
    events[5].domain = written_domain;
    events[5].htn = written_htn[written_domain];
    events[5].kind = lc_sf_pkg::LC_SF_EV_WRITE_DONE;
    event_valid[6] = local_merge_pop;
    events[6].domain = local_merge_head.domain;
    events[6].htn = local_merge_head.htn;
    events[6].kind = lc_sf_pkg::LC_SF_EV_LOCAL_ANSWER;
    events[6].dirty = 1'b1;
    event_valid[7] = peer_merge_pop;
    events[7].domain = peer_merge_head.domain;
    events[7].htn = peer_merge_head.htn;
    events[7].kind = lc_sf_pkg::LC_SF_EV_PEER_ANSWER;
    events[7].dirty = 1'b1;
    events[7].miss = 1'b1;
    event_valid[8] = drop_done;
    events[8].domain = domain_q[drop_id];
    events[8].htn = htn_q[drop_id];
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
  for (genvar d = 0; d < NumDomains; d++) begin : g_limit_check
    a_local_snoop_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        local_count_q[d] <= LocalCountWidth'(LocalSnoopLimit))
    else $error("lc_home_coh: more than LocalSnoopLimit local snoops outstanding");

    a_peer_snoop_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        peer_count_q[d] <= PeerCountWidth'(PeerSnoopLimit))
    else $error("lc_home_coh: more than PeerSnoopLimit peer snoops outstanding");
  end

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

  a_one_transaction_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      offer_i && sf_start.started && !offer_retry_i |-> !coh_q[start_id])
  else $error("lc_home_coh: coherent read on a line buffer entry still in use");

  a_delivered_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_delivered_valid_i |-> entries[coh_delivered_domain_i][htn_q[{
    1'b0, coh_delivered_tracker_i
  }]].rsp_pending)
  else $error("lc_home_coh: delivery of a local response with no open transaction");

  a_one_offer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {offer_i, write_offer_i, evict_offer, recall_offer}
  ))
  else $error("lc_home_coh: two snoop filter requests in one cycle");

  logic [MaxDomains-1:0][LocalWriteBackSlots-1:0] local_wb_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_wb_busy_q <= '0;
    end else begin
      if (local_wb_done) local_wb_busy_q[write_done_domain_i][done_slot] <= 1'b0;
      if (local_wb_ok) local_wb_busy_q[local_wb_i.domain][local_wb_i.slot] <= 1'b1;
    end
  end

  a_local_wb_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      local_wb_ok |-> !local_wb_busy_q[local_wb_i.domain][local_wb_i.slot])
  else $error("lc_home_coh: local write-back handed over on a slot in use");

  a_written_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(written_sent))
  else $error("lc_home_coh: two answers written sent in one cycle");

  a_local_merge_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) local_merge_q |-> !merge_full[0])
  else $error("lc_home_coh: merged local answers overflow their queue");

  a_peer_merge_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peer_merge_q || orphan_take_q |-> !merge_full[1])
  else $error("lc_home_coh: merged peer answers overflow their queue");

  a_local_merge_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      local_merge |-> !local_merged_q[local_answer_domain][merge_local_slot])
  else $error("lc_home_coh: a local write-back taken by two snoop misses");

  a_peer_merge_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peer_merge |-> !peer_merged_q[tracker_index_t'(merge_peer_tracker)])
  else $error("lc_home_coh: a peer write-back taken by two snoop misses");

  // A local miss may also meet a peer write-back or orphan that crossed a
  // recall's snoops. The peer's answer merges that hold, so the local miss is
  // taken as a plain miss and has no check here.

  // The part below is not built, so reaching it is reported
  a_peer_miss_hold_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peer_answer_miss && query[1].hold_hit |-> int'(query[1].hold_slot) < NumTrackers ||
          orphan_hit)
  else $error("lc_home_coh: a peer miss meets a hold this home does not merge");

  a_old_peer_number_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_write_back || rx_evict |-> !old_peer_q[tracker_index_t'(rx_pkt_i.pkt.tracker)])
  else $error("lc_home_coh: a new peer reuses the number of a release still held from the old");

  a_retry_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sf_cancel_valid |-> !retry_full)
  else $error("lc_home_coh: cancelled peer reads overflow their retry queue");

  a_cancel_peer_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sf_cancel_valid |-> (sf_cancel.id[IdWidth-1] == 1'b1) && coh_q[id_t'(sf_cancel.id)])
  else $error("lc_home_coh: cancel of an operation that is not a peer read");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
