// Properties of one tree level seen at its ports, bound into the unit and top-level benches
// and proved by fv_tree_level

// A fetched node is unverified from its read until the verifier releases the chain that
// fetched it, which the level names in the node's check record. While it is unverified the
// level must not write it back, must not apply a trusted update to it, and must not end a
// chain on it as a trusted (cached) hit. The watched node and chain are free constants in a
// proof. In simulation the next fetched node is watched once the last one is released, and
// the first chain that reaches it while it is unverified is watched with it.
module ime_tree_lvl_props
  import ime_pkg::*;
#(
    parameter int unsigned Level = 1,
    parameter int unsigned NodeWidth = 8
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 chain_valid_i,
    input logic [ SeqWidth-1:0] chain_seq_i,
    input logic [NodeWidth-1:0] chain_node_i,
    input logic                 chain_ready_o,
    input logic                 chain_valid_o,
    input logic                 chain_update_o,
    input logic                 chain_spec_o,
    input logic [NodeWidth-1:0] chain_node_o,
    input logic                 meta_valid_o,
    input logic                 meta_write_o,
    input logic [NodeWidth-1:0] meta_node_o,
    input logic                 meta_ready_i,
    input logic                 check_valid_o,
    input logic [ SeqWidth-1:0] check_seq_o,
    input logic [NodeWidth-1:0] check_node_o,
    input logic                 end_valid_o,
    input logic [ SeqWidth-1:0] end_seq_o,
    input logic                 end_trusted_o,
    input logic                 release_valid_i,
    input logic                 release_early_i,
    input logic [ SeqWidth-1:0] release_seq_i
);

  typedef logic [NodeWidth-1:0] node_t;
  typedef logic [SeqWidth-1:0] seq_t;

  logic fetch;
  logic check_watched;
  logic released;

  node_t watch_node;
  seq_t  watch_chain;
  logic  unverified;
  logic  named;
  seq_t  fetch_seq;
  logic  chain_flag;

  assign fetch = meta_valid_o && meta_ready_i && !meta_write_o;
  assign check_watched = unverified && check_valid_o && check_node_o == watch_node;
  assign released = release_valid_i && !release_early_i && named &&
                    seq_le(fetch_seq, release_seq_i);

  logic chain_take;
  logic chain_on_watch;

  assign chain_take = chain_valid_i && chain_ready_o;
  assign chain_on_watch = chain_take && chain_node_i == watch_node;

`ifdef FORMAL
  // Registers without reset or initial value that keep their value are free constants
  always_ff @(posedge clk_i) begin
    watch_node  <= watch_node;
    watch_chain <= watch_chain;
  end
`else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_node  <= '0;
      watch_chain <= '0;
    end else begin
      if (!unverified && fetch) watch_node <= meta_node_o;
      if (unverified && !chain_flag && chain_on_watch) watch_chain <= chain_seq_i;
    end
  end
`endif

  logic fetch_watched;

`ifdef FORMAL
  assign fetch_watched = fetch && meta_node_o == watch_node;
`else
  assign fetch_watched = fetch && (unverified ? meta_node_o == watch_node : 1'b1);
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unverified <= 1'b0;
      named      <= 1'b0;
      fetch_seq  <= '0;
      chain_flag <= 1'b0;
    end else begin
      if (released) begin
        unverified <= 1'b0;
        named      <= 1'b0;
        chain_flag <= 1'b0;
      end
      if (check_watched && !named) begin
        named     <= 1'b1;
        fetch_seq <= check_seq_o;
      end
      if (fetch_watched) unverified <= 1'b1;
`ifdef FORMAL
      if (unverified && !released && chain_on_watch && chain_seq_i == watch_chain) begin
        chain_flag <= 1'b1;
      end
`else
      if (unverified && !released && !chain_flag && chain_on_watch) chain_flag <= 1'b1;
`endif
    end
  end

  logic write_ok;
  logic update_ok;
  logic end_ok;

  assign write_ok = !(unverified && meta_valid_o && meta_write_o &&
                      meta_node_o == watch_node);
  assign update_ok = !(unverified && chain_valid_o && chain_update_o &&
                       chain_node_o == watch_node && !chain_spec_o);
  assign end_ok = !(chain_flag && end_valid_o && end_seq_o == watch_chain && end_trusted_o);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      no_write_back_unverified : assert (write_ok);
      no_trusted_update_unverified : assert (update_ok);
      no_trusted_end_unverified : assert (end_ok);
      end_on_unverified_reached : cover (chain_flag && end_valid_o &&
                                         end_seq_o == watch_chain);
    end
  end
`else
  no_write_back_unverified :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_ok)
  else $error("level %0d wrote back node %0d before its check passed", Level, watch_node);

  no_trusted_update_unverified :
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_ok)
  else $error("level %0d applied a trusted update to node %0d before its check passed", Level,
              watch_node);

  no_trusted_end_unverified :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_ok)
  else $error("level %0d ended chain %0d as cached on node %0d before its check passed", Level,
              watch_chain, watch_node);
`endif

endmodule
