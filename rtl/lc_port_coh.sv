// Coherent request port while coherence is not built
//
// Every accepted request is queued in its domain and answered with SLVERR,
// state I and no data. The answer goes out in the first cycle of a response
// turn of the domain, once the request has waited four cycles, oldest first
// and at most one per turn. While the cluster holds an answer, the next ones
// stay queued and wait for a later turn of their domain.

module lc_port_coh
  import lc_pkg::*;
  import lc_port_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter type coh_req_t = lc_coh_req_t,
    parameter type coh_rsp_t = lc_coh_rsp_t,
    parameter int unsigned Depth = 4
) (
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the turn, its cycle and run are read, and of the tables only the
    // partitions and the response calendar
    /* verilator lint_off UNUSEDSIGNAL */
    input lc_time_t time_i,
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic init_done_i,

    input  logic                      coh_req_valid_i,
    output logic                      coh_req_ready_o,
    // Only the partition ID, the tag and the line matter until coherence is built
    /* verilator lint_off UNUSEDSIGNAL */
    input  coh_req_t                  coh_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [MaxDomains-1:0] coh_req_can_accept_o,
    output logic                      coh_rsp_valid_o,
    input  logic                      coh_rsp_ready_i,
    output coh_rsp_t                  coh_rsp_o,

    // Stall report
    output logic      fault_valid_o,
    output lc_fault_t fault_o
);

  localparam int unsigned NumDomains = Cfg.num_domains;
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  // A request may be answered in the cycle after its age reaches this value
  localparam logic [1:0] MinAge = 2'd3;

  typedef logic [CohTagWidth-1:0] tag_t;

  domain_t request_domain_now;
  logic accept;

  assign request_domain_now = request_domain(tables_i, coh_req_i.pid, Cfg.partition_entries);
  assign coh_req_ready_o = coh_req_can_accept_o[request_domain_now];
  assign accept = coh_req_valid_i && coh_req_ready_o;

  // Decision in the last cycle before each response turn
  logic [TurnIndexWidth-1:0] next_turn;
  domain_t next_owner;
  logic decide;
  logic out_free;

  assign next_turn = (32'(time_i.turn) == Cfg.home_turns - 1) ? '0 : time_i.turn + 1'b1;
  assign next_owner = tables_i.rsp_owner[next_turn];
  assign decide = time_i.run && time_i.turn_cycle == 2'd3;
  assign out_free = !coh_rsp_valid_o || coh_rsp_ready_i;

  tag_t [MaxDomains-1:0] head_tag;
  part_id_t [MaxDomains-1:0] head_pid;
  line_offset_t [MaxDomains-1:0] head_line;
  logic [MaxDomains-1:0] issue;

  for (genvar d = 0; d < MaxDomains; d++) begin : g_domain
    if (d < NumDomains) begin : g_used
      tag_t tag_q[Depth];
      part_id_t pid_q[Depth];
      line_offset_t line_q[Depth];
      logic [1:0] age_q[Depth];
      logic [PtrWidth-1:0] write_q;
      logic [PtrWidth-1:0] read_q;
      logic [CountWidth-1:0] fill_q;
      logic push;
      logic head_ready;

      assign push = accept && request_domain_now == domain_t'(d);
      assign issue[d] = decide && next_owner == domain_t'(d) && head_ready && out_free;
      assign head_ready = (fill_q != '0) && (age_q[read_q] >= MinAge);
      assign head_tag[d] = tag_q[read_q];
      assign head_pid[d] = pid_q[read_q];
      assign head_line[d] = line_q[read_q];
      assign coh_req_can_accept_o[d] = init_done_i && (fill_q < CountWidth'(Depth));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int i = 0; i < Depth; i++) begin
            tag_q[i]  <= '0;
            pid_q[i]  <= '0;
            line_q[i] <= '0;
            age_q[i]  <= '0;
          end
          write_q <= '0;
          read_q  <= '0;
          fill_q  <= '0;
        end else begin
          for (int i = 0; i < Depth; i++) begin
            if (push && write_q == PtrWidth'(i)) age_q[i] <= 2'd1;
            else if (age_q[i] != MinAge) age_q[i] <= age_q[i] + 1'b1;
          end
          if (push) begin
            tag_q[write_q] <= coh_req_i.tag;
            pid_q[write_q] <= coh_req_i.pid;
            line_q[write_q] <= coh_req_i.addr[WindowOffsetWidth-1-:LineOffsetWidth];
            write_q <= (write_q == LastPtr) ? '0 : write_q + 1'b1;
          end
          if (issue[d]) read_q <= (read_q == LastPtr) ? '0 : read_q + 1'b1;
          if (push && !issue[d]) fill_q <= fill_q + 1'b1;
          else if (!push && issue[d]) fill_q <= fill_q - 1'b1;
        end
      end
    end else begin : g_unused
      assign issue[d] = 1'b0;
      assign head_tag[d] = '0;
      assign head_pid[d] = '0;
      assign head_line[d] = '0;
      assign coh_req_can_accept_o[d] = 1'b0;
    end
  end

  // Response register and the request behind it
  domain_t rsp_domain_q;
  part_id_t rsp_pid_q;
  line_offset_t rsp_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_rsp_valid_o <= 1'b0;
      coh_rsp_o       <= '0;
      rsp_domain_q    <= '0;
      rsp_pid_q       <= '0;
      rsp_line_q      <= '0;
    end else if (|issue) begin
      coh_rsp_valid_o    <= 1'b1;
      coh_rsp_o          <= '0;
      coh_rsp_o.tag      <= head_tag[next_owner];
      coh_rsp_o.resp     <= LC_RESP_SLVERR;
      coh_rsp_o.state    <= LC_MESI_I;
      coh_rsp_o.has_data <= 1'b0;
      rsp_domain_q       <= next_owner;
      rsp_pid_q          <= head_pid[next_owner];
      rsp_line_q         <= head_line[next_owner];
    end else if (coh_rsp_ready_i) begin
      coh_rsp_valid_o <= 1'b0;
    end
  end

  // One fault per run of stall cycles
  logic stall;
  logic stall_q;

  assign stall = coh_rsp_valid_o && !coh_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q       <= 1'b0;
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      stall_q        <= stall;
      fault_valid_o  <= stall && !stall_q;
      fault_o.kind   <= LC_FAULT_PORT;
      fault_o.domain <= rsp_domain_q;
      fault_o.pid    <= rsp_pid_q;
      fault_o.line   <= rsp_line_q;
    end
  end

`ifndef SYNTHESIS
  logic stall_seen_q;

  // After a stall the held answer leaves late, so the turn check stops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stall_seen_q <= 1'b0;
    else if (stall) stall_seen_q <= 1'b1;
  end

  a_one_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(issue))
  else $error("lc_port_coh: two answers in one turn");

  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_rsp_valid_o && !coh_rsp_ready_i |=> coh_rsp_valid_o && $stable(
      coh_rsp_o
  ))
  else $error("lc_port_coh: response changed before it was taken");

  // A queued answer waits while the register is held, so nothing is overwritten
  a_rsp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall |-> !(|issue))
  else $error("lc_port_coh: answer issued over a held one");

  a_rsp_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      coh_rsp_valid_o && !stall_seen_q |->
      tables_i.rsp_owner[time_i.turn] == rsp_domain_q && time_i.turn_cycle == '0)
  else $error("lc_port_coh: response outside the first cycle of its domain's turn");

  a_ready_after_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) coh_req_ready_o |-> init_done_i)
  else $error("lc_port_coh: request accepted before initialization");
`endif

endmodule
