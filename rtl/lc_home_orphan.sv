// Orphaned write-backs held at the home
//
// Each domain has one line place per answer slot of the requester
// (SfOrphanHolds), so every orphaned write-back sent after one reset finds
// room. Places fill in arrival order and start in that order once the home is
// enabled. A place is used once per reset of this die, because orphans follow
// only that reset, so nothing is freed at the B of a write. Place p of domain
// d sits at d * SfOrphanHolds + p, which is also its offset among the orphan
// hold slots of lc_sf.

module lc_home_orphan
  import lc_pkg::*;
  import lc_sf_pkg::htn_t;
  import lc_sf_pkg::SfOrphanHolds;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    localparam int unsigned NumDomains = Cfg.num_domains,
    localparam int unsigned PlaceWidth = $clog2(SfOrphanHolds),
    localparam int unsigned PlaceAddrWidth = $clog2(MaxDomains * SfOrphanHolds)
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic enable_i,

    // Arrival from the link
    input  logic                              arrive_i,
    input  domain_t                           arrive_domain_i,
    input  line_offset_t                      arrive_line_i,
    input  line_data_t                        arrive_data_i,
    output logic         [PlaceAddrWidth-1:0] arrive_addr_o,

    // Oldest waiting orphan of each domain
    output logic         [NumDomains-1:0]                 waiting_o,
    output logic         [NumDomains-1:0][PlaceWidth-1:0] head_place_o,
    output line_offset_t [NumDomains-1:0]                 head_line_o,

    // Write offered and started in turn cycle 1, line in the next cycle
    input  logic                            read_i,
    input  domain_t                         read_domain_i,
    input  logic       [PlaceAddrWidth-1:0] read_addr_i,
    output line_data_t                      read_line_o,
    output logic                            read_taken_o,
    input  logic                            start_i,
    input  htn_t                            start_htn_i,

    // B of the write
    input  logic                         done_i,
    input  domain_t                      done_domain_i,
    input  logic    [PlaceAddrWidth-1:0] done_addr_i,
    output htn_t                         done_htn_o,

    // A snoop answer that meets the orphan, and its line in the next cycle
    input  logic                            hit_i,
    input  logic                            take_i,
    input  logic       [PlaceAddrWidth-1:0] hit_addr_i,
    output line_data_t                      take_line_o
);

  localparam int unsigned Places = MaxDomains * SfOrphanHolds;
  localparam int unsigned CountWidth = $clog2(SfOrphanHolds + 1);

  typedef logic [PlaceWidth-1:0] place_t;
  typedef logic [PlaceAddrWidth-1:0] addr_t;

  function automatic addr_t place_addr(input domain_t domain, input place_t place);
    return addr_t'(SfOrphanHolds * int'(domain)) + addr_t'(place);
  endfunction

  function automatic place_t next_place(input place_t place);
    return (place == place_t'(SfOrphanHolds - 1)) ? '0 : place + 1'b1;
  endfunction

  place_t [NumDomains-1:0] in_q;
  place_t [NumDomains-1:0] out_q;
  logic [NumDomains-1:0][CountWidth-1:0] waiting_q;
  line_offset_t [Places-1:0] line_q;
  htn_t [Places-1:0] htn_q;
  logic [Places-1:0] taken_q;

  assign arrive_addr_o = place_addr(arrive_domain_i, in_q[arrive_domain_i]);

  // Places
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
      out_q <= '0;
      waiting_q <= '0;
      taken_q <= '0;
    end else begin
      for (int d = 0; d < NumDomains; d++) begin
        waiting_q[d] <= waiting_q[d] + CountWidth'(arrive_i && (arrive_domain_i == domain_t'(d))) -
            CountWidth'(start_i && (read_domain_i == domain_t'(d)));
      end
      if (arrive_i) in_q[arrive_domain_i] <= next_place(in_q[arrive_domain_i]);
      if (start_i) out_q[read_domain_i] <= next_place(out_q[read_domain_i]);
      if (hit_i) taken_q[hit_addr_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive_i) line_q[arrive_addr_o] <= arrive_line_i;
    if (start_i) htn_q[read_addr_i] <= start_htn_i;
  end

  // Nothing is offered before software enables the home, because the write
  // would use MEM_BASE and the labels before they are set
  for (genvar d = 0; d < NumDomains; d++) begin : g_head
    assign waiting_o[d] = enable_i && (waiting_q[d] != '0);
    assign head_place_o[d] = out_q[d];
    assign head_line_o[d] = line_q[place_addr(domain_t'(d), out_q[d])];
  end

  assign read_taken_o = taken_q[read_addr_i];
  assign done_htn_o   = htn_q[done_addr_i];

  // Lines, one copy for the write and one for snoop answers
  lc_ram_1r1w #(
      .Depth(Places),
      .Width(LineWidth)
  ) u_write_ram (
      .clk_i  (clk_i),
      .we_i   (arrive_i),
      .waddr_i(arrive_addr_o),
      .wdata_i(arrive_data_i),
      .re_i   (read_i),
      .raddr_i(read_addr_i),
      .rdata_o(read_line_o)
  );

  lc_ram_1r1w #(
      .Depth(Places),
      .Width(LineWidth)
  ) u_answer_ram (
      .clk_i  (clk_i),
      .we_i   (arrive_i),
      .waddr_i(arrive_addr_o),
      .wdata_i(arrive_data_i),
      .re_i   (take_i),
      .raddr_i(hit_addr_i),
      .rdata_o(take_line_o)
  );

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // Places used since reset
  logic [Places-1:0] used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) used_q <= '0;
    else if (arrive_i) used_q[arrive_addr_o] <= 1'b1;
  end

  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive_i |-> !used_q[arrive_addr_o])
  else $error("lc_home_orphan: more orphaned write-backs of a domain than line places");

  a_start_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> waiting_q[read_domain_i] != '0 &&
          read_addr_i == place_addr(
      read_domain_i, out_q[read_domain_i]
  ))
  else $error("lc_home_orphan: start of an orphan out of order");

  a_start_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> enable_i)
  else $error("lc_home_orphan: orphan started before the home was enabled");

  a_done_addr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> done_addr_i >= place_addr(
      done_domain_i, '0
  ) && done_addr_i <= place_addr(
      done_domain_i, place_t'(SfOrphanHolds - 1)
  ))
  else $error("lc_home_orphan: B of an orphan outside its domain's places");

  a_take_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_i |-> !taken_q[hit_addr_i])
  else $error("lc_home_orphan: an orphaned write-back taken by two snoop answers");

  a_take_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> hit_i)
  else $error("lc_home_orphan: line taken without a hit");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
