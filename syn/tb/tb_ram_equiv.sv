// Random equivalence of the mapped RAM wrappers with the behavioral ones

module tb_ram_equiv;

  // Depth, width: the sizes lc_bridge uses, then odd shapes and flop arrays
  localparam int unsigned NumSingle = 7;
  localparam int unsigned SingleDepth[NumSingle] = '{8192, 256, 160, 300, 1000, 96, 64};
  localparam int unsigned SingleWidth[NumSingle] = '{64, 32, 128, 50, 9, 70, 32};

  localparam int unsigned NumDual = 11;
  localparam int unsigned DualDepth[NumDual] = '{128, 128, 16, 256, 256, 65, 32, 200, 100, 40, 16};
  localparam int unsigned DualWidth[NumDual] = '{512, 576, 576, 128, 56, 594, 596, 70, 100, 46, 64};

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic [NumSingle-1:0] single_done;
  int unsigned single_checks[NumSingle];
  int unsigned single_errors[NumSingle];
  logic [NumDual-1:0] dual_done;
  int unsigned dual_checks[NumDual];
  int unsigned dual_collisions[NumDual];
  int unsigned dual_errors[NumDual];

  for (genvar i = 0; i < NumSingle; i++) begin : g_single
    tb_ram_1rw_check #(
        .Depth(SingleDepth[i]),
        .Width(SingleWidth[i]),
        .Seed (100 + i)
    ) u_check (
        .clk_i   (clk),
        .done_o  (single_done[i]),
        .checks_o(single_checks[i]),
        .errors_o(single_errors[i])
    );
  end

  for (genvar i = 0; i < NumDual; i++) begin : g_dual
    tb_ram_1r1w_check #(
        .Depth(DualDepth[i]),
        .Width(DualWidth[i]),
        .Seed (200 + i)
    ) u_check (
        .clk_i       (clk),
        .done_o      (dual_done[i]),
        .checks_o    (dual_checks[i]),
        .collisions_o(dual_collisions[i]),
        .errors_o    (dual_errors[i])
    );
  end

  // Every configuration must have compared enough reads and found no difference
  initial begin
    int unsigned failures;
    wait (&single_done && &dual_done);
    failures = 0;
    for (int i = 0; i < NumSingle; i++) begin
      $display("lc_ram_1rw  %5d x %3d: %6d cycles checked, %0d errors", SingleDepth[i],
               SingleWidth[i], single_checks[i], single_errors[i]);
      if (single_errors[i] != 0 || single_checks[i] < 5000) failures++;
    end
    for (int i = 0; i < NumDual; i++) begin
      $display("lc_ram_1r1w %5d x %3d: %6d cycles checked, %5d same-address, %0d errors",
               DualDepth[i], DualWidth[i], dual_checks[i], dual_collisions[i], dual_errors[i]);
      if (dual_errors[i] != 0 || dual_checks[i] < 5000 || dual_collisions[i] < 500) failures++;
    end
    if (failures != 0) $fatal(1, "FAIL: %0d configurations differ", failures);
    $display("PASS");
    $finish;
  end

endmodule
