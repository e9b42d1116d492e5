// Mapped against behavioral lc_ram_1r1w, one configuration

module tb_ram_1r1w_check #(
    parameter int unsigned Depth  = 128,
    parameter int unsigned Width  = 512,
    parameter int unsigned Seed   = 1,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned checks_o = 0,
    output int unsigned collisions_o = 0,
    output int unsigned errors_o = 0
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned Words = (Width + 31) / 32;

  logic                 we;
  logic [AddrWidth-1:0] waddr;
  logic [    Width-1:0] wdata;
  logic                 re;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] behavioral_rdata;
  logic [    Width-1:0] mapped_rdata;
  logic [    Width-1:0] shadow           [Depth];
  logic [    Width-1:0] expected;
  logic                 read_q = 1'b0;

  lc_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_behavioral (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(behavioral_rdata)
  );

  lc_ram_1r1w_mapped #(
      .Depth(Depth),
      .Width(Width)
  ) u_mapped (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(mapped_rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [32*Words-1:0] bits;
    for (int i = 0; i < Words; i++) bits[32*i+:32] = $urandom;
    return bits[Width-1:0];
  endfunction

  // Stimulus
  initial begin
    void'($urandom(Seed));
    done_o = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;

    // Fill, so no read returns an unwritten word
    for (int unsigned a = 0; a < Depth; a++) begin
      @(negedge clk_i);
      we    = 1'b1;
      waddr = AddrWidth'(a);
      wdata = random_word();
    end

    // A quarter of the reads hit the word written in the same cycle
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      we    = $urandom_range(1, 0) == 1;
      re    = $urandom_range(3, 0) != 0;
      waddr = AddrWidth'($urandom_range(Depth - 1, 0));
      wdata = random_word();
      raddr = ($urandom_range(3, 0) == 0) ? waddr : AddrWidth'($urandom_range(Depth - 1, 0));
    end

    @(negedge clk_i);
    we = 1'b0;
    re = 1'b0;
    @(negedge clk_i);
    done_o = 1'b1;
  end

  // Reference model and checks, on the values before the edge. Read data is
  // defined only in the cycle after a read, so only those cycles compare.
  always_ff @(posedge clk_i) begin
    read_q <= re;
    if (we) shadow[waddr] <= wdata;
    if (re) expected <= shadow[raddr];
    if (we && re && waddr == raddr) collisions_o <= collisions_o + 1;
    if (read_q) begin
      checks_o <= checks_o + 1;
      if (behavioral_rdata != expected || mapped_rdata != expected) begin
        errors_o <= errors_o + 1;
        if (errors_o < 5)
          $display(
              "lc_ram_1r1w %0dx%0d: expected %h, behavioral %h, mapped %h",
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
