// Single-port RAM wrapper
//
// Simulation uses the behavioral array. Synthesis keeps arrays of up to
// RamFlopMaxBits as flops and tiles larger ones with the one-port fakeram
// macro that lc_ram_pkg picks, the grid with the smallest footprint. Read data
// is defined only in the cycle after a read, as on the macros, and users
// capture it there.

module lc_ram_1rw
  import lc_ram_pkg::*;
#(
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

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem[addr_i] <= wdata_i;
      if (req_i && !we_i) rdata_o <= mem[addr_i];
      else rdata_o <= StaleWord;
    end
  end else begin : g_macros
    localparam int unsigned Macro = ram_pick_macro(1'b0, Depth, Width);
    localparam lc_ram_macro_t Shape = ram_macro_shape(1'b0, Macro);
    localparam int unsigned TileDepth = Shape.depth;
    localparam int unsigned TileWidth = Shape.width;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = ram_ceil_div(Depth, TileDepth);
    localparam int unsigned Cols = ram_ceil_div(Width, TileWidth);
    localparam int unsigned RowWidth = (Rows > 1) ? AddrWidth - TileAddrWidth : 1;
    localparam int unsigned PaddedWidth = Cols * TileWidth;

    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] row_rdata[Rows];
    // The padding of the last column is never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] read_data;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (Rows > 1) begin : g_rows
      assign tile_addr = addr_i[TileAddrWidth-1:0];
      assign row = addr_i[AddrWidth-1:TileAddrWidth];
    end else begin : g_single_row
      assign tile_addr = TileAddrWidth'(addr_i);
      assign row = '0;
    end

    always_comb begin
      wdata_padded = '0;
      wdata_padded[Width-1:0] = wdata_i;
    end

    // Macro grid
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;
      logic [PaddedWidth-1:0] rdata;

      assign row_ce = req_i && (row == RowWidth'(r));
      assign row_rdata[r] = rdata;

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[c*TileWidth+:TileWidth];
        assign rdata[c*TileWidth+:TileWidth] = tile_rdata;

        case (Macro)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          7: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          8: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          9: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          10: begin : g_512x8
            fakeram_512x8 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          11: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
          default:
          begin : g_32x46
            fakeram_32x46 u_macro (
                .clk   (clk_i),
                .ce_in (row_ce),
                .we_in (we_i),
                .addr_in(tile_addr),
                .wd_in (tile_wdata),
                .rd_out(tile_rdata)
            );
          end
        endcase
      end
    end

    // Read mux
    if (Rows > 1) begin : g_read_select
      logic [RowWidth-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) read_row_q <= row;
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
    a_addr_range :
    assert property (@(posedge clk_i) req_i |-> {1'b0, addr_i} < (AddrWidth + 1)'(Depth))
    else $error("lc_ram_1rw: address out of range");
  end
`endif

endmodule
