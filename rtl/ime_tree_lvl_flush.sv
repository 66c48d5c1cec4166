// Flush sweep of one tree level: every line in turn, dirty ones written back

// A step is offered only when the line's tags and pins have been quiet for a cycle, because
// the pin check is registered from the cycle before. An intake, a pop's write or a step
// voids it, and only a probe that arrives in the step's own cycle is checked late. The
// sweep ends past the last line, once the level's reads and writes have drained.
module ime_tree_lvl_flush #(
    parameter int unsigned Lines = 8,
    localparam int unsigned LineAddrWidth = (Lines > 1) ? $clog2(Lines) : 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     flush_i,
    input  logic                     stop_i,
    input  logic                     step_i,
    input  logic                     changed_i,
    input  logic                     line_dirty_i,
    input  logic                     pinned_i,
    input  logic                     probe_i,
    input  logic                     write_busy_i,
    input  logic                     drained_i,
    output logic [LineAddrWidth-1:0] line_o,
    output logic [LineAddrWidth-1:0] line_next_o,
    output logic                     ready_o,
    output logic                     busy_o
);

  logic                   flush_active_q;
  logic [LineAddrWidth:0] flush_line_q;
  logic                   unpinned_q;
  logic                   quiet_q;
  logic                   start;
  logic                   done;
  logic                   blocked;

  assign start = flush_i && !flush_active_q && !stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unpinned_q <= 1'b0;
      quiet_q    <= 1'b0;
    end else begin
      unpinned_q <= !pinned_i;
      quiet_q    <= !changed_i && !step_i && !start;
    end
  end

  assign done    = (32'(flush_line_q) >= Lines);
  assign blocked = line_dirty_i && (write_busy_i || !unpinned_q || probe_i);
  // A power-fail drain stops the sweep at once, and a step already taken still lands
  assign ready_o = flush_active_q && quiet_q && !done && !blocked && !stop_i;
  assign busy_o  = flush_active_q;
  assign line_o  = flush_line_q[LineAddrWidth-1:0];

  // Line of the next cycle, for the tag read a cycle ahead
  always_comb begin
    line_next_o = flush_line_q[LineAddrWidth-1:0];
    if (start) begin
      line_next_o = '0;
    end else if (step_i) begin
      line_next_o = flush_line_q[LineAddrWidth-1:0] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_active_q <= 1'b0;
      flush_line_q   <= '0;
    end else begin
      if (start) begin
        flush_active_q <= 1'b1;
        flush_line_q   <= '0;
      end else if (step_i) begin
        flush_line_q <= flush_line_q + 1'b1;
      end else if (flush_active_q && (done || stop_i) && drained_i) begin
        flush_active_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  step_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i |-> flush_active_q && !done)
  else $error("ime_tree_lvl_flush flush step outside a flush");

  no_step_after_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(stop_i) |-> !ready_o)
  else $error("ime_tree_lvl_flush flush step offered after the drain began");

  skips_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_i && line_dirty_i |-> !pinned_i && !write_busy_i)
  else $error("ime_tree_lvl_flush pinned or blocked line written back");
`endif

endmodule
