// Replay buffers of the transmit link, a window of Cfg.replay_depth slots per
// domain held in one single-port RAM. lc_sched stores every fresh header or
// data slot as it builds it and loads resent slots back beat by beat, always
// in the owner's build cycles, so the port needs no arbiter. Per domain we
// track the unacknowledged window from the peer's cumulative acks and rewind
// it (go-back-N) after a nak, a replay timeout or a resumed session.

module lc_rply
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg
) (
    input logic clk_i,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the replay timeout is used, and the calendar for assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t   time_i,
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input lc_link_state_e link_state_i,
    input logic           session_reset_i,

    // Slot beats from lc_sched
    input  logic                         store_valid_i,
    input  domain_t                      store_domain_i,
    input  seq_t                         store_seq_i,
    input  logic    [BeatIndexWidth-1:0] store_beat_i,
    input  logic    [     DataWidth-1:0] store_data_i,
    input  logic                         load_valid_i,
    input  domain_t                      load_domain_i,
    input  seq_t                         load_seq_i,
    input  logic    [BeatIndexWidth-1:0] load_beat_i,
    output logic    [     DataWidth-1:0] load_data_o,

    // Peer acknowledgements
    input logic    peer_ack_valid_i,
    input domain_t peer_ack_domain_i,
    input seq_t    peer_ack_seq_i,
    input logic    peer_nak_i,

    // Replay state
    input  logic                     resent_valid_i,
    input  domain_t                  resent_domain_i,
    output logic    [MaxDomains-1:0] pending_o,
    output seq_t    [MaxDomains-1:0] resend_seq_o,
    output seq_t    [MaxDomains-1:0] next_seq_o,
    output seq_t    [MaxDomains-1:0] oldest_seq_o,
    output logic    [MaxDomains-1:0] window_full_o,
    output logic    [MaxDomains-1:0] replay_event_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned NumSlots = Cfg.slots_per_frame;
  localparam int unsigned Beats = Cfg.beats_per_slot;
  localparam int unsigned ReplayDepth = Cfg.replay_depth;
  localparam int unsigned DomainIndexWidth = (NumDomains > 1) ? $clog2(NumDomains) : 1;
  localparam int unsigned EntryIndexWidth = (ReplayDepth > 1) ? $clog2(ReplayDepth) : 1;
  localparam int unsigned EntryWidth = DomainIndexWidth + EntryIndexWidth;
  localparam int unsigned RamDepth = NumDomains * ReplayDepth * Beats;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned TimerWidth = 16;

  typedef logic [DomainIndexWidth-1:0] domain_index_t;
  typedef logic [EntryIndexWidth-1:0] entry_index_t;
  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef logic [TimerWidth-1:0] timer_t;

  // Slots of one domain are contiguous, five beats each
  function automatic ram_addr_t ram_addr(domain_index_t domain, entry_index_t entry_index,
                                         logic [BeatIndexWidth-1:0] beat);
    logic [EntryWidth-1:0] entry;
    entry = {domain, entry_index};
    return ram_addr_t'(entry * Beats) + ram_addr_t'(beat);
  endfunction

  // Entry of a slot is its sequence number modulo the replay depth
  ram_addr_t ram_addr_sel;

  /* verilator lint_off UNUSEDSIGNAL */
  domain_t access_domain;
  seq_t access_seq;
  /* verilator lint_on UNUSEDSIGNAL */

  assign access_domain = store_valid_i ? store_domain_i : load_domain_i;
  assign access_seq = store_valid_i ? store_seq_i : load_seq_i;
  assign ram_addr_sel = ram_addr(
      domain_index_t'(access_domain),
      entry_index_t'(access_seq),
      store_valid_i ? store_beat_i : load_beat_i
  );

  lc_ram_1rw #(
      .Depth(RamDepth),
      .Width(DataWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (store_valid_i || load_valid_i),
      .we_i   (store_valid_i),
      .addr_i (ram_addr_sel),
      .wdata_i(store_data_i),
      .rdata_o(load_data_o)
  );

  // Link entry
  //
  // A resumed session rewinds every window at the first cycle of UP. A new
  // session comes with session_reset_i in that cycle, which wins.
  logic link_up;
  logic link_up_q;
  logic resume;

  assign link_up = link_state_i == LC_LINK_UP;
  assign resume  = link_up && !link_up_q && !session_reset_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) link_up_q <= 1'b0;
    else link_up_q <= link_up;
  end

  // The timer counts down from the timeout so that expiry is a zero test
  // rather than a compare. A slot can be rewound no earlier than the cycle
  // after its store, so a timeout of 0 acts as 1 and never wraps the timer.
  timer_t timeout_last;

  assign timeout_last = tables_i.replay_timeout - timer_t'(tables_i.replay_timeout != '0);

  // Per-domain windows
  seq_t   [NumDomains-1:0] oldest_q;
  seq_t   [NumDomains-1:0] next_q;
  seq_t   [NumDomains-1:0] resend_q;
  logic   [NumDomains-1:0] pending_q;
  timer_t [NumDomains-1:0] timer_q;
  logic   [NumDomains-1:0] rewind;
  seq_t   [NumDomains-1:0] count;

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    logic ack_here;
    seq_t ack_offset;
    seq_t nak_offset;
    logic ack_frees;
    logic nak_rewinds;
    logic opens;
    logic resent;
    seq_t oldest_new;
    seq_t next_new;
    seq_t resend_step;
    seq_t resend_kept;
    logic expired;
    logic restart;

    always_comb begin
      count[d] = next_q[d] - oldest_q[d];
      ack_here = peer_ack_valid_i && peer_ack_domain_i == domain_t'(d);
      ack_offset = peer_ack_seq_i - oldest_q[d];
      nak_offset = peer_ack_seq_i + 1'b1 - oldest_q[d];
      ack_frees = ack_here && ack_offset < count[d];
      nak_rewinds = ack_here && peer_nak_i && nak_offset < count[d];
      opens = store_valid_i && store_domain_i == domain_t'(d) && store_beat_i == '0;
      resent = resent_valid_i && resent_domain_i == domain_t'(d);

      oldest_new = ack_frees ? peer_ack_seq_i + 1'b1 : oldest_q[d];
      next_new = next_q[d] + seq_t'(opens);

      expired = link_up && count[d] != '0 && !pending_q[d] && !ack_frees && timer_q[d] == '0;
      restart = (resume || expired) && next_q[d] != oldest_new;
      rewind[d] = nak_rewinds || restart;

      // An ack that overtakes the resend pointer moves it past the freed slots
      resend_step = resend_q[d] + seq_t'(resent);
      resend_kept = resend_step;
      if (ack_frees && seq_t'(resend_step - oldest_q[d]) <= ack_offset) begin
        resend_kept = peer_ack_seq_i + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        oldest_q[d] <= '0;
        next_q[d] <= '0;
        resend_q[d] <= '0;
        pending_q[d] <= 1'b0;
        timer_q[d] <= '0;
      end else if (session_reset_i) begin
        oldest_q[d] <= '0;
        next_q[d] <= '0;
        resend_q[d] <= '0;
        pending_q[d] <= 1'b0;
        timer_q[d] <= timeout_last;
      end else begin
        oldest_q[d] <= oldest_new;
        next_q[d]   <= next_new;

        if (nak_rewinds) begin
          pending_q[d] <= 1'b1;
          resend_q[d]  <= peer_ack_seq_i + 1'b1;
        end else if (restart) begin
          pending_q[d] <= 1'b1;
          resend_q[d]  <= oldest_new;
        end else if (pending_q[d]) begin
          pending_q[d] <= resend_kept != next_new;
          resend_q[d]  <= resend_kept;
        end

        if (!link_up || rewind[d] || ack_frees || pending_q[d] || next_new == oldest_new) begin
          timer_q[d] <= timeout_last;
        end else if (timer_q[d] != '0) begin
          timer_q[d] <= timer_q[d] - 1'b1;
        end
      end
    end
  end

  // Outputs
  always_comb begin
    pending_o = '0;
    resend_seq_o = '0;
    next_seq_o = '0;
    oldest_seq_o = '0;
    window_full_o = '0;
    replay_event_o = '0;
    for (int d = 0; d < NumDomains; d++) begin
      pending_o[d] = pending_q[d];
      resend_seq_o[d] = resend_q[d];
      next_seq_o[d] = next_q[d];
      oldest_seq_o[d] = oldest_q[d];
      window_full_o[d] = count[d] == seq_t'(ReplayDepth);
      replay_event_o[d] = rewind[d] && !session_reset_i;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (ReplayDepth == (1 << EntryIndexWidth) && ReplayDepth <= (1 << (SeqWidth - 1)))
    else $error("lc_rply: replay_depth must be a power of two of at most half the sequence space");
  end

  // Slot being built in the current cycle, as lc_sched serves it
  logic [SlotIndexWidth-1:0] served_slot;

  always_comb begin
    if (time_i.beat <= BeatIndexWidth'(Beats - 3)) begin
      served_slot = (time_i.slot == SlotIndexWidth'(NumSlots - 1)) ? '0 : time_i.slot + 1'b1;
    end else if ({1'b0, time_i.slot} >= (SlotIndexWidth + 1)'(NumSlots - 2)) begin
      served_slot = SlotIndexWidth'({1'b0, time_i.slot} + 5'd2 - (SlotIndexWidth + 1)'(NumSlots));
    end else begin
      served_slot = time_i.slot + 4'd2;
    end
  end

  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(store_valid_i && load_valid_i))
  else $error("lc_rply: store and load in one cycle");

  a_store_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_valid_i |-> time_i.run && tables_i.slot_owner[served_slot] == store_domain_i)
  else $error("lc_rply: store outside the owner's build cycles");

  a_load_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid_i |-> time_i.run && tables_i.slot_owner[served_slot] == load_domain_i)
  else $error("lc_rply: load outside the owner's build cycles");

  a_store_domain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_valid_i || load_valid_i || resent_valid_i |->
      {1'b0, store_domain_i} < (DomainWidth + 1)'(NumDomains) &&
      {1'b0, load_domain_i} < (DomainWidth + 1)'(NumDomains) &&
      {1'b0, resent_domain_i} < (DomainWidth + 1)'(NumDomains))
  else $error("lc_rply: access for a domain that does not exist");

  for (genvar d = 0; d < NumDomains; d++) begin : g_check
    a_window_depth :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count[d] <= seq_t'(ReplayDepth))
    else $error("lc_rply: window of domain %0d exceeds the replay depth", d);

    a_resend_in_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_q[d] |-> seq_t'(resend_q[d] - oldest_q[d]) < count[d])
    else $error("lc_rply: resend outside the window of domain %0d", d);

    a_store_opens_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        store_valid_i && store_domain_i == domain_t'(d) && store_beat_i == '0 |->
        store_seq_i == next_q[d] && count[d] < seq_t'(ReplayDepth))
    else $error("lc_rply: fresh slot of domain %0d out of sequence or past the window", d);

    a_store_beats :
    assert property (@(posedge clk_i) disable iff (!rst_ni || session_reset_i)
        store_valid_i && store_domain_i == domain_t'(d) && store_beat_i != '0 |->
        store_seq_i == seq_t'(next_q[d] - 1'b1))
    else $error("lc_rply: beat stored outside the open slot of domain %0d", d);

    a_resent_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        resent_valid_i && resent_domain_i == domain_t'(d) |-> pending_q[d])
    else $error("lc_rply: resent slot of domain %0d without a pending replay", d);
  end
`endif

endmodule
