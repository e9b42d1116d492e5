// Active and shadow tables and the plain registers of lc_cfg
//
// Register writes land here once the transfer control has passed them. A
// table write goes to the shadow, or to both copies when written directly,
// and at the end of a switch frame the shadow becomes the active copy. The
// partition label copies and the receive schedule follow the same writes.

module lc_cfg_regs
  import lc_pkg::*;
  import lc_cfg_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic die_id_i,

    // Writes passed by the transfer control
    input logic                          reg_write_i,
    input logic                          label_done_i,
    input lc_lbl_op_e                    label_op_i,
    input logic                          tag_cmd_write_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the label and partition fields are used
    input decode_t                       decode_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          write_shadow_i,
    input logic       [ApbAddrWidth-1:0] write_base_i,
    input logic       [ApbAddrWidth-1:0] addr_i,
    input logic       [ApbDataWidth-1:0] wdata_i,
    input logic       [            63:0] label_rdata_i,

    // Switch
    input logic                                 commit_i,
    input logic                                 link_up_i,
    input logic                                 switch_rx_i,
    input logic [MaxSlots-1:0][DomainWidth-1:0] staged_slot_owner_i,

    // Tables and registers
    output lc_tables_t                                          active_o,
    output lc_tables_t                                          shadow_o,
    output logic       [         MaxSlots-1:0][DomainWidth-1:0] rx_slot_owner_o,
    output logic       [    MaxPartitions-1:0][           31:0] part_label_o,
    output logic       [    MaxPartitions-1:0][           31:0] shadow_part_label_o,
    output logic       [          NumIrqs-1:0]                  irq_enable_o,
    output logic       [TagWordIndexWidth-1:0]                  tag_index_o,
    output logic       [                 63:0]                  tag_data_o,
    output logic                                                tag_word_coherent_o,
    output logic                                                retrain_o,
    output logic       [       MaxDomains-1:0]                  coh_recovery_o,
    output logic                                                home_enable_o,
    output logic                                                locked_o
);

  localparam lc_tables_t TablesReset = lc_default_tables();

  lc_tables_t tables_q;
  lc_tables_t shadow_q;

  assign active_o = tables_q;
  assign shadow_o = shadow_q;

  // A tag write of a word with a coherent page homed here reads the old word
  // instead, and the recall writes the new one when it ends. The flag is
  // registered, because TAG_INDEX and the regions change only by earlier
  // transfers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_word_coherent_o <= 1'b0;
    end else begin
      tag_word_coherent_o <= 1'b0;
      for (int r = 0; r < Cfg.region_entries; r++) begin
        if (tables_q.region[r].valid && tables_q.region[r].cls == LC_CLASS_COHERENT &&
            tables_q.region[r].home_die == die_id_i &&
            tables_q.region[r].base_page <= {tag_index_o, 3'b111} &&
            tables_q.region[r].limit_page >= {tag_index_o, 3'b000}) begin
          tag_word_coherent_o <= 1'b1;
        end
      end
    end
  end

  // Tables and plain registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tables_q <= TablesReset;
      shadow_q <= TablesReset;
      irq_enable_o <= '0;
      tag_index_o <= '0;
      tag_data_o <= '0;
      retrain_o <= 1'b0;
    end else begin
      retrain_o <= reg_write_i && addr_i == OffsetCtrl && wdata_i[0];

      if (label_done_i && label_op_i == LC_LBL_TAG_READ && !tag_cmd_write_i) begin
        tag_data_o <= label_rdata_i;
      end

      // A partition entry and its label copy change together. A direct write
      // changes the shadow too, so the next switch keeps it.
      if (label_done_i && decode_i.is_partition) begin
        shadow_q.partition[decode_i.entry] <= '{
            valid: wdata_i[31],
            domain: wdata_i[9:8],
            label_index: wdata_i[7:0]
        };
        if (!write_shadow_i) begin
          tables_q.partition[decode_i.entry] <= '{
              valid: wdata_i[31],
              domain: wdata_i[9:8],
              label_index: wdata_i[7:0]
          };
        end
      end

      if (reg_write_i && write_shadow_i) begin
        shadow_q <= table_write(Cfg, shadow_q, write_base_i, wdata_i);
      end else if (reg_write_i && shadowed(Cfg, addr_i)) begin
        tables_q <= table_write(Cfg, tables_q, addr_i, wdata_i);
        shadow_q <= table_write(Cfg, shadow_q, addr_i, wdata_i);
      end else if (reg_write_i) begin
        unique case (addr_i)
          OffsetCfgLabel: tables_q.cfg_label <= wdata_i[7:0];
          OffsetReplayTimeout: tables_q.replay_timeout <= wdata_i[15:0];
          OffsetLinkdownTimeout: tables_q.linkdown_timeout <= wdata_i[23:0];
          OffsetIrqEnable: irq_enable_o <= wdata_i[NumIrqs-1:0];
          OffsetTagIndex: tag_index_o <= wdata_i[TagWordIndexWidth-1:0];
          OffsetTagDataLo: tag_data_o[31:0] <= wdata_i;
          OffsetTagDataHi: tag_data_o[63:32] <= wdata_i;
          default: ;
        endcase
      end

      // The shadow becomes the active copy at the end of a switch frame
      if (commit_i) begin
        tables_q.slot_owner <= shadow_q.slot_owner;
        tables_q.home_owner <= shadow_q.home_owner;
        tables_q.rsp_owner <= shadow_q.rsp_owner;
        tables_q.group_owner <= shadow_q.group_owner;
        tables_q.group_drain <= shadow_q.group_drain;
        tables_q.sf_way_owner <= shadow_q.sf_way_owner;
        tables_q.sf_way_drain <= shadow_q.sf_way_drain;
        tables_q.region <= shadow_q.region;
        tables_q.partition <= shadow_q.partition;
        tables_q.window_base <= shadow_q.window_base;
        tables_q.mem_base <= shadow_q.mem_base;
      end
    end
  end

  // Receive schedule. It follows the transmit schedule while the link is not
  // up, and switches when the peer's frame of the switch epoch arrives.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_slot_owner_o <= TablesReset.rx_slot_owner;
    end else if (!link_up_i) begin
      rx_slot_owner_o <= staged_slot_owner_i;
    end else if (switch_rx_i) begin
      rx_slot_owner_o <= shadow_q.slot_owner;
    end else if (reg_write_i && addr_i == OffsetSchedule) begin
      rx_slot_owner_o <= wdata_i;
    end
  end

  // Partition labels, for the semaphore checks. The shadow copy follows the
  // shadow partitions and the shadow label table, whose entry a label read
  // returns in bits 63:32.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_label_o <= '0;
      shadow_part_label_o <= '0;
    end else if (label_done_i && decode_i.is_partition) begin
      shadow_part_label_o[decode_i.entry] <= label_rdata_i[63:32];
      if (!write_shadow_i) part_label_o[decode_i.entry] <= label_rdata_i[31:0];
    end else if (label_done_i && label_op_i == LC_LBL_LABEL_WRITE) begin
      for (int p = 0; p < MaxPartitions; p++) begin
        if (tables_q.partition[p].label_index == decode_i.label_index) begin
          part_label_o[p] <= wdata_i;
        end
        if (shadow_q.partition[p].label_index == decode_i.label_index) begin
          shadow_part_label_o[p] <= wdata_i;
        end
      end
    end else if (label_done_i && label_op_i == LC_LBL_SHADOW_WRITE) begin
      for (int p = 0; p < MaxPartitions; p++) begin
        if (shadow_q.partition[p].label_index == decode_i.label_index) begin
          shadow_part_label_o[p] <= wdata_i;
        end
      end
    end else if (commit_i) begin
      part_label_o <= shadow_part_label_o;
    end
  end

  // Recovery done, a pulse per domain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) coh_recovery_o <= '0;
    else if (reg_write_i && addr_i == OffsetCohRecovery) coh_recovery_o <= wdata_i[MaxDomains-1:0];
    else coh_recovery_o <= '0;
  end

  // Home enable, and the lock of direct table writes from its first setting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_enable_o <= 1'b0;
      locked_o <= 1'b0;
    end else if (reg_write_i && addr_i == OffsetHomeCtrl) begin
      home_enable_o <= wdata_i[0];
      if (wdata_i[0]) locked_o <= 1'b1;
    end
  end

endmodule
