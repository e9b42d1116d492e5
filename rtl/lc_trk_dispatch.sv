// Tracker dispatch to lc_home and lc_sched
//
// Each domain has a local and a remote list of queued trackers. In the cycle
// before the domain's rotation cycle we look at both heads, read the write
// data of at most one of them from the outbound buffer and offer the local
// request and the packet in the rotation cycle. A partial write to the peer
// goes out as WMASK and then WR in the next transfer of the domain's channel.
// A semaphore operation goes to lc_sem, which always takes it, or to the peer
// as one SEM_OP header packet. Answers to the peer's snoops wait in a pool
// per domain without a tracker and go ahead of the remote list once the
// write-backs and evicts they wait for have been sent. In the rotation after
// a data packet a read at the remote list's head goes first instead, so that
// it rides in that packet's slot, and while the port owes an answer after a
// dirty one the domain's reads wait for that position.
// Orphaned write-backs and RECOVERED from lc_trk_keep come next, before the
// write-backs and evicts sent again after a peer reset.

module lc_trk_dispatch
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type home_req_t = lc_home_req_t,
    parameter type tx_pkt_t = lc_tx_pkt_t,
    parameter type sem_req_t = lc_sem_req_t,
    localparam int unsigned NumTrackers = Cfg.num_trackers,
    localparam int unsigned IndexWidth = (NumTrackers > 1) ? $clog2(NumTrackers) : 1,
    localparam int unsigned PairLists = 2 * Cfg.num_domains,
    localparam int unsigned KeepSlotWidth = $clog2(
        AnswerBuffers + PeerSnoopLimit + Cfg.replay_depth
    )
) (
    input logic clk_i,
    input logic rst_ni,
    // Only the rotation fields of the time base are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic link_up_i,
    input logic session_event_i,
    // A new session after a reset of the peer die, which drops the answers
    input logic peer_reset_i,

    // Request fields, taken at every allocation, failed lines included
    input logic                          alloc_i,
    input logic         [IndexWidth-1:0] alloc_index_i,
    input line_offset_t                  alloc_line_i,
    input part_id_t                      alloc_pid_i,
    input logic         [           2:0] alloc_prot_i,
    input logic                          alloc_write_i,
    input line_mask_t                    alloc_mask_i,
    input line_data_t                    alloc_data_i,
    input logic                          alloc_sem_i,
    input lc_sem_op_e                    alloc_sem_op_i,

    // Snoop answers from lc_port, taken in the domain's rotation cycle
    input logic                           answer_valid_i,
    input domain_t                        answer_domain_i,
    input htn_field_t                     answer_htn_i,
    input lc_answer_e                     answer_kind_i,
    input logic                           answer_probe_i,
    input logic       [              7:0] answer_releases_i,
    input logic       [KeepSlotWidth-1:0] answer_slot_i,
    // Domains whose port still owes an answer, lc_trk_keep
    input logic       [   MaxDomains-1:0] answer_owed_i,

    // Dirty lines, orphaned write-backs and RECOVERED, lc_trk_keep
    input  logic         [   MaxDomains-1:0]                    orphan_valid_i,
    input  logic         [   MaxDomains-1:0][KeepSlotWidth-1:0] orphan_slot_i,
    input  line_offset_t [   MaxDomains-1:0]                    orphan_line_i,
    input  logic         [   MaxDomains-1:0]                    recovered_valid_i,
    output logic                                                keep_read_o,
    output domain_t                                             keep_read_domain_o,
    output logic         [KeepSlotWidth-1:0]                    keep_read_slot_o,
    input  line_data_t                                          keep_data_i,
    output logic                                                answer_sent_o,
    output logic                                                orphan_sent_o,
    output logic                                                recovered_sent_o,
    output logic         [KeepSlotWidth-1:0]                    sent_slot_o,

    // Line and partition of every tracker, for the response side
    output line_offset_t [NumTrackers-1:0] line_o,
    output part_id_t     [NumTrackers-1:0] pid_o,

    // Tracker state seen by the decision
    // A write-back or evict to send again after a peer reset, per domain
    input  logic [Cfg.num_domains-1:0]                 resend_valid_i,
    input  logic [Cfg.num_domains-1:0][IndexWidth-1:0] resend_index_i,
    output logic                                       tx_resend_o,

    input logic       [NumTrackers-1:0] write_i,
    input logic       [NumTrackers-1:0] coh_i,
    input lc_coh_op_e                   coh_op_i   [NumTrackers],
    input logic       [NumTrackers-1:0] peer_wait_i,

    // Dispatch lists, (domain, remote)
    input logic [PairLists-1:0]                 list_nonempty_i,
    input logic [PairLists-1:0][IndexWidth-1:0] list_head_i,

    // Transfers, for the tracker state and the list pops
    output logic                     home_xfer_o,
    output domain_t                  home_domain_o,
    output logic    [IndexWidth-1:0] home_tracker_o,
    output logic                     tx_first_o,
    output domain_t                  tx_domain_o,
    output logic    [IndexWidth-1:0] tx_tracker_o,

    // Local requests, lc_home
    output logic                       home_req_valid_o,
    output home_req_t                  home_req_o,
    input  logic      [MaxDomains-1:0] home_req_ready_i,

    // Semaphore operations homed here, lc_sem
    output logic     sem_req_valid_o,
    output sem_req_t sem_req_o,

    // Requests to the peer, lc_sched producer 0
    output logic                     tx_valid_o,
    output tx_pkt_t                  tx_pkt_o,
    input  logic    [MaxDomains-1:0] tx_ready_i
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned PairListWidth = $clog2(PairLists);
  localparam int unsigned DomainListWidth = (NumDomains > 1) ? $clog2(NumDomains) : 1;
  localparam int unsigned OutboundWidth = LineBytes + LineWidth;
  localparam logic [TurnCycleWidth-1:0] LastCycle = TurnCycleWidth'(Cfg.turn_cycles - 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [PairListWidth-1:0] pair_list_t;
  typedef logic [DomainListWidth-1:0] domain_list_t;

  typedef enum logic [2:0] {
    TX_RD,
    TX_WMASK,
    TX_WR,
    TX_SEM,
    TX_ANSWER,
    TX_ORPHAN,
    TX_RECOVERED
  } tx_kind_e;

  function automatic pair_list_t pair_list(domain_t domain, logic remote);
    return pair_list_t'({domain, remote});
  endfunction

  function automatic lc_opcode_e coh_opcode(lc_coh_op_e op);
    unique case (op)
      LC_COH_RD_UNIQUE: return LC_OP_RD_UNIQUE;
      LC_COH_CLEAN_UNIQUE: return LC_OP_CLEAN_UNIQ;
      LC_COH_WRITE_BACK: return LC_OP_WRITE_BACK;
      LC_COH_EVICT: return LC_OP_EVICT;
      default: return LC_OP_RD_SHARED;
    endcase
  endfunction

  // Decision for the domain whose rotation cycle comes next
  domain_t domain;
  logic decide;

  assign domain = (time_i.turn_cycle == LastCycle) ? '0 : domain_t'(time_i.turn_cycle + 1'b1);
  assign decide = time_i.run && (int'(domain) < int'(NumDomains));

  // Request fields
  logic [NumTrackers-1:0] partial_q;
  logic [NumTrackers-1:0] sem_q;
  lc_sem_op_e sem_op_q[NumTrackers];
  line_offset_t line_q[NumTrackers];
  part_id_t pid_q[NumTrackers];
  logic [2:0] prot_q[NumTrackers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
      sem_q <= '0;
    end else if (alloc_i) begin
      partial_q[alloc_index_i] <= alloc_write_i && !(&alloc_mask_i);
      sem_q[alloc_index_i] <= alloc_sem_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[alloc_index_i] <= alloc_line_i;
      pid_q[alloc_index_i] <= alloc_pid_i;
      prot_q[alloc_index_i] <= alloc_prot_i;
      sem_op_q[alloc_index_i] <= alloc_sem_op_i;
    end
  end

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      line_o[t] = line_q[t];
      pid_o[t]  = pid_q[t];
    end
  end

  // Snoop answers per domain
  localparam int unsigned AnswerDepth = PeerSnoopLimit;
  localparam int unsigned AnswerPtrWidth = $clog2(AnswerDepth);

  typedef logic [AnswerPtrWidth-1:0] answer_ptr_t;

  typedef logic [KeepSlotWidth-1:0] keep_slot_t;

  typedef struct packed {
    htn_field_t htn;
    lc_answer_e kind;
    logic       probe;
    logic [7:0] releases;
    keep_slot_t slot;
  } answer_t;

  logic [NumDomains-1:0] answer_ready;
  logic [NumDomains-1:0] answer_blocked;
  logic [NumDomains-1:0] dirty_last_q;
  answer_t [NumDomains-1:0] answer_head;
  answer_ptr_t [NumDomains-1:0] answer_index;
  answer_ptr_t tx_answer_index_q;
  logic answer_pop;
  logic release_sent;

  // Heads and what they need. The outbound buffer has one read port, so a
  // local write and a remote write or mask of one domain take turns, except
  // that the WR of a started pair always wins.
  //
  // Every domain's choice is worked out in parallel from its own flops, and
  // the turn cycle only selects one of them at the end. The lookups by head
  // are therefore made once per domain, but the time base is off the long
  // paths into the RAM addresses.
  logic [NumDomains-1:0] pair_valid_q;
  index_t [NumDomains-1:0] pair_tracker_q;
  logic [NumDomains-1:0] tx_first_q;
  logic [NumDomains-1:0] after_data_q;
  logic [NumDomains-1:0] head_read;

  typedef struct packed {
    index_t     home_head;
    logic       home_gets_ram;
    logic       home_offer;
    logic       pair_have;
    logic       resend_go;
    index_t     tx_tracker;
    tx_kind_e   tx_kind;
    logic       tx_gets_ram;
    logic       tx_offer;
    logic       ram_contention;
    logic       keep_read;
    keep_slot_t keep_slot;
  } choice_t;

  choice_t [NumDomains-1:0] domain_choice;
  choice_t choice;

  for (genvar d = 0; d < NumDomains; d++) begin : g_choice
    index_t home_head;
    logic home_have;
    logic home_wants_ram;
    index_t remote_head;
    logic pair_have;
    logic remote_have;
    logic remote_read;
    logic after_go;
    logic read_held;
    logic answer_go;
    logic keep_want;
    logic keep_go;
    logic resend_go;
    logic tx_have;
    index_t tx_tracker;
    tx_kind_e tx_kind;
    logic tx_wants_ram;
    logic tx_gets_ram;
    logic home_gets_ram;

    always_comb begin
      home_head = list_head_i[pair_list(domain_t'(d), 1'b0)];
      home_have = list_nonempty_i[pair_list(domain_t'(d), 1'b0)];
      remote_head = list_head_i[pair_list(domain_t'(d), 1'b1)];
      pair_have = pair_valid_q[d] && peer_wait_i[pair_tracker_q[d]];
      remote_have = list_nonempty_i[pair_list(domain_t'(d), 1'b1)] && link_up_i;
      remote_read = !write_i[remote_head] && !sem_q[remote_head] &&
          !(coh_i[remote_head] && coh_op_i[remote_head] == LC_COH_EVICT);
      keep_want = orphan_valid_i[d] || recovered_valid_i[d];

      // Right behind a data packet. Evicts keep their place behind the
      // answers, because the home takes an evict that crosses a snoop as a
      // miss.
      after_go = after_data_q[d] && remote_have && remote_read && !pair_have && !keep_want &&
          !resend_valid_i[d];

      // A read held back while the port owes an answer, after a dirty one,
      // leaves room for that answer and then rides in its data slot. An
      // answer that waits for a release lifts the hold, because the release
      // can be behind the read.
      read_held = remote_read && !after_data_q[d] && answer_owed_i[d] && dirty_last_q[d] &&
          !answer_blocked[d];

      answer_go = answer_ready[d] && link_up_i && !pair_have && !after_go;
      keep_go = keep_want && link_up_i && !pair_have && !answer_go;
      resend_go = resend_valid_i[d] && link_up_i && !pair_have && !answer_go && !keep_go;
      tx_have = pair_have || answer_go || keep_go || resend_go || (remote_have && !read_held);

      if (pair_have) begin
        tx_tracker = pair_tracker_q[d];
        tx_kind = TX_WR;
      end else if (answer_go) begin
        tx_tracker = remote_head;
        tx_kind = TX_ANSWER;
      end else if (keep_go) begin
        tx_tracker = remote_head;
        tx_kind = orphan_valid_i[d] ? TX_ORPHAN : TX_RECOVERED;
      end else if (resend_go) begin
        tx_tracker = resend_index_i[d];
        tx_kind = write_i[resend_index_i[d]] ? TX_WR : TX_RD;
      end else begin
        tx_tracker = remote_head;
        if (sem_q[remote_head]) tx_kind = TX_SEM;
        else if (!write_i[remote_head]) tx_kind = TX_RD;
        else if (partial_q[remote_head]) tx_kind = TX_WMASK;
        else tx_kind = TX_WR;
      end

      home_wants_ram = home_have && write_i[home_head] && !sem_q[home_head];
      tx_wants_ram = tx_have && (tx_kind inside {TX_WMASK, TX_WR});
      tx_gets_ram = tx_wants_ram && (pair_have || !home_wants_ram || tx_first_q[d]);
      home_gets_ram = home_wants_ram && !tx_gets_ram;

      domain_choice[d] = '{
          home_head: home_head,
          home_gets_ram: home_gets_ram,
          home_offer: home_have && (!home_wants_ram || home_gets_ram),
          pair_have: pair_have,
          resend_go: resend_go,
          tx_tracker: tx_tracker,
          tx_kind: tx_kind,
          tx_gets_ram: tx_gets_ram,
          tx_offer: tx_have && (!tx_wants_ram || tx_gets_ram),
          ram_contention: home_wants_ram && tx_wants_ram && !pair_have,
          keep_read: (answer_go && answer_head[d].kind == LC_ANSWER_DIRTY &&
                      !answer_head[d].probe) || (keep_go && orphan_valid_i[d]),
          keep_slot: answer_go ? answer_head[d].slot : orphan_slot_i[d]
      };
    end

    assign head_read[d] = remote_have && remote_read;
  end

  // One-hot select by the turn cycle. A domain beyond NumDomains selects
  // nothing, and decide is low then.
  always_comb begin
    choice = '0;
    for (int d = 0; d < NumDomains; d++) begin
      if (domain == domain_t'(d)) choice = choice | domain_choice[d];
    end
  end

  index_t home_head;
  logic home_gets_ram;
  logic home_offer;
  logic pair_have;
  logic tx_gets_ram;
  logic tx_offer;
  logic ram_contention;
  logic resend_go;
  index_t tx_tracker;
  tx_kind_e tx_kind;

  assign home_head = choice.home_head;
  assign home_gets_ram = choice.home_gets_ram;
  assign home_offer = decide && choice.home_offer;
  assign pair_have = choice.pair_have;
  assign resend_go = choice.resend_go;
  assign tx_tracker = choice.tx_tracker;
  assign tx_kind = choice.tx_kind;
  assign tx_gets_ram = choice.tx_gets_ram;
  assign tx_offer = decide && choice.tx_offer;
  assign ram_contention = choice.ram_contention;

  // Write masks and data, by tracker
  //
  // While run is low between the decision and the rotation cycle we read the
  // same line again every cycle, because the RAM output is valid only in the
  // cycle after a read.
  logic outbound_re;
  index_t outbound_raddr;
  logic outbound_read_q;
  index_t outbound_raddr_q;
  logic [OutboundWidth-1:0] outbound_rdata;
  line_mask_t outbound_mask;
  line_data_t outbound_data;

  assign outbound_re = decide && (tx_gets_ram || home_gets_ram);
  assign outbound_raddr = tx_gets_ram ? tx_tracker : home_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outbound_read_q  <= 1'b0;
      outbound_raddr_q <= '0;
    end else if (time_i.run) begin
      outbound_read_q  <= outbound_re;
      outbound_raddr_q <= outbound_raddr;
    end
  end

  assign outbound_mask = outbound_rdata[LineWidth+:LineBytes];
  assign outbound_data = outbound_rdata[LineWidth-1:0];

  lc_ram_1r1w #(
      .Depth(NumTrackers),
      .Width(OutboundWidth)
  ) u_outbound_buffer (
      .clk_i  (clk_i),
      .we_i   (alloc_i && alloc_write_i),
      .waddr_i(alloc_index_i),
      .wdata_i({alloc_mask_i, alloc_data_i}),
      .re_i   (outbound_re || (outbound_read_q && !time_i.run)),
      .raddr_i(time_i.run ? outbound_raddr : outbound_raddr_q),
      .rdata_o(outbound_rdata)
  );

  // Offers, held until the domain's rotation cycle comes with run high
  logic home_offer_q;
  domain_t home_domain_q;
  index_t home_tracker_q;
  logic home_write_q;
  logic home_sem_q;
  lc_sem_op_e home_sem_op_q;
  line_offset_t home_line_q;
  part_id_t home_pid_q;
  logic [2:0] home_prot_q;
  logic home_coh_q;
  lc_coh_op_e home_op_q;
  logic tx_offer_q;
  domain_t tx_domain_q;
  index_t tx_tracker_q;
  tx_kind_e tx_kind_q;
  logic tx_pair_q;
  lc_sem_op_e tx_sem_op_q;
  line_offset_t tx_line_q;
  part_id_t tx_pid_q;
  logic [2:0] tx_prot_q;
  logic tx_coh_q;
  lc_coh_op_e tx_op_q;
  logic tx_resend_q;
  keep_slot_t tx_orphan_slot_q;
  line_offset_t tx_orphan_line_q;
  // The release count only matters to the decision
  /* verilator lint_off UNUSEDSIGNAL */
  answer_t tx_answer_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_offer_q <= 1'b0;
      home_domain_q <= '0;
      home_tracker_q <= '0;
      home_write_q <= 1'b0;
      home_sem_q <= 1'b0;
      tx_offer_q <= 1'b0;
      tx_domain_q <= '0;
      tx_tracker_q <= '0;
      tx_kind_q <= TX_RD;
      tx_pair_q <= 1'b0;
      tx_first_q <= '0;
      tx_resend_q <= 1'b0;
    end else begin
      if (decide) begin
        home_offer_q   <= home_offer;
        home_domain_q  <= domain;
        home_tracker_q <= home_head;
        home_write_q   <= write_i[home_head];
        home_sem_q     <= sem_q[home_head];
      end else if (time_i.run && (time_i.turn_cycle == home_domain_q)) begin
        home_offer_q <= 1'b0;
      end

      // A session event voids a pending packet offer, so that a pair never
      // ends with a WR of a lost session
      if (session_event_i) begin
        tx_offer_q <= 1'b0;
      end else if (decide) begin
        tx_offer_q <= tx_offer;
      end else if (time_i.run && (time_i.turn_cycle == tx_domain_q)) begin
        tx_offer_q <= 1'b0;
      end
      if (decide) begin
        tx_domain_q <= domain;
        tx_tracker_q <= tx_tracker;
        tx_kind_q <= tx_kind;
        tx_pair_q <= pair_have;
        tx_resend_q <= resend_go;
      end

      if (decide && ram_contention) begin
        tx_first_q[domain_list_t'(domain)] <= !tx_gets_ram;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      home_line_q   <= line_q[home_head];
      home_pid_q    <= pid_q[home_head];
      home_prot_q   <= prot_q[home_head];
      home_sem_op_q <= sem_op_q[home_head];
      home_coh_q    <= coh_i[home_head];
      home_op_q     <= coh_op_i[home_head];
      tx_line_q     <= line_q[tx_tracker];
      tx_sem_op_q   <= sem_op_q[tx_tracker];
      tx_pid_q      <= pid_q[tx_tracker];
      tx_prot_q     <= prot_q[tx_tracker];
      tx_coh_q      <= coh_i[tx_tracker];
      tx_op_q       <= coh_op_i[tx_tracker];
      tx_answer_q   <= answer_head[domain_list_t'(domain)];
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      tx_orphan_slot_q  <= orphan_slot_i[domain];
      tx_orphan_line_q  <= orphan_line_i[domain];
      tx_answer_index_q <= answer_index[domain_list_t'(domain)];
    end
  end

  // Answer pools
  answer_t new_answer;

  assign new_answer = '{
          htn: answer_htn_i,
          kind: answer_kind_i,
          probe: answer_probe_i,
          releases: answer_releases_i,
          slot: answer_slot_i
      };

  lc_trk_answer #(
      .Cfg     (Cfg),
      .answer_t(answer_t)
  ) u_answer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .peer_reset_i  (peer_reset_i),
      .push_valid_i  (answer_valid_i),
      .push_domain_i (answer_domain_i),
      .push_answer_i (new_answer),
      .pop_valid_i   (answer_pop),
      .pop_domain_i  (tx_domain_q),
      .pop_index_i   (tx_answer_index_q),
      .release_sent_i(release_sent),
      .ready_o       (answer_ready),
      .head_o        (answer_head),
      .index_o       (answer_index),
      .blocked_o     (answer_blocked)
  );

  // Dirty lines of answers and orphaned write-backs are read from
  // lc_trk_keep. As for the outbound buffer, the line is read again in every
  // held cycle.
  logic keep_re;
  logic keep_read_q;
  keep_slot_t keep_slot;
  domain_t keep_domain_q;
  keep_slot_t keep_slot_q;
  line_data_t answer_rdata;

  assign keep_re = decide && choice.keep_read;
  assign keep_slot = choice.keep_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_read_q   <= 1'b0;
      keep_domain_q <= '0;
      keep_slot_q   <= '0;
    end else if (time_i.run) begin
      keep_read_q   <= keep_re;
      keep_domain_q <= domain;
      keep_slot_q   <= keep_slot;
    end
  end

  assign keep_read_o = keep_re || (keep_read_q && !time_i.run);
  assign keep_read_domain_o = time_i.run ? domain : keep_domain_q;
  assign keep_read_slot_o = time_i.run ? keep_slot : keep_slot_q;
  assign answer_rdata = keep_data_i;

  // Local requests
  assign home_req_valid_o = home_offer_q && time_i.run && (time_i.turn_cycle == home_domain_q) &&
      !home_sem_q;
  assign sem_req_valid_o = home_offer_q && time_i.run && (time_i.turn_cycle == home_domain_q) &&
      home_sem_q;
  assign home_xfer_o = (home_req_valid_o && home_req_ready_i[home_domain_q]) || sem_req_valid_o;
  assign home_domain_o = home_domain_q;
  assign home_tracker_o = home_tracker_q;

  always_comb begin
    home_req_o = '0;
    home_req_o.domain = home_domain_q;
    home_req_o.tracker = tracker_t'(home_tracker_q);
    home_req_o.write = home_write_q;
    home_req_o.line = home_line_q;
    home_req_o.pid = home_pid_q;
    home_req_o.prot = home_prot_q;
    home_req_o.coh = home_coh_q;
    if (home_coh_q) home_req_o.coh_op = home_op_q;
    if (home_write_q) begin
      home_req_o.mask = outbound_mask;
      home_req_o.data = outbound_data;
    end

    sem_req_o = '0;
    sem_req_o.domain = home_domain_q;
    sem_req_o.tracker = tracker_t'(home_tracker_q);
    sem_req_o.op = home_sem_op_q;
    sem_req_o.sem = home_line_q[SemWidth-1:0];
    sem_req_o.pid = home_pid_q;
  end

  // Packets to the peer. No packet enters a transmit queue in the cycle in
  // which a session event empties it.
  logic tx_xfer;
  lc_req_body_t tx_req_body;
  lc_mask_body_t tx_mask_body;
  lc_sem_body_t tx_sem_body;
  lc_answer_body_t tx_answer_body;
  lc_req_body_t tx_orphan_body;

  assign tx_valid_o = tx_offer_q && time_i.run && (time_i.turn_cycle == tx_domain_q) &&
      !session_event_i;
  assign tx_xfer = tx_valid_o && tx_ready_i[tx_domain_q];
  assign tx_first_o = tx_xfer && !tx_pair_q &&
      !(tx_kind_q inside {TX_ANSWER, TX_ORPHAN, TX_RECOVERED});
  assign tx_resend_o = tx_resend_q;
  assign answer_pop = tx_xfer && (tx_kind_q == TX_ANSWER);
  assign answer_sent_o = answer_pop && tx_answer_q.kind == LC_ANSWER_DIRTY && !tx_answer_q.probe;
  assign orphan_sent_o = tx_xfer && (tx_kind_q == TX_ORPHAN);
  assign recovered_sent_o = tx_xfer && (tx_kind_q == TX_RECOVERED);
  assign sent_slot_o = (tx_kind_q == TX_ORPHAN) ? tx_orphan_slot_q : tx_answer_q.slot;
  // A release sent again after a peer reset was counted the first time
  assign release_sent = tx_first_o && !tx_resend_q && tx_coh_q &&
      (tx_op_q inside {LC_COH_WRITE_BACK, LC_COH_EVICT});
  assign tx_domain_o = tx_domain_q;
  assign tx_tracker_o = tx_tracker_q;

  always_comb begin
    tx_req_body = '0;
    tx_req_body.line = tx_line_q;
    tx_req_body.pid = tx_pid_q;
    tx_req_body.prot = tx_prot_q;
    tx_mask_body = '0;
    tx_mask_body.mask = outbound_mask;
    tx_sem_body = '0;
    tx_sem_body.sem = tx_line_q[SemWidth-1:0];
    tx_sem_body.pid = tx_pid_q;
    tx_sem_body.op = tx_sem_op_q;
    tx_answer_body = '0;
    tx_answer_body.answer = tx_answer_q.kind;
    tx_orphan_body = '0;
    tx_orphan_body.line = tx_orphan_line_q;

    tx_pkt_o = '0;
    tx_pkt_o.domain = tx_domain_q;
    tx_pkt_o.pkt.tracker = tracker_t'(tx_tracker_q);
    unique case (tx_kind_q)
      TX_WMASK: begin
        tx_pkt_o.pkt.opcode = LC_OP_WMASK;
        tx_pkt_o.pkt.body   = tx_mask_body;
      end
      TX_ANSWER: begin
        tx_pkt_o.pkt.tracker = tx_answer_q.htn;
        if (tx_answer_q.probe) begin
          tx_pkt_o.pkt.opcode = LC_OP_PROBE_RSP;
        end else if (tx_answer_q.kind == LC_ANSWER_DIRTY) begin
          tx_pkt_o.pkt.opcode = LC_OP_SNP_RSP_DAT;
          tx_pkt_o.pkt.body = tx_answer_body;
          tx_pkt_o.has_data = 1'b1;
          tx_pkt_o.data = answer_rdata;
        end else begin
          tx_pkt_o.pkt.opcode = LC_OP_SNP_RSP;
          tx_pkt_o.pkt.body   = tx_answer_body;
        end
      end
      TX_ORPHAN: begin
        tx_pkt_o.pkt.opcode  = LC_OP_ORPHAN_WB;
        tx_pkt_o.pkt.tracker = tracker_t'(tx_orphan_slot_q);
        tx_pkt_o.pkt.body    = tx_orphan_body;
        tx_pkt_o.has_data = 1'b1;
        tx_pkt_o.data = answer_rdata;
      end
      TX_RECOVERED: begin
        tx_pkt_o.pkt.opcode  = LC_OP_RECOVERED;
        tx_pkt_o.pkt.tracker = '0;
      end
      TX_WR: begin
        tx_pkt_o.pkt.opcode = tx_coh_q ? LC_OP_WRITE_BACK : LC_OP_WR;
        tx_pkt_o.pkt.body = tx_req_body;
        tx_pkt_o.has_data = 1'b1;
        tx_pkt_o.data = outbound_data;
      end
      TX_SEM: begin
        tx_pkt_o.pkt.opcode = LC_OP_SEM_OP;
        tx_pkt_o.pkt.body   = tx_sem_body;
      end
      default: begin
        tx_pkt_o.pkt.opcode = tx_coh_q ? coh_opcode(tx_op_q) : LC_OP_RD;
        tx_pkt_o.pkt.body   = tx_req_body;
      end
    endcase
  end

  // Data packets taken, and the kind of the last answer from the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_data_q <= '0;
    end else if (session_event_i) begin
      after_data_q <= '0;
    end else if (tx_xfer) begin
      after_data_q[domain_list_t'(tx_domain_q)] <= tx_pkt_o.has_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_last_q <= '0;
    end else if (answer_valid_i) begin
      dirty_last_q[domain_list_t'(answer_domain_i)] <= answer_kind_i == LC_ANSWER_DIRTY &&
          !answer_probe_i;
    end
  end

  // Started partial writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q   <= '0;
      pair_tracker_q <= '0;
    end else if (session_event_i) begin
      pair_valid_q <= '0;
    end else if (tx_xfer) begin
      if (tx_kind_q == TX_WMASK) begin
        pair_valid_q[domain_list_t'(tx_domain_q)]   <= 1'b1;
        pair_tracker_q[domain_list_t'(tx_domain_q)] <= tx_tracker_q;
      end else if (tx_pair_q) begin
        pair_valid_q[domain_list_t'(tx_domain_q)] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // The checks sample rst_ni synchronously to disable themselves
  // verilator lint_off SYNCASYNCNET

  // Rotation channels
  a_home_req_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      home_req_valid_o |-> time_i.run && time_i.turn_cycle == home_req_o.domain)
  else $error("lc_trk_dispatch: local request outside its domain's rotation cycle");

  a_sem_req_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sem_req_valid_o |-> time_i.run && time_i.turn_cycle == sem_req_o.domain)
  else $error("lc_trk_dispatch: semaphore operation outside its domain's rotation cycle");

  a_tx_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_o |-> time_i.run && time_i.turn_cycle == tx_pkt_o.domain)
  else $error("lc_trk_dispatch: packet outside its domain's rotation cycle");

  // Pairs and link
  a_pair_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_xfer && pair_valid_q[domain_list_t'(tx_domain_q)] |->
          tx_pair_q && tx_kind_q == TX_WR &&
          tx_tracker_q == pair_tracker_q[domain_list_t'(tx_domain_q)])
  else $error("lc_trk_dispatch: WMASK not followed by the WR of its tracker");

  a_pair_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_xfer && tx_pair_q |-> peer_wait_i[tx_tracker_q])
  else $error("lc_trk_dispatch: WR of a pair whose tracker no longer waits on the peer");

  a_peer_link_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_offer && !pair_have |-> link_up_i)
  else $error("lc_trk_dispatch: new request to the peer while the link is not up");

  // Reads behind data packets
  a_read_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_offer && !pair_have && !resend_go && tx_kind == TX_RD &&
      head_read[domain_list_t'(domain)] && answer_owed_i[domain] &&
      dirty_last_q[domain_list_t'(domain)] && !answer_blocked[domain_list_t'(domain)] |->
          after_data_q[domain_list_t'(domain)])
  else $error("lc_trk_dispatch: read offered while a dirty answer is expected and no data leads");

  a_answer_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide && after_data_q[domain_list_t'(domain)] && choice.tx_kind == TX_ANSWER &&
      !orphan_valid_i[domain] && !recovered_valid_i[domain] &&
      !resend_valid_i[domain_list_t'(domain)] |-> !head_read[domain_list_t'(domain)])
  else $error("lc_trk_dispatch: answer offered ahead of a read after a data packet");

  a_ram_single_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(home_gets_ram && tx_gets_ram))
  else $error("lc_trk_dispatch: two users of the outbound buffer read port");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
