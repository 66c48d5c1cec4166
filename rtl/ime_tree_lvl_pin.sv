// Level-1 probe pins: a node found on chip by a counter-cache probe stays on chip until
// the chain of that increment has been taken in at level 1

// A probe is registered here and answered in the next cycle, from the tag and buffer
// lookups of its registered node, because the tag RAM is read a cycle ahead. A cached node
// is pinned by the count beside its tag. Only a node that is buffered but not cached takes
// a slot here, and when it is released into the cache its slot's pins move onto the line.
// A chain gives its pins back from the slot first and then from the line.

module ime_tree_lvl_pin
  import ime_pkg::*;
  import ime_tree_lvl_pkg::*;
#(
    parameter int unsigned Slots = 4,
    parameter int unsigned NodeWidth = 8,
    parameter int unsigned CountWidth = 4,
    parameter int unsigned Queries = 1
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 probe_valid_i,
    input  logic [ NodeWidth-1:0]                probe_node_i,
    output logic [ NodeWidth-1:0]                probe_node_o,
    input  logic                                 probe_on_chip_i,
    input  logic                                 probe_cached_i,
    input  logic                                 line_full_i,
    output logic                                 pin_line_o,
    output logic                                 probe_valid_o,
    output logic                                 probe_on_chip_o,
    // Pins released by a chain taken in at level 1
    input  logic                                 unpin_valid_i,
    input  logic [ NodeWidth-1:0]                unpin_node_i,
    input  logic [CountWidth-1:0]                unpin_count_i,
    output logic [CountWidth-1:0]                unpin_line_o,
    // A buffered node released into the cache
    input  logic                                 move_valid_i,
    input  logic [ NodeWidth-1:0]                move_node_i,
    output logic [CountWidth-1:0]                move_count_o,
    // Nodes the level may evict, pinned while a slot holds them or a probe names them
    input  logic [   Queries-1:0][NodeWidth-1:0] query_node_i,
    output logic [   Queries-1:0]                query_pinned_o
);

  logic [    Slots-1:0]                 valid_q;
  logic [    Slots-1:0][ NodeWidth-1:0] node_q;
  logic [    Slots-1:0][CountWidth-1:0] count_q;
  logic                                 hit;
  logic                                 free;
  logic                                 accept;
  logic                                 probe_pending_q;
  logic [NodeWidth-1:0]                 probe_node_q;

  // A node has at most one slot, so the hit is one-hot. Both searches are parallel.
  logic [    Slots-1:0]                 hit_match;
  logic [    Slots-1:0]                 slot_idle;
  logic [    Slots-1:0]                 hit_full;

  always_comb begin
    for (int unsigned p = 0; p < Slots; p++) begin
      hit_match[p] = valid_q[p] && (node_q[p] == probe_node_q);
      hit_full[p]  = hit_match[p] && (count_q[p] == '1);
    end
    slot_idle = ~valid_q;
    hit = |hit_match;
    free = |slot_idle;
    // A full table or a full count answers off chip, so the increment takes a miss credit
    accept    = probe_pending_q && probe_on_chip_i &&
                (probe_cached_i ? !line_full_i : (hit ? !(|hit_full) : free));
  end

  assign pin_line_o = accept && probe_cached_i;

  logic [Slots-1:0]                 valid_d;
  logic [Slots-1:0][ NodeWidth-1:0] node_d;
  logic [Slots-1:0][CountWidth-1:0] count_d;

  logic [Slots-1:0]                 free_pick;

  assign free_pick = Slots'(first_one(pick_t'(slot_idle)));

  // The count after a release is formed with and without this cycle's pin, and the probe's
  // answer, which settles last, picks one
  function automatic logic [CountWidth-1:0] after_take(logic [CountWidth-1:0] count, logic take);
    if (!take) return count;
    return (count > unpin_count_i) ? count - unpin_count_i : '0;
  endfunction

  function automatic logic [CountWidth-1:0] taken(logic [CountWidth-1:0] count, logic take);
    if (!take) return '0;
    return (count > unpin_count_i) ? unpin_count_i : count;
  endfunction

  logic [CountWidth-1:0] slot_taken;
  logic [CountWidth-1:0] moved;

  always_comb begin
    slot_taken = '0;
    moved      = '0;
    for (int unsigned p = 0; p < Slots; p++) begin
      logic                  give;
      logic                  take;
      logic                  move;
      logic [CountWidth-1:0] held;
      give       = accept && !probe_cached_i && (hit ? hit_match[p] : free_pick[p]);
      take       = unpin_valid_i && valid_q[p] && (node_q[p] == unpin_node_i);
      move       = move_valid_i && valid_q[p] && (node_q[p] == move_node_i);
      held       = valid_q[p] ? count_q[p] : '0;
      slot_taken = slot_taken | taken(held, take);
      if (move) moved = moved | after_take(held, take);
      count_d[p] = (move ? '0 : after_take(held, take)) + CountWidth'(give);
      node_d[p]  = (give && !valid_q[p]) ? probe_node_q : node_q[p];
      valid_d[p] = (count_d[p] != '0);
    end
  end

  assign unpin_line_o = unpin_valid_i ? unpin_count_i - slot_taken : '0;
  assign move_count_o = moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      node_q          <= '0;
      count_q         <= '0;
      probe_pending_q <= 1'b0;
      probe_node_q    <= '0;
    end else begin
      valid_q         <= valid_d;
      node_q          <= node_d;
      count_q         <= count_d;
      probe_pending_q <= probe_valid_i;
      probe_node_q    <= probe_node_i;
    end
  end
  assign probe_node_o    = probe_node_q;
  assign probe_valid_o   = probe_pending_q;
  assign probe_on_chip_o = accept;
  // The probed node itself is pinned in the cycle of the probe and in the cycle of its answer
  always_comb begin
    for (int unsigned q = 0; q < Queries; q++) begin
      logic [Slots-1:0] held;
      for (int unsigned p = 0; p < Slots; p++)
      held[p] = valid_q[p] && (node_q[p] == query_node_i[q]);
      query_pinned_o[q] = (|held) || (probe_valid_i && probe_node_i == query_node_i[q]) ||
                          (probe_pending_q && probe_node_q == query_node_i[q]);
    end
  end

`ifndef SYNTHESIS
  one_slot_per_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit_match))
  else $error("ime_tree_lvl_pin node pinned in two slots");

`endif

endmodule
