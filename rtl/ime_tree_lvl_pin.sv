// Level-1 probe pins: a node found on chip by a counter-cache probe stays on chip until
// the chain of that increment has been taken in at level 1

// A probe is registered here and answered in the next cycle, from the tag and buffer
// lookups of its registered node, because the tag RAM is read a cycle ahead.

module ime_tree_lvl_pin
  import ime_pkg::*;
#(
    parameter int unsigned Slots = 4,
    parameter int unsigned NodeWidth = 8,
    parameter int unsigned CountWidth = 4
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 probe_valid_i,
    input  logic [ NodeWidth-1:0]                probe_node_i,
    output logic                                 probe_pending_o,
    output logic [ NodeWidth-1:0]                probe_node_o,
    input  logic                                 probe_on_chip_i,
    output logic                                 probe_valid_o,
    output logic                                 probe_on_chip_o,
    // Pins released by a chain taken in at level 1
    input  logic                                 unpin_valid_i,
    input  logic [ NodeWidth-1:0]                unpin_node_i,
    input  logic [CountWidth-1:0]                unpin_count_i,
    output logic [     Slots-1:0]                pin_valid_o,
    output logic [     Slots-1:0][NodeWidth-1:0] pin_node_o
);

  localparam int unsigned PinIdxWidth = (Slots > 1) ? $clog2(Slots) : 1;

  logic [      Slots-1:0]                 valid_q;
  logic [      Slots-1:0][ NodeWidth-1:0] node_q;
  logic [      Slots-1:0][CountWidth-1:0] count_q;
  logic                                   hit;
  logic [PinIdxWidth-1:0]                 hit_slot;
  logic                                   free;
  logic [PinIdxWidth-1:0]                 free_slot;
  logic                                   accept;
  logic                                   probe_pending_q;
  logic [  NodeWidth-1:0]                 probe_node_q;

  always_comb begin
    hit       = 1'b0;
    hit_slot  = '0;
    free      = 1'b0;
    free_slot = '0;
    for (int p = Slots - 1; p >= 0; p--) begin
      if (valid_q[p] && node_q[p] == probe_node_q) begin
        hit      = 1'b1;
        hit_slot = PinIdxWidth'(p);
      end
      if (!valid_q[p]) begin
        free      = 1'b1;
        free_slot = PinIdxWidth'(p);
      end
    end
    // A full table or a full count answers off chip, so the increment takes a miss credit
    accept = probe_pending_q && probe_on_chip_i && (hit ? (count_q[hit_slot] != '1) : free);
  end

  logic [Slots-1:0]                 valid_d;
  logic [Slots-1:0][ NodeWidth-1:0] node_d;
  logic [Slots-1:0][CountWidth-1:0] count_d;

  always_comb begin
    for (int unsigned p = 0; p < Slots; p++) begin
      logic give;
      logic take;
      give       = accept && ((hit ? hit_slot : free_slot) == PinIdxWidth'(p));
      take       = unpin_valid_i && valid_q[p] && (node_q[p] == unpin_node_i);
      count_d[p] = valid_q[p] ? count_q[p] : '0;
      if (give) count_d[p] = count_d[p] + 1'b1;
      if (take) count_d[p] = (count_d[p] > unpin_count_i) ? count_d[p] - unpin_count_i : '0;
      node_d[p]  = (give && !valid_q[p]) ? probe_node_q : node_q[p];
      valid_d[p] = (count_d[p] != '0);
    end
  end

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

  assign probe_pending_o = probe_pending_q;
  assign probe_node_o    = probe_node_q;
  assign probe_valid_o   = probe_pending_q;
  assign probe_on_chip_o = accept;
  assign pin_valid_o     = valid_q;
  assign pin_node_o      = node_q;

`ifndef SYNTHESIS
  unpin_has_pin :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unpin_valid_i |-> pinned_count(
      unpin_node_i
  ) >= unpin_count_i)
  else $error("ime_tree_lvl_pin more pins released than taken");

  function automatic logic [CountWidth-1:0] pinned_count(logic [NodeWidth-1:0] node);
    logic [CountWidth-1:0] count;
    count = '0;
    for (int unsigned p = 0; p < Slots; p++) begin
      if (valid_q[p] && node_q[p] == node) count = count_q[p];
    end
    return count;
  endfunction
`endif

endmodule
