// Register stage of the port classifiers, loaded when its input is valid

module lc_port_stage #(
    parameter type data_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic  valid_i,
    input  data_t data_i,
    output logic  valid_o,
    output data_t data_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      data_o  <= '0;
    end else begin
      valid_o <= valid_i;
      if (valid_i) data_o <= data_i;
    end
  end

endmodule
