// Clock gate for registers that load seldom and hold otherwise

// The enable is sampled while the clock is low and held while it is high, so the gated clock
// only ever carries whole high phases of clk_i. Synthesis takes the library's integrated
// clock-gating cell. In simulation a latch that is transparent while the clock is low does the
// same, and it is the only latch the design may contain.
module ime_clk_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

`ifdef IME_ASAP7_CLKGATE
  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk_i),
      .ENA (enable_i),
      .SE  (test_enable_i),
      .GCLK(clk_o)
  );
`else
  logic enable_latched;

  always_latch begin
    if (!clk_i) enable_latched = enable_i || test_enable_i;
  end

  assign clk_o = clk_i && enable_latched;
`endif

endmodule
