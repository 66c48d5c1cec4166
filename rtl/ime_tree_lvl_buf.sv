// Speculative buffer of one tree level

// A ring of node versions in allocation order, kept as a table of node, seq and state. Entry
// i owns buffer row i of the node store, which holds its node. An entry is allocated at
// intake, loaded when its fetch is written into its row, made ready once its check job is
// out, and popped from the head when the verifier releases its seq. Each entry carries a
// newest flag, cleared when a later entry of its node is allocated, so a lookup by node is
// a one-hot OR of matches. An age matrix picks the oldest loaded entry, and the head's
// release is decided a cycle ahead for every entry, so no lookup depends on the head
// pointer. The buffer also forms the check records of the fetched nodes it holds.
module ime_tree_lvl_buf
  import ime_pkg::*;
  import ime_tree_lvl_pkg::*;
#(
    parameter int unsigned Level = 1,
    parameter int unsigned Entries = 4,
    parameter int unsigned NodeWidth = 8,
    parameter int unsigned Finds = 1,
    parameter type buf_entry_t = logic,
    localparam int unsigned IdxWidth = $clog2(Entries)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Newest entry of a node
    input  logic       [     Finds-1:0][NodeWidth-1:0] find_node_i,
    output logic       [     Finds-1:0]                find_hit_o,
    output logic       [     Finds-1:0][ IdxWidth-1:0] find_idx_o,
    // Oldest loaded entry, waiting for its check job
    output logic                                       check_found_o,
    output logic       [  IdxWidth-1:0]                check_idx_o,
    // Fetched node written into its row
    input  logic                                       fetch_valid_i,
    input  logic       [  IdxWidth-1:0]                fetch_idx_i,
    input  logic                                       fetch_error_i,
    // Intake: a merge into an entry or a new entry at the tail
    input  logic                                       merge_i,
    input  logic                                       alloc_i,
    input  buf_entry_t                                 alloc_entry_i,
    input  logic                                       source_hit_i,
    input  logic       [  IdxWidth-1:0]                source_idx_i,
    input  logic       [  SeqWidth-1:0]                update_seq_i,
    // Check job started
    input  logic                                       check_i,
    // Job submitted on an entry
    input  logic                                       seal_i,
    input  logic       [  IdxWidth-1:0]                seal_idx_i,
    // Releases from ime_pverify, and the head
    input  logic                                       release_valid_i,
    input  logic       [  SeqWidth-1:0]                release_seq_i,
    output logic                                       pop_ready_o,
    input  logic                                       pop_i,
    // Check records of fetched nodes
    input  logic                                       result_valid_i,
    input  logic       [  IdxWidth-1:0]                result_idx_i,
    input  logic       [EntryWidth-1:0]                result_hash_i,
    output logic                                       check_valid_o,
    output check_rec_t                                 check_o,
    output logic                                       check_bad_o,
    // Whole buffer
    output logic       [   Entries-1:0]                valid_o,
    output buf_entry_t [   Entries-1:0]                entries_o,
    output logic       [  IdxWidth-1:0]                head_o,
    output logic       [ NodeWidth-1:0]                head_node_next_o,
    output logic       [  IdxWidth-1:0]                tail_o,
    output logic                                       full_o
);

  if ((Entries & (Entries - 1)) != 0 || Entries < 2) begin : g_entries_check
    $error("ime_tree_lvl_buf needs a power-of-two buffer of at least 2 entries");
  end

  localparam logic [LevelWidth-1:0] ThisLevel = LevelWidth'(Level);

  typedef logic [IdxWidth-1:0] idx_t;

  logic       [ Entries-1:0] buf_valid_q;
  buf_entry_t [ Entries-1:0] buf_q;
  idx_t                      buf_head_q;
  idx_t                      buf_tail_q;
  logic       [  IdxWidth:0] buf_count_q;
  logic                      released_q;
  logic       [SeqWidth-1:0] released_seq_q;

  assign valid_o   = buf_valid_q;
  assign entries_o = buf_q;
  assign head_o    = buf_head_q;
  assign tail_o    = buf_tail_q;
  assign full_o    = (buf_count_q == (IdxWidth + 1)'(Entries));

  // Lookups
  logic [Entries-1:0] buf_newest_q;

  always_comb begin
    for (int unsigned f = 0; f < Finds; f++) begin
      logic [Entries-1:0] match;
      for (int unsigned i = 0; i < Entries; i++) begin
        match[i] = buf_valid_q[i] && buf_newest_q[i] && (buf_q[i].node == find_node_i[f]);
      end
      find_hit_o[f] = |match;
      find_idx_o[f] = idx_t'(onehot_index(pick_t'(match)));
    end
  end

  // older_q[i][j] is set while entry i was allocated before entry j
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0]              loaded;
  logic [Entries-1:0]              check_pick;

  always_comb begin
    for (int unsigned i = 0; i < Entries; i++) begin
      loaded[i] = buf_valid_q[i] && (buf_q[i].state == BufLoaded);
    end
    for (int unsigned i = 0; i < Entries; i++) begin
      logic [Entries-1:0] older_loaded;
      for (int unsigned j = 0; j < Entries; j++) older_loaded[j] = loaded[j] && older_q[j][i];
      check_pick[i] = loaded[i] && (older_loaded == '0);
    end
    check_found_o = |loaded;
    check_idx_o   = idx_t'(onehot_index(pick_t'(check_pick)));
  end

  // Release
  logic                released_next;
  logic [SeqWidth-1:0] released_seq_next;
  logic [ Entries-1:0] releasable_q;

  assign released_next     = released_q || release_valid_i;
  assign released_seq_next = release_valid_i ? release_seq_i : released_seq_q;
  assign pop_ready_o       = releasable_q[buf_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q     <= 1'b0;
      released_seq_q <= '0;
    end else if (release_valid_i) begin
      released_q     <= 1'b1;
      released_seq_q <= release_seq_i;
    end
  end

  // An entry allocated or merged into takes the seq of a chain that has only just been taken
  // in, which cannot have been released yet, so its flag is simply cleared.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      releasable_q <= '0;
    end else begin
      for (int unsigned i = 0; i < Entries; i++) begin
        releasable_q[i] <= buf_valid_q[i] && released_next &&
            seq_le(buf_q[i].seq, released_seq_next);
      end
      if (merge_i) releasable_q[source_idx_i] <= 1'b0;
      else if (alloc_i) releasable_q[buf_tail_q] <= 1'b0;
    end
  end

  // Records
  assign check_valid_o = result_valid_i;
  assign check_bad_o = buf_q[result_idx_i].error;
  assign check_o = '{
          seq: buf_q[result_idx_i].fetch_seq,
          level: ThisLevel,
          index: BlockIdxWidth'(buf_q[result_idx_i].node),
          hash: result_hash_i
      };

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q  <= '0;
      buf_newest_q <= '0;
      older_q      <= '0;
      buf_head_q   <= '0;
      buf_tail_q   <= '0;
      buf_count_q  <= '0;
      for (int unsigned i = 0; i < Entries; i++) buf_q[i] <= '0;
    end else begin
      if (fetch_valid_i) begin
        buf_q[fetch_idx_i].state <= BufLoaded;
        buf_q[fetch_idx_i].error <= fetch_error_i;
      end

      if (merge_i) begin
        buf_q[source_idx_i].seq   <= update_seq_i;
        buf_q[source_idx_i].dirty <= 1'b1;
      end else if (alloc_i) begin
        buf_valid_q[buf_tail_q]  <= 1'b1;
        buf_q[buf_tail_q]        <= alloc_entry_i;
        buf_tail_q               <= buf_tail_q + 1'b1;
        buf_newest_q[buf_tail_q] <= 1'b1;
        if (source_hit_i) buf_newest_q[source_idx_i] <= 1'b0;
        for (int unsigned j = 0; j < Entries; j++) begin
          older_q[j][buf_tail_q] <= (idx_t'(j) != buf_tail_q);
          older_q[buf_tail_q][j] <= 1'b0;
        end
      end

      if (check_i) buf_q[check_idx_o].state <= BufReady;

      if (seal_i) buf_q[seal_idx_i].sealed <= 1'b1;

      if (pop_i) begin
        buf_valid_q[buf_head_q] <= 1'b0;
        buf_head_q              <= buf_head_q + 1'b1;
      end

      buf_count_q <= buf_count_q + (IdxWidth + 1)'(alloc_i && !merge_i) - (IdxWidth + 1)'(pop_i);
    end
  end

  // Head node of the next cycle, for the tag read a cycle ahead, formed with and without
  // this cycle's allocation, which follows the intake decision
  idx_t                 head_next;
  logic [NodeWidth-1:0] head_kept;
  logic [NodeWidth-1:0] head_filled;

  assign head_next        = pop_i ? buf_head_q + 1'b1 : buf_head_q;
  assign head_kept        = buf_q[head_next].node;
  assign head_filled      = (buf_tail_q == head_next) ? alloc_entry_i.node : head_kept;
  assign head_node_next_o = (alloc_i && !merge_i) ? head_filled : head_kept;

`ifndef SYNTHESIS
  buffer_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i && !merge_i |-> !full_o)
  else $error("ime_tree_lvl buffer overflow");

  fetch_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_valid_i |-> buf_valid_q[fetch_idx_i] &&
                                     buf_q[fetch_idx_i].state == BufFetch)
  else $error("ime_tree_lvl node data for an entry that is not fetching");

  release_moves_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_i && released_q |-> seq_le(
      released_seq_q, release_seq_i
  ) && release_seq_i != released_seq_q)
  else $error("ime_tree_lvl release out of order");

  pop_after_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> pop_ready_o)
  else $error("ime_tree_lvl buffer popped out of order or before its check");

  result_for_fetched_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_i |-> buf_valid_q[result_idx_i] &&
                                      buf_q[result_idx_i].state == BufReady)
  else $error("ime_tree_lvl_buf check result for an entry without a check job");

  pop_ready_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_i |-> buf_valid_q[buf_head_q] && buf_q[buf_head_q].state == BufReady)
  else $error("ime_tree_lvl_buf popped an empty or unchecked head");

  // A sealed entry is merged into only while the buffer is full
  merge_into_open_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   merge_i |-> buf_valid_q[source_idx_i] &&
                               (!buf_q[source_idx_i].sealed || full_o) &&
                               buf_q[source_idx_i].state != BufLoaded)
  else $error("ime_tree_lvl_buf merge into a sealed entry with room or an unchecked one");

  seal_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seal_i |-> buf_valid_q[seal_idx_i])
  else $error("ime_tree_lvl_buf job submitted on an empty entry");

  // Reference lookups by a scan from the head, the last match winning
  function automatic logic [IdxWidth:0] scan_newest(logic [NodeWidth-1:0] node);
    logic [IdxWidth:0] found;
    found = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      idx_t position;
      position = buf_head_q + idx_t'(i);
      if (buf_valid_q[position] && buf_q[position].node == node) found = {1'b1, position};
    end
    return found;
  endfunction

  function automatic logic [IdxWidth:0] scan_oldest_loaded();
    logic [IdxWidth:0] found;
    found = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      idx_t position;
      position = buf_head_q + idx_t'(i);
      if (buf_valid_q[position] && buf_q[position].state == BufLoaded) found = {1'b1, position};
    end
    return found;
  endfunction

  function automatic logic finds_match_scan();
    logic match;
    match = 1'b1;
    for (int unsigned f = 0; f < Finds; f++) begin
      if ({find_hit_o[f], find_hit_o[f] ? find_idx_o[f] : idx_t'(0)} != scan_newest(
              find_node_i[f]
          )) begin
        match = 1'b0;
      end
    end
    return match;
  endfunction

  newest_lookup_matches_scan :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finds_match_scan())
  else $error("ime_tree_lvl_buf newest flags disagree with a scan from the head");

  oldest_loaded_matches_scan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   {check_found_o, check_found_o ? check_idx_o : idx_t'(0)} == scan_oldest_loaded())
  else $error("ime_tree_lvl_buf age matrix disagrees with a scan from the head");

  release_matches_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_ready_o == (buf_valid_q[buf_head_q] &&
                   released_q && seq_le(
      buf_q[buf_head_q].seq, released_seq_q
  )))
  else $error("ime_tree_lvl_buf release decided a cycle ahead differs from the head's");

  count_matches_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(buf_count_q) == 32'($countones(
      buf_valid_q
  )))
  else $error("ime_tree_lvl_buf count disagrees with the valid bits");
`endif

endmodule
