// Node cache tags of one tree level: tags, valid and dirty bits, and level-1 pin counts

// Valid and dirty bits are flops. A tag array over RamMinBits goes into ime_ram_1r1w, one
// copy per read port, all written together, and a smaller one stays in flops. Either way
// every port reads one cycle ahead from the node its lookup register will hold next, so each
// lookup still answers in its own cycle.
// Only a pop into a victim way changes a tag, and it rewrites the whole set from the pop
// port's row. A port that read the set being written takes the written row from a bypass
// register instead of the RAM, so the RAM's read-during-write behaviour never matters.
// On level 1 each line also keeps a count of the counter-cache probes that pinned it. A
// line with a count is never a victim, so any number of probes can hold cached nodes.
module ime_tree_lvl_tags
  import ime_pkg::*;
#(
    parameter int unsigned Lines = 8,
    parameter int unsigned Ways = 2,
    parameter int unsigned NodeWidth = 8,
    parameter int unsigned Lookups = 4,
    parameter int unsigned ViewLookup = 1,
    parameter logic [Lookups-1:0] LookupsUsed = '1,
    parameter int unsigned RamMinBits = 4096,
    parameter bit Pins = 1'b0,
    parameter int unsigned PinWidth = 1,
    parameter int unsigned PinLookup = 0,
    parameter int unsigned UnpinLookup = 0,
    localparam int unsigned Sets = Lines / Ways,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned SetWidth = (SetBits > 0) ? SetBits : 1,
    localparam int unsigned WayBits = $clog2(Ways),
    localparam int unsigned WayWidth = (WayBits > 0) ? WayBits : 1,
    localparam int unsigned LineAddrWidth = (Lines > 1) ? $clog2(Lines) : 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Lookups of whole nodes, with the node each lookup will ask for next cycle
    input  logic [      Lookups-1:0][NodeWidth-1:0] lookup_node_i,
    input  logic [      Lookups-1:0][NodeWidth-1:0] lookup_next_i,
    output logic [      Lookups-1:0]                lookup_hit_o,
    output logic [      Lookups-1:0][ WayWidth-1:0] lookup_way_o,
    // Every way of the set of lookup ViewLookup, for victim choice
    input  logic [     SetWidth-1:0]                view_set_i,
    output logic [         Ways-1:0]                view_valid_o,
    output logic [         Ways-1:0]                view_dirty_o,
    output logic [         Ways-1:0][NodeWidth-1:0] view_node_o,
    // One line, for the flush sweep
    input  logic [LineAddrWidth-1:0]                line_i,
    input  logic [LineAddrWidth-1:0]                line_next_i,
    output logic                                    line_dirty_o,
    output logic [    NodeWidth-1:0]                line_node_o,
    // Tag write, new_i when the way takes another node
    input  logic                                    tag_we_i,
    input  logic                                    tag_new_i,
    input  logic [     SetWidth-1:0]                tag_set_i,
    input  logic [     WayWidth-1:0]                tag_way_i,
    input  logic [    NodeWidth-1:0]                tag_node_i,
    input  logic                                    tag_dirty_i,
    // Same write of a new tag, from registered state only
    input  logic [     SetWidth-1:0]                new_set_i,
    input  logic [     WayWidth-1:0]                new_way_i,
    input  logic [    NodeWidth-1:0]                new_node_i,
    // Pin counts: one more on the line of lookup PinLookup, some taken off the line of
    // lookup UnpinLookup, and a buffered node's pins moved onto the line it is released into
    input  logic                                    pin_i,
    output logic                                    pin_full_o,
    input  logic                                    unpin_i,
    input  logic [     PinWidth-1:0]                unpin_count_i,
    input  logic                                    move_i,
    input  logic [     PinWidth-1:0]                move_count_i,
    output logic [         Ways-1:0]                view_pinned_o,
    output logic                                    line_pinned_o
);

  localparam int unsigned TagBits = (NodeWidth > SetBits) ? NodeWidth - SetBits : 0;
  localparam int unsigned LineTagWidth = (TagBits > 0) ? TagBits : 1;
  localparam bit UseRam = (Sets * Ways * LineTagWidth) > RamMinBits;
  localparam int unsigned Ports = Lookups + 1;
  localparam int unsigned LinePort = Lookups;

  typedef logic [NodeWidth-1:0] node_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [LineTagWidth-1:0] line_tag_t;
  typedef line_tag_t [Ways-1:0] tag_row_t;

  function automatic set_t set_of(node_t node);
    return set_t'(node & node_t'(Sets - 1));
  endfunction

  function automatic line_tag_t tag_of(node_t node);
    return line_tag_t'(node >> SetBits);
  endfunction

  function automatic node_t node_from(line_tag_t tag, set_t set);
    node_t node;
    node = node_t'(tag) << SetBits;
    return node | node_t'(32'(set) & (Sets - 1));
  endfunction

  // A sweep ends on the line past the last one, which wraps into set 0
  function automatic set_t set_of_line(logic [LineAddrWidth-1:0] line);
    return set_t'((32'(line) >> WayBits) & (Sets - 1));
  endfunction

  logic     [ Sets-1:0][Ways-1:0] valid_q;
  logic     [ Sets-1:0][Ways-1:0] dirty_q;

  // Set each port looks at this cycle and next cycle. The per-set flops are indexed by the
  // registered copy of the next set, which equals port_set once running, so the set
  // decode starts at a flop and not at the end of the lookup node's logic.
  set_t     [Ports-1:0]           port_set;
  set_t     [Ports-1:0]           port_next_set;
  set_t     [Ports-1:0]           port_set_q;
  set_t                           view_set;
  tag_row_t [Ports-1:0]           port_row;
  tag_row_t                       view_row;

  for (genvar p = 0; p < Lookups; p++) begin : g_port_set
    assign port_set[p]      = set_of(lookup_node_i[p]);
    assign port_next_set[p] = set_of(lookup_next_i[p]);
  end
  assign port_set[LinePort]      = set_of_line(line_i);
  assign port_next_set[LinePort] = set_of_line(line_next_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) port_set_q <= '0;
    else port_set_q <= port_next_set;
  end

  assign view_set = port_set_q[ViewLookup];

  // Tag array
  logic                 ram_we;
  tag_row_t             write_row;
  tag_row_t             bypass_row_q;
  logic                 bypass_we_q;
  set_t                 bypass_set_q;
  logic     [Ports-1:0] bypass;
  tag_row_t [Ports-1:0] ram_row;

  // The array is written from the new tag's own inputs, which do not wait for the level's
  // central operation as the tag write does
  assign ram_we = tag_new_i;

  always_comb begin
    write_row            = port_row[ViewLookup];
    write_row[new_way_i] = tag_of(new_node_i);
  end

  if (UseRam) begin : g_ram
    // A lookup the level does not use gets no copy
    for (genvar p = 0; p < Ports; p++) begin : g_copy
      if (p == LinePort || LookupsUsed[p]) begin : g_used
        ime_ram_1r1w #(
            .Depth(Sets),
            .Width(Ways * LineTagWidth)
        ) u_tag_ram (
            .clk_i  (clk_i),
            .we_i   (ram_we),
            .waddr_i(new_set_i),
            .wdata_i(write_row),
            .re_i   (1'b1),
            .raddr_i(port_next_set[p]),
            .rdata_o(ram_row[p])
        );
      end else begin : g_unused
        assign ram_row[p] = '0;
      end
    end
  end else begin : g_flops
    // One array in flops, each port's row registered from its next set like a RAM read, so
    // the set decode stays off the lookup paths
    tag_row_t tag_q[Sets];

    always_ff @(posedge clk_i) begin
      if (ram_we) tag_q[new_set_i] <= write_row;
    end

    for (genvar p = 0; p < Ports; p++) begin : g_read
      if (p == LinePort || LookupsUsed[p]) begin : g_used
        always_ff @(posedge clk_i) begin
          ram_row[p] <= tag_q[port_next_set[p]];
        end
      end else begin : g_unused
        assign ram_row[p] = '0;
      end
    end
  end

  // Bypass of a set written in the cycle of its read. The compare is made a cycle after the
  // write from registers, because the next set comes late in the cycle.
  for (genvar p = 0; p < Ports; p++) begin : g_port_row
    assign bypass[p]   = bypass_we_q && (bypass_set_q == port_set_q[p]);
    assign port_row[p] = bypass[p] ? bypass_row_q : ram_row[p];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bypass_we_q <= 1'b0;
    else bypass_we_q <= ram_we;
  end

  always_ff @(posedge clk_i) begin
    if (ram_we) begin
      bypass_row_q <= write_row;
      bypass_set_q <= new_set_i;
    end
  end

  assign view_row = port_row[ViewLookup];

  // Lookups
  always_comb begin
    for (int unsigned l = 0; l < Lookups; l++) begin
      lookup_hit_o[l] = 1'b0;
      lookup_way_o[l] = '0;
      for (int unsigned w = 0; w < Ways; w++) begin
        if (LookupsUsed[l] && valid_q[port_set_q[l]][w] && port_row[l][w] == tag_of(
                lookup_node_i[l]
            )) begin
          lookup_hit_o[l] = 1'b1;
          lookup_way_o[l] = way_t'(w);
        end
      end
    end
  end

  // Set and line views
  way_t line_way;

  assign line_way = way_t'(32'(line_i) & (Ways - 1));

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      view_valid_o[w] = valid_q[view_set][w];
      view_dirty_o[w] = dirty_q[view_set][w];
      view_node_o[w]  = node_from(view_row[w], view_set);
    end
    line_dirty_o = valid_q[port_set_q[LinePort]][line_way] &&
                   dirty_q[port_set_q[LinePort]][line_way];
    line_node_o  = node_from(port_row[LinePort][line_way], port_set_q[LinePort]);
  end

  // Valid and dirty are control state, the tag value is data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dirty_q <= '0;
    end else if (tag_we_i) begin
      valid_q[tag_set_i][tag_way_i] <= 1'b1;
      dirty_q[tag_set_i][tag_way_i] <= tag_dirty_i;
    end
  end

  // Pin counts
  if (Pins) begin : g_pins
    typedef logic [PinWidth-1:0] count_t;
    typedef logic [PinWidth:0] wide_count_t;

    count_t [Sets-1:0][Ways-1:0] pins_q;

    // Pin events are registered as they come and applied a cycle later to their own lines
    // only, so the lookup and pin decision paths end at these flops and no line carries an
    // adder. Until applied, a pending pin or move counts as pinned and a pending unpin is
    // ignored, so every reader sees at least the pins a line really holds.
    logic   pin_q;
    set_t   pin_set_q;
    way_t   pin_way_q;
    logic   unpin_q;
    set_t   unpin_set_q;
    way_t   unpin_way_q;
    count_t unpin_count_q;
    logic   move_q;
    set_t   move_set_q;
    way_t   move_way_q;
    count_t move_count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pin_q         <= 1'b0;
        pin_set_q     <= '0;
        pin_way_q     <= '0;
        unpin_q       <= 1'b0;
        unpin_set_q   <= '0;
        unpin_way_q   <= '0;
        unpin_count_q <= '0;
        move_q        <= 1'b0;
        move_set_q    <= '0;
        move_way_q    <= '0;
        move_count_q  <= '0;
      end else begin
        pin_q         <= pin_i;
        pin_set_q     <= port_set_q[PinLookup];
        pin_way_q     <= lookup_way_o[PinLookup];
        unpin_q       <= unpin_i;
        unpin_set_q   <= port_set_q[UnpinLookup];
        unpin_way_q   <= lookup_way_o[UnpinLookup];
        unpin_count_q <= unpin_i ? unpin_count_i : '0;
        move_q        <= move_i && move_count_i != '0;
        move_set_q    <= new_set_i;
        move_way_q    <= new_way_i;
        move_count_q  <= move_i ? move_count_i : '0;
      end
    end

    // Pins each pending event adds to or takes from a line
    function automatic count_t pending_add(set_t set, way_t way);
      count_t add;
      add = '0;
      if (pin_q && pin_set_q == set && pin_way_q == way) add = count_t'(1);
      if (move_q && move_set_q == set && move_way_q == way) add = add + move_count_q;
      return add;
    endfunction

    function automatic count_t pending_take(set_t set, way_t way);
      if (unpin_q && unpin_set_q == set && unpin_way_q == way) return unpin_count_q;
      return '0;
    endfunction

    function automatic logic pending_pin(set_t set, way_t way);
      return (pin_q && pin_set_q == set && pin_way_q == way) ||
             (move_q && move_set_q == set && move_way_q == way);
    endfunction

    // New count of each event's line, with the other events on the same line folded in
    count_t pin_next;
    count_t unpin_next;
    count_t move_next;

    assign pin_next = pins_q[pin_set_q][pin_way_q] + pending_add(pin_set_q, pin_way_q) -
                      pending_take(pin_set_q, pin_way_q);
    assign unpin_next = pins_q[unpin_set_q][unpin_way_q] + pending_add(unpin_set_q, unpin_way_q) -
                        pending_take(unpin_set_q, unpin_way_q);
    assign move_next = pins_q[move_set_q][move_way_q] + pending_add(move_set_q, move_way_q) -
                       pending_take(move_set_q, move_way_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned s = 0; s < Sets; s++) pins_q[s] <= '0;
      end else begin
        if (pin_q) pins_q[pin_set_q][pin_way_q] <= pin_next;
        if (unpin_q) pins_q[unpin_set_q][unpin_way_q] <= unpin_next;
        if (move_q) pins_q[move_set_q][move_way_q] <= move_next;
      end
    end

    // Readers, from flops only except the way of the pin lookup
    always_comb begin
      for (int unsigned w = 0; w < Ways; w++) begin
        view_pinned_o[w] = (pins_q[view_set][w] != '0) || pending_pin(view_set, way_t'(w));
      end
    end
    assign line_pinned_o = (pins_q[port_set_q[LinePort]][line_way] != '0) ||
                           pending_pin(port_set_q[LinePort], line_way);

    // A pending pin or move can fill the line, a pending unpin is left out
    logic [Ways-1:0] way_full;

    always_comb begin
      for (int unsigned w = 0; w < Ways; w++) begin
        wide_count_t held;
        held = wide_count_t'(pins_q[port_set_q[PinLookup]][w]) +
               wide_count_t'(pending_add(port_set_q[PinLookup], way_t'(w)));
        way_full[w] = held >= wide_count_t'({PinWidth{1'b1}});
      end
    end
    assign pin_full_o = way_full[lookup_way_o[PinLookup]];

