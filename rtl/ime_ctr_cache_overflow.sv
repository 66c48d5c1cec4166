// Overflow hand-off of the counter cache, one page at a time

module ime_ctr_cache_overflow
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

  logic ovf_pending_q;
  logic ovf_valid_q;
  logic [BlockIdxWidth-1:0] ovf_block_q;
  logic [MajorWidth-1:0] ovf_major_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_pending_q <= 1'b0;
      ovf_valid_q   <= 1'b0;
      ovf_block_q   <= '0;
      ovf_major_q   <= '0;
    end else begin
      if (overflow_valid_o && overflow_ready_i) ovf_valid_q <= 1'b0;
      if (start_i && !ovf_pending_q) begin
        ovf_pending_q <= 1'b1;
        ovf_valid_q   <= 1'b1;
        ovf_block_q   <= start_block_i;
        ovf_major_q   <= start_major_i;
      end
    end
  end

  assign pending_o        = ovf_pending_q;
  assign pending_block_o  = ovf_block_q;
  assign overflow_valid_o = ovf_valid_q;
  assign overflow_block_o = ovf_block_q;
  assign overflow_major_o = ovf_major_q;

`ifndef SYNTHESIS
  overflow_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   overflow_valid_o && !overflow_ready_i |=> overflow_valid_o &&
                   $stable(
      {overflow_block_o, overflow_major_o}
  ))
  else $error("overflow hand-off changed before it was taken");

  valid_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ovf_valid_q |-> ovf_pending_q)
  else $error("overflow offered without a pending page");
`endif

endmodule
