// Flop FIFO with flush

module lc_home_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             push_i,
    input  logic [Width-1:0] push_data_i,
    input  logic             pop_i,
    output logic [Width-1:0] head_o,
    output logic             empty_o,
    output logic             full_o
);

  logic [Width-1:0] entries_q[Depth];
  logic [PointerWidth-1:0] read_pointer_q;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [CountWidth-1:0] count_q;

  function automatic logic [PointerWidth-1:0] advance(input logic [PointerWidth-1:0] pointer);
    return (pointer == PointerWidth'(Depth - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer_q  <= '0;
      write_pointer_q <= '0;
      count_q         <= '0;
    end else if (flush_i) begin
      read_pointer_q  <= '0;
      write_pointer_q <= '0;
      count_q         <= '0;
    end else begin
      if (push_i) write_pointer_q <= advance(write_pointer_q);
      if (pop_i) read_pointer_q <= advance(read_pointer_q);
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i && !flush_i) entries_q[write_pointer_q] <= push_data_i;
  end

  assign head_o  = entries_q[read_pointer_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CountWidth'(Depth));

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  // disable iff samples the reset, which is only an assertion input
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !flush_i |-> !full_o || pop_i)
  else $error("lc_home_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i && !flush_i |-> !empty_o)
  else $error("lc_home_fifo: pop from an empty FIFO");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
