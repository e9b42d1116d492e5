// R and B drivers of the AXI slave
//
// lc_trk presents a read line or a write completion in the cycle before the
// response turn of its domain. We load its first R beat (or its B) into the
// output register in that cycle, so it is on the port in the turn's first
// cycle, and keep the line to drive its later beats one per cycle. A short
// queue behind the output register absorbs a cluster that drops RREADY or
// BREADY, which the interface does not allow.

module lc_port_rsp
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type line_rsp_t = lc_line_rsp_t,
    parameter int unsigned Depth = 2
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Time and tables only feed the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t   time_i,
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic      rd_rsp_valid_i,
    input line_rsp_t rd_rsp_i,
    input logic      wr_rsp_valid_i,
    // A write completion carries no data or beat plan
    /* verilator lint_off UNUSEDSIGNAL */
    input line_rsp_t wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [AxiIdWidth-1:0] s_axi_rid_o,
    output logic [ DataWidth-1:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,
    output logic                  s_axi_rlast_o,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [AxiIdWidth-1:0] s_axi_bid_o,
    output logic [           1:0] s_axi_bresp_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam int unsigned BeatWidth = 2;

  typedef logic [LineBeats-1:0][DataWidth-1:0] line_beats_t;

  typedef struct packed {
    domain_t               domain;
    logic [AxiIdWidth-1:0] id;
    lc_resp_e              resp;
  } write_done_t;

  // Read lines behind the output register
  line_rsp_t read_q[Depth];
  logic [PtrWidth-1:0] read_write_q;
  logic [PtrWidth-1:0] read_read_q;
  logic [CountWidth-1:0] read_fill_q;
  logic [BeatWidth-1:0] read_beat_q;

  line_rsp_t read_source;
  logic [BeatWidth-1:0] read_source_beat;
  logic read_source_valid;
  logic read_source_done;
  logic read_load;
  logic read_push;
  logic read_pop;
  logic read_room;
  logic [BeatWidth-1:0] read_lane;
  line_beats_t read_source_beats;

  assign read_source = (read_fill_q != '0) ? read_q[read_read_q] : rd_rsp_i;
  assign read_source_beat = (read_fill_q != '0) ? read_beat_q : '0;
  assign read_source_valid = (read_fill_q != '0) || rd_rsp_valid_i;
  assign read_source_done = {1'b0, read_source_beat} + 1'b1 >= read_source.beats;
  assign read_load = read_source_valid && (!s_axi_rvalid_o || s_axi_rready_i);
  assign read_lane = read_source.lane[read_source_beat];
  assign read_source_beats = read_source.data;

  // The arriving line is kept unless its only beat goes straight out
  assign read_pop = (read_fill_q != '0) && read_load && read_source_done;
  assign read_room = (read_fill_q < CountWidth'(Depth)) || read_pop;
  assign read_push = rd_rsp_valid_i && !((read_fill_q == '0) && read_load && read_source_done) &&
      read_room;

  always_ff @(posedge clk_i) begin
    if (read_push) read_q[read_write_q] <= rd_rsp_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_write_q <= '0;
      read_read_q  <= '0;
      read_fill_q  <= '0;
      read_beat_q  <= '0;
    end else begin
      if (read_push) read_write_q <= (read_write_q == LastPtr) ? '0 : read_write_q + 1'b1;
      if (read_pop) read_read_q <= (read_read_q == LastPtr) ? '0 : read_read_q + 1'b1;
      if (read_push && !read_pop) read_fill_q <= read_fill_q + 1'b1;
      else if (!read_push && read_pop) read_fill_q <= read_fill_q - 1'b1;
      if (read_load) read_beat_q <= read_source_done ? '0 : read_source_beat + 1'b1;
    end
  end

  // R output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axi_rvalid_o <= 1'b0;
      s_axi_rid_o    <= '0;
      s_axi_rresp_o  <= '0;
      s_axi_rlast_o  <= 1'b0;
    end else if (read_load) begin
      s_axi_rvalid_o <= 1'b1;
      s_axi_rid_o    <= read_source.axi_id;
      s_axi_rresp_o  <= read_source.resp;
      s_axi_rlast_o  <= read_source.burst_last && read_source_done;
    end else if (s_axi_rready_i) begin
      s_axi_rvalid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_load) s_axi_rdata_o <= read_source_beats[read_lane];
  end

  // Write completions behind the output register
  write_done_t write_q[Depth];
  logic [PtrWidth-1:0] write_write_q;
  logic [PtrWidth-1:0] write_read_q;
  logic [CountWidth-1:0] write_fill_q;

  write_done_t write_new;
  write_done_t write_source;
  logic write_source_valid;
  logic write_load;
  logic write_push;
  logic write_pop;

  assign write_new.domain = wr_rsp_i.domain;
  assign write_new.id = wr_rsp_i.axi_id;
  assign write_new.resp = wr_rsp_i.resp;

  assign write_source = (write_fill_q != '0) ? write_q[write_read_q] : write_new;
  assign write_source_valid = (write_fill_q != '0) || wr_rsp_valid_i;
  assign write_load = write_source_valid && (!s_axi_bvalid_o || s_axi_bready_i);
  assign write_pop = (write_fill_q != '0) && write_load;
  assign write_push = wr_rsp_valid_i && !((write_fill_q == '0) && write_load) &&
      ((write_fill_q < CountWidth'(Depth)) || write_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Depth; i++) write_q[i] <= '0;
      write_write_q <= '0;
      write_read_q  <= '0;
      write_fill_q  <= '0;
    end else begin
      if (write_push) write_q[write_write_q] <= write_new;
      if (write_push) write_write_q <= (write_write_q == LastPtr) ? '0 : write_write_q + 1'b1;
      if (write_pop) write_read_q <= (write_read_q == LastPtr) ? '0 : write_read_q + 1'b1;
      if (write_push && !write_pop) write_fill_q <= write_fill_q + 1'b1;
      else if (!write_push && write_pop) write_fill_q <= write_fill_q - 1'b1;
    end
  end

  // B output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axi_bvalid_o <= 1'b0;
      s_axi_bid_o    <= '0;
      s_axi_bresp_o  <= '0;
    end else if (write_load) begin
      s_axi_bvalid_o <= 1'b1;
      s_axi_bid_o    <= write_source.id;
      s_axi_bresp_o  <= write_source.resp;
    end else if (s_axi_bready_i) begin
      s_axi_bvalid_o <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  logic [TurnIndexWidth-1:0] next_turn;
  logic stall_seen_q;
  domain_t read_domain_q;
  domain_t write_domain_q;

  assign next_turn = (32'(time_i.turn) == Cfg.home_turns - 1) ? '0 : time_i.turn + 1'b1;

  // After a stall beats may spill into later turns, so the turn checks stop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stall_seen_q <= 1'b0;
    else if ((s_axi_rvalid_o && !s_axi_rready_i) || (s_axi_bvalid_o && !s_axi_bready_i))
      stall_seen_q <= 1'b1;
  end

  // Domain of the beat and of the B on the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_domain_q  <= '0;
      write_domain_q <= '0;
    end else begin
      if (read_load) read_domain_q <= read_source.domain;
      if (write_load) write_domain_q <= write_source.domain;
    end
  end

  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_rvalid_o && !s_axi_rready_i |=> s_axi_rvalid_o && $stable(
      {s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o}
  ))
  else $error("lc_port_rsp: R beat changed before it was taken");

  a_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_bvalid_o && !s_axi_bready_i |=> s_axi_bvalid_o && $stable(
      {s_axi_bid_o, s_axi_bresp_o}
  ))
  else $error("lc_port_rsp: B changed before it was taken");

  a_rready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axi_rvalid_o |-> s_axi_rready_i)
  else $error("lc_port_rsp: cluster dropped RREADY, responses of every domain now slip");

  a_bready_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s_axi_bvalid_o |-> s_axi_bready_i)
  else $error("lc_port_rsp: cluster dropped BREADY, responses of every domain now slip");

  a_r_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_rvalid_o && !stall_seen_q |-> tables_i.rsp_owner[time_i.turn] == read_domain_q)
  else $error("lc_port_rsp: R beat outside its domain's response turn");

  a_b_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axi_bvalid_o && !stall_seen_q |->
      tables_i.rsp_owner[time_i.turn] == write_domain_q && time_i.turn_cycle == '0)
  else $error("lc_port_rsp: B outside the first cycle of its domain's response turn");

  a_rd_rsp_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i |-> time_i.run && time_i.turn_cycle == 2'd3 &&
      tables_i.rsp_owner[next_turn] == rd_rsp_i.domain &&
      rd_rsp_i.beats != '0 && rd_rsp_i.beats <= 3'd4)
  else $error("lc_port_rsp: read line presented outside the cycle before its turn");

  a_wr_rsp_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_valid_i |-> time_i.run && time_i.turn_cycle == 2'd3 &&
      tables_i.rsp_owner[next_turn] == wr_rsp_i.domain)
  else $error("lc_port_rsp: write completion presented outside the cycle before its turn");

  a_read_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i && (read_fill_q != '0 || !read_load || !read_source_done) |-> read_room)
  else $error("lc_port_rsp: read line dropped behind a stalled R channel");

  a_write_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_valid_i && (write_fill_q != '0 || !write_load) |-> write_push)
  else $error("lc_port_rsp: write completion dropped behind a stalled B channel");
`endif

endmodule
