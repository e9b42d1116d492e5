// Page label check pipeline
//
// Every check reads the page tag in its first cycle, then the page label and
// the requester label from two identical copies of the active label table,
// and compares them in the third cycle, so the result is registered exactly
// LabelLatency cycles after the check. The tag store port is driven from registers that
// are loaded a cycle ahead, from the check the home announces and from our
// own configuration state. Configuration accesses are taken only in the last
// cycle of a turn, when the home starts no check. Their tag accesses and
// writes are held back to the next such cycle, which is also when the
// response is given, so a check sees either the old or the new value of both
// the tag and the labels.

module lc_label
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type label_req_t = lc_label_req_t,
    parameter type label_rsp_t = lc_label_rsp_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The label check needs only the turn cycle, the partitions and CFG_LABEL.
    input  lc_time_t               time_i,
    input  lc_tables_t             tables_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   run_next_i,
    input  logic                   check_valid_i,
    input  label_req_t             check_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the line of the announced check is used.
    input  logic                   check_ahead_valid_i,
    input  label_req_t             check_ahead_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                   result_valid_o,
    output label_rsp_t             result_o,
    input  logic                   cfg_req_valid_i,
    input  lc_lbl_cfg_req_t        cfg_req_i,
    output logic                   cfg_req_ready_o,
    output logic                   cfg_rsp_valid_o,
    output logic            [63:0] cfg_rsp_rdata_o,
    output logic                   cfg_rsp_allow_o,
    input  logic                   label_swap_i,
    output logic                   label_copy_busy_o,
    output logic                   init_done_o,
    input  logic                   apply_valid_i,
    input  lc_lbl_cfg_req_t        apply_i,
    output logic                   apply_done_o,
    output logic                   fault_valid_o,
    output lc_fault_t              fault_o
);

  localparam int unsigned TagWords = Cfg.tag_entries / TagsPerWord;
  localparam int unsigned TagAddrWidth = (TagWords > 1) ? $clog2(TagWords) : 1;
  localparam int unsigned TagWordWidth = TagWidth * TagsPerWord;
  localparam int unsigned TagByteWidth = $clog2(TagsPerWord);
  localparam int unsigned LabelEntries = Cfg.label_entries;
  localparam int unsigned LabelAddrWidth = (LabelEntries > 1) ? $clog2(LabelEntries) : 1;
  localparam int unsigned LabelWidth = 2 * LabelHalfWidth;
  localparam int unsigned ReservedCycle = 3;
  // At full size each bank is eight macros, and each bank has its own copy of
  // the port registers
  localparam int unsigned TagBanks = (TagWords >= 4096) ? 4 : 1;
  localparam int unsigned TagBankWords = TagWords / TagBanks;
  localparam int unsigned TagBankAddrWidth = (TagBankWords > 1) ? $clog2(TagBankWords) : 1;
  localparam int unsigned TagBankWidth = (TagBanks > 1) ? $clog2(TagBanks) : 1;

  typedef lc_label_pkg::label_t label_t;

  // Initialization sweep
  logic [TagAddrWidth-1:0] sweep_index_q;
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_index_q <= '0;
      init_done_q   <= 1'b0;
    end else if (!init_done_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == TagAddrWidth'(TagWords - 1)) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  logic sweep_label;
  assign sweep_label = !init_done_q && ({1'b0, sweep_index_q} < (TagAddrWidth + 1)'(LabelEntries));

  // Check stage 0: tag word read and partition lookup
  logic [PageWidth-1:0] check_page;
  // verilator lint_off UNUSEDSIGNAL
  // The partition's domain is not part of the check.
  lc_partition_t check_partition;
  // verilator lint_on UNUSEDSIGNAL

  assign check_page = check_i.line[LineOffsetWidth-1-:PageWidth];
  assign check_partition = tables_i.partition[check_i.pid];

  logic                               stage1_valid_q;
  logic                               stage1_write_q;
  logic                               stage1_ownership_q;
  domain_t                            stage1_domain_q;
  part_id_t                           stage1_pid_q;
  line_offset_t                       stage1_line_q;
  logic         [   TagByteWidth-1:0] stage1_byte_q;
  logic                               stage1_partition_valid_q;
  logic         [LabelIndexWidth-1:0] stage1_requester_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= check_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_i) begin
      stage1_write_q           <= check_i.write;
      stage1_ownership_q       <= check_i.ownership;
      stage1_domain_q          <= check_i.domain;
      stage1_pid_q             <= check_i.pid;
      stage1_line_q            <= check_i.line;
      stage1_byte_q            <= check_page[TagByteWidth-1:0];
      stage1_partition_valid_q <= check_partition.valid;
      stage1_requester_q       <= check_partition.label_index;
    end
  end

  // Check stage 1: both label reads
  logic [TagsPerWord-1:0][TagWidth-1:0] tag_rdata;
  logic [TagWidth-1:0] stage1_tag;
  assign stage1_tag = tag_rdata[stage1_byte_q];

  logic         stage2_valid_q;
  logic         stage2_write_q;
  logic         stage2_ownership_q;
  domain_t      stage2_domain_q;
  part_id_t     stage2_pid_q;
  line_offset_t stage2_line_q;
  logic         stage2_partition_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      stage2_write_q           <= stage1_write_q;
      stage2_ownership_q       <= stage1_ownership_q;
      stage2_domain_q          <= stage1_domain_q;
      stage2_pid_q             <= stage1_pid_q;
      stage2_line_q            <= stage1_line_q;
      stage2_partition_valid_q <= stage1_partition_valid_q;
    end
  end

  // Check stage 2: compare
  label_t page_label;
  label_t requester_label;
  logic   stage2_read_ok;
  logic   stage2_write_ok;
  logic   stage2_allow;

  assign stage2_read_ok = lc_label_pkg::may_read(page_label, requester_label);
  assign stage2_write_ok = lc_label_pkg::may_write(page_label, requester_label);
  assign stage2_allow = stage2_partition_valid_q && (stage2_write_q ? stage2_write_ok :
      stage2_read_ok && (!stage2_ownership_q || stage2_write_ok));

  logic         result_valid_q;
  logic         result_allow_q;
  logic         result_write_allow_q;
  logic         result_write_q;
  domain_t      result_domain_q;
  part_id_t     result_pid_q;
  line_offset_t result_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_allow_q <= 1'b0;
      result_write_allow_q <= 1'b0;
    end else begin
      result_valid_q <= stage2_valid_q;
      result_allow_q <= stage2_valid_q && stage2_allow;
      result_write_allow_q <= stage2_valid_q && stage2_partition_valid_q && stage2_write_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage2_valid_q) begin
      // An ownership read that fails only the write rule logs a write fault
      result_write_q  <= stage2_write_q || (stage2_ownership_q && stage2_read_ok);
      result_domain_q <= stage2_domain_q;
      result_pid_q    <= stage2_pid_q;
      result_line_q   <= stage2_line_q;
    end
  end

  always_comb begin
    result_o = '0;
    result_o.allow = result_allow_q;
    result_o.write_allow = result_write_allow_q;
  end
  assign result_valid_o = result_valid_q;

  assign fault_valid_o  = result_valid_q && !result_allow_q;
  always_comb begin
    fault_o.kind = result_write_q ? LC_FAULT_LABEL_WRITE : LC_FAULT_LABEL_READ;
    fault_o.domain = result_domain_q;
    fault_o.pid = result_pid_q;
    fault_o.line = result_line_q;
  end

  // Configuration access
  logic reserved_cycle;
  logic cfg_accept;
  logic cfg_handover;
  logic cfg_busy_q;
  logic cfg_stage1_q;
  logic cfg_stage2_q;
  logic cfg_commit;
  logic label_commit_q;
  logic shadow_commit_q;
  logic tag_read_done_q;
  lc_lbl_op_e cfg_op_q;
  logic [TagWordIndexWidth-1:0] cfg_index_q;
  logic [63:0] cfg_wdata_q;
  logic [LabelIndexWidth-1:0] cfg_requester_q;
  logic [63:0] cfg_rdata_q;
  logic cfg_allow_q;
  logic cfg_label_read;
  label_t shadow_label;
  // verilator lint_off UNUSEDSIGNAL
  lc_partition_t cfg_partition;
  // verilator lint_on UNUSEDSIGNAL

  // A cycle of a calendar hold is a configuration cycle too, because no check
  // starts while the calendar is held. This keeps APB transfers inside their
  // bound while die 1 takes die 0's frame.
  assign reserved_cycle = !time_i.run || (time_i.turn_cycle == TurnCycleWidth'(ReservedCycle));

  // The response cycle of a request that writes no label and answers at once
  // can take the next request, which lets a write's follow-up go straight
  // after its check
  assign cfg_handover = cfg_commit && (cfg_op_q != LC_LBL_LABEL_WRITE) &&
      (cfg_op_q != LC_LBL_SHADOW_WRITE) && (cfg_op_q != LC_LBL_TAG_READ);
  assign cfg_req_ready_o = init_done_q && (!cfg_busy_q || cfg_handover) && reserved_cycle;
  assign cfg_accept = cfg_req_valid_i && cfg_req_ready_o;

  // A label write reads both banks first and answers with the old shadow
  // entry in bits 63:32 and the active entry in bits 31:0, which lc_cfg needs
  // for its revoke check
  assign cfg_label_read = (cfg_op_q == LC_LBL_LABEL_READ) ||
      (cfg_op_q == LC_LBL_LABEL_WRITE) || (cfg_op_q == LC_LBL_SHADOW_WRITE);

  // The tag access and the response wait for the next reserved cycle
  assign cfg_commit = cfg_busy_q && !cfg_stage1_q && !cfg_stage2_q && reserved_cycle;
  assign cfg_partition = tables_i.partition[cfg_req_i.index[PartIdWidth-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_busy_q      <= 1'b0;
      cfg_stage1_q    <= 1'b0;
      cfg_stage2_q    <= 1'b0;
      label_commit_q  <= 1'b0;
      shadow_commit_q <= 1'b0;
      tag_read_done_q <= 1'b0;
    end else begin
      cfg_stage1_q    <= cfg_accept;
      cfg_stage2_q    <= cfg_stage1_q;
      label_commit_q  <= cfg_commit && (cfg_op_q == LC_LBL_LABEL_WRITE);
      shadow_commit_q <= cfg_commit && (cfg_op_q == LC_LBL_SHADOW_WRITE);
      tag_read_done_q <= cfg_commit && (cfg_op_q == LC_LBL_TAG_READ);
      if (cfg_accept) cfg_busy_q <= 1'b1;
      else if ((cfg_commit && (cfg_op_q != LC_LBL_TAG_READ)) || tag_read_done_q) cfg_busy_q <= 1'b0;
    end
  end

  // The write data is zero until the first request, so the sweep can use it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_wdata_q <= '0;
    end else if (cfg_accept) begin
      cfg_wdata_q <= cfg_req_i.wdata;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_accept) begin
      cfg_op_q        <= cfg_req_i.op;
      cfg_index_q     <= cfg_req_i.index;
      cfg_requester_q <= cfg_partition.valid ? cfg_partition.label_index : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_rdata_q <= '0;
      cfg_allow_q <= 1'b0;
    end else if (cfg_stage1_q) begin
      cfg_rdata_q <= '0;
      cfg_allow_q <= 1'b0;
    end else if (cfg_stage2_q) begin
      if (cfg_label_read) begin
        cfg_rdata_q <= {shadow_label, page_label};
      end
      if (cfg_op_q == LC_LBL_CFG_CHECK)
        cfg_allow_q <= lc_label_pkg::may_write(page_label, requester_label);
    end
  end

  // A tag read answers in the cycle after its read
  assign cfg_rsp_valid_o = (cfg_commit && (cfg_op_q != LC_LBL_TAG_READ)) || tag_read_done_q;
  assign cfg_rsp_rdata_o = tag_read_done_q ? tag_rdata : cfg_rdata_q;
  assign cfg_rsp_allow_o = cfg_allow_q;

  // Tag store port
  //
  // The port of cycle t is registered at the end of t-1, so the macros see
  // only flops. Its user is known a cycle ahead: the sweep, a configuration
  // access in the next configuration cycle (turn cycle 3, or a held cycle,
  // which run_next_i announces), or the check the home announces on
  // check_ahead_i. A check that is announced but not started costs a read and
  // nothing else. A configuration write may be repeated in the configuration
  // cycles after its commit, which no check can see.
  logic [TurnCycleWidth-1:0] next_turn_cycle;
  logic next_reserved;
  logic [TagAddrWidth-1:0] ahead_word;
  logic next_req;
  logic next_we;
  logic next_apply;
  logic [TagAddrWidth-1:0] next_word;
  logic apply_write_q;
  logic [TagWordWidth-1:0] tag_wdata_q;
  logic [TagBanks-1:0] bank_req_q;
  logic [TagBanks-1:0] bank_we_q;
  logic [TagBanks-1:0][TagBankAddrWidth-1:0] bank_addr_q;
  logic [TagBanks-1:0][TagWordWidth-1:0] bank_rdata;
  logic [TagBankWidth-1:0] read_bank_q;

  function automatic logic [TagBankWidth-1:0] bank_of(input logic [TagAddrWidth-1:0] word);
    return TagBankWidth'(word >> TagBankAddrWidth);
  endfunction

  assign next_turn_cycle = time_i.run ? time_i.turn_cycle + 1'b1 : time_i.turn_cycle;
  assign next_reserved = !run_next_i || (next_turn_cycle == TurnCycleWidth'(ReservedCycle));
  assign ahead_word = check_ahead_i.line[LineOffsetWidth-PageWidth+TagByteWidth+:TagAddrWidth];

  always_comb begin
    next_req   = 1'b0;
    next_we    = 1'b0;
    next_apply = 1'b0;
    next_word  = ahead_word;
    if (!init_done_q) begin
      next_req  = sweep_index_q != TagAddrWidth'(TagWords - 1);
      next_we   = 1'b1;
      next_word = sweep_index_q + 1'b1;
    end else if (cfg_busy_q && !cfg_stage1_q && next_reserved &&
                 ((cfg_op_q == LC_LBL_TAG_WRITE) || (cfg_op_q == LC_LBL_TAG_READ))) begin
      next_req  = 1'b1;
      next_we   = cfg_op_q == LC_LBL_TAG_WRITE;
      next_word = cfg_index_q[TagAddrWidth-1:0];
    end else if (apply_valid_i && !apply_write_q && next_reserved) begin
      next_req   = 1'b1;
      next_we    = 1'b1;
      next_apply = 1'b1;
      next_word  = apply_i.index[TagAddrWidth-1:0];
    end else if (check_ahead_valid_i) begin
      next_req = 1'b1;
    end
  end

  // A recall's new word goes into the tag store like a configuration write.
  // The write data is registered with the port, and it stays zero through the
  // sweep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_write_q <= 1'b0;
      tag_wdata_q   <= '0;
    end else begin
      apply_write_q <= next_apply;
      if (next_req) tag_wdata_q <= next_apply ? apply_i.wdata : cfg_wdata_q;
    end
  end

  assign apply_done_o = apply_write_q;

  // The sweep writes word 0 in the first cycle after reset
  for (genvar b = 0; b < TagBanks; b++) begin : g_tag_bank
    logic hit;

    assign hit = next_req && (bank_of(next_word) == TagBankWidth'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_req_q[b]  <= b == 0;
        bank_we_q[b]   <= 1'b1;
        bank_addr_q[b] <= '0;
      end else begin
        bank_req_q[b] <= hit;
        if (hit) begin
          bank_we_q[b]   <= next_we;
          bank_addr_q[b] <= next_word[TagBankAddrWidth-1:0];
        end
      end
    end

    lc_ram_1rw #(
        .Depth(TagBankWords),
        .Width(TagWordWidth)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .req_i  (bank_req_q[b]),
        .we_i   (bank_we_q[b]),
        .addr_i (bank_addr_q[b]),
        .wdata_i(tag_wdata_q),
        .rdata_o(bank_rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= '0;
    end else begin
      for (int b = 0; b < TagBanks; b++) begin
        if (bank_req_q[b] && !bank_we_q[b]) read_bank_q <= TagBankWidth'(b);
      end
    end
  end

  assign tag_rdata = bank_rdata[read_bank_q];

  // Label table, active and shadow banks
  logic copy_busy;

  lc_label_table #(
      .LabelEntries(LabelEntries)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sweep_i          (sweep_label),
      .sweep_index_i    (sweep_index_q[LabelAddrWidth-1:0]),
      .check_i          (stage1_valid_q),
      .check_page_i     (stage1_tag[LabelAddrWidth-1:0]),
      .check_requester_i(stage1_requester_q[LabelAddrWidth-1:0]),
      .cfg_stage1_i     (cfg_stage1_q),
      .cfg_op_i         (cfg_op_q),
      .cfg_index_i      (cfg_index_q[LabelAddrWidth-1:0]),
      .cfg_wdata_i      (cfg_wdata_q[LabelWidth-1:0]),
      .cfg_requester_i  (cfg_requester_q[LabelAddrWidth-1:0]),
      .cfg_label_i      (tables_i.cfg_label[LabelAddrWidth-1:0]),
      .label_commit_i   (label_commit_q),
      .shadow_commit_i  (shadow_commit_q),
      .swap_i           (label_swap_i),
      .page_label_o     (page_label),
      .requester_label_o(requester_label),
      .shadow_label_o   (shadow_label),
      .copy_busy_o      (copy_busy)
  );

  assign label_copy_busy_o = copy_busy;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  // Checks only after the sweep and never in the reserved cycle
  a_check_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_valid_i |-> init_done_q)
  else $error("lc_label: check during the initialization sweep");

  a_check_not_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid_i |-> time_i.run && (time_i.turn_cycle != TurnCycleWidth'(ReservedCycle)))
  else $error("lc_label: check in the configuration cycle");

  // Fixed latency
  a_result_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid_i |-> ##LabelLatency result_valid_o)
  else $error("lc_label: result not exactly LabelLatency cycles after its check");

  a_result_has_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> $past(
      check_valid_i, LabelLatency
  ))
  else $error("lc_label: result without a check");

  // The registered tag port carries the access of its cycle
  logic [TagAddrWidth-1:0] check_word;
  logic [TagBankWidth-1:0] check_bank;
  logic [TagBankWidth-1:0] cfg_bank;
  logic [TagBankWidth-1:0] sweep_bank;

  assign check_word = check_page[TagByteWidth+:TagAddrWidth];
  assign check_bank = bank_of(check_word);
  assign cfg_bank   = bank_of(cfg_index_q[TagAddrWidth-1:0]);
  assign sweep_bank = bank_of(sweep_index_q);

  a_tag_port_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid_i |-> bank_req_q[check_bank] && !bank_we_q[check_bank] &&
      (bank_addr_q[check_bank] == check_word[TagBankAddrWidth-1:0]))
  else $error("lc_label: tag port not set up for the check");

  a_tag_port_cfg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_commit && ((cfg_op_q == LC_LBL_TAG_WRITE) || (cfg_op_q == LC_LBL_TAG_READ)) |->
      bank_req_q[cfg_bank] && (bank_we_q[cfg_bank] == (cfg_op_q == LC_LBL_TAG_WRITE)) &&
      (bank_addr_q[cfg_bank] == cfg_index_q[TagBankAddrWidth-1:0]))
  else $error("lc_label: tag port not set up for the configuration access");

  a_tag_port_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_q |-> bank_req_q[sweep_bank] && bank_we_q[sweep_bank] &&
      (bank_addr_q[sweep_bank] == sweep_index_q[TagBankAddrWidth-1:0]))
  else $error("lc_label: tag port not set up for the sweep");

  a_tag_port_one_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(bank_req_q))
  else $error("lc_label: two tag banks in one cycle");

  // Port users never meet
  a_tag_port_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid_i |-> !(cfg_commit || cfg_accept))
  else $error("lc_label: check meets a configuration tag access");


  // In a calendar hold the commit can follow its reads by one cycle
  a_commit_after_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_accept |-> ##1 !cfg_commit ##1 !cfg_commit)
  else $error("lc_label: configuration response before its reads completed");

  a_cfg_response_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rsp_valid_o |-> ##1 !cfg_rsp_valid_o)
  else $error("lc_label: configuration response longer than one cycle");

  a_init_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_done_q |=> init_done_q)
  else $error("lc_label: init_done fell");

  a_swap_between_checks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      label_swap_i |-> !check_valid_i && init_done_q && !copy_busy)
  else $error("lc_label: label tables switched during a check, a copy or an access");

  a_apply_is_tag_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply_valid_i |-> apply_i.op == LC_LBL_TAG_WRITE)
  else $error("lc_label: recall apply that is not a tag write");

  // A recall's word is written once, in a configuration cycle
  a_apply_in_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_write_q |-> reserved_cycle)
  else $error("lc_label: recall word written outside a configuration cycle");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
