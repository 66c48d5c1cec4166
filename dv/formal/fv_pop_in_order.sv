// The speculative buffer of a formal-size tree level, driven by free inputs held to the
// level's use of it: intake in chain order without overflow, fills and check results only
// for entries that wait for them, releases in seq order, and a pop only when the buffer
// offers one. The buffer holds no node data, and check hashes are zero, since no decision
// of the buffer reads them.

module fv_pop_in_order
  import ime_pkg::*;
  import ime_tree_lvl_pkg::*;
#(
    localparam ime_cfg_t Cfg = CfgFormal,
    localparam int unsigned Level = 1,
    localparam int unsigned Entries = Cfg.spec_entries,
    localparam int unsigned IdxWidth = $clog2(Entries),
    localparam int unsigned NodeWidth = Cfg.region_log2_max - 12 - 3 * Level,
    localparam int unsigned QueueWidth = $clog2(2 * Entries),
    localparam int unsigned SlotIdxWidth = $clog2(2 * Entries)
) (
    input logic                        clk_i,
    input logic        [NodeWidth-1:0] find_node_i,
    input logic                        fetch_valid_i,
    input logic        [ IdxWidth-1:0] fetch_idx_i,
    input logic                        fetch_error_i,
    input logic                        merge_i,
    input logic                        alloc_i,
    input buf_state_e                  alloc_state_i,
    input logic        [NodeWidth-1:0] alloc_node_i,
    input logic                        alloc_dirty_i,
    input logic                        alloc_expect_i,
    input logic                        alloc_update_i,
    input logic        [          2:0] alloc_offset_i,
    input logic                        source_hit_i,
    input logic        [ IdxWidth-1:0] source_idx_i,
    input logic        [          1:0] seq_step_i,
    input logic                        check_i,
    input logic                        seal_i,
    input logic        [ IdxWidth-1:0] seal_idx_i,
    input logic                        release_valid_i,
    input logic        [          1:0] release_step_i,
    input logic                        pop_i,
    input logic                        result_valid_i,
    input logic        [ IdxWidth-1:0] result_idx_i
);

  typedef struct packed {
    buf_state_e                state;
    logic [NodeWidth-1:0]      node;
    logic [SeqWidth-1:0]       seq;
    logic                      dirty;
    logic                      sealed;
    logic [SeqWidth-1:0]       fetch_seq;
    logic                      fetch_expect;
    logic                      fetch_update;
    logic [2:0]                fetch_offset;
    logic [QueueWidth-1:0]     fetch_queue;
    logic [SlotIdxWidth-1:0]   slot;
    logic                      error;
  } buf_entry_t;

  logic rst_ni;

  ime_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  // Intake seqs grow, and releases follow them in order without passing the newest intake
  logic [SeqWidth-1:0] intake_seq;
  logic [SeqWidth-1:0] next_intake;
  logic [SeqWidth-1:0] release_seq;
  logic [SeqWidth-1:0] next_release;

  assign next_intake = intake_seq + SeqWidth'(seq_step_i) + 1'b1;
  assign next_release = release_seq + SeqWidth'(release_step_i) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_seq  <= '0;
      release_seq <= '0;
    end else begin
      if (alloc_i || merge_i) intake_seq <= next_intake;
      if (release_valid_i) release_seq <= next_release;
    end
  end

  buf_entry_t alloc_entry;

  always_comb begin
    alloc_entry              = '0;
    alloc_entry.state        = alloc_state_i;
    alloc_entry.node         = alloc_node_i;
    alloc_entry.seq          = next_intake;
    alloc_entry.dirty        = alloc_dirty_i;
    alloc_entry.fetch_seq    = next_intake;
    alloc_entry.fetch_expect = alloc_expect_i;
    alloc_entry.fetch_update = alloc_update_i;
    alloc_entry.fetch_offset = alloc_offset_i;
  end

  logic                        find_hit;
  logic       [ IdxWidth-1:0]  find_idx;
  logic                        check_found;
  logic       [ IdxWidth-1:0]  check_idx;
  logic                        pop_ready;
  logic                        check_valid;
  check_rec_t                  check;
  logic                        check_bad;
  logic       [  Entries-1:0]  valid;
  buf_entry_t [  Entries-1:0]  entries;
  logic       [ IdxWidth-1:0]  head;
  logic       [NodeWidth-1:0]  head_node_next;
  logic       [ IdxWidth-1:0]  tail;
  logic                        full;

  ime_tree_lvl_buf #(
      .Level      (Level),
      .Entries    (Entries),
      .NodeWidth  (NodeWidth),
      .Finds      (1),
      .buf_entry_t(buf_entry_t)
  ) u_buf (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .find_node_i         (find_node_i),
      .find_hit_o          (find_hit),
      .find_idx_o          (find_idx),
      .check_found_o       (check_found),
      .check_idx_o         (check_idx),
      .fetch_valid_i       (fetch_valid_i),
      .fetch_idx_i         (fetch_idx_i),
      .fetch_error_i       (fetch_error_i),
      .merge_i             (merge_i),
      .alloc_i             (alloc_i),
      .alloc_entry_i       (alloc_entry),
      .source_hit_i        (source_hit_i),
      .source_idx_i        (source_idx_i),
      .update_seq_i        (next_intake),
      .check_i             (check_i),
      .seal_i              (seal_i),
      .seal_idx_i          (seal_idx_i),
      .release_valid_i     (release_valid_i),
      .release_seq_i       (next_release),
      .pop_ready_o         (pop_ready),
      .pop_i               (pop_i),
      .result_valid_i      (result_valid_i),
      .result_idx_i        (result_idx_i),
      .result_hash_i       ('0),
      .check_valid_o       (check_valid),
      .check_o             (check),
      .check_bad_o         (check_bad),
      .valid_o             (valid),
      .entries_o           (entries),
      .head_o              (head),
      .head_node_next_o    (head_node_next),
      .tail_o              (tail),
      .full_o              (full)
  );

  always_comb begin
    if (rst_ni) begin
      assume (!(alloc_i && !merge_i && full));
      assume (!merge_i || (alloc_i && source_hit_i && valid[source_idx_i] &&
                           (!entries[source_idx_i].sealed || full)));
      assume (!fetch_valid_i || (valid[fetch_idx_i] && entries[fetch_idx_i].state == BufFetch));
      assume (!result_valid_i || (valid[result_idx_i] &&
                                  entries[result_idx_i].state == BufReady));
      assume (!check_i || check_found);
      assume (!seal_i || valid[seal_idx_i]);
      assume (!pop_i || pop_ready);
      assume (!release_valid_i || seq_le(next_release, intake_seq));
    end
  end

endmodule
