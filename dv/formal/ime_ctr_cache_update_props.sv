// Increment step of the counter cache's fourth stage, bound into ime_ctr_cache_update

// A write answered in this stage writes the row it read with its own minor one up and the
// rest of the block unchanged, and answers with that counter. A write hit that is not
// answered is parked or refused and writes nothing. The data row otherwise changes only by a
// fill from the fetch store or by the commit of a re-encrypted page.
module ime_ctr_cache_update_props
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgSmall,
    parameter int unsigned LineAddrWidth = 1,
    parameter int unsigned ListIdxWidth = 1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            drain_i,
    input logic                            write_hit_i,
    input logic                            commit_i,
    input logic                            fill_i,
    input logic      [  LineAddrWidth-1:0] op_row_i,
    input logic      [PageOffsetWidth-1:0] op_offset_i,
    input logic      [      LineWidth-1:0] data_rdata_i,
    input logic      [      LineWidth-1:0] fetch_rdata_i,
    input logic                            data_we_i,
    input logic      [  LineAddrWidth-1:0] data_waddr_i,
    input logic      [      LineWidth-1:0] data_wdata_i,
    input logic                            out_push_i,
    input line_ctr_t                       out_i,
    input logic                            increment_i,
    input logic                            wait_append_i,
    input logic      [   ListIdxWidth-1:0] wait_append_list_i
);

  localparam logic [MaxMinorWidth-1:0] MinorMax = MaxMinorWidth'((1 << Cfg.minor_width) - 1);
  localparam logic [ListIdxWidth-1:0] OverflowList = ListIdxWidth'(Cfg.ctr_mshrs);

  ctr_block_t old_block;
  ctr_block_t new_block;
  ctr_block_t raised;
  ctr_block_t committed;
  logic [MaxMinorWidth-1:0] old_minor;

  assign old_block = ctr_block_t'(data_rdata_i);
  assign new_block = ctr_block_t'(data_wdata_i);
  assign old_minor = old_block.minor[op_offset_i];

  always_comb begin
    raised = old_block;
    raised.minor[op_offset_i] = old_minor + 1'b1;
    committed = old_block;
    committed.major = old_block.major + 1'b1;
    committed.minor = '0;
  end

  // Answered writes, and writes that leave without an answer
  logic answered;
  logic raised_ok;
  logic unanswered_ok;
  logic increment_ok;
  logic row_write_ok;
  logic refusal_ok;
  logic row_range_ok;

  assign answered = out_push_i && out_i.op == LineWrite && !out_i.refused;

  assign raised_ok = !answered ||
                     (write_hit_i && increment_i && old_minor < MinorMax && data_we_i &&
                      data_waddr_i == op_row_i && new_block == raised &&
                      out_i.major == old_block.major && out_i.minor == old_minor + 1'b1);

  assign unanswered_ok = !write_hit_i || answered ||
                         (!data_we_i && !increment_i &&
                          ((out_push_i && out_i.refused && drain_i) ||
                           (!out_push_i && wait_append_i && wait_append_list_i == OverflowList)));

  assign increment_ok = !increment_i || answered || (commit_i && !out_push_i);

  assign row_write_ok = !data_we_i || data_waddr_i == op_row_i &&
                        ((answered && new_block == raised) ||
                         (commit_i && new_block == committed) ||
                         (fill_i && data_wdata_i == fetch_rdata_i));

  always_comb begin
    row_range_ok = 1'b1;
    for (int i = 0; i < LinesPerPage; i++) begin
      if (data_we_i && new_block.minor[i] > MinorMax) row_range_ok = 1'b0;
    end
  end

  assign refusal_ok = !(out_push_i && out_i.refused) || (!data_we_i && !increment_i);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      write_raises_one : assert (raised_ok);
      unanswered_write_unchanged : assert (unanswered_ok);
      increment_answered : assert (increment_ok);
      row_changes_known : assert (row_write_ok);
      refusal_unchanged : assert (refusal_ok);
      minors_in_range : assert (row_range_ok);
      write_answered : cover (answered && old_minor != '0);
      write_parked : cover (write_hit_i && !out_push_i);
      page_committed : cover (commit_i && increment_i);
    end
  end
`else
  write_raises_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answered |-> raised_ok)
  else $error("ime_ctr_cache_update_props answered write did not raise its minor by one");

  unanswered_write_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_hit_i && !answered |->
                   unanswered_ok)
  else $error("ime_ctr_cache_update_props write hit left without answer or park");

  increment_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) increment_i |-> increment_ok)
  else $error("ime_ctr_cache_update_props increment without a write answer or commit");

  row_changes_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_we_i |-> row_write_ok)
  else $error("ime_ctr_cache_update_props data row written by an unknown step");

  refusal_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push_i && out_i.refused |->
                   refusal_ok)
  else $error("ime_ctr_cache_update_props refused write changed the store");

  minors_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_we_i |-> row_range_ok)
  else $error("ime_ctr_cache_update_props minor written above the configured width");
`endif

endmodule
