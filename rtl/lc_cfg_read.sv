// Register read view of lc_cfg, decoded from the setup address

module lc_cfg_read
  import lc_pkg::*;
  import lc_cfg_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    localparam int unsigned RegionIndexWidth = $clog2(MaxRegions)
) (
    input logic            [ApbAddrWidth-1:0] paddr_i,
    input logic                               die_id_i,
    input logic                               init_done_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The interrupt pulse of the table check is read by lc_cfg_log
    input lc_link_status_t                    link_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [  EpochWidth-1:0] epoch_i,

    // Tables and the registers of lc_sem
    input lc_tables_t                    active_i,
    input lc_tables_t                    shadow_i,
    input logic       [ApbDataWidth-1:0] sem_rdata_i,

    // Counters, interrupts and the fault log
    input logic      [MaxDomains-1:0][31:0] crc_errors_i,
    input logic      [MaxDomains-1:0][31:0] replays_i,
    input logic      [   NumIrqs-1:0]       irq_status_i,
    input logic      [   NumIrqs-1:0]       irq_enable_i,
    input logic                             fault_valid_i,
    input logic                             fault_overflow_i,
    input lc_fault_t                        fault_i,
    input logic      [          31:0]       fault_count_i,
    input logic      [          31:0]       link_down_count_i,

    // Tag access and recalls
    input logic [TagWordIndexWidth-1:0] tag_index_i,
    input logic [                 63:0] tag_data_i,
    input logic                         recall_busy_i,
    input logic                         region_busy_i,
    input logic                         region_done_i,
    input logic [      TagsPerWord-1:0] recall_pages_i,
    input logic [ RegionIndexWidth-1:0] region_last_i,

    // Switch
    input logic [       EpochWidth-1:0] switch_epoch_i,
    input logic                         armed_i,
    input logic                         switch_busy_i,
    input logic                         switch_done_i,
    input logic                         switch_refused_i,
    input logic [SwitchReasonWidth-1:0] switch_reason_i,
    input logic [                  7:0] switch_count_i,
    input logic [     CtlWordWidth-1:0] peer_word_i,
    input logic [    TableSumWidth-1:0] table_sum_i,
    input logic [    TableSumWidth-1:0] shadow_sum_i,
    input logic [        MaxGroups-1:0] group_drained_i,
    input logic [          MaxWays-1:0] sf_drained_i,
    input logic                         home_enable_i,

    output logic [   ApbDataWidth-1:0] read_word_o,
    output logic                       read_label_o,
    output logic                       read_label_shadow_o,
    output logic [LabelIndexWidth-1:0] read_label_index_o
);

  /* verilator lint_off UNUSEDSIGNAL */
  // The table functions decode the address again for themselves
  decode_t read_decode;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ApbAddrWidth-1:0] read_base;
  logic read_shadow;

  assign read_decode = decode(Cfg, paddr_i);
  assign read_base = {4'h0, paddr_i[ApbAddrWidth-5:0]};
  assign read_shadow = paddr_i[ApbAddrWidth-1-:4] == ShadowPage && shadowed(Cfg, read_base);

  // A label shadow read takes the label port like an active one
  assign read_label_shadow_o = read_shadow && decode(Cfg, read_base).is_label;
  assign read_label_o = read_decode.is_label || read_label_shadow_o;
  assign read_label_index_o = read_decode.label_index;

  always_comb begin
    read_word_o = '0;
    if (read_shadow) begin
      read_word_o = table_read(Cfg, shadow_i, read_base);
    end else if (read_decode.is_partition || read_decode.is_region || shadowed(Cfg, paddr_i)) begin
      read_word_o = table_read(Cfg, active_i, paddr_i);
    end else if (read_decode.is_sem) begin
      read_word_o = sem_rdata_i;
    end else if (paddr_i[ApbAddrWidth-1:4] == OffsetCrcErrors[ApbAddrWidth-1:4]) begin
      read_word_o = crc_errors_i[paddr_i[3:2]];
    end else if (paddr_i[ApbAddrWidth-1:4] == OffsetReplays[ApbAddrWidth-1:4]) begin
      read_word_o = replays_i[paddr_i[3:2]];
    end else begin
      unique case (paddr_i)
        OffsetId: read_word_o = BlockId;
        OffsetDie: read_word_o[0] = die_id_i;
        OffsetStatus: begin
          read_word_o[0] = init_done_i;
          read_word_o[3:1] = link_status_i.state;
          read_word_o[4] = link_status_i.rx_locked;
          read_word_o[5] = link_status_i.schedule_mismatch;
          read_word_o[6] = link_status_i.peer_fresh;
          read_word_o[7] = link_status_i.table_mismatch;
          read_word_o[15:8] = link_status_i.session;
        end
        OffsetCfgLabel: read_word_o[7:0] = active_i.cfg_label;
        OffsetEpoch: read_word_o = epoch_i;
        OffsetReplayTimeout: read_word_o[15:0] = active_i.replay_timeout;
        OffsetLinkdownTimeout: read_word_o[23:0] = active_i.linkdown_timeout;
        OffsetIrqStatus: read_word_o[NumIrqs-1:0] = irq_status_i;
        OffsetIrqEnable: read_word_o[NumIrqs-1:0] = irq_enable_i;
        OffsetFaultStatus: begin
          read_word_o[0] = fault_valid_i;
          read_word_o[1] = fault_overflow_i;
          read_word_o[6:4] = fault_i.kind;
          read_word_o[9:8] = fault_i.domain;
          read_word_o[15:12] = fault_i.pid;
        end
        OffsetFaultLine: read_word_o[LineOffsetWidth-1:0] = fault_i.line;
        OffsetFaultCount: read_word_o = fault_count_i;
        OffsetLinkDownCount: read_word_o = link_down_count_i;
        OffsetTagIndex: read_word_o[TagWordIndexWidth-1:0] = tag_index_i;
        OffsetTagDataLo: read_word_o = tag_data_i[31:0];
        OffsetTagDataHi: read_word_o = tag_data_i[63:32];
        OffsetRecallStatus: begin
          read_word_o[0] = recall_busy_i;
          read_word_o[1] = region_busy_i;
          read_word_o[2] = region_done_i;
          read_word_o[15:8] = recall_pages_i;
          read_word_o[19:16] = region_last_i;
        end
        OffsetSwitchEpoch: read_word_o = switch_epoch_i;
        OffsetSwitchStatus: begin
          read_word_o[0] = armed_i;
          read_word_o[1] = switch_busy_i;
          read_word_o[2] = switch_done_i;
          read_word_o[3] = switch_refused_i;
          read_word_o[7:4] = switch_reason_i;
          read_word_o[15:8] = switch_count_i;
        end
        OffsetPeerWordLo: read_word_o = peer_word_i[31:0];
        OffsetPeerWordHi: read_word_o = peer_word_i[63:32];
        OffsetPeerWord2: read_word_o = peer_word_i[95:64];
        OffsetPeerWord3: read_word_o = peer_word_i[127:96];
        OffsetTableSum: read_word_o = table_sum_i;
        OffsetShadowSum: read_word_o = shadow_sum_i;
        OffsetTrkDrained: read_word_o[MaxGroups-1:0] = group_drained_i;
        OffsetSfDrained: read_word_o[MaxWays-1:0] = sf_drained_i;
        OffsetHomeCtrl: read_word_o[0] = home_enable_i;
        default: read_word_o = '0;
      endcase
    end
  end

endmodule
