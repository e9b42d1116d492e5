// Time-division packer of the transmit link. Each slot belongs to the domain
// that the schedule names, and we decide what it carries from that domain's
// own state only: the next resent slot, the head of its queue (one data
// packet with the header packet behind it riding in beat 0 when that has a
// short form, or up to five header packets), a null slot, or a training slot
// whenever the link is not up. The build runs two slots ahead of the wire:
// the decision for slot s is taken in beat 2 of slot s-2, its beats are
// composed and stored to (or loaded from) the replay buffer from beat 3 of
// slot s-2, and beat b reaches lc_link in beat b of slot s-1.

module lc_sched
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter int unsigned NumProducers = 2,
    parameter type tx_pkt_t = lc_tx_pkt_t
) (
    input logic clk_i,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the schedule, the epoch and the beat counters are used
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t   time_i,
    input lc_tables_t tables_i,
    input lc_train_t  train_tx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input lc_link_state_e link_state_i,
    input logic           session_reset_i,

    // Producers
    input  logic    [NumProducers-1:0]                 prod_valid_i,
    input  tx_pkt_t [NumProducers-1:0]                 prod_pkt_i,
    output logic    [NumProducers-1:0][MaxDomains-1:0] prod_ready_o,

    // Acknowledgements of the receive side
    input  seq_t [MaxDomains-1:0] rx_ack_seq_i,
    input  logic [MaxDomains-1:0] rx_ack_valid_i,
    input  logic [MaxDomains-1:0] rx_nak_i,
    output logic [MaxDomains-1:0] ack_sent_o,
    output logic [MaxDomains-1:0] nak_sent_o,

    // Replay buffer
    output logic                         rply_store_valid_o,
    output domain_t                      rply_store_domain_o,
    output seq_t                         rply_store_seq_o,
    output logic    [BeatIndexWidth-1:0] rply_store_beat_o,
    output logic    [     DataWidth-1:0] rply_store_data_o,
    output logic                         rply_load_valid_o,
    output domain_t                      rply_load_domain_o,
    output seq_t                         rply_load_seq_o,
    output logic    [BeatIndexWidth-1:0] rply_load_beat_o,
    input  logic    [     DataWidth-1:0] rply_load_data_i,
    input  logic    [    MaxDomains-1:0] rply_pending_i,
    input  seq_t    [    MaxDomains-1:0] rply_resend_seq_i,
    input  seq_t    [    MaxDomains-1:0] rply_next_seq_i,
    input  logic    [    MaxDomains-1:0] rply_window_full_i,
    output logic                         rply_resent_valid_o,
    output domain_t                      rply_resent_domain_o,

    // Slot build to lc_link
    output logic                         build_valid_o,
    output logic    [     DataWidth-1:0] build_beat_o,
    output logic    [BeatIndexWidth-1:0] build_beat_index_o,
    output logic    [SlotIndexWidth-1:0] build_slot_o,
    output domain_t                      build_owner_o,
    output logic                         build_train_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned NumSlots = Cfg.slots_per_frame;
  localparam int unsigned Beats = Cfg.beats_per_slot;
  localparam int unsigned DomainIndexWidth = (NumDomains > 1) ? $clog2(NumDomains) : 1;
  localparam int unsigned CountWidth = $clog2(Beats + 1);
  localparam int unsigned QueueIndexWidth = $clog2(Cfg.tx_queue_depth);
  localparam int unsigned QueuePtrWidth = QueueIndexWidth + 1;
  // Producers past the second share the queue's last push lane, behind it
  localparam int unsigned QueueLanes = (NumProducers > 2) ? 2 : NumProducers;
  localparam int unsigned BankDepth = Cfg.tx_queue_depth / QueueLanes;
  localparam int unsigned BankAddrWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned BankRamDepth = NumDomains * BankDepth;
  localparam int unsigned BankRamAddrWidth = (BankRamDepth > 1) ? $clog2(BankRamDepth) : 1;
  localparam int unsigned EntryWidth = PktWidth + LineWidth;
  localparam int unsigned DecideBeat = Beats - 3;
  localparam int unsigned ReleaseBeat = Beats - 2;
  localparam int unsigned TrainWidth = $bits(lc_train_t);
  localparam int unsigned PacketField = DataWidth - SlotCtrlWidth;
  localparam int unsigned SlotSpan = SlotIndexWidth + 1;

  typedef logic [DomainIndexWidth-1:0] domain_index_t;
  typedef logic [BeatIndexWidth-1:0] beat_t;
  typedef logic [SlotIndexWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [DataWidth-1:0] beat_data_t;

  typedef enum logic [2:0] {
    BuildTrain,
    BuildNull,
    BuildHeader,
    BuildData,
    BuildResend
  } build_kind_e;

  // Calendar position
  beat_t beat_now;
  slot_t slot_now;
  slot_t slot_next;
  slot_t slot_after;
  logic  slot_after_wraps;
  beat_t compose_beat;
  logic  decide;

  assign beat_now = time_i.beat;
  assign slot_now = time_i.slot;

  always_comb begin
    slot_next = (slot_now == slot_t'(NumSlots - 1)) ? '0 : slot_now + 1'b1;
    slot_after_wraps = {1'b0, slot_now} >= SlotSpan'(NumSlots - 2);
    slot_after = slot_after_wraps ? slot_t'({1'b0, slot_now} + SlotSpan'(2) - SlotSpan'(NumSlots))
                                  : slot_now + slot_t'(2);
    compose_beat = (beat_now <= beat_t'(DecideBeat)) ? beat_now + 2'd2
                                                    : beat_now - beat_t'(Beats - 2);
  end

  assign decide = time_i.run && beat_now == beat_t'(DecideBeat);

  // A slot is normal only when the link was up in the cycle before its
  // decision too, so that a resumed session's rewind in lc_rply is seen first.
  logic link_up_q;
  logic link_up;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) link_up_q <= 1'b0;
    else link_up_q <= link_state_i == LC_LINK_UP;
  end

  assign link_up = link_state_i == LC_LINK_UP && link_up_q;

  // Transmit queues
  logic [NumDomains-1:0][QueuePtrWidth-1:0] queued;
  logic [NumDomains-1:0] head_data;
  count_t [NumDomains-1:0] header_run;
  logic [NumDomains-1:0] head_rider;
  lc_pkt_t [NumDomains-1:0] queue_pkt;
  lc_pkt_t [NumDomains-1:0] queue_rider;
  line_data_t [NumDomains-1:0] queue_data;
  logic [NumDomains-1:0] read_head;
  logic [NumDomains-1:0] read_pair;
  logic [NumDomains-1:0] read_next;
  logic [NumDomains-1:0] read_again;
  logic [NumDomains-1:0][QueueLanes-1:0] bank_we;
  logic [NumDomains-1:0][QueueLanes-1:0][BankAddrWidth-1:0] bank_waddr;
  logic [NumDomains-1:0][QueueLanes-1:0][EntryWidth-1:0] bank_wdata;
  logic [NumDomains-1:0][QueueLanes-1:0] bank_re;
  logic [NumDomains-1:0][QueueLanes-1:0][BankAddrWidth-1:0] bank_raddr;
  logic [QueueLanes-1:0][EntryWidth-1:0] bank_rdata;
  logic [NumDomains-1:0] take;
  logic [NumDomains-1:0] release_entries;
  logic [NumDomains-1:0][QueueLanes-1:0] queue_ready;
  logic [NumDomains-1:0][NumProducers-1:0] producer_ready;
  count_t s1_count_q;

  for (genvar d = 0; d < NumDomains; d++) begin : g_queue
    logic push_cycle;
    logic [NumProducers-1:0] producer_valid;
    logic [QueueLanes-1:0] push_valid;
    tx_pkt_t [QueueLanes-1:0] push_pkt;

    for (genvar p = 0; p < NumProducers; p++) begin : g_push
      assign producer_valid[p] = prod_valid_i[p] && prod_pkt_i[p].domain == domain_t'(d);
    end

    assign push_cycle = time_i.run && time_i.turn_cycle == TurnCycleWidth'(d);

    // On the shared lane the lower producer number goes first, which is
    // arbitration inside the domain only
    always_comb begin
      logic lane_taken;
      push_valid = '0;
      push_pkt   = '0;
      lane_taken = 1'b0;
      for (int p = 0; p < NumProducers; p++) begin
        if (p < QueueLanes - 1) begin
          push_valid[p] = producer_valid[p];
          push_pkt[p] = prod_pkt_i[p];
          producer_ready[d][p] = queue_ready[d][p];
        end else begin
          producer_ready[d][p] = queue_ready[d][QueueLanes-1] && !lane_taken;
          if (producer_valid[p] && !lane_taken) begin
            push_valid[QueueLanes-1] = 1'b1;
            push_pkt[QueueLanes-1]   = prod_pkt_i[p];
          end
          lane_taken = lane_taken || producer_valid[p];
        end
      end
    end

    lc_sched_queue #(
        .Cfg         (Cfg),
        .NumProducers(QueueLanes),
        .tx_pkt_t    (tx_pkt_t)
    ) u_queue (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .flush_i        (session_reset_i),
        .push_cycle_i   (push_cycle),
        .push_valid_i   (push_valid),
        .push_pkt_i     (push_pkt),
        .push_ready_o   (queue_ready[d]),
        .queued_o       (queued[d]),
        .head_data_o    (head_data[d]),
        .header_run_o   (header_run[d]),
        .head_rider_o   (head_rider[d]),
        .read_head_i    (read_head[d]),
        .read_pair_i    (read_pair[d]),
        .read_next_i    (read_next[d]),
        .read_again_i   (read_again[d]),
        .read_pkt_o     (queue_pkt[d]),
        .read_data_o    (queue_data[d]),
        .read_rider_o   (queue_rider[d]),
        .bank_we_o      (bank_we[d]),
        .bank_waddr_o   (bank_waddr[d]),
        .bank_wdata_o   (bank_wdata[d]),
        .bank_re_o      (bank_re[d]),
        .bank_raddr_o   (bank_raddr[d]),
        .bank_rdata_i   (bank_rdata),
        .take_i         (take[d]),
        .take_count_i   (s1_count_q),
        .release_i      (release_entries[d]),
        .release_count_i(s1_count_q)
    );
  end

  always_comb begin
    prod_ready_o = '0;
    for (int p = 0; p < NumProducers; p++) begin
      for (int d = 0; d < NumDomains; d++) prod_ready_o[p][d] = producer_ready[d][p];
    end
  end

  // Queue banks, one RAM per bank with a region per domain
  //
  // Pushes come only in the domain's rotation cycle and reads only at its
  // decision or in its build cycles, so at most one domain uses each port in
  // a cycle and the ports follow the calendar alone. One bank of one domain
  // would fill only a quarter of the 32-word macro it maps to.
  for (genvar b = 0; b < QueueLanes; b++) begin : g_bank
    logic we;
    logic [BankRamAddrWidth-1:0] waddr;
    logic [EntryWidth-1:0] wdata;
    logic re;
    logic [BankRamAddrWidth-1:0] raddr;

    always_comb begin
      we = 1'b0;
      waddr = '0;
      wdata = '0;
      re = 1'b0;
      raddr = '0;
      for (int d = 0; d < NumDomains; d++) begin
        if (bank_we[d][b]) begin
          we = 1'b1;
          waddr = waddr | BankRamAddrWidth'(d * BankDepth + int'(bank_waddr[d][b]));
          wdata = wdata | bank_wdata[d][b];
        end
        if (bank_re[d][b]) begin
          re = 1'b1;
          raddr = raddr | BankRamAddrWidth'(d * BankDepth + int'(bank_raddr[d][b]));
        end
      end
    end

    lc_ram_1r1w #(
        .Depth(BankRamDepth),
        .Width(EntryWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(bank_rdata[b])
    );
  end

  // Slot decision
  domain_t owner;
  logic owner_ok;
  domain_index_t owner_index;
  build_kind_e decide_kind;
  seq_t decide_seq;
  count_t decide_count;
  logic decide_rider;
  lc_train_t decide_train;

  assign owner = tables_i.slot_owner[slot_after];
  assign owner_ok = {1'b0, owner} < (DomainWidth + 1)'(NumDomains);
  assign owner_index = domain_index_t'(owner);

  always_comb begin
    decide_kind  = BuildNull;
    decide_seq   = '0;
    decide_count = '0;
    decide_rider = 1'b0;
    if (!link_up) begin
      decide_kind = BuildTrain;
    end else if (!owner_ok || session_reset_i) begin
      decide_kind = BuildNull;
    end else if (rply_pending_i[owner]) begin
      decide_kind = BuildResend;
      decide_seq  = rply_resend_seq_i[owner];
    end else if (rply_window_full_i[owner] || queued[owner_index] == '0) begin
      decide_kind = BuildNull;
    end else begin
      decide_kind = head_data[owner_index] ? BuildData : BuildHeader;
      decide_seq = rply_next_seq_i[owner];
      decide_rider = head_data[owner_index] && head_rider[owner_index];
      decide_count = !head_data[owner_index] ? header_run[owner_index] :
          head_rider[owner_index] ? count_t'(2) : count_t'(1);
    end
  end

  // The epoch is the one of the frame that sends the slot. We increment it a
  // cycle early to keep the adder off the decision path, which is exact
  // because a decision never falls in the first cycle of a frame.
  logic [EpochWidth-1:0] epoch_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) epoch_next_q <= '0;
    else epoch_next_q <= time_i.epoch + 1'b1;
  end

  always_comb begin
    decide_train = train_tx_i;
    decide_train.slot = slot_after;
    decide_train.epoch = slot_after_wraps ? epoch_next_q : time_i.epoch;
  end

  // Compose stage, one beat per cycle from beat 3 of slot s-2
  logic s1_valid_q;
  build_kind_e s1_kind_q;
  domain_t s1_owner_q;
  logic s1_owner_ok_q;
  slot_t s1_slot_q;
  seq_t s1_seq_q;
  logic s1_rider_q;
  lc_train_t s1_train_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_kind_q <= BuildTrain;
      s1_owner_q <= '0;
      s1_owner_ok_q <= 1'b0;
      s1_slot_q <= '0;
      s1_seq_q <= '0;
      s1_count_q <= '0;
      s1_rider_q <= 1'b0;
      s1_train_q <= '0;
    end else if (decide) begin
      s1_valid_q <= 1'b1;
      s1_kind_q <= decide_kind;
      s1_owner_q <= owner;
      s1_owner_ok_q <= owner_ok;
      s1_slot_q <= slot_after;
      s1_seq_q <= decide_seq;
      s1_count_q <= decide_count;
      s1_rider_q <= decide_rider;
      s1_train_q <= decide_train;
    end else if (session_reset_i && s1_kind_q != BuildTrain) begin
      // A slot of the old session still in flight is finished with zeros
      s1_kind_q <= BuildNull;
    end
  end

  logic s1_active;
  logic s1_fresh;
  domain_index_t s1_index;

  assign s1_active = time_i.run && s1_valid_q;
  assign s1_fresh  = s1_kind_q == BuildHeader || s1_kind_q == BuildData;
  assign s1_index  = domain_index_t'(s1_owner_q);

  // Queue reads, take and release
  always_comb begin
    read_head = '0;
    read_pair = '0;
    read_next = '0;
    read_again = '0;
    take = '0;
    release_entries = '0;
    if (decide && owner_ok && link_up) begin
      read_head[owner_index] = 1'b1;
      read_pair[owner_index] = head_rider[owner_index];
    end
    if (s1_active && s1_kind_q == BuildHeader &&
        {1'b0, compose_beat} + 1'b1 < (BeatIndexWidth + 1)'(s1_count_q)) begin
      read_next[s1_index] = 1'b1;
    end
    // A data slot reads its head entry again for each line beat, because the
    // RAM output is valid only in the cycle after a read
    if (s1_active && s1_kind_q == BuildData && compose_beat < beat_t'(LineBeats)) begin
      read_again[s1_index] = 1'b1;
    end
    if (s1_active && s1_fresh && compose_beat == '0) take[s1_index] = 1'b1;
    if (s1_active && s1_fresh && compose_beat == beat_t'(ReleaseBeat)) begin
      release_entries[s1_index] = 1'b1;
    end
  end

  // Beat contents
  lc_slot_ctrl_t s1_ctrl;
  logic [SlotWidth-1:0] train_slot;
  beat_data_t [Beats-1:0] train_beats;
  beat_data_t [LineBeats-1:0] line_beats;
  lc_pkt_t s1_pkt;
  short_pkt_t s1_rider;
  beat_data_t s1_beat;

  always_comb begin
    s1_ctrl = '0;
    unique case (s1_kind_q)
      BuildTrain: s1_ctrl.kind = LC_SLOT_TRAIN;
      BuildHeader: s1_ctrl.kind = LC_SLOT_HEADER;
      BuildData: s1_ctrl.kind = LC_SLOT_DATA;
      default: s1_ctrl.kind = LC_SLOT_NULL;
    endcase
    if (s1_fresh) s1_ctrl.seq = s1_seq_q;

    train_slot = {s1_ctrl, s1_train_q, (SlotWidth - SlotCtrlWidth - TrainWidth)'(0)};
    for (int k = 0; k < Beats; k++) begin
      train_beats[k] = train_slot[SlotWidth-1-k*DataWidth-:DataWidth];
    end

    s1_pkt = queue_pkt[s1_index];
    s1_rider = s1_rider_q ? lc_pkt_to_short(queue_rider[s1_index]) : '0;
    line_beats = queue_data[s1_index];

    s1_beat = '0;
    unique case (s1_kind_q)
      BuildTrain: s1_beat = train_beats[compose_beat];
      BuildHeader: begin
        if (compose_beat == '0) begin
          s1_beat = {s1_ctrl, s1_pkt};
        end else if ({1'b0, compose_beat} < (BeatIndexWidth + 1)'(s1_count_q)) begin
          s1_beat = {SlotCtrlWidth'(0), s1_pkt};
        end
      end
      BuildData: begin
        if (compose_beat == '0) s1_beat = {s1_ctrl, lc_pkt_to_short(s1_pkt), s1_rider};
        else s1_beat = line_beats[compose_beat-1'b1];
      end
      BuildNull: begin
        if (compose_beat == '0) s1_beat = {s1_ctrl, PacketField'(0)};
      end
      default: s1_beat = '0;
    endcase
  end

  // Replay buffer requests and resent reports
  assign rply_store_valid_o = s1_active && s1_fresh;
  assign rply_store_domain_o = s1_owner_q;
  assign rply_store_seq_o = s1_seq_q;
  assign rply_store_beat_o = compose_beat;
  assign rply_store_data_o = s1_beat;

  assign rply_load_valid_o = s1_active && s1_kind_q == BuildResend;
  assign rply_load_domain_o = s1_owner_q;
  assign rply_load_seq_o = s1_seq_q;
  assign rply_load_beat_o = compose_beat;

  assign rply_resent_valid_o = decide && decide_kind == BuildResend;
  assign rply_resent_domain_o = owner;

  // Acknowledgement stage, beat 0 takes the current ack fields
  logic s2_valid_q;
  beat_t s2_beat_q;
  domain_t s2_owner_q;
  logic s2_owner_ok_q;
  slot_t s2_slot_q;
  logic s2_train_q;
  logic s2_resend_q;
  beat_data_t s2_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_beat_q <= '0;
      s2_owner_q <= '0;
      s2_owner_ok_q <= 1'b0;
      s2_slot_q <= '0;
      s2_train_q <= 1'b0;
      s2_resend_q <= 1'b0;
      s2_data_q <= '0;
    end else if (time_i.run) begin
      s2_valid_q <= s1_valid_q;
      s2_beat_q <= compose_beat;
      s2_owner_q <= s1_owner_q;
      s2_owner_ok_q <= s1_owner_ok_q;
      s2_slot_q <= s1_slot_q;
      s2_train_q <= s1_kind_q == BuildTrain;
      s2_resend_q <= s1_kind_q == BuildResend;
      s2_data_q <= s1_beat;
    end
  end

  logic s2_ack_beat;
  lc_slot_ctrl_t s2_ctrl;
  beat_data_t s2_beat;

  assign s2_ack_beat = s2_valid_q && s2_beat_q == '0 && !s2_train_q;

  always_comb begin
    s2_beat = s2_resend_q ? rply_load_data_i : s2_data_q;
    s2_ctrl = lc_slot_ctrl_t'(s2_beat[DataWidth-1-:SlotCtrlWidth]);
    if (s2_ack_beat) begin
      s2_ctrl.crc = '0;
      s2_ctrl.ack_seq = s2_owner_ok_q ? rx_ack_seq_i[s2_owner_q] : '0;
      s2_ctrl.ack_valid = s2_owner_ok_q && rx_ack_valid_i[s2_owner_q];
      s2_ctrl.nak = s2_owner_ok_q && rx_nak_i[s2_owner_q];
      s2_beat[DataWidth-1-:SlotCtrlWidth] = s2_ctrl;
    end
  end

  always_comb begin
    ack_sent_o = '0;
    nak_sent_o = '0;
    if (time_i.run && s2_ack_beat && s2_owner_ok_q) begin
      ack_sent_o[s2_owner_q] = 1'b1;
      nak_sent_o[s2_owner_q] = rx_nak_i[s2_owner_q];
    end
  end

  // Build output
  logic build_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_valid_q <= 1'b0;
      build_beat_o <= '0;
      build_beat_index_o <= '0;
      build_slot_o <= '0;
      build_owner_o <= '0;
      build_train_o <= 1'b0;
    end else if (time_i.run) begin
      build_valid_q <= s2_valid_q;
      build_beat_o <= s2_beat;
      build_beat_index_o <= s2_beat_q;
      build_slot_o <= s2_slot_q;
      build_owner_o <= s2_train_q ? '0 : s2_owner_q;
      build_train_o <= s2_train_q;
    end
  end

  assign build_valid_o = build_valid_q && time_i.run;

`ifndef SYNTHESIS
  initial begin
    assert (Beats == 1 + LineBeats)
    else $error("lc_sched: a slot must be one control beat and one line");
    assert (NumSlots >= 2 && NumSlots <= MaxSlots)
    else $error("lc_sched: slots_per_frame out of range");
    assert (NumDomains >= 1 && NumDomains <= MaxDomains)
    else $error("lc_sched: num_domains out of range");
  end

  for (genvar p = 0; p < NumProducers; p++) begin : g_push_check
    a_push_rotation :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        prod_valid_i[p] |-> time_i.run && time_i.turn_cycle == prod_pkt_i[p].domain)
    else $error("lc_sched: producer %0d pushed outside its domain's rotation cycle", p);
  end

  a_build_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      build_valid_o |-> build_beat_index_o == beat_now && build_slot_o == slot_next)
  else $error("lc_sched: build beat outside its contract cycle");

  a_build_every_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) build_valid_q |=> build_valid_q)
  else $error("lc_sched: a slot was not built");

  a_replay_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rply_store_valid_o || rply_load_valid_o |->
      s1_slot_q == (beat_now <= beat_t'(DecideBeat) ? slot_next : slot_after) &&
      s1_owner_q == tables_i.slot_owner[s1_slot_q] && s1_owner_ok_q)
  else $error("lc_sched: replay port used outside the owner's build cycles");

  a_fresh_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide && (decide_kind == BuildHeader || decide_kind == BuildData) |->
      !rply_window_full_i[owner] && decide_count != '0)
  else $error("lc_sched: fresh slot with a full window or no packet");

  a_rider_in_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      decide && decide_rider |-> decide_kind == BuildData && decide_count == count_t'(2))
  else $error("lc_sched: riding packet outside a data slot");

  a_resent_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rply_resent_valid_o |-> rply_pending_i[rply_resent_domain_o])
  else $error("lc_sched: resent slot without a pending replay");

  for (genvar b = 0; b < QueueLanes; b++) begin : g_bank_check
    logic [NumDomains-1:0] bank_writers;
    logic [NumDomains-1:0] bank_readers;

    for (genvar d = 0; d < NumDomains; d++) begin : g_domain
      assign bank_writers[d] = bank_we[d][b];
      assign bank_readers[d] = bank_re[d][b];
    end

    a_bank_one_writer :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_writers))
    else $error("lc_sched: two domains write queue bank %0d in one cycle", b);

    a_bank_one_reader :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_readers))
    else $error("lc_sched: two domains read queue bank %0d in one cycle", b);
  end
`endif

endmodule
