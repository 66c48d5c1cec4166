// Gated registers against plain registers with a load enable, under random enables

module tb_ime_clk_gate;

  localparam int unsigned Width = 64;
  localparam int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;
  logic enable_q;
  logic test_enable_q;
  logic [Width-1:0] data_q;
  logic gated_clk;
  logic test_clk;
  logic [Width-1:0] gated_q;
  logic [Width-1:0] plain_q;
  logic [Width-1:0] test_gated_q;
  logic [Width-1:0] test_plain_q;
  logic loaded_q;
  logic test_loaded_q;
  int unsigned errors;
  int unsigned loads;
  int unsigned test_loads;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Stimulus from flops, as in the design
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      test_enable_q <= 1'b0;
      data_q <= '0;
    end else begin
      enable_q <= ($urandom % 4) == 0;
      test_enable_q <= ($urandom % 8) == 0;
      data_q <= {$urandom, $urandom};
    end
  end

  // Gate with its test enable tied off, as every instance in the design
  ime_clk_gate u_gate (
      .clk_i        (clk),
      .enable_i     (enable_q),
      .test_enable_i(1'b0),
      .clk_o        (gated_clk)
  );

  // Gate with a random test enable
  ime_clk_gate u_test_gate (
      .clk_i        (clk),
      .enable_i     (enable_q),
      .test_enable_i(test_enable_q),
      .clk_o        (test_clk)
  );

  always_ff @(posedge gated_clk) gated_q <= data_q;
  always_ff @(posedge test_clk) test_gated_q <= data_q;

  always_ff @(posedge clk) begin
    if (enable_q) plain_q <= data_q;
    if (enable_q || test_enable_q) test_plain_q <= data_q;
  end

  // Compare once both copies have loaded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
      test_loaded_q <= 1'b0;
    end else begin
      if (enable_q) loaded_q <= 1'b1;
      if (enable_q || test_enable_q) test_loaded_q <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (rst_n && loaded_q && gated_q !== plain_q) begin
      errors = errors + 1;
      if (errors < 10) $display("ERROR %0t: gated %h plain %h", $time, gated_q, plain_q);
    end
    if (rst_n && test_loaded_q && test_gated_q !== test_plain_q) begin
      errors = errors + 1;
      if (errors < 10)
        $display("ERROR %0t: test gated %h plain %h", $time, test_gated_q, test_plain_q);
    end
    if (rst_n && enable_q) loads = loads + 1;
    if (rst_n && (enable_q || test_enable_q)) test_loads = test_loads + 1;
  end

  initial begin
    errors = 0;
    loads = 0;
    test_loads = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (Cycles) @(posedge clk);
    @(negedge clk);
    if (loads < Cycles / 8 || test_loads <= loads) begin
      errors = errors + 1;
      $display("ERROR: too few loads, %0d and %0d", loads, test_loads);
    end
    $display("tb_ime_clk_gate: %0d cycles, %0d loads, %0d with the test enable, %0d errors",
             Cycles, loads, test_loads, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
