// Node cache of one tree level: tags and state in flops, node data in one RAM per entry

module ime_tree_lvl_tags
  import ime_pkg::*;
#(
    parameter int unsigned Lines = 8,
    parameter int unsigned Ways = 2,
    parameter int unsigned NodeWidth = 8,
    parameter int unsigned Lookups = 4,
    localparam int unsigned Sets = Lines / Ways,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned SetWidth = (SetBits > 0) ? SetBits : 1,
    localparam int unsigned WayBits = $clog2(Ways),
    localparam int unsigned WayWidth = (WayBits > 0) ? WayBits : 1,
    localparam int unsigned LineAddrWidth = (Lines > 1) ? $clog2(Lines) : 1
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Lookups of whole nodes
    input  logic       [       Lookups-1:0][NodeWidth-1:0] lookup_node_i,
    output logic       [       Lookups-1:0]                lookup_hit_o,
    output logic       [       Lookups-1:0][ WayWidth-1:0] lookup_way_o,
    // Every way of one set, for victim choice
    input  logic       [      SetWidth-1:0]                view_set_i,
    output logic       [          Ways-1:0]                view_valid_o,
    output logic       [          Ways-1:0]                view_dirty_o,
    output logic       [          Ways-1:0][NodeWidth-1:0] view_node_o,
    // One line, for the flush sweep
    input  logic       [ LineAddrWidth-1:0]                line_i,
    output logic                                           line_dirty_o,
    output logic       [     NodeWidth-1:0]                line_node_o,
    // Tag write
    input  logic                                           tag_we_i,
    input  logic       [      SetWidth-1:0]                tag_set_i,
    input  logic       [      WayWidth-1:0]                tag_way_i,
    input  logic       [     NodeWidth-1:0]                tag_node_i,
    input  logic                                           tag_dirty_i,
    // Node store, read data one cycle after the read
    input  logic                                           store_re_i,
    input  logic       [ LineAddrWidth-1:0]                store_raddr_i,
    input  logic       [EntriesPerNode-1:0]                store_we_i,
    input  logic       [ LineAddrWidth-1:0]                store_waddr_i,
    input  tree_node_t                                     store_wdata_i,
    output tree_node_t                                     store_rdata_o
);

  localparam int unsigned TagBits = (NodeWidth > SetBits) ? NodeWidth - SetBits : 0;
  localparam int unsigned LineTagWidth = (TagBits > 0) ? TagBits : 1;

  typedef logic [NodeWidth-1:0] node_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [LineTagWidth-1:0] line_tag_t;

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

  logic      [Sets-1:0][Ways-1:0] valid_q;
  logic      [Sets-1:0][Ways-1:0] dirty_q;
  line_tag_t                      tag_q   [Sets][Ways];

  // Lookups
  always_comb begin
    for (int unsigned l = 0; l < Lookups; l++) begin
      set_t set;
      set             = set_of(lookup_node_i[l]);
      lookup_hit_o[l] = 1'b0;
      lookup_way_o[l] = '0;
      for (int unsigned w = 0; w < Ways; w++) begin
        if (valid_q[set][w] && tag_q[set][w] == tag_of(lookup_node_i[l])) begin
          lookup_hit_o[l] = 1'b1;
          lookup_way_o[l] = WayWidth'(w);
        end
      end
    end
  end

  // Set and line views
  set_t line_set;
  logic [WayWidth-1:0] line_way;

  assign line_set = set_t'(32'(line_i) >> WayBits);
  assign line_way = WayWidth'(32'(line_i) & (Ways - 1));

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      view_valid_o[w] = valid_q[view_set_i][w];
      view_dirty_o[w] = dirty_q[view_set_i][w];
      view_node_o[w]  = node_from(tag_q[view_set_i][w], view_set_i);
    end
    line_dirty_o = valid_q[line_set][line_way] && dirty_q[line_set][line_way];
    line_node_o  = node_from(tag_q[line_set][line_way], line_set);
  end

  // Tags, valid and dirty are control state, the tag value is data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dirty_q <= '0;
    end else if (tag_we_i) begin
      valid_q[tag_set_i][tag_way_i] <= 1'b1;
      dirty_q[tag_set_i][tag_way_i] <= tag_dirty_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_we_i) tag_q[tag_set_i][tag_way_i] <= tag_of(tag_node_i);
  end

  // Node store
  for (genvar e = 0; e < EntriesPerNode; e++) begin : g_store
    ime_ram_1r1w #(
        .Depth(Lines),
        .Width(EntryWidth)
    ) u_store (
        .clk_i  (clk_i),
        .we_i   (store_we_i[e]),
        .waddr_i(store_waddr_i),
        .wdata_i(store_wdata_i[e]),
        .re_i   (store_re_i),
        .raddr_i(store_raddr_i),
        .rdata_o(store_rdata_o[e])
    );
  end

`ifndef SYNTHESIS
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

  function automatic logic single_hits();
    logic single;
    single = 1'b1;
    for (int unsigned l = 0; l < Lookups; l++) begin
      int unsigned hits;
      hits = 0;
      for (int unsigned w = 0; w < Ways; w++) begin
        if (valid_q[set_of(
                lookup_node_i[l]
            )][w] && tag_q[set_of(
                lookup_node_i[l]
            )][w] == tag_of(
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
