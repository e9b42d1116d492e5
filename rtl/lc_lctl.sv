// Link control and time base
//
// We count the calendar (frame cycle, slot, beat, turn and epoch) from reset
// and walk the link through reset, deskew, training and up. Die 0 leads the
// training handshake and decides the session. Die 1 holds its calendar once
// to line its frame up with the frame it receives, takes die 0's epoch and
// echoes die 0's start proposal, so both dies enter UP at the same epoch.

module lc_lctl
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg
) (
    input logic       clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions also use the reset, in their disable condition
    input logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic       die_id_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the must-match tables and the link-down timeout are used here
    input lc_tables_t tables_i,
    input lc_tables_t shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       home_enable_i,

    // PHY control
    input  logic phy_ready_i,
    output logic phy_deskew_req_o,
    input  logic phy_deskew_done_i,
    input  logic retrain_i,

    // Time base and link state
    output lc_time_t       time_o,
    output logic           run_next_o,
    output lc_link_state_e link_state_o,
    output logic           link_up_o,
    output logic           session_reset_o,
    output logic           session_timeout_o,

    // Training exchange with lc_sched and lc_link
    output lc_train_t                       train_tx_o,
    input  seq_t      [     MaxDomains-1:0] expected_seq_i,
    output logic                            align_search_o,
    input  logic                            rx_locked_i,
    input  logic      [FrameCycleWidth-1:0] rx_frame_cycle_i,
    input  logic                            rx_train_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // lc_link has checked the sync word, and the peer's die ID and expected
    // sequence numbers are informative only
    input  lc_train_t                       rx_train_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            rx_slot_done_i,
    input  logic                            rx_slot_ok_i,

    // Table switch: the armed switch from lc_cfg, the control bits to and
    // from lc_link, and the decision
    input  logic                         switch_armed_i,
    input  logic [       EpochWidth-1:0] switch_epoch_i,
    input  logic [       2*MaxSlots-1:0] switch_schedule_i,
    input  logic                         rx_ctl_valid_i,
    input  logic                         rx_ctl_ok_i,
    input  logic                         rx_ctl_bit_i,
    input  logic [   SlotIndexWidth-1:0] rx_ctl_slot_i,
    output logic [     CtlWordWidth-1:0] ctl_word_o,
    output logic                         switch_go_o,
    output logic                         switch_refuse_o,
    output logic [SwitchReasonWidth-1:0] switch_reason_o,
    output logic                         switch_rx_o,
    output logic [     CtlWordWidth-1:0] peer_word_o,
    output logic [    TableSumWidth-1:0] table_sum_o,
    output logic [    TableSumWidth-1:0] shadow_sum_o,

    // Status and SCHEDULE faults to lc_cfg
    output lc_link_status_t        status_o,
    output logic            [31:0] link_down_count_o,
    output logic                   fault_valid_o,
    output lc_fault_t              fault_o
);

  localparam int unsigned NumSlots = Cfg.slots_per_frame;
  localparam int unsigned NumBeats = Cfg.beats_per_slot;
  localparam int unsigned TurnCycles = Cfg.turn_cycles;
  localparam int unsigned FrameLength = NumSlots * NumBeats;
  localparam int unsigned FailLimit = 16;
  localparam int unsigned FailWidth = $clog2(FailLimit + 1);

  localparam logic [FrameCycleWidth-1:0] LastCycle = FrameCycleWidth'(FrameLength - 1);
  localparam logic [SlotIndexWidth-1:0] LastSlot = SlotIndexWidth'(NumSlots - 1);
  localparam logic [BeatIndexWidth-1:0] LastBeat = BeatIndexWidth'(NumBeats - 1);
  localparam logic [TurnCycleWidth-1:0] LastTurnCycle = TurnCycleWidth'(TurnCycles - 1);

  // Die 0 proposes to start this many frames ahead: two at full size, and a
  // full-size frame plus one frame in a short configuration, so that the
  // echo always has the same time to come back
  localparam int unsigned StartLead = (FrameCycles + FrameLength - 1) / FrameLength + 1;

  // Receive frame cycle in which slot 0 is reported
  localparam logic [FrameCycleWidth-1:0] ArmCycle = FrameCycleWidth'(NumBeats + 1);

  // Schedule bits that carry a slot of this configuration
  localparam logic [2*MaxSlots-1:0] ScheduleMask = {(2 * NumSlots) {1'b1}};

  if (NumBeats != 5 || NumSlots > MaxSlots || FrameLength > 128 || TurnCycles != 4)
  begin : g_cfg_check
    $fatal(1, "lc_lctl: unsupported configuration");
  end

  lc_link_state_e state_q;
  lc_link_state_e state_d;
  logic           is_leader;

  assign is_leader = !die_id_i;

  // ---------------------------------------------------------------------------
  // Time base
  // ---------------------------------------------------------------------------

  logic                       run_q;
  logic [FrameCycleWidth-1:0] frame_cycle_q;
  logic [ SlotIndexWidth-1:0] slot_q;
  logic [ BeatIndexWidth-1:0] beat_q;
  logic [ TurnIndexWidth-1:0] turn_q;
  logic [ TurnCycleWidth-1:0] turn_cycle_q;
  logic [     EpochWidth-1:0] epoch_q;

  logic [FrameCycleWidth-1:0] frame_cycle_d;
  logic [ SlotIndexWidth-1:0] slot_d;
  logic [ BeatIndexWidth-1:0] beat_d;
  logic [ TurnIndexWidth-1:0] turn_d;
  logic [ TurnCycleWidth-1:0] turn_cycle_d;
  logic [     EpochWidth-1:0] epoch_d;
  logic                       run_d;
  logic                       frame_end;

  // Receive epoch, tracked from the training payloads
  logic [     EpochWidth-1:0] rx_epoch_q;
  logic [     EpochWidth-1:0] rx_epoch_d;
  logic                       rx_epoch_valid_q;

  // Die 1 alignment
  logic                       aligned_q;
  logic                       aligned_d;
  logic                       epoch_taken_q;
  logic                       take_epoch;
  logic [FrameCycleWidth-1:0] rx_frame_cycle_next;

  assign frame_end = run_q && (frame_cycle_q == LastCycle);

  // The receive epoch belongs to the beat now on the PHY. A training slot is
  // reported in cycle 5k + 6 of the receive frame, which for the last slot is
  // already cycle 1 of the next frame.
  always_comb begin
    logic [EpochWidth-1:0] base;
    logic                  step;
    base = rx_epoch_q;
    step = rx_frame_cycle_i == LastCycle;
    if (rx_train_valid_i) begin
      base = rx_train_i.epoch;
      step = rx_train_i.slot == LastSlot;
    end
    rx_epoch_d = base + EpochWidth'(step);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_epoch_q <= '0;
      rx_epoch_valid_q <= 1'b0;
    end else begin
      rx_epoch_q <= rx_epoch_d;
      rx_epoch_valid_q <= rx_locked_i && (rx_epoch_valid_q || rx_train_valid_i);
    end
  end

  always_comb begin
    frame_cycle_d = frame_cycle_q;
    slot_d = slot_q;
    beat_d = beat_q;
    turn_d = turn_q;
    turn_cycle_d = turn_cycle_q;
    epoch_d = epoch_q;
    if (run_q) begin
      if (frame_cycle_q == LastCycle) begin
        frame_cycle_d = '0;
        slot_d = '0;
        beat_d = '0;
        turn_d = '0;
        turn_cycle_d = '0;
        epoch_d = epoch_q + 1'b1;
      end else begin
        frame_cycle_d = frame_cycle_q + 1'b1;
        beat_d = beat_q + 1'b1;
        turn_cycle_d = turn_cycle_q + 1'b1;
        if (beat_q == LastBeat) begin
          beat_d = '0;
          slot_d = slot_q + 1'b1;
        end
        if (turn_cycle_q == LastTurnCycle) begin
          turn_cycle_d = '0;
          turn_d = turn_q + 1'b1;
        end
      end
    end
    if (take_epoch) epoch_d = rx_epoch_d;
  end

  // Die 1 holds run low from the lock until its frame cycle meets the
  // receive frame cycle. We decide one cycle ahead, from the next values of
  // both counters, so that run leaves a flop.
  assign rx_frame_cycle_next = (rx_frame_cycle_i == LastCycle) ? '0 : rx_frame_cycle_i + 1'b1;

  always_comb begin
    run_d = 1'b1;
    aligned_d = 1'b0;
    if (!is_leader && rx_locked_i) begin
      if (aligned_q) aligned_d = 1'b1;
      else begin
        aligned_d = frame_cycle_d == rx_frame_cycle_next;
        run_d = aligned_d;
      end
    end
  end

  // Die 1 takes the receive epoch once per alignment, in training
  assign take_epoch = !is_leader && aligned_q && rx_epoch_valid_q && !epoch_taken_q &&
      (state_q == LC_LINK_TRAIN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b1;
      frame_cycle_q <= '0;
      slot_q <= '0;
      beat_q <= '0;
      turn_q <= '0;
      turn_cycle_q <= '0;
      epoch_q <= '0;
      aligned_q <= 1'b0;
      epoch_taken_q <= 1'b0;
    end else begin
      run_q <= run_d;
      frame_cycle_q <= frame_cycle_d;
      slot_q <= slot_d;
      beat_q <= beat_d;
      turn_q <= turn_d;
      turn_cycle_q <= turn_cycle_d;
      epoch_q <= epoch_d;
      aligned_q <= aligned_d;
      epoch_taken_q <= aligned_d && (epoch_taken_q || take_epoch);
    end
  end

  assign run_next_o = run_d;

  always_comb begin
    time_o = '0;
    time_o.run = run_q;
    time_o.frame_cycle = frame_cycle_q;
    time_o.slot = slot_q;
    time_o.beat = beat_q;
    time_o.turn = turn_q;
    time_o.turn_cycle = turn_cycle_q;
    time_o.epoch = epoch_q;
  end

  // ---------------------------------------------------------------------------
  // Sessions
  // ---------------------------------------------------------------------------

  logic                    fresh_q;
  logic                    timeout_expired_q;
  logic [SessionWidth-1:0] session_q;
  logic                    down_timer_active_q;
  logic [            23:0] down_timer_q;
  logic                    session_timeout_q;
  logic                    session_reset_q;
  logic                    peer_fresh_status_q;
  logic                    enter_up;
  logic                    leave_up;
  logic                    timer_expire;

  // ---------------------------------------------------------------------------
  // Training handshake
  // ---------------------------------------------------------------------------

  // Latest training payload of the peer, cleared outside training. The
  // session number is taken only from payloads without ready, because a
  // following die 1 sends the number of the proposal it echoes, and a
  // proposal that was dropped must not count as a session.
  logic                    peer_valid_q;
  logic                    peer_locked_q;
  logic                    peer_fresh_q;
  logic [SessionWidth-1:0] peer_session_q;
  logic                    mismatch_q;

  // Start proposal (die 0) or its echo (die 1)
  logic                    hs_ready_q;
  logic                    hs_echo_q;
  logic [  EpochWidth-1:0] hs_start_q;
  logic [  EpochWidth-1:0] hs_launch_q;
  logic                    hs_new_q;
  logic [SessionWidth-1:0] hs_session_q;

  logic                    own_locked;
  logic                    schedule_match;
  logic                    propose;
  logic                    decide_new;
  logic [SessionWidth-1:0] decide_session;
  logic                    echo_seen;
  logic                    follow;
  logic                    launch_time;
  logic                    launch_ok;
  logic                    in_train;

  assign in_train = state_q == LC_LINK_TRAIN;

  // Die 1 reports itself locked only once its frame and epoch are die 0's
  assign own_locked = is_leader ? rx_locked_i : (rx_locked_i && aligned_q && epoch_taken_q);

  assign schedule_match = ((rx_train_i.schedule ^ tables_i.slot_owner) & ScheduleMask) == '0;

  // Die 0 session decision. Only a die reset ends a session, and a link-down
  // timeout resumes it like any other outage.
  assign decide_new = fresh_q || peer_fresh_q;
  always_comb begin
    decide_session = session_q;
    if (decide_new) begin
      decide_session = ((peer_session_q > session_q) ? peer_session_q : session_q) + 1'b1;
    end
  end

  assign propose = is_leader && in_train && !hs_ready_q && own_locked && peer_valid_q &&
      peer_locked_q && !mismatch_q;

  assign echo_seen = is_leader && rx_train_valid_i && hs_ready_q && rx_train_i.ready &&
      (rx_train_i.start_epoch == hs_start_q) && (rx_train_i.new_session == hs_new_q) &&
      (rx_train_i.session == hs_session_q);

  // A fresh die refuses a resumed session, because it has no session to resume
  assign follow = !is_leader && rx_train_valid_i && own_locked && schedule_match &&
      rx_train_i.ready && (rx_train_i.new_session || !fresh_q);

  assign launch_time = in_train && hs_ready_q && frame_end && (epoch_q == hs_launch_q);
  assign launch_ok = launch_time && own_locked && (hs_echo_q || !is_leader) &&
      (hs_new_q || !fresh_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_valid_q <= 1'b0;
      peer_locked_q <= 1'b0;
      peer_fresh_q <= 1'b0;
      peer_session_q <= '0;
      mismatch_q <= 1'b0;
    end else if (!in_train) begin
      peer_valid_q <= 1'b0;
      peer_locked_q <= 1'b0;
      mismatch_q <= 1'b0;
    end else if (rx_train_valid_i) begin
      peer_valid_q <= 1'b1;
      peer_locked_q <= rx_train_i.locked;
      peer_fresh_q <= rx_train_i.fresh;
      if (!rx_train_i.ready) peer_session_q <= rx_train_i.session;
      mismatch_q <= !schedule_match;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hs_ready_q <= 1'b0;
      hs_echo_q <= 1'b0;
      hs_start_q <= '0;
      hs_launch_q <= '0;
      hs_new_q <= 1'b0;
      hs_session_q <= '0;
    end else if (!in_train || launch_time || !own_locked || mismatch_q) begin
      // Launched, failed or lost: die 0 proposes afresh, die 1 follows again
      hs_ready_q <= 1'b0;
      hs_echo_q  <= 1'b0;
    end else if (propose) begin
      hs_ready_q <= 1'b1;
      hs_echo_q <= 1'b0;
      hs_start_q <= epoch_q + EpochWidth'(StartLead);
      hs_launch_q <= epoch_q + EpochWidth'(StartLead - 1);
      hs_new_q <= decide_new;
      hs_session_q <= decide_session;
    end else if (echo_seen) begin
      hs_echo_q <= 1'b1;
    end else if (!is_leader && rx_train_valid_i) begin
      hs_ready_q <= follow;
      if (follow) begin
        hs_start_q <= rx_train_i.start_epoch;
        hs_launch_q <= rx_train_i.start_epoch - 1'b1;
        hs_new_q <= rx_train_i.new_session;
        hs_session_q <= rx_train_i.session;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------

  logic [ FailWidth-1:0] fail_count_q;
  logic                  fail_limit;
  logic                  rx_armed_q;
  logic [EpochWidth-1:0] rx_epoch_lead;
  logic [          31:0] link_down_count_q;
  logic                  rx_normal_good;

  assign rx_normal_good = (state_q == LC_LINK_UP) && rx_slot_done_i && rx_slot_ok_i && !rx_train_valid_i;
  assign fail_limit = rx_slot_done_i && !rx_slot_ok_i && (fail_count_q == FailWidth'(FailLimit - 1));

  // A slot index that fails in two frames in a row is taken as a link loss,
  // because that is what a schedule differing in a few slots looks like
  logic [MaxSlots-1:0] slot_failed_q;
  logic                slot_repeat;

  assign slot_repeat = rx_ctl_valid_i && !rx_slot_ok_i && slot_failed_q[rx_ctl_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_failed_q <= '0;
    else if (state_q != LC_LINK_UP) slot_failed_q <= '0;
    else if (rx_ctl_valid_i) slot_failed_q[rx_ctl_slot_i] <= !rx_slot_ok_i;
  end

  // In UP a received training slot takes the link down only after the first
  // good normal slot, or from the frame after the start epoch on. Die 0
  // still receives die 1's last training slots for two PHY delays after it
  // enters UP, and lc_sched builds the first slot of the start frame while
  // still in training.
  assign rx_epoch_lead = rx_epoch_q - hs_start_q;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LC_LINK_RESET: if (phy_ready_i) state_d = LC_LINK_DESKEW;
      LC_LINK_DESKEW: begin
        if (!phy_ready_i) state_d = LC_LINK_RESET;
        else if (phy_deskew_done_i) state_d = LC_LINK_TRAIN;
      end
      LC_LINK_TRAIN: begin
        if (!phy_ready_i) state_d = LC_LINK_RESET;
        else if (launch_ok) state_d = LC_LINK_UP;
      end
      LC_LINK_UP: begin
        if (!phy_ready_i || fail_limit || slot_repeat || retrain_i ||
            (rx_train_valid_i && rx_armed_q)) begin
          state_d = LC_LINK_DOWN;
        end
      end
      LC_LINK_DOWN: state_d = phy_ready_i ? LC_LINK_DESKEW : LC_LINK_RESET;
      default: state_d = LC_LINK_RESET;
    endcase
  end

  assign enter_up = (state_q == LC_LINK_TRAIN) && (state_d == LC_LINK_UP);
  assign leave_up = (state_q == LC_LINK_UP) && (state_d != LC_LINK_UP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LC_LINK_RESET;
      fail_count_q <= '0;
      rx_armed_q <= 1'b0;
      link_down_count_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q != LC_LINK_UP) fail_count_q <= '0;
      else if (rx_slot_done_i) fail_count_q <= rx_slot_ok_i ? '0 : fail_count_q + 1'b1;
      if (state_q != LC_LINK_UP) rx_armed_q <= 1'b0;
      else if (rx_normal_good) rx_armed_q <= 1'b1;
      else if (rx_frame_cycle_i == ArmCycle && !rx_epoch_lead[EpochWidth-1] && (rx_epoch_lead != '0)) begin
        rx_armed_q <= 1'b1;
      end
      if (leave_up && (link_down_count_q != '1)) link_down_count_q <= link_down_count_q + 1'b1;
    end
  end

  // Sessions and the link-down timer
  assign timer_expire = down_timer_active_q && (down_timer_q >= tables_i.linkdown_timeout);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b1;
      timeout_expired_q <= 1'b0;
      session_q <= '0;
      down_timer_active_q <= 1'b0;
      down_timer_q <= '0;
      session_timeout_q <= 1'b0;
      session_reset_q <= 1'b0;
      peer_fresh_status_q <= 1'b0;
    end else begin
      session_timeout_q <= 1'b0;
      session_reset_q   <= 1'b0;
      if (leave_up) begin
        down_timer_active_q <= 1'b1;
        down_timer_q <= 24'd1;
      end else if (enter_up) begin
        down_timer_active_q <= 1'b0;
      end else if (timer_expire) begin
        down_timer_active_q <= 1'b0;
        session_timeout_q   <= 1'b1;
        timeout_expired_q   <= 1'b1;
      end else if (down_timer_active_q) begin
        down_timer_q <= down_timer_q + 1'b1;
      end
      if (enter_up) begin
        session_q <= hs_session_q;
        peer_fresh_status_q <= peer_fresh_q;
        timeout_expired_q <= 1'b0;
        if (hs_new_q) begin
          session_reset_q <= 1'b1;
        end
      end

      // A good normal slot in UP shows that the peer entered this session too.
      // We keep the bit until then, so that a new session entered by one die
      // alone is followed by another new session on both.
      if (rx_normal_good) fresh_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Table switch
  // ---------------------------------------------------------------------------

  logic [TableSumWidth-1:0] active_sum;
  logic [TableSumWidth-1:0] shadow_sum;
  logic                     one_die;
  logic                     tables_differ;

  lc_lctl_sum #(
      .Cfg(Cfg)
  ) u_sum (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (tables_i),
      .shadow_i    (shadow_i),
      .active_sum_o(active_sum),
      .shadow_sum_o(shadow_sum),
      .same_o      (one_die)
  );

  // Registered for TABLE_SUM and SHADOW_SUM, which the APB read mux takes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_sum_o  <= '0;
      shadow_sum_o <= '0;
    end else begin
      table_sum_o  <= active_sum;
      shadow_sum_o <= shadow_sum;
    end
  end

  lc_lctl_switch #(
      .Cfg(Cfg)
  ) u_switch (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_o),
      .link_up_i       (link_up_o),
      .enabled_i       (home_enable_i),
      .armed_i         (switch_armed_i),
      .switch_epoch_i  (switch_epoch_i),
      .schedule_i      (switch_schedule_i),
      .active_sum_i    (active_sum),
      .shadow_sum_i    (shadow_sum),
      .one_die_i       (one_die),
      .rx_ctl_valid_i  (rx_ctl_valid_i),
      .rx_ctl_ok_i     (rx_ctl_ok_i),
      .rx_ctl_bit_i    (rx_ctl_bit_i),
      .rx_ctl_slot_i   (rx_ctl_slot_i),
      .rx_frame_cycle_i(rx_frame_cycle_i),
      .rx_epoch_i      (rx_epoch_q),
      .ctl_word_o      (ctl_word_o),
      .go_o            (switch_go_o),
      .refuse_o        (switch_refuse_o),
      .reason_o        (switch_reason_o),
      .rx_switch_o     (switch_rx_o),
      .peer_word_o     (peer_word_o),
      .tables_differ_o (tables_differ)
  );

  // SCHEDULE faults: a mismatch at training, once per rise, or a refused switch
  logic mismatch_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) mismatch_seen_q <= 1'b0;
    else mismatch_seen_q <= mismatch_q;
  end

  // Tables that differ from the peer's, once per rise. A refusal in the same
  // cycle goes first and the rise waits one cycle.
  logic differ_seen_q;
  logic differ_waiting_q;
  logic differ_rise;
  logic differ_report;

  assign differ_rise   = tables_differ && !differ_seen_q;
  assign differ_report = (differ_rise || differ_waiting_q) && !switch_refuse_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      differ_seen_q <= 1'b0;
      differ_waiting_q <= 1'b0;
    end else begin
      differ_seen_q <= tables_differ;
      differ_waiting_q <= (differ_rise || differ_waiting_q) && switch_refuse_o;
    end
  end

  always_comb begin
    fault_valid_o = switch_refuse_o || differ_report || (mismatch_q && !mismatch_seen_q);
    fault_o = '0;
    fault_o.kind = LC_FAULT_SCHEDULE;
    fault_o.line[CtlEpochWidth+:SwitchReasonWidth] = SwitchTraining;
    if (switch_refuse_o) begin
      fault_o.line[CtlEpochWidth-1:0] = switch_epoch_i[CtlEpochWidth-1:0];
      fault_o.line[CtlEpochWidth+:SwitchReasonWidth] = switch_reason_o;
    end else if (differ_report) begin
      fault_o.line[CtlEpochWidth+:SwitchReasonWidth] = SwitchTablesDiffer;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign link_state_o = state_q;
  assign link_up_o = state_q == LC_LINK_UP;
  assign session_reset_o = session_reset_q;
  assign session_timeout_o = session_timeout_q;
  assign phy_deskew_req_o = state_q == LC_LINK_DESKEW;
  assign align_search_o = in_train;
  assign link_down_count_o = link_down_count_q;

  // Slot index and epoch are filled in by lc_sched
  always_comb begin
    train_tx_o = '0;
    train_tx_o.sync = TrainSync;
    train_tx_o.die_id = die_id_i;
    train_tx_o.fresh = fresh_q;
    train_tx_o.timeout_expired = timeout_expired_q;
    train_tx_o.session = hs_ready_q ? hs_session_q : session_q;
    train_tx_o.new_session = hs_ready_q && hs_new_q;
    train_tx_o.locked = own_locked;
    train_tx_o.ready = hs_ready_q;
    train_tx_o.start_epoch = hs_ready_q ? hs_start_q : '0;
    train_tx_o.expected_seq = expected_seq_i;
    train_tx_o.schedule = tables_i.slot_owner & ScheduleMask;
  end

  always_comb begin
    status_o = '0;
    status_o.state = state_q;
    status_o.rx_locked = rx_locked_i;
    status_o.schedule_mismatch = mismatch_q;
    status_o.peer_fresh = peer_fresh_status_q;
    status_o.table_mismatch = tables_differ;
    status_o.table_mismatch_rise = differ_report;
    status_o.session = session_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  int unsigned hold_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_count_q <= 0;
    else if (run_q) hold_count_q <= 0;
    else hold_count_q <= hold_count_q + 1;
  end

  a_hold_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_count_q < FrameLength)
  else $error("lc_lctl: calendar held for a whole frame");

  a_leader_runs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) is_leader |-> run_q)
  else $error("lc_lctl: die 0 held its calendar");

  a_hold_in_train :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !run_q |-> in_train)
  else $error("lc_lctl: calendar held outside training");

  a_frame_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_q |=> frame_cycle_q == (($past(
      frame_cycle_q
  ) == LastCycle) ? '0 : $past(
      frame_cycle_q
  ) + 1'b1))
  else $error("lc_lctl: frame cycle jumped");

  a_frame_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !run_q |=> $stable(frame_cycle_q))
  else $error("lc_lctl: frame cycle moved in a hold");

  a_slot_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(frame_cycle_q) == 32'(slot_q) * NumBeats + 32'(beat_q))
  else $error("lc_lctl: slot and beat disagree with the frame cycle");

  a_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(frame_cycle_q) == 32'(turn_q) * TurnCycles + 32'(turn_cycle_q))
  else $error("lc_lctl: turn disagrees with the frame cycle");

  a_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aligned_q && rx_locked_i |-> frame_cycle_q == rx_frame_cycle_i)
  else $error("lc_lctl: die 1 frame left the receive frame");

  a_transition :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_d != state_q) |->
      (state_q == LC_LINK_RESET && state_d == LC_LINK_DESKEW) ||
      (state_q == LC_LINK_DESKEW && state_d inside {LC_LINK_RESET, LC_LINK_TRAIN}) ||
      (state_q == LC_LINK_TRAIN && state_d inside {LC_LINK_RESET, LC_LINK_UP}) ||
      (state_q == LC_LINK_UP && state_d == LC_LINK_DOWN) ||
      (state_q == LC_LINK_DOWN && state_d inside {LC_LINK_RESET, LC_LINK_DESKEW}))
  else $error("lc_lctl: illegal link state transition");

  a_down_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == LC_LINK_DOWN |=> state_q != LC_LINK_DOWN)
  else $error("lc_lctl: stuck in DOWN");

  a_session_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      session_reset_o |-> (state_q == LC_LINK_UP) && ($past(
      state_q
  ) == LC_LINK_TRAIN))
  else $error("lc_lctl: session reset outside UP entry");

  a_session_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni) session_reset_o |-> $past(
      fresh_q || peer_fresh_q
  ))
  else $error("lc_lctl: new session without a fresh die");

  a_up_at_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == LC_LINK_UP) && ($past(
      state_q
  ) != LC_LINK_UP) |-> frame_cycle_q == '0)
  else $error("lc_lctl: UP entered off a frame start");

  a_slot_repeat_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_repeat && (state_q == LC_LINK_UP) |=> state_q == LC_LINK_DOWN)
  else $error("lc_lctl: slot failed twice in a row and the link stayed up");

  a_differ_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) differ_report |=> !differ_report)
  else $error("lc_lctl: table mismatch reported twice for one rise");

  a_timeout_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) session_timeout_o |=> !session_timeout_o)
  else $error("lc_lctl: session timeout pulse longer than a cycle");

  a_resume_session :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enter_up && !hs_new_q |-> hs_session_q == session_q)
  else $error("lc_lctl: resumed session %0d entered from session %0d", hs_session_q, session_q);
`endif

endmodule
