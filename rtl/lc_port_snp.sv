// Snoops of the cluster for the local home and for the peer's home
//
// Snoops from lc_home and from the link wait in queues per domain and are
// presented in the domain's rotation cycle, a link snoop only once the cluster
// has taken every earlier grant from the peer. A snoop the cluster does not take
// at once stays on the channel until it does, and everything after it waits.
// The answer pipeline starts in the cycle the snoop is taken, so the cluster's
// answer is used at the snoop bound counted from there and goes to lc_home
// exactly SnoopAnswerDelay cycles after the take, or to lc_trk with the count of
// write-backs and evicts issued before it. Probes never reach the cluster and
// are answered as misses.

module lc_port_snp
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type snp_t = lc_snp_t,
    parameter type snp_rsp_t = lc_snp_rsp_t,
    parameter type home_snp_t = lc_home_snp_t,
    parameter type home_snp_rsp_t = lc_home_snp_rsp_t,
    parameter type coh_line_req_t = lc_coh_line_req_t
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the turn cycle, run and the window base are read
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t   time_i,
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Snoops from lc_home and their answers
    input  logic          home_snp_valid_i,
    input  home_snp_t     home_snp_i,
    output logic          home_snp_rsp_valid_o,
    output home_snp_rsp_t home_snp_rsp_o,

    // Snoops from the link, with the grants that arrived before them, and
    // the grants the cluster has taken so far, per domain
    input logic                            link_snp_valid_i,
    input home_snp_t                       link_snp_i,
    input logic      [           7:0]      link_snp_grants_i,
    input logic      [MaxDomains-1:0][7:0] grants_delivered_i,

    // Releases a link answer waits for, looked up by line when it is taken
    output domain_t            release_domain_o,
    output line_offset_t       release_line_o,
    input  logic         [7:0] release_count_i,

    // Answers to the link, offered in the domain's rotation cycle and taken
    // by lc_trk whenever offered
    output logic          [MaxDomains-1:0] answer_cand_o,
    input  logic                           answer_take_i,
    output coh_line_req_t                  answer_o,

    // Snoops to the cluster
    output logic     coh_snp_valid_o,
    input  logic     coh_snp_ready_i,
    output snp_t     coh_snp_o,
    input  logic     coh_snp_rsp_valid_i,
    input  snp_rsp_t coh_snp_rsp_i,

    // Stall report
    output logic      fault_valid_o,
    output lc_fault_t fault_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned SnoopAnswerDelay = Cfg.snoop_bound + SnoopAnswerSlack;
  localparam int unsigned QueueDepth = LocalSnoopLimit;
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned SerialWidth = CohTagWidth - DomainWidth;
  localparam int unsigned LinkDepth = PeerSnoopLimit;
  localparam int unsigned LinkPtrWidth = $clog2(LinkDepth);
  localparam int unsigned LinkCountWidth = $clog2(LinkDepth + 1);

  // A domain issues at most one snoop every four cycles and each entry is
  // held for SnoopAnswerDelay cycles, or until its link answer has left a
  // few cycles after the bound, so 16 entries are never all in use
  localparam int unsigned Entries = 16;
  localparam int unsigned EntryWidth = $clog2(Entries);

  typedef logic [SerialWidth-1:0] serial_t;
  typedef logic [EntryWidth-1:0] entry_index_t;

  typedef struct packed {
    lc_home_snp_op_e op;
    line_offset_t    line;
    htn_field_t      htn;
    logic [7:0]      grants;
  } queued_t;

  typedef struct packed {
    logic         busy;
    logic         open;
    logic         link;
    logic         probe;
    logic         shared;
    line_offset_t line;
    serial_t      serial;
    htn_field_t   htn;
    logic         answered;
    logic         hit;
    logic         dirty;
  } entry_t;

  typedef struct packed {
    logic         valid;
    domain_t      domain;
    entry_index_t index;
  } stage_t;

  typedef struct packed {
    entry_index_t index;
    htn_field_t   htn;
    lc_answer_e   kind;
    logic         probe;
    logic         shared;
    line_offset_t line;
    logic [7:0]   releases;
  } link_answer_t;

  // Link answers wait here for the domain's rotation cycle. One arrives per
  // domain every four cycles at most and leaves in the next rotation cycle.
  localparam int unsigned AnswerDepth = 4;
  localparam int unsigned AnswerPtrWidth = $clog2(AnswerDepth);

  // Offer in the rotation cycle of the domain
  domain_t issue_domain;
  logic [MaxDomains-1:0] issue;
  logic [MaxDomains-1:0] issue_link;
  queued_t [MaxDomains-1:0] issue_item;
  serial_t [MaxDomains-1:0] next_serial;
  logic issue_now;
  logic issue_probe;
  // The home transaction number and grant count go to the entry, not to the cluster
  /* verilator lint_off UNUSEDSIGNAL */
  queued_t issue_head;
  /* verilator lint_on UNUSEDSIGNAL */

  // Snoop held on the channel
  logic held_q;
  domain_t held_domain_q;
  logic held_link_q;
  snp_t held_snp_q;
  snp_t offer_snp;

  // Take: the cluster has the snoop, or a probe starts, and the entry opens
  logic fire;
  domain_t fire_domain;
  logic [MaxDomains-1:0] fire_at;
  logic [MaxDomains-1:0] fire_link;
  queued_t [MaxDomains-1:0] fire_item;

  assign issue_domain = time_i.turn_cycle;
  assign issue_now = !held_q && issue[issue_domain];
  assign issue_head = issue_item[issue_domain];
  assign issue_probe = issue_head.op == LC_HOME_SNP_PROBE;

  // A probe needs no channel, but it waits behind a held snoop so that no two
  // entries open in one cycle
  assign fire = held_q ? coh_snp_ready_i : issue_now && (issue_probe || coh_snp_ready_i);
  assign fire_domain = held_q ? held_domain_q : issue_domain;

  for (genvar d = 0; d < MaxDomains; d++) begin : g_fire
    assign fire_at[d]   = fire && fire_domain == domain_t'(d);
    assign fire_link[d] = held_q ? held_link_q : issue_link[d];
  end

  // Answer pipeline, stage k is k + 1 cycles after issue
  stage_t pipe_q[SnoopAnswerDelay];
  stage_t close_stage;
  stage_t link_stage;
  stage_t read_stage;
  stage_t answer_stage;

  assign close_stage  = pipe_q[Cfg.snoop_bound-1];
  assign link_stage   = pipe_q[Cfg.snoop_bound+2];
  assign read_stage   = pipe_q[SnoopAnswerDelay-2];
  assign answer_stage = pipe_q[SnoopAnswerDelay-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < SnoopAnswerDelay; k++) pipe_q[k] <= '0;
    end else begin
      pipe_q[0].valid  <= fire;
      pipe_q[0].domain <= fire_domain;
      pipe_q[0].index  <= entry_index_t'(next_serial[fire_domain]);
      for (int k = 1; k < SnoopAnswerDelay; k++) pipe_q[k] <= pipe_q[k-1];
    end
  end

  // Cluster answers
  domain_t answer_domain;
  entry_index_t answer_index;
  serial_t answer_serial;

  assign answer_domain = coh_snp_rsp_i.id[CohTagWidth-1-:DomainWidth];
  assign answer_index  = entry_index_t'(coh_snp_rsp_i.id);
  assign answer_serial = serial_t'(coh_snp_rsp_i.id);

  entry_t [MaxDomains-1:0][Entries-1:0] entry_q;
  logic answer_match;
  logic dirty_write;

  assign answer_match = coh_snp_rsp_valid_i && 32'(answer_domain) < NumDomains &&
      entry_q[answer_domain][answer_index].open && !entry_q[answer_domain][answer_index].probe &&
      !entry_q[answer_domain][answer_index].answered &&
      entry_q[answer_domain][answer_index].serial == answer_serial;
  assign dirty_write = answer_match && coh_snp_rsp_i.hit && coh_snp_rsp_i.dirty;

  assign release_domain_o = link_stage.domain;
  assign release_line_o = entry_q[link_stage.domain][link_stage.index].line;

  // Link answers
  domain_t rotation_next;
  logic [MaxDomains-1:0] link_answer_nonempty;
  link_answer_t [MaxDomains-1:0] link_answer_head;
  logic link_read_ok_q;
  domain_t link_read_domain_q;
  line_data_t link_rdata;

  assign rotation_next = issue_domain + 1'b1;

  for (genvar d = 0; d < MaxDomains; d++) begin : g_domain
    if (d < NumDomains) begin : g_used
      queued_t home_q[QueueDepth];
      logic [QueuePtrWidth-1:0] home_write_q;
      logic [QueuePtrWidth-1:0] home_read_q;
      logic [QueueCountWidth-1:0] home_fill_q;
      queued_t link_q[LinkDepth];
      logic [LinkPtrWidth-1:0] link_write_q;
      logic [LinkPtrWidth-1:0] link_read_q;
      logic [LinkCountWidth-1:0] link_fill_q;
      link_answer_t answer_q[AnswerDepth];
      logic [AnswerPtrWidth-1:0] answer_write_q;
      logic [AnswerPtrWidth-1:0] answer_read_q;
      logic [AnswerPtrWidth:0] answer_fill_q;
      logic prefer_link_q;
      serial_t serial_q;
      entry_t [Entries-1:0] table_q;
      logic home_push;
      logic link_push;
      logic home_ready;
      logic link_ready;
      logic [7:0] grants_behind;
      logic answer_push;
      logic answer_pop;
      // Only the number and the answer of the entry are read here
      /* verilator lint_off UNUSEDSIGNAL */
      entry_t link_entry;
      /* verilator lint_on UNUSEDSIGNAL */

      assign home_push = home_snp_valid_i && home_snp_i.domain == domain_t'(d);
      assign link_push = link_snp_valid_i && link_snp_i.domain == domain_t'(d);
      assign home_ready = home_fill_q != '0;

      // A link snoop waits until the grants that arrived before it are taken
      assign grants_behind = link_q[link_read_q].grants - grants_delivered_i[d];
      assign link_ready = link_fill_q != '0 && (grants_behind == '0 || grants_behind[7]);

      assign issue[d] = time_i.run && issue_domain == domain_t'(d) && (home_ready || link_ready);
      assign issue_link[d] = link_ready && (!home_ready || prefer_link_q);
      assign issue_item[d] = issue_link[d] ? link_q[link_read_q] : home_q[home_read_q];
      assign fire_item[d] = fire_link[d] ? link_q[link_read_q] : home_q[home_read_q];
      assign next_serial[d] = serial_q;
      assign entry_q[d] = table_q;

      assign link_entry = table_q[link_stage.index];
      assign answer_push = link_stage.valid && link_stage.domain == domain_t'(d) && link_entry.link;
      assign answer_pop = answer_take_i && issue_domain == domain_t'(d);
      assign link_answer_nonempty[d] = answer_fill_q != '0;
      assign link_answer_head[d] = answer_q[answer_read_q];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int i = 0; i < QueueDepth; i++) home_q[i] <= '0;
          for (int i = 0; i < LinkDepth; i++) link_q[i] <= '0;
          for (int i = 0; i < AnswerDepth; i++) answer_q[i] <= '0;
          home_write_q   <= '0;
          home_read_q    <= '0;
          home_fill_q    <= '0;
          link_write_q   <= '0;
          link_read_q    <= '0;
          link_fill_q    <= '0;
          answer_write_q <= '0;
          answer_read_q  <= '0;
          answer_fill_q  <= '0;
          prefer_link_q  <= 1'b0;
          serial_q       <= '0;
        end else begin
          if (home_push) begin
            home_q[home_write_q] <= '{
                op: home_snp_i.op,
                line: home_snp_i.line,
                htn: home_snp_i.htn,
                grants: '0
            };
            home_write_q <= home_write_q + 1'b1;
          end
          if (link_push) begin
            link_q[link_write_q] <= '{
                op: link_snp_i.op,
                line: link_snp_i.line,
                htn: link_snp_i.htn,
                grants: link_snp_grants_i
            };
            link_write_q <= link_write_q + 1'b1;
          end
          if (fire_at[d] && !fire_link[d]) home_read_q <= home_read_q + 1'b1;
          if (fire_at[d] && fire_link[d]) link_read_q <= link_read_q + 1'b1;
          if (home_push && !(fire_at[d] && !fire_link[d])) home_fill_q <= home_fill_q + 1'b1;
          else if (!home_push && fire_at[d] && !fire_link[d]) home_fill_q <= home_fill_q - 1'b1;
          if (link_push && !(fire_at[d] && fire_link[d])) link_fill_q <= link_fill_q + 1'b1;
          else if (!link_push && fire_at[d] && fire_link[d]) link_fill_q <= link_fill_q - 1'b1;
          if (fire_at[d]) begin
            serial_q <= serial_q + 1'b1;
            if (home_ready && link_ready) prefer_link_q <= !fire_link[d];
          end

          if (answer_push) begin
            answer_q[answer_write_q].index <= link_stage.index;
            answer_q[answer_write_q].htn <= link_entry.htn;
            answer_q[answer_write_q].probe <= link_entry.probe;
            answer_q[answer_write_q].shared <= link_entry.shared;
            answer_q[answer_write_q].line <= link_entry.line;
            answer_q[answer_write_q].releases <= release_count_i;
            if (!link_entry.hit) answer_q[answer_write_q].kind <= LC_ANSWER_MISS;
            else if (link_entry.dirty) answer_q[answer_write_q].kind <= LC_ANSWER_DIRTY;
            else answer_q[answer_write_q].kind <= LC_ANSWER_CLEAN;
            answer_write_q <= answer_write_q + 1'b1;
          end
          if (answer_pop) answer_read_q <= answer_read_q + 1'b1;
          if (answer_push && !answer_pop) answer_fill_q <= answer_fill_q + 1'b1;
          else if (!answer_push && answer_pop) answer_fill_q <= answer_fill_q - 1'b1;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          table_q <= '0;
        end else begin
          if (fire_at[d]) begin
            table_q[entry_index_t'(serial_q)].busy <= 1'b1;
            table_q[entry_index_t'(serial_q)].open <= 1'b1;
            table_q[entry_index_t'(serial_q)].link <= fire_link[d];
            table_q[entry_index_t'(serial_q)].probe <= fire_item[d].op == LC_HOME_SNP_PROBE;
            table_q[entry_index_t'(serial_q)].shared <= fire_item[d].op == LC_HOME_SNP_SHARED;
            table_q[entry_index_t'(serial_q)].line <= fire_item[d].line;
            table_q[entry_index_t'(serial_q)].serial <= serial_q;
            table_q[entry_index_t'(serial_q)].htn <= fire_item[d].htn;
            table_q[entry_index_t'(serial_q)].answered <= 1'b0;
            table_q[entry_index_t'(serial_q)].hit <= 1'b0;
            table_q[entry_index_t'(serial_q)].dirty <= 1'b0;
          end
          if (answer_match && answer_domain == domain_t'(d)) begin
            table_q[answer_index].answered <= 1'b1;
            table_q[answer_index].hit <= coh_snp_rsp_i.hit;
            table_q[answer_index].dirty <= coh_snp_rsp_i.hit && coh_snp_rsp_i.dirty;
          end
          if (close_stage.valid && close_stage.domain == domain_t'(d))
            table_q[close_stage.index].open <= 1'b0;
          if (answer_stage.valid && answer_stage.domain == domain_t'(d) &&
              !table_q[answer_stage.index].link)
            table_q[answer_stage.index].busy <= 1'b0;
          if (answer_pop) table_q[answer_q[answer_read_q].index].busy <= 1'b0;
        end
      end

`ifndef SYNTHESIS
      a_home_queue_room :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          home_push |-> home_fill_q < QueueCountWidth'(QueueDepth) || (fire_at[d] && !fire_link[d]))
      else $error("lc_port_snp: more than LocalSnoopLimit home snoops queued in a domain");

      a_link_queue_room :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          link_push |-> link_fill_q < LinkCountWidth'(LinkDepth) || (fire_at[d] && fire_link[d]))
      else $error("lc_port_snp: more than PeerSnoopLimit link snoops queued in a domain");

      a_answer_queue_room :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          answer_push |-> answer_fill_q < (AnswerPtrWidth + 1)'(AnswerDepth) || answer_pop)
      else $error("lc_port_snp: link answers of a domain piled up, the calendar was held");

      a_entry_free :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          fire_at[d] |-> !table_q[entry_index_t'(serial_q)].busy)
      else $error("lc_port_snp: snoop entry reused while in use");
`endif
    end else begin : g_unused
      assign issue[d] = 1'b0;
      assign issue_link[d] = 1'b0;
      assign issue_item[d] = '0;
      assign fire_item[d] = '0;
      assign next_serial[d] = '0;
      assign entry_q[d] = '0;
      assign link_answer_nonempty[d] = 1'b0;
      assign link_answer_head[d] = '0;
    end
  end

  // Snoop to the cluster
  always_comb begin
    offer_snp = '0;
    offer_snp.op = (issue_head.op == LC_HOME_SNP_SHARED) ? LC_SNP_SHARED : LC_SNP_INV;
    offer_snp.id = {issue_domain, next_serial[issue_domain]};
    offer_snp.addr = {tables_i.window_base[AddrWidth-1:WindowOffsetWidth], issue_head.line, 6'd0};
    offer_snp.domain = issue_domain;
  end

  assign coh_snp_valid_o = held_q || (issue_now && !issue_probe);
  assign coh_snp_o = held_q ? held_snp_q : offer_snp;

  // A snoop not taken is kept in flops, so a table switch cannot change it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_domain_q <= '0;
      held_link_q <= 1'b0;
      held_snp_q <= '0;
    end else if (held_q) begin
      if (coh_snp_ready_i) held_q <= 1'b0;
    end else if (issue_now && !issue_probe && !coh_snp_ready_i) begin
      held_q <= 1'b1;
      held_domain_q <= issue_domain;
      held_link_q <= issue_link[issue_domain];
      held_snp_q <= offer_snp;
    end
  end

  // One fault per run of stall cycles, naming the held snoop
  lc_port_stall u_stall (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (coh_snp_valid_o),
      .ready_i      (coh_snp_ready_i),
      .domain_i     (coh_snp_o.domain),
      .pid_i        ('0),
      .line_i       (coh_snp_o.addr[WindowOffsetWidth-1-:LineOffsetWidth]),
      .fault_valid_o(fault_valid_o),
      .fault_o      (fault_o)
  );

  // Dirty lines, by domain and entry, one RAM for each source so that a home
  // answer and a link answer never need the same read port
  line_data_t dirty_rdata;
  logic answer_is_link;

  assign answer_is_link = entry_q[answer_domain][answer_index].link;

  lc_ram_1r1w #(
      .Depth(MaxDomains * Entries),
      .Width(LineWidth)
  ) u_dirty_lines (
      .clk_i  (clk_i),
      .we_i   (dirty_write && !answer_is_link),
      .waddr_i({answer_domain, answer_index}),
      .wdata_i(coh_snp_rsp_i.data),
      .re_i   (read_stage.valid),
      .raddr_i({read_stage.domain, read_stage.index}),
      .rdata_o(dirty_rdata)
  );

  // The link line of the next rotation domain's oldest answer is read in
  // every cycle, so it is ready when that domain's cycle comes, also after a hold
  lc_ram_1r1w #(
      .Depth(MaxDomains * Entries),
      .Width(LineWidth)
  ) u_link_lines (
      .clk_i  (clk_i),
      .we_i   (dirty_write && answer_is_link),
      .waddr_i({answer_domain, answer_index}),
      .wdata_i(coh_snp_rsp_i.data),
      .re_i   (1'b1),
      .raddr_i({rotation_next, link_answer_head[rotation_next].index}),
      .rdata_o(link_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_read_ok_q <= 1'b0;
      link_read_domain_q <= '0;
    end else begin
      link_read_ok_q <= link_answer_nonempty[rotation_next];
      link_read_domain_q <= rotation_next;
    end
  end

  for (genvar d = 0; d < MaxDomains; d++) begin : g_answer_cand
    assign answer_cand_o[d] = time_i.run && issue_domain == domain_t'(d) &&
        link_read_ok_q && link_read_domain_q == domain_t'(d);
  end

  always_comb begin
    answer_o = '0;
    answer_o.domain = issue_domain;
    answer_o.answer = 1'b1;
    answer_o.releases = link_answer_head[issue_domain].releases;
    answer_o.htn = link_answer_head[issue_domain].htn;
    answer_o.answer_kind = link_answer_head[issue_domain].kind;
    answer_o.probe = link_answer_head[issue_domain].probe;
    answer_o.shared = link_answer_head[issue_domain].shared;
    answer_o.line = link_answer_head[issue_domain].line;
    if (link_answer_head[issue_domain].kind == LC_ANSWER_DIRTY) answer_o.data = link_rdata;
  end

  // Answer to lc_home, exactly SnoopAnswerDelay cycles after issue
  // Only the number and the answer are read at the end
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t answer_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign answer_entry = entry_q[answer_stage.domain][answer_stage.index];
  assign home_snp_rsp_valid_o = answer_stage.valid && !answer_entry.link;

  always_comb begin
    home_snp_rsp_o = '0;
    home_snp_rsp_o.domain = answer_stage.domain;
    home_snp_rsp_o.htn = answer_entry.htn;
    if (!answer_entry.hit) home_snp_rsp_o.answer = LC_ANSWER_MISS;
    else if (answer_entry.dirty) home_snp_rsp_o.answer = LC_ANSWER_DIRTY;
    else home_snp_rsp_o.answer = LC_ANSWER_CLEAN;
    home_snp_rsp_o.data = (answer_entry.hit && answer_entry.dirty) ? dirty_rdata : '0;
  end

`ifndef SYNTHESIS
  // The cluster answers every snoop within the bound and only once
  a_answer_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coh_snp_rsp_valid_i |-> answer_match)
  else $error("lc_port_snp: snoop answer for no outstanding snoop, late or repeated");

  a_answer_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_stage.valid && !entry_q[close_stage.domain][close_stage.index].probe |->
      entry_q[close_stage.domain][close_stage.index].answered || answer_match &&
      answer_domain == close_stage.domain && answer_index == close_stage.index)
  else $error("lc_port_snp: no snoop answer within the snoop bound");

  a_snoop_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_snp_valid_o && !coh_snp_ready_i |=> coh_snp_valid_o && $stable(
      coh_snp_o
  ))
  else $error("lc_port_snp: snoop changed or dropped before it was taken");

  a_snoop_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_snp_valid_o && !held_q |-> time_i.run && time_i.turn_cycle == coh_snp_o.domain)
  else $error("lc_port_snp: snoop first offered outside its domain's rotation cycle");

  a_one_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire |-> (coh_snp_valid_o && coh_snp_ready_i) != (!held_q && issue_probe))
  else $error("lc_port_snp: an entry opened without a snoop taken or a probe");
`endif

endmodule
