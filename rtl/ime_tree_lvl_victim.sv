// Way choice of a buffer pop: the node's own way, an invalid way, or the first unpinned way

// The plan is registered when the pop is decided and used when it commits two cycles
// later. Nothing else runs in between, so the tags and pins it saw still hold then. A probe
// that arrives in between is answered in the commit cycle from the tags before the write,
// so the level answers it off chip if it names the victim. With every way pinned the
// released node goes to memory.
module ime_tree_lvl_victim
  import ime_pkg::*;
  import ime_tree_lvl_pkg::*;
#(
    parameter int unsigned Ways = 2,
    parameter int unsigned NodeWidth = 8,
    parameter type plan_t = logic,
    localparam int unsigned WayBits = $clog2(Ways),
    localparam int unsigned WayWidth = (WayBits > 0) ? WayBits : 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                decide_i,
    input  logic                                commit_i,
    // Lookup of the popped node and every way of its set
    input  logic                                hit_i,
    input  logic  [WayWidth-1:0]                hit_way_i,
    input  logic                                dirty_i,
    input  logic  [    Ways-1:0]                view_valid_i,
    input  logic  [    Ways-1:0]                view_dirty_i,
    input  logic  [    Ways-1:0][NodeWidth-1:0] view_node_i,
    input  logic  [    Ways-1:0]                view_pinned_i,
    output plan_t                               plan_o
);

  typedef logic [WayWidth-1:0] way_t;

  function automatic way_t way_after(way_t way, int unsigned step);
    return way_t'((32'(way) + step) & (Ways - 1));
  endfunction

  way_t             victim_ptr_q;
  plan_t            plan_q;
  logic             has_victim;
  way_t             victim;
  logic             victim_dirty;
  logic             to_memory;

  // The ways are rotated so that the pointer's way comes first, and searched as one vector
  logic  [Ways-1:0] way_free;
  logic  [Ways-1:0] way_invalid;
  logic  [Ways-1:0] way_rotated;
  way_t             rotated_pick;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      way_free[w]    = !(view_valid_i[w] && view_pinned_i[w]);
      way_invalid[w] = !view_valid_i[w];
    end
    for (int unsigned i = 0; i < Ways; i++) way_rotated[i] = way_free[way_after(victim_ptr_q, i)];
    rotated_pick = way_t'(onehot_index(first_one(pick_t'(way_rotated))));
    has_victim   = |way_free;
    victim       = way_after(victim_ptr_q, 32'(rotated_pick));
    if (way_invalid != '0) victim = way_t'(onehot_index(first_one(pick_t'(way_invalid))));
    victim_dirty = view_valid_i[victim] && view_dirty_i[victim];
    to_memory    = !hit_i && !has_victim;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q <= '0;
    end else if (decide_i) begin
      plan_q.hit <= hit_i;
      plan_q.to_memory <= to_memory;
      plan_q.way <= hit_i ? hit_way_i : victim;
      plan_q.victim_valid <= !hit_i && !to_memory && view_valid_i[victim];
      plan_q.victim_dirty <= !hit_i && !to_memory && victim_dirty;
      plan_q.victim_node <= view_node_i[victim];
      plan_q.dirty <= hit_i ? (view_dirty_i[hit_way_i] || dirty_i) : dirty_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_ptr_q <= '0;
    end else if (commit_i && !plan_q.hit && !plan_q.to_memory) begin
      victim_ptr_q <= way_after(victim_ptr_q, 1);
    end
  end

  assign plan_o = plan_q;

`ifndef SYNTHESIS
  victim_not_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide_i && !hit_i && !to_memory |->
                   !(view_valid_i[victim] && view_pinned_i[victim]))
  else $error("ime_tree_lvl_victim pinned line chosen as victim");
`endif

endmodule
