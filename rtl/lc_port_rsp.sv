// R and B drivers of the AXI slave
//
// lc_trk presents a read line or a write completion in the cycle before the
// response turn of its domain, and only when we reported room for it one cycle
// earlier. We load its first R beat (or its B) into the output register in that
// cycle, so it is on the port in the turn's first cycle, and keep the line to
// drive its later beats. When the cluster stalls a channel, the lines and
// completions behind the held one wait in a short queue here and the rest stay
// in their trackers. A new line or B only ever starts in the first cycle of a
// turn, so the channel falls back into the calendar once the queue has drained.

module lc_port_rsp
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type line_rsp_t = lc_line_rsp_t
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the turn cycle and run are used, the rest feeds the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t   time_i,
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic      rd_rsp_valid_i,
    input  line_rsp_t rd_rsp_i,
    output logic      rd_rsp_room_o,
    input  logic      wr_rsp_valid_i,
    // A write completion carries no data or beat plan
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_rsp_t wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      wr_rsp_room_o,

    output logic                  s_axi_rvalid_o,
    input  logic                  s_axi_rready_i,
    output logic [AxiIdWidth-1:0] s_axi_rid_o,
    output logic [ DataWidth-1:0] s_axi_rdata_o,
    output logic [           1:0] s_axi_rresp_o,
    output logic                  s_axi_rlast_o,
    output logic                  s_axi_bvalid_o,
    input  logic                  s_axi_bready_i,
    output logic [AxiIdWidth-1:0] s_axi_bid_o,
    output logic [           1:0] s_axi_bresp_o,

    // Stall reports, 0 R and 1 B
    output logic      [1:0] fault_valid_o,
    output lc_fault_t [1:0] fault_o
);

  // The R queue holds the line being sent and one waiting line, the B queue
  // one waiting completion
  localparam int unsigned ReadDepth = 2;
  localparam int unsigned ReadPtrWidth = 1;
  localparam int unsigned ReadCountWidth = 2;
  localparam logic [TurnCycleWidth-1:0] LastCycle = TurnCycleWidth'(Cfg.turn_cycles - 1);
  localparam int unsigned BeatWidth = 2;

  typedef logic [LineBeats-1:0][DataWidth-1:0] line_beats_t;

  typedef struct packed {
    domain_t               domain;
    logic [AxiIdWidth-1:0] id;
    line_offset_t          line;
    part_id_t              pid;
    lc_resp_e              resp;
  } write_done_t;

  // A line or B starts only where lc_trk would present one
  logic start_cycle;

  assign start_cycle = time_i.run && (time_i.turn_cycle == LastCycle);

  // Read lines behind the output register
  line_rsp_t read_q[ReadDepth];
  logic [ReadPtrWidth-1:0] read_write_q;
  logic [ReadPtrWidth-1:0] read_read_q;
  logic [ReadCountWidth-1:0] read_fill_q;
  logic [BeatWidth-1:0] read_beat_q;

  line_rsp_t read_source;
  logic [BeatWidth-1:0] read_source_beat;
  logic read_source_valid;
  logic read_source_done;
  logic read_load;
  logic read_push;
  logic read_pop;
  logic [BeatWidth-1:0] read_lane;
  line_beats_t read_source_beats;

  assign read_source = (read_fill_q != '0) ? read_q[read_read_q] : rd_rsp_i;
  assign read_source_beat = (read_fill_q != '0) ? read_beat_q : '0;
  assign read_source_valid = (read_fill_q != '0) || rd_rsp_valid_i;
  assign read_source_done = {1'b0, read_source_beat} + 1'b1 >= read_source.beats;
  assign read_load = read_source_valid && (!s_axi_rvalid_o || s_axi_rready_i) &&
      ((read_source_beat != '0) || start_cycle);
  assign read_lane = read_source.lane[read_source_beat];
  assign read_source_beats = read_source.data;

  // The arriving line is kept unless its only beat goes straight out. We
  // report room only while no queued line is waiting to start, which leaves an
  // entry free for the presented line and puts the channel back on the
  // calendar one line after a stall.
  assign read_pop = (read_fill_q != '0) && read_load && read_source_done;
  assign read_push = rd_rsp_valid_i && !((read_fill_q == '0) && read_load && read_source_done);
  assign rd_rsp_room_o = (read_fill_q == '0) || ((read_fill_q == 2'd1) && (read_beat_q != '0));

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
      if (read_push) read_write_q <= read_write_q + 1'b1;
      if (read_pop) read_read_q <= read_read_q + 1'b1;
      if (read_push && !read_pop) read_fill_q <= read_fill_q + 1'b1;
      else if (!read_push && read_pop) read_fill_q <= read_fill_q - 1'b1;
      if (read_load) read_beat_q <= read_source_done ? '0 : read_source_beat + 1'b1;
    end
  end

  // R output register and the request behind its beat
  domain_t read_domain_q;
  part_id_t read_pid_q;
  line_offset_t read_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axi_rvalid_o <= 1'b0;
      s_axi_rid_o    <= '0;
      s_axi_rresp_o  <= '0;
      s_axi_rlast_o  <= 1'b0;
      read_domain_q  <= '0;
      read_pid_q     <= '0;
      read_line_q    <= '0;
    end else if (read_load) begin
      s_axi_rvalid_o <= 1'b1;
      s_axi_rid_o    <= read_source.axi_id;
      s_axi_rresp_o  <= read_source.resp;
      s_axi_rlast_o  <= read_source.burst_last && read_source_done;
      read_domain_q  <= read_source.domain;
      read_pid_q     <= read_source.pid;
      read_line_q    <= read_source.line;
    end else if (s_axi_rready_i) begin
      s_axi_rvalid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_load) s_axi_rdata_o <= read_source_beats[read_lane];
  end

  // Write completion waiting behind the output register
  write_done_t write_q;
  logic write_full_q;

  write_done_t write_new;
  write_done_t write_source;
  logic write_source_valid;
  logic write_load;
  logic write_push;
  logic write_pop;

  assign write_new.domain = wr_rsp_i.domain;
  assign write_new.id = wr_rsp_i.axi_id;
  assign write_new.line = wr_rsp_i.line;
  assign write_new.pid = wr_rsp_i.pid;
  assign write_new.resp = wr_rsp_i.resp;

  assign write_source = write_full_q ? write_q : write_new;
  assign write_source_valid = write_full_q || wr_rsp_valid_i;
  assign write_load = write_source_valid && (!s_axi_bvalid_o || s_axi_bready_i) && start_cycle;
  assign write_pop = write_full_q && write_load;
  assign write_push = wr_rsp_valid_i && !(!write_full_q && write_load);
  assign wr_rsp_room_o = !write_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      write_full_q <= 1'b0;
    end else begin
      if (write_push) write_q <= write_new;
      if (write_push) write_full_q <= 1'b1;
      else if (write_pop) write_full_q <= 1'b0;
    end
  end

  // B output register and the request behind it
  domain_t write_domain_q;
  part_id_t write_pid_q;
  line_offset_t write_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_axi_bvalid_o <= 1'b0;
      s_axi_bid_o    <= '0;
      s_axi_bresp_o  <= '0;
      write_domain_q <= '0;
      write_pid_q    <= '0;
      write_line_q   <= '0;
    end else if (write_load) begin
      s_axi_bvalid_o <= 1'b1;
      s_axi_bid_o    <= write_source.id;
      s_axi_bresp_o  <= write_source.resp;
      write_domain_q <= write_source.domain;
      write_pid_q    <= write_source.pid;
      write_line_q   <= write_source.line;
    end else if (s_axi_bready_i) begin
      s_axi_bvalid_o <= 1'b0;
    end
  end

  // One fault per run of stall cycles, naming the held response
  logic read_stall;
  logic write_stall;
  logic read_stall_q;
  logic write_stall_q;

  assign read_stall  = s_axi_rvalid_o && !s_axi_rready_i;
  assign write_stall = s_axi_bvalid_o && !s_axi_bready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_stall_q  <= 1'b0;
      write_stall_q <= 1'b0;
      fault_valid_o <= '0;
      fault_o       <= '0;
    end else begin
      read_stall_q <= read_stall;
      write_stall_q <= write_stall;
      fault_valid_o[0] <= read_stall && !read_stall_q;
      fault_valid_o[1] <= write_stall && !write_stall_q;
      fault_o[0].kind <= LC_FAULT_PORT;
      fault_o[0].domain <= read_domain_q;
      fault_o[0].pid <= read_pid_q;
      fault_o[0].line <= read_line_q;
      fault_o[1].kind <= LC_FAULT_PORT;
      fault_o[1].domain <= write_domain_q;
      fault_o[1].pid <= write_pid_q;
      fault_o[1].line <= write_line_q;
    end
  end

`ifndef SYNTHESIS
  // Once a ready has been high for this many running cycles, every response
  // lc_trk presents goes straight to the port again
  localparam int unsigned ResyncCycles = 20;
  localparam int unsigned RunWidth = $clog2(ResyncCycles + 1);

  logic [TurnIndexWidth-1:0] next_turn;
  logic stall_seen_q;
  logic [RunWidth-1:0] read_ready_run_q;
  logic [RunWidth-1:0] write_ready_run_q;

  assign next_turn = (32'(time_i.turn) == Cfg.home_turns - 1) ? '0 : time_i.turn + 1'b1;

  // After a stall beats may spill into later turns, so the turn checks stop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stall_seen_q <= 1'b0;
    else if (read_stall || write_stall) stall_seen_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ready_run_q  <= '0;
      write_ready_run_q <= '0;
    end else begin
      if (!s_axi_rready_i) read_ready_run_q <= '0;
      else if (time_i.run && read_ready_run_q != RunWidth'(ResyncCycles))
        read_ready_run_q <= read_ready_run_q + 1'b1;
      if (!s_axi_bready_i) write_ready_run_q <= '0;
      else if (time_i.run && write_ready_run_q != RunWidth'(ResyncCycles))
        write_ready_run_q <= write_ready_run_q + 1'b1;
    end
  end

  // Lines and completions in the order lc_trk presented them, kept apart
  // from the queue pointers above to check them
  line_rsp_t read_order[$];
  write_done_t write_order[$];
  logic read_order_ok_q;
  logic write_order_ok_q;

  always @(posedge clk_i) begin
    read_order_ok_q  <= 1'b1;
    write_order_ok_q <= 1'b1;
    if (!rst_ni) begin
      read_order.delete();
      write_order.delete();
    end else begin
      if (rd_rsp_valid_i) read_order.push_back(rd_rsp_i);
      if (wr_rsp_valid_i) write_order.push_back(write_new);
      if (read_load && read_source_beat == '0) begin
        read_order_ok_q <= read_order.size() != 0 && read_order[0] == read_source;
        if (read_order.size() != 0) void'(read_order.pop_front());
      end
      if (write_load) begin
        write_order_ok_q <= write_order.size() != 0 && write_order[0] == write_source;
        if (write_order.size() != 0) void'(write_order.pop_front());
      end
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

  // Nothing is dropped: lc_trk presents only into room we reported
  a_read_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i |-> read_fill_q < ReadCountWidth'(ReadDepth))
  else $error("lc_port_rsp: read line presented with the queue full");

  a_write_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_i |-> !write_full_q)
  else $error("lc_port_rsp: write completion presented with the queue full");

  // Order kept: every line and B leaves in the order it was presented
  a_read_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_order_ok_q)
  else $error("lc_port_rsp: read line started out of order");

  a_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_order_ok_q)
  else $error("lc_port_rsp: write completion sent out of order");

  // Taken when ready is high: once a stall has ended, a response presented
  // goes onto the port at once
  a_read_resync :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_rsp_valid_i && s_axi_rready_i && read_ready_run_q == RunWidth'(ResyncCycles) |->
      read_fill_q == '0 && read_load)
  else $error("lc_port_rsp: read line still queued long after RREADY returned");

  a_write_resync :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_rsp_valid_i && s_axi_bready_i && write_ready_run_q == RunWidth'(ResyncCycles) |->
      !write_full_q && write_load)
  else $error("lc_port_rsp: write completion still queued long after BREADY returned");
`endif

endmodule