`ifndef SYNTHESIS
    // Count a line really holds, pending events included
    function automatic count_t pins_at(set_t set, way_t way);
      return pins_q[set][way] + pending_add(set, way) - pending_take(set, way);
    endfunction

    pin_on_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     pin_i |-> lookup_hit_o[PinLookup] && !pin_full_o)
    else $error("ime_tree_lvl_tags pin on a line that is not cached or is full");

    unpin_has_pins :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     unpin_i |-> lookup_hit_o[UnpinLookup] &&
                                 pins_at(
        port_set[UnpinLookup], lookup_way_o[UnpinLookup]
    ) >= unpin_count_i)
    else $error("ime_tree_lvl_tags more pins taken off a line than it holds");

    pinned_line_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) tag_new_i |-> pins_at(
        new_set_i, new_way_i
    ) == '0)
    else $error("ime_tree_lvl_tags pinned line given to another node");

    pins_on_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     move_i && move_count_i != '0 |-> tag_we_i)
    else $error("ime_tree_lvl_tags pins moved onto a line that is not written");

    // No reader may see a line as free while a pin on it waits to be applied
    pending_pin_seen :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (pin_q || move_q) |-> (pins_at(pin_q ? pin_set_q : move_set_q,
                                                    pin_q ? pin_way_q : move_way_q) != '0))
    else $error("ime_tree_lvl_tags pending pin leaves its line with no count");

    readers_conservative :
    assert property (@(posedge clk_i) disable iff (!rst_ni) readers_cover_pins())
    else $error("ime_tree_lvl_tags pin reader sees fewer pins than the line holds");

    function automatic logic readers_cover_pins();
      logic cover_ok;
      cover_ok = 1'b1;
      for (int unsigned w = 0; w < Ways; w++) begin
        if (pins_at(view_set, way_t'(w)) != '0 && !view_pinned_o[w]) cover_ok = 1'b0;
      end
      if (pins_at(port_set_q[LinePort], line_way) != '0 && !line_pinned_o) cover_ok = 1'b0;
      if (pins_at(port_set_q[PinLookup], lookup_way_o[PinLookup]) == '1 && !pin_full_o)
        cover_ok = 1'b0;
      return cover_ok;
    endfunction
`endif
  end else begin : g_no_pins
    logic unused_pins;
    assign unused_pins   = pin_i ^ unpin_i ^ move_i ^ (^unpin_count_i) ^ (^move_count_i);
    assign view_pinned_o = '0;
    assign line_pinned_o = 1'b0;
    assign pin_full_o    = 1'b0;
  end

