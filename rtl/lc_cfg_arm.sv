// Switch arm, switch status and region recall control
//
// An arm written through APB is checked in the cycle of its allowing answer
// against a list of conditions, and the first one that fails names the
// refusal reason. The switch status registers follow the arm, the decision of
// lc_lctl and the commit. Region recall starts and releases are checked here
// too, because they depend on the same switch state.

module lc_cfg_arm
  import lc_pkg::*;
  import lc_cfg_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    localparam int unsigned RegionIndexWidth = $clog2(MaxRegions)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic die_id_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the epoch and the frame position are used
    input lc_time_t time_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write in its allowing answer cycle, and the same write once performed
    input logic                    write_allowed_i,
    input logic                    reg_write_i,
    input logic [ApbAddrWidth-1:0] addr_i,
    input logic [ApbDataWidth-1:0] wdata_i,

    // Tables and the state of the units they hand over
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the owners, the drain bits, the slots and the regions are compared
    input lc_tables_t                 active_i,
    input lc_tables_t                 shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [MaxGroups-1:0] group_drained_i,
    input logic       [  MaxWays-1:0] sf_drained_i,
    input logic                       link_up_i,
    input logic                       label_busy_i,

    // Staging of a taken switch
    input  logic staging_i,
    input  logic frame_new_i,
    input  logic commit_i,
    output logic local_go_o,

    // Decision of lc_lctl
    input logic                         switch_go_i,
    input logic                         switch_refuse_i,
    input logic [SwitchReasonWidth-1:0] switch_reason_i,

    // Recalls and the revoke check
    input  logic                        recall_busy_i,
    input  logic                        region_busy_i,
    input  logic                        region_done_i,
    input  logic                        revoked_i,
    input  logic                        revoke_busy_i,
    output logic                        region_refused_o,
    output logic                        region_start_o,
    output logic [RegionIndexWidth-1:0] region_o,
    output logic                        region_end_o,

    // Arm result and status
    output logic                         arm_refused_o,
    output logic [SwitchReasonWidth-1:0] arm_reason_o,
    output logic                         armed_o,
    output logic [       EpochWidth-1:0] switch_epoch_o,
    output logic                         switch_done_o,
    output logic                         switch_refused_o,
    output logic [SwitchReasonWidth-1:0] switch_reason_o,
    output logic [                  7:0] switch_count_o
);

  // Arm lead in frames, and the groups and ways of this configuration
  localparam int unsigned MinLead = 20;
  localparam int unsigned MaxLead = 32768;
  localparam int unsigned NumGroups = Cfg.num_trackers / Cfg.tracker_group;
  localparam int unsigned NumWays = Cfg.sf_ways;
  localparam logic [FrameCycleWidth-1:0] LastCycle =
      FrameCycleWidth'(Cfg.slots_per_frame * Cfg.beats_per_slot - 1);

  logic arm_write;
  logic local_write;
  logic [EpochWidth-1:0] lead_q;
  logic lead_ok;
  logic idle_ok;
  logic drained_ok;
  logic recall_ok;
  logic slots_over_q;
  logic arm_ok;

  assign arm_write   = write_allowed_i && addr_i == OffsetSwitchCtrl && wdata_i[0];
  assign local_write = write_allowed_i && addr_i == OffsetSwitchCtrl && wdata_i[2];
  assign local_go_o  = reg_write_i && addr_i == OffsetSwitchCtrl && wdata_i[2];

  // The lead is registered, and it is one frame short in the cycle after the
  // epoch stepped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lead_q <= '0;
    else lead_q <= switch_epoch_o - time_i.epoch;
  end

  always_comb begin
    if (time_i.frame_cycle == '0) begin
      lead_ok = lead_q >= EpochWidth'(MinLead + 1) && lead_q <= EpochWidth'(MaxLead);
    end else begin
      lead_ok = lead_q >= EpochWidth'(MinLead) && lead_q < EpochWidth'(MaxLead);
    end
  end

  // Groups and ways that change owner must have drained
  always_comb begin
    drained_ok = 1'b1;
    for (int g = 0; g < NumGroups; g++) begin
      if (shadow_i.group_owner[g] != active_i.group_owner[g] && !group_drained_i[g]) begin
        drained_ok = 1'b0;
      end
    end
    for (int w = 0; w < NumWays; w++) begin
      if (shadow_i.sf_way_owner[w] != active_i.sf_way_owner[w] && !sf_drained_i[w]) begin
        drained_ok = 1'b0;
      end
    end
  end

  // No domain may hold more slots than its replay entries carry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_over_q <= 1'b0;
    end else begin
      slots_over_q <= 1'b0;
      for (int d = 0; d < MaxDomains; d++) begin
        logic [SlotIndexWidth:0] count;
        count = '0;
        for (int s = 0; s < Cfg.slots_per_frame; s++) begin
          if (shadow_i.slot_owner[s] == domain_t'(d)) count = count + 1'b1;
        end
        if (count > (SlotIndexWidth + 1)'(DomainSlotLimit)) slots_over_q <= 1'b1;
      end
    end
  end

  assign idle_ok   = !armed_o && !staging_i && !label_busy_i;
  assign recall_ok = !recall_busy_i && !(region_busy_i && !region_done_i) && !revoked_i;

  // Arm checks in reason order
  always_comb begin
    arm_ok = 1'b1;
    arm_reason_o = SwitchArm;
    if (!idle_ok || (arm_write && !(lead_ok && link_up_i)) || (local_write && link_up_i)) begin
      arm_ok = 1'b0;
      arm_reason_o = SwitchArm;
    end else if (!drained_ok) begin
      arm_ok = 1'b0;
      arm_reason_o = SwitchNotDrained;
    end else if (slots_over_q) begin
      arm_ok = 1'b0;
      arm_reason_o = SwitchSlots;
    end else if (!recall_ok) begin
      arm_ok = 1'b0;
      arm_reason_o = SwitchRecall;
    end
  end

  assign arm_refused_o = (arm_write || local_write) && !arm_ok;

  // Switch status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_epoch_o <= '0;
      armed_o <= 1'b0;
      switch_done_o <= 1'b0;
      switch_refused_o <= 1'b0;
      switch_reason_o <= '0;
      switch_count_o <= '0;
    end else begin
      if (reg_write_i && addr_i == OffsetSwitchEpoch) switch_epoch_o <= wdata_i;
      if (reg_write_i && addr_i == OffsetSwitchCtrl && wdata_i[1]) armed_o <= 1'b0;
      if (reg_write_i && addr_i == OffsetSwitchCtrl && (wdata_i[0] || wdata_i[2])) begin
        armed_o <= wdata_i[0];
        switch_done_o <= 1'b0;
        switch_refused_o <= 1'b0;
      end
      if (arm_refused_o) begin
        switch_refused_o <= 1'b1;
        switch_reason_o  <= arm_reason_o;
      end
      if (switch_go_i || switch_refuse_i) armed_o <= 1'b0;
      if (switch_refuse_i) begin
        switch_refused_o <= 1'b1;
        switch_reason_o  <= switch_reason_i;
      end
      if (commit_i) begin
        switch_done_o  <= 1'b1;
        switch_count_o <= switch_count_o + 1'b1;
      end
    end
  end

  // Region recall. A start needs a valid coherent region of this home, no
  // recall, no switch and no way drain, so that the walk has the filter walker
  // and one region table to itself. A release is refused while a switch is
  // armed or busy, because the arm relied on the hold.
  logic region_write;
  logic region_ok;

  assign region_write = write_allowed_i && addr_i == OffsetRegionRecall;
  assign region_ok = ({1'b0, wdata_i[3:0]} < 5'(Cfg.region_entries)) &&
      active_i.region[wdata_i[3:0]].valid &&
      active_i.region[wdata_i[3:0]].cls == LC_CLASS_COHERENT &&
      active_i.region[wdata_i[3:0]].home_die == die_id_i;
  assign region_refused_o = region_write && ((wdata_i[8] && wdata_i[9]) ||
      (wdata_i[8] && (!region_ok || recall_busy_i || region_busy_i || !idle_ok ||
                      (|active_i.sf_way_drain))) || (wdata_i[9] && !idle_ok));

  assign region_start_o = reg_write_i && addr_i == OffsetRegionRecall && wdata_i[8];
  assign region_o = wdata_i[RegionIndexWidth-1:0];

  // The hold ends as the new tables take over in frame cycle 0 of the
  // switch epoch, or after the frame end of a local switch
  assign region_end_o = (reg_write_i && addr_i == OffsetRegionRecall && wdata_i[9]) ||
      (staging_i && !frame_new_i && time_i.run && time_i.frame_cycle == LastCycle);

`ifndef SYNTHESIS
  // A commit is armed only with every changing group and way drained
  a_arm_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (arm_write || local_write) && !arm_refused_o |-> drained_ok)
  else $error("lc_cfg_arm: switch armed with a group or way not drained");

  // The revoke check has taken in every earlier table write
  a_arm_revoke_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      arm_write || local_write |-> !revoke_busy_i)
  else $error("lc_cfg_arm: arm judged before the revoke check settled");

  a_arm_not_revoked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (arm_write || local_write) && !arm_refused_o |-> !revoked_i)
  else $error("lc_cfg_arm: switch armed that revokes on a coherent region");
`endif

endmodule
