// Check of each started read and plain write against the home's own tables
//
// The requester classified the request with its own tables, which can differ
// from ours at a switch epoch or after a one-sided switch. In the start cycle
// we look the line up in our region table and the partition of the request in
// our partition table, from the prepared operation's flops, and carry the
// result beside the label check. A request that fails is treated as denied
// when its label result returns, and a REGION fault is reported unless the
// label check denied it too. Coherent writes are not checked.

module lc_home_check
  import lc_pkg::*;
  import lc_home_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg
) (
    input logic       clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions read the reset in their disable condition
    input logic       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic       die_id_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the regions and partitions are read
    input lc_tables_t tables_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Operations started, from the prepared registers
    input logic          read_start_i,
    input domain_t       read_domain_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Order, tracker and protection play no part
    input lc_home_head_t read_head_i,
    input lc_home_head_t write_head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          write_start_i,
    input logic          write_plain_i,
    input domain_t       write_domain_i,

    // Label result of the oldest check, and whether our tables let it pass
    input  logic      result_valid_i,
    input  logic      label_allow_i,
    output logic      pass_o,
    output logic      fault_valid_o,
    output lc_fault_t fault_o
);

  localparam int unsigned NumRegions = Cfg.region_entries;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the regions, the partitions and the line's page are read
  function automatic logic table_ok(input lc_tables_t tables, input logic die,
                                    input domain_t domain, input lc_home_head_t head);
    logic found;
    logic ok;
    logic [PageWidth-1:0] page;
    lc_partition_t partition;
    page = head.line[LineOffsetWidth-1-:PageWidth];
    partition = tables.partition[head.pid];
    found = 1'b0;
    ok = 1'b0;
    for (int r = 0; r < NumRegions; r++) begin
      if (!found && tables.region[r].valid && lc_region_pkg::page_in_range(
              page, tables.region[r].base_page, tables.region[r].limit_page
          )) begin
        found = 1'b1;
        ok = tables.region[r].home_die == die && tables.region[r].domain_mask[domain] &&
            tables.region[r].cls == (head.coh ? LC_CLASS_COHERENT : LC_CLASS_NONCOH);
      end
    end
    return ok && partition.valid && partition.domain == domain;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic read_ok;
  logic write_ok;
  logic start;

  assign read_ok = table_ok(tables_i, die_id_i, read_domain_i, read_head_i);
  assign write_ok = !write_plain_i || table_ok(tables_i, die_id_i, write_domain_i, write_head_i);
  assign start = read_start_i || write_start_i;

  // Carried beside the label check
  logic [LabelLatency-1:0] pass_q;
  domain_t [LabelLatency-1:0] domain_q;
  part_id_t [LabelLatency-1:0] pid_q;
  line_offset_t [LabelLatency-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= '1;
    end else begin
      pass_q <= {pass_q[LabelLatency-2:0], !start || (write_start_i ? write_ok : read_ok)};
    end
  end

  always_ff @(posedge clk_i) begin
    domain_q <= {domain_q[LabelLatency-2:0], write_start_i ? write_domain_i : read_domain_i};
    pid_q <= {pid_q[LabelLatency-2:0], write_start_i ? write_head_i.pid : read_head_i.pid};
    line_q <= {line_q[LabelLatency-2:0], write_start_i ? write_head_i.line : read_head_i.line};
  end

  assign pass_o = pass_q[LabelLatency-1];
  assign fault_valid_o = result_valid_i && label_allow_i && !pass_o;

  always_comb begin
    fault_o.kind = LC_FAULT_REGION;
    fault_o.domain = domain_q[LabelLatency-1];
    fault_o.pid = pid_q[LabelLatency-1];
    fault_o.line = line_q[LabelLatency-1];
  end

`ifndef SYNTHESIS
  // A failed check is only ever seen with its label result
  a_fail_with_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pass_o |-> result_valid_i)
  else $error("lc_home_check: a table check without its label result");
`endif

endmodule
