// Revoke check of the shadow tables against the coherent regions of this home
//
// A switch must not take a permission on a coherent region away unless a
// completed region recall holds that region. Region and partition changes
// are compared entry by entry from the flop copies of both tables. The label
// table sits in lc_label, so we keep, per partition, a count of the label
// entries whose shadow value takes a read or write permission away from that
// partition, and update it from each label write, whose answer brings the
// active and the old shadow entry. Every comparison is registered, and the
// result trails the tables by three cycles, well before any later arm.

module lc_cfg_revoke
  import lc_pkg::*;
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

    // Both copies of the tables and of the partition labels
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the regions and the partitions take part
    input lc_tables_t                           active_i,
    input lc_tables_t                           shadow_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [MaxPartitions-1:0][31:0] active_label_i,
    input logic       [MaxPartitions-1:0][31:0] shadow_label_i,

    // Answer of a label write: active entry, shadow entry before and after
    input logic                       label_write_i,
    input logic                       label_shadow_i,
    input logic [LabelIndexWidth-1:0] label_index_i,
    input logic [               31:0] label_active_i,
    input logic [               31:0] label_old_i,
    input logic [               31:0] label_new_i,

    // Direct write of a partition entry
    input logic                   partition_write_i,
    input logic [PartIdWidth-1:0] partition_index_i,

    // Page tag word written, directly or by a recall
    input logic                                 tag_write_i,
    input logic [TagsPerWord-1:0][TagWidth-1:0] tag_word_i,

    // Any other table write, and the label banks swapped at a switch
    input logic table_write_i,
    input logic swap_i,

    // Completed region recall and its region
    input logic                        region_done_i,
    input logic [RegionIndexWidth-1:0] region_last_i,

    output logic revoked_o,
    output logic busy_o
);

  localparam int unsigned NumParts = Cfg.partition_entries;
  localparam int unsigned CountWidth = LabelIndexWidth + 1;
  localparam int unsigned NumLabels = 1 << LabelIndexWidth;

  typedef lc_label_pkg::label_t label_t;

  // The requester may read or write a page of label old_label but not one of
  // label new_label
  function automatic logic loses(input label_t old_label, input label_t new_label,
                                 input label_t requester);
    logic read_lost;
    logic write_lost;
    read_lost = lc_label_pkg::may_read(old_label, requester) &&
        !lc_label_pkg::may_read(new_label, requester);
    write_lost = lc_label_pkg::may_write(old_label, requester) &&
        !lc_label_pkg::may_write(new_label, requester);
    return read_lost || write_lost;
  endfunction

  // Label write, stage 1
  logic write_q;
  logic shadow_q;
  logic [LabelIndexWidth-1:0] index_q;
  label_t active_q;
  label_t old_q;
  label_t new_q;
  logic part_write_q;
  logic [PartIdWidth-1:0] part_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= 1'b0;
      shadow_q     <= 1'b0;
      index_q      <= '0;
      active_q     <= '0;
      old_q        <= '0;
      new_q        <= '0;
      part_write_q <= 1'b0;
      part_index_q <= '0;
    end else begin
      write_q      <= label_write_i;
      part_write_q <= partition_write_i;
      if (label_write_i) begin
        shadow_q <= label_shadow_i;
        index_q  <= label_index_i;
        active_q <= label_active_i;
        old_q    <= label_old_i;
        new_q    <= label_new_i;
      end
      if (partition_write_i) part_index_q <= partition_index_i;
    end
  end

  // Label entries that some page tag has named since reset. Only these can be
  // page labels, and every tag is 0 after reset. An entry that differs and is
  // named for the first time has no count yet, so every partition is then
  // taken as revoking.
  logic [NumLabels-1:0] used_q;
  logic [NumLabels-1:0] differs_q;
  logic tag_write_q;
  logic [TagsPerWord-1:0][TagWidth-1:0] tag_word_q;
  logic [NumLabels-1:0] tag_names;
  logic newly_named_q;

  always_comb begin
    tag_names = '0;
    for (int t = 0; t < TagsPerWord; t++) tag_names[tag_word_q[t]] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_write_q   <= 1'b0;
      tag_word_q    <= '0;
      used_q        <= NumLabels'(1);
      newly_named_q <= 1'b0;
    end else begin
      tag_write_q   <= tag_write_i;
      newly_named_q <= 1'b0;
      if (tag_write_i) tag_word_q <= tag_word_i;
      if (tag_write_q) begin
        used_q        <= used_q | tag_names;
        newly_named_q <= |(tag_names & ~used_q & differs_q);
      end
    end
  end

  // Stage 2: what the write takes and gives per partition. A direct write
  // makes both copies equal, so the entry then revokes nothing.
  logic [MaxPartitions-1:0] lose_before_q;
  logic [MaxPartitions-1:0] lose_after_q;
  logic [MaxPartitions-1:0] requester_moved_q;
  logic differ_before_q;
  logic differ_after_q;
  logic entry_q;
  logic update_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lose_before_q     <= '0;
      lose_after_q      <= '0;
      requester_moved_q <= '0;
      differ_before_q   <= 1'b0;
      differ_after_q    <= 1'b0;
      entry_q           <= 1'b0;
      update_q          <= 1'b0;
    end else begin
      update_q          <= write_q || part_write_q || newly_named_q;
      entry_q           <= write_q;
      lose_before_q     <= '0;
      lose_after_q      <= '0;
      requester_moved_q <= '0;
      differ_before_q   <= write_q && active_q != old_q;
      differ_after_q    <= write_q && shadow_q && active_q != new_q;
      for (int p = 0; p < NumParts; p++) begin
        if (write_q && used_q[index_q]) begin
          lose_before_q[p] <= loses(active_q, old_q, active_label_i[p]);
          lose_after_q[p]  <= shadow_q && loses(active_q, new_q, active_label_i[p]);
        end

        // The requester label of these partitions changed under their counts
        if (write_q && !shadow_q && active_i.partition[p].label_index == index_q) begin
          requester_moved_q[p] <= 1'b1;
        end
        if (part_write_q && part_index_q == PartIdWidth'(p)) requester_moved_q[p] <= 1'b1;
        if (newly_named_q) requester_moved_q[p] <= 1'b1;
      end
    end
  end

  // Stage 3: counts of revoking label entries per partition, the entries
  // that differ, and partitions whose count is no longer known
  logic [MaxPartitions-1:0][CountWidth-1:0] count_q;
  logic [MaxPartitions-1:0] unknown_q;
  logic [CountWidth-1:0] differ_q;
  logic [CountWidth-1:0] differ_next;

  assign differ_next = differ_q - CountWidth'(differ_before_q) + CountWidth'(differ_after_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      unknown_q <= '0;
      differ_q  <= '0;
      differs_q <= '0;
    end else if (swap_i) begin
      count_q   <= '0;
      unknown_q <= '0;
      differ_q  <= '0;
      differs_q <= '0;
    end else if (update_q) begin
      differ_q <= differ_next;
      if (entry_q) differs_q[index_q] <= differ_after_q;
      for (int p = 0; p < NumParts; p++) begin
        // A count taken under another requester label means nothing, so the
        // partition counts as revoking until no entry differs
        if (requester_moved_q[p] || unknown_q[p]) begin
          unknown_q[p] <= 1'b1;
        end else begin
          count_q[p] <= count_q[p] - CountWidth'(lose_before_q[p]) + CountWidth'(lose_after_q[p]);
        end
      end

      // With no entry left that differs, no entry revokes anything
      if (differ_next == '0) begin
        count_q   <= '0;
        unknown_q <= '0;
      end
    end
  end

  // Partitions that reach a coherent region of this home that no completed
  // recall holds, and regions that change without such a recall
  logic [MaxPartitions-1:0] reach_q;
  logic [MaxPartitions-1:0] part_changed_q;
  logic region_changed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reach_q          <= '0;
      part_changed_q   <= '0;
      region_changed_q <= 1'b0;
    end else begin
      reach_q          <= '0;
      part_changed_q   <= '0;
      region_changed_q <= 1'b0;
      for (int r = 0; r < Cfg.region_entries; r++) begin
        if (active_i.region[r].valid && active_i.region[r].cls == LC_CLASS_COHERENT &&
            active_i.region[r].home_die == die_id_i &&
            !(region_done_i && region_last_i == RegionIndexWidth'(r))) begin
          if (shadow_i.region[r] != active_i.region[r]) region_changed_q <= 1'b1;
          for (int p = 0; p < NumParts; p++) begin
            if (active_i.partition[p].valid &&
                active_i.region[r].domain_mask[active_i.partition[p].domain]) begin
              reach_q[p] <= 1'b1;
            end
          end
        end
      end
      for (int p = 0; p < NumParts; p++) begin
        part_changed_q[p] <= shadow_i.partition[p] != active_i.partition[p] ||
            shadow_label_i[p] != active_label_i[p];
      end
    end
  end

  logic [MaxPartitions-1:0] label_revoked;

  for (genvar p = 0; p < MaxPartitions; p++) begin : g_label_revoked
    assign label_revoked[p] = count_q[p] != '0 || unknown_q[p];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) revoked_o <= 1'b0;
    else revoked_o <= region_changed_q || |(reach_q & (part_changed_q | label_revoked));
  end

  // Writes still on their way into the result. A label or partition write
  // takes four cycles through the counts, any other table write two.
  logic [1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settle_q <= '0;
    else if (label_write_i || partition_write_i || tag_write_i) settle_q <= 2'd3;
    else if (table_write_i && settle_q < 2'd2) settle_q <= 2'd2;
    else if (settle_q != '0) settle_q <= settle_q - 1'b1;
  end

  assign busy_o = settle_q != '0;

`ifndef SYNTHESIS
  a_write_pipeline_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      label_write_i || partition_write_i || tag_write_i |->
      !write_q && !part_write_q && !update_q && !tag_write_q && !newly_named_q)
  else $error("lc_cfg_revoke: table write while the previous one is counted");

  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {label_write_i, partition_write_i, tag_write_i}
  ))
  else $error("lc_cfg_revoke: two table writes in one cycle");

  a_no_swap_in_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      swap_i |-> !write_q && !part_write_q && !update_q)
  else $error("lc_cfg_revoke: label banks swapped while a write is counted");

  // The counts never wrap
  for (genvar p = 0; p < MaxPartitions; p++) begin : g_count_check
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[p] <= CountWidth'(Cfg.label_entries))
    else $error("lc_cfg_revoke: count of partition %0d out of range", p);
  end

  // The per-entry marks and the count of differing entries agree
  a_differ_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_o |-> differ_q == CountWidth'($countones(
      differs_q
  )))
  else $error("lc_cfg_revoke: count of differing labels disagrees with the marks");

  a_differ_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      differ_q <= CountWidth'(Cfg.label_entries))
  else $error("lc_cfg_revoke: count of differing labels out of range");
`endif

endmodule