`ifndef SYNTHESIS
  // Reference copy of the tags, and a start delay that keeps the reset cycle out of $past
  tag_row_t       shadow_q  [Sets];
  logic     [1:0] started_q;

  always_ff @(posedge clk_i) begin
    if (tag_we_i) shadow_q[tag_set_i][tag_way_i] <= tag_of(tag_node_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) started_q <= '0;
    else started_q <= {started_q[0], 1'b1};
  end

  function automatic logic rows_match();
    logic match;
    match = 1'b1;
    for (int unsigned p = 0; p < Ports; p++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        if ((p == LinePort || LookupsUsed[p]) && valid_q[port_set[p]][w] &&
            port_row[p][w] != shadow_q[port_set[p]][w]) begin
          match = 1'b0;
        end
      end
    end
    for (int unsigned w = 0; w < Ways; w++) begin
      if (valid_q[view_set_i][w] && view_row[w] != shadow_q[view_set_i][w]) match = 1'b0;
    end
    return match;
  endfunction

  tag_write_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tag_we_i |-> (32'(tag_set_i) < Sets) && (32'(tag_way_i) < Ways))
  else $error("ime_tree_lvl_tags tag write out of range");

  tag_write_keeps_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_we_i |-> set_of(
      tag_node_i
  ) == tag_set_i)
  else $error("ime_tree_lvl_tags node written into another set");

  one_way_per_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_hits())
  else $error("ime_tree_lvl_tags node cached in two ways");

  new_tag_matches_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tag_new_i |-> tag_we_i && (new_set_i == tag_set_i) && (new_way_i == tag_way_i) &&
                                 (new_node_i == tag_node_i))
  else $error("ime_tree_lvl_tags new tag differs from the tag write");

  // Only tag_new_i may change the tag of a valid way, because only then is the RAM written
  old_tag_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tag_we_i && !tag_new_i && valid_q[tag_set_i][tag_way_i] |->
                   shadow_q[tag_set_i][tag_way_i] == tag_of(
      tag_node_i
  ))
  else $error("ime_tree_lvl_tags tag changed without a tag write");

  new_tag_from_view :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tag_we_i && tag_new_i |-> tag_set_i == view_set_i &&
                                             view_set_i == port_set[ViewLookup])
  else $error("ime_tree_lvl_tags new tag written outside the viewed set");

  next_set_predicted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !started_q[1]) port_set == $past(
      port_next_set
  ))
  else $error("ime_tree_lvl_tags lookup node differs from the one read a cycle ahead");

  rows_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rows_match())
  else $error("ime_tree_lvl_tags tag row read differs from the tags");

  function automatic logic single_hits();
    logic single;
    single = 1'b1;
    for (int unsigned l = 0; l < Lookups; l++) begin
      int unsigned hits;
      hits = 0;
      for (int unsigned w = 0; w < Ways; w++) begin
        if (LookupsUsed[l] && valid_q[port_set[l]][w] && port_row[l][w] == tag_of(
                lookup_node_i[l]
            )) begin
          hits++;
        end
      end
      if (hits > 1) single = 1'b0;
    end
    return single;
  endfunction
`endif

endmodule
