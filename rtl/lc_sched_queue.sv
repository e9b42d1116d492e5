// Ordered transmit queue of one domain. Every producer of the domain that
// finds room is taken in the same rotation cycle, so the entries are spread
// over one RAM bank per producer and consecutive entries never share a bank.
// The banks themselves sit in lc_sched, shared with the other domains, and
// this module drives its own region of them. The scheduler takes packets off
// the head when it decides a slot and releases their entries after its last
// read, so a push can never overwrite an entry that is still to be read.
// A data packet at the head and the header packet behind it are read
// together, one from each bank, when the header can ride in the data slot.

module lc_sched_queue
  import lc_pkg::*;
#(
    parameter lc_cfg_t Cfg = LcDefaultCfg,
    parameter int unsigned NumProducers = 2,
    parameter type tx_pkt_t = lc_tx_pkt_t,
    localparam int unsigned Depth = Cfg.tx_queue_depth,
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned PtrWidth = IndexWidth + 1,
    localparam int unsigned CountWidth = $clog2(Cfg.beats_per_slot + 1),
    localparam int unsigned NumBanks = NumProducers,
    localparam int unsigned BankDepth = Depth / NumBanks,
    localparam int unsigned BankAddrWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1,
    localparam int unsigned EntryWidth = PktWidth + LineWidth
) (
    input logic clk_i,
    // The assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic flush_i,

    // Producers, already filtered to this domain, push only in push cycles
    input  logic                       push_cycle_i,
    input  logic    [NumProducers-1:0] push_valid_i,
    input  tx_pkt_t [NumProducers-1:0] push_pkt_i,
    output logic    [NumProducers-1:0] push_ready_o,

    // Head state for the slot decision
    output logic [  PtrWidth-1:0] queued_o,
    output logic                  head_data_o,
    output logic [CountWidth-1:0] header_run_o,
    output logic                  head_rider_o,

    // Reads of the head, the entry after the last one read, or the last one
    // again. The data is valid only in the next cycle. A pair read takes the
    // head and the entry after it from the two banks at once.
    input  logic       read_head_i,
    input  logic       read_pair_i,
    input  logic       read_next_i,
    input  logic       read_again_i,
    output lc_pkt_t    read_pkt_o,
    output line_data_t read_data_o,
    output lc_pkt_t    read_rider_o,

    // Bank ports, addresses within this domain's region
    output logic [NumBanks-1:0]                    bank_we_o,
    output logic [NumBanks-1:0][BankAddrWidth-1:0] bank_waddr_o,
    output logic [NumBanks-1:0][   EntryWidth-1:0] bank_wdata_o,
    output logic [NumBanks-1:0]                    bank_re_o,
    output logic [NumBanks-1:0][BankAddrWidth-1:0] bank_raddr_o,
    input  logic [NumBanks-1:0][   EntryWidth-1:0] bank_rdata_i,

    // Head and release pointers
    input logic                  take_i,
    input logic [CountWidth-1:0] take_count_i,
    input logic                  release_i,
    input logic [CountWidth-1:0] release_count_i
);

  localparam int unsigned MaxRun = Cfg.beats_per_slot;
  localparam int unsigned BankBits = (NumBanks > 1) ? $clog2(NumBanks) : 1;
  localparam int unsigned BankShift = $clog2(NumBanks);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [BankAddrWidth-1:0] bank_addr_t;

  localparam bank_t BankMask = bank_t'(NumBanks - 1);

  // The wrap bit of a pointer never selects a bank or a row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(ptr_t entry);
    return bank_t'(entry) & BankMask;
  endfunction

  function automatic bank_addr_t bank_addr_of(ptr_t entry);
    index_t index;
    index = index_t'(entry);
    return bank_addr_t'(index >> BankShift);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  ptr_t tail_q;
  ptr_t head_q;
  ptr_t release_q;
  ptr_t read_entry_q;
  bank_t first_q;
  bank_t read_bank_q;
  bank_t rider_bank_q;
  logic [Depth-1:0] has_data_q;
  logic [Depth-1:0] short_q;

  // Occupancy
  ptr_t used;
  ptr_t space;

  assign used = tail_q - release_q;
  assign space = ptr_t'(Depth) - used;
  assign queued_o = tail_q - head_q;

  // Producer ranks and acceptance
  //
  // A producer's rank is its distance from the one served first, and it is
  // ready when the queue has room for it and every producer ranked ahead, so
  // ready never waits on another producer's valid.
  bank_t [NumProducers-1:0] rank;
  logic [NumProducers-1:0] accept;
  ptr_t [NumProducers-1:0] position;
  ptr_t push_count;
  bank_t first_rank;
  logic first_found;

  always_comb begin
    push_count = '0;
    first_rank = '0;
    for (int p = 0; p < NumProducers; p++) begin
      rank[p] = (bank_t'(p) - first_q) & BankMask;
      push_ready_o[p] = space > ptr_t'(rank[p]);
      accept[p] = push_valid_i[p] && push_ready_o[p] && !flush_i;
    end
    for (int p = 0; p < NumProducers; p++) begin
      position[p] = '0;
      for (int q = 0; q < NumProducers; q++) begin
        if (accept[q] && (rank[q] < rank[p])) position[p] = position[p] + 1'b1;
      end
      if (accept[p]) push_count = push_count + 1'b1;
    end
    first_found = 1'b0;
    for (int p = 0; p < NumProducers; p++) begin
      if (accept[p] && (!first_found || rank[p] < first_rank)) begin
        first_rank  = rank[p];
        first_found = 1'b1;
      end
    end
  end

  // Bank writes
  //
  // A bank is written in every push cycle in which its next entry is free,
  // with or without a push. The producers' valid signals come too late to
  // drive the enable of a 13-macro bank, so they only select the data. An
  // entry written without a push is outside the queue and is written again
  // before it is read.
  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_t offset;
      offset = (bank_t'(b) - bank_of(tail_q)) & BankMask;
      bank_we_o[b] = push_cycle_i && !flush_i && space > ptr_t'(offset);
      bank_waddr_o[b] = bank_addr_of(tail_q + ptr_t'(offset));
      bank_wdata_o[b] = '0;
      for (int p = 0; p < NumProducers; p++) begin
        if (accept[p] && position[p] == ptr_t'(offset)) begin
          bank_wdata_o[b] = {push_pkt_i[p].pkt, push_pkt_i[p].data};
        end
      end
    end
  end

  // Bank reads
  //
  // The next entry is the one after the last read. A data slot reads its
  // entry again for each line beat, because the bank output is defined only
  // in the cycle after a read.
  ptr_t read_entry;
  ptr_t rider_entry;
  logic read_en;
  logic rider_en;

  always_comb begin
    read_entry = read_entry_q + 1'b1;
    if (read_head_i) read_entry = head_q;
    else if (read_again_i) read_entry = read_entry_q;
  end

  assign read_en = (read_head_i && queued_o != '0) || read_next_i || read_again_i;
  assign rider_entry = head_q + 1'b1;
  assign rider_en = read_pair_i && queued_o > ptr_t'(1);

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      bank_re_o[b] = read_en && bank_of(read_entry) == bank_t'(b);
      bank_raddr_o[b] = bank_addr_of(read_entry);
      if (NumBanks > 1 && rider_en && bank_of(rider_entry) == bank_t'(b)) begin
        bank_re_o[b] = 1'b1;
        bank_raddr_o[b] = bank_addr_of(rider_entry);
      end
    end
  end

  assign {read_pkt_o, read_data_o} = bank_rdata_i[read_bank_q];
  assign read_rider_o = lc_pkt_t'(bank_rdata_i[rider_bank_q][EntryWidth-1-:PktWidth]);

  // Header run at the head
  logic [MaxRun-1:0] header_at;

  always_comb begin
    header_run_o = '0;
    for (int k = 0; k < MaxRun; k++) begin
      header_at[k] = (queued_o > ptr_t'(k)) && !has_data_q[index_t'(head_q+ptr_t'(k))];
    end
    for (int k = MaxRun - 1; k >= 0; k--) begin
      if (!header_at[k]) header_run_o = CountWidth'(k);
    end
    if (&header_at) header_run_o = CountWidth'(MaxRun);
  end

  assign head_data_o = has_data_q[index_t'(head_q)];

  // A rider needs the second bank, because it is read in the same cycle as
  // the data packet
  assign head_rider_o = (NumBanks > 1) && (queued_o > ptr_t'(1)) &&
      has_data_q[index_t'(head_q)] && short_q[index_t'(head_q)] &&
      !has_data_q[index_t'(rider_entry)] && short_q[index_t'(rider_entry)];

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      head_q <= '0;
      release_q <= '0;
      read_entry_q <= '0;
      first_q <= '0;
      read_bank_q <= '0;
      rider_bank_q <= '0;
    end else begin
      if (read_en) begin
        read_entry_q <= read_entry;
        read_bank_q  <= bank_of(read_entry);
      end
      if (rider_en) rider_bank_q <= bank_of(rider_entry);
      if (flush_i) begin
        tail_q <= '0;
        head_q <= '0;
        release_q <= '0;
        first_q <= '0;
      end else begin
        tail_q <= tail_q + push_count;
        if (take_i) head_q <= head_q + ptr_t'(take_count_i);
        if (release_i) release_q <= release_q + ptr_t'(release_count_i);
        if (|accept) first_q <= (first_q + first_rank + 1'b1) & BankMask;
      end
    end
  end

  // Entry flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_data_q <= '0;
      short_q <= '0;
    end else begin
      for (int p = 0; p < NumProducers; p++) begin
        if (accept[p]) begin
          has_data_q[index_t'(tail_q+position[p])] <= push_pkt_i[p].has_data;
          short_q[index_t'(tail_q+position[p])] <= lc_pkt_short(push_pkt_i[p].pkt);
        end
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth == (1 << (PtrWidth - 1)) && Depth >= 2)
    else $error("lc_sched_queue: tx_queue_depth must be a power of two");
    assert (NumBanks == (1 << BankShift) && Depth % NumBanks == 0)
    else $error("lc_sched_queue: NumProducers must be a power of two dividing the depth");
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= ptr_t'(Depth))
  else $error("lc_sched_queue: overflow");

  a_push_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used + push_count <= ptr_t'(Depth))
  else $error("lc_sched_queue: push without room");

  a_take_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take_i && !flush_i |-> ptr_t'(take_count_i) <= queued_o)
  else $error("lc_sched_queue: underflow, take past the tail");

  a_release_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_i && !flush_i |-> ptr_t'(release_count_i) <= ptr_t'(head_q - release_q))
  else $error("lc_sched_queue: release of an entry not taken");

  a_read_occupied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_next_i || read_again_i |-> ptr_t'(read_entry - release_q) < used)
  else $error("lc_sched_queue: read of a free entry");

  a_push_in_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |accept |-> push_cycle_i)
  else $error("lc_sched_queue: push outside a push cycle");

  for (genvar p = 0; p < NumProducers; p++) begin : g_push_check
    a_push_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accept[p] |-> bank_we_o[bank_of(
        tail_q+position[p]
    )])
    else $error("lc_sched_queue: push %0d without a bank write", p);
  end

  a_pair_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pair_i |-> read_head_i)
  else $error("lc_sched_queue: pair read away from the head");

  a_pair_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rider_en && read_en |-> bank_of(
      rider_entry
  ) != bank_of(
      read_entry
  ))
  else $error("lc_sched_queue: pair read from one bank");

  // The data packet travels in short form, so its lower half must be zero
  for (genvar p = 0; p < NumProducers; p++) begin : g_short_check
    a_data_short :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        accept[p] && push_pkt_i[p].has_data |-> lc_pkt_short(
        push_pkt_i[p].pkt
    ))
    else $error("lc_sched_queue: data packet %0d without a short form", p);
  end

  a_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {read_head_i, read_next_i, read_again_i}
  ))
  else $error("lc_sched_queue: two reads in one cycle");
`endif

endmodule
