// RAM wrappers mapped onto the ASAP7 macro models, against an array model

module tb_ime_ram_macros;

  localparam int unsigned Checks = 12;
  localparam int unsigned WatchdogCycles = 40000;

  logic clk;
  logic [Checks-1:0] done;
  int unsigned passed[Checks];
  int unsigned failed[Checks];
  int unsigned structure_passed = 0;
  int unsigned structure_failed = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Single port: one array at the threshold, then row, column and partial tilings
  ime_ram_macro_check #(
      .Depth(64),
      .Width(64)
  ) u_p64x64 (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  ime_ram_macro_check #(
      .Depth(192),
      .Width(128)
  ) u_p192x128 (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  ime_ram_macro_check #(
      .Depth(40),
      .Width(200)
  ) u_p40x200 (
      .clk_i   (clk),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  ime_ram_macro_check #(
      .Depth(300),
      .Width(40)
  ) u_p300x40 (
      .clk_i   (clk),
      .done_o  (done[3]),
      .passed_o(passed[3]),
      .failed_o(failed[3])
  );

  ime_ram_macro_check #(
      .Depth(256),
      .Width(512)
  ) u_p256x512 (
      .clk_i   (clk),
      .done_o  (done[4]),
      .passed_o(passed[4]),
      .failed_o(failed[4])
  );

  ime_ram_macro_check #(
      .Depth (2048),
      .Width (39),
      .Cycles(12000)
  ) u_p2048x39 (
      .clk_i   (clk),
      .done_o  (done[5]),
      .passed_o(passed[5]),
      .failed_o(failed[5])
  );

  // One read one write
  ime_ram_macro_check #(
      .Depth  (192),
      .Width  (128),
      .TwoPort(1'b1)
  ) u_t192x128 (
      .clk_i   (clk),
      .done_o  (done[6]),
      .passed_o(passed[6]),
      .failed_o(failed[6])
  );

  ime_ram_macro_check #(
      .Depth  (40),
      .Width  (193),
      .TwoPort(1'b1)
  ) u_t40x193 (
      .clk_i   (clk),
      .done_o  (done[7]),
      .passed_o(passed[7]),
      .failed_o(failed[7])
  );

  ime_ram_macro_check #(
      .Depth  (64),
      .Width  (96),
      .TwoPort(1'b1)
  ) u_t64x96 (
      .clk_i   (clk),
      .done_o  (done[8]),
      .passed_o(passed[8]),
      .failed_o(failed[8])
  );

  ime_ram_macro_check #(
      .Depth  (32),
      .Width  (129),
      .TwoPort(1'b1)
  ) u_t32x129 (
      .clk_i   (clk),
      .done_o  (done[9]),
      .passed_o(passed[9]),
      .failed_o(failed[9])
  );

  // Below the threshold: a shallow array whose macros would be larger than flops, and one a
  // macro saves area on
  ime_ram_macro_check #(
      .Depth  (4),
      .Width  (64),
      .TwoPort(1'b1)
  ) u_t4x64 (
      .clk_i   (clk),
      .done_o  (done[10]),
      .passed_o(passed[10]),
      .failed_o(failed[10])
  );

  ime_ram_macro_check #(
      .Depth  (16),
      .Width  (64),
      .TwoPort(1'b1)
  ) u_t16x64 (
      .clk_i   (clk),
      .done_o  (done[11]),
      .passed_o(passed[11]),
      .failed_o(failed[11])
  );

  task automatic check_flops(string name, bit use_macro, bit want_macro);
    if (use_macro == want_macro) begin
      structure_passed++;
    end else begin
      structure_failed++;
      $display("FAIL %s macro choice %0d, expected %0d", name, use_macro, want_macro);
    end
  endtask

  // Tiling chosen for each array, worked out by hand from the macro footprints
  task automatic check_tiling(string name, int unsigned kind, int unsigned rows, int unsigned cols,
                              int unsigned want_kind, int unsigned want_rows,
                              int unsigned want_cols);
    if ((kind == want_kind) && (rows == want_rows) && (cols == want_cols)) begin
      structure_passed++;
    end else begin
      structure_failed++;
      $display("FAIL %s tiling kind %0d rows %0d cols %0d, expected %0d %0d %0d", name, kind, rows,
               cols, want_kind, want_rows, want_cols);
    end
  endtask

  initial begin
    int unsigned total_passed;
    int unsigned total_failed;

    check_flops("1r1w 4x64", u_t4x64.g_two.u_dut.UseMacro, 1'b0);
    check_flops("1r1w 16x64", u_t16x64.g_two.u_dut.UseMacro, 1'b1);
    check_tiling("1p 64x64", u_p64x64.g_one.u_dut.g_macro.Kind,
                 u_p64x64.g_one.u_dut.g_macro.Rows, u_p64x64.g_one.u_dut.g_macro.Cols, 1, 1, 3);
    check_tiling("1r1w 16x64", u_t16x64.g_two.u_dut.g_macro.Kind,
                 u_t16x64.g_two.u_dut.g_macro.Rows, u_t16x64.g_two.u_dut.g_macro.Cols, 1, 1, 1);
    check_tiling("1p 192x128", u_p192x128.g_one.u_dut.g_macro.Kind,
                 u_p192x128.g_one.u_dut.g_macro.Rows, u_p192x128.g_one.u_dut.g_macro.Cols, 3, 2, 2);
    check_tiling("1p 40x200", u_p40x200.g_one.u_dut.g_macro.Kind,
                 u_p40x200.g_one.u_dut.g_macro.Rows, u_p40x200.g_one.u_dut.g_macro.Cols, 1, 1, 8);
    check_tiling("1p 300x40", u_p300x40.g_one.u_dut.g_macro.Kind,
                 u_p300x40.g_one.u_dut.g_macro.Rows, u_p300x40.g_one.u_dut.g_macro.Cols, 0, 5, 2);
    check_tiling("1p 256x512", u_p256x512.g_one.u_dut.g_macro.Kind,
                 u_p256x512.g_one.u_dut.g_macro.Rows, u_p256x512.g_one.u_dut.g_macro.Cols, 7, 1, 2);
    check_tiling("1p 2048x39", u_p2048x39.g_one.u_dut.g_macro.Kind,
                 u_p2048x39.g_one.u_dut.g_macro.Rows, u_p2048x39.g_one.u_dut.g_macro.Cols, 8, 1, 1);
    check_tiling("1r1w 192x128", u_t192x128.g_two.u_dut.g_macro.Kind,
                 u_t192x128.g_two.u_dut.g_macro.Rows, u_t192x128.g_two.u_dut.g_macro.Cols, 2, 2, 2);
    check_tiling("1r1w 40x193", u_t40x193.g_two.u_dut.g_macro.Kind,
                 u_t40x193.g_two.u_dut.g_macro.Rows, u_t40x193.g_two.u_dut.g_macro.Cols, 1, 1, 4);
    check_tiling("1r1w 64x96", u_t64x96.g_two.u_dut.g_macro.Kind, u_t64x96.g_two.u_dut.g_macro.Rows,
                 u_t64x96.g_two.u_dut.g_macro.Cols, 1, 1, 2);
    check_tiling("1r1w 32x129", u_t32x129.g_two.u_dut.g_macro.Kind,
                 u_t32x129.g_two.u_dut.g_macro.Rows, u_t32x129.g_two.u_dut.g_macro.Cols, 0, 1, 3);

    fork
      begin
        wait (&done);
      end
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $display("FAIL watchdog after %0d cycles", WatchdogCycles);
        structure_failed++;
      end
    join_any
    disable fork;

    total_passed = structure_passed;
    total_failed = structure_failed;
    for (int i = 0; i < Checks; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
      if (done[i] && (passed[i] == 0)) begin
        $display("FAIL check %0d compared nothing", i);
        total_failed++;
      end
    end

    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "RAM macro mapping failed");
    $finish;
  end

endmodule
