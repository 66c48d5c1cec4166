// Pop order of a tree level's speculative buffer, seen at the ports of ime_tree_lvl_buf,
// bound into the unit and top-level benches and proved by fv_pop_in_order

// Entries are appended in chain order and must pop first in, first out, each only once the
// verifier has released its seq (a merged entry carries the newer seq). Every append stamps
// its slot with a running count, and every pop must find the stamp of the next count.
module ime_tree_lvl_buf_props
  import ime_pkg::*;
#(
    parameter int unsigned Entries = 4,
    localparam int unsigned IdxWidth = $clog2(Entries)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                alloc_i,
    input logic                merge_i,
    input logic [SeqWidth-1:0] alloc_seq_i,
    input logic                release_valid_i,
    input logic [SeqWidth-1:0] release_seq_i,
    input logic                pop_i,
    input logic [SeqWidth-1:0] head_seq_i,
    input logic                head_valid_i,
    input logic [IdxWidth-1:0] head_o,
    input logic [IdxWidth-1:0] tail_o
);

  localparam int unsigned StampWidth = IdxWidth + 2;

  typedef logic [StampWidth-1:0] stamp_t;

  logic append;

  assign append = alloc_i && !merge_i;

  stamp_t                             appended;
  stamp_t                             popped;
  stamp_t [Entries-1:0]               stamp;
  logic                               released_any;
  logic   [SeqWidth-1:0]              released_seq;
  logic                               appended_any;
  logic   [SeqWidth-1:0]              appended_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      appended     <= '0;
      popped       <= '0;
      stamp        <= '0;
      released_any <= 1'b0;
      released_seq <= '0;
      appended_any <= 1'b0;
      appended_seq <= '0;
    end else begin
      if (append) begin
        appended      <= appended + 1'b1;
        stamp[tail_o] <= appended;
      end
      if (append) begin
        appended_any <= 1'b1;
        appended_seq <= alloc_seq_i;
      end
      if (pop_i) popped <= popped + 1'b1;
      if (release_valid_i) begin
        released_any <= 1'b1;
        released_seq <= release_seq_i;
      end
    end
  end

  logic pop_released;
  logic pop_first_in;
  logic append_ordered;

  assign pop_released = !pop_i || (head_valid_i && released_any && seq_le(head_seq_i, released_seq));
  assign pop_first_in = !pop_i || (stamp[head_o] == popped && popped != appended);
  // Seqs compare only within the live window, so an empty buffer starts afresh
  assign append_ordered = !append || !appended_any || popped == appended ||
                          seq_le(appended_seq, alloc_seq_i);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      pop_after_release : assert (pop_released);
      pop_in_order : assert (pop_first_in);
      append_in_chain_order : assert (append_ordered);
      pop_reached : cover (pop_i);
    end
  end
`else
  pop_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> pop_released)
  else $error("buffer entry of seq %0d popped before its release", head_seq_i);

  pop_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> pop_first_in)
  else $error("buffer popped out of its append order");

  append_in_chain_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) append |-> append_ordered)
  else $error("buffer appended seq %0d after seq %0d", alloc_seq_i, appended_seq);
`endif

endmodule
