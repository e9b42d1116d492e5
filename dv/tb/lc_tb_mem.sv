// Local memory model, an AXI4 slave with a fixed first-beat latency

module lc_tb_mem
  import lc_tb_pkg::*;
#(
    parameter int Sys = 0,
    parameter int Die = 0
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         awvalid_i,
    output logic         awready_o,
    input  logic [  7:0] awid_i,
    input  logic [ 47:0] awaddr_i,
    input  logic [  7:0] awlen_i,
    input  logic [  2:0] awsize_i,
    input  logic [  1:0] awburst_i,
    input  logic         wvalid_i,
    output logic         wready_o,
    input  logic [127:0] wdata_i,
    input  logic [ 15:0] wstrb_i,
    input  logic         wlast_i,
    output logic         bvalid_o,
    input  logic         bready_i,
    output logic [  7:0] bid_o,
    output logic [  1:0] bresp_o,
    input  logic         arvalid_i,
    output logic         arready_o,
    input  logic [  7:0] arid_i,
    input  logic [ 47:0] araddr_i,
    input  logic [  7:0] arlen_i,
    input  logic [  2:0] arsize_i,
    input  logic [  1:0] arburst_i,
    output logic         rvalid_o,
    input  logic         rready_i,
    output logic [  7:0] rid_o,
    output logic [127:0] rdata_o,
    output logic [  1:0] rresp_o,
    output logic         rlast_o,
    input  logic         rready_expect_i,
    input  logic         bready_expect_i
);

  localparam int MaxReads = 256;
  localparam int MaxWrites = 64;
  localparam int MaxWritesPerDomain = 16;

  typedef struct {
    bit [7:0]  id;
    bit [47:0] addr;
    longint    due;
    int        beat;
    bit        error;
  } read_t;

  typedef struct {
    bit [7:0]  id;
    bit [47:0] addr;
    longint    aw_cycle;
    longint    due;
    int        beats;
    bit        error;
    bit [127:0] data[4];
    bit [15:0] strb[4];
  } write_t;

  read_t reads[$];
  write_t writes[$];
  int current_read;
  int reads_by_id[bit [7:0]];
  int writes_by_domain[4];
  int active_read;
  lc_tb_rng rng;
  longint out_of_reset;
  int checks_reported;

  function automatic lc_tb_env env();
    if (envs[Sys] == null) envs[Sys] = new(Sys);
    return envs[Sys];
  endfunction

  function automatic bit line_error(bit [47:0] addr);
    return env().model.mem_err[Die].exists(addr[47:6]);
  endfunction

  function automatic void complain(string msg);
    if (checks_reported < 10) tb_error($sformatf("sys%0d mem%0d: %s", Sys, Die, msg));
    checks_reported++;
  endfunction

  initial begin
    active_read = -1;
    out_of_reset = 0;
    checks_reported = 0;
  end

  // The memory holds every request ready high
  assign awready_o = 1'b1;
  assign arready_o = 1'b1;
  assign wready_o  = 1'b1;

  // Requests and data from the bridge
  always @(posedge clk_i) begin
    longint c;
    c = cycle_now;
    if (verbose && rst_ni && (awvalid_i || wvalid_i || bvalid_o))
      tb_info($sformatf("sys%0d mem%0d aw %0d id %02h addr %012h w %0d strb %04h last %0d b %0d", Sys,
                        Die, awvalid_i, awid_i, awaddr_i, wvalid_i, wstrb_i, wlast_i, bvalid_o));
    if (!rst_ni) begin
      reads.delete();
      writes.delete();
      reads_by_id.delete();
      foreach (writes_by_domain[d]) writes_by_domain[d] = 0;
      active_read = -1;
      out_of_reset = 0;
    end else begin
      out_of_reset++;

      if (out_of_reset > 2 && (!rready_expect_i || !bready_expect_i))
        complain("m_axi_rready_o or m_axi_bready_o low out of reset");

      if (rvalid_o && rready_i && active_read >= 0) begin
        reads[active_read].beat++;
        if (reads[active_read].beat == 4) begin
          reads_by_id.delete(reads[active_read].id);
          reads.delete(active_read);
        end
        active_read = -1;
      end

      if (bvalid_o && bready_i) begin
        foreach (writes[i]) begin
          if (writes[i].id == bid_o && writes[i].beats == 4 && writes[i].due <= c) begin
            writes_by_domain[writes[i].id[1:0]]--;
            writes.delete(i);
            break;
          end
        end
      end

      if (arvalid_i) begin
        read_t r;
        if (arlen_i != 8'd3 || arsize_i != 3'd4 || arburst_i != BurstIncr || araddr_i[5:0] != 0)
          complain($sformatf("AR len %0d size %0d burst %0d addr %012h is not one aligned line",
                             arlen_i, arsize_i, arburst_i, araddr_i));
        if (env().mem_range_check[Die] && (araddr_i < env().model.cfg[Die].mem_base ||
            araddr_i - env().model.cfg[Die].mem_base >= 48'(WindowBytes)))
          complain($sformatf("AR addr %012h outside this die's memory", araddr_i));
        if (reads_by_id.exists(arid_i))
          complain($sformatf("AR id %02h reused while outstanding", arid_i));
        if (reads.size() >= MaxReads) complain("more than 256 reads outstanding");
        r.id = arid_i;
        r.addr = araddr_i;
        r.due = c + longint'(env().mem_latency[Die]);
        if (rng == null) rng = new(64'(Sys * 2 + Die + 17));
        if (env().mem_jitter) r.due += longint'(rng.range(0, 12));
        r.beat = 0;
        r.error = line_error(araddr_i);
        reads.push_back(r);
        reads_by_id[arid_i] = 1;
        env().record_home(Die, int'(env().model.cfg[Die].group_owner[arid_i[6:3]]), c, 0);
      end

      if (awvalid_i) begin
        write_t w;
        if (awlen_i != 8'd3 || awsize_i != 3'd4 || awburst_i != BurstIncr || awaddr_i[5:0] != 0)
          complain($sformatf("AW len %0d size %0d burst %0d addr %012h is not one aligned line",
                             awlen_i, awsize_i, awburst_i, awaddr_i));
        if (env().mem_range_check[Die] && (awaddr_i < env().model.cfg[Die].mem_base ||
            awaddr_i - env().model.cfg[Die].mem_base >= 48'(WindowBytes)))
          complain($sformatf("AW addr %012h outside this die's memory", awaddr_i));
        if (awid_i > 8'd3) complain($sformatf("AW id %02h is not a domain", awid_i));
        if (writes.size() >= MaxWrites) complain("more than 64 writes outstanding");
        if (writes_by_domain[awid_i[1:0]] >= MaxWritesPerDomain)
          complain($sformatf("more than 16 writes outstanding for domain %0d", awid_i[1:0]));
        foreach (writes[i])
          if (writes[i].beats < 4) complain("AW while the previous write still has W beats to come");
        w.id = awid_i;
        w.addr = awaddr_i;
        w.aw_cycle = c;
        w.due = c + longint'(env().mem_latency[Die]);
        if (rng == null) rng = new(64'(Sys * 2 + Die + 17));
        if (env().mem_jitter) w.due += longint'(rng.range(0, 12));
        w.beats = 0;
        w.error = line_error(awaddr_i);
        writes.push_back(w);
        writes_by_domain[awid_i[1:0]]++;
        if (env().log_mem_aw) begin
          lc_tb_mem_aw_t record;
          record.cycle = c;
          record.die = Die;
          record.id = awid_i;
          record.addr = awaddr_i;
          env().mem_aw_log.push_back(record);
        end
        env().record_home(Die, int'(awid_i[1:0]), c, 1);
      end

      if (wvalid_i) begin
        int target;
        target = -1;
        foreach (writes[i]) if (target < 0 && writes[i].beats < 4) target = i;
        if (target < 0) begin
          complain("W beat without a write address");
        end else begin
          if (c != writes[target].aw_cycle + writes[target].beats)
            complain($sformatf("W beat %0d in cycle %0d, AW in cycle %0d (four consecutive cycles expected)",
                               writes[target].beats, c, writes[target].aw_cycle));
          if (wlast_i != (writes[target].beats == 3))
            complain($sformatf("wlast %0d on beat %0d", wlast_i, writes[target].beats));
          writes[target].data[writes[target].beats] = wdata_i;
          writes[target].strb[writes[target].beats] = wstrb_i;
          writes[target].beats++;

          // A burst cut short by reset never gets here and leaves the line alone
          if (writes[target].beats == 4 && !writes[target].error) begin
            for (int b = 0; b < 4; b++) begin
              bit [47:0] a;
              bit [127:0] word;
              a = writes[target].addr + 48'(16 * b);
              word = env().mem_word(Die, a);
              for (int k = 0; k < 16; k++)
                if (writes[target].strb[b][k]) word[8*k+:8] = writes[target].data[b][8*k+:8];
              env().mem_store[Die][a[47:4]] = word;
            end
          end
        end
      end
    end
  end

  // Responses, one R beat and one B per cycle
  always @(negedge clk_i) begin
    longint c;
    int pick;
    int ready_count;
    c = cycle_now;
    rvalid_o = 1'b0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 1'b0;
    bvalid_o = 1'b0;
    bid_o = '0;
    bresp_o = '0;
    if (rst_ni) begin
      pick = -1;
      ready_count = 0;
      foreach (reads[i]) begin
        if (reads[i].due <= c) begin
          ready_count++;
          if (pick < 0) pick = i;
          else if (reads[i].beat > 0 && reads[pick].beat == 0 && !env().mem_jitter) pick = i;
        end
      end
      if (env().mem_jitter && ready_count > 1) begin
        int nth;
        if (rng == null) rng = new(64'(Sys * 2 + Die + 17));
        nth = int'(rng.range(0, ready_count - 1));
        foreach (reads[i]) begin
          if (reads[i].due <= c) begin
            if (nth == 0) pick = i;
            nth--;
          end
        end
      end
      if (ready_count > 1 && !env().mem_jitter) begin
        lc_tb_env e;
        e = env();
        e.mem_collisions++;
      end
      if (pick >= 0) begin
        bit [47:0] a;
        active_read = pick;
        a = reads[pick].addr + 48'(16 * reads[pick].beat);
        rvalid_o = 1'b1;
        rid_o = reads[pick].id;
        rdata_o = env().mem_word(Die, a);
        rresp_o = reads[pick].error ? RespSlverr : RespOkay;
        rlast_o = reads[pick].beat == 3;
      end else begin
        active_read = -1;
      end

      // Oldest complete write of each ID, so one ID keeps its order
      begin
        bit seen[bit [7:0]];
        seen.delete();
        foreach (writes[i]) begin
          if (!seen.exists(writes[i].id)) begin
            seen[writes[i].id] = 1;
            if (!bvalid_o && writes[i].beats == 4 && writes[i].due <= c) begin
              bvalid_o = 1'b1;
              bid_o = writes[i].id;
              bresp_o = writes[i].error ? RespSlverr : RespOkay;
            end
          end
        end
      end
    end else begin
      active_read = -1;
    end
  end

`ifndef SYNTHESIS
  // Rules of the memory side
  ready_held_high :
  assert property (@(posedge clk_i) arready_o && awready_o && wready_o)
  else tb_error($sformatf("sys%0d mem%0d: request ready dropped", Sys, Die));
`endif

endmodule
