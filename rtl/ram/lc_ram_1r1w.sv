// Two-port RAM wrapper, one read port and one write port
//
// Simulation uses the behavioral array. Synthesis keeps arrays of up to
// RamFlopMaxBits as flops and tiles larger ones with the 1R1W fakeregfile
// macro that lc_ram_pkg picks, the grid with the smallest footprint. Read data
// is defined only in the cycle after a read, as on the macros, and users
// capture it there.

module lc_ram_1r1w
  import lc_ram_pkg::*;
#(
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

`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif
  localparam bit UseMacros = Synthesis && (Depth * Width > RamFlopMaxBits);

  // Output after a cycle without a read. With LC_RAM_POISON defined the
  // model returns a fixed byte pattern instead of X, which is easier to spot
  // in a waveform or a log than a random value.
`ifdef LC_RAM_POISON
  localparam logic [Width-1:0] StaleWord = Width'({(Width + 7) / 8{8'hA5}});
`else
  localparam logic [Width-1:0] StaleWord = 'x;
`endif

  if (!UseMacros) begin : g_flops
    logic [Width-1:0] mem[Depth];

    // A read of the address written in the same cycle returns the old data
    always_ff @(posedge clk_i) begin
      if (we_i) mem[waddr_i] <= wdata_i;
      if (re_i) rdata_o <= mem[raddr_i];
      else rdata_o <= StaleWord;
    end
  end else begin : g_macros
    localparam int unsigned Macro = ram_pick_macro(1'b1, Depth, Width);
    localparam lc_ram_macro_t Shape = ram_macro_shape(1'b1, Macro);
    localparam int unsigned TileDepth = Shape.depth;
    localparam int unsigned TileWidth = Shape.width;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = ram_ceil_div(Depth, TileDepth);
    localparam int unsigned Cols = ram_ceil_div(Width, TileWidth);
    localparam int unsigned RowWidth = (Rows > 1) ? AddrWidth - TileAddrWidth : 1;
    localparam int unsigned PaddedWidth = Cols * TileWidth;

    logic [TileAddrWidth-1:0] tile_waddr;
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] row_rdata[Rows];
    // The padding of the last column is never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (Rows > 1) begin : g_rows
      assign tile_waddr = waddr_i[TileAddrWidth-1:0];
      assign tile_raddr = raddr_i[TileAddrWidth-1:0];
      assign write_row  = waddr_i[AddrWidth-1:TileAddrWidth];
      assign read_row   = raddr_i[AddrWidth-1:TileAddrWidth];
    end else begin : g_single_row
      assign tile_waddr = TileAddrWidth'(waddr_i);
      assign tile_raddr = TileAddrWidth'(raddr_i);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    always_comb begin
      wdata_padded = '0;
      wdata_padded[Width-1:0] = wdata_i;
    end

    // Macro grid
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_we;
      logic row_re;
      logic [PaddedWidth-1:0] rdata;

      assign row_we = we_i && (write_row == RowWidth'(r));
      assign row_re = re_i && (read_row == RowWidth'(r));
      assign row_rdata[r] = rdata;

      // The macro must return the old word when one edge reads and writes
      // the same address, as the behavioral model does.
      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[c*TileWidth+:TileWidth];
        assign rdata[c*TileWidth+:TileWidth] = tile_rdata;

        case (Macro)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (row_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({TileWidth{1'b1}}),
                .rclk     (clk_i),
                .ren_in   (row_re),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata)
            );
          end
        endcase
      end
    end

    // Read mux
    if (Rows > 1) begin : g_read_select
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (re_i) read_row_q <= read_row;
      end

      assign read_data = row_rdata[read_row_q];
    end else begin : g_read_direct
      assign read_data = row_rdata[0];
    end

    assign rdata_o = read_data[Width-1:0];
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
