// Fault log, link counters and interrupt status of lc_cfg
//
// The fault reports of a cycle are registered once, then the first of them
// goes into an empty log and every one of them is counted. The link counters
// saturate, and the interrupt status takes its events from the inputs of one
// cycle in the next.

module lc_cfg_log
  import lc_pkg::*;
  import lc_cfg_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter int unsigned NumSources = 3
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Fault reports, lowest index first
    input logic      [NumSources-1:0] source_valid_i,
    input lc_fault_t [NumSources-1:0] source_fault_i,
    input logic                       fault_clear_i,

    // Link events and the switch
    /* verilator lint_off UNUSEDSIGNAL */
    // The receive lock is only shown in STATUS
    input lc_link_status_t                  link_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            [          23:0] linkdown_timeout_i,
    input logic            [MaxDomains-1:0] crc_error_i,
    input logic            [MaxDomains-1:0] replay_event_i,
    input logic                             commit_i,
    input logic                             switch_refuse_i,

    // Interrupt clear and enable from the registers
    input logic [NumIrqs-1:0] irq_clear_i,
    input logic [NumIrqs-1:0] irq_enable_i,

    output logic                             fault_valid_o,
    output logic                             fault_overflow_o,
    output lc_fault_t                        fault_o,
    output logic      [          31:0]       fault_count_o,
    output logic      [MaxDomains-1:0][31:0] crc_errors_o,
    output logic      [MaxDomains-1:0][31:0] replays_o,
    output logic      [   NumIrqs-1:0]       irq_status_o,
    output logic                             irq_o
);

  localparam int unsigned CountWidth = $clog2(NumSources + 1);

  logic fault_valid_q;
  logic fault_overflow_q;
  lc_fault_t fault_q;
  logic [31:0] fault_count_q;
  logic [MaxDomains-1:0][31:0] crc_errors_q;
  logic [MaxDomains-1:0][31:0] replays_q;
  logic [NumIrqs-1:0] irq_status_q;
  logic [NumIrqs-1:0] irq_clear;

  assign irq_clear = irq_clear_i;

  // First fault of the cycle and the number of faults
  lc_fault_t first_fault;
  logic [CountWidth-1:0] fault_events;
  lc_fault_t first_fault_q;
  logic [CountWidth-1:0] fault_events_q;
  logic [32:0] fault_count_sum;
  logic log_empty;

  always_comb begin
    first_fault  = '0;
    fault_events = '0;
    for (int s = NumSources - 1; s >= 0; s--) begin
      if (source_valid_i[s]) first_fault = source_fault_i[s];
      fault_events = fault_events + CountWidth'(source_valid_i[s]);
    end
  end

  // Faults are staged for one cycle so that the saturating count add starts
  // from a flop rather than from the label response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_fault_q  <= '0;
      fault_events_q <= '0;
    end else begin
      first_fault_q  <= first_fault;
      fault_events_q <= fault_events;
    end
  end

  assign fault_count_sum = {1'b0, fault_count_q} + 33'(fault_events_q);

  // A clear and a new fault in one cycle leave the new fault logged
  assign log_empty = !fault_valid_q || fault_clear_i;

  // Fault log
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_overflow_q <= 1'b0;
      fault_q <= '0;
      fault_count_q <= '0;
    end else begin
      if (fault_events_q != '0) begin
        fault_count_q <= fault_count_sum[32] ? '1 : fault_count_sum[31:0];
      end

      if (fault_events_q != '0 && log_empty) begin
        fault_valid_q <= 1'b1;
        fault_overflow_q <= fault_events_q > CountWidth'(1);
        fault_q <= first_fault_q;
      end else if (fault_events_q != '0) begin
        fault_overflow_q <= 1'b1;
      end else if (fault_clear_i) begin
        fault_valid_q <= 1'b0;
        fault_overflow_q <= 1'b0;
        fault_q <= '0;
      end
    end
  end

  // Link counters, domains past Cfg.num_domains stay at zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_errors_q <= '0;
      replays_q <= '0;
    end else begin
      for (int d = 0; d < int'(Cfg.num_domains); d++) begin
        if (crc_error_i[d] && crc_errors_q[d] != '1) crc_errors_q[d] <= crc_errors_q[d] + 32'd1;
        if (replay_event_i[d] && replays_q[d] != '1) replays_q[d] <= replays_q[d] + 32'd1;
      end
    end
  end

  // Interrupt events
  lc_link_state_e link_state_q;
  logic mismatch_q;
  logic [SessionWidth-1:0] session_q;
  logic timeout_armed_q;
  logic [23:0] down_cycles_q;
  logic link_up;
  logic [NumIrqs-1:0] irq_set;
  logic timeout_expired;

  assign link_up = link_status_i.state == LC_LINK_UP;
  assign timeout_expired = timeout_armed_q && !link_up && down_cycles_q >= linkdown_timeout_i;

  always_comb begin
    irq_set = '0;
    irq_set[IrqFault] = fault_events_q != '0;
    irq_set[IrqLinkUp] = link_up && link_state_q != LC_LINK_UP;
    irq_set[IrqLinkDown] = !link_up && link_state_q == LC_LINK_UP;
    irq_set[IrqMismatch] = link_status_i.schedule_mismatch && !mismatch_q;
    irq_set[IrqPeerReset] = link_status_i.session != session_q && link_status_i.peer_fresh;
    irq_set[IrqTimeout] = timeout_expired;
    irq_set[IrqSwitchDone] = commit_i;
    irq_set[IrqSwitchRefused] = switch_refuse_i || link_status_i.table_mismatch_rise;
  end

  // The timeout is counted from the cycle the link leaves UP, once per
  // outage, because the controller's own expiry pulse does not reach us.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_state_q <= LC_LINK_RESET;
      mismatch_q <= 1'b0;
      session_q <= '0;
      timeout_armed_q <= 1'b0;
      down_cycles_q <= '0;
      irq_status_q <= '0;
    end else begin
      link_state_q <= link_status_i.state;
      mismatch_q <= link_status_i.schedule_mismatch;
      session_q <= link_status_i.session;

      if (link_up) begin
        timeout_armed_q <= 1'b1;
        down_cycles_q   <= '0;
      end else if (timeout_expired) begin
        timeout_armed_q <= 1'b0;
      end else if (timeout_armed_q) begin
        down_cycles_q <= down_cycles_q + 24'd1;
      end

      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_i);

  assign fault_valid_o = fault_valid_q;
  assign fault_overflow_o = fault_overflow_q;
  assign fault_o = fault_q;
  assign fault_count_o = fault_count_q;
  assign crc_errors_o = crc_errors_q;
  assign replays_o = replays_q;
  assign irq_status_o = irq_status_q;

`ifndef SYNTHESIS
  // Counters saturate and never fall
  a_fault_count_grows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> fault_count_q >= $past(
      fault_count_q
  ))
  else $error("lc_cfg_log: FAULT_COUNT fell");

  // An interrupt bit falls only when software clears it
  a_irq_clear_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> (($past(
      irq_status_q
  ) & ~irq_status_q) & ~$past(
      irq_clear
  )) == '0)
  else $error("lc_cfg_log: interrupt status bit fell without a clear");

  // A logged fault stays until it is cleared
  a_log_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fault_valid_q && !fault_clear_i |=> fault_valid_q && fault_q == $past(
      fault_q
  ))
  else $error("lc_cfg_log: logged fault changed without a clear");
`endif

endmodule
