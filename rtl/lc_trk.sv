// Outbound trackers
//
// Every line request from lc_port takes a free tracker of its own domain and
// holds it until its response has been handed back to the port. Requests go
// to the local home or to the peer in allocation order, and responses return
// in request order per domain and direction, so we keep per-domain linked
// lists of tracker numbers for dispatch and for response order. Each shared
// resource (the allocation pick, both buffer RAM ports, the response slot) is
// used in fixed cycles of the four-cycle domain rotation.

module lc_trk
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type line_req_t = lc_line_req_t,
    parameter type line_rsp_t = lc_line_rsp_t,
    parameter type home_req_t = lc_home_req_t,
    parameter type home_rsp_t = lc_home_rsp_t,
    parameter type tx_pkt_t = lc_tx_pkt_t,
    parameter type rx_pkt_t = lc_rx_pkt_t,
    parameter type sem_req_t = lc_sem_req_t,
    parameter type sem_rsp_t = lc_sem_rsp_t,
    parameter type coh_line_req_t = lc_coh_line_req_t,
    parameter type coh_line_rsp_t = lc_coh_line_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the rotation fields of the time base and the ownership and
    // response tables are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t time_i,
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic link_up_i,
    input logic session_reset_i,
    input logic session_timeout_i,
    // The peer was fresh at the last new session, valid with session_reset_i
    input logic peer_fresh_i,

    // Line requests from lc_port
    input  logic                       req_valid_i,
    input  line_req_t                  req_i,
    output logic      [MaxDomains-1:0] req_ready_o,
    // A second free tracker of the domain, which a coherent read or upgrade
    // needs, so a write-back or evict always finds one
    output logic      [MaxDomains-1:0] req_spare_o,

    // Coherent requests from lc_port, taken on req_ready_o like line requests,
    // and answers to the peer's snoops, always taken
    input logic          coh_req_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input coh_line_req_t coh_req_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Snoops and probes from the peer, to lc_port, with the number of the
    // domain's grants from the peer that arrived before them, and the number
    // delivered so far (both modulo 256)
    output logic                               link_snp_valid_o,
    output lc_home_snp_t                       link_snp_o,
    output logic         [           7:0]      link_snp_grants_o,
    output logic         [MaxDomains-1:0][7:0] grants_delivered_o,

    // Coherent responses to lc_port and their delivery to the cluster
    output logic                           coh_rsp_valid_o,
    output coh_line_rsp_t                  coh_rsp_o,
    input  logic          [MaxDomains-1:0] coh_rsp_ready_i,
    input  logic                           coh_delivered_i,

    // Local coherent response delivered, to lc_home
    output logic     coh_delivered_valid_o,
    output domain_t  coh_delivered_domain_o,
    output tracker_t coh_delivered_tracker_o,

    // Read lines and write completions to lc_port, selected only with room
    output logic      rd_rsp_valid_o,
    output line_rsp_t rd_rsp_o,
    input  logic      rd_rsp_room_i,
    output logic      wr_rsp_valid_o,
    output line_rsp_t wr_rsp_o,
    input  logic      wr_rsp_room_i,

    // Local requests and responses, lc_home
    output logic                       home_req_valid_o,
    output home_req_t                  home_req_o,
    input  logic      [MaxDomains-1:0] home_req_ready_i,
    input  logic                       home_rsp_valid_i,
    // The coherent fields are for the requester side, which does not take them yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  home_rsp_t                  home_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [MaxDomains-1:0] home_rsp_ready_o,

    // Semaphore operations homed here, lc_sem answers each exactly once
    output logic     sem_req_valid_o,
    output sem_req_t sem_req_o,
    input  logic     sem_rsp_valid_i,
    input  sem_rsp_t sem_rsp_i,

    // Requests to the peer, lc_sched producer 0
    output logic                     tx_valid_o,
    output tx_pkt_t                  tx_pkt_o,
    input  logic    [MaxDomains-1:0] tx_ready_i,

    // Responses from the peer, lc_link delivery
    input logic    rx_valid_i,
    input rx_pkt_t rx_pkt_i,

    // Groups that are draining and hold no request, to lc_cfg
    output logic [MaxGroups-1:0] group_drained_o,

    // Recovery done after a peer die reset, a pulse per domain from lc_cfg
    input logic [MaxDomains-1:0] coh_recovery_i,

    // Fresh slots stored in the replay buffer and the replay windows, for
    // the acknowledgement of dirty snoop answers
    input logic                         rply_store_valid_i,
    input domain_t                      rply_store_domain_i,
    input seq_t                         rply_store_seq_i,
    input logic    [BeatIndexWidth-1:0] rply_store_beat_i,
    input logic    [     DataWidth-1:0] rply_store_data_i,
    input seq_t    [    MaxDomains-1:0] rply_oldest_seq_i,
    input seq_t    [    MaxDomains-1:0] rply_next_seq_i
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned GroupSize = Cfg.tracker_group;
  localparam int unsigned NumTurns = Cfg.home_turns;
  localparam int unsigned IndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1;
  localparam int unsigned PairLists = 2 * NumDomains;
  localparam int unsigned PairListWidth = $clog2(PairLists);
  localparam int unsigned DomainListWidth = (NumDomains > 1) ? $clog2(NumDomains) : 1;

  localparam logic [TurnCycleWidth-1:0] LastCycle = TurnCycleWidth'(Cfg.turn_cycles - 1);
  localparam logic [TurnIndexWidth-1:0] LastTurn = TurnIndexWidth'(NumTurns - 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [PairListWidth-1:0] pair_list_t;
  typedef logic [DomainListWidth-1:0] domain_list_t;

  // Dispatch lists are (domain, remote)
  function automatic pair_list_t pair_list(domain_t domain, logic second);
    return pair_list_t'({domain, second});
  endfunction

  function automatic logic domain_live(domain_t domain);
    return int'(domain) < int'(NumDomains);
  endfunction

  // Rotation position
  logic [TurnIndexWidth-1:0] turn_next;

  assign turn_next = (time_i.turn == LastTurn) ? '0 : time_i.turn + 1'b1;

  // Tracker ownership
  domain_t [NumTrackers-1:0] tracker_domain;

  for (genvar t = 0; t < NumTrackers; t++) begin : g_owner
    assign tracker_domain[t] = tables_i.group_owner[t/GroupSize];
  end

  // Tracker state and request fields
  logic [NumTrackers-1:0] tracker_free;
  logic [NumTrackers-1:0] tracker_queued;
  logic [NumTrackers-1:0] tracker_home;
  logic [NumTrackers-1:0] tracker_peer;
  logic [NumTrackers-1:0] tracker_landing;
  logic [NumTrackers-1:0] tracker_done;
  logic [NumTrackers-1:0] tracker_resend;
  lc_resp_e resp_q[NumTrackers];
  logic [NumTrackers-1:0] quarantine_q;
  logic [NumTrackers-1:0] write_q;
  logic [NumTrackers-1:0] last_q;
  logic [NumTrackers-1:0] sem_q;
  logic [NumTrackers-1:0] granted_q;
  logic [AxiIdWidth-1:0] axi_id_q[NumTrackers];
  logic [2:0] beats_q[NumTrackers];
  logic [3:0][1:0] lane_q[NumTrackers];

  // Coherent requests: kind, tag, destination and the granted state
  logic [NumTrackers-1:0] coh_q;
  logic [NumTrackers-1:0] coh_local_q;
  logic [NumTrackers-1:0] coh_has_data_q;
  lc_coh_op_e coh_op_q[NumTrackers];
  logic [CohTagWidth-1:0] coh_tag_q[NumTrackers];
  lc_mesi_e coh_state_q[NumTrackers];

  // List outputs
  logic [PairLists-1:0] dispatch_nonempty;
  index_t [PairLists-1:0] dispatch_head;

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  logic alloc;
  domain_t alloc_domain;
  index_t alloc_index;
  logic alloc_ok;
  logic alloc_coh;
  logic alloc_write;
  logic alloc_remote;
  lc_resp_e alloc_err;
  line_offset_t alloc_line;
  part_id_t alloc_pid;
  logic [2:0] alloc_prot;
  line_mask_t alloc_mask;
  line_data_t alloc_data;
  lc_sem_op_e alloc_sem_op;
  logic coh_answer;

  lc_trk_alloc #(
      .Cfg           (Cfg),
      .line_req_t    (line_req_t),
      .coh_line_req_t(coh_line_req_t)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .tables_i        (tables_i),
      .tracker_domain_i(tracker_domain),
      .free_i          (tracker_free),
      .req_valid_i     (req_valid_i),
      .req_i           (req_i),
      .req_ready_o     (req_ready_o),
      .req_spare_o     (req_spare_o),
      .coh_req_valid_i (coh_req_valid_i),
      .coh_req_i       (coh_req_i),
      .group_drained_o (group_drained_o),
      .alloc_o         (alloc),
      .alloc_domain_o  (alloc_domain),
      .alloc_index_o   (alloc_index),
      .alloc_ok_o      (alloc_ok),
      .alloc_coh_o     (alloc_coh),
      .alloc_write_o   (alloc_write),
      .alloc_remote_o  (alloc_remote),
      .alloc_err_o     (alloc_err),
      .alloc_line_o    (alloc_line),
      .alloc_pid_o     (alloc_pid),
      .alloc_prot_o    (alloc_prot),
      .alloc_mask_o    (alloc_mask),
      .alloc_data_o    (alloc_data),
      .alloc_sem_op_o  (alloc_sem_op),
      .answer_o        (coh_answer)
  );

  // Request fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      last_q  <= '0;
      sem_q   <= '0;
    end else if (alloc) begin
      write_q[alloc_index] <= alloc_write;
      last_q[alloc_index]  <= !alloc_coh && req_i.burst_last;
      sem_q[alloc_index]   <= !alloc_coh && req_i.sem;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_q <= '0;
      coh_local_q <= '0;
    end else if (alloc) begin
      coh_q[alloc_index] <= alloc_coh;
      coh_local_q[alloc_index] <= alloc_coh && !coh_req_i.remote;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc && alloc_coh) begin
      coh_op_q[alloc_index]  <= coh_req_i.op;
      coh_tag_q[alloc_index] <= coh_req_i.tag;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      axi_id_q[alloc_index] <= req_i.axi_id;
      beats_q[alloc_index]  <= req_i.beats;
      lane_q[alloc_index]   <= req_i.lane;
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  logic [NumTrackers-1:0] peer_wait;
  logic home_xfer;
  domain_t home_domain;
  index_t home_tracker;
  logic tx_first;
  domain_t tx_domain;
  index_t tx_tracker;
  line_offset_t [NumTrackers-1:0] tracker_line;
  part_id_t [NumTrackers-1:0] tracker_pid;

  // A partial write whose WMASK went out before a link-down timeout still
  // sends its WR, because the home pairs them by tracker number
  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      peer_wait[t] = tracker_peer[t] || quarantine_q[t];
    end
  end

  // Dirty answers, orphaned write-backs and recovery done
  localparam int unsigned KeepSlotWidth = $clog2(AnswerBuffers + PeerSnoopLimit + Cfg.replay_depth);

  typedef logic [KeepSlotWidth-1:0] keep_slot_t;

  logic answer_stale;
  keep_slot_t answer_slot;
  logic [MaxDomains-1:0] answer_owed;
  logic [MaxDomains-1:0] orphan_valid;
  keep_slot_t [MaxDomains-1:0] orphan_slot;
  line_offset_t [MaxDomains-1:0] orphan_line;
  logic [MaxDomains-1:0] recovered_valid;
  logic keep_read;
  domain_t keep_read_domain;
  keep_slot_t keep_read_slot;
  line_data_t keep_data;
  logic answer_sent;
  logic orphan_sent;
  logic recovered_sent;
  keep_slot_t sent_slot;
  logic written_valid;
  logic [MaxDomains-1:0] peer_busy;
  logic [MaxDomains-1:0] peer_busy_q;

  assign written_valid = rx_valid_i && !session_reset_i &&
      rx_pkt_i.pkt.opcode == LC_OP_ANSWER_WRITTEN;

  // Domains with coherent requests to the peer that have no response yet.
  // Each domain reduces its own trackers, because setting peer_busy at
  // tracker_domain[t] in a loop chains one multiplexer per tracker.
  logic [NumTrackers-1:0] tracker_peer_busy;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      tracker_peer_busy[t] = coh_q[t] && !coh_local_q[t] &&
          (tracker_queued[t] || tracker_peer[t] || tracker_resend[t] || tracker_landing[t]);
    end
  end

  for (genvar d = 0; d < MaxDomains; d++) begin : g_peer_busy
    logic [NumTrackers-1:0] busy;

    always_comb begin
      for (int t = 0; t < NumTrackers; t++) begin
        busy[t] = tracker_peer_busy[t] && tracker_domain[t] == domain_t'(d);
      end
    end

    assign peer_busy[d] = |busy;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) peer_busy_q <= '0;
    else peer_busy_q <= peer_busy;
  end

  lc_trk_keep #(
      .Cfg(Cfg)
  ) u_keep (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .session_reset_i  (session_reset_i),
      .peer_fresh_i     (peer_fresh_i),
      .link_snp_valid_i (link_snp_valid_o),
      .link_snp_domain_i(link_snp_o.domain),
      .answer_valid_i   (coh_answer),
      .answer_domain_i  (coh_req_i.domain),
      .answer_htn_i     (coh_req_i.htn),
      .answer_kind_i    (coh_req_i.answer_kind),
      .answer_probe_i   (coh_req_i.probe),
      .answer_shared_i  (coh_req_i.shared),
      .answer_line_i    (coh_req_i.line),
      .answer_data_i    (coh_req_i.data),
      .answer_stale_o   (answer_stale),
      .answer_slot_o    (answer_slot),
      .owed_o           (answer_owed),
      .written_valid_i  (written_valid),
      .written_domain_i (rx_pkt_i.domain),
      .written_htn_i    (rx_pkt_i.pkt.tracker),
      .recovery_i       (coh_recovery_i),
      .peer_busy_i      (peer_busy_q),
      .orphan_valid_o   (orphan_valid),
      .orphan_slot_o    (orphan_slot),
      .orphan_line_o    (orphan_line),
      .recovered_valid_o(recovered_valid),
      .read_i           (keep_read),
      .read_domain_i    (keep_read_domain),
      .read_slot_i      (keep_read_slot),
      .read_data_o      (keep_data),
      .answer_sent_i    (answer_sent),
      .orphan_sent_i    (orphan_sent),
      .recovered_sent_i (recovered_sent),
      .sent_domain_i    (tx_domain),
      .sent_slot_i      (sent_slot),
      .store_valid_i    (rply_store_valid_i),
      .store_domain_i   (rply_store_domain_i),
      .store_seq_i      (rply_store_seq_i),
      .store_beat_i     (rply_store_beat_i),
      .store_data_i     (rply_store_data_i),
      .oldest_seq_i     (rply_oldest_seq_i),
      .next_seq_i       (rply_next_seq_i)
  );

  // After a reset of the peer die, write-backs and evicts that the peer had
  // not returned are sent again. They wait in RESEND, and a pick finds one
  // for the domain whose decision comes next, two cycles before its rotation
  // cycle, so the registered result is ready for the decision.
  domain_t resend_domain;
  logic [NumTrackers-1:0] resend_request;
  logic resend_found;
  index_t resend_index;
  logic [NumDomains-1:0] resend_valid_q;
  index_t [NumDomains-1:0] resend_index_q;
  logic tx_resend;

  assign resend_domain = domain_t'(time_i.turn_cycle + 2'd2);

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      resend_request[t] = tracker_resend[t] && (tracker_domain[t] == resend_domain);
    end
  end

  lc_trk_pick #(
      .Width(NumTrackers)
  ) u_resend_pick (
      .request_i(resend_request),
      .valid_o  (resend_found),
      .index_o  (resend_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_valid_q <= '0;
      resend_index_q <= '0;
    end else if (time_i.run && domain_live(resend_domain)) begin
      resend_valid_q[domain_list_t'(resend_domain)] <= resend_found;
      resend_index_q[domain_list_t'(resend_domain)] <= resend_index;
    end
  end

  lc_trk_dispatch #(
      .Cfg       (Cfg),
      .home_req_t(home_req_t),
      .tx_pkt_t  (tx_pkt_t)
  ) u_dispatch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .time_i(time_i),
      .link_up_i(link_up_i),
      .session_event_i(session_reset_i),
      .peer_reset_i(session_reset_i && peer_fresh_i),
      .answer_valid_i(coh_answer && !answer_stale),
      .answer_domain_i(coh_req_i.domain),
      .answer_htn_i(coh_req_i.htn),
      .answer_kind_i(coh_req_i.answer_kind),
      .answer_probe_i(coh_req_i.probe),
      .answer_releases_i(coh_req_i.releases),
      .answer_slot_i(answer_slot),
      .answer_owed_i(answer_owed),
      .orphan_valid_i(orphan_valid),
      .orphan_slot_i(orphan_slot),
      .orphan_line_i(orphan_line),
      .recovered_valid_i(recovered_valid),
      .keep_read_o(keep_read),
      .keep_read_domain_o(keep_read_domain),
      .keep_read_slot_o(keep_read_slot),
      .keep_data_i(keep_data),
      .answer_sent_o(answer_sent),
      .orphan_sent_o(orphan_sent),
      .recovered_sent_o(recovered_sent),
      .sent_slot_o(sent_slot),
      .alloc_i(alloc),
      .alloc_index_i(alloc_index),
      .alloc_line_i(alloc_line),
      .alloc_pid_i(alloc_pid),
      .alloc_prot_i(alloc_prot),
      .alloc_write_i(alloc_write),
      .alloc_mask_i(alloc_mask),
      .alloc_data_i(alloc_data),
      .alloc_sem_i(!alloc_coh && req_i.sem),
      .alloc_sem_op_i(alloc_sem_op),
      .line_o(tracker_line),
      .pid_o(tracker_pid),
      .resend_valid_i(resend_valid_q),
      .resend_index_i(resend_index_q),
      .tx_resend_o(tx_resend),
      .write_i(write_q),
      .coh_i(coh_q),
      .coh_op_i(coh_op_q),
      .peer_wait_i(peer_wait),
      .list_nonempty_i(dispatch_nonempty),
      .list_head_i(dispatch_head),
      .home_xfer_o(home_xfer),
      .home_domain_o(home_domain),
      .home_tracker_o(home_tracker),
      .tx_first_o(tx_first),
      .tx_domain_o(tx_domain),
      .tx_tracker_o(tx_tracker),
      .home_req_valid_o(home_req_valid_o),
      .home_req_o(home_req_o),
      .home_req_ready_i(home_req_ready_i),
      .sem_req_valid_o(sem_req_valid_o),
      .sem_req_o(sem_req_o),
      .tx_valid_o(tx_valid_o),
      .tx_pkt_o(tx_pkt_o),
      .tx_ready_i(tx_ready_i)
  );

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  // Response matching and the inbound buffer write port
  logic [NumTrackers-1:0] tracker_release;
  logic local_hit;
  index_t local_index;
  logic sem_hit;
  index_t sem_index;
  index_t rx_index;
  logic rx_hit;
  logic rx_late;
  logic rx_grant_hit;
  logic rx_grant_data;
  // Only the response codes and the grant are used here
  /* verilator lint_off UNUSEDSIGNAL */
  lc_rsp_body_t rx_body;
  lc_grant_body_t grant_body;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ReturnedTrackers-1:0] returned_hit;
  index_t [ReturnedTrackers-1:0] returned_index;
  logic inbound_we;
  index_t inbound_waddr;
  line_data_t inbound_wdata;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      tracker_release[t] = coh_op_q[t] inside {LC_COH_WRITE_BACK, LC_COH_EVICT};
    end
  end

  lc_trk_capture #(
      .Cfg       (Cfg),
      .home_rsp_t(home_rsp_t),
      .rx_pkt_t  (rx_pkt_t),
      .sem_rsp_t (sem_rsp_t)
  ) u_capture (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .session_reset_i (session_reset_i),
      .tracker_domain_i(tracker_domain),
      .home_wait_i     (tracker_home),
      .at_peer_i       (tracker_peer),
      .quarantine_i    (quarantine_q),
      .write_i         (write_q),
      .sem_i           (sem_q),
      .coh_i           (coh_q),
      .release_i       (tracker_release),
      .home_rsp_valid_i(home_rsp_valid_i),
      .home_rsp_i      (home_rsp_i),
      .home_rsp_ready_o(home_rsp_ready_o),
      .sem_rsp_valid_i (sem_rsp_valid_i),
      .sem_rsp_i       (sem_rsp_i),
      .rx_valid_i      (rx_valid_i),
      .rx_pkt_i        (rx_pkt_i),
      .local_hit_o     (local_hit),
      .local_index_o   (local_index),
      .sem_hit_o       (sem_hit),
      .sem_index_o     (sem_index),
      .rx_index_o      (rx_index),
      .rx_hit_o        (rx_hit),
      .rx_late_o       (rx_late),
      .rx_body_o       (rx_body),
      .rx_grant_hit_o  (rx_grant_hit),
      .rx_grant_data_o (rx_grant_data),
      .grant_body_o    (grant_body),
      .returned_hit_o  (returned_hit),
      .returned_index_o(returned_index),
      .granted_o       (granted_q),
      .inbound_we_o    (inbound_we),
      .inbound_waddr_o (inbound_waddr),
      .inbound_wdata_o (inbound_wdata)
  );

  // Read lines and write completions
  domain_t select_domain_q;
  logic retire;
  index_t retire_head;
  logic retire_last;
  lc_resp_e retire_worst;
  logic read_pick;
  index_t read_head;
  logic burst_pick;
  index_t burst_pick_head;
  line_data_t inbound_rdata;
  logic coh_read;
  index_t coh_choice_index;

  lc_trk_respond #(
      .Cfg       (Cfg),
      .line_rsp_t(line_rsp_t)
  ) u_respond (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .time_i            (time_i),
      .tables_i          (tables_i),
      .alloc_i           (alloc),
      .alloc_coh_i       (alloc_coh),
      .alloc_domain_i    (alloc_domain),
      .alloc_index_i     (alloc_index),
      .req_write_i       (req_i.write),
      .done_i            (tracker_done),
      .resp_i            (resp_q),
      .last_i            (last_q),
      .sem_i             (sem_q),
      .granted_i         (granted_q),
      .axi_id_i          (axi_id_q),
      .beats_i           (beats_q),
      .lane_i            (lane_q),
      .line_i            (tracker_line),
      .pid_i             (tracker_pid),
      .inbound_we_i      (inbound_we),
      .inbound_waddr_i   (inbound_waddr),
      .inbound_wdata_i   (inbound_wdata),
      .coh_read_i        (coh_read),
      .coh_choice_index_i(coh_choice_index),
      .inbound_rdata_o   (inbound_rdata),
      .select_domain_o   (select_domain_q),
      .retire_o          (retire),
      .retire_head_o     (retire_head),
      .retire_last_o     (retire_last),
      .retire_worst_o    (retire_worst),
      .read_pick_o       (read_pick),
      .read_head_o       (read_head),
      .burst_pick_o      (burst_pick),
      .burst_pick_head_o (burst_pick_head),
      .rd_rsp_valid_o    (rd_rsp_valid_o),
      .rd_rsp_o          (rd_rsp_o),
      .rd_rsp_room_i     (rd_rsp_room_i),
      .wr_rsp_valid_o    (wr_rsp_valid_o),
      .wr_rsp_o          (wr_rsp_o),
      .wr_rsp_room_i     (wr_rsp_room_i)
  );

  // Coherent responses and snoops from the peer
  logic   coh_take;
  index_t coh_index;
  logic   port_valid;
  index_t port_index;

  lc_trk_coh_rsp #(
      .Cfg           (Cfg),
      .rx_pkt_t      (rx_pkt_t),
      .coh_line_rsp_t(coh_line_rsp_t)
  ) u_coh_rsp (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .time_i                 (time_i),
      .session_reset_i        (session_reset_i),
      .rx_valid_i             (rx_valid_i),
      .rx_pkt_i               (rx_pkt_i),
      .link_snp_valid_o       (link_snp_valid_o),
      .link_snp_o             (link_snp_o),
      .link_snp_grants_o      (link_snp_grants_o),
      .grants_delivered_o     (grants_delivered_o),
      .select_domain_i        (select_domain_q),
      .tracker_domain_i       (tracker_domain),
      .done_i                 (tracker_done),
      .coh_i                  (coh_q),
      .coh_local_i            (coh_local_q),
      .coh_has_data_i         (coh_has_data_q),
      .coh_tag_i              (coh_tag_q),
      .line_i                 (tracker_line),
      .pid_i                  (tracker_pid),
      .resp_i                 (resp_q),
      .coh_state_i            (coh_state_q),
      .alloc_i                (alloc),
      .alloc_index_i          (alloc_index),
      .rx_grant_hit_i         (rx_grant_hit),
      .rx_index_i             (rx_index),
      .coh_read_o             (coh_read),
      .coh_choice_index_o     (coh_choice_index),
      .inbound_rdata_i        (inbound_rdata),
      .coh_take_o             (coh_take),
      .coh_index_o            (coh_index),
      .port_valid_o           (port_valid),
      .port_index_o           (port_index),
      .coh_rsp_valid_o        (coh_rsp_valid_o),
      .coh_rsp_o              (coh_rsp_o),
      .coh_rsp_ready_i        (coh_rsp_ready_i),
      .coh_delivered_i        (coh_delivered_i),
      .coh_delivered_valid_o  (coh_delivered_valid_o),
      .coh_delivered_domain_o (coh_delivered_domain_o),
      .coh_delivered_tracker_o(coh_delivered_tracker_o)
  );

  // ---------------------------------------------------------------------------
  // Tracker state
  // ---------------------------------------------------------------------------

  lc_trk_state #(
      .Cfg       (Cfg),
      .home_rsp_t(home_rsp_t),
      .sem_rsp_t (sem_rsp_t)
  ) u_state (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .session_reset_i  (session_reset_i),
      .session_timeout_i(session_timeout_i),
      .peer_fresh_i     (peer_fresh_i),
      .coh_i            (coh_q),
      .coh_op_i         (coh_op_q),
      .sem_i            (sem_q),
      .alloc_i          (alloc),
      .alloc_index_i    (alloc_index),
      .alloc_ok_i       (alloc_ok),
      .alloc_err_i      (alloc_err),
      .home_xfer_i      (home_xfer),
      .home_tracker_i   (home_tracker),
      .tx_first_i       (tx_first),
      .tx_tracker_i     (tx_tracker),
      .local_hit_i      (local_hit),
      .local_index_i    (local_index),
      .home_rsp_i       (home_rsp_i),
      .sem_rsp_i        (sem_rsp_i),
      .rx_body_i        (rx_body),
      .grant_body_i     (grant_body),
      .sem_hit_i        (sem_hit),
      .sem_index_i      (sem_index),
      .rx_index_i       (rx_index),
      .rx_hit_i         (rx_hit),
      .rx_late_i        (rx_late),
      .rx_grant_hit_i   (rx_grant_hit),
      .rx_grant_data_i  (rx_grant_data),
      .returned_hit_i   (returned_hit),
      .returned_index_i (returned_index),
      .retire_i         (retire),
      .retire_head_i    (retire_head),
      .retire_last_i    (retire_last),
      .retire_worst_i   (retire_worst),
      .read_pick_i      (read_pick),
      .read_head_i      (read_head),
      .burst_pick_i     (burst_pick),
      .burst_pick_head_i(burst_pick_head),
      .coh_take_i       (coh_take),
      .coh_index_i      (coh_index),
      .coh_delivered_i  (coh_delivered_i),
      .port_valid_i     (port_valid),
      .port_index_i     (port_index),
      .free_o           (tracker_free),
      .queued_o         (tracker_queued),
      .home_o           (tracker_home),
      .peer_o           (tracker_peer),
      .landing_o        (tracker_landing),
      .done_o           (tracker_done),
      .resend_o         (tracker_resend),
      .quarantine_o     (quarantine_q),
      .resp_o           (resp_q),
      .coh_state_o      (coh_state_q),
      .coh_has_data_o   (coh_has_data_q)
  );

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------

  // Requests waiting for dispatch, per domain and destination
  lc_trk_list #(
      .NumLists  (PairLists),
      .NumEntries(NumTrackers),
      .NumPops   (2)
  ) u_dispatch_list (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(alloc && alloc_ok),
      .push_list_i (pair_list(alloc_domain, alloc_remote)),
      .push_entry_i(alloc_index),
      .pop_valid_i ({tx_first && !tx_resend, home_xfer}),
      .pop_list_i  ({pair_list(tx_domain, 1'b1), pair_list(home_domain, 1'b0)}),
      .nonempty_o  (dispatch_nonempty),
      .head_o      (dispatch_head)
  );

