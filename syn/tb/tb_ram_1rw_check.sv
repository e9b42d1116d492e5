// Mapped against behavioral lc_ram_1rw, one configuration

module tb_ram_1rw_check #(
    parameter int unsigned Depth  = 256,
    parameter int unsigned Width  = 32,
    parameter int unsigned Seed   = 1,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned checks_o = 0,
    output int unsigned errors_o = 0
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Words = (Width + 31) / 32;

  logic                 req;
  logic                 we;
  logic [AddrWidth-1:0] addr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] behavioral_rdata;
  logic [    Width-1:0] mapped_rdata;
  logic [    Width-1:0] shadow           [Depth];
  logic [    Width-1:0] expected;
  logic                 read_q = 1'b0;

  lc_ram_1rw #(
      .Depth(Depth),
      .Width(Width)
  ) u_behavioral (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(behavioral_rdata)
  );

  lc_ram_1rw_mapped #(
      .Depth(Depth),
      .Width(Width)
  ) u_mapped (
      .clk_i  (clk_i),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(mapped_rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [32*Words-1:0] bits;
    for (int i = 0; i < Words; i++) bits[32*i+:32] = $urandom;
    return bits[Width-1:0];
  endfunction

  // Addresses cluster on a few words half of the time to mix reads and writes of one word
  function automatic logic [AddrWidth-1:0] random_addr();
    if ($urandom_range(1, 0) == 1) return AddrWidth'($urandom_range(Depth - 1, 0));
    return AddrWidth'($urandom_range(3, 0) * (Depth / 4));
  endfunction

  // Stimulus
  initial begin
    void'($urandom(Seed));
    done_o = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // Fill, so no read returns an unwritten word
    for (int unsigned a = 0; a < Depth; a++) begin
      @(negedge clk_i);
      req   = 1'b1;
      we    = 1'b1;
      addr  = AddrWidth'(a);
      wdata = random_word();
    end

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      req   = $urandom_range(3, 0) != 0;
      we    = $urandom_range(1, 0) == 1;
      addr  = random_addr();
      wdata = random_word();
    end

    @(negedge clk_i);
    req = 1'b0;
    @(negedge clk_i);
    done_o = 1'b1;
  end

  // Reference model and checks, on the values before the edge. Read data is
  // defined only in the cycle after a read, so only those cycles compare.
  always_ff @(posedge clk_i) begin
    read_q <= req && !we;
    if (req && we) shadow[addr] <= wdata;
    if (req && !we) expected <= shadow[addr];
    if (read_q) begin
      checks_o <= checks_o + 1;
      if (behavioral_rdata != expected || mapped_rdata != expected) begin
        errors_o <= errors_o + 1;
        if (errors_o < 5)
          $display(
              "lc_ram_1rw %0dx%0d: expected %h, behavioral %h, mapped %h",
              Depth,
              Width,
              expected,
              behavioral_rdata,
              mapped_rdata
          );
      end
    end
  end

endmodule
