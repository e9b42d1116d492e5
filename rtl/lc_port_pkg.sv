// lc_port internal records and burst walking functions

package lc_port_pkg;

  import lc_pkg::*;

  // Beat addresses are walked inside the 4 KiB page of the first address
  localparam int unsigned PageAddrWidth = 12;
  localparam int unsigned RestWidth = 8;
  localparam int unsigned LaneWidth = 2;
  localparam int unsigned BeatsWidth = 3;
  localparam int unsigned SizeWidth = 3;
  localparam int unsigned LenWidth = 8;
  localparam logic [SizeWidth-1:0] MaxSize = 3'd4;

  typedef logic [PageAddrWidth-1:0] page_addr_t;
  typedef logic [RestWidth-1:0] rest_t;
  typedef logic [LineBeats-1:0][LaneWidth-1:0] lanes_t;

  // Burst walk parameters, fixed for the whole burst
  typedef struct packed {
    logic [SizeWidth-1:0] size;
    logic [1:0]           burst;
    page_addr_t           wrap_mask;
  } walk_t;

  // Line plan, first stage: the four beats after the line's first beat
  typedef struct packed {
    page_addr_t                 first;
    page_addr_t [LineBeats-1:0] next;
    logic [LineBeats-1:0]       more;
    rest_t [LineBeats-1:0]      rest_after;
  } beat_plan_t;

  // Line plan, second stage: one line request and where the burst goes on
  typedef struct packed {
    logic [LinesPerPageWidth-1:0] line_in_page;
    logic [BeatsWidth-1:0]        beats;
    lanes_t                       lanes;
    logic                         last;
    page_addr_t                   next_addr;
    rest_t                        next_rest;
  } line_plan_t;

  // Classified burst
  typedef struct packed {
    domain_t               domain;
    logic [AxiIdWidth-1:0] id;
    logic [PageWidth-1:0]  page;
    part_id_t              pid;
    logic [2:0]            prot;
    logic                  remote;
    lc_resp_e              err;
    logic                  sem;
    walk_t                 walk;
    line_plan_t            first;
  } burst_t;

  // Burst fields a write staging area keeps while its lines leave
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [PageWidth-1:0]  page;
    part_id_t              pid;
    logic [2:0]            prot;
    logic                  remote;
    lc_resp_e              err;
    logic                  sem;
  } write_context_t;

  // Line request without its data, as offered by a read queue or a staging area
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    line_offset_t          line;
    part_id_t              pid;
    logic [2:0]            prot;
    logic                  remote;
    lc_resp_e              err;
    logic                  sem;
    logic                  burst_last;
    logic                  first;
    logic [BeatsWidth-1:0] beats;
    lanes_t                lanes;
  } line_head_t;

  // Write staging entry
  typedef struct packed {
    line_data_t                   data;
    line_mask_t                   mask;
    logic [LinesPerPageWidth-1:0] line_in_page;
    logic [BeatsWidth-1:0]        beats;
    lanes_t                       lanes;
    logic                         last;
  } stage_entry_t;

  // Only the partition table of the tables is read by these two
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic partition_valid(input lc_tables_t tables, input part_id_t pid,
                                           input int unsigned entries);
    return 32'(pid) < entries && tables.partition[pid].valid;
  endfunction

  // Domain of a request: its partition entry, or pid[1:0] when that entry is invalid
  function automatic domain_t request_domain(input lc_tables_t tables, input part_id_t pid,
                                             input int unsigned entries);
    if (partition_valid(tables, pid, entries)) return tables.partition[pid].domain;
    return pid[DomainWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sizes above the bus width are taken as 16 bytes
  function automatic logic [SizeWidth-1:0] clamp_size(input logic [SizeWidth-1:0] size);
    return (size > MaxSize) ? MaxSize : size;
  endfunction

  function automatic walk_t burst_walk(input logic [LenWidth-1:0] len,
                                       input logic [SizeWidth-1:0] size, input logic [1:0] burst);
    walk_t walk;
    page_addr_t size_mask;
    walk.size = clamp_size(size);
    walk.burst = burst;
    size_mask = ~({PageAddrWidth{1'b1}} << walk.size);
    walk.wrap_mask = (page_addr_t'(len) << walk.size) | size_mask;
    return walk;
  endfunction

  // Address of the beat that comes index beats after the beat at first
  function automatic page_addr_t beat_addr(input page_addr_t first, input logic [2:0] index,
                                           input walk_t walk);
    page_addr_t size_mask;
    page_addr_t sum;
    size_mask = ~({PageAddrWidth{1'b1}} << walk.size);
    sum = (first & ~size_mask) + (page_addr_t'(index) << walk.size);
    case (walk.burst)
      LC_BURST_FIXED: return first;
      LC_BURST_WRAP: return (first & ~walk.wrap_mask) | (sum & walk.wrap_mask);
      default: return sum;
    endcase
  endfunction

  function automatic beat_plan_t plan_beats(input page_addr_t first, input rest_t rest,
                                            input walk_t walk);
    beat_plan_t plan;
    plan.first = first;
    for (int i = 0; i < LineBeats; i++) begin
      plan.next[i] = beat_addr(first, 3'(i + 1), walk);
      plan.more[i] = rest > rest_t'(i);
      plan.rest_after[i] = rest - rest_t'(i + 1);
    end
    return plan;
  endfunction

  function automatic line_plan_t plan_line(input beat_plan_t plan);
    line_plan_t line;
    logic [LineBeats-2:0] joins;
    logic chain;
    int unsigned taken;

    // Consecutive beats in the same line, up to four
    chain = 1'b1;
    for (int i = 0; i < LineBeats - 1; i++) begin
      chain = chain && plan.more[i] &&
          (plan.next[i][PageAddrWidth-1-:LinesPerPageWidth] ==
           plan.first[PageAddrWidth-1-:LinesPerPageWidth]);
      joins[i] = chain;
    end

    line.line_in_page = plan.first[PageAddrWidth-1-:LinesPerPageWidth];
    line.lanes = '0;
    line.lanes[0] = plan.first[LinesPerPageWidth-1-:LaneWidth];
    for (int i = 0; i < LineBeats - 1; i++) begin
      if (joins[i]) line.lanes[i+1] = plan.next[i][LinesPerPageWidth-1-:LaneWidth];
    end

    taken = 0;
    for (int i = 0; i < LineBeats - 1; i++) begin
      if (joins[i]) taken = i + 1;
    end
    line.beats = BeatsWidth'(taken + 1);
    line.next_addr = plan.next[taken];
    line.next_rest = plan.rest_after[taken];
    line.last = !plan.more[taken];
    return line;
  endfunction

  // Region compare of one request against every region entry
  typedef struct packed {
    logic                  in_window;
    logic                  partition_ok;
    logic [MaxRegions-1:0] hit;
    logic [MaxRegions-1:0] noncoherent;
    logic [MaxRegions-1:0] coherent;
    logic [MaxRegions-1:0] semaphore;
    logic [MaxRegions-1:0] allowed;
    logic [MaxRegions-1:0] remote;
  } region_match_t;

  // Only the window base, the regions and the partitions are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic region_match_t region_match(
      input lc_tables_t tables, input logic [AddrWidth-1:0] addr, input part_id_t pid,
      input domain_t domain, input logic die_id, input int unsigned partitions);
    region_match_t result;
    logic [PageWidth-1:0] page;
    page = addr[WindowOffsetWidth-1-:PageWidth];
    result.in_window = addr[AddrWidth-1:WindowOffsetWidth] ==
        tables.window_base[AddrWidth-1:WindowOffsetWidth];
    result.partition_ok = partition_valid(tables, pid, partitions);
    for (int r = 0; r < MaxRegions; r++) begin
      result.hit[r] = tables.region[r].valid && lc_region_pkg::page_in_range(
          page, tables.region[r].base_page, tables.region[r].limit_page);
      result.noncoherent[r] = tables.region[r].cls == LC_CLASS_NONCOH;
      result.coherent[r] = tables.region[r].cls == LC_CLASS_COHERENT;
      result.semaphore[r] = tables.region[r].cls == LC_CLASS_SEM;
      result.allowed[r] = tables.region[r].domain_mask[domain];
      result.remote[r] = tables.region[r].home_die != die_id;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
