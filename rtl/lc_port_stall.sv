// One PORT fault per run of stall cycles on a coherent port output

module lc_port_stall
  import lc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         valid_i,
    input logic         ready_i,
    input domain_t      domain_i,
    input part_id_t     pid_i,
    input line_offset_t line_i,

    output logic      fault_valid_o,
    output lc_fault_t fault_o
);

  logic stall;
  logic stall_q;

  assign stall = valid_i && !ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q       <= 1'b0;
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      stall_q        <= stall;
      fault_valid_o  <= stall && !stall_q;
      fault_o.kind   <= LC_FAULT_PORT;
      fault_o.domain <= domain_i;
      fault_o.pid    <= pid_i;
      fault_o.line   <= line_i;
    end
  end

endmodule
