// Admission of the counter cache's entry, bound into ime_ctr_cache_issue

module ime_ctr_cache_issue_props
  import ime_pkg::*;
#(
    parameter int unsigned Sets = 1,
    parameter int unsigned SetIdxWidth = 1,
    parameter int unsigned Busy = 4
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     take_fill_i,
    input logic                                     take_commit_i,
    input logic                                     take_sweep_i,
    input logic                                     take_request_i,
    input logic [LineIdxWidth-1:0]                  take_line_i,
    input logic [ SetIdxWidth-1:0]                  fill_set_i,
    input logic [ SetIdxWidth-1:0]                  commit_set_i,
    input logic [ SetIdxWidth-1:0]                  sweep_set_i,
    input logic [        Busy-1:0]                  busy_valid_i,
    input logic [        Busy-1:0][SetIdxWidth-1:0] busy_set_i
);

  // Set of the admitted operation, in the pipeline's order of precedence
  logic                   take;
  logic [SetIdxWidth-1:0] take_set;

  /* verilator lint_off WIDTHTRUNC */
  always_comb begin
    take     = take_fill_i || take_commit_i || take_request_i || take_sweep_i;
    take_set = sweep_set_i;
    if (take_fill_i) take_set = fill_set_i;
    else if (take_commit_i) take_set = commit_set_i;
    else if (take_request_i)
      take_set = (Sets > 1) ? SetIdxWidth'(take_line_i >> PageOffsetWidth) : '0;
  end
  /* verilator lint_on WIDTHTRUNC */

  logic admit_ok;

  always_comb begin
    admit_ok = 1'b1;
    for (int i = 0; i < Busy; i++) begin
      if (take && busy_valid_i[i] && busy_set_i[i] == take_set) admit_ok = 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      admitted_set_clear : assert (admit_ok);
      request_taken : cover (take_request_i);
    end
  end
`else
  admitted_set_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> admit_ok)
  else
    $error("ime_ctr_cache_issue_props operation admitted into set %0d while it changes", take_set);
`endif

endmodule
