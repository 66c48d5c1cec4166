// Tree level: node cache, speculative buffer, update merging and node hashing

// Chains enter a chain queue in seq order and leave it in the same order, while fetches and
// hash jobs overlap. One central operation a cycle (buffer pop, check load, job submit,
// flush step or intake) owns the tags, the buffer table and the node store, and when it
// reads the store it is finished two cycles later, once the registered read returns. Cache
// lines and buffered versions are rows of the one node store, so operations on one node
// follow each other through it.
// Every node has at most one hash job in ime_aes: updates that arrive meanwhile merge into
// the newest version, the newest waiting chain takes the next job and the older ones end
// here.
module ime_tree_lvl
  import ime_pkg::*;
  import ime_tree_lvl_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgSmall,
    parameter int unsigned Level = 1,
    parameter type chain_t = chain_msg_t,
    parameter type meta_req_t = ime_pkg::meta_req_t,
    parameter type meta_rsp_t = ime_pkg::meta_rsp_t,
    parameter type hash_req_t = aes_req_t,
    parameter type hash_rsp_t = aes_rsp_t,
    parameter int unsigned TagRamMinBits = 256,
    localparam int unsigned PinCountWidth = $clog2(Cfg.upd_credits + 1),
    localparam int unsigned NodeBits = Cfg.region_log2_max - 12 - 3 * Level,
    localparam int unsigned NodeWidth = (NodeBits > 0) ? NodeBits : 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Chains from the level below, with the probe pins the chain gives back (level 1)
    input  logic                            chain_valid_i,
    input  chain_t                          chain_i,
    input  logic        [PinCountWidth-1:0] chain_pins_i,
    output logic                            chain_ready_o,
    // Chains to the level above
    output logic                            chain_valid_o,
    output chain_t                          chain_o,
    input  logic                            chain_ready_i,
    // Node reads and write-backs
    output logic                            meta_valid_o,
    output meta_req_t                       meta_req_o,
    input  logic                            meta_ready_i,
    input  logic                            meta_rsp_valid_i,
    input  meta_rsp_t                       meta_rsp_i,
    // Hash port of ime_aes
    output logic                            hash_valid_o,
    output hash_req_t                       hash_req_o,
    input  logic                            hash_ready_i,
    input  logic                            hash_rsp_valid_i,
    input  hash_rsp_t                       hash_rsp_i,
    // Records to ime_pverify, without backpressure
    output logic                            due_valid_o,
    output logic        [     SeqWidth-1:0] due_seq_o,
    output logic                            check_valid_o,
    output check_rec_t                      check_o,
    output logic                            check_bad_o,
    output logic                            expect_valid_o,
    output expect_rec_t                     expect_o,
    output logic                            end_valid_o,
    output end_rec_t                        end_o,
    // Releases from ime_pverify
    input  logic                            release_valid_i,
    input  release_t                        release_i,
    // Counter-cache probe, built on level 1 only
    input  logic                            probe_valid_i,
    input  logic        [    NodeWidth-1:0] probe_node_i,
    output logic                            probe_ready_o,
    output logic                            probe_valid_o,
    output logic                            probe_on_chip_o,
    // Write-back of every dirty line
    input  logic                            flush_i,
    input  logic                            flush_stop_i,
    output logic                            flush_busy_o,
    output logic                            idle_o,
    output logic                            fault_valid_o,
    output fault_t                          fault_o
);

  // Geometry
  localparam int unsigned Lines = Cfg.node_lines[Level-1];
  localparam int unsigned Ways = Cfg.node_ways[Level-1];
  localparam int unsigned Sets = Lines / Ways;
  localparam int unsigned Entries = Cfg.spec_entries;
  localparam int unsigned QueueDepth = 2 * Entries;
  localparam int unsigned NodeSlots = QueueDepth;
  localparam int unsigned PinSlots = Entries;
  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned WayWidth = (WayBits > 0) ? WayBits : 1;
  localparam int unsigned EntryIdxWidth = $clog2(Entries);
  localparam int unsigned QueueWidth = $clog2(QueueDepth);
  localparam int unsigned NodeSlotWidth = $clog2(NodeSlots);
  localparam int unsigned OffsetWidth = 3;

  if (Level < 1 || Level > Cfg.tree_levels) begin : g_level_check
    $error("ime_tree_lvl Level must be 1 to Cfg.tree_levels");
  end
  if ((Entries & (Entries - 1)) != 0 || Entries < 2) begin : g_entries_check
    $error("ime_tree_lvl needs a power-of-two speculative buffer of at least 2 entries");
  end
  if ((Ways & (Ways - 1)) != 0 || (Lines % Ways) != 0 || (Sets & (Sets - 1)) != 0) begin : g_geometry_check
    $error("ime_tree_lvl needs power-of-two ways and sets");
  end

  typedef logic [NodeWidth-1:0] node_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [EntryIdxWidth-1:0] entry_idx_t;
  typedef logic [QueueWidth-1:0] queue_idx_t;
  typedef logic [NodeSlotWidth-1:0] slot_idx_t;
  typedef logic [SeqWidth-1:0] seq_t;

  // fetch_* belong to the chain that fetched the node, seq to the newest chain merged in
  typedef struct packed {
    buf_state_e state;
    node_t      node;
    seq_t       seq;
    logic       dirty;
    logic       sealed;
    seq_t       fetch_seq;
    logic       fetch_expect;
    offset_t    fetch_offset;
    slot_idx_t  slot;
    logic       error;
  } buf_entry_t;

  // The chain's hash result is kept in the chain queue's RAM
  typedef struct packed {
    chain_state_e state;
    seq_t         seq;
    logic         update;
    logic         fetched;
    logic         spec;
    logic         trusted;
    slot_idx_t    slot;
    node_t        node;
    offset_t      offset;
  } chain_entry_t;

  // Hash job state of one node
  typedef struct packed {
    node_t      node;
    logic       job;
    logic       waiting;
    queue_idx_t waiter;
  } node_slot_t;

  // Work left for the cycle after a store read
  typedef struct packed {
    finish_e               kind;
    logic                  capture;
    seq_t                  seq;
    queue_idx_t            chain;
    entry_idx_t            entry;
    offset_t               offset;
    logic [EntryWidth-1:0] value;
    node_t                 node;
  } finish_t;

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------

  logic                                            alive_q;
  node_t                                           pending_probe_node;

  // Speculative buffer, a ring in allocation order
  logic         [      Entries-1:0]                buf_valid;
  buf_entry_t   [      Entries-1:0]                buf_entries;
  entry_idx_t                                      buf_head;
  entry_idx_t                                      buf_tail;
  logic                                            buf_full;

  // Chain queue
  logic         [   QueueDepth-1:0]                chain_valid;
  chain_entry_t [   QueueDepth-1:0]                chain_entries;
  queue_idx_t                                      chain_tail;
  logic                                            chain_full;

  // Node table and hash request
  logic         [    NodeSlots-1:0]                slot_active;
  node_slot_t   [    NodeSlots-1:0]                slots;
  logic                                            hash_pending;

  // Tags, store and write-backs
  logic                                            in_lookup_hit;
  logic         [         Ways-1:0][NodeWidth-1:0] view_node;
  logic         [         Ways-1:0]                view_pinned;
  logic                                            submit_cache_hit;
  logic                                            probe_cache_hit;
  logic                                            probe_line_full;
  logic                                            pin_line;
  logic         [PinCountWidth-1:0]                unpin_line;
  logic                                            pop_cached;
  logic         [PinCountWidth-1:0]                move_count;
  node_t                                           flush_node;
  logic                                            flush_ready;
  // The store alone uses the value field of the finish register
  /* verilator lint_off UNUSEDSIGNAL */
  finish_t                                         finish_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            finish_wait;
  logic                                            evict_valid;
  node_t                                           evict_node;
  tree_node_t                                      store_rdata;
  logic                                            write_busy;
  logic                                            mem_busy;


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Node table and buffer lookups
  // ---------------------------------------------------------------------------------------

  localparam int unsigned FindIntake = 0;
  localparam int unsigned FindSubmit = 1;
  localparam int unsigned FindProbe = 2;
  localparam int unsigned Finds = 3;
  localparam int unsigned QueryIntake = 0;
  localparam int unsigned QueryFlush = 1;
  localparam int unsigned QueryView = 2;
  localparam int unsigned Queries = QueryView + Ways;

  logic [  Finds-1:0][    NodeWidth-1:0] find_node;
  logic [  Finds-1:0]                    find_hit;
  logic [  Finds-1:0][EntryIdxWidth-1:0] find_idx;
  logic [Queries-1:0][    NodeWidth-1:0] query_node;
  logic [Queries-1:0]                    query_hit;

  // Probe pins of the viewed ways and of the flush line, level 1 only
  localparam int unsigned PinFlush = Ways;

  logic         [           Ways:0][NodeWidth-1:0] pin_query_node;
  logic         [           Ways:0]                pin_query_hit;

  // ---------------------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------------------

  logic                                            intake_valid;
  logic                                            intake_take;
  logic         [PinCountWidth-1:0]                intake_pins;
  // Only some fields of the message are used after the intake decision
  /* verilator lint_off UNUSEDSIGNAL */
  chain_t                                          in_msg;
  /* verilator lint_on UNUSEDSIGNAL */
  node_t                                           in_node;
  node_t                                           in_node_next;
  offset_t                                         in_offset;
  logic                                            in_update;
  logic                                            in_buf_hit;
  entry_idx_t                                      in_buf;
  logic                                            in_miss;
  logic                                            in_slot_hit;
  slot_idx_t                                       in_slot_found;
  logic                                            in_slot_free;
  slot_idx_t                                       in_slot_new;
  slot_idx_t                                       in_slot;
  logic                                            in_need_entry;
  logic                                            in_need_slot;
  logic                                            in_merge;
  logic                                            in_copy;
  logic                                            in_trusted_update;
  logic                                            in_read;
  logic                                            in_stall;
  chain_entry_t                                    new_chain;
  buf_entry_t                                      new_entry;
  logic                                            merge_previous;
  queue_idx_t                                      previous_waiter;

  assign in_buf_hit              = find_hit[FindIntake];
  assign in_buf                  = find_idx[FindIntake];
  assign in_slot_hit             = query_hit[QueryIntake];

  assign find_node[FindIntake]   = in_node;
  assign query_node[QueryIntake] = in_node;

  ime_tree_lvl_intake #(
      .QueueDepth   (QueueDepth),
      .Slots        (NodeSlots),
      .NodeWidth    (NodeWidth),
      .PinCountWidth(PinCountWidth),
      .chain_t      (chain_t),
      .chain_entry_t(chain_entry_t),
      .buf_entry_t  (buf_entry_t),
      .node_slot_t  (node_slot_t)
  ) u_intake (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alive_i          (alive_q),
      .chain_valid_i    (chain_valid_i),
      .chain_i          (chain_i),
      .chain_pins_i     (chain_pins_i),
      .chain_ready_o    (chain_ready_o),
      .valid_o          (intake_valid),
      .msg_o            (in_msg),
      .pins_o           (intake_pins),
      .node_o           (in_node),
      .node_next_o      (in_node_next),
      .offset_o         (in_offset),
      .take_i           (intake_take),
      .buf_hit_i        (in_buf_hit),
      .buf_entry_i      (buf_entries[in_buf]),
      .cache_hit_i      (in_lookup_hit),
      .slot_hit_i       (in_slot_hit),
      .slot_found_i     (in_slot_found),
      .slot_free_i      (in_slot_free),
      .slot_new_i       (in_slot_new),
      .slots_i          (slots),
      .chain_full_i     (chain_full),
      .buf_full_i       (buf_full),
      .stall_o          (in_stall),
      .update_o         (in_update),
      .miss_o           (in_miss),
      .merge_o          (in_merge),
      .copy_o           (in_copy),
      .trusted_update_o (in_trusted_update),
      .read_o           (in_read),
      .need_entry_o     (in_need_entry),
      .need_slot_o      (in_need_slot),
      .slot_o           (in_slot),
      .new_chain_o      (new_chain),
      .new_entry_o      (new_entry),
      .merge_previous_o (merge_previous),
      .previous_waiter_o(previous_waiter)
  );

  // ---------------------------------------------------------------------------------------
  // Pop, check load, submit and flush candidates
  // ---------------------------------------------------------------------------------------

  // Only some fields of the head entry decide a pop
  /* verilator lint_off UNUSEDSIGNAL */
  buf_entry_t pop_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       pop_ready;
  node_t      pop_node_next;

  assign pop_entry = buf_entries[buf_head];

  for (genvar w = 0; w < Ways; w++) begin : g_view_query
    assign query_node[QueryView+w] = view_node[w];
    assign pin_query_node[w]       = view_node[w];
    assign view_pinned[w]          = query_hit[QueryView+w] || pin_query_hit[w];
  end

  logic       check_found;
  entry_idx_t check_entry;
  logic       submit_found;
  node_t      submit_node;
  node_t      submit_node_next;
  queue_idx_t submit_chain;
  logic       submit_buf_hit;
  entry_idx_t submit_buf;

  assign find_node[FindSubmit]  = submit_node;
  assign submit_buf_hit         = find_hit[FindSubmit];
  assign submit_buf             = find_idx[FindSubmit];

  assign query_node[QueryFlush] = flush_node;

  // ---------------------------------------------------------------------------------------
  // Central operation
  // ---------------------------------------------------------------------------------------

  op_e  op;
  op_e  early_op;
  logic finish_busy;
  logic fill_held;

  assign finish_busy = (finish_q.kind != FinNone) || finish_wait;

  ime_tree_lvl_op u_op (
      .finish_busy_i  (finish_busy),
      .pop_ready_i    (pop_ready),
      .check_found_i  (check_found),
      .submit_found_i (submit_found),
      .flush_ready_i  (flush_ready),
      .hash_pending_i (hash_pending),
      .write_busy_i   (write_busy),
      .fill_held_i    (fill_held),
      .intake_valid_i (intake_valid),
      .intake_stall_i (in_stall),
      .intake_writes_i(in_trusted_update || in_merge || in_copy || (in_miss && in_update)),
      .early_op_o     (early_op),
      .op_o           (op),
      .intake_go_o    (intake_take)
  );

  entry_idx_t new_entry_idx;

  assign new_entry_idx = buf_tail;

  // ---------------------------------------------------------------------------------------
  // Store, chain queue, node table and buffer
  // ---------------------------------------------------------------------------------------

  localparam int unsigned RspIndexWidth = (QueueWidth > EntryIdxWidth) ? QueueWidth : EntryIdxWidth;

  logic                           hash_rsp_check;
  logic       [RspIndexWidth-1:0] hash_rsp_index;
  logic                           unused_hash_rsp;
  entry_idx_t                     hash_rsp_entry;
  queue_idx_t                     hash_rsp_chain;
  logic       [   EntryWidth-1:0] hash_rsp_value;
  logic                           fill_valid;
  entry_idx_t                     fill_buf;
  logic                           fill_error;
  logic                           finish_expect;
  slot_idx_t                      hash_done_slot;
  logic                           job_valid;
  logic                           job_check;
  logic       [  AesTagWidth-2:0] job_index;

  assign hash_rsp_check = hash_rsp_i.tag[AesTagWidth-1];
  assign hash_rsp_index = hash_rsp_i.tag[RspIndexWidth-1:0];
  assign unused_hash_rsp = ^{hash_rsp_i.kind, hash_rsp_i.index, hash_rsp_i.tag};
  assign hash_rsp_entry = entry_idx_t'(hash_rsp_index);
  assign hash_rsp_chain = queue_idx_t'(hash_rsp_index);
  assign hash_rsp_value = mac_entry(hash_rsp_i.block);
  assign finish_expect   = (finish_q.kind == FinExpect) ||
                           (finish_q.kind == FinCopy && finish_q.capture);

  // Only the fetch fields of the checked entry are used here
  /* verilator lint_off UNUSEDSIGNAL */
  buf_entry_t check_buf_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign check_buf_entry = buf_entries[check_entry];

  // A fetched child's expected entry is sent as soon as the store read that finds it
  // returns, from a node hit by the intake or from a fetched node read for its check. Both
  // finish an operation, so at most one is sent a cycle.
  assign expect_valid_o = finish_expect || ((finish_q.kind == FinCheck) && finish_q.capture);
  assign expect_o = '{
          seq: finish_q.seq,
          level: LevelWidth'(Level - 1),
          entry: store_rdata[finish_q.offset]
      };

  ime_tree_lvl_store #(
      .Level        (Level),
      .Lines        (Lines),
      .Ways         (Ways),
      .Entries      (Entries),
      .QueueDepth   (QueueDepth),
      .NodeWidth    (NodeWidth),
      .TagRamMinBits(TagRamMinBits),
      .PinWidth     (PinCountWidth),
      .finish_t     (finish_t),
      .meta_req_t   (meta_req_t),
      .meta_rsp_t   (meta_rsp_t)
  ) u_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .op_i               (early_op),
      .intake_i           (intake_take),
      .in_node_i          (in_node),
      .in_node_next_i     (in_node_next),
      .in_offset_i        (in_offset),
      .in_entry_i         (in_msg.entry),
      .in_child_fetched_i (in_msg.child_fetched),
      .in_seq_i           (in_msg.seq),
      .in_read_i          (intake_valid && in_read),
      .in_copy_i          (in_copy),
      .in_update_i        (in_update),
      .in_trusted_update_i(in_trusted_update),
      .in_miss_i          (in_miss),
      .in_merge_i         (in_merge),
      .in_source_hit_i    (in_buf_hit),
      .in_source_i        (in_buf),
      .in_chain_i         (chain_tail),
      .in_buf_i           (new_entry_idx),
      .in_hit_o           (in_lookup_hit),
      .pop_node_i         (pop_entry.node),
      .pop_node_next_i    (pop_node_next),
      .pop_buf_i          (buf_head),
      .pop_dirty_i        (pop_entry.dirty),
      .view_node_o        (view_node),
      .view_pinned_i      (view_pinned),
      .evict_valid_o      (evict_valid),
      .evict_node_o       (evict_node),
      .check_buf_i        (check_entry),
      .check_node_i       (check_buf_entry.node),
      .check_expect_i     (check_buf_entry.fetch_expect),
      .check_seq_i        (check_buf_entry.fetch_seq),
      .check_offset_i     (check_buf_entry.fetch_offset),
      .submit_node_i      (submit_node),
      .submit_node_next_i (submit_node_next),
      .submit_buf_hit_i   (submit_buf_hit),
      .submit_buf_i       (submit_buf),
      .submit_chain_i     (submit_chain),
      .submit_hit_o       (submit_cache_hit),
      .probe_node_i       (pending_probe_node),
      .probe_node_next_i  ((Level == 1) ? probe_node_i : '0),
      .probe_hit_o        (probe_cache_hit),
      .pin_line_i         (pin_line),
      .pin_full_o         (probe_line_full),
      .unpin_line_i       (unpin_line),
      .pop_cached_o       (pop_cached),
      .move_count_i       (move_count),
      .flush_i            (flush_i),
      .flush_stop_i       (flush_stop_i),
      .flush_node_o       (flush_node),
      .flush_pinned_i     (query_hit[QueryFlush] || pin_query_hit[PinFlush]),
      .flush_probe_i      (Level == 1 && probe_valid_i && alive_q && probe_node_i == flush_node),
      .flush_ready_o      (flush_ready),
      .flush_busy_o       (flush_busy_o),
      .finish_o           (finish_q),
      .finish_wait_o      (finish_wait),
      .store_rdata_o      (store_rdata),
      .write_busy_o       (write_busy),
      .busy_o             (mem_busy),
      .fill_held_o        (fill_held),
      .fill_valid_o       (fill_valid),
      .fill_buf_o         (fill_buf),
      .fill_error_o       (fill_error),
      .meta_valid_o       (meta_valid_o),
      .meta_req_o         (meta_req_o),
      .meta_ready_i       (meta_ready_i),
      .meta_rsp_valid_i   (meta_rsp_valid_i),
      .meta_rsp_i         (meta_rsp_i),
      .fault_valid_o      (fault_valid_o),
      .fault_o            (fault_o)
  );

  ime_tree_lvl_chain #(
      .Level        (Level),
      .Depth        (QueueDepth),
      .chain_t      (chain_t),
      .chain_entry_t(chain_entry_t)
  ) u_chain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (intake_take),
      .push_entry_i  (new_chain),
      .merge_i       (merge_previous),
      .merge_chain_i (previous_waiter),
      .tail_o        (chain_tail),
      .full_o        (chain_full),
      .hash_valid_i  (hash_rsp_valid_i && !hash_rsp_check),
      .hash_chain_i  (hash_rsp_chain),
      .hash_entry_i  (hash_rsp_value),
      .submit_i      (early_op == OpSubmit),
      .submit_chain_i(submit_chain),
      .chain_valid_o (chain_valid_o),
      .chain_o       (chain_o),
      .chain_ready_i (chain_ready_i),
      .end_valid_o   (end_valid_o),
      .end_o         (end_o),
      .valid_o       (chain_valid),
      .entries_o     (chain_entries)
  );

  ime_tree_lvl_jobs #(
      .Level        (Level),
      .Slots        (NodeSlots),
      .QueueDepth   (QueueDepth),
      .NodeWidth    (NodeWidth),
      .Queries      (Queries),
      .chain_entry_t(chain_entry_t),
      .node_slot_t  (node_slot_t),
      .hash_req_t   (hash_req_t)
  ) u_jobs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .chain_valid_i     (chain_valid),
      .chain_entries_i   (chain_entries),
      .query_node_i      (query_node),
      .query_hit_o       (query_hit),
      .query_slot_o      (in_slot_found),
      .free_o            (in_slot_free),
      .free_slot_o       (in_slot_new),
      .submit_found_o    (submit_found),
      .submit_node_o     (submit_node),
      .submit_node_next_o(submit_node_next),
      .submit_chain_o    (submit_chain),
      .claim_i           (intake_take && in_need_slot),
      .claim_new_i       (!in_slot_hit),
      .claim_slot_i      (in_slot),
      .claim_node_i      (in_node),
      .claim_job_i       (in_miss),
      .claim_wait_i      (in_update),
      .claim_waiter_i    (chain_tail),
      .submit_i          (early_op == OpSubmit),
      .done_i            (hash_rsp_valid_i),
      .done_slot_i       (hash_done_slot),
      .job_valid_i       (job_valid),
      .job_node_i        (finish_q.node),
      .job_data_i        (store_rdata),
      .job_check_i       (job_check),
      .job_index_i       (job_index),
      .pending_o         (hash_pending),
      .hash_valid_o      (hash_valid_o),
      .hash_req_o        (hash_req_o),
      .hash_ready_i      (hash_ready_i),
      .active_o          (slot_active),
      .slots_o           (slots)
  );

  ime_tree_lvl_buf #(
      .Level      (Level),
      .Entries    (Entries),
      .NodeWidth  (NodeWidth),
      .Finds      (Finds),
      .buf_entry_t(buf_entry_t)
  ) u_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .find_node_i     (find_node),
      .find_hit_o      (find_hit),
      .find_idx_o      (find_idx),
      .check_found_o   (check_found),
      .check_idx_o     (check_entry),
      .fetch_valid_i   (fill_valid),
      .fetch_idx_i     (fill_buf),
      .fetch_error_i   (fill_error),
      .merge_i         (intake_take && in_merge),
      .alloc_i         (intake_take && in_need_entry),
      .alloc_entry_i   (new_entry),
      .source_hit_i    (in_buf_hit),
      .source_idx_i    (in_buf),
      .update_seq_i    (in_msg.seq),
      .check_i         (early_op == OpCheck),
      .seal_i          (early_op == OpSubmit && submit_buf_hit),
      .seal_idx_i      (submit_buf),
      .release_valid_i (release_valid_i && !release_i.early),
      .release_seq_i   (release_i.seq),
      .pop_ready_o     (pop_ready),
      .pop_i           (finish_q.kind == FinPop),
      .result_valid_i  (hash_rsp_valid_i && hash_rsp_check),
      .result_idx_i    (hash_rsp_entry),
      .result_hash_i   (hash_rsp_value),
      .check_valid_o   (check_valid_o),
      .check_o         (check_o),
      .check_bad_o     (check_bad_o),
      .valid_o         (buf_valid),
      .entries_o       (buf_entries),
      .head_o          (buf_head),
      .head_node_next_o(pop_node_next),
      .tail_o          (buf_tail),
      .full_o          (buf_full)
  );

  // ---------------------------------------------------------------------------------------
  // Hash jobs
  // ---------------------------------------------------------------------------------------

  // Every job is loaded from the store's read data, when its operation finishes
  assign hash_done_slot = hash_rsp_check ? buf_entries[hash_rsp_entry].slot :
                                           chain_entries[hash_rsp_chain].slot;
  assign job_valid = (finish_q.kind == FinSubmit) || (finish_q.kind == FinCheck);
  assign job_check = (finish_q.kind == FinCheck);
  assign job_index = job_check ? (AesTagWidth - 1)'(finish_q.entry) :
                                 (AesTagWidth - 1)'(finish_q.chain);
  // ---------------------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------------------

  assign due_valid_o = intake_take && in_msg.child_fetched;
  assign due_seq_o = in_msg.seq;

  assign idle_o = !intake_valid && (chain_valid == '0) && (slot_active == '0) &&
                  !hash_pending && !finish_busy && !mem_busy && !check_found;

  // ---------------------------------------------------------------------------------------
  // Probe pins
  // ---------------------------------------------------------------------------------------

  assign find_node[FindProbe] = pending_probe_node;
  assign pin_query_node[PinFlush] = flush_node;

  if (Level == 1) begin : g_probe
    logic probe_on_chip;
    logic probe_cached;

    assign probe_cached  = probe_cache_hit && !(evict_valid && evict_node == pending_probe_node);
    assign probe_on_chip = find_hit[FindProbe] || probe_cached;

    ime_tree_lvl_pin #(
        .Slots     (PinSlots),
        .NodeWidth (NodeWidth),
        .CountWidth(PinCountWidth),
        .Queries   (Ways + 1)
    ) u_pin (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .probe_valid_i  (probe_valid_i && alive_q),
        .probe_node_i   (probe_node_i),
        .probe_node_o   (pending_probe_node),
        .probe_on_chip_i(probe_on_chip),
        .probe_cached_i (probe_cached),
        .line_full_i    (probe_line_full),
        .pin_line_o     (pin_line),
        .probe_valid_o  (probe_valid_o),
        .probe_on_chip_o(probe_on_chip_o),
        .unpin_valid_i  (intake_take && intake_pins != '0),
        .unpin_node_i   (in_node),
        .unpin_count_i  (intake_pins),
        .unpin_line_o   (unpin_line),
        .move_valid_i   (pop_cached),
        .move_node_i    (pop_entry.node),
        .move_count_o   (move_count),
        .query_node_i   (pin_query_node),
        .query_pinned_o (pin_query_hit)
    );

    assign probe_ready_o = alive_q;
  end else begin : g_no_probe
    logic unused_probe;
    assign unused_probe    = probe_valid_i ^ (^probe_node_i) ^ (^intake_pins) ^
                             find_hit[FindProbe] ^ (^find_idx[FindProbe]) ^ probe_cache_hit ^
                             (^pin_query_node) ^ evict_valid ^ (^evict_node) ^
                             probe_line_full ^ pop_cached;
    assign probe_ready_o = 1'b0;
    assign probe_valid_o = 1'b0;
    assign probe_on_chip_o = 1'b0;
    assign pending_probe_node = '0;
    assign pin_query_hit = '0;
    assign pin_line = 1'b0;
    assign unpin_line = '0;
    assign move_count = '0;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  pop_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op == OpPop) |-> pop_ready && (pop_entry.state == BufReady))
  else $error("ime_tree_lvl buffer popped out of order or before its check");

  check_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hash_rsp_valid_i && hash_rsp_check |->
                   buf_valid[hash_rsp_entry] && slots[buf_entries[hash_rsp_entry].slot].job)
  else $error("ime_tree_lvl check result without a check job");

  submit_on_waiters_version :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op == OpSubmit) |->
                   (submit_buf_hit ? (buf_entries[submit_buf].state == BufReady &&
                                      buf_entries[submit_buf].seq == chain_entries[submit_chain].seq)
                                   : submit_cache_hit))
  else $error("ime_tree_lvl job submitted on a version that is not the waiter's");
`endif

endmodule
