// Reset of a proof: low in the first cycle only

module ime_fv_reset (
    input  logic clk_i,
    output logic rst_no
);

  // Initial values are for the proofs only, the design never relies on them
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  assign rst_no = started;

endmodule
