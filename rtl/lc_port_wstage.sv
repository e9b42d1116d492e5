// Write data staging for every domain
//
// Accepted AWs enter an order queue, and W beats are walked against its head
// in AXI order, whatever their domain. The beats of one line request are
// merged in a line accumulator and written as one entry into the domain's own
// staging RAM, together with the line's beat plan. Each domain then offers its
// staged lines in order from its own RAM, so no domain waits for another.

module lc_port_wstage
  import lc_pkg::*;
  import lc_port_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Accepted AW, raw
    input logic                       aw_accept_i,
    input domain_t                    aw_domain_i,
    input page_addr_t                 aw_addr_i,
    input logic       [ LenWidth-1:0] aw_len_i,
    input logic       [SizeWidth-1:0] aw_size_i,
    input logic       [          1:0] aw_burst_i,

    // The same AW after classification
    input logic   ctx_valid_i,
    // The write side walks its own beats, so the burst walk and first line are not used
    /* verilator lint_off UNUSEDSIGNAL */
    input burst_t ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic                 s_axi_wvalid_i,
    output logic                 s_axi_wready_o,
    input  logic [DataWidth-1:0] s_axi_wdata_i,
    input  logic [StrbWidth-1:0] s_axi_wstrb_i,
    input  logic                 s_axi_wlast_i,

    input  logic       [MaxDomains-1:0] take_i,
    output logic       [MaxDomains-1:0] can_accept_o,
    output logic       [MaxDomains-1:0] cand_valid_o,
    output line_head_t [MaxDomains-1:0] cand_o,
    output line_mask_t [MaxDomains-1:0] cand_mask_o,
    output line_data_t [MaxDomains-1:0] cand_data_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned StagingDepth = Cfg.staging_lines + 1;
  localparam int unsigned IndexWidth = $clog2(StagingDepth);
  localparam int unsigned OrderDepth = NumDomains;
  localparam int unsigned OrderPtrWidth = (OrderDepth > 1) ? $clog2(OrderDepth) : 1;
  localparam int unsigned OrderCountWidth = $clog2(OrderDepth + 1);
  localparam logic [OrderPtrWidth-1:0] OrderLastPtr = OrderPtrWidth'(OrderDepth - 1);
  localparam int unsigned EntryWidth = $bits(stage_entry_t);
  localparam int unsigned LaneBytes = StrbWidth;

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    domain_t             domain;
    page_addr_t          first;
    page_addr_t          second;
    logic [LenWidth-1:0] len;
    walk_t               walk;
  } order_t;

  // AW order queue, at most one burst per domain
  order_t order_q[OrderDepth];
  order_t order_new;
  order_t head;
  logic [OrderPtrWidth-1:0] order_write_q;
  logic [OrderPtrWidth-1:0] order_read_q;
  logic [OrderCountWidth-1:0] order_fill_q;
  logic order_pop;

  always_comb begin
    order_new.domain = aw_domain_i;
    order_new.first = aw_addr_i;
    order_new.len = aw_len_i;
    order_new.walk = burst_walk(aw_len_i, aw_size_i, aw_burst_i);
    order_new.second = beat_addr(aw_addr_i, 3'd1, order_new.walk);
  end

  always_ff @(posedge clk_i) begin
    if (aw_accept_i) order_q[order_write_q] <= order_new;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_write_q <= '0;
      order_read_q  <= '0;
      order_fill_q  <= '0;
    end else begin
      if (aw_accept_i) order_write_q <= (order_write_q == OrderLastPtr) ? '0 : order_write_q + 1'b1;
      if (order_pop) order_read_q <= (order_read_q == OrderLastPtr) ? '0 : order_read_q + 1'b1;
      if (aw_accept_i && !order_pop) order_fill_q <= order_fill_q + 1'b1;
      else if (!aw_accept_i && order_pop) order_fill_q <= order_fill_q - 1'b1;
    end
  end

  assign head = order_q[order_read_q];
  assign s_axi_wready_o = order_fill_q != '0;

  // Beat walk
  logic in_burst_q;
  page_addr_t current_q;
  page_addr_t following_q;
  rest_t rest_q;
  logic [1:0] count_q;
  index_t index_q;

  // The byte offset inside a lane does not matter to the merge
  /* verilator lint_off UNUSEDSIGNAL */
  page_addr_t current;
  /* verilator lint_on UNUSEDSIGNAL */
  page_addr_t following;
  rest_t rest;
  logic [1:0] count;
  index_t index;
  logic beat;
  logic last;
  logic close;

  assign current = in_burst_q ? current_q : head.first;
  assign following = in_burst_q ? following_q : head.second;
  assign rest = in_burst_q ? rest_q : head.len;
  assign count = in_burst_q ? count_q : '0;
  assign index = in_burst_q ? index_q : '0;

  assign beat = s_axi_wvalid_i && s_axi_wready_o;
  assign last = rest == '0;
  assign close = last || (count == 2'd3) ||
      (current[PageAddrWidth-1-:LinesPerPageWidth] != following[PageAddrWidth-1-:LinesPerPageWidth]);
  assign order_pop = beat && last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q  <= 1'b0;
      current_q   <= '0;
      following_q <= '0;
      rest_q      <= '0;
      count_q     <= '0;
      index_q     <= '0;
    end else if (beat) begin
      in_burst_q  <= !last;
      current_q   <= following;
      following_q <= beat_addr(following, 3'd1, head.walk);
      rest_q      <= rest - 1'b1;
      count_q     <= close ? 2'd0 : count + 1'b1;
      index_q     <= close ? index + 1'b1 : index;
    end
  end

  // Beat register
  logic w1_valid_q;
  domain_t w1_domain_q;
  logic [LaneWidth-1:0] w1_lane_q;
  logic [LinesPerPageWidth-1:0] w1_line_q;
  logic [1:0] w1_count_q;
  logic w1_close_q;
  logic w1_last_q;
  index_t w1_index_q;
  logic [DataWidth-1:0] w1_data_q;
  logic [StrbWidth-1:0] w1_strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w1_valid_q  <= 1'b0;
      w1_domain_q <= '0;
      w1_lane_q   <= '0;
      w1_line_q   <= '0;
      w1_count_q  <= '0;
      w1_close_q  <= 1'b0;
      w1_last_q   <= 1'b0;
      w1_index_q  <= '0;
    end else begin
      w1_valid_q <= beat;
      if (beat) begin
        w1_domain_q <= head.domain;
        w1_lane_q   <= current[LinesPerPageWidth-1-:LaneWidth];
        w1_line_q   <= current[PageAddrWidth-1-:LinesPerPageWidth];
        w1_count_q  <= count;
        w1_close_q  <= close;
        w1_last_q   <= last;
        w1_index_q  <= index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat) begin
      w1_data_q <= s_axi_wdata_i;
      w1_strb_q <= s_axi_wstrb_i;
    end
  end

  // Line merge, a later beat overwrites an earlier one
  line_data_t acc_data_q;
  line_mask_t acc_mask_q;
  lanes_t acc_lanes_q;
  stage_entry_t entry_new;

  always_comb begin
    line_data_t data;
    line_mask_t mask;
    lanes_t lanes;
    data  = (w1_count_q == '0) ? '0 : acc_data_q;
    mask  = (w1_count_q == '0) ? '0 : acc_mask_q;
    lanes = (w1_count_q == '0) ? '0 : acc_lanes_q;
    for (int b = 0; b < LineBytes; b++) begin
      if (LaneWidth'(b / LaneBytes) == w1_lane_q && w1_strb_q[b%LaneBytes]) begin
        data[8*b+:8] = w1_data_q[8*(b%LaneBytes)+:8];
        mask[b] = 1'b1;
      end
    end
    lanes[w1_count_q] = w1_lane_q;
    entry_new.data = data;
    entry_new.mask = mask;
    entry_new.line_in_page = w1_line_q;
    entry_new.beats = {1'b0, w1_count_q} + 1'b1;
    entry_new.lanes = lanes;
    entry_new.last = w1_last_q;
  end

  always_ff @(posedge clk_i) begin
    if (w1_valid_q && !w1_close_q) begin
      acc_data_q  <= entry_new.data;
      acc_mask_q  <= entry_new.mask;
      acc_lanes_q <= entry_new.lanes;
    end
  end

  // Staging areas and their offers
  for (genvar d = 0; d < MaxDomains; d++) begin : g_domain
    if (d < NumDomains) begin : g_used
      logic busy_q;
      logic context_valid_q;
      write_context_t context_q;
      index_t staged_q;
      index_t staged_seen_q;
      index_t send_q;
      logic fresh_q;
      logic stage_write;
      logic [EntryWidth-1:0] read_data;
      stage_entry_t head_entry;
      logic done;

      assign stage_write = w1_valid_q && w1_close_q && (w1_domain_q == domain_t'(d));
      assign head_entry = stage_entry_t'(read_data);
      assign done = take_i[d] && head_entry.last;

      lc_ram_1r1w #(
          .Depth(StagingDepth),
          .Width(EntryWidth)
      ) u_stage (
          .clk_i  (clk_i),
          .we_i   (stage_write),
          .waddr_i(w1_index_q),
          .wdata_i(entry_new),
          .re_i   (busy_q),
          .raddr_i(send_q),
          .rdata_o(read_data)
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          busy_q          <= 1'b0;
          context_valid_q <= 1'b0;
          staged_q        <= '0;
          staged_seen_q   <= '0;
          send_q          <= '0;
          fresh_q         <= 1'b0;
        end else begin
          if (aw_accept_i && aw_domain_i == domain_t'(d)) busy_q <= 1'b1;
          else if (done) busy_q <= 1'b0;

          if (ctx_valid_i && ctx_i.domain == domain_t'(d)) context_valid_q <= 1'b1;
          else if (done) context_valid_q <= 1'b0;

          // A staged line is offered only once its RAM read returns it
          if (done) begin
            staged_q      <= '0;
            staged_seen_q <= '0;
            send_q        <= '0;
          end else begin
            if (stage_write) staged_q <= staged_q + 1'b1;
            staged_seen_q <= staged_q;
            if (take_i[d]) send_q <= send_q + 1'b1;
          end
          fresh_q <= !take_i[d];
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) context_q <= '0;
        else if (ctx_valid_i && ctx_i.domain == domain_t'(d)) begin
          context_q.id     <= ctx_i.id;
          context_q.page   <= ctx_i.page;
          context_q.pid    <= ctx_i.pid;
          context_q.prot   <= ctx_i.prot;
          context_q.remote <= ctx_i.remote;
          context_q.err    <= ctx_i.err;
          context_q.sem    <= ctx_i.sem;
        end
      end

      assign can_accept_o[d] = !busy_q;
      assign cand_valid_o[d] = busy_q && context_valid_q && fresh_q && (send_q < staged_seen_q);

      always_comb begin
        cand_o[d].id = context_q.id;
        cand_o[d].line = {context_q.page, head_entry.line_in_page};
        cand_o[d].pid = context_q.pid;
        cand_o[d].prot = context_q.prot;
        cand_o[d].remote = context_q.remote;
        cand_o[d].err = context_q.err;
        cand_o[d].sem = context_q.sem;
        cand_o[d].burst_last = head_entry.last;
        cand_o[d].first = send_q == '0;
        cand_o[d].beats = head_entry.beats;
        cand_o[d].lanes = head_entry.lanes;
      end
      assign cand_mask_o[d] = head_entry.mask;
      assign cand_data_o[d] = head_entry.data;

`ifndef SYNTHESIS
      a_stage_range :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          stage_write |-> 32'(w1_index_q) < StagingDepth)
      else $error("lc_port_wstage: staging write beyond the area");

      a_send_behind_stage :
      assert property (@(posedge clk_i) disable iff (!rst_ni) send_q <= staged_q)
      else $error("lc_port_wstage: line sent before it was staged");

      a_accept_idle :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          aw_accept_i && aw_domain_i == domain_t'(d) |-> !busy_q)
      else $error("lc_port_wstage: AW accepted while staging is reserved");

      a_take_offered :
      assert property (@(posedge clk_i) disable iff (!rst_ni) take_i[d] |-> cand_valid_o[d])
      else $error("lc_port_wstage: line taken while none offered");
`endif
    end else begin : g_unused
      assign can_accept_o[d] = 1'b0;
      assign cand_valid_o[d] = 1'b0;
      assign cand_o[d] = '0;
      assign cand_mask_o[d] = '0;
      assign cand_data_o[d] = '0;
    end
  end

`ifndef SYNTHESIS
  // Reference counts: beats still owed, and lines reserved per domain
  function automatic int unsigned burst_lines(input page_addr_t first, input rest_t len,
                                              input walk_t walk);
    int unsigned lines;
    int unsigned in_line;
    page_addr_t  addr;
    page_addr_t  next;
    lines = 1;
    in_line = 1;
    addr = first;
    for (int i = 0; i < int'(len); i++) begin
      next = beat_addr(addr, 3'd1, walk);
      if (in_line == LineBeats || next[PageAddrWidth-1:6] != addr[PageAddrWidth-1:6]) begin
        lines++;
        in_line = 1;
      end else begin
        in_line++;
      end
      addr = next;
    end
    return lines;
  endfunction

  longint unsigned owed_beats;
  int unsigned reserved[MaxDomains];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_beats <= 0;
      for (int d = 0; d < MaxDomains; d++) reserved[d] <= 0;
    end else begin
      owed_beats <= owed_beats + (aw_accept_i ? longint'(aw_len_i) + 1 : 0) - (beat ? 1 : 0);
      for (int d = 0; d < MaxDomains; d++) begin
        if (aw_accept_i && aw_domain_i == domain_t'(d)) begin
          reserved[d] <= burst_lines(aw_addr_i, aw_len_i, order_new.walk);
        end else if (take_i[d]) begin
          reserved[d] <= reserved[d] - 1;
        end
      end
    end
  end

  a_wready_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axi_wready_o == (owed_beats != 0))
  else $error("lc_port_wstage: WREADY does not match the beats owed");

  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat |-> s_axi_wlast_i == last)
  else $error("lc_port_wstage: WLAST does not match the AW length");

  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_accept_i |-> order_fill_q < OrderCountWidth'(OrderDepth))
  else $error("lc_port_wstage: AW order queue overflow");

  for (genvar d = 0; d < NumDomains; d++) begin : g_reserve_check
    a_reserve_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reserved[d] <= StagingDepth)
    else $error("lc_port_wstage: staging over-reserved");

    a_reserve_fresh :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        aw_accept_i && aw_domain_i == domain_t'(d) |-> reserved[d] == 0)
    else $error("lc_port_wstage: AW accepted with staging still reserved");

    a_reserve_take :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take_i[d] |-> reserved[d] != 0)
    else $error("lc_port_wstage: line sent without a reservation");

    a_reserve_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        take_i[d] && cand_o[d].burst_last |-> reserved[d] == 1)
    else $error("lc_port_wstage: burst line count differs from its reservation");
  end
`endif

endmodule
