// First set bit of a vector, from the bottom or from the top, as a tree of
// depth log2(Width)

module lc_sf_first #(
    parameter int unsigned Width = 64,
    parameter bit Highest = 1'b0,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] bits_i,
    output logic                  found_o,
    output logic [IndexWidth-1:0] index_o
);

  localparam int unsigned Levels = IndexWidth;
  localparam int unsigned Leaves = 1 << Levels;

  // Leaves, reversed for the highest bit so the left child always wins
  logic [Leaves-1:0] leaf_found;
  logic [Leaves-1:0][IndexWidth-1:0] leaf_index;

  always_comb begin
    leaf_found = '0;
    leaf_index = '0;
    for (int i = 0; i < Width; i++) begin
      leaf_found[i] = Highest ? bits_i[Width-1-i] : bits_i[i];
      leaf_index[i] = Highest ? IndexWidth'(Width - 1 - i) : IndexWidth'(i);
    end
  end

  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Nodes = Leaves >> l;

    logic [Nodes-1:0] found;
    logic [Nodes-1:0][IndexWidth-1:0] index;

    if (l == 0) begin : g_leaves
      assign found = leaf_found;
      assign index = leaf_index;
    end else begin : g_nodes
      for (genvar n = 0; n < Nodes; n++) begin : g_node
        assign found[n] = g_level[l-1].found[2*n] || g_level[l-1].found[2*n+1];
        assign index[n] = g_level[l-1].found[2*n] ? g_level[l-1].index[2*n] :
            g_level[l-1].index[2*n+1];
      end
    end
  end

  assign found_o = g_level[Levels].found[0];
  assign index_o = g_level[Levels].index[0];

endmodule