`ifndef SYNTHESIS
  // The checks sample rst_ni synchronously to disable themselves
  // verilator lint_off SYNCASYNCNET

  // Allocation
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc |-> tracker_free[alloc_index] && !quarantine_q[alloc_index] &&
          tracker_domain[alloc_index] == alloc_domain)
  else $error("lc_trk: tracker allocated while busy or owned by another domain");

  // One request outstanding per tracker
  a_home_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_xfer |-> tracker_queued[home_tracker])
  else $error("lc_trk: local request from a tracker that is not queued");

  a_tx_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_first |-> (tx_resend ? tracker_resend[tx_tracker] : tracker_queued[tx_tracker]))
  else $error("lc_trk: request to the peer from a tracker that is not queued");

  a_coh_delivered_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coh_delivered_i |-> port_valid)
  else $error("lc_trk: coherent response delivered that lc_trk did not hand over");

  a_coh_rsp_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_rsp_valid_o |-> time_i.run && time_i.turn_cycle == LastCycle &&
          tables_i.rsp_owner[turn_next] == coh_rsp_o.domain)
  else $error("lc_trk: coherent response outside the cycle before its response turn");

  // Nothing lost or reordered while responses wait for room: each domain's
  // reads and bursts are numbered at allocation, and the selections must
  // follow those numbers without a gap
  typedef logic [7:0] serial_t;

  serial_t serial_q[NumTrackers];
  serial_t [NumDomains-1:0] read_alloc_q;
  serial_t [NumDomains-1:0] burst_alloc_q;
  serial_t [NumDomains-1:0] read_sent_q;
  serial_t [NumDomains-1:0] burst_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_alloc_q  <= '0;
      burst_alloc_q <= '0;
      read_sent_q   <= '0;
      burst_sent_q  <= '0;
    end else begin
      // A coherent allocation leaves req_i as it was, so it must not count
      if (alloc && !alloc_coh && !req_i.write) begin
        serial_q[alloc_index] <= read_alloc_q[domain_list_t'(alloc_domain)];
        read_alloc_q[domain_list_t'(alloc_domain)] <=
            read_alloc_q[domain_list_t'(alloc_domain)] + 1'b1;
      end
      if (alloc && !alloc_coh && req_i.write && req_i.burst_last) begin
        serial_q[alloc_index] <= burst_alloc_q[domain_list_t'(alloc_domain)];
        burst_alloc_q[domain_list_t'(alloc_domain)] <=
            burst_alloc_q[domain_list_t'(alloc_domain)] + 1'b1;
      end
      if (read_pick) begin
        read_sent_q[domain_list_t'(select_domain_q)] <=
            read_sent_q[domain_list_t'(select_domain_q)] + 1'b1;
      end
      if (burst_pick) begin
        burst_sent_q[domain_list_t'(select_domain_q)] <=
            burst_sent_q[domain_list_t'(select_domain_q)] + 1'b1;
      end
    end
  end

  a_read_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_pick |-> serial_q[read_head] == read_sent_q[domain_list_t'(select_domain_q)])
  else $error("lc_trk: read line selected out of allocation order");

  a_burst_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_pick |-> serial_q[burst_pick_head] == burst_sent_q[domain_list_t'(select_domain_q)])
  else $error("lc_trk: write completion selected out of burst order");

  // A read waiting for room keeps its tracker until it is selected
  for (genvar t = 0; t < NumTrackers; t++) begin : g_read_check
    a_read_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tracker_done[t] && !write_q[t] && !coh_q[t] &&
            !(read_pick && read_head == index_t'(t)) |=>
            tracker_done[t])
    else $error("lc_trk: read line released without being selected");
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
