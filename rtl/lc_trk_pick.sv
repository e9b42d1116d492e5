// Lowest set bit of a request vector, found by a balanced tree

module lc_trk_pick #(
    parameter  int unsigned Width      = 128,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic [     Width-1:0] request_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  localparam int unsigned Levels = IndexWidth;
  localparam int unsigned Leaves = 1 << Levels;

  logic [Leaves-1:0] padded;

  assign padded = Leaves'(request_i);

  // Level l merges pairs of level l-1 nodes and sets index bit l-1 when
  // only the upper half has a request
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Nodes = Leaves >> l;
    logic [Nodes-1:0] valid;
    logic [Nodes-1:0][IndexWidth-1:0] index;

    if (l == 0) begin : g_leaf
      assign valid = padded;
      assign index = '0;
    end else begin : g_node
      for (genvar i = 0; i < Nodes; i++) begin : g_pair
        logic [IndexWidth-1:0] upper;

        always_comb begin
          upper = g_level[l-1].index[2*i+1];
          upper[l-1] = 1'b1;
        end

        assign valid[i] = g_level[l-1].valid[2*i] | g_level[l-1].valid[2*i+1];
        assign index[i] = g_level[l-1].valid[2*i] ? g_level[l-1].index[2*i] : upper;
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
      a_index_lowest :
      assert final ((Leaves'(request_i) & ((Leaves'(1) << index_o) - Leaves'(1))) == '0);
    end
  end
`endif

endmodule
