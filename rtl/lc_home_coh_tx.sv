// Coherent packets of the home to the peer, one set of queues per domain
//
// Each domain sends its answers written first, then the answer taken that
// lc_home_coh_confirm asks for, then its snoops, then done packets with up to
// two returned tracker numbers (one from a write-back, one from an evict,
// which can come back in the same cycle). Snoops leave in runs of a full
// header slot, and answers written for a reset peer are dropped one per cycle.

module lc_home_coh_tx
  import lc_pkg::*;
  import lc_sf_pkg::htn_t;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type tx_pkt_t = lc_tx_pkt_t,
    localparam int unsigned NumDomains = Cfg.num_domains
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic peer_reset_i,

    // Snoops and back-invalidations
    input logic    [NumDomains-1:0] snoop_push_i,
    input lc_pkt_t [NumDomains-1:0] snoop_pkt_i,

    // Kept dirty answer written to memory
    input logic    written_push_i,
    input domain_t written_domain_i,
    input htn_t    written_htn_i,

    // Answer taken of each domain, requested and sent
    input  logic [NumDomains-1:0] taken_request_i,
    output logic [NumDomains-1:0] taken_sent_o,

    // Tracker numbers returned by write-backs and evicts
    input logic     wb_return_i,
    input domain_t  wb_return_domain_i,
    input tracker_t wb_return_tracker_i,
    input logic     evict_return_i,
    input domain_t  evict_return_domain_i,
    input tracker_t evict_return_tracker_i,

    // Transmit channel
    output logic    [NumDomains-1:0] tx_ready_o,
    output tx_pkt_t [NumDomains-1:0] tx_pkt_o,
    input  logic    [NumDomains-1:0] tx_pop_i,
    output logic    [NumDomains-1:0] tx_first_o,

    // Answers written that left the queue, sent or dropped
    output logic [NumDomains-1:0] written_sent_o,
    output htn_t [NumDomains-1:0] written_htn_o
);

  // Header packets in one link slot
  localparam int unsigned SlotHeaders = 5;
  localparam int unsigned SnoopCountWidth = $clog2(PeerSnoopLimit + 1);
  localparam int unsigned NumTrackers = Cfg.num_trackers;
  localparam int unsigned PacketWidth = $bits(lc_pkt_t);

  // Answers written for the old peer after a peer reset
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
        if (peer_reset_i) written_flush_q[d] <= 1'b1;
        else if (!written_waiting[d]) written_flush_q[d] <= 1'b0;
      end
    end
  end

  // Queues per domain
  logic [NumDomains-1:0] written_pop;

  for (genvar d = 0; d < NumDomains; d++) begin : g_tx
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
    logic taken_pop;
    logic done_pop;
    logic [3:0] unused_full;
    lc_grant_body_t done_body;

    assign written_push = written_push_i && (written_domain_i == domain_t'(d));
    assign wb_return_push = wb_return_i && (wb_return_domain_i == domain_t'(d)) && !peer_reset_i;
    assign evict_return_push = evict_return_i && (evict_return_domain_i == domain_t'(d)) &&
        !peer_reset_i;

    lc_home_fifo #(
        .Width(PacketWidth),
        .Depth(PeerSnoopLimit)
    ) u_snoop_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (peer_reset_i),
        .push_i     (snoop_push_i[d]),
        .push_data_i(snoop_pkt_i[d]),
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
        .push_data_i(written_htn_i),
        .pop_i      (written_pop[d]),
        .head_o     (written_htn_o[d]),
        .empty_o    (written_empty),
        .full_o     (unused_full[1])
    );

    lc_home_fifo #(
        .Width(TrackerWidth),
        .Depth(NumTrackers)
    ) u_wb_return_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (peer_reset_i),
        .push_i     (wb_return_push),
        .push_data_i(wb_return_tracker_i),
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
        .flush_i    (peer_reset_i),
        .push_i     (evict_return_push),
        .push_data_i(evict_return_tracker_i),
        .pop_i      (done_pop && !evict_return_empty),
        .head_o     (evict_return_head),
        .empty_o    (evict_return_empty),
        .full_o     (unused_full[3])
    );

    logic written_offered;

    assign written_waiting[d] = !written_empty;
    assign written_offered = !written_empty && !written_flush_q[d];
    assign written_pop[d] = written_flush_q[d] ? written_drain[d] : (tx_pop_i[d] && !written_empty);
    assign written_sent_o[d] = written_pop[d];

    // Answer taken, held by lc_home_coh_confirm until it is sent
    logic taken_any;

    assign taken_any = taken_request_i[d];
    assign taken_pop = tx_pop_i[d] && !written_offered && taken_any;
    assign taken_sent_o[d] = taken_pop;
    assign snoop_pop = tx_pop_i[d] && !written_offered && !taken_any && !snoop_empty;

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
        snoop_count_q <= snoop_count_q + SnoopCountWidth'(snoop_push_i[d]) -
            SnoopCountWidth'(snoop_pop);
        if (snoop_pop) begin
          if (run_left_q != '0) run_left_q <= run_left_q - 1'b1;
          else if (run_start) run_left_q <= SnoopCountWidth'(SlotHeaders - 1);
        end
      end
    end

    assign tx_first_o[d] = (run_left_q != '0) || run_start;
    assign done_pop = tx_pop_i[d] && !written_offered && !taken_any && snoop_empty;

    always_comb begin
      done_body = '0;
      if (!wb_return_empty) done_body.returned[0] = '{valid: 1'b1, tracker: wb_return_head};
      if (!evict_return_empty) done_body.returned[1] = '{valid: 1'b1, tracker: evict_return_head};
    end

    assign tx_ready_o[d] = written_offered || taken_any || !snoop_empty || !wb_return_empty ||
        !evict_return_empty;

    always_comb begin
      tx_pkt_o[d] = '0;
      tx_pkt_o[d].domain = domain_t'(d);
      if (written_offered) begin
        tx_pkt_o[d].pkt.opcode  = LC_OP_ANSWER_WRITTEN;
        tx_pkt_o[d].pkt.tracker = tracker_t'(written_htn_o[d]);
      end else if (taken_any) begin
        tx_pkt_o[d].pkt.opcode = LC_OP_ANSWER_TAKEN;
      end else if (!snoop_empty) begin
        tx_pkt_o[d].pkt = lc_pkt_t'(snoop_head);
      end else begin
        tx_pkt_o[d].pkt.opcode = LC_OP_COH_DONE;
        tx_pkt_o[d].pkt.body   = done_body;
      end
    end
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  a_written_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(written_sent_o))
  else $error("lc_home_coh_tx: two answers written sent in one cycle");

  // One answer taken per request, so the request must drop after the send
  for (genvar d = 0; d < NumDomains; d++) begin : g_taken_check
    a_taken_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) taken_sent_o[d] |=> !taken_request_i[d])
    else $error("lc_home_coh_tx: answer taken of domain %0d still requested after its send", d);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
