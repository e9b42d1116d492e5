// Two copies of lc_sched and lc_rply, their producers and peer, and the checks

// Domain and tracker fields keep their full widths, while the harness arrays
// are sized for the small configuration, and some signals serve only the
// proofs or only the simulation
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */

module lc_ni_tx
  import lc_pkg::*;
  import lc_fv_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input lc_time_t       time_i,
    input lc_time_t       rx_time_i,
    input lc_tables_t     tables_i,
    input lc_link_state_e link_state_i,
    input logic           session_reset_i,
    input lc_train_t      train_tx_i,

    input lc_fv_tx_raw_t raw_shared_i,
    input lc_fv_tx_raw_t raw_a_i,
    input lc_fv_tx_raw_t raw_b_i,

    input domain_t                      track_domain_i,
    input seq_t                         track_seq_i,
    input logic    [BeatIndexWidth-1:0] track_beat_i
);

  localparam int unsigned Copies = 2;
  localparam int unsigned NumProducers = 2;
  localparam int unsigned D = FvDomains;

  // Longest wait between two slot decisions of one domain
  function automatic int unsigned decision_gap(input int unsigned domain);
    int unsigned gap;
    int unsigned last;
    bit seen;
    gap  = 0;
    last = 0;
    seen = 0;
    for (int c = 0; c < 2 * FvFrame; c++) begin
      for (int s = 0; s < FvSlots; s++) begin
        if (FvSlotOwner[s] == domain[0] && c == ((s + FvSlots - 2) % FvSlots) * FvBeats + 2 +
            (c / FvFrame) * FvFrame) begin
          if (seen && c - last > gap) gap = c - last;
          last = c;
          seen = 1;
        end
      end
    end
    return gap;
  endfunction

  // A replay of a full window needs replay_depth of the owner's slots, plus
  // one slot of pipeline from the rewind to the first decision
  function automatic int unsigned replay_bound(input int unsigned domain);
    return FvDepth * decision_gap(domain) + FvBeats;
  endfunction

  // Unit ports of both copies
  logic [Copies-1:0][NumProducers-1:0] prod_valid;
  lc_tx_pkt_t [Copies-1:0][NumProducers-1:0] prod_pkt;
  logic [Copies-1:0][NumProducers-1:0][MaxDomains-1:0] prod_ready;
  seq_t [Copies-1:0][MaxDomains-1:0] rx_ack_seq;
  logic [Copies-1:0][MaxDomains-1:0] rx_ack_valid;
  logic [Copies-1:0][MaxDomains-1:0] rx_nak;
  logic [Copies-1:0][MaxDomains-1:0] ack_sent;
  logic [Copies-1:0][MaxDomains-1:0] nak_sent;
  logic [Copies-1:0] store_valid;
  domain_t [Copies-1:0] store_domain;
  seq_t [Copies-1:0] store_seq;
  logic [Copies-1:0][BeatIndexWidth-1:0] store_beat;
  logic [Copies-1:0][DataWidth-1:0] store_data;
  logic [Copies-1:0] load_valid;
  domain_t [Copies-1:0] load_domain;
  seq_t [Copies-1:0] load_seq;
  logic [Copies-1:0][BeatIndexWidth-1:0] load_beat;
  logic [Copies-1:0][DataWidth-1:0] load_data;
  logic [Copies-1:0][MaxDomains-1:0] pending;
  seq_t [Copies-1:0][MaxDomains-1:0] resend_seq;
  seq_t [Copies-1:0][MaxDomains-1:0] next_seq;
  logic [Copies-1:0][MaxDomains-1:0] window_full;
  logic [Copies-1:0][MaxDomains-1:0] replay_event;
  logic [Copies-1:0] resent_valid;
  domain_t [Copies-1:0] resent_domain;
  logic [Copies-1:0] build_valid;
  logic [Copies-1:0][DataWidth-1:0] build_beat;
  logic [Copies-1:0][BeatIndexWidth-1:0] build_beat_index;
  logic [Copies-1:0][SlotIndexWidth-1:0] build_slot;
  domain_t [Copies-1:0] build_owner;
  logic [Copies-1:0] build_train;
  logic [Copies-1:0] peer_ack_valid;
  domain_t peer_ack_domain;
  seq_t [Copies-1:0] peer_ack_seq;
  logic [Copies-1:0] peer_nak;

  // Producer and checker state, per copy and domain
  serial_t [Copies-1:0][D-1:0][NumProducers-1:0] pushed_q;
  logic [Copies-1:0][D-1:0] pair_open_q;

  logic link_up;
  logic rot_ok;
  domain_t rot;

  assign link_up = link_state_i == LC_LINK_UP;
  assign rot = domain_t'(time_i.turn_cycle);
  assign rot_ok = time_i.run && time_i.turn_cycle < TurnCycleWidth'(D);

  function automatic lc_fv_tx_raw_t raw_of(input int unsigned copy, input int unsigned domain);
    if (domain == 0) return raw_shared_i;
    return (copy == 0) ? raw_a_i : raw_b_i;
  endfunction

  function automatic lc_opcode_e request_op(input logic [1:0] pick);
    case (pick)
      2'd1: return LC_OP_WMASK;
      2'd2: return LC_OP_WR;
      default: return LC_OP_RD;
    endcase
  endfunction

  // Items offered in a rotation cycle. Domain 0 items of both copies come
  // from copy A's producers, so they are identical by construction.
  logic [Copies-1:0][D-1:0][NumProducers-1:0] offer_valid;
  lc_tx_pkt_t [Copies-1:0][D-1:0][NumProducers-1:0] offer_pkt;

  for (genvar c = 0; c < Copies; c++) begin : g_offer
    for (genvar d = 0; d < D; d++) begin : g_domain
      lc_fv_tx_raw_t raw;
      lc_opcode_e op0;
      lc_opcode_e op1;
      tracker_t tracker0;
      tracker_t tracker1;
      logic modeled;

      assign raw = raw_of(c, d);
      assign modeled = (c == 0) || (d == 0);
      assign op0 = pair_open_q[c][d] ? LC_OP_WR : request_op(raw.prod_op);
      assign op1 = raw.prod_op[0] ? LC_OP_WR_RSP : LC_OP_RD_RSP;
      assign tracker0 = tracker_t'(d * FvCfg.tracker_group) + tracker_t'(raw.prod_tracker[0][0]);
      assign tracker1 = tracker_t'(raw.prod_tracker[1]);

      assign offer_valid[c][d][0] = pair_open_q[c][d] || raw.prod_valid[0];
      assign offer_valid[c][d][1] = raw.prod_valid[1];

      always_comb begin
        offer_pkt[c][d][0] = '0;
        offer_pkt[c][d][0].domain = domain_t'(d);
        offer_pkt[c][d][0].has_data = lc_fv_has_data(op0);
        offer_pkt[c][d][1] = '0;
        offer_pkt[c][d][1].domain = domain_t'(d);
        offer_pkt[c][d][1].has_data = lc_fv_has_data(op1);
        if (modeled) begin
          offer_pkt[c][d][0].pkt = lc_fv_pkt(1'b0, pushed_q[c][d][0], op0, tracker0);
          offer_pkt[c][d][1].pkt = lc_fv_pkt(1'b1, pushed_q[c][d][1], op1, tracker1);
          if (lc_fv_has_data(op0)) offer_pkt[c][d][0].data = lc_fv_line(1'b0, pushed_q[c][d][0]);
          if (lc_fv_has_data(op1)) offer_pkt[c][d][1].data = lc_fv_line(1'b1, pushed_q[c][d][1]);
        end else begin
          offer_pkt[c][d][0].pkt.opcode = op0;
          offer_pkt[c][d][0].pkt.tracker = tracker0;
          offer_pkt[c][d][0].pkt.body = {raw.free, 56'b0};
          offer_pkt[c][d][1].pkt.opcode = op1;
          offer_pkt[c][d][1].pkt.tracker = tracker1;
          offer_pkt[c][d][1].pkt.body = {~raw.free, 56'b0};
          if (lc_fv_has_data(op0)) offer_pkt[c][d][0].data = lc_fv_free_line(raw.free);
          if (lc_fv_has_data(op1)) offer_pkt[c][d][1].data = lc_fv_free_line(~raw.free);
        end
      end
    end
  end

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    domain_t rx_domain;

    // The request producer holds its valid low in a session reset cycle
    always_comb begin
      prod_valid[c] = '0;
      prod_pkt[c]   = '0;
      if (rot_ok) begin
        for (int p = 0; p < NumProducers; p++) begin
          if (rot == '0) begin
            prod_valid[c][p] = offer_valid[0][0][p];
            prod_pkt[c][p]   = offer_pkt[0][0][p];
          end else begin
            prod_valid[c][p] = offer_valid[c][rot][p];
            prod_pkt[c][p]   = offer_pkt[c][rot][p];
          end
        end
        if (session_reset_i) prod_valid[c][0] = 1'b0;
      end
    end

    // Receive side state and peer acknowledgements, one per received slot
    assign rx_domain = tables_i.slot_owner[rx_time_i.slot];

    always_comb begin
      rx_ack_seq[c] = '0;
      rx_ack_valid[c] = '0;
      rx_nak[c] = '0;
      for (int d = 0; d < D; d++) begin
        rx_ack_seq[c][d] = raw_of(c, d).ack_seq;
        rx_ack_valid[c][d] = raw_of(c, d).ack_valid;
        rx_nak[c][d] = raw_of(c, d).nak;
      end
    end

    assign peer_ack_valid[c] = link_up && rx_time_i.beat == BeatIndexWidth'(FvBeats - 1) && raw_of(
        c, rx_domain
    ).peer_valid;
    assign peer_ack_seq[c] = raw_of(c, rx_domain).peer_seq;
    assign peer_nak[c] = raw_of(c, rx_domain).peer_nak;

    if (c == 0) begin : g_peer_domain
      assign peer_ack_domain = rx_domain;
    end

    // Producer bookkeeping
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pushed_q[c] <= '0;
        pair_open_q[c] <= '0;
      end else begin
        for (int p = 0; p < NumProducers; p++) begin
          if (prod_valid[c][p] && prod_ready[c][p][prod_pkt[c][p].domain]) begin
            pushed_q[c][prod_pkt[c][p].domain][p] <= pushed_q[c][prod_pkt[c][p].domain][p] + 1'b1;
            if (p == 0)
              pair_open_q[c][prod_pkt[c][p].domain] <= prod_pkt[c][p].pkt.opcode == LC_OP_WMASK;
          end
        end
        if (session_reset_i) pair_open_q[c] <= '0;
      end
    end

    lc_sched #(
        .Cfg         (FvCfg),
        .NumProducers(NumProducers)
    ) u_sched (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .time_i              (time_i),
        .tables_i            (tables_i),
        .train_tx_i          (train_tx_i),
        .link_state_i        (link_state_i),
        .session_reset_i     (session_reset_i),
        .prod_valid_i        (prod_valid[c]),
        .prod_pkt_i          (prod_pkt[c]),
        .prod_ready_o        (prod_ready[c]),
        .rx_ack_seq_i        (rx_ack_seq[c]),
        .rx_ack_valid_i      (rx_ack_valid[c]),
        .rx_nak_i            (rx_nak[c]),
        .ack_sent_o          (ack_sent[c]),
        .nak_sent_o          (nak_sent[c]),
        .rply_store_valid_o  (store_valid[c]),
        .rply_store_domain_o (store_domain[c]),
        .rply_store_seq_o    (store_seq[c]),
        .rply_store_beat_o   (store_beat[c]),
        .rply_store_data_o   (store_data[c]),
        .rply_load_valid_o   (load_valid[c]),
        .rply_load_domain_o  (load_domain[c]),
        .rply_load_seq_o     (load_seq[c]),
        .rply_load_beat_o    (load_beat[c]),
        .rply_load_data_i    (load_data[c]),
        .rply_pending_i      (pending[c]),
        .rply_resend_seq_i   (resend_seq[c]),
        .rply_next_seq_i     (next_seq[c]),
        .rply_window_full_i  (window_full[c]),
        .rply_resent_valid_o (resent_valid[c]),
        .rply_resent_domain_o(resent_domain[c]),
        .build_valid_o       (build_valid[c]),
        .build_beat_o        (build_beat[c]),
        .build_beat_index_o  (build_beat_index[c]),
        .build_slot_o        (build_slot[c]),
        .build_owner_o       (build_owner[c]),
        .build_train_o       (build_train[c])
    );

    lc_rply #(
        .Cfg(FvCfg)
    ) u_rply (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .time_i           (time_i),
        .tables_i         (tables_i),
        .link_state_i     (link_state_i),
        .session_reset_i  (session_reset_i),
        .store_valid_i    (store_valid[c]),
        .store_domain_i   (store_domain[c]),
        .store_seq_i      (store_seq[c]),
        .store_beat_i     (store_beat[c]),
        .store_data_i     (store_data[c]),
        .load_valid_i     (load_valid[c]),
        .load_domain_i    (load_domain[c]),
        .load_seq_i       (load_seq[c]),
        .load_beat_i      (load_beat[c]),
        .load_data_o      (load_data[c]),
        .peer_ack_valid_i (peer_ack_valid[c]),
        .peer_ack_domain_i(peer_ack_domain),
        .peer_ack_seq_i   (peer_ack_seq[c]),
        .peer_nak_i       (peer_nak[c]),
        .resent_valid_i   (resent_valid[c]),
        .resent_domain_i  (resent_domain[c]),
        .pending_o        (pending[c]),
        .resend_seq_o     (resend_seq[c]),
        .next_seq_o       (next_seq[c]),
        .window_full_o    (window_full[c]),
        .replay_event_o   (replay_event[c])
    );
  end

  // Noninterference: everything domain 0 can observe, compared between copies
  logic ni_ready;
  logic ni_frame;
  logic ni_beat;
  logic ni_ack;
  logic ni_replay;
  logic ni_store;
  logic ni_load;
  logic ni_resent;
  logic [Copies-1:0] store0;
  logic [Copies-1:0] load0;
  logic [Copies-1:0] resent0;

  for (genvar c = 0; c < Copies; c++) begin : g_domain0
    assign store0[c]  = store_valid[c] && store_domain[c] == '0;
    assign load0[c]   = load_valid[c] && load_domain[c] == '0;
    assign resent0[c] = resent_valid[c] && resent_domain[c] == '0;
  end

  assign ni_ready = prod_ready[0][0][0] == prod_ready[1][0][0] &&
      prod_ready[0][1][0] == prod_ready[1][1][0];
  assign ni_frame = build_valid[0] == build_valid[1] &&
      build_beat_index[0] == build_beat_index[1] && build_slot[0] == build_slot[1] &&
      build_owner[0] == build_owner[1] && build_train[0] == build_train[1];
  assign ni_beat = !(build_valid[0] && (build_train[0] || build_owner[0] == '0)) ||
      build_beat[0] == build_beat[1];
  assign ni_ack = ack_sent[0][0] == ack_sent[1][0] && nak_sent[0][0] == nak_sent[1][0];
  assign ni_replay = pending[0][0] == pending[1][0] && next_seq[0][0] == next_seq[1][0] &&
      window_full[0][0] == window_full[1][0] && replay_event[0][0] == replay_event[1][0] &&
      (!pending[0][0] || resend_seq[0][0] == resend_seq[1][0]);
  assign ni_store = store0[0] == store0[1] && (!store0[0] || (store_seq[0] == store_seq[1] &&
      store_beat[0] == store_beat[1] && store_data[0] == store_data[1]));
  assign ni_load = load0[0] == load0[1] && (!load0[0] || (load_seq[0] == load_seq[1] &&
      load_beat[0] == load_beat[1]));
  assign ni_resent = resent0[0] == resent0[1];

  // Copy A checks: reference models of the queues, the window and the RAM
  lc_slot_ctrl_t store_ctrl;
  lc_pkt_t store_pkt;
  domain_t sd;
  logic store_pkt_src;
  serial_t store_pkt_serial;
  logic store_pkt_tag_ok;
  logic store_data_slot;
  lc_pkt_t store_rider;
  logic store_rider_valid;
  logic store_rider_src;
  serial_t store_rider_expected;
  logic store_rider_ok;

  serial_t [D-1:0][NumProducers-1:0] expected_q;
  logic [D-1:0] open_q;
  seq_t [D-1:0] open_seq_q;
  logic [D-1:0][BeatIndexWidth-1:0] open_beat_q;
  lc_slot_kind_e [D-1:0] open_kind_q;
  logic [D-1:0] run_ended_q;
  logic [D-1:0] line_src_q;
  serial_t [D-1:0] line_serial_q;

  seq_t [D-1:0] next_m_q;
  seq_t [D-1:0] oldest_m_q;
  seq_t [D-1:0] window_size;

  assign sd = store_domain[0];
  assign store_ctrl = lc_slot_ctrl_t'(store_data[0][DataWidth-1:PktWidth]);
  // Beat 0 of a data slot holds the short forms of the data packet and the
  // riding packet
  assign store_data_slot = store_beat[0] == '0 && store_ctrl.kind == LC_SLOT_DATA;
  assign store_pkt = store_data_slot ?
      lc_pkt_from_short(store_data[0][PktWidth-1-:ShortPktWidth]) :
      lc_pkt_t'(store_data[0][PktWidth-1:0]);
  assign store_rider = lc_pkt_from_short(store_data[0][ShortPktWidth-1:0]);
  assign store_rider_valid = store_data_slot && store_rider.opcode != LC_OP_NONE;
  assign store_rider_src = store_rider.body[71];
  assign store_rider_expected = expected_q[sd][store_rider_src] +
      serial_t'(store_rider_src == store_pkt_src);
  assign store_rider_ok = !store_data_slot ||
      (!store_rider_valid ? store_data[0][ShortPktWidth-1:0] == '0 :
       lc_fv_pkt_ok(store_rider) && lc_fv_is_header(store_rider.opcode) &&
       store_rider.opcode != LC_OP_WMASK &&
       store_rider.body[70-:SerialWidth] == store_rider_expected &&
       store_rider_expected != pushed_q[0][sd][store_rider_src]);
  assign store_pkt_src = store_pkt.body[71];
  assign store_pkt_serial = store_pkt.body[70-:SerialWidth];
  assign store_pkt_tag_ok = lc_fv_pkt_ok(
      store_pkt
  ) && store_pkt_serial == expected_q[sd][store_pkt_src] &&
      expected_q[sd][store_pkt_src] != pushed_q[0][sd][store_pkt_src];

  for (genvar d = 0; d < D; d++) begin : g_window
    assign window_size[d] = next_m_q[d] - oldest_m_q[d];
  end

  // Beat 0 opens the next slot of a window that has room, with a packet
  logic chk_open;
  logic chk_open_pkt;
  logic chk_follow;
  logic chk_follow_pkt;
  logic store_pkt_counts;

  assign chk_open = (store_ctrl.kind == LC_SLOT_HEADER || store_ctrl.kind == LC_SLOT_DATA) &&
      store_ctrl.seq == store_seq[0] && store_ctrl.crc == '0 && store_ctrl.ack_seq == '0 &&
      !store_ctrl.ack_valid && !store_ctrl.nak && store_seq[0] == next_m_q[sd] &&
      window_size[sd] < seq_t'(FvDepth);
  assign chk_open_pkt = store_pkt_tag_ok && store_rider_ok &&
      ((store_ctrl.kind == LC_SLOT_HEADER) ? lc_fv_is_header(
      store_pkt.opcode
  ) : lc_fv_has_data(
      store_pkt.opcode
  ));

  // Beats 1 to 4 follow in order into the open slot
  assign chk_follow = open_q[sd] && store_seq[0] == open_seq_q[sd] &&
      store_beat[0] == open_beat_q[sd] + 1'b1;
  line_data_t open_line;

  assign open_line = lc_fv_line(line_src_q[sd], line_serial_q[sd]);

  always_comb begin
    chk_follow_pkt = 1'b1;
    if (open_kind_q[sd] == LC_SLOT_DATA) begin
      chk_follow_pkt = store_data[0] == open_line[(store_beat[0]-1'b1)*DataWidth+:DataWidth];
    end else if (store_pkt.opcode == LC_OP_NONE) begin
      chk_follow_pkt = store_data[0] == '0;
    end else begin
      chk_follow_pkt = store_ctrl == '0 && !run_ended_q[sd] && lc_fv_is_header(store_pkt.opcode) &&
          store_pkt_tag_ok;
    end
  end

  assign store_pkt_counts = store_valid[0] && (store_beat[0] == '0 ||
      (open_kind_q[sd] == LC_SLOT_HEADER && store_pkt.opcode != LC_OP_NONE));

  // Window model: an ack inside the window frees up to it, and a nak
  // rewinds to ack + 1 when that is still inside after the free
  logic nak_rewind;
  seq_t nak_target;

  assign nak_target = peer_ack_seq[0] + 1'b1;
  assign nak_rewind = peer_ack_valid[0] && peer_nak[0] && !session_reset_i &&
      !(store_valid[0] && store_beat[0] == '0 && sd == peer_ack_domain) &&
      seq_t'(nak_target - oldest_m_q[peer_ack_domain]) < window_size[peer_ack_domain];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
      open_q <= '0;
      open_seq_q <= '0;
      open_beat_q <= '0;
      open_kind_q <= {D{LC_SLOT_NULL}};
      run_ended_q <= '0;
      line_src_q <= '0;
      line_serial_q <= '0;
      next_m_q <= '0;
      oldest_m_q <= '0;
    end else begin
      if (store_valid[0]) begin
        if (store_beat[0] == '0) begin
          open_q[sd] <= 1'b1;
          open_seq_q[sd] <= store_seq[0];
          open_kind_q[sd] <= store_ctrl.kind;
          run_ended_q[sd] <= 1'b0;
          line_src_q[sd] <= store_pkt_src;
          line_serial_q[sd] <= store_pkt_serial;
          next_m_q[sd] <= next_m_q[sd] + 1'b1;
        end else if (store_pkt.opcode == LC_OP_NONE) begin
          run_ended_q[sd] <= 1'b1;
        end
        open_beat_q[sd] <= store_beat[0];
        if (store_beat[0] == BeatIndexWidth'(FvBeats - 1)) open_q[sd] <= 1'b0;
        if (store_pkt_counts) begin
          expected_q[sd][store_pkt_src] <= expected_q[sd][store_pkt_src] + 1'b1;
        end
        if (store_rider_valid) begin
          expected_q[sd][store_rider_src] <= store_rider_expected + 1'b1;
        end
      end
      if (peer_ack_valid[0] && seq_t'(peer_ack_seq[0] - oldest_m_q[peer_ack_domain]) <
          window_size[peer_ack_domain]) begin
        oldest_m_q[peer_ack_domain] <= peer_ack_seq[0] + 1'b1;
      end
      if (session_reset_i) begin
        open_q <= '0;
        next_m_q <= '0;
        oldest_m_q <= '0;
        for (int d = 0; d < D; d++) begin
          for (int p = 0; p < NumProducers; p++) begin
            expected_q[d][p] <= pushed_q[0][d][p] + serial_t'(prod_valid[0][p] &&
                prod_ready[0][p][d] && prod_pkt[0][p].domain == domain_t'(d));
          end
        end
      end
    end
  end

  // Replay RAM model for one word chosen by the solver
  logic track_store;
  logic track_load;
  logic track_valid_q;
  logic [DataWidth-1:0] track_data_q;
  logic track_load_q;

  assign track_store = store_valid[0] && store_domain[0] == track_domain_i &&
      store_seq[0] == track_seq_i && store_beat[0] == track_beat_i;
  assign track_load = load_valid[0] && load_domain[0] == track_domain_i &&
      load_seq[0] == track_seq_i && load_beat[0] == track_beat_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q <= 1'b0;
      track_data_q  <= '0;
      track_load_q  <= 1'b0;
    end else begin
      track_load_q <= track_load;
      if (track_store) begin
        track_valid_q <= 1'b1;
        track_data_q  <= store_data[0];
      end
      if (session_reset_i) track_valid_q <= 1'b0;
    end
  end

  // Build beats two cycles after their replay access, and ack fields one
  // cycle after they are sampled
  localparam logic [DataWidth-1:0] AckMask = {{(DataWidth - 90) {1'b1}}, 6'b0, {PktWidth{1'b1}}};

  logic [1:0] access_q;
  logic [1:0] access_load_q;
  domain_t [1:0] access_domain_q;
  logic [1:0][BeatIndexWidth-1:0] access_beat_q;
  logic [1:0][DataWidth-1:0] access_data_q;
  logic [1:0] reset_seen_q;
  logic [D-1:0] ack_sent_q;
  seq_t [D-1:0] ack_seq_q;
  logic [D-1:0] ack_valid_q;
  logic [D-1:0] ack_nak_q;
  logic ack_reset_q;
  logic nak_rewind_q;
  domain_t nak_domain_q;
  seq_t nak_target_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
      access_load_q <= '0;
      access_domain_q <= '0;
      access_beat_q <= '0;
      access_data_q <= '0;
      reset_seen_q <= '0;
      ack_sent_q <= '0;
      ack_seq_q <= '0;
      ack_valid_q <= '0;
      ack_nak_q <= '0;
      ack_reset_q <= 1'b0;
      nak_rewind_q <= 1'b0;
      nak_domain_q <= '0;
      nak_target_q <= '0;
    end else begin
      access_q <= {access_q[0], store_valid[0] || load_valid[0]};
      access_load_q <= {access_load_q[0], load_valid[0]};
      access_domain_q <= {access_domain_q[0], load_valid[0] ? load_domain[0] : store_domain[0]};
      access_beat_q <= {access_beat_q[0], load_valid[0] ? load_beat[0] : store_beat[0]};
      access_data_q[0] <= store_data[0];
      access_data_q[1] <= access_load_q[0] ? load_data[0] : access_data_q[0];
      reset_seen_q <= {reset_seen_q[0] || session_reset_i, session_reset_i};
      for (int d = 0; d < D; d++) begin
        ack_sent_q[d]  <= ack_sent[0][d];
        ack_seq_q[d]   <= rx_ack_seq[0][d];
        ack_valid_q[d] <= rx_ack_valid[0][d];
        ack_nak_q[d]   <= rx_nak[0][d];
      end
      ack_reset_q  <= session_reset_i;
      nak_rewind_q <= nak_rewind;
      nak_domain_q <= peer_ack_domain;
      nak_target_q <= nak_target;
    end
  end

  // A resend loads the slot that was pending at its decision. An ack may
  // free that slot while it is being loaded, which is harmless.
  domain_t resent_domain_q;
  seq_t resent_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resent_domain_q <= '0;
      resent_seq_q <= '0;
    end else if (resent_valid[0]) begin
      resent_domain_q <= resent_domain[0];
      resent_seq_q <= resend_seq[0][resent_domain[0]];
    end
  end

  logic chk_build;
  logic chk_ack_fields;
  domain_t ack_domain_q;

  always_comb begin
    ack_domain_q = '0;
    for (int d = 0; d < D; d++) if (ack_sent_q[d]) ack_domain_q = domain_t'(d);
  end

  logic [DataWidth-1:0] build_mask;

  assign build_mask = (access_beat_q[1] == '0) ? AckMask : '1;
  assign chk_build = build_valid[0] && !build_train[0] &&
      build_beat_index[0] == access_beat_q[1] && build_owner[0] == access_domain_q[1] &&
      (build_beat[0] & build_mask) == (access_data_q[1] & build_mask);
  assign chk_ack_fields = build_valid[0] && !build_train[0] && build_beat_index[0] == '0 &&
      build_owner[0] == ack_domain_q &&
      build_beat[0][89:86] == ack_seq_q[ack_domain_q] &&
      build_beat[0][85] == ack_valid_q[ack_domain_q] && build_beat[0][84] == ack_nak_q[ack_domain_q];

  // Bounded replay: a pending replay ends while the link stays up and no
  // new nak or session reset arrives
  logic up_q;
  logic [D-1:0][5:0] replay_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
      replay_wait_q <= '0;
    end else begin
      up_q <= link_up;
      for (int d = 0; d < D; d++) begin
        if (!pending[0][d] || session_reset_i || !link_up || !up_q ||
            (peer_ack_valid[0] && peer_nak[0] && peer_ack_domain == domain_t'(d))) begin
          replay_wait_q[d] <= '0;
        end else if (replay_wait_q[d] != '1) begin
          replay_wait_q[d] <= replay_wait_q[d] + 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  // Noninterference
  a_ni_ready :
  assert property (@(posedge clk_i) !rst_ni || ni_ready);
  a_ni_frame :
  assert property (@(posedge clk_i) !rst_ni || ni_frame);
  a_ni_beat :
  assert property (@(posedge clk_i) !rst_ni || ni_beat);
  a_ni_ack :
  assert property (@(posedge clk_i) !rst_ni || ni_ack);
  a_ni_replay :
  assert property (@(posedge clk_i) !rst_ni || ni_replay);
  a_ni_store :
  assert property (@(posedge clk_i) !rst_ni || ni_store);
  a_ni_load :
  assert property (@(posedge clk_i) !rst_ni || ni_load);
  a_ni_resent :
  assert property (@(posedge clk_i) !rst_ni || ni_resent);

  // Queue order: every stored packet is the next one its producer pushed
  a_sched_open :
  assert property (@(posedge clk_i) !rst_ni || !store_valid[0] || store_beat[0] != '0 ||
      (chk_open && chk_open_pkt));
  a_sched_follow :
  assert property (@(posedge clk_i) !rst_ni || !store_valid[0] || store_beat[0] == '0 ||
      (chk_follow && chk_follow_pkt));
  a_sched_build :
  assert property (@(posedge clk_i) !rst_ni || !access_q[1] || reset_seen_q[1] || chk_build);
  a_sched_ack :
  assert property (@(posedge clk_i) !rst_ni || ack_sent_q == '0 || ack_reset_q || chk_ack_fields);
  a_sched_nak_sent :
  assert property (@(posedge clk_i) !rst_ni || nak_sent[0] == (ack_sent[0] & rx_nak[0]));
  a_sched_resent :
  assert property (@(posedge clk_i) !rst_ni || !resent_valid[0] || pending[0][resent_domain[0]]);

  // Window
  for (genvar d = 0; d < D; d++) begin : g_window_check
    a_rply_next :
    assert property (@(posedge clk_i) !rst_ni || next_seq[0][d] == next_m_q[d]);
    a_rply_depth :
    assert property (@(posedge clk_i) !rst_ni || (window_size[d] <= seq_t'(FvDepth) &&
        window_full[0][d] == (window_size[d] == seq_t'(FvDepth))));
    a_rply_resend :
    assert property (@(posedge clk_i) !rst_ni || !pending[0][d] ||
        seq_t'(resend_seq[0][d] - oldest_m_q[d]) < window_size[d]);
    a_rply_progress :
    assert property (@(posedge clk_i) !rst_ni || 32'(replay_wait_q[d]) < replay_bound(d));
  end
  a_rply_load :
  assert property (@(posedge clk_i) !rst_ni || !load_valid[0] ||
      (load_domain[0] == resent_domain_q && load_seq[0] == resent_seq_q));
  a_rply_nak :
  assert property (@(posedge clk_i) !rst_ni || !nak_rewind_q ||
      (pending[0][nak_domain_q] && resend_seq[0][nak_domain_q] == nak_target_q));
  a_rply_stored :
  assert property (@(posedge clk_i) !rst_ni || !track_load || track_valid_q);
  a_rply_data :
  assert property (@(posedge clk_i) !rst_ni || !track_load_q || load_data[0] == track_data_q);

  // Reachability within the proof depth
  c_data_slot :
  cover property (@(posedge clk_i) rst_ni && store0[0] && store_beat[0] == 3'd4 &&
      open_kind_q[0] == LC_SLOT_DATA);
  c_two_headers :
  cover property (@(posedge clk_i) rst_ni && store0[0] && store_beat[0] == 3'd1 &&
      open_kind_q[0] == LC_SLOT_HEADER && store_pkt.opcode != LC_OP_NONE);
  c_rider :
  cover property (@(posedge clk_i) rst_ni && store0[0] && store_rider_valid);
  c_window_full :
  cover property (@(posedge clk_i) rst_ni && window_full[0][0]);
  c_nak_resend :
  cover property (@(posedge clk_i) rst_ni && nak_rewind_q && nak_domain_q == '0);
  c_resend :
  cover property (@(posedge clk_i) rst_ni && resent0[0] && build_valid[0]);
`else
  // Simulation keeps every replay word, not only the tracked one
  logic [D-1:0][15:0][FvBeats-1:0][DataWidth-1:0] shadow_q;
  logic [D-1:0][15:0] shadow_valid_q;
  logic [DataWidth-1:0] shadow_word;

  assign shadow_word = shadow_q[load_domain[0]][load_seq[0]][load_beat[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else begin
      if (store_valid[0]) begin
        shadow_q[store_domain[0]][store_seq[0]][store_beat[0]] <= store_data[0];
        if (store_beat[0] == '0) shadow_valid_q[store_domain[0]][store_seq[0]] <= 1'b1;
      end
      if (session_reset_i) shadow_valid_q <= '0;
    end
  end

  // Noninterference
  a_ni_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prod_ready[0][0][0] == prod_ready[1][0][0] && prod_ready[0][1][0] == prod_ready[1][1][0]);
  a_ni_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ni_frame);
  a_ni_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      build_valid[0] && (build_train[0] || build_owner[0] == '0) |->
      build_beat[0] == build_beat[1]);
  a_ni_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_sent[0][0] == ack_sent[1][0] && nak_sent[0][0] == nak_sent[1][0]);
  a_ni_replay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending[0][0] == pending[1][0] && next_seq[0][0] == next_seq[1][0] &&
      window_full[0][0] == window_full[1][0] && replay_event[0][0] == replay_event[1][0]);
  a_ni_resend :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending[0][0] |-> resend_seq[0][0] == resend_seq[1][0]);
  a_ni_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store0[0] || store0[1] |-> store0[0] && store0[1] && store_seq[0] == store_seq[1] &&
      store_beat[0] == store_beat[1] && store_data[0] == store_data[1]);
  a_ni_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load0[0] || load0[1] |-> load0[0] && load0[1] && load_seq[0] == load_seq[1] &&
      load_beat[0] == load_beat[1]);
  a_ni_resent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resent0[0] == resent0[1]);

  // Queue order: every stored packet is the next one its producer pushed
  a_sched_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_valid[0] && store_beat[0] == '0 |-> chk_open && chk_open_pkt);
  a_sched_follow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_valid[0] && store_beat[0] != '0 |-> chk_follow && chk_follow_pkt);
  a_sched_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (store_valid[0] || load_valid[0]) && !session_reset_i ##1 !session_reset_i |=>
      build_valid[0] && !build_train[0] &&
      build_beat_index[0] == $past(
      load_valid[0] ? load_beat[0] : store_beat[0], 2
  ) && build_owner[0] == $past(
      load_valid[0] ? load_domain[0] : store_domain[0], 2
  ) && (build_beat[0] & build_mask) == (($past(
      load_valid[0], 2
  ) ? $past(
      load_data[0]
  ) : $past(
      store_data[0], 2
  )) & build_mask));
  for (genvar d = 0; d < D; d++) begin : g_ack_check
    a_sched_ack :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ack_sent[0][d] && !session_reset_i |=> build_valid[0] && !build_train[0] &&
        build_beat_index[0] == '0 && build_owner[0] == domain_t'(d) &&
        build_beat[0][89:86] == $past(
        rx_ack_seq[0][d]
    ) && build_beat[0][85] == $past(
        rx_ack_valid[0][d]
    ) && build_beat[0][84] == $past(
        rx_nak[0][d]
    ));
  end
  a_sched_nak_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nak_sent[0] == (ack_sent[0] & rx_nak[0]));
  a_sched_resent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resent_valid[0] |-> pending[0][resent_domain[0]]);

  // Window
  for (genvar d = 0; d < D; d++) begin : g_window_check
    a_rply_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni) next_seq[0][d] == next_m_q[d]);
    a_rply_depth :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        window_size[d] <= seq_t'(FvDepth) &&
        window_full[0][d] == (window_size[d] == seq_t'(FvDepth)));
    a_rply_resend :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending[0][d] |-> seq_t'(resend_seq[0][d] - oldest_m_q[d]) < window_size[d]);
    a_rply_progress :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending[0][d] |-> 32'(replay_wait_q[d]) < replay_bound(
        d
    ));
  end
  a_rply_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid[0] |-> load_domain[0] == resent_domain_q && load_seq[0] == resent_seq_q);
  a_rply_nak :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nak_rewind |=> pending[0][$past(
      peer_ack_domain
  )] && resend_seq[0][$past(
      peer_ack_domain
  )] == $past(
      nak_target
  ));
  a_rply_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_valid[0] |-> shadow_valid_q[load_domain[0]][load_seq[0]]);
  a_rply_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_valid[0] |=> load_data[0] == $past(
      shadow_word
  ));
`endif

endmodule

/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
