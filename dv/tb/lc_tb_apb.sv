// APB4 master with a partition ID sideband

module lc_tb_apb
  import lc_tb_pkg::*;
#(
    parameter int Sys = 0,
    parameter int Die = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        psel_o,
    output logic        penable_o,
    output logic        pwrite_o,
    output logic [15:0] paddr_o,
    output logic [31:0] pwdata_o,
    output logic [ 3:0] pstrb_o,
    output logic [ 2:0] pprot_o,
    output logic [ 3:0] pid_o,
    input  logic        pready_i,
    input  logic [31:0] prdata_i,
    input  logic        pslverr_i
);

  localparam int WriteBound = 16;
  localparam int TransferTimeout = 20000;

  typedef enum int {
    Idle,
    Setup,
    Access
  } phase_e;

  phase_e phase;
  lc_tb_apb_cmd current;
  bit finished;
  int waited;

  function automatic lc_tb_env env();
    if (envs[Sys] == null) envs[Sys] = new(Sys);
    return envs[Sys];
  endfunction

  initial begin
    phase = Idle;
    finished = 1'b0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
    pid_o = '0;
  end

  // Completion
  always @(posedge clk_i) begin
    if (phase == Access && !finished) begin
      waited++;
      if (pready_i) begin
        current.rdata = prdata_i;
        current.slverr = pslverr_i;
        current.end_cycle = cycle_now;
        finished = 1'b1;
        if (current.write && env().init_seen[Die] &&
            current.end_cycle - current.start_cycle + 1 > WriteBound)
          tb_error($sformatf("sys%0d apb%0d: write to %03h took %0d cycles", Sys, Die,
                             current.addr, current.end_cycle - current.start_cycle + 1));
      end else if (waited > TransferTimeout) begin
        tb_error($sformatf("sys%0d apb%0d: no PREADY for %03h", Sys, Die, current.addr));
        finished = 1'b1;
        current.slverr = 1'b1;
      end
    end
  end

  // Setup and access phases
  always @(negedge clk_i) begin
    if (!rst_ni && phase != Idle) begin
      current.done = 1'b1;
      current.slverr = 1'b1;
      phase = Idle;
      finished = 1'b0;
    end
    if (phase == Access && finished) begin
      current.done = 1'b1;
      finished = 1'b0;
      phase = Idle;
    end
    if (phase == Setup) begin
      penable_o = 1'b1;
      phase = Access;
      waited = 0;
    end
    if (phase == Idle) begin
      psel_o = 1'b0;
      penable_o = 1'b0;
      if (rst_ni && env().apb_q[Die].size() > 0) begin
        current = env().apb_q[Die].pop_front();
        current.start_cycle = cycle_now;
        psel_o = 1'b1;
        pwrite_o = current.write;
        paddr_o = current.addr;
        pwdata_o = current.data;
        pstrb_o = 4'hF;
        pprot_o = 3'd0;
        pid_o = current.pid;
        phase = Setup;
      end
    end
  end

endmodule
