// Two-port RAM wrapper, one read port and one write port

module lc_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 512,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] mem[Depth];

  // A read of the address written in the same cycle returns the old data
  always_ff @(posedge clk_i) begin
    if (we_i) mem[waddr_i] <= wdata_i;
    if (re_i) rdata_o <= mem[raddr_i];
  end

`ifndef SYNTHESIS
  // Only a depth that is not a power of two leaves addresses to check
  if (Depth < (1 << AddrWidth)) begin : g_range
    a_waddr_range :
    assert property (@(posedge clk_i) we_i |-> {1'b0, waddr_i} < (AddrWidth + 1)'(Depth))
    else $error("lc_ram_1r1w: write address out of range");
    a_raddr_range :
    assert property (@(posedge clk_i) re_i |-> {1'b0, raddr_i} < (AddrWidth + 1)'(Depth))
    else $error("lc_ram_1r1w: read address out of range");
  end
`endif

endmodule
