// Lowest or highest set bit of a request vector, found by a balanced tree

module lc_trk_pick #(
    parameter  int unsigned Width      = 128,
    parameter  bit          Highest    = 1'b0,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] request_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  localparam int unsigned Levels = IndexWidth;
  localparam int unsigned Leaves = 1 << Levels;

  // Leaves, reversed for the highest bit so the left child always wins
  logic [Leaves-1:0] leaf_valid;
  logic [Leaves-1:0][IndexWidth-1:0] leaf_index;

  always_comb begin
    leaf_valid = '0;
    leaf_index = '0;
    for (int i = 0; i < Width; i++) begin
      leaf_valid[i] = Highest ? request_i[Width-1-i] : request_i[i];
      leaf_index[i] = Highest ? IndexWidth'(Width - 1 - i) : IndexWidth'(i);
    end
  end

  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Nodes = Leaves >> l;

    logic [Nodes-1:0] valid;
    logic [Nodes-1:0][IndexWidth-1:0] index;

    if (l == 0) begin : g_leaf
      assign valid = leaf_valid;
      assign index = leaf_index;
    end else begin : g_node
      for (genvar i = 0; i < Nodes; i++) begin : g_pair
        assign valid[i] = g_level[l-1].valid[2*i] | g_level[l-1].valid[2*i+1];
        assign index[i] = g_level[l-1].valid[2*i] ? g_level[l-1].index[2*i] :
            g_level[l-1].index[2*i+1];
      end
    end
  end

  assign valid_o = g_level[Levels].valid[0];
  assign index_o = g_level[Levels].index[0];

`ifndef SYNTHESIS
  // No clock here, so the checks are deferred immediate assertions
  always_comb begin
    a_valid_any : assert final (valid_o == (|request_i));
    if (valid_o) begin
      a_index_set : assert final (request_i[index_o]);
      if (Highest) begin
        a_index_highest : assert final ((Leaves'(request_i) >> index_o) == Leaves'(1));
      end else begin
        a_index_lowest :
        assert final ((Leaves'(request_i) & ((Leaves'(1) << index_o) - Leaves'(1))) == '0);
      end
    end
  end
`endif

endmodule
