// lc_cfg with smaller region and partition tables, for its layout
//
// Every port is wired straight through. The tables keep their full width, and
// the entries past the reduced counts are constant.

module lc_cfg_reduced
  import lc_pkg::*;
#(
    localparam int unsigned RegionIndexWidth = $clog2(MaxRegions),
    localparam int unsigned NumFaultSources  = 10
) (
    input logic clk_i,
    input logic rst_ni,
    input logic die_id_i,

    // APB4 slave
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    input  logic [             3:0] apb_pstrb_i,
    input  logic [             2:0] apb_pprot_i,
    input  logic [ PartIdWidth-1:0] apb_pid_i,
    output logic                    apb_pready_o,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,

    // Tables and time
    output lc_tables_t tables_o,
    output lc_tables_t shadow_o,
    input  lc_time_t   time_i,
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

    // Partition labels and the semaphore registers
    output logic [MaxPartitions-1:0][31:0] part_label_o,
    output logic [ ApbAddrWidth-1:0]       sem_reg_raddr_o,
    input  logic [ ApbDataWidth-1:0]       sem_reg_rdata_i,
    output logic                           sem_reg_write_o,
    output logic [ ApbAddrWidth-1:0]       sem_reg_waddr_o,
    output logic [ ApbDataWidth-1:0]       sem_reg_wdata_o,

    // Table switch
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

    // Label table switch
    output logic label_swap_o,
    input  logic label_busy_i,

    // Page tag recall
    output logic                              recall_start_o,
    output lc_lbl_cfg_req_t                   recall_o,
    output logic            [           63:0] recall_old_o,
    input  logic                              recall_busy_i,
    input  logic            [TagsPerWord-1:0] recall_pages_i,

    // Region recall
    output logic                        region_start_o,
    output logic [RegionIndexWidth-1:0] region_o,
    output logic                        region_end_o,
    input  logic                        region_busy_i,
    input  logic                        region_done_i,
    input  logic [RegionIndexWidth-1:0] region_last_i,

    // Interrupts, recovery done and home enable
    output logic                  irq_o,
    output logic [MaxDomains-1:0] coh_recovery_o,
    output logic                  home_enable_o
);

  // Regions and partitions cut to four entries, the rest as in lc_bridge
  function automatic lc_cfg_t reduced_cfg();
    lc_cfg_t cfg;
    cfg = LcDefaultCfg;
    cfg.region_entries = 4;
    cfg.partition_entries = 4;
    return cfg;
  endfunction

  localparam lc_cfg_t ReducedCfg = reduced_cfg();

  lc_cfg #(
      .Cfg            (ReducedCfg),
      .NumFaultSources(NumFaultSources)
  ) u_cfg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .die_id_i         (die_id_i),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_pstrb_i      (apb_pstrb_i),
      .apb_pprot_i      (apb_pprot_i),
      .apb_pid_i        (apb_pid_i),
      .apb_pready_o     (apb_pready_o),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .tables_o         (tables_o),
      .shadow_o         (shadow_o),
      .time_i           (time_i),
      .init_done_i      (init_done_i),
      .lbl_req_valid_o  (lbl_req_valid_o),
      .lbl_req_o        (lbl_req_o),
      .lbl_req_ready_i  (lbl_req_ready_i),
      .lbl_rsp_valid_i  (lbl_rsp_valid_i),
      .lbl_rsp_rdata_i  (lbl_rsp_rdata_i),
      .lbl_rsp_allow_i  (lbl_rsp_allow_i),
      .link_status_i    (link_status_i),
      .link_down_count_i(link_down_count_i),
      .crc_error_i      (crc_error_i),
      .replay_event_i   (replay_event_i),
      .retrain_o        (retrain_o),
      .fault_valid_i    (fault_valid_i),
      .fault_i          (fault_i),
      .part_label_o     (part_label_o),
      .sem_reg_raddr_o  (sem_reg_raddr_o),
      .sem_reg_rdata_i  (sem_reg_rdata_i),
      .sem_reg_write_o  (sem_reg_write_o),
      .sem_reg_waddr_o  (sem_reg_waddr_o),
      .sem_reg_wdata_o  (sem_reg_wdata_o),
      .switch_armed_o   (switch_armed_o),
      .switch_epoch_o   (switch_epoch_o),
      .switch_schedule_o(switch_schedule_o),
      .switch_go_i      (switch_go_i),
      .switch_refuse_i  (switch_refuse_i),
      .switch_reason_i  (switch_reason_i),
      .switch_rx_i      (switch_rx_i),
      .peer_word_i      (peer_word_i),
      .table_sum_i      (table_sum_i),
      .shadow_sum_i     (shadow_sum_i),
      .group_drained_i  (group_drained_i),
      .sf_drained_i     (sf_drained_i),
      .label_swap_o     (label_swap_o),
      .label_busy_i     (label_busy_i),
      .recall_start_o   (recall_start_o),
      .recall_o         (recall_o),
      .recall_old_o     (recall_old_o),
      .recall_busy_i    (recall_busy_i),
      .recall_pages_i   (recall_pages_i),
      .region_start_o   (region_start_o),
      .region_o         (region_o),
      .region_end_o     (region_end_o),
      .region_busy_i    (region_busy_i),
      .region_done_i    (region_done_i),
      .region_last_i    (region_last_i),
      .irq_o            (irq_o),
      .coh_recovery_o   (coh_recovery_o),
      .home_enable_o    (home_enable_o)
  );

endmodule
