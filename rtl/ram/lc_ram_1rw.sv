// Single-port RAM wrapper

module lc_ram_1rw #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) mem[addr_i] <= wdata_i;
      else rdata_o <= mem[addr_i];
    end
  end

`ifndef SYNTHESIS
  // Only a depth that is not a power of two leaves addresses to check
  if (Depth < (1 << AddrWidth)) begin : g_range
    a_addr_range :
    assert property (@(posedge clk_i) req_i |-> {1'b0, addr_i} < (AddrWidth + 1)'(Depth))
    else $error("lc_ram_1rw: address out of range");
  end
`endif

endmodule
