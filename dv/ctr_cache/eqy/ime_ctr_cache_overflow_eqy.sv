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
    input  ctr_block_t               start_ctr_i,
    output logic                     pending_o,
    output logic [BlockIdxWidth-1:0] pending_block_o,
    output logic                     overflow_valid_o,
    output logic [BlockIdxWidth-1:0] overflow_block_o,
    output logic [   MajorWidth-1:0] overflow_major_o,
    output ctr_block_t               overflow_ctr_o,
    input  logic                     overflow_ready_i,
    input  logic                     done_valid_i,
    output logic                     done_ready_o,
    input  logic                     done_ok_i,
    output logic                     commit_valid_o,
    output logic [BlockIdxWidth-1:0] commit_block_o,
    input  logic                     commit_take_i,
    input  logic                     commit_done_i
);

  logic [BlockIdxWidth-1:0] pending_block;
  logic [BlockIdxWidth-1:0] block;
  logic [MajorWidth-1:0] major;
  ctr_block_t ctr;
  logic [BlockIdxWidth-1:0] commit_block;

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
      .start_ctr_i     (start_ctr_i),
      .pending_o       (pending_o),
      .pending_block_o (pending_block),
      .overflow_valid_o(overflow_valid_o),
      .overflow_block_o(block),
      .overflow_major_o(major),
      .overflow_ctr_o  (ctr),
      .overflow_ready_i(overflow_ready_i),
      .done_valid_i    (done_valid_i),
      .done_ready_o    (done_ready_o),
      .done_ok_i       (done_ok_i),
      .commit_valid_o  (commit_valid_o),
      .commit_block_o  (commit_block),
      .commit_take_i   (commit_take_i),
      .commit_done_i   (commit_done_i)
  );

  // The page is compared only while one is pending, the hand-off is taken only while valid
  assign pending_block_o  = pending_o ? pending_block : '0;
  assign overflow_block_o = overflow_valid_o ? block : '0;
  assign overflow_major_o = overflow_valid_o ? major : '0;
  assign overflow_ctr_o   = overflow_valid_o ? ctr : '0;
  assign commit_block_o   = commit_valid_o ? commit_block : '0;

endmodule
