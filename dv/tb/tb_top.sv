// Top-level testbench of the two-die system

module tb_top;
  import lc_tb_pkg::*;
  import lc_tb_tests_pkg::*;
  import lc_tb_port_tests_pkg::*;
  import lc_tb_coh_tests_pkg::*;
  import lc_tb_sem_tests_pkg::*;
  import lc_tb_reconf_tests_pkg::*;
  import lc_tb_reconf2_tests_pkg::*;
  import lc_tb_coh3_tests_pkg::*;
  import lc_tb_resume_tests_pkg::*;
  import lc_tb_retry_tests_pkg::*;
  import lc_tb_agree_tests_pkg::*;
  import lc_tb_coh4_tests_pkg::*;
  import lc_tb_resend_tests_pkg::*;
  import lc_tb_ctl_tests_pkg::*;

  bit clk;
  bit [1:0] clock_on;
  logic clk_a;
  logic clk_b;
  lc_tb_trace_t [1:0][3:0] trace_a;
  lc_tb_trace_t [1:0][3:0] trace_b;

  string test_name;
  string report_name;
  int seed;
  longint max_cycles;
  lc_tb_tests tests;
  lc_tb_port_tests port_tests;
  lc_tb_coh_tests coh_tests;
  lc_tb_sem_tests sem_tests;
  lc_tb_reconf_tests reconf_tests;
  lc_tb_reconf2_tests reconf2_tests;
  lc_tb_coh3_tests coh3_tests;
  lc_tb_resume_tests resume_tests;
  lc_tb_resume_sem_tests resume_sem_tests;
  lc_tb_retry_tests retry_tests;
  lc_tb_retry_switch_tests retry_switch_tests;
  lc_tb_agree_tests agree_tests;
  lc_tb_coh4_tests coh4_tests;
  lc_tb_resend_tests resend_tests;
  lc_tb_ctl_tests ctl_tests;

  lc_tb_system #(
      .Sys(0)
  ) u_sys_a (
      .clk_i  (clk_a),
      .trace_o(trace_a)
  );

  lc_tb_system #(
      .Sys(1)
  ) u_sys_b (
      .clk_i  (clk_b),
      .trace_o(trace_b)
  );

  // Clock and resets are two-state, so both dies start in reset before the first edge
  initial forever #5 clk = ~clk;

  // A system's clock starts once a test brings it up or releases a reset of
  // it, and never stops. A system that a test leaves in reset is not
  // simulated at all, which nearly halves the run time of single-system tests.
  initial clock_on = 2'b00;

  always @(negedge clk) begin
    for (int s = 0; s < 2; s++)
    if (envs[s] != null && (envs[s].clock_on || envs[s].rst_n[0] || envs[s].rst_n[1]))
      clock_on[s] <= 1'b1;
  end

  assign clk_a = clk && clock_on[0];
  assign clk_b = clk && clock_on[1];

  always @(posedge clk) begin
    cycle_now <= cycle_now + 1;
    ->tick;
  end

  // Paired-run comparison of the selected domains, every cycle
  function automatic string trace_diff(lc_tb_trace_t a, lc_tb_trace_t b);
    string s;
    s = "";
    if (a.flags != b.flags) s = {s, $sformatf(" flags %03b/%03b", a.flags, b.flags)};
    if (a.ar != b.ar || (a.ar && (a.ar_id != b.ar_id || a.ar_addr != b.ar_addr)))
      s = {s, $sformatf(" ar %0d/%0d", a.ar, b.ar)};
    if (a.aw != b.aw || (a.aw && (a.aw_id != b.aw_id || a.aw_addr != b.aw_addr)))
      s = {s, $sformatf(" aw %0d/%0d", a.aw, b.aw)};
    if (a.w != b.w || a.w_data != b.w_data || a.w_strb != b.w_strb) s = {s, " w"};
    if (a.r != b.r || a.r_id != b.r_id || a.r_data != b.r_data || a.r_resp != b.r_resp ||
        a.r_last != b.r_last)
      s = {
        s,
        $sformatf(
            " r %0d/%0d id %02h/%02h resp %0d/%0d", a.r, b.r, a.r_id, b.r_id, a.r_resp, b.r_resp
        )
      };
    if (a.b != b.b || a.b_id != b.b_id || a.b_resp != b.b_resp)
      s = {s, $sformatf(" b %0d/%0d id %02h/%02h", a.b, b.b, a.b_id, b.b_id)};
    if (a.coh_req != b.coh_req || a.coh_rsp != b.coh_rsp || a.coh_tag != b.coh_tag ||
        a.coh_resp != b.coh_resp || a.coh_state != b.coh_state || a.coh_data != b.coh_data)
      s = {s, $sformatf(" coh req %0d/%0d rsp %0d/%0d", a.coh_req, b.coh_req, a.coh_rsp, b.coh_rsp)};
    if (a.coh_snp != b.coh_snp || a.coh_snp_op != b.coh_snp_op || a.coh_snp_addr != b.coh_snp_addr ||
        a.coh_answer != b.coh_answer)
      s = {s, $sformatf(" snoop %0d/%0d answer %0d/%0d", a.coh_snp, b.coh_snp, a.coh_answer, b.coh_answer)};
    if (a.m_ar != b.m_ar || a.m_ar_id != b.m_ar_id || a.m_ar_addr != b.m_ar_addr)
      s = {s, $sformatf(" m_ar %0d/%0d", a.m_ar, b.m_ar)};
    if (a.m_aw != b.m_aw || a.m_aw_addr != b.m_aw_addr)
      s = {s, $sformatf(" m_aw %0d/%0d", a.m_aw, b.m_aw)};
    if (a.m_w != b.m_w || a.m_w_data != b.m_w_data || a.m_w_strb != b.m_w_strb) s = {s, " m_w"};
    if (a.m_r != b.m_r || a.m_r_id != b.m_r_id || a.m_r_data != b.m_r_data) s = {s, " m_r"};
    if (a.m_b != b.m_b || a.m_b_id != b.m_b_id) s = {s, " m_b"};
    if (a.irq_domain != b.irq_domain) s = {s, $sformatf(" irq_domain %0d/%0d", a.irq_domain, b.irq_domain)};
    return s;
  endfunction

  // Memory reads of system 0, counted only for the retry tests that check them
  bit count_mem_reads;

  always @(negedge clk)
    if (count_mem_reads)
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) if (trace_a[die][d].m_ar) note_mem_read(die, trace_a[die][d].m_ar_addr);

  // Memory requests of system 0, for the tests that time their steps from them
  always @(negedge clk)
    if (mem_watch_on)
      for (int die = 0; die < 2; die++)
        for (int d = 0; d < 4; d++) begin
          if (trace_a[die][d].m_ar) note_mem_request(die, 1'b0, trace_a[die][d].m_ar_addr);
          if (trace_a[die][d].m_aw) note_mem_request(die, 1'b1, trace_a[die][d].m_aw_addr);
        end

  // Snoop filter cancels and session starts of die 0's home in system 0.
  // The joined netlist has none of these names, so its build leaves the probe out.
`ifndef LC_NETLIST
  always @(negedge clk)
    if (home_probe_on)
      note_home(u_sys_a.g_die[0].u_bridge.u_home.u_coh.u_sf.req_valid_i &&
                    u_sys_a.g_die[0].u_bridge.u_home.u_coh.u_sf.start_o.started,
                int'(u_sys_a.g_die[0].u_bridge.u_home.u_coh.u_sf.req_i.domain),
                int'(u_sys_a.g_die[0].u_bridge.u_home.u_coh.u_sf.req_i.source),
                int'(u_sys_a.g_die[0].u_bridge.u_home.u_coh.u_sf.req_i.id),
                u_sys_a.g_die[0].u_bridge.u_home.u_coh.u_hold.sf_cancel_valid_i,
                int'(u_sys_a.g_die[0].u_bridge.u_home.u_coh.u_sf.cancel_o.domain),
                int'(u_sys_a.g_die[0].u_bridge.u_home.u_coh.u_sf.cancel_o.source),
                int'(u_sys_a.g_die[0].u_bridge.u_home.u_coh.u_sf.cancel_o.id),
                u_sys_a.g_die[0].u_bridge.u_home.session_reset_i,
                u_sys_a.g_die[0].u_bridge.u_home.peer_fresh_i);
`endif

  always @(negedge clk) begin
    if (compare_on) begin
      for (int die = 0; die < 2; die++) begin
        for (int d = 0; d < 4; d++) begin
          if (compare_mask[die][d] && trace_a[die][d] != trace_b[die][d]) begin
            trace_mismatches++;
            if (trace_mismatches <= 3)
              tb_error($sformatf(
                       "die%0d domain %0d port trace differs between the paired runs:%s",
                       die,
                       d,
                       trace_diff(
                           trace_a[die][d], trace_b[die][d]
                       )
                       ));
          end
        end
      end
    end
  end

  initial begin
    cycle_now = 0;
    error_count = 0;
    first_error = "";
    compare_on = 1'b0;
    compare_mask = '1;
    trace_mismatches = 0;
    if (envs[0] == null) envs[0] = new(0);
    if (envs[1] == null) envs[1] = new(1);
    if (!$value$plusargs("test=%s", test_name)) test_name = "bringup";
    if (!$value$plusargs("name=%s", report_name)) report_name = test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    coh_tests = new(seed);
    port_tests = coh_tests;
    sem_tests = new(seed);
    reconf_tests = new(seed);
    reconf2_tests = new(seed);
    coh3_tests = new(seed);
    resume_tests = new(seed);
    resume_sem_tests = new(seed);
    retry_tests = new(seed);
    retry_switch_tests = new(seed);
    agree_tests = new(seed);
    coh4_tests = new(seed);
    resend_tests = new(seed);
    ctl_tests = new(seed);
    count_mem_reads = retry_tests.owns_retry(test_name);
    if (sem_tests.owns(test_name)) tests = sem_tests;
    else if (coh4_tests.owns_coh4(test_name)) tests = coh4_tests;
    else if (resend_tests.owns_resend(test_name)) tests = resend_tests;
    else if (resume_tests.owns_resume(test_name)) tests = resume_tests;
    else if (resume_sem_tests.owns_resume_sem(test_name)) tests = resume_sem_tests;
    else if (retry_tests.owns_retry(test_name)) tests = retry_tests;
    else if (retry_switch_tests.owns_retry_switch(test_name)) tests = retry_switch_tests;
    else if (agree_tests.owns_agree(test_name)) tests = agree_tests;
    else if (ctl_tests.owns_ctl(test_name)) tests = ctl_tests;
    else if (coh3_tests.owns_coh3(test_name)) tests = coh3_tests;
    else if (reconf2_tests.owns_reconf2(test_name)) tests = reconf2_tests;
    else if (reconf_tests.owns_reconf(test_name)) tests = reconf_tests;
    else tests = coh_tests;
    tests.keep_going = $test$plusargs("keep_going");
    tests.perturb = $test$plusargs("perturb");
    if ($value$plusargs("parts=%d", tests.parts)) begin
      if (!$value$plusargs("part=%d", tests.part)) tests.part = 0;
      if (tests.parts < 1 || tests.part < 0 || tests.part >= tests.parts)
        tb_error($sformatf("part %0d of %0d does not exist", tests.part, tests.parts));
    end

    fork
      if (coh4_tests.owns_coh4(test_name)) coh4_tests.run_coh4(test_name);
      else if (resend_tests.owns_resend(test_name)) resend_tests.run_resend(test_name);
      else if (resume_tests.owns_resume(test_name)) resume_tests.run_resume(test_name);
      else if (resume_sem_tests.owns_resume_sem(test_name)) resume_sem_tests.run_resume_sem(test_name);
      else if (retry_tests.owns_retry(test_name)) retry_tests.run_retry(test_name);
      else if (retry_switch_tests.owns_retry_switch(test_name)) retry_switch_tests.run_retry_switch(test_name);
      else if (agree_tests.owns_agree(test_name)) agree_tests.run_agree(test_name);
      else if (ctl_tests.owns_ctl(test_name)) ctl_tests.run_ctl(test_name);
      else if (reconf2_tests.owns_reconf2(test_name)) reconf2_tests.run_reconf2(test_name);
      else if (reconf_tests.owns_reconf(test_name)) reconf_tests.run_reconf(test_name);
      else if (coh3_tests.owns_coh3(test_name)) coh3_tests.run_coh3(test_name);
      else if (coh_tests.owns_coh(test_name)) coh_tests.run_coh(test_name);
      else if (port_tests.owns(test_name)) port_tests.run_port(test_name);
      else if (sem_tests.owns(test_name)) sem_tests.run_sem(test_name);
      else tests.run(test_name);
      begin
        while (cycle_now < max_cycles) @(posedge clk);
        tb_error($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      end
      begin
        while (error_count == 0 || tests.keep_going) @(posedge clk);
        repeat (4) @(posedge clk);
      end
    join_any
    tests.end_test(report_name);
  end

endmodule
