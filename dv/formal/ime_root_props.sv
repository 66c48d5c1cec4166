// Root register properties of ime_root seen at its ports, bound into the unit and top-level
// benches and proved by fv_write_reaches_root

// One watched UPD chain from level H. Taken as speculative it must not become the root
// before the verifier releases it or a later chain. Once it is buffered, it must be the root,
// or a newer chain must, in the cycle after that release. In a proof the watched seq is a
// free constant and every chain carries its seq as its entry, so the root names the chain
// that wrote it. In simulation the next UPD is watched once the last one is done, and its
// entry stands for it.
module ime_root_props
  import ime_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  chain_valid_i,
    input logic                  chain_update_i,
    input logic                  chain_spec_i,
    input logic [  SeqWidth-1:0] chain_seq_i,
    input logic [EntryWidth-1:0] chain_entry_i,
    input logic                  chain_ready_o,
    input logic                  release_valid_i,
    input logic                  release_early_i,
    input logic [  SeqWidth-1:0] release_seq_i,
    input logic                  root_load_i,
    input logic [EntryWidth-1:0] root_o
);

  typedef logic [SeqWidth-1:0] seq_t;

  seq_t                  watch;
  logic                  watch_open;
  logic                  taken;
  logic                  spec;
  logic                  fresh;
  logic [EntryWidth-1:0] entry;
  logic                  released;
  logic                  take_watch;
  logic                  release_watch;
  logic                  done;

  assign take_watch = chain_valid_i && chain_ready_o && chain_update_i && watch_open;

  // A chain taken in a cycle meets that cycle's release. In simulation the watch register
  // takes the chain's seq only at the end of that cycle, so the take compares its own seq.
  assign release_watch = release_valid_i && !release_early_i && (taken || take_watch) &&
                         seq_le(taken ? watch : chain_seq_i, release_seq_i);

  // Tracking ends in the cycle after a release, or in the cycle after the take when the
  // root already holds the entry, which is a trusted update applied at once
  assign done = released || (fresh && root_o == entry);

`ifdef FORMAL
  // A register without reset or initial value that keeps its value is a free constant
  always_ff @(posedge clk_i) watch <= watch;
  assign watch_open = !taken && chain_seq_i == watch;
`else
  logic watch_picked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch        <= '0;
      watch_picked <= 1'b0;
    end else if (!watch_picked && chain_valid_i && chain_ready_o && chain_update_i) begin
      watch        <= chain_seq_i;
      watch_picked <= 1'b1;
    end else if (done || root_load_i) begin
      watch_picked <= 1'b0;
    end
  end

  assign watch_open = !taken && (!watch_picked || chain_seq_i == watch);
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken    <= 1'b0;
      spec     <= 1'b0;
      fresh    <= 1'b0;
      entry    <= '0;
      released <= 1'b0;
    end else if (root_load_i || done) begin
      taken    <= 1'b0;
      spec     <= 1'b0;
      fresh    <= 1'b0;
      released <= 1'b0;
    end else begin
      fresh <= take_watch;
      if (take_watch) begin
        taken <= 1'b1;
        spec  <= chain_spec_i;
        entry <= chain_entry_i;
      end
      if (release_watch) released <= 1'b1;
    end
  end

  logic early_ok;
  logic applied_ok;

  // A speculative update never goes to the root register directly, so before its release the
  // root must not hold its entry. In a proof every chain has its own entry.
  assign early_ok = !(taken && spec && !released && root_o == entry);

`ifdef FORMAL
  // Entries are seqs with the top bit set, so the root names a chain at least as new
  assign applied_ok = !released || (root_o[EntryWidth-1] && seq_le(watch, seq_t'(root_o)));

  always_comb begin
    if (rst_ni) begin
      nothing_before_release : assert (early_ok);
      reaches_root : assert (applied_ok);
      release_reached : cover (released && spec);
    end
  end
`else
  // Entries are hashes here, so the root must be the watched entry or a later one taken at the
  // same release
  logic [EntryWidth-1:0] root_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_last <= '0;
    end else begin
      root_last <= root_o;
    end
  end

  assign applied_ok = !released || root_o == entry || root_o != root_last;

  nothing_before_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_ok)
  else $error("ime_root_props speculative chain %0d became the root before its release", watch);

  reaches_root :
  assert property (@(posedge clk_i) disable iff (!rst_ni) released |-> applied_ok)
  else $error("ime_root_props released chain %0d did not reach the root", watch);
`endif

endmodule
