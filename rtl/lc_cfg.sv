// Configuration registers, fault log, counters and interrupts
//
// An APB4 slave holds the tables, the status view, the fault log and the
// interrupt state. Reads of plain registers answer in the access phase. Every
// write first sends a configuration check to lc_label, which takes it in its
// configuration cycle (turn cycle 3), and is performed only when allowed.
// Label table entries and the tag store live in lc_label, so their accesses
// take a second trip through the same port after the check. A partition write
// takes that second trip too, to read the label it names into our copy of the
// partition labels.

module lc_cfg
  import lc_pkg::*;
  import lc_cfg_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter int unsigned NumFaultSources = 2,
    localparam int unsigned RegionIndexWidth = $clog2(MaxRegions)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic die_id_i,

    // APB4 slave
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every write is a full word and protection is not checked
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ PartIdWidth-1:0] apb_pid_i,
    output logic                    apb_pready_o,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,

    // Tables and time
    output lc_tables_t tables_o,
    output lc_tables_t shadow_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the epoch is shown, the label port paces itself through its ready
    input  lc_time_t   time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       init_done_i,

    // Configuration access to lc_label
    output logic                   lbl_req_valid_o,
    output lc_lbl_cfg_req_t        lbl_req_o,
    input  logic                   lbl_req_ready_i,
    input  logic                   lbl_rsp_valid_i,
    input  logic            [63:0] lbl_rsp_rdata_i,
    input  logic                   lbl_rsp_allow_i,

    // Link status and events
    input  lc_link_status_t                  link_status_i,
    input  logic            [          31:0] link_down_count_i,
    input  logic            [MaxDomains-1:0] crc_error_i,
    input  logic            [MaxDomains-1:0] replay_event_i,
    output logic                             retrain_o,

    // Fault reports
    input logic      [NumFaultSources-1:0] fault_valid_i,
    input lc_fault_t [NumFaultSources-1:0] fault_i,

    // Partition labels and the semaphore registers of lc_sem
    output logic [MaxPartitions-1:0][31:0] part_label_o,
    output logic [ ApbAddrWidth-1:0]       sem_reg_raddr_o,
    input  logic [ ApbDataWidth-1:0]       sem_reg_rdata_i,
    output logic                           sem_reg_write_o,
    output logic [ ApbAddrWidth-1:0]       sem_reg_waddr_o,
    output logic [ ApbDataWidth-1:0]       sem_reg_wdata_o,

    // Table switch: the armed switch to lc_lctl, its decision, the receive
    // schedule switch, the peer's last control word and the drained status
    output logic                         switch_armed_o,
    output logic [       EpochWidth-1:0] switch_epoch_o,
    output logic [       2*MaxSlots-1:0] switch_schedule_o,
    input  logic                         switch_go_i,
    input  logic                         switch_refuse_i,
    input  logic [SwitchReasonWidth-1:0] switch_reason_i,
    input  logic                         switch_rx_i,
    input  logic [     CtlWordWidth-1:0] peer_word_i,
    input  logic [    TableSumWidth-1:0] table_sum_i,
    input  logic [    TableSumWidth-1:0] shadow_sum_i,
    input  logic [        MaxGroups-1:0] group_drained_i,
    input  logic [          MaxWays-1:0] sf_drained_i,

    // Label table switch in lc_label and the copy into its new shadow
    output logic label_swap_o,
    input  logic label_busy_i,

    // Page tag recall: the tag write of a coherent word and the recall status
    output logic                              recall_start_o,
    output lc_lbl_cfg_req_t                   recall_o,
    output logic            [           63:0] recall_old_o,
    input  logic                              recall_busy_i,
    input  logic            [TagsPerWord-1:0] recall_pages_i,

    // Region recall: start, end at the switch epoch or on release, status
    output logic                        region_start_o,
    output logic [RegionIndexWidth-1:0] region_o,
    output logic                        region_end_o,
    input  logic                        region_busy_i,
    input  logic                        region_done_i,
    input  logic [RegionIndexWidth-1:0] region_last_i,

    // Interrupts
    output logic irq_o,

    // Recovery done after a peer die reset, a pulse per domain to lc_trk
    output logic [MaxDomains-1:0] coh_recovery_o,

    // Home may start requests from the link
    output logic home_enable_o
);

  localparam lc_tables_t TablesReset = lc_default_tables();

  localparam int unsigned NumGroups = Cfg.num_trackers / Cfg.tracker_group;
  localparam logic [FrameCycleWidth-1:0] LastCycle =
      FrameCycleWidth'(Cfg.slots_per_frame * Cfg.beats_per_slot - 1);

  // Our own CFG_WRITE faults come after every input source
  localparam int unsigned NumSources = NumFaultSources + 1;

  typedef enum logic [2:0] {
    StIdle,
    StCheckReq,
    StCheckWait,
    StLabelReq,
    StLabelWait,
    StDone
  } state_e;


  state_e state_q;
  logic [ApbAddrWidth-1:0] addr_q;
  logic [ApbDataWidth-1:0] wdata_q;
  part_id_t pid_q;
  lc_lbl_cfg_req_t lbl_req_q;
  logic [ApbDataWidth-1:0] prdata_q;
  logic pslverr_q;

  lc_tables_t tables_q;
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_enable_q;
  logic [TagWordIndexWidth-1:0] tag_index_q;
  logic [63:0] tag_data_q;
  logic retrain_q;

  logic fault_valid_q;
  logic fault_overflow_q;
  lc_fault_t fault_q;
  logic [31:0] fault_count_q;

  logic [MaxDomains-1:0][31:0] crc_errors_q;
  logic [MaxDomains-1:0][31:0] replays_q;

  logic [ApbAddrWidth-1:0] paddr;
  /* verilator lint_off UNUSEDSIGNAL */
  // The table functions decode the address again for themselves
  decode_t write_decode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LabelIndexWidth-1:0] read_label_index;
  logic [ApbDataWidth-1:0] read_word;
  logic read_label;
  logic read_label_shadow;
  logic label_read_shadow_q;
  logic start;
  logic check_done;
  logic label_done;
  logic follow_up;
  lc_lbl_cfg_req_t check_request;
  lc_lbl_cfg_req_t follow_request;
  logic write_allowed;
  logic write_denied;
  logic reg_write;
  logic reg_write_q;
  logic tag_cmd_write;
  logic tag_cmd_read;
  logic tag_word_coherent_q;
  logic tag_refused;
  logic recall_read;
  logic fault_clear;

  // Switch state
  lc_tables_t shadow_q;
  lc_tables_t staged;
  logic [MaxPartitions-1:0][31:0] part_label_q;
  logic [MaxPartitions-1:0][31:0] shadow_part_label_q;
  logic [MaxSlots-1:0][DomainWidth-1:0] rx_slot_owner_q;
  logic [EpochWidth-1:0] switch_epoch_q;
  logic armed_q;
  logic switch_done_q;
  logic switch_refused_q;
  logic [SwitchReasonWidth-1:0] switch_reason_q;
  logic [7:0] switch_count_q;
  logic staging;
  logic frame_new;
  logic commit;
  logic local_go;

  logic [ApbAddrWidth-1:0] write_base;
  logic write_shadow;
  logic write_table;
  logic write_blocked;
  logic arm_refused;
  logic write_refused;
  logic [SwitchReasonWidth-1:0] arm_reason;
  logic region_refused;
  logic revoked;
  logic revoke_busy;
  logic locked;
  logic lock_refused;

  assign paddr = {apb_paddr_i[ApbAddrWidth-1:2], 2'b00};
  assign write_base = {4'h0, addr_q[ApbAddrWidth-5:0]};
  assign write_decode = decode(Cfg, write_shadow ? write_base : addr_q);


  assign write_shadow = addr_q[ApbAddrWidth-1-:4] == ShadowPage && shadowed(Cfg, write_base);
  assign write_table = write_shadow || shadowed(Cfg, addr_q) || addr_q == OffsetSwitchEpoch;


  // Register read view
  lc_cfg_read #(
      .Cfg(Cfg)
  ) u_read (
      .paddr_i            (paddr),
      .die_id_i           (die_id_i),
      .init_done_i        (init_done_i),
      .link_status_i      (link_status_i),
      .epoch_i            (time_i.epoch),
      .active_i           (tables_q),
      .shadow_i           (shadow_q),
      .sem_rdata_i        (sem_reg_rdata_i),
      .crc_errors_i       (crc_errors_q),
      .replays_i          (replays_q),
      .irq_status_i       (irq_status_q),
      .irq_enable_i       (irq_enable_q),
      .fault_valid_i      (fault_valid_q),
      .fault_overflow_i   (fault_overflow_q),
      .fault_i            (fault_q),
      .fault_count_i      (fault_count_q),
      .link_down_count_i  (link_down_count_i),
      .tag_index_i        (tag_index_q),
      .tag_data_i         (tag_data_q),
      .recall_busy_i      (recall_busy_i),
      .region_busy_i      (region_busy_i),
      .region_done_i      (region_done_i),
      .recall_pages_i     (recall_pages_i),
      .region_last_i      (region_last_i),
      .switch_epoch_i     (switch_epoch_q),
      .armed_i            (armed_q),
      .switch_busy_i      (staging || label_busy_i),
      .switch_done_i      (switch_done_q),
      .switch_refused_i   (switch_refused_q),
      .switch_reason_i    (switch_reason_q),
      .switch_count_i     (switch_count_q),
      .peer_word_i        (peer_word_i),
      .table_sum_i        (table_sum_i),
      .shadow_sum_i       (shadow_sum_i),
      .group_drained_i    (group_drained_i),
      .sf_drained_i       (sf_drained_i),
      .home_enable_i      (home_enable_o),
      .locked_i           (locked),
      .read_word_o        (read_word),
      .read_label_o       (read_label),
      .read_label_shadow_o(read_label_shadow),
      .read_label_index_o (read_label_index)
  );

  // Transfer control
  assign start = state_q == StIdle && apb_psel_i && init_done_i;
  assign check_done = state_q == StCheckWait && lbl_rsp_valid_i;
  assign write_allowed = check_done && lbl_rsp_allow_i;
  assign write_denied = check_done && !lbl_rsp_allow_i;
  assign tag_cmd_write = addr_q == OffsetTagCmd && wdata_q == TagCmdWrite;
  assign tag_cmd_read = addr_q == OffsetTagCmd && wdata_q == TagCmdRead;

  // The arm and region recall refusals are left out of the follow-up, because
  // they only refuse writes to SWITCH_CTRL and REGION_RECALL, which never take
  // a second trip. This keeps time_i off the path to lbl_req_valid_o.
  assign follow_up = write_allowed && !(write_blocked || tag_refused || lock_refused) &&
      (write_decode.is_label || write_decode.is_partition || tag_cmd_write ||
       tag_cmd_read);
  assign reg_write = write_allowed && !write_refused && !follow_up;
  assign label_done = state_q == StLabelWait && lbl_rsp_valid_i;

  // A plain register write is decided with the check answer and performed at
  // the end of the completion cycle (StDone), the edge at which label and
  // partition writes land, so whatever reads the register in the completion
  // cycle still sees the old value.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reg_write_q <= 1'b0;
    else reg_write_q <= reg_write;
  end

  always_comb begin
    check_request.op = LC_LBL_CFG_CHECK;
    check_request.index = TagWordIndexWidth'(apb_pid_i);
    check_request.wdata = '0;

    follow_request.op = LC_LBL_TAG_READ;
    follow_request.index = tag_index_q;
    follow_request.wdata = '0;
    if (write_decode.is_label) begin
      follow_request.op = write_shadow ? LC_LBL_SHADOW_WRITE : LC_LBL_LABEL_WRITE;
      follow_request.index = TagWordIndexWidth'(write_decode.label_index);
      follow_request.wdata = {32'd0, wdata_q};
    end else if (write_decode.is_partition) begin
      follow_request.op = LC_LBL_LABEL_READ;
      follow_request.index = TagWordIndexWidth'(wdata_q[LabelIndexWidth-1:0]);
    end else if (tag_cmd_write && !tag_word_coherent_q) begin
      follow_request.op = LC_LBL_TAG_WRITE;
      follow_request.wdata = tag_data_q;
    end
  end

  assign tag_refused = write_allowed && tag_cmd_write &&
      (recall_busy_i || (tag_word_coherent_q && (armed_q || staging || region_busy_i)));
  assign recall_read = label_done && lbl_req_q.op == LC_LBL_TAG_READ && tag_cmd_write;

  assign recall_start_o = recall_read;
  assign recall_o = '{op: LC_LBL_TAG_WRITE, index: tag_index_q, wdata: tag_data_q};
  assign recall_old_o = lbl_rsp_rdata_i;

  // The check is registered and offered from the cycle after the setup
  // cycle, so no APB input reaches lc_label. The follow-up is offered in the
  // cycle the check answers, which lc_label takes at once. Label writes and
  // tag commands take two trips through a port that opens once per turn, and
  // this keeps them inside the 16-cycle transfer bound.
  always_comb begin
    lbl_req_valid_o = 1'b0;
    lbl_req_o = lbl_req_q;
    unique case (state_q)
      StCheckWait: begin
        lbl_req_valid_o = follow_up;
        lbl_req_o = follow_request;
      end
      StCheckReq, StLabelReq: lbl_req_valid_o = 1'b1;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      addr_q <= '0;
      wdata_q <= '0;
      pid_q <= '0;
      lbl_req_q <= '0;
      prdata_q <= '0;
      pslverr_q <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          // A master that started during the tag sweep is already in its
          // access phase here, so any PSEL starts the transfer.
          if (start) begin
            addr_q  <= paddr;
            wdata_q <= apb_pwdata_i;
            pid_q   <= apb_pid_i;
            if (apb_pwrite_i) begin
              lbl_req_q <= check_request;
              state_q   <= StCheckReq;
            end else if (read_label) begin
              lbl_req_q.op <= LC_LBL_LABEL_READ;
              lbl_req_q.index <= TagWordIndexWidth'(read_label_index);
              lbl_req_q.wdata <= '0;
              state_q <= StLabelReq;
            end else begin
              prdata_q <= read_word;
              state_q  <= StDone;
            end
          end
        end

        StCheckReq: begin
          if (lbl_req_ready_i) state_q <= StCheckWait;
        end

        StCheckWait: begin
          if (write_denied || (write_allowed && write_refused)) begin
            pslverr_q <= 1'b1;
            state_q   <= StDone;
          end else if (follow_up) begin
            lbl_req_q <= follow_request;
            state_q   <= lbl_req_ready_i ? StLabelWait : StLabelReq;
          end else if (write_allowed) begin
            state_q <= StDone;
          end
        end

        StLabelReq: begin
          if (lbl_req_ready_i) state_q <= StLabelWait;
        end

        StLabelWait: begin
          if (label_done) state_q <= StIdle;
        end

        StDone: begin
          prdata_q  <= '0;
          pslverr_q <= 1'b0;
          state_q   <= StIdle;
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // A label port trip completes in the cycle of its response
  assign apb_pready_o = state_q == StDone || label_done;
  assign apb_prdata_o = state_q == StLabelWait && lbl_req_q.op == LC_LBL_LABEL_READ &&
      !write_decode.is_partition ? (label_read_shadow_q ? lbl_rsp_rdata_i[63:32] :
      lbl_rsp_rdata_i[ApbDataWidth-1:0]) : prdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) label_read_shadow_q <= 1'b0;
    else if (start) label_read_shadow_q <= read_label_shadow;
  end
  assign apb_pslverr_o = pslverr_q;

  // Tables and plain registers
  lc_cfg_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .die_id_i           (die_id_i),
      .reg_write_i        (reg_write_q),
      .label_done_i       (label_done),
      .label_op_i         (lbl_req_q.op),
      .tag_cmd_write_i    (tag_cmd_write),
      .decode_i           (write_decode),
      .write_shadow_i     (write_shadow),
      .write_base_i       (write_base),
      .addr_i             (addr_q),
      .wdata_i            (wdata_q),
      .label_rdata_i      (lbl_rsp_rdata_i),
      .commit_i           (commit),
      .link_up_i          (link_status_i.state == LC_LINK_UP),
      .switch_rx_i        (switch_rx_i),
      .staged_slot_owner_i(staged.slot_owner),
      .active_o           (tables_q),
      .shadow_o           (shadow_q),
      .rx_slot_owner_o    (rx_slot_owner_q),
      .part_label_o       (part_label_q),
      .shadow_part_label_o(shadow_part_label_q),
      .irq_enable_o       (irq_enable_q),
      .tag_index_o        (tag_index_q),
      .tag_data_o         (tag_data_q),
      .tag_word_coherent_o(tag_word_coherent_q),
      .retrain_o          (retrain_q),
      .coh_recovery_o     (coh_recovery_o),
      .home_enable_o      (home_enable_o),
      .locked_o           (locked)
  );

  lc_cfg_stage #(
      .Cfg(Cfg)
  ) u_stage (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .time_i     (time_i),
      .go_i       (switch_go_i),
      .local_i    (local_go),
      .active_i   (tables_q),
      .shadow_i   (shadow_q),
      .tables_o   (staged),
      .staging_o  (staging),
      .frame_new_o(frame_new),
      .commit_o   (commit)
  );

  always_comb begin
    tables_o = staged;
    tables_o.rx_slot_owner = rx_slot_owner_q;
    shadow_o = shadow_q;
  end

  assign retrain_o = retrain_q;

  // Switch arm and status, region recall control
  assign write_blocked = write_table && (armed_q || staging || label_busy_i);
  assign write_refused = write_blocked || arm_refused || tag_refused || region_refused ||
      lock_refused;

  // Direct table writes are locked from the first setting of HOME_CTRL.enable
  assign lock_refused = write_allowed && locked && shadowed(Cfg, addr_q);

  lc_cfg_arm #(
      .Cfg(Cfg)
  ) u_arm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .die_id_i        (die_id_i),
      .time_i          (time_i),
      .write_allowed_i (write_allowed),
      .reg_write_i     (reg_write_q),
      .addr_i          (addr_q),
      .wdata_i         (wdata_q),
      .active_i        (tables_q),
      .shadow_i        (shadow_q),
      .group_drained_i (group_drained_i),
      .sf_drained_i    (sf_drained_i),
      .link_up_i       (link_status_i.state == LC_LINK_UP),
      .label_busy_i    (label_busy_i),
      .staging_i       (staging),
      .frame_new_i     (frame_new),
      .commit_i        (commit),
      .local_go_o      (local_go),
      .switch_go_i     (switch_go_i),
      .switch_refuse_i (switch_refuse_i),
      .switch_reason_i (switch_reason_i),
      .recall_busy_i   (recall_busy_i),
      .region_busy_i   (region_busy_i),
      .region_done_i   (region_done_i),
      .revoked_i       (revoked),
      .revoke_busy_i   (revoke_busy),
      .region_refused_o(region_refused),
      .region_start_o  (region_start_o),
      .region_o        (region_o),
      .region_end_o    (region_end_o),
      .arm_refused_o   (arm_refused),
      .arm_reason_o    (arm_reason),
      .armed_o         (armed_q),
      .switch_epoch_o  (switch_epoch_q),
      .switch_done_o   (switch_done_q),
      .switch_refused_o(switch_refused_q),
      .switch_reason_o (switch_reason_q),
      .switch_count_o  (switch_count_q)
  );

  // Revoke check of the shadow tables. A label write's answer holds the old
  // shadow entry in bits 63:32 and the active entry in bits 31:0.
  lc_cfg_revoke #(
      .Cfg(Cfg)
  ) u_revoke (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .die_id_i(die_id_i),
      .active_i(tables_q),
      .shadow_i(shadow_q),
      .active_label_i(part_label_q),
      .shadow_label_i(shadow_part_label_q),
      .label_write_i    (label_done && (lbl_req_q.op == LC_LBL_LABEL_WRITE ||
                                        lbl_req_q.op == LC_LBL_SHADOW_WRITE)),
      .label_shadow_i(lbl_req_q.op == LC_LBL_SHADOW_WRITE),
      .label_index_i(write_decode.label_index),
      .label_active_i(lbl_rsp_rdata_i[31:0]),
      .label_old_i(lbl_rsp_rdata_i[63:32]),
      .label_new_i(wdata_q),
      .partition_write_i(label_done && write_decode.is_partition && !write_shadow),
      .partition_index_i(write_decode.entry),
      .tag_write_i(label_done && tag_cmd_write),
      .tag_word_i(tag_data_q),
      .table_write_i(reg_write_q || label_done),
      .swap_i(label_swap_o),
      .region_done_i(region_done_i),
      .region_last_i(region_last_i),
      .revoked_o(revoked),
      .busy_o(revoke_busy)
  );

  assign switch_armed_o = armed_q;
  assign switch_epoch_o = switch_epoch_q;
  assign switch_schedule_o = shadow_q.slot_owner;

  // Partition labels, for the semaphore checks
  assign part_label_o = frame_new ? shadow_part_label_q : part_label_q;

  // The label banks change over at the frame end before the new tables
  assign label_swap_o = staging && !frame_new && time_i.run && time_i.frame_cycle == LastCycle;

  // Semaphore registers live in lc_sem
  assign sem_reg_raddr_o = paddr;
  assign sem_reg_write_o = reg_write_q && write_decode.is_sem;
  assign sem_reg_waddr_o = addr_q;
  assign sem_reg_wdata_o = wdata_q;

  // Fault sources
  lc_fault_t cfg_fault;
  logic [NumSources-1:0] source_valid;
  lc_fault_t [NumSources-1:0] source_fault;

  always_comb begin
    cfg_fault.kind = LC_FAULT_CFG_WRITE;
    cfg_fault.domain = tables_q.partition[pid_q].valid ? tables_q.partition[pid_q].domain : '0;
    cfg_fault.pid = pid_q;
    cfg_fault.line = LineOffsetWidth'(addr_q);
    if (arm_refused) begin
      cfg_fault.kind = LC_FAULT_SCHEDULE;
      cfg_fault.line = '0;
      cfg_fault.line[CtlEpochWidth-1:0] = switch_epoch_q[CtlEpochWidth-1:0];
      cfg_fault.line[CtlEpochWidth+:SwitchReasonWidth] = arm_reason;
    end
    source_valid = {
      write_denied || arm_refused || tag_refused || region_refused || lock_refused, fault_valid_i
    };
    source_fault = {cfg_fault, fault_i};
  end

  logic [NumIrqs-1:0] irq_clear;

  assign fault_clear = reg_write_q && addr_q == OffsetFaultStatus && wdata_q[0];
  assign irq_clear   = reg_write_q && addr_q == OffsetIrqStatus ? wdata_q[NumIrqs-1:0] : '0;

  lc_cfg_log #(
      .Cfg       (Cfg),
      .NumSources(NumSources)
  ) u_log (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .source_valid_i    (source_valid),
      .source_fault_i    (source_fault),
      .fault_clear_i     (fault_clear),
      .link_status_i     (link_status_i),
      .linkdown_timeout_i(tables_q.linkdown_timeout),
      .crc_error_i       (crc_error_i),
      .replay_event_i    (replay_event_i),
      .commit_i          (commit),
      .switch_refuse_i   (switch_refuse_i),
      .irq_clear_i       (irq_clear),
      .irq_enable_i      (irq_enable_q),
      .fault_valid_o     (fault_valid_q),
      .fault_overflow_o  (fault_overflow_q),
      .fault_o           (fault_q),
      .fault_count_o     (fault_count_q),
      .crc_errors_o      (crc_errors_q),
      .replays_o         (replays_q),
      .irq_status_o      (irq_status_q),
      .irq_o             (irq_o)
  );

