// Home input queues for local requests
//
// Each domain has a read queue and a write queue for the requests lc_trk hands
// over on the rotation channel. Write lines and masks sit in one RAM with a
// fixed group of slots per domain, and the header queues stay in flops. A
// domain is ready when both of its queues have room.

module lc_home_local
  import lc_pkg::*;
  import lc_home_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type home_req_t = lc_home_req_t,
    parameter int unsigned ReadDepth = 4,
    parameter int unsigned WriteDepth = 4,
    localparam int unsigned NumDomains = Cfg.num_domains,
    localparam int unsigned DomainIndexWidth = (NumDomains > 1) ? $clog2(NumDomains) : 1,
    localparam int unsigned LineSlotWidth = (WriteDepth > 1) ? $clog2(WriteDepth) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Rotation channel from lc_trk
    input  logic                       req_valid_i,
    input  home_req_t                  req_i,
    output logic      [MaxDomains-1:0] req_ready_o,
    input  order_t                     req_order_i,

    // Read queue heads
    output logic          [NumDomains-1:0] read_valid_o,
    output lc_home_head_t [NumDomains-1:0] read_head_o,
    input  logic                           read_pop_i,
    input  domain_t                        read_pop_domain_i,

    // Write queue heads
    output logic          [NumDomains-1:0]                    write_valid_o,
    output lc_home_head_t [NumDomains-1:0]                    write_head_o,
    output logic          [NumDomains-1:0][LineSlotWidth-1:0] write_slot_o,
    input  logic                                              write_pop_i,
    input  domain_t                                           write_pop_domain_i,

    // Write line read-out, data valid in the next cycle only
    input  logic                          line_read_i,
    input  domain_t                       line_domain_i,
    input  logic    [  LineSlotWidth-1:0] line_slot_i,
    output logic    [WriteEntryWidth-1:0] line_o
);

  localparam int unsigned RamDepth = NumDomains * WriteDepth;
  localparam int unsigned RamAddrWidth = DomainIndexWidth + LineSlotWidth;

  logic accepted;
  lc_home_head_t incoming;

  assign accepted = req_valid_i && req_ready_o[req_i.domain] &&
      ({1'b0, req_i.domain} < (DomainWidth + 1)'(NumDomains));

  always_comb begin
    incoming         = '0;
    incoming.tracker = req_i.tracker;
    incoming.line    = req_i.line;
    incoming.pid     = req_i.pid;
    incoming.prot    = req_i.prot;
    incoming.order   = req_order_i;
    incoming.coh     = req_i.coh;
    incoming.op      = req_i.coh_op;
  end

  logic [NumDomains-1:0] read_full;
  logic [NumDomains-1:0] write_full;
  logic [NumDomains-1:0][LineSlotWidth-1:0] write_tail_q;

  for (genvar d = 0; d < NumDomains; d++) begin : g_domain
    logic read_push;
    logic read_pop;
    logic read_empty;
    logic write_push;
    logic write_pop;
    logic write_empty;

    assign read_push  = accepted && (req_i.domain == domain_t'(d)) && !req_i.write;
    assign read_pop   = read_pop_i && (read_pop_domain_i == domain_t'(d));
    assign write_push = accepted && (req_i.domain == domain_t'(d)) && req_i.write;
    assign write_pop  = write_pop_i && (write_pop_domain_i == domain_t'(d));

    lc_home_fifo #(
        .Width($bits(lc_home_head_t)),
        .Depth(ReadDepth)
    ) u_read_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (read_push),
        .push_data_i(incoming),
        .pop_i      (read_pop),
        .head_o     (read_head_o[d]),
        .empty_o    (read_empty),
        .full_o     (read_full[d])
    );

    lc_home_fifo #(
        .Width($bits(lc_home_head_t)),
        .Depth(WriteDepth)
    ) u_write_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .push_i     (write_push),
        .push_data_i(incoming),
        .pop_i      (write_pop),
        .head_o     (write_head_o[d]),
        .empty_o    (write_empty),
        .full_o     (write_full[d])
    );

    assign read_valid_o[d]  = !read_empty;
    assign write_valid_o[d] = !write_empty;

    // Line slots follow the header queue, so the head's slot is the read side
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_tail_q[d] <= '0;
        write_slot_o[d] <= '0;
      end else begin
        if (write_push) write_tail_q[d] <= write_tail_q[d] + 1'b1;
        if (write_pop) write_slot_o[d] <= write_slot_o[d] + 1'b1;
      end
    end
  end

  for (genvar d = NumDomains; d < MaxDomains; d++) begin : g_unused_domain
    assign req_ready_o[d] = 1'b0;
  end
  for (genvar d = 0; d < NumDomains; d++) begin : g_ready
    assign req_ready_o[d] = init_done_i && !read_full[d] && !write_full[d];
  end

  // Write line RAM
  logic [RamAddrWidth-1:0] ram_waddr;
  logic [RamAddrWidth-1:0] ram_raddr;

  assign ram_waddr = {req_i.domain[DomainIndexWidth-1:0], write_tail_q[req_i.domain]};
  assign ram_raddr = {line_domain_i[DomainIndexWidth-1:0], line_slot_i};

  lc_ram_1r1w #(
      .Depth(RamDepth),
      .Width(WriteEntryWidth)
  ) u_line_ram (
      .clk_i  (clk_i),
      .we_i   (accepted && req_i.write),
      .waddr_i(ram_waddr),
      .wdata_i({req_i.mask, req_i.data}),
      .re_i   (line_read_i),
      .raddr_i(ram_raddr),
      .rdata_o(line_o)
  );

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  a_rotation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i |-> ({1'b0, req_i.domain} < (DomainWidth + 1)'(NumDomains)))
  else $error("lc_home_local: request of a domain outside the configuration");

  a_pop_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_pop_i |-> read_valid_o[read_pop_domain_i])
  else $error("lc_home_local: read pop from an empty queue");

  a_pop_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_pop_i |-> write_valid_o[write_pop_domain_i])
  else $error("lc_home_local: write pop from an empty queue");

  if ((1 << LineSlotWidth) != WriteDepth) begin : g_depth_check
    $error("lc_home_local: WriteDepth must be a power of two");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
