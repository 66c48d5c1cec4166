// Overflow hand-off of the counter cache, one page at a time

// A page stays pending from the write that finds its minor at the top until its new block
// has been committed by the third stage. Until then every write of the page parks, and the
// page's cache line is pinned so the commit finds it. A page that re-encryption gave up on
// stays pending, because the region is locked by then and every parked write is refused.
module ime_ctr_cache_overflow
  import ime_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic       [BlockIdxWidth-1:0] start_block_i,
    input  ctr_block_t                     start_ctr_i,
    output logic                           pending_o,
    output logic       [BlockIdxWidth-1:0] pending_block_o,
    output logic                           overflow_valid_o,
    output logic       [BlockIdxWidth-1:0] overflow_block_o,
    output logic       [   MajorWidth-1:0] overflow_major_o,
    output ctr_block_t                     overflow_ctr_o,
    input  logic                           overflow_ready_i,
    // Re-encryption finished, and the commit of the new block
    input  logic                           done_valid_i,
    output logic                           done_ready_o,
    input  logic                           done_ok_i,
    output logic                           commit_valid_o,
    output logic       [BlockIdxWidth-1:0] commit_block_o,
    input  logic                           commit_take_i,
    input  logic                           commit_done_i
);

  logic ovf_pending_q;
  logic ovf_valid_q;
  logic ovf_handed_q;
  logic commit_want_q;
  logic commit_out_q;
  logic [BlockIdxWidth-1:0] ovf_block_q;
  logic [MajorWidth-1:0] ovf_major_q;
  logic [LinesPerPage-1:0][MaxMinorWidth-1:0] ovf_minor_q;

  assign done_ready_o = ovf_handed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovf_pending_q <= 1'b0;
      ovf_valid_q   <= 1'b0;
      ovf_handed_q  <= 1'b0;
      commit_want_q <= 1'b0;
      commit_out_q  <= 1'b0;
      ovf_block_q   <= '0;
      ovf_major_q   <= '0;
      ovf_minor_q   <= '0;
    end else begin
      if (overflow_valid_o && overflow_ready_i) begin
        ovf_valid_q  <= 1'b0;
        ovf_handed_q <= 1'b1;
      end
      if (done_valid_i && done_ready_o) begin
        ovf_handed_q  <= 1'b0;
        commit_want_q <= done_ok_i;
      end
      if (commit_take_i) begin
        commit_want_q <= 1'b0;
        commit_out_q  <= 1'b1;
      end
      if (commit_done_i) begin
        commit_out_q  <= 1'b0;
        ovf_pending_q <= 1'b0;
      end
      if (start_i && !ovf_pending_q) begin
        ovf_pending_q <= 1'b1;
        ovf_valid_q   <= 1'b1;
        ovf_block_q   <= start_block_i;
        ovf_major_q   <= start_ctr_i.major;
        ovf_minor_q   <= start_ctr_i.minor;
      end
    end
  end

  // The zero bits of the block are not kept
  logic unused_zero;
  assign unused_zero      = ^start_ctr_i.zero;

  assign pending_o        = ovf_pending_q;
  assign pending_block_o  = ovf_block_q;
  assign overflow_valid_o = ovf_valid_q;
  assign overflow_block_o = ovf_block_q;
  assign overflow_major_o = ovf_major_q;
  assign overflow_ctr_o   = '{zero: '0, major: ovf_major_q, minor: ovf_minor_q};
  assign commit_valid_o   = commit_want_q;
  assign commit_block_o   = ovf_block_q;

`ifndef SYNTHESIS
  overflow_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   overflow_valid_o && !overflow_ready_i |=> overflow_valid_o &&
                   $stable(
      {overflow_block_o, overflow_ctr_o}
  ))
  else $error("overflow hand-off changed before it was taken");

  valid_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ovf_valid_q |-> ovf_pending_q)
  else $error("overflow offered without a pending page");

  done_after_hand_off :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i |-> ovf_handed_q)
  else $error("re-encryption finished a page it was not handed");

  commit_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_done_i |-> commit_out_q && ovf_pending_q)
  else $error("page committed without a pending commit");

  one_third_stage_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && commit_done_i))
  else $error("overflow and commit of a page in one cycle");
`endif

endmodule
