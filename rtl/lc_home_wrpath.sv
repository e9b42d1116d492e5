// Home write path to memory
//
// A write started in turn cycle 1 reads its line from a queue RAM, waits two
// cycles in the pipeline and issues its AW and four W beats from the third
// cycle, when its label result arrives, so a denied write goes out with every
// strobe low. The line is copied into stage 2 in the cycle after the read,
// the only cycle in which the RAM output is defined. Each domain keeps its
// writes in issue order until their B responses, which come back in that
// order because the AXI ID is the domain. If the memory drops a ready, the
// transfer and the write behind it are held and the home starts no further
// write until they have moved on.

module lc_home_wrpath
  import lc_pkg::*;
  import lc_home_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter int unsigned MaxOutstanding = 16,
    localparam int unsigned NumDomains = Cfg.num_domains
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 session_reset_i,
    // verilator lint_off UNUSEDSIGNAL
    // MEM_BASE is 256 MiB aligned, so its low bits are zero.
    input logic [AddrWidth-1:0] mem_base_i,
    // verilator lint_on UNUSEDSIGNAL

    // Write started
    input  logic                              start_i,
    input  domain_t                           start_domain_i,
    input  logic                              start_remote_i,
    input  tracker_t                          start_tracker_i,
    input  line_offset_t                      start_line_i,
    input  logic             [           2:0] start_prot_i,
    input  lc_home_wr_kind_e                  start_kind_i,
    output logic                              ready_o,
    output logic             [NumDomains-1:0] room_o,

    // Line and mask, valid only in the cycle after the start
    input logic [WriteEntryWidth-1:0] local_line_i,
    input logic [WriteEntryWidth-1:0] remote_line_i,
    input logic [WriteEntryWidth-1:0] coh_line_i,

    // Label result of a write
    input logic    result_i,
    input domain_t result_domain_i,
    input logic    result_allow_i,

    // Memory write channels
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [MemIdWidth-1:0] m_axi_awid_o,
    output logic [ AddrWidth-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    output logic [ DataWidth-1:0] m_axi_wdata_o,
    output logic [ StrbWidth-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    input  logic                  m_axi_bvalid_i,
    input  logic [MemIdWidth-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,

    // Completed writes
    output logic             done_valid_o,
    output domain_t          done_domain_o,
    output logic             done_remote_o,
    output lc_home_done_t    done_o,
    output lc_home_wr_kind_e done_kind_o
);

  localparam int unsigned EntryIndexWidth = $clog2(MaxOutstanding);
  localparam int unsigned CountWidth = $clog2(MaxOutstanding + 1);
  localparam int unsigned BeatCountWidth = $clog2(LineBeats);
  localparam int unsigned WindowBaseBit = WindowOffsetWidth;
  localparam logic [7:0] BurstLength = 8'(LineBeats - 1);
  localparam logic [2:0] BurstSize = 3'($clog2(StrbWidth));

  // Pipeline, two cycles between start and issue
  logic stage1_valid_q;
  logic stage2_valid_q;
  domain_t stage1_domain_q;
  domain_t stage2_domain_q;
  logic stage1_remote_q;
  lc_home_wr_kind_e stage1_kind_q;
  line_offset_t stage1_line_q;
  line_offset_t stage2_line_q;
  logic [2:0] stage1_prot_q;
  logic [2:0] stage2_prot_q;
  logic [WriteEntryWidth-1:0] stage2_entry_q;
  logic stage2_allow_q;
  logic stage2_allow_known_q;

  // Issue stage
  logic aw_pending_q;
  domain_t aw_domain_q;
  line_offset_t aw_line_q;
  logic [2:0] aw_prot_q;
  logic w_active_q;
  logic [BeatCountWidth-1:0] w_beat_q;
  line_data_t w_data_q;
  line_mask_t w_mask_q;
  logic w_allow_q;
  logic w_allow_known_q;

  logic aw_free;
  logic w_free;
  logic issue;
  logic result_to_issue;
  logic result_to_stage2;
  logic w_allow;

  assign aw_free = !aw_pending_q || m_axi_awready_i;
  assign w_free = !w_active_q || (m_axi_wready_i && (w_beat_q == BeatCountWidth'(LineBeats - 1)));
  assign issue = stage2_valid_q && aw_free && w_free;

  // Exactly one write waits for its label result at a time
  assign result_to_issue = result_i && (aw_pending_q || w_active_q) && !w_allow_known_q;
  assign result_to_stage2 = result_i && !result_to_issue;
  assign w_allow = w_allow_known_q ? w_allow_q : result_allow_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q       <= 1'b0;
      stage2_valid_q       <= 1'b0;
      stage2_allow_q       <= 1'b0;
      stage2_allow_known_q <= 1'b0;
      aw_pending_q         <= 1'b0;
      w_active_q           <= 1'b0;
      w_beat_q             <= '0;
      w_allow_q            <= 1'b0;
      w_allow_known_q      <= 1'b0;
    end else begin
      stage1_valid_q <= start_i;
      if (stage1_valid_q) begin
        stage2_valid_q       <= 1'b1;
        stage2_allow_known_q <= 1'b0;
      end else if (issue) begin
        stage2_valid_q <= 1'b0;
      end
      if (result_to_stage2) begin
        stage2_allow_q       <= result_allow_i;
        stage2_allow_known_q <= 1'b1;
      end

      if (m_axi_awready_i) aw_pending_q <= 1'b0;
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (m_axi_wlast_o) w_active_q <= 1'b0;
      end
      if (result_to_issue) begin
        w_allow_q       <= result_allow_i;
        w_allow_known_q <= 1'b1;
      end

      if (issue) begin
        aw_pending_q    <= 1'b1;
        w_active_q      <= 1'b1;
        w_beat_q        <= '0;
        w_allow_q       <= result_to_stage2 ? result_allow_i : stage2_allow_q;
        w_allow_known_q <= result_to_stage2 || stage2_allow_known_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      stage1_domain_q <= start_domain_i;
      stage1_remote_q <= start_remote_i;
      stage1_line_q   <= start_line_i;
      stage1_prot_q   <= start_prot_i;
      stage1_kind_q   <= start_kind_i;
    end
    if (stage1_valid_q) begin
      stage2_domain_q <= stage1_domain_q;
      stage2_line_q   <= stage1_line_q;
      stage2_prot_q   <= stage1_prot_q;
      if (stage1_kind_q inside {LC_HOME_WR_LOCAL_WB, LC_HOME_WR_DIRTY, LC_HOME_WR_ORPHAN}) begin
        stage2_entry_q <= coh_line_i;
      end else begin
        stage2_entry_q <= stage1_remote_q ? remote_line_i : local_line_i;
      end
    end
    if (issue) begin
      aw_domain_q <= stage2_domain_q;
      aw_line_q   <= stage2_line_q;
      aw_prot_q   <= stage2_prot_q;
      w_data_q    <= stage2_entry_q[LineWidth-1:0];
      w_mask_q    <= stage2_entry_q[LineWidth+:LineBytes];
    end else if (m_axi_wvalid_o && m_axi_wready_i) begin
      w_data_q <= w_data_q >> DataWidth;
      w_mask_q <= w_mask_q >> StrbWidth;
    end
  end

  // A new write may start only when nothing waits between start and issue
  assign ready_o = !stage1_valid_q && !stage2_valid_q;

  // Memory write channels
  assign m_axi_awvalid_o = aw_pending_q;
  assign m_axi_awid_o = MemIdWidth'(aw_domain_q);
  assign m_axi_awaddr_o = {
    mem_base_i[AddrWidth-1:WindowBaseBit], aw_line_q, {(WindowBaseBit - LineOffsetWidth) {1'b0}}
  };
  assign m_axi_awlen_o = BurstLength;
  assign m_axi_awsize_o = BurstSize;
  assign m_axi_awburst_o = LC_BURST_INCR;
  assign m_axi_awprot_o = aw_prot_q;

  assign m_axi_wvalid_o = w_active_q;
  assign m_axi_wdata_o = w_data_q[DataWidth-1:0];
  assign m_axi_wstrb_o = w_allow ? w_mask_q[StrbWidth-1:0] : '0;
  assign m_axi_wlast_o = (w_beat_q == BeatCountWidth'(LineBeats - 1));

  // Outstanding writes per domain, in issue order
  logic [NumDomains-1:0][MaxOutstanding-1:0] entry_remote_q;
  logic [NumDomains-1:0][MaxOutstanding-1:0] entry_allow_q;
  logic [NumDomains-1:0][MaxOutstanding-1:0] entry_stale_q;
  tracker_t [NumDomains-1:0][MaxOutstanding-1:0] entry_tracker_q;
  lc_home_wr_kind_e [NumDomains-1:0][MaxOutstanding-1:0] entry_kind_q;
  logic [NumDomains-1:0][MaxOutstanding-1:0] entry_plain_remote;
  logic [NumDomains-1:0][EntryIndexWidth-1:0] head_q;
  logic [NumDomains-1:0][EntryIndexWidth-1:0] tail_q;
  logic [NumDomains-1:0][CountWidth-1:0] count_q;

  // Registered B channel
  logic b_valid_q;
  logic [MemIdWidth-1:0] b_id_q;
  logic [1:0] b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_id_q    <= '0;
      b_resp_q  <= '0;
    end else begin
      b_valid_q <= m_axi_bvalid_i;
      if (m_axi_bvalid_i) begin
        b_id_q   <= m_axi_bid_i;
        b_resp_q <= m_axi_bresp_i;
      end
    end
  end

  domain_t b_domain;
  logic [EntryIndexWidth-1:0] b_slot;
  logic b_remote;
  logic b_stale;
  logic [EntryIndexWidth-1:0] result_slot;

  assign b_domain = b_id_q[DomainWidth-1:0];
  assign b_slot = head_q[b_domain];
  assign b_remote = entry_remote_q[b_domain][b_slot];
  assign b_stale = entry_stale_q[b_domain][b_slot] ||
      (entry_plain_remote[b_domain][b_slot] && session_reset_i);

  // Coherent writes survive a new session
  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      for (int e = 0; e < MaxOutstanding; e++) begin
        entry_plain_remote[d][e] = entry_remote_q[d][e] && (entry_kind_q[d][e] == LC_HOME_WR_PLAIN);
      end
    end
  end
  assign result_slot = tail_q[result_domain_i] - 1'b1;

  logic [NumDomains-1:0] domain_push;
  logic [NumDomains-1:0] domain_pop;

  always_comb begin
    for (int d = 0; d < NumDomains; d++) begin
      domain_push[d] = start_i && (start_domain_i == domain_t'(d));
      domain_pop[d]  = b_valid_q && (b_domain == domain_t'(d));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      entry_stale_q <= '0;
      entry_allow_q <= '0;
    end else begin
      for (int d = 0; d < NumDomains; d++) begin
        if (session_reset_i) entry_stale_q[d] <= entry_stale_q[d] | entry_plain_remote[d];
        if (domain_push[d]) begin
          tail_q[d] <= tail_q[d] + 1'b1;
          entry_stale_q[d][tail_q[d]] <= 1'b0;
          entry_allow_q[d][tail_q[d]] <= 1'b0;
        end
        if (domain_pop[d]) head_q[d] <= head_q[d] + 1'b1;
        count_q[d] <= count_q[d] + CountWidth'(domain_push[d]) - CountWidth'(domain_pop[d]);
      end
      if (result_i) entry_allow_q[result_domain_i][result_slot] <= result_allow_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      entry_remote_q[start_domain_i][tail_q[start_domain_i]]  <= start_remote_i;
      entry_tracker_q[start_domain_i][tail_q[start_domain_i]] <= start_tracker_i;
      entry_kind_q[start_domain_i][tail_q[start_domain_i]]    <= start_kind_i;
    end
  end

  for (genvar d = 0; d < NumDomains; d++) begin : g_room
    assign room_o[d] = (count_q[d] != CountWidth'(MaxOutstanding));
  end

  // Completion
  assign done_valid_o  = b_valid_q && !b_stale;
  assign done_domain_o = b_domain;
  assign done_remote_o = b_remote;
  assign done_kind_o   = entry_kind_q[b_domain][b_slot];
  always_comb begin
    done_o = '0;
    done_o.tracker = entry_tracker_q[b_domain][b_slot];
    done_o.resp    = (!entry_allow_q[b_domain][b_slot] || (b_resp_q != LC_RESP_OKAY)) ?
        LC_RESP_SLVERR : LC_RESP_OKAY;
  end

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  // Memory ready rules
  a_awready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid_o |-> m_axi_awready_i)
  else $error("lc_home_wrpath: memory dropped AWREADY");

  a_wready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid_o |-> m_axi_wready_i)
  else $error("lc_home_wrpath: memory dropped WREADY");

  // Issue timing with a well-behaved memory
  a_issue_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> ##LabelLatency m_axi_awvalid_o && m_axi_wvalid_o && (w_beat_q == '0))
  else $error("lc_home_wrpath: AW and W not LabelLatency cycles after the write started");

  a_four_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_awvalid_o && m_axi_awready_i && m_axi_wready_i |->
          m_axi_wvalid_o && !m_axi_wlast_o ##1
          m_axi_wvalid_o && !m_axi_wlast_o ##1
          m_axi_wvalid_o && !m_axi_wlast_o ##1
          m_axi_wvalid_o && m_axi_wlast_o)
  else $error("lc_home_wrpath: W beats not four consecutive after AW");

  a_allow_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axi_wvalid_o && !w_allow_known_q |-> result_to_issue)
  else $error("lc_home_wrpath: W beat before its label result");

  a_result_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_to_stage2 |-> stage2_valid_q && !stage2_allow_known_q)
  else $error("lc_home_wrpath: label result with no write waiting for it");

  a_result_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_i |-> (count_q[result_domain_i] != '0) && !start_i)
  else $error("lc_home_wrpath: label result with no outstanding write");

  // Outstanding bound and B matching
  a_outstanding_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> room_o[start_domain_i])
  else $error("lc_home_wrpath: more than MaxOutstanding writes of one domain");

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q |-> ({1'b0, b_id_q} < (MemIdWidth + 1)'(NumDomains)) && (count_q[b_domain] != '0))
  else $error("lc_home_wrpath: B response with no write outstanding");

  a_start_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> ready_o)
  else $error("lc_home_wrpath: write started while the pipeline is held");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
