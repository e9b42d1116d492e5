// Semaphore answers and notifications to the peer
//
// Answers to operations from the peer wait as one bit per tracker number, and
// notifications as one bit per semaphore and subscriber domain, so neither
// needs a queue and nothing is lost while a transmit queue is full. In the
// turn cycle before a domain's rotation cycle we take that domain's lowest
// waiting answer, or else all its waiting notifications, out of the bits and
// offer them as one packet. A packet the queue refuses goes back into the bits.

module lc_sem_tx
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type tx_pkt_t = lc_tx_pkt_t
) (
    input logic clk_i,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the rotation fields of the time base are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic session_reset_i,

    // Answers to the peer, one per operation from the link
    input logic     answer_valid_i,
    input domain_t  answer_domain_i,
    input tracker_t answer_tracker_i,
    input lc_resp_e answer_resp_i,
    input logic     answer_granted_i,

    // Releases to report, per subscriber domain on the peer
    input logic [MaxDomains-1:0][SemHomed-1:0] notify_set_i,

    // Transmit queue, lc_sched producer 2
    output logic                     tx_valid_o,
    output tx_pkt_t                  tx_pkt_o,
    input  logic    [MaxDomains-1:0] tx_ready_i
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned NumTrackers = 1 << TrackerWidth;
  localparam logic [TurnCycleWidth-1:0] LastCycle = TurnCycleWidth'(Cfg.turn_cycles - 1);

  typedef logic [TrackerWidth-1:0] index_t;

  // Waiting answers, by tracker number of the requester
  logic [NumTrackers-1:0] answer_wait_q;
  domain_t [NumTrackers-1:0] answer_domain_q;
  lc_resp_e [NumTrackers-1:0] answer_resp_q;
  logic [NumTrackers-1:0] answer_granted_q;

  // Waiting notifications, by subscriber domain and semaphore
  logic [MaxDomains-1:0][SemHomed-1:0] notify_wait_q;

  // Decision for the domain whose rotation cycle comes next
  domain_t domain;
  logic decide;
  logic [NumTrackers-1:0] answer_candidates;
  logic answer_found;
  index_t answer_index;
  logic notify_found;

  assign domain = (time_i.turn_cycle == LastCycle) ? '0 : domain_t'(time_i.turn_cycle + 1'b1);
  assign decide = time_i.run && (int'(domain) < int'(NumDomains)) && !session_reset_i;

  always_comb begin
    for (int t = 0; t < NumTrackers; t++) begin
      answer_candidates[t] = answer_wait_q[t] && (answer_domain_q[t] == domain);
    end
  end

  lc_trk_pick #(
      .Width(NumTrackers)
  ) u_pick (
      .request_i(answer_candidates),
      .valid_o  (answer_found),
      .index_o  (answer_index)
  );

  assign notify_found = notify_wait_q[domain] != '0;

  // Offer
  logic offer_q;
  logic offer_answer_q;
  domain_t offer_domain_q;
  index_t offer_tracker_q;
  lc_resp_e offer_resp_q;
  logic offer_granted_q;
  logic [SemHomed-1:0] offer_released_q;
  logic offer_cycle;
  logic xfer;
  logic give_back;

  assign offer_cycle = time_i.run && (time_i.turn_cycle == offer_domain_q);
  assign tx_valid_o = offer_q && offer_cycle && !session_reset_i;
  assign xfer = tx_valid_o && tx_ready_i[offer_domain_q];
  assign give_back = tx_valid_o && !xfer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= 1'b0;
      offer_answer_q <= 1'b0;
      offer_domain_q <= '0;
      offer_tracker_q <= '0;
      offer_resp_q <= LC_RESP_OKAY;
      offer_granted_q <= 1'b0;
      offer_released_q <= '0;
    end else if (session_reset_i) begin
      offer_q <= 1'b0;
    end else if (decide) begin
      offer_q <= answer_found || notify_found;
      offer_answer_q <= answer_found;
      offer_domain_q <= domain;
      offer_tracker_q <= answer_index;
      offer_resp_q <= answer_resp_q[answer_index];
      offer_granted_q <= answer_granted_q[answer_index];
      offer_released_q <= answer_found ? '0 : notify_wait_q[domain];
    end else if (offer_cycle) begin
      offer_q <= 1'b0;
    end
  end

  always_comb begin
    lc_sem_rsp_body_t rsp_body;
    lc_sem_notify_body_t notify_body;
    rsp_body = '0;
    rsp_body.resp = offer_resp_q;
    rsp_body.granted = offer_granted_q;
    notify_body = '0;
    notify_body.released = offer_released_q;

    tx_pkt_o = '0;
    tx_pkt_o.domain = offer_domain_q;
    if (offer_answer_q) begin
      tx_pkt_o.pkt.opcode = LC_OP_SEM_RSP;
      tx_pkt_o.pkt.tracker = offer_tracker_q;
      tx_pkt_o.pkt.body = rsp_body;
    end else begin
      tx_pkt_o.pkt.opcode = LC_OP_SEM_NOTIFY;
      tx_pkt_o.pkt.body   = notify_body;
    end
  end

  // Waiting bits. What a decision takes out comes back when the queue
  // refuses it, so a release that lands between decision and offer is kept.
  logic [MaxDomains-1:0][SemHomed-1:0] notify_next;

  always_comb begin
    for (int d = 0; d < MaxDomains; d++) begin
      logic [SemHomed-1:0] taken;
      logic [SemHomed-1:0] returned;
      taken = (decide && !answer_found && domain == domain_t'(d)) ? notify_wait_q[d] : '0;
      returned = (give_back && !offer_answer_q && offer_domain_q == domain_t'(d)) ?
          offer_released_q : '0;
      notify_next[d] = (notify_wait_q[d] & ~taken) | returned | notify_set_i[d];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_wait_q <= '0;
      notify_wait_q <= '0;
    end else if (session_reset_i) begin
      answer_wait_q <= '0;
      notify_wait_q <= '0;
    end else begin
      if (decide && answer_found) answer_wait_q[answer_index] <= 1'b0;
      if (give_back && offer_answer_q) answer_wait_q[offer_tracker_q] <= 1'b1;
      if (answer_valid_i) answer_wait_q[answer_tracker_i] <= 1'b1;

      notify_wait_q <= notify_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_valid_i) begin
      answer_domain_q[answer_tracker_i]  <= answer_domain_i;
      answer_resp_q[answer_tracker_i]    <= answer_resp_i;
      answer_granted_q[answer_tracker_i] <= answer_granted_i;
    end
  end

`ifndef SYNTHESIS
  a_tx_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_o |-> time_i.run && time_i.turn_cycle == tx_pkt_o.domain)
  else $error("lc_sem_tx: packet outside its domain's rotation cycle");

  // A tracker has one operation outstanding, so its answer bit is free
  a_answer_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_valid_i |-> !answer_wait_q[answer_tracker_i] &&
          !(offer_q && offer_answer_q && offer_tracker_q == answer_tracker_i))
  else $error("lc_sem_tx: second answer for a tracker number");

  a_give_back_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      give_back && offer_answer_q |-> !answer_wait_q[offer_tracker_q])
  else $error("lc_sem_tx: refused answer found its bit set");

  a_offer_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_o && !offer_answer_q |-> offer_released_q != '0)
  else $error("lc_sem_tx: empty notification offered");
`endif

endmodule