`ifndef SYNTHESIS
  // Previous-cycle copies for the stability checks
  logic [ApbAddrWidth+ApbDataWidth:0] apb_request;
  logic [ApbAddrWidth+ApbDataWidth:0] apb_request_q;
  lc_lbl_cfg_req_t lbl_req_last_q;
  logic apb_done;

  assign apb_request = {apb_pwrite_i, apb_paddr_i, apb_pwdata_i};
  assign apb_done = apb_penable_i && apb_pready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_request_q  <= '0;
      lbl_req_last_q <= '0;
    end else begin
      apb_request_q  <= apb_request;
      lbl_req_last_q <= lbl_req_o;
    end
  end

  // APB master sequencing
  a_apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i)
  else $error("lc_cfg: APB setup phase not followed by an access phase");

  a_apb_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_penable_i |-> apb_psel_i)
  else $error("lc_cfg: PENABLE without PSEL");

  a_apb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_psel_i && !apb_done |=> apb_psel_i && apb_request == apb_request_q)
  else $error("lc_cfg: APB transfer changed before completion");

  a_apb_access_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_psel_i && apb_done |=> !apb_penable_i)
  else $error("lc_cfg: PENABLE held after a completed transfer");

  a_apb_access_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_psel_i && apb_penable_i && !apb_pready_o |=> apb_penable_i)
  else $error("lc_cfg: APB access phase dropped before PREADY");

  // PREADY only in an access phase and only after the tag sweep
  a_pready_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_pready_o |-> init_done_i)
  else $error("lc_cfg: PREADY before init_done");

  a_pready_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_pready_o |-> apb_psel_i && apb_penable_i)
  else $error("lc_cfg: PREADY outside an access phase");

  // Label port
  a_lbl_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbl_req_valid_o && !lbl_req_ready_i |=> lbl_req_valid_o && lbl_req_o == lbl_req_last_q)
  else $error("lc_cfg: label request withdrawn");

  a_lbl_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lbl_rsp_valid_i |-> state_q == StCheckWait || state_q == StLabelWait)
  else $error("lc_cfg: label response without a request");

  // Plain register writes land with the completion of their transfer
  a_reg_write_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reg_write_q |-> state_q == StDone && apb_pready_o && !apb_pslverr_o)
  else $error("lc_cfg: register written outside the completion cycle of its transfer");

  // A write that takes a second trip is never refused by the arm or the
  // region recall, which the follow-up leaves out
  a_follow_up_not_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_allowed && (write_decode.is_label || write_decode.is_partition ||
                        tag_cmd_write || tag_cmd_read) |-> !arm_refused && !region_refused)
  else $error("lc_cfg: arm or region recall refusal on a write with a follow-up");

  // Retrain pulse
  a_retrain_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retrain_o |=> !retrain_o)
  else $error("lc_cfg: retrain longer than one cycle");

  // Active tables change only by a direct write or at the end of a switch,
  // and the tables seen by the units only by a direct write or while staging
  lc_tables_t tables_last_q;
  lc_tables_t staged_last_q;
  logic direct_write_q;
  logic commit_last_q;
  logic switch_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tables_last_q   <= TablesReset;
      staged_last_q   <= TablesReset;
      direct_write_q  <= 1'b0;
      commit_last_q   <= 1'b0;
      switch_window_q <= 1'b0;
    end else begin
      tables_last_q   <= tables_q;
      staged_last_q   <= staged;
      direct_write_q  <= reg_write_q || (label_done && !write_shadow);
      commit_last_q   <= commit;
      switch_window_q <= staging || switch_go_i;
    end
  end

  a_active_on_switch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tables_q != tables_last_q |-> direct_write_q || commit_last_q)
  else $error("lc_cfg: active tables changed outside a direct write or a switch");

  a_tables_on_switch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      staged != staged_last_q |-> direct_write_q || switch_window_q)
  else $error("lc_cfg: tables changed outside a direct write or a switch");

  // A tracker group changes owner through a switch only when drained, so no
  // two domains ever hold trackers of one group
  logic [MaxGroups-1:0] drained_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drained_last_q <= '0;
    else drained_last_q <= group_drained_i;
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_group_check
    a_group_handover :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        staged.group_owner[g] != staged_last_q.group_owner[g] && !direct_write_q |->
        drained_last_q[g])
    else $error("lc_cfg: tracker group %0d changed owner without draining", g);
  end

`endif

endmodule
