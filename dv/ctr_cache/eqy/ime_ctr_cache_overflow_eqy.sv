// Proof top for mutants of the counter cache overflow hand-off, each output as the parent
// reads it

// It starts from reset, and data outputs count only in the cycles where their valid is set.
module ime_ctr_cache_overflow_eqy
  import ime_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [BlockIdxWidth-1:0] start_block_i,
    input  logic [   MajorWidth-1:0] start_major_i,
    output logic                     pending_o,
    output logic [BlockIdxWidth-1:0] pending_block_o,
    output logic                     overflow_valid_o,
    output logic [BlockIdxWidth-1:0] overflow_block_o,
    output logic [   MajorWidth-1:0] overflow_major_o,
    input  logic                     overflow_ready_i
);

  logic [BlockIdxWidth-1:0] pending_block;
  logic [BlockIdxWidth-1:0] block;
  logic [MajorWidth-1:0] major;

  // Reset in the first cycle, the start flag belongs to the proof and not to the design
  logic first = 1'b1;

  always_ff @(posedge clk_i) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_ni);
  end

  ime_ctr_cache_overflow u_overflow (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .start_block_i   (start_block_i),
      .start_major_i   (start_major_i),
      .pending_o       (pending_o),
      .pending_block_o (pending_block),
      .overflow_valid_o(overflow_valid_o),
      .overflow_block_o(block),
      .overflow_major_o(major),
      .overflow_ready_i(overflow_ready_i)
  );

  // The page is compared only while one is pending, the hand-off is taken only while valid
  assign pending_block_o  = pending_o ? pending_block : '0;
  assign overflow_block_o = overflow_valid_o ? block : '0;
  assign overflow_major_o = overflow_valid_o ? major : '0;

endmodule
