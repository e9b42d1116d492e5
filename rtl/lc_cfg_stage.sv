// Staged hand-over from the active to the shadow tables at a switch
//
// Every unit looks a few cycles ahead into the calendars: lc_sched decides a
// slot two slots before it is sent, and the home and response turns are
// prepared in the turn before. So each entry changes over just before its
// first use for the switch frame, starting in frame cycle 71 of the frame
// before. Tracker groups change before the pick of the first allocation of
// the frame, and every other table at frame cycle 0. At the end of the switch
// frame the shadow becomes the active copy.

module lc_cfg_stage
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
    // Only run and the calendar position are used
    input lc_time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Switch taken at the next frame cycle 71 (go), or a local switch written
    input logic go_i,
    input logic local_i,

    input  lc_tables_t active_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The immediate fields of the shadow are never staged
    input  lc_tables_t shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output lc_tables_t tables_o,
    output logic       staging_o,
    output logic       frame_new_o,
    output logic       commit_o
);

  localparam int unsigned NumSlots = Cfg.slots_per_frame;
  localparam int unsigned NumBeats = Cfg.beats_per_slot;
  localparam int unsigned NumTurns = Cfg.home_turns;
  localparam int unsigned FrameLength = NumSlots * NumBeats;

  localparam logic [FrameCycleWidth-1:0] LastCycle = FrameCycleWidth'(FrameLength - 1);
  localparam logic [FrameCycleWidth-1:0] GroupCycle = FrameCycleWidth'(FrameLength - 4);
  localparam logic [TurnCycleWidth-1:0] LastTurnCycle = TurnCycleWidth'(Cfg.turn_cycles - 1);

  if (NumBeats != 5 || Cfg.turn_cycles != 4 || NumSlots < 3 || NumTurns < 3) begin : g_cfg_check
    $fatal(1, "lc_cfg_stage: unsupported configuration");
  end

  logic staging_q;
  logic local_q;
  logic local_pending;
  logic [MaxSlots-1:0] slot_new_q;
  logic [MaxTurns-1:0] turn_new_q;
  logic group_new_q;
  logic frame_new_q;
  logic frame_end;
  logic [SlotIndexWidth-1:0] slot_ahead;
  logic [TurnIndexWidth-1:0] turn_ahead;

  assign frame_end = time_i.run && (time_i.frame_cycle == LastCycle);

  // A local switch written in the last cycle of a frame is taken at its end
  assign local_pending = local_q || local_i;

  // The slot decided in the next cycle, and the turn after the next one
  always_comb begin
    slot_ahead = time_i.slot + SlotIndexWidth'(2);
    if (32'(time_i.slot) + 2 >= NumSlots)
      slot_ahead = SlotIndexWidth'(32'(time_i.slot) + 2 - NumSlots);
    turn_ahead = time_i.turn + TurnIndexWidth'(2);
    if (32'(time_i.turn) + 2 >= NumTurns)
      turn_ahead = TurnIndexWidth'(32'(time_i.turn) + 2 - NumTurns);
  end

  // Entries that turn new in this cycle
  logic [MaxSlots-1:0] slot_set;
  logic [MaxTurns-1:0] turn_set;
  logic group_set;
  logic frame_set;

  always_comb begin
    // Slot entries, in the cycle before their decision (beat 2)
    slot_set = '0;
    if ((go_i || staging_q) && time_i.run && (time_i.beat == BeatIndexWidth'(1))) begin
      slot_set[slot_ahead] = 1'b1;
    end

    // Turn entries, at the start of the turn before them
    turn_set = '0;
    if (staging_q && time_i.run && (time_i.turn_cycle == LastTurnCycle)) begin
      turn_set[turn_ahead] = 1'b1;
    end

    group_set = staging_q && time_i.run && (time_i.frame_cycle == GroupCycle);
    frame_set = staging_q && frame_end;
  end

  // Everything clears at the commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= 1'b0;
      local_q <= 1'b0;
      slot_new_q <= '0;
      turn_new_q <= '0;
      group_new_q <= 1'b0;
      frame_new_q <= 1'b0;
    end else begin
      staging_q <= (staging_q || go_i) && !commit_o;
      local_q <= local_pending && !commit_o;
      slot_new_q <= commit_o ? '0 : slot_new_q | slot_set;
      turn_new_q <= commit_o ? '0 : turn_new_q | turn_set;
      group_new_q <= (group_new_q || group_set) && !commit_o;
      frame_new_q <= (frame_new_q || frame_set) && !commit_o;
    end
  end

  // The staged entries are all new by the end of the switch frame
  assign commit_o = (staging_q && frame_new_q && frame_end) || (local_pending && frame_end);
  assign staging_o = staging_q || local_pending;
  assign frame_new_o = frame_new_q;

  always_comb begin
    tables_o = active_i;
    for (int s = 0; s < MaxSlots; s++) begin
      if (slot_new_q[s]) tables_o.slot_owner[s] = shadow_i.slot_owner[s];
    end
    for (int t = 0; t < MaxTurns; t++) begin
      if (turn_new_q[t]) begin
        tables_o.home_owner[t] = shadow_i.home_owner[t];
        tables_o.rsp_owner[t]  = shadow_i.rsp_owner[t];
      end
    end
    if (group_new_q) begin
      tables_o.group_owner = shadow_i.group_owner;
      tables_o.group_drain = shadow_i.group_drain;
    end
    if (frame_new_q) begin
      tables_o.region = shadow_i.region;
      tables_o.partition = shadow_i.partition;
      tables_o.window_base = shadow_i.window_base;
      tables_o.mem_base = shadow_i.mem_base;
      tables_o.sf_way_owner = shadow_i.sf_way_owner;
      tables_o.sf_way_drain = shadow_i.sf_way_drain;
    end
  end

`ifndef SYNTHESIS
  // A switch runs from its decision to the end of its frame, and the entries
  // change over in order
  a_go_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_i |-> !staging_q && !local_pending)
  else $error("lc_cfg_stage: switch taken while one is in progress");

  a_slots_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      staging_q
  ) |-> slot_new_q == MaxSlots'(1) && turn_new_q == '0 && !group_new_q)
  else $error("lc_cfg_stage: switch started off slot 0");

  a_all_new_at_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_o && staging_q |-> (&slot_new_q[NumSlots-1:0]) && (&turn_new_q[NumTurns-1:0]) &&
      group_new_q)
  else $error("lc_cfg_stage: switch committed with entries still old");

  a_tables_still :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !staging_o |-> tables_o == active_i)
  else $error("lc_cfg_stage: tables staged outside a switch");
`endif

endmodule
