// Link framing, CRC and receive delivery
//
// The transmit side registers the five beats that lc_sched builds during the
// slot before, folds them into the slot CRC and sends them one slot later from
// the PHY flop, beat 0 carrying the CRC. The receive side first hunts for a
// training beat 0, then free-runs a receive frame counter, checks every slot
// at its end and delivers the packets of good in-sequence slots of the slot's
// owner from a five-stage delay line, one slot behind the wire. A data slot
// delivers its data packet and then its riding packet, if any, in the places
// of a header slot's packets 0 and 1.

module lc_link
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type rx_pkt_t = lc_rx_pkt_t
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions also use the reset, in their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Transmit needs only run and beat, receive keeps its own frame
    input lc_time_t time_i,
    // Only the slot owners are used here
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input lc_link_state_e link_state_i,
    input logic session_reset_i,

    // PHY data
    output logic [DataWidth-1:0] phy_tx_data_o,
    input  logic [DataWidth-1:0] phy_rx_data_i,

    // Slot build from lc_sched
    input logic                         build_valid_i,
    input logic    [     DataWidth-1:0] build_beat_i,
    input logic    [BeatIndexWidth-1:0] build_beat_index_i,
    input logic    [SlotIndexWidth-1:0] build_slot_i,
    input domain_t                      build_owner_i,
    input logic                         build_train_i,

    // Table switch control word, one inverted bit per slot
    input  logic [  CtlWordWidth-1:0] ctl_word_i,
    output logic                      rx_ctl_valid_o,
    output logic                      rx_ctl_ok_o,
    output logic                      rx_ctl_bit_o,
    output logic [SlotIndexWidth-1:0] rx_ctl_slot_o,

    // Alignment and slot status to lc_lctl
    input  logic                            align_search_i,
    output logic                            rx_locked_o,
    output logic      [FrameCycleWidth-1:0] rx_frame_cycle_o,
    output logic                            rx_train_valid_o,
    output lc_train_t                       rx_train_o,
    output logic                            rx_slot_done_o,
    output logic                            rx_slot_ok_o,

    // Acknowledgement state of the receive side
    output seq_t [MaxDomains-1:0] ack_seq_o,
    output logic [MaxDomains-1:0] ack_valid_o,
    output logic [MaxDomains-1:0] nak_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Acks are cumulative and repeat in every slot, so a sent ack clears nothing
    input  logic [MaxDomains-1:0] ack_sent_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [MaxDomains-1:0] nak_sent_i,
    output seq_t [MaxDomains-1:0] expected_seq_o,

    // Peer acknowledgements to lc_rply
    output logic    peer_ack_valid_o,
    output domain_t peer_ack_domain_o,
    output seq_t    peer_ack_seq_o,
    output logic    peer_nak_o,

    // Delivery
    output logic                     rx_valid_o,
    output rx_pkt_t                  rx_pkt_o,
    output logic    [MaxDomains-1:0] crc_error_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned NumSlots = Cfg.slots_per_frame;
  localparam int unsigned NumBeats = Cfg.beats_per_slot;
  localparam int unsigned FrameLength = NumSlots * NumBeats;
  localparam int unsigned TrainWidth = $bits(lc_train_t);
  localparam int unsigned HeadWidth = DataWidth - CrcWidth;
  localparam logic [HeadWidth-1:0] HeadZero = '0;

  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(NumBeats - 1);
  localparam logic [SlotIndexWidth-1:0] LastSlot = SlotIndexWidth'(NumSlots - 1);
  localparam logic [FrameCycleWidth-1:0] LastCycle = FrameCycleWidth'(FrameLength - 1);

  // Beat 0 layout
  localparam int unsigned CtlBit = PktWidth + 1;
  localparam int unsigned SyncLsb = PktWidth - 32;
  localparam int unsigned PaySlotLsb = SyncLsb - SlotIndexWidth;

  // The training payload and the five-beat delay line are sized for this slot
  if (NumBeats != 5 || NumSlots > MaxSlots || NumDomains > MaxDomains || FrameLength > 128)
  begin : g_cfg_check
    $fatal(1, "lc_link: unsupported configuration");
  end

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------

  logic                                     tx_enable;
  logic                                     tx_first;
  logic                                     tx_last;
  logic [      CrcWidth-1:0]                tx_seed;
  logic [      CrcWidth-1:0]                tx_data_term;
  logic [      CrcWidth-1:0]                tx_state_term;
  logic [      CrcWidth-1:0]                tx_crc_d;
  logic [      CrcWidth-1:0]                tx_carry_q;
  logic [     HeadWidth-1:0]                tx_head_q;
  logic [      NumBeats-1:1][DataWidth-1:0] tx_tail_q;
  logic                                     tx_build_live_q;
  logic                                     tx_send_live_q;
  logic [     DataWidth-1:0]                tx_data_d;
  logic [     DataWidth-1:0]                tx_data_q;
  logic [     DataWidth-1:0]                tx_beat;
  logic [SlotIndexWidth+2:0]                tx_ctl_index;

  assign tx_enable = (link_state_i != LC_LINK_RESET) && (link_state_i != LC_LINK_DESKEW);
  assign tx_first = time_i.beat == '0;
  assign tx_last = time_i.beat == LastBeat;
  assign tx_seed = lc_crc_seed(build_slot_i, build_owner_i, build_train_i);

  // The control bit of a slot goes into beat 0 here, so lc_sched and the
  // replay buffer never see it. Slot 0 is built in the frame before its own.
  assign tx_ctl_index = {time_i.epoch[2:0] + ((build_slot_i == '0) ? 3'd1 : 3'd0), build_slot_i};

  always_comb begin
    tx_beat = build_beat_i;
    if (tx_first && !build_train_i) tx_beat[CtlBit] = !ctl_word_i[tx_ctl_index];
  end

  // Slot CRC, beat 0 with the crc field zero
  //
  // The CRC is linear, so the beat and the running state go through separate
  // XOR trees. The state part of the next beat is registered as tx_carry_q,
  // and only the beat's own tree stays between build_beat_i and the PHY flop.
  always_comb begin
    tx_data_term = lc_crc_beat('0, {{CrcWidth{1'b0}}, tx_beat[HeadWidth-1:0]});
    if (!tx_first) tx_data_term ^= lc_crc_beat('0, {tx_beat[DataWidth-1-:CrcWidth], HeadZero});
    if (!build_valid_i) tx_data_term = '0;

    tx_state_term = tx_carry_q;
    if (tx_first) tx_state_term = lc_crc_beat(tx_seed, '0);

    tx_crc_d = tx_state_term ^ tx_data_term;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_carry_q <= '0;
      tx_head_q <= '0;
      tx_tail_q <= '0;
      tx_build_live_q <= 1'b0;
      tx_send_live_q <= 1'b0;
    end else if (time_i.run) begin
      tx_carry_q <= lc_crc_beat(tx_crc_d, '0);
      if (tx_first) begin
        tx_head_q <= build_valid_i ? tx_beat[HeadWidth-1:0] : '0;
        tx_build_live_q <= build_valid_i;
      end
      for (int b = 1; b < NumBeats; b++) begin
        if (time_i.beat == BeatIndexWidth'(b)) tx_tail_q[b] <= build_valid_i ? build_beat_i : '0;
      end
      if (tx_last) tx_send_live_q <= tx_build_live_q;
    end
  end

  // Wire beat for the next cycle: beat 0 of the slot just built, or the next
  // beat of the slot being sent. A slot whose beat 0 was not built goes out
  // as zeros.
  always_comb begin
    tx_data_d = '0;
    if (tx_enable && time_i.run) begin
      if (tx_last) begin
        if (tx_build_live_q) tx_data_d = {tx_crc_d, tx_head_q};
      end else if (tx_send_live_q) begin
        for (int b = 1; b < NumBeats; b++) begin
          if (time_i.beat == BeatIndexWidth'(b - 1)) tx_data_d = tx_tail_q[b];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tx_data_q <= '0;
    else tx_data_q <= tx_data_d;
  end

  assign phy_tx_data_o = tx_data_q;

  // ---------------------------------------------------------------------------
  // Receive position
  // ---------------------------------------------------------------------------

  // rx_data_q holds the beat that was on the PHY one cycle ago. The head
  // counters give the position of the beat on the PHY now, the rx counters
  // that of rx_data_q.
  logic          [      DataWidth-1:0] rx_data_q;
  logic          [FrameCycleWidth-1:0] head_cycle_q;
  logic          [ SlotIndexWidth-1:0] head_slot_q;
  logic          [ BeatIndexWidth-1:0] head_beat_q;
  logic          [ SlotIndexWidth-1:0] rx_slot_q;
  logic          [ BeatIndexWidth-1:0] rx_beat_q;
  logic                                tracking_q;
  logic                                locked_q;
  logic          [                1:0] good_count_q;

  logic                                keep_lock;
  logic                                search;
  logic                                candidate;
  logic          [ SlotIndexWidth-1:0] candidate_slot;
  logic                                rx_first;
  logic                                slot_end;
  lc_slot_ctrl_t                       rx_ctrl;
  logic                                rx_train_head;

  assign keep_lock = (link_state_i == LC_LINK_TRAIN) || (link_state_i == LC_LINK_UP);
  assign search = align_search_i && keep_lock && !tracking_q;
  assign rx_ctrl = lc_slot_ctrl_t'(rx_data_q[DataWidth-1:PktWidth]);
  assign candidate_slot = rx_data_q[PaySlotLsb+:SlotIndexWidth];

  // Training beat 0: kind 3, zero seq and ack fields, sync word in place
  assign rx_train_head = (rx_ctrl.kind == LC_SLOT_TRAIN) && (rx_ctrl.seq == '0) &&
      (rx_ctrl.ack_seq == '0) && !rx_ctrl.ack_valid && !rx_ctrl.nak &&
      (rx_data_q[SyncLsb+:32] == TrainSync);

  // The slot range check is constant at full size
  /* verilator lint_off CMPCONST */
  assign candidate = search && rx_train_head && (candidate_slot <= LastSlot);
  /* verilator lint_on CMPCONST */
  assign rx_first = (tracking_q && (rx_beat_q == '0)) || candidate;
  assign slot_end = tracking_q && (rx_beat_q == LastBeat);

  logic [FrameCycleWidth-1:0] head_cycle_d;
  logic [ SlotIndexWidth-1:0] head_slot_d;
  logic [ BeatIndexWidth-1:0] head_beat_d;
  logic [ SlotIndexWidth-1:0] rx_slot_d;
  logic [ BeatIndexWidth-1:0] rx_beat_d;

  always_comb begin
    head_cycle_d = (head_cycle_q == LastCycle) ? '0 : head_cycle_q + 1'b1;
    head_beat_d  = (head_beat_q == LastBeat) ? '0 : head_beat_q + 1'b1;
    head_slot_d  = head_slot_q;
    if (head_beat_q == LastBeat) head_slot_d = (head_slot_q == LastSlot) ? '0 : head_slot_q + 1'b1;
    rx_slot_d = head_slot_q;
    rx_beat_d = head_beat_q;

    // A candidate beat 0 in rx_data_q puts beat 2 of its slot on the PHY next
    if (candidate) begin
      head_cycle_d = FrameCycleWidth'(candidate_slot) * FrameCycleWidth'(NumBeats) + 2;
      head_slot_d = candidate_slot;
      head_beat_d = 2;
      rx_slot_d = candidate_slot;
      rx_beat_d = 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_data_q <= '0;
      head_cycle_q <= '0;
      head_slot_q <= '0;
      head_beat_q <= '0;
      rx_slot_q <= '0;
      rx_beat_q <= '0;
    end else begin
      rx_data_q <= phy_rx_data_i;
      head_cycle_q <= head_cycle_d;
      head_slot_q <= head_slot_d;
      head_beat_q <= head_beat_d;
      rx_slot_q <= rx_slot_d;
      rx_beat_q <= rx_beat_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Receive CRC and slot capture
  // ---------------------------------------------------------------------------

  // Owner and seed terms of the slot of rx_data_q, registered from the head
  // position
  domain_t                            owner_q;
  logic          [      CrcWidth-1:0] seed_train_term_q;
  logic          [      CrcWidth-1:0] seed_normal_term_q;

  // Beat terms of rx_data_q, registered from the PHY input
  logic          [      CrcWidth-1:0] body_term_q;
  logic          [      CrcWidth-1:0] field_term_q;
  logic          [      CrcWidth-1:0] search_term_q;

  logic          [      CrcWidth-1:0] rx_carry_q;
  logic          [      CrcWidth-1:0] rx_crc_d;
  logic          [      CrcWidth-1:0] rx_data_term;
  logic          [      CrcWidth-1:0] rx_state_term;
  logic                               crc_ok;

  // Beat 0 fields of the slot in progress
  lc_slot_ctrl_t                      cap_ctrl_q;
  logic                               cap_train_head_q;
  logic                               cap_slot_match_q;
  domain_t                            cap_owner_q;
  logic                               cap_up_q;
  logic          [SlotIndexWidth-1:0] cap_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
      seed_train_term_q <= '0;
      seed_normal_term_q <= '0;
      body_term_q <= '0;
      field_term_q <= '0;
      search_term_q <= '0;
    end else begin
      owner_q <= tables_i.rx_slot_owner[head_slot_q];
      seed_train_term_q <= lc_crc_beat(lc_crc_seed(head_slot_q, '0, 1'b1), '0);
      seed_normal_term_q <= lc_crc_beat(
          lc_crc_seed(head_slot_q, tables_i.rx_slot_owner[head_slot_q], 1'b0), '0
      );
      body_term_q <= lc_crc_beat('0, {{CrcWidth{1'b0}}, phy_rx_data_i[HeadWidth-1:0]});
      field_term_q <= lc_crc_beat('0, {phy_rx_data_i[DataWidth-1-:CrcWidth], HeadZero});
      search_term_q <= lc_crc_beat(
          lc_crc_seed(phy_rx_data_i[PaySlotLsb+:SlotIndexWidth], '0, 1'b1), '0
      );
    end
  end

  // The CRC is linear, so the beat and the seed or running state go through
  // separate XOR trees and meet in one XOR. Every term is ready in flops, the
  // state part of the next beat included (rx_carry_q), and the seed choice is
  // a mux in front of that XOR. While searching every beat is treated as a
  // beat 0, and the result only matters on a candidate.
  always_comb begin
    rx_data_term  = body_term_q;
    rx_state_term = rx_carry_q;
    if (!tracking_q) begin
      rx_state_term = search_term_q;
    end else if (rx_beat_q == '0) begin
      rx_state_term = (rx_ctrl.kind == LC_SLOT_TRAIN) ? seed_train_term_q : seed_normal_term_q;
    end else begin
      rx_data_term = body_term_q ^ field_term_q;
    end
    rx_crc_d = rx_state_term ^ rx_data_term;
  end

  // Beat 4 of a slot is never a beat 0, so the slot end skips the seed mux
  assign crc_ok = (rx_carry_q ^ body_term_q ^ field_term_q) == cap_ctrl_q.crc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_carry_q <= '0;
      cap_ctrl_q <= '0;
      cap_train_head_q <= 1'b0;
      cap_slot_match_q <= 1'b0;
      cap_owner_q <= '0;
      cap_up_q <= 1'b0;
      cap_slot_q <= '0;
    end else begin
      rx_carry_q <= lc_crc_beat(rx_crc_d, '0);
      if (rx_first) begin
        cap_ctrl_q <= rx_ctrl;
        cap_train_head_q <= rx_train_head;
        cap_slot_match_q <= !tracking_q || (candidate_slot == rx_slot_q);
        cap_owner_q <= owner_q;
        cap_up_q <= link_state_i == LC_LINK_UP;
        cap_slot_q <= candidate ? candidate_slot : rx_slot_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Alignment
  // ---------------------------------------------------------------------------

  logic train_good;

  assign train_good = crc_ok && cap_train_head_q && cap_slot_match_q;

  // In training every slot must be a good training slot at its position, and
  // one that is not drops the position, because the peer may have moved its
  // frame. Outside training the counter free-runs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      locked_q <= 1'b0;
      good_count_q <= '0;
    end else if (!keep_lock) begin
      tracking_q <= 1'b0;
      locked_q <= 1'b0;
      good_count_q <= '0;
    end else begin
      if (candidate) tracking_q <= 1'b1;
      if (slot_end && align_search_i) begin
        if (!train_good) begin
          tracking_q <= 1'b0;
          locked_q <= 1'b0;
          good_count_q <= '0;
        end else if (!locked_q) begin
          good_count_q <= good_count_q + 1'b1;
          if (good_count_q == 2'd1) locked_q <= 1'b1;
        end
      end
    end
  end

  assign rx_locked_o = locked_q;
  assign rx_frame_cycle_o = head_cycle_q;

  // ---------------------------------------------------------------------------
  // Slot decision
  // ---------------------------------------------------------------------------

  seq_t [MaxDomains-1:0] expected_q;
  logic [MaxDomains-1:0] nak_raised_q;
  logic [MaxDomains-1:0] nak_pending_q;

  logic                  link_up;
  logic                  owner_ok;
  logic                  up_slot;
  logic                  seq_slot;
  seq_t                  seq_diff;
  logic                  in_sequence;
  logic                  ahead;
  logic                  deliver;
  logic                  raise_nak;

  assign link_up = link_state_i == LC_LINK_UP;
  assign owner_ok = 32'(cap_owner_q) < NumDomains;
  assign up_slot = slot_end && cap_up_q && link_up && owner_ok && !session_reset_i;
  assign seq_slot = (cap_ctrl_q.kind == LC_SLOT_HEADER) || (cap_ctrl_q.kind == LC_SLOT_DATA);
  assign seq_diff = cap_ctrl_q.seq - expected_q[cap_owner_q];
  assign in_sequence = seq_diff == '0;
  assign ahead = !seq_diff[SeqWidth-1] && (seq_diff != '0);

  assign deliver = up_slot && crc_ok && seq_slot && in_sequence;
  assign raise_nak = up_slot && !nak_raised_q[cap_owner_q] && (!crc_ok || (seq_slot && ahead));

  // Slot events, one cycle after the last beat was checked
  logic    slot_done_q;
  logic    slot_ok_q;
  logic    train_valid_q;
  logic    peer_ack_q;
  logic    [MaxDomains-1:0] crc_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_done_q <= 1'b0;
      slot_ok_q <= 1'b0;
      train_valid_q <= 1'b0;
      peer_ack_q <= 1'b0;
      crc_error_q <= '0;
    end else begin
      slot_done_q <= slot_end;
      slot_ok_q <= slot_end && crc_ok;
      train_valid_q <= slot_end && train_good;
      peer_ack_q <= up_slot && crc_ok && (cap_ctrl_q.kind != LC_SLOT_TRAIN);
      crc_error_q <= '0;
      if (up_slot && !crc_ok) crc_error_q[cap_owner_q] <= 1'b1;
    end
  end

  // Control bit of every slot of the up link, good or not
  logic ctl_valid_q;
  logic ctl_ok_q;
  logic ctl_bit_q;
  logic [SlotIndexWidth-1:0] ctl_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_valid_q <= 1'b0;
      ctl_ok_q <= 1'b0;
      ctl_bit_q <= 1'b0;
      ctl_slot_q <= '0;
    end else begin
      ctl_valid_q <= up_slot;
      ctl_ok_q <= crc_ok && (cap_ctrl_q.kind != LC_SLOT_TRAIN);
      ctl_bit_q <= !cap_ctrl_q.ack_valid;
      ctl_slot_q <= cap_slot_q;
    end
  end

  assign rx_ctl_valid_o = ctl_valid_q;
  assign rx_ctl_ok_o = ctl_ok_q;
  assign rx_ctl_bit_o = ctl_bit_q;
  assign rx_ctl_slot_o = ctl_slot_q;

  assign rx_slot_done_o = slot_done_q;
  assign rx_slot_ok_o = slot_ok_q;
  assign rx_train_valid_o = train_valid_q;
  assign crc_error_o = crc_error_q;

  // The beat 0 fields stay in place for the cycle after the slot end
  assign peer_ack_valid_o = peer_ack_q;
  assign peer_ack_domain_o = cap_owner_q;
  assign peer_ack_seq_o = cap_ctrl_q.ack_seq;
  assign peer_nak_o = cap_ctrl_q.nak;

  // Per-domain sequence and nak state
  for (genvar d = 0; d < MaxDomains; d++) begin : g_domain
    if (d < NumDomains) begin : g_used
      logic mine;

      assign mine = cap_owner_q == domain_t'(d);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          expected_q[d] <= '0;
          nak_raised_q[d] <= 1'b0;
          nak_pending_q[d] <= 1'b0;
        end else if (session_reset_i) begin
          expected_q[d] <= '0;
          nak_raised_q[d] <= 1'b0;
          nak_pending_q[d] <= 1'b0;
        end else if (!link_up) begin
          nak_raised_q[d]  <= 1'b0;
          nak_pending_q[d] <= 1'b0;
        end else begin
          if (nak_sent_i[d]) nak_pending_q[d] <= 1'b0;
          if (deliver && mine) begin
            expected_q[d]   <= expected_q[d] + 1'b1;
            nak_raised_q[d] <= 1'b0;
          end
          if (raise_nak && mine) begin
            nak_raised_q[d]  <= 1'b1;
            nak_pending_q[d] <= 1'b1;
          end
        end
      end

      assign ack_seq_o[d]   = expected_q[d] - 1'b1;
      assign ack_valid_o[d] = link_up;
    end else begin : g_unused
      assign expected_q[d] = '0;
      assign nak_raised_q[d] = 1'b0;
      assign nak_pending_q[d] = 1'b0;
      assign ack_seq_o[d] = '0;
      assign ack_valid_o[d] = 1'b0;
    end
  end

  assign nak_o = nak_pending_q;
  assign expected_seq_o = expected_q;

  // ---------------------------------------------------------------------------
  // Delivery
  // ---------------------------------------------------------------------------

  // Delay line behind rx_data_q. In the cycle after a slot end, stage 5 holds
  // its beat 0 and stages 4 to 1 its beats 1 to 4, and stage 5 then walks
  // through the header packets one per cycle. The riding packet of a data
  // slot goes out a cycle after its data packet, in the place of packet 1.
  logic    [      NumBeats-2:0][DataWidth-1:0] line_pipe_q;
  logic    [      PktWidth-1:0]                pkt_pipe_q;
  logic                                        deliver_active_q;
  logic                                        deliver_header_q;
  logic    [BeatIndexWidth-1:0]                deliver_index_q;
  domain_t                                     deliver_domain_q;
  logic                                        deliver_active_d;
  logic                                        deliver_header_d;
  logic    [BeatIndexWidth-1:0]                deliver_index_d;
  domain_t                                     deliver_domain_d;
  lc_pkt_t                                     deliver_pkt_d;
  lc_pkt_t                                     deliver_pkt_q;
  logic                                        deliver_valid_q;

  function automatic lc_pkt_t delivered_pkt(
      input logic header, input logic [BeatIndexWidth-1:0] index,
      input logic [PktWidth-1:0] pkt_pipe, input short_pkt_t rider);
    if (header) return lc_pkt_t'(pkt_pipe);
    if (index == '0) return lc_pkt_from_short(pkt_pipe[PktWidth-1-:ShortPktWidth]);
    return lc_pkt_from_short(rider);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_pipe_q <= '0;
      pkt_pipe_q  <= '0;
    end else begin
      line_pipe_q <= {line_pipe_q[NumBeats-3:0], rx_data_q};
      pkt_pipe_q  <= line_pipe_q[NumBeats-2][PktWidth-1:0];
    end
  end

  always_comb begin
    deliver_active_d = deliver_active_q;
    deliver_header_d = deliver_header_q;
    deliver_index_d  = deliver_index_q;
    deliver_domain_d = deliver_domain_q;
    if (deliver) begin
      deliver_active_d = 1'b1;
      deliver_header_d = cap_ctrl_q.kind == LC_SLOT_HEADER;
      deliver_index_d  = '0;
      deliver_domain_d = cap_owner_q;
    end else if (deliver_active_q) begin
      if (deliver_index_q == (deliver_header_q ? LastBeat : BeatIndexWidth'(1))) begin
        deliver_active_d = 1'b0;
      end
      deliver_index_d = deliver_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deliver_active_q <= 1'b0;
      deliver_header_q <= 1'b0;
      deliver_index_q  <= '0;
    end else begin
      deliver_active_q <= deliver_active_d;
      deliver_header_q <= deliver_header_d;
      deliver_index_q  <= deliver_index_d;
    end
  end

  // The delivered packet and its valid leave from flops. We pick them a cycle
  // early from the next delivery state and the next stages of the delay line,
  // because the home decodes rx_pkt_o deep into its answer path.
  assign deliver_pkt_d = delivered_pkt(
      deliver_header_d,
      deliver_index_d,
      line_pipe_q[NumBeats-2][PktWidth-1:0],
      pkt_pipe_q[ShortPktWidth-1:0]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) deliver_valid_q <= 1'b0;
    else deliver_valid_q <= deliver_active_d && (deliver_pkt_d.opcode != LC_OP_NONE);
  end

  // The packet and its domain are reset synchronously. The library's flops
  // with an asynchronous reset have a weak output, and each of these bits
  // drives up to fifty loads in the home, the trackers and the semaphores.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      deliver_pkt_q    <= '0;
      deliver_domain_q <= '0;
    end else begin
      deliver_pkt_q    <= deliver_pkt_d;
      deliver_domain_q <= deliver_domain_d;
    end
  end

  assign rx_valid_o = deliver_valid_q;

  // Line bytes 0 to 15 travel in beat 1, the oldest stage still in the line pipe
  always_comb begin
    rx_pkt_o = '0;
    rx_pkt_o.domain = deliver_domain_q;
    rx_pkt_o.pkt = deliver_pkt_q;
    for (int b = 0; b < NumBeats - 1; b++) begin
      rx_pkt_o.data[b*DataWidth+:DataWidth] = line_pipe_q[NumBeats-2-b];
    end
  end

  // Training payload from bit 83 of beat 0 on
  assign rx_train_o = {pkt_pipe_q, line_pipe_q[NumBeats-2][DataWidth-1-:TrainWidth-PktWidth]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Packet i of a slot leaves i + 1 cycles after the slot end, at head beat i + 1
  for (genvar i = 0; i < NumBeats; i++) begin : g_position
    a_deliver_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rx_valid_o && (deliver_index_q == BeatIndexWidth'(i)) |-> $past(
        deliver, i + 1
    ))
    else $error("lc_link: packet %0d delivered off its slot position", i);
  end

  a_deliver_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_valid_o |-> head_beat_q == ((deliver_index_q == LastBeat) ? '0 : deliver_index_q + 1'b1))
  else $error("lc_link: delivery off the receive position");

  // The packet that the delivery state and the delay line name in this cycle
  short_pkt_t rider_q;
  lc_pkt_t pipe_pkt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rider_q <= '0;
    else rider_q <= pkt_pipe_q[ShortPktWidth-1:0];
  end

  assign pipe_pkt = delivered_pkt(deliver_header_q, deliver_index_q, pkt_pipe_q, rider_q);

  a_deliver_pkt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_pkt_o.pkt == pipe_pkt)
  else $error("lc_link: delivered packet differs from the delay line");

  a_data_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_valid_o && !deliver_header_q |-> deliver_index_q <= BeatIndexWidth'(1))
  else $error("lc_link: data slot packet delivered after its rider");

  // A new slot starts delivering only after the previous one has finished
  a_one_delivery :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      deliver |-> !deliver_active_q ||
      (deliver_index_q == (deliver_header_q ? LastBeat : BeatIndexWidth'(1))))
  else $error("lc_link: delivery windows overlap");

  for (genvar d = 0; d < NumDomains; d++) begin : g_seq_check
    a_expected_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deliver && (cap_owner_q == domain_t'(d)) |=> expected_q[d] == $past(
        expected_q[d]
    ) + 1'b1)
    else $error("lc_link: expected sequence of domain %0d did not step", d);

    a_expected_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(deliver && (cap_owner_q == domain_t'(d))) && !session_reset_i |=>
        expected_q[d] == $past(
        expected_q[d]
    ))
    else $error("lc_link: expected sequence of domain %0d moved without a delivery", d);
  end

  a_deliver_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deliver |-> link_up && locked_q)
  else $error("lc_link: delivery outside a locked, up link");

  a_crc_error_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (crc_error_o != '0) |-> $past(link_up))
  else $error("lc_link: crc error charged outside UP");

  a_tx_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$past(tx_enable) |-> phy_tx_data_o == '0)
  else $error("lc_link: transmit while the PHY is not trained");

  a_build_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      build_valid_i && time_i.run |-> build_beat_index_i == time_i.beat)
  else $error("lc_link: build beat out of step with the time base");

  a_locked_tracks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) locked_q |-> tracking_q)
  else $error("lc_link: locked without a receive position");
`endif

endmodule
