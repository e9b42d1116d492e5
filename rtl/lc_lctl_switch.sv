// Table switch agreement with the peer
//
// Each die sends a 128-bit control word over eight frames, one inverted bit in
// bit 85 of beat 0 of every slot, and assembles the peer's word from the
// slots it receives. At the end of every intact period we compare the two
// active table checksums. In frame cycle 71 of the frame before an armed
// switch epoch we compare the word we sent in the last period that ended
// before that frame with the peer's word of the same period, and take or
// refuse the switch, or take it alone when it changes no must-match table.
// The receive schedule follows when the peer's frame of the switch epoch
// starts to arrive.

module lc_lctl_switch
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions also use the reset, in their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only run, the frame cycle and the epoch are used
    input lc_time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic link_up_i,
    input logic enabled_i,

    // Armed switch from lc_cfg
    input logic                  armed_i,
    input logic [EpochWidth-1:0] switch_epoch_i,
    input logic [2*MaxSlots-1:0] schedule_i,

    // Table checksums, and whether the shadow must-match tables equal the
    // active ones
    input logic [TableSumWidth-1:0] active_sum_i,
    input logic [TableSumWidth-1:0] shadow_sum_i,
    input logic                     one_die_i,

    // Control bits of the received slots, from lc_link
    input logic                      rx_ctl_valid_i,
    input logic                      rx_ctl_ok_i,
    input logic                      rx_ctl_bit_i,
    input logic [SlotIndexWidth-1:0] rx_ctl_slot_i,

    // Receive frame position and epoch
    input logic [FrameCycleWidth-1:0] rx_frame_cycle_i,
    input logic [     EpochWidth-1:0] rx_epoch_i,

    // Word we send, to lc_link
    output logic [CtlWordWidth-1:0] ctl_word_o,

    // Decision
    output logic                         go_o,
    output logic                         refuse_o,
    output logic [SwitchReasonWidth-1:0] reason_o,
    output logic                         rx_switch_o,
    output logic [     CtlWordWidth-1:0] peer_word_o,
    output logic                         tables_differ_o
);

  localparam int unsigned NumSlots = Cfg.slots_per_frame;
  localparam int unsigned NumBeats = Cfg.beats_per_slot;
  localparam int unsigned FrameLength = NumSlots * NumBeats;
  localparam int unsigned PeriodFrames = CtlPeriodFrames;
  localparam int unsigned PeriodSlots = PeriodFrames * NumSlots;
  localparam int unsigned CountWidth = $clog2(PeriodSlots + 1);
  localparam int unsigned AgeWidth = 4;

  localparam logic [FrameCycleWidth-1:0] LastCycle = FrameCycleWidth'(FrameLength - 1);
  localparam logic [SlotIndexWidth-1:0] LastSlot = SlotIndexWidth'(NumSlots - 1);

  // The word is sampled before beat 0 of the period's first slot is built,
  // which happens in the last slot of the frame before
  localparam logic [FrameCycleWidth-1:0] SampleCycle = FrameCycleWidth'(FrameLength - NumBeats - 1);

  // The decision is registered, so it shows in the cycle before slot 0 of the
  // switch frame is decided (slot 14, beat 2)
  localparam logic [FrameCycleWidth-1:0] DecideCycle = FrameCycleWidth'(FrameLength - 10);

  // Bits that travel in a configuration with fewer slots
  function automatic logic [CtlWordWidth-1:0] sent_bits();
    logic [CtlWordWidth-1:0] mask;
    mask = '0;
    for (int f = 0; f < PeriodFrames; f++) begin
      for (int s = 0; s < NumSlots; s++) mask[f*MaxSlots+s] = 1'b1;
    end
    return mask;
  endfunction

  localparam logic [CtlWordWidth-1:0] SentMask = sent_bits();

  if (NumSlots > MaxSlots || FrameLength < 16 || PeriodFrames != 8) begin : g_cfg_check
    $fatal(1, "lc_lctl_switch: unsupported configuration");
  end

  // Own word, one per period. The checksums come straight from the parity
  // trees of lc_lctl_sum, so the sample takes them in the same cycle as
  // enabled and the switch fields. A register in front of the sample could
  // pair enabled with tables from before the last write.
  lc_ctl_word_t word_now;
  logic [CtlWordWidth-1:0] own_current_q;
  logic [CtlWordWidth-1:0] own_last_q;
  logic sample;

  always_comb begin
    word_now = '0;
    word_now.active_sum = active_sum_i;
    word_now.enabled = enabled_i;
    if (armed_i) begin
      word_now.armed = 1'b1;
      word_now.epoch = switch_epoch_i[CtlEpochWidth-1:0];
      word_now.schedule = schedule_i;
      word_now.shadow_sum = shadow_sum_i;
    end
  end

  assign sample = time_i.run && (time_i.frame_cycle == SampleCycle) && (time_i.epoch[2:0] == 3'd7);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_current_q <= '0;
      own_last_q <= '0;
    end else if (sample) begin
      own_current_q <= word_now & SentMask;
      own_last_q <= own_current_q;
    end
  end

  assign ctl_word_o = own_current_q;

  // Peer word assembly. A slot reported in the first cycles of the next
  // receive frame belongs to the frame before, so the last slot takes its
  // epoch back by one. The frame within the period is split into its low
  // bits and the half of the period.
  logic slot_half;
  logic [1:0] slot_frame;
  logic [6:0] bit_index;
  logic [CtlWordWidth-1:0] collect_q;
  logic [CountWidth-1:0] count_q;
  logic good_q;
  logic period_end;
  logic [CtlWordWidth-1:0] collected;
  logic intact;

  assign slot_frame = (rx_ctl_slot_i == LastSlot) ? rx_epoch_i[1:0] - 2'd1 : rx_epoch_i[1:0];
  assign slot_half = ((rx_ctl_slot_i == LastSlot) && (rx_epoch_i[1:0] == 2'd0)) ?
      !rx_epoch_i[2] : rx_epoch_i[2];
  assign bit_index = {slot_half, slot_frame, rx_ctl_slot_i};
  assign period_end = rx_ctl_valid_i && slot_half && (slot_frame == 2'd3) &&
      (rx_ctl_slot_i == LastSlot);

  always_comb begin
    collected = collect_q;
    collected[bit_index] = rx_ctl_bit_i;
  end

  assign intact = good_q && rx_ctl_ok_i && (count_q == CountWidth'(PeriodSlots - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect_q <= '0;
      count_q <= '0;
      good_q <= 1'b0;
    end else if (!link_up_i) begin
      count_q <= '0;
      good_q  <= 1'b0;
    end else if (rx_ctl_valid_i) begin
      collect_q <= collected;
      if (bit_index == '0) begin
        count_q <= CountWidth'(1);
        good_q  <= rx_ctl_ok_i;
      end else begin
        count_q <= count_q + 1'b1;
        good_q  <= good_q && rx_ctl_ok_i;
      end
    end
  end

  // Verdict of the last complete period, compared with our own word of the
  // same period. The peer's last slot arrives in the first frame of the next
  // period, before our own word moves on again. The switch fields leave out
  // the active checksum, so that a switch can mend tables that differ.
  lc_ctl_word_t peer_word;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reserved bits are zero in both words
  lc_ctl_word_t own_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CtlWordWidth-1:0] peer_word_q;
  logic verdict_ok_q;
  logic [SwitchReasonWidth-1:0] verdict_reason_q;
  logic [AgeWidth-1:0] verdict_age_q;
  logic tables_differ_q;
  logic frame_end;
  logic same_arm;
  logic same_schedule;
  logic same_shadow;
  logic sums_differ;

  assign peer_word = collected & SentMask;
  assign own_last = own_last_q;
  assign frame_end = time_i.run && (time_i.frame_cycle == LastCycle);

  assign same_arm = (peer_word.armed == own_last.armed) && (peer_word.epoch == own_last.epoch);
  assign same_schedule = peer_word.schedule == own_last.schedule;
  assign same_shadow = peer_word.shadow_sum == own_last.shadow_sum;
  assign sums_differ = peer_word.enabled && own_last.enabled &&
      (peer_word.active_sum != own_last.active_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_word_q <= '0;
      verdict_ok_q <= 1'b0;
      verdict_reason_q <= SwitchNoWord;
      verdict_age_q <= '1;
      tables_differ_q <= 1'b0;
    end else begin
      if (frame_end && (verdict_age_q != '1)) verdict_age_q <= verdict_age_q + 1'b1;
      if (period_end && link_up_i) begin
        verdict_age_q <= '0;
        verdict_ok_q  <= intact && same_arm && same_schedule && same_shadow;
        if (!intact) verdict_reason_q <= SwitchNoWord;
        else if (!same_arm) verdict_reason_q <= SwitchPeerNotArmed;
        else if (!same_schedule) verdict_reason_q <= SwitchScheduleDiffers;
        else verdict_reason_q <= SwitchShadowDiffers;
        if (intact) begin
          peer_word_q <= peer_word;
          tables_differ_q <= sums_differ;
        end
      end
    end
  end

  assign peer_word_o = peer_word_q;
  assign tables_differ_o = tables_differ_q;

  // Decision in frame cycle 71 of the frame before the switch epoch
  logic decide;
  logic fresh;
  logic own_ready;
  logic go;
  logic [EpochWidth-1:0] epoch_next;

  assign epoch_next = time_i.epoch + 1'b1;
  assign decide = armed_i && time_i.run && (time_i.frame_cycle == DecideCycle) &&
      (switch_epoch_i == epoch_next);
  assign fresh = verdict_age_q < AgeWidth'(PeriodFrames);
  assign own_ready = own_last.armed && (own_last.epoch == switch_epoch_i[CtlEpochWidth-1:0]);
  assign go = decide && own_ready && (one_die_i || (link_up_i && fresh && verdict_ok_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_o <= 1'b0;
      refuse_o <= 1'b0;
      reason_o <= '0;
    end else begin
      go_o <= go;
      refuse_o <= decide && !go;
      if (decide) begin
        reason_o <= (!link_up_i || !fresh) ? SwitchNoWord :
            (verdict_ok_q ? SwitchPeerNotArmed : verdict_reason_q);
      end
    end
  end

  // Receive schedule, when the peer's frame of the switch epoch starts. The
  // pulse leaves a flop in the last cycle of the frame before, and lc_cfg
  // registers the new owners for slot 0.
  localparam logic [FrameCycleWidth-1:0] RxDueCycle = FrameCycleWidth'(FrameLength - 2);

  logic rx_pending_q;
  logic [EpochWidth-1:0] rx_last_epoch_q;
  logic rx_due;

  assign rx_due = rx_pending_q && (rx_frame_cycle_i == RxDueCycle) &&
      (rx_epoch_i == rx_last_epoch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_pending_q <= 1'b0;
      rx_last_epoch_q <= '0;
      rx_switch_o <= 1'b0;
    end else begin
      rx_switch_o <= 1'b0;
      if (go) begin
        rx_pending_q <= 1'b1;
        rx_last_epoch_q <= time_i.epoch;
      end else if (!link_up_i) begin
        rx_pending_q <= 1'b0;
      end else if (rx_due) begin
        rx_pending_q <= 1'b0;
      end
      rx_switch_o <= rx_due && link_up_i;
    end
  end

`ifndef SYNTHESIS
  a_decide_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_o |-> !refuse_o)
  else $error("lc_lctl_switch: switch taken and refused together");

  a_go_at_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      go_o |-> time_i.frame_cycle == DecideCycle + 1'b1)
  else $error("lc_lctl_switch: switch taken off its decision cycle");

  a_word_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sample |=> $stable(own_current_q))
  else $error("lc_lctl_switch: control word changed inside a period");

  a_differ_at_period :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(period_end && link_up_i) |=> $stable(
      tables_differ_q
  ))
  else $error("lc_lctl_switch: table check changed off a period end");

  a_idle_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !own_last.armed |-> own_last.epoch == '0 && own_last.schedule == '0 && own_last.shadow_sum == '0)
  else $error("lc_lctl_switch: switch fields sent without an arm");

  a_rx_after_go :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_switch_o |-> $past(rx_pending_q))
  else $error("lc_lctl_switch: receive schedule switched without a switch");
`endif

endmodule
