// Tree level: node cache, speculative buffer, update merging and node hashing

// Chains enter a chain queue in seq order and leave it in the same order, while fetches and
// hash jobs overlap. One central operation a cycle (buffer pop, check load, job submit,
// flush step or intake) owns the tags, the buffer and the node store, and a second cycle
// finishes it when it needs the store's read data. Every node has at most one hash job in
// ime_aes: updates that arrive meanwhile merge into the newest version, the newest waiting
// chain takes the next job and the older ones end here.
module ime_tree_lvl
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgSmall,
    parameter int unsigned Level = 1,
    parameter type chain_t = chain_msg_t,
    parameter type meta_req_t = ime_pkg::meta_req_t,
    parameter type meta_rsp_t = ime_pkg::meta_rsp_t,
    parameter type hash_req_t = aes_req_t,
    parameter type hash_rsp_t = aes_rsp_t,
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
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned SetWidth = (SetBits > 0) ? SetBits : 1;
  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned WayWidth = (WayBits > 0) ? WayBits : 1;
  localparam int unsigned LineAddrWidth = (Lines > 1) ? $clog2(Lines) : 1;
  localparam int unsigned EntryIdxWidth = $clog2(Entries);
  localparam int unsigned QueueWidth = $clog2(QueueDepth);
  localparam int unsigned NodeSlotWidth = $clog2(NodeSlots);
  localparam int unsigned OffsetWidth = 3;
  localparam int unsigned Lookups = 4;
  localparam logic [LevelWidth-1:0] ThisLevel = LevelWidth'(Level);
  localparam logic [LevelWidth-1:0] ChildLevel = LevelWidth'(Level - 1);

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
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [EntryIdxWidth-1:0] entry_idx_t;
  typedef logic [QueueWidth-1:0] queue_idx_t;
  typedef logic [NodeSlotWidth-1:0] slot_idx_t;
  typedef logic [SeqWidth-1:0] seq_t;

  typedef enum logic [1:0] {
    BufFetch  = 2'd0,
    BufLoaded = 2'd1,
    BufReady  = 2'd2
  } buf_state_e;

  // fetch_* belong to the chain that fetched the node, seq to the newest chain merged in
  typedef struct packed {
    buf_state_e state;
    node_t      node;
    seq_t       seq;
    logic       dirty;
    logic       sealed;
    seq_t       fetch_seq;
    logic       fetch_expect;
    logic       fetch_update;
    offset_t    fetch_offset;
    queue_idx_t fetch_queue;
    slot_idx_t  slot;
    logic       error;
  } buf_entry_t;

  typedef enum logic [2:0] {
    ChainWait    = 3'd0,
    ChainHashing = 3'd1,
    ChainHashed  = 3'd2,
    ChainEnd     = 3'd3,
    ChainForward = 3'd4
  } chain_state_e;

  // entry holds the new child entry until the hash of this chain's version replaces it
  typedef struct packed {
    chain_state_e          state;
    seq_t                  seq;
    logic                  update;
    logic                  child_fetched;
    logic                  fetched;
    logic                  spec;
    logic                  trusted;
    slot_idx_t             slot;
    node_t                 node;
    offset_t               offset;
    logic [EntryWidth-1:0] entry;
    logic [EntryWidth-1:0] expected;
    logic                  expect_ready;
  } chain_entry_t;

  // Hash job state of one node
  typedef struct packed {
    node_t      node;
    logic       job;
    logic       waiting;
    queue_idx_t waiter;
  } node_slot_t;

  typedef struct packed {
    chain_t                   msg;
    logic [PinCountWidth-1:0] pins;
  } intake_t;

  typedef enum logic [2:0] {
    OpNone   = 3'd0,
    OpPop    = 3'd1,
    OpCheck  = 3'd2,
    OpSubmit = 3'd3,
    OpFlush  = 3'd4,
    OpIntake = 3'd5
  } op_e;

  typedef enum logic [2:0] {
    FinNone      = 3'd0,
    FinExpect    = 3'd1,
    FinCopy      = 3'd2,
    FinSubmit    = 3'd3,
    FinWriteBack = 3'd4
  } finish_e;

  // Work left for the cycle after a store read
  typedef struct packed {
    finish_e               kind;
    logic                  capture;
    queue_idx_t            chain;
    entry_idx_t            entry;
    offset_t               offset;
    logic [EntryWidth-1:0] value;
    node_t                 node;
  } finish_t;

  function automatic set_t set_of(node_t node);
    return set_t'(node & node_t'(Sets - 1));
  endfunction

  function automatic line_t line_of(node_t node, way_t way);
    return line_t'(((32'(node) & (Sets - 1)) << WayBits) | (32'(way) & (Ways - 1)));
  endfunction

  function automatic way_t way_after(way_t way, int unsigned step);
    return way_t'((32'(way) + step) & (Ways - 1));
  endfunction

  function automatic hash_req_t node_job(node_t node, tree_node_t data, logic check,
                                         logic [AesTagWidth-2:0] index);
    hash_req_t    req;
    cmac_header_t header;
    header   = '{level: 8'(Level), zero: '0, index: 64'(node)};
    req      = '0;
    req.kind = AesCmac;
    req.key  = KeyTree;
    req.tag  = {check, index};
    req.msg  = {header, data};
    return req;
  endfunction

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------

  logic                           alive_q;

  // Speculative buffer, a ring in allocation order
  logic         [    Entries-1:0] buf_valid_q;
  buf_entry_t                     buf_q          [   Entries];
  tree_node_t                     buf_data_q     [   Entries];
  entry_idx_t                     buf_head_q;
  entry_idx_t                     buf_tail_q;
  logic         [EntryIdxWidth:0] buf_count_q;

  // Chain queue
  logic         [ QueueDepth-1:0] chain_valid_q;
  chain_entry_t                   chain_q        [QueueDepth];
  queue_idx_t                     chain_head_q;
  queue_idx_t                     chain_tail_q;

  node_slot_t                     slot_q         [ NodeSlots];
  way_t                           victim_ptr_q;
  logic                           released_q;
  seq_t                           released_seq_q;
  logic                           hash_pending_q;
  hash_req_t                      hash_q;
  finish_t                        finish_q;
  logic                           flush_active_q;
  logic         [LineAddrWidth:0] flush_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Intake FIFO
  // ---------------------------------------------------------------------------------------

  logic    intake_in_ready;
  logic    intake_valid;
  logic    intake_take;
  intake_t intake;
  logic [1:0] unused_intake_count;

  // No transfer is taken before the first cycle after reset
  assign chain_ready_o = intake_in_ready && alive_q;

  ime_fifo #(
      .T    (intake_t),
      .Depth(2)
  ) u_intake_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (chain_valid_i && alive_q),
      .in_ready_o (intake_in_ready),
      .in_data_i  ('{msg: chain_i, pins: chain_pins_i}),
      .out_valid_o(intake_valid),
      .out_ready_i(intake_take),
      .out_data_o (intake),
      .count_o    (unused_intake_count)
  );

  // ---------------------------------------------------------------------------------------
  // Node table and buffer lookups
  // ---------------------------------------------------------------------------------------

  logic [NodeSlots-1:0] slot_active;

  always_comb begin
    slot_active = '0;
    for (int unsigned q = 0; q < QueueDepth; q++) begin
      if (chain_valid_q[q] && chain_q[q].update) slot_active[chain_q[q].slot] = 1'b1;
    end
    for (int unsigned s = 0; s < NodeSlots; s++) begin
      if (slot_q[s].job || slot_q[s].waiting) slot_active[s] = 1'b1;
    end
  end

  function automatic logic slot_find(node_t node, output slot_idx_t index);
    logic found;
    found = 1'b0;
    index = '0;
    for (int unsigned s = 0; s < NodeSlots; s++) begin
      if (slot_active[s] && slot_q[s].node == node) begin
        found = 1'b1;
        index = slot_idx_t'(s);
      end
    end
    return found;
  endfunction

  // Newest buffer entry of a node, scanning from the head so that the last match wins
  function automatic logic buf_find(node_t node, output entry_idx_t index);
    logic found;
    found = 1'b0;
    index = '0;
    for (int unsigned i = 0; i < Entries; i++) begin
      entry_idx_t position;
      position = buf_head_q + entry_idx_t'(i);
      if (buf_valid_q[position] && buf_q[position].node == node) begin
        found = 1'b1;
        index = position;
      end
    end
    return found;
  endfunction

  // Probe pins on level 1, the probed node itself is pinned in the cycle of the probe
  logic [PinSlots-1:0]                pin_valid;
  logic [PinSlots-1:0][NodeWidth-1:0] pin_node;

  function automatic logic pinned(node_t node);
    logic      is_pinned;
    slot_idx_t unused_slot;
    is_pinned = slot_find(node, unused_slot);
    for (int unsigned p = 0; p < PinSlots; p++) begin
      if (pin_valid[p] && pin_node[p] == node) is_pinned = 1'b1;
    end
    if (Level == 1 && probe_valid_i && alive_q && probe_node_i == node) is_pinned = 1'b1;
    return is_pinned;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Cache tags and node store
  // ---------------------------------------------------------------------------------------

  localparam int unsigned LookIntake = 0;
  localparam int unsigned LookPop = 1;
  localparam int unsigned LookSubmit = 2;
  localparam int unsigned LookProbe = 3;

  logic       [       Lookups-1:0][NodeWidth-1:0] lookup_node;
  logic       [       Lookups-1:0]                lookup_hit;
  logic       [       Lookups-1:0][ WayWidth-1:0] lookup_way;
  set_t                                           view_set;
  logic       [          Ways-1:0]                view_valid;
  logic       [          Ways-1:0]                view_dirty;
  logic       [          Ways-1:0][NodeWidth-1:0] view_node;
  logic                                           line_dirty;
  node_t                                          line_node;
  logic                                           tag_we;
  set_t                                           tag_set;
  way_t                                           tag_way;
  node_t                                          tag_node;
  logic                                           tag_dirty;
  logic                                           store_re;
  line_t                                          store_raddr;
  logic       [EntriesPerNode-1:0]                store_we;
  line_t                                          store_waddr;
  tree_node_t                                     store_wdata;
  tree_node_t                                     store_rdata;

  ime_tree_lvl_tags #(
      .Lines    (Lines),
      .Ways     (Ways),
      .NodeWidth(NodeWidth),
      .Lookups  (Lookups)
  ) u_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lookup_node_i(lookup_node),
      .lookup_hit_o (lookup_hit),
      .lookup_way_o (lookup_way),
      .view_set_i   (view_set),
      .view_valid_o (view_valid),
      .view_dirty_o (view_dirty),
      .view_node_o  (view_node),
      .line_i       (flush_line_q[LineAddrWidth-1:0]),
      .line_dirty_o (line_dirty),
      .line_node_o  (line_node),
      .tag_we_i     (tag_we),
      .tag_set_i    (tag_set),
      .tag_way_i    (tag_way),
      .tag_node_i   (tag_node),
      .tag_dirty_i  (tag_dirty),
      .store_re_i   (store_re),
      .store_raddr_i(store_raddr),
      .store_we_i   (store_we),
      .store_waddr_i(store_waddr),
      .store_wdata_i(store_wdata),
      .store_rdata_o(store_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Intake decision
  // ---------------------------------------------------------------------------------------

  chain_t     in_msg;
  node_t      in_node;
  offset_t    in_offset;
  logic       in_update;
  logic       in_buf_hit;
  entry_idx_t in_buf;
  logic       in_cache_hit;
  way_t       in_way;
  logic       in_miss;
  logic       in_slot_hit;
  slot_idx_t  in_slot_found;
  logic       in_slot_free;
  slot_idx_t  in_slot_new;
  slot_idx_t  in_slot;
  logic       in_need_entry;
  logic       in_need_slot;
  logic       in_pending;
  logic       in_merge;
  logic       in_copy;
  logic       in_trusted_update;
  logic       in_read;
  logic       in_stall;
  logic       buf_full;
  logic       chain_full;

  assign in_msg     = intake.msg;
  assign in_node    = node_t'(in_msg.index >> OffsetWidth);
  assign in_offset  = in_msg.index[OffsetWidth-1:0];
  assign in_update  = (in_msg.op == ChainUpd);
  assign in_way     = lookup_way[LookIntake];
  assign buf_full   = (buf_count_q == (EntryIdxWidth + 1)'(Entries));
  assign chain_full = chain_valid_q[chain_tail_q];

  always_comb begin
    in_buf_hit   = buf_find(in_node, in_buf);
    in_slot_hit  = slot_find(in_node, in_slot_found);
    in_slot_free = 1'b0;
    in_slot_new  = '0;
    for (int s = NodeSlots - 1; s >= 0; s--) begin
      if (!slot_active[s]) begin
        in_slot_free = 1'b1;
        in_slot_new  = slot_idx_t'(s);
      end
    end
    in_slot = in_slot_hit ? in_slot_found : in_slot_new;
    in_cache_hit = !in_buf_hit && lookup_hit[LookIntake];
    in_miss = !in_buf_hit && !lookup_hit[LookIntake];
    // A node whose fetch has not been loaded for its check yet takes no other chain
    in_pending = in_buf_hit && (buf_q[in_buf].state != BufReady);
    in_merge = in_update && in_buf_hit && !buf_q[in_buf].sealed;
    in_copy = in_update && in_cache_hit && in_msg.spec;
    in_trusted_update = in_update && in_cache_hit && !in_msg.spec;
    in_need_entry = in_miss || (in_update && in_buf_hit && buf_q[in_buf].sealed) || in_copy;
    in_need_slot = in_update || in_miss;
    in_read = in_cache_hit && (in_msg.child_fetched || in_copy);
    in_stall          = chain_full || in_pending || (in_need_entry && buf_full) ||
                        (in_need_slot && !in_slot_hit && !in_slot_free);
  end

  // ---------------------------------------------------------------------------------------
  // Pop, check load, submit and flush candidates
  // ---------------------------------------------------------------------------------------

  // Only some fields of the head entry decide a pop
  /* verilator lint_off UNUSEDSIGNAL */
  buf_entry_t            pop_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  pop_ready;
  logic                  pop_hit;
  logic                  pop_has_victim;
  way_t                  pop_victim;
  logic                  pop_victim_dirty;
  logic                  pop_to_memory;
  logic                  pop_needs_write;
  logic       [Ways-1:0] pop_pinned;

  assign pop_entry = buf_q[buf_head_q];
  assign pop_hit   = lookup_hit[LookPop];
  assign view_set  = set_of(pop_entry.node);

  always_comb begin
    pop_ready = buf_valid_q[buf_head_q] && released_q && seq_le(pop_entry.seq, released_seq_q);
    for (int unsigned w = 0; w < Ways; w++) begin
      pop_pinned[w] = view_valid[w] && pinned(view_node[w]);
    end
    // An invalid way first, then the first unpinned way from the rotating pointer
    pop_has_victim = 1'b0;
    pop_victim     = '0;
    for (int unsigned i = 0; i < Ways; i++) begin
      way_t w;
      w = way_after(victim_ptr_q, i);
      if (!pop_has_victim && !pop_pinned[w]) begin
        pop_has_victim = 1'b1;
        pop_victim     = w;
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!view_valid[w]) begin
        pop_has_victim = 1'b1;
        pop_victim     = way_t'(w);
      end
    end
    pop_victim_dirty = view_valid[pop_victim] && view_dirty[pop_victim];
    pop_to_memory    = !pop_hit && !pop_has_victim;
    pop_needs_write  = !pop_hit && (pop_to_memory ? pop_entry.dirty : pop_victim_dirty);
  end

  logic       check_found;
  entry_idx_t check_entry;

  always_comb begin
    check_found = 1'b0;
    check_entry = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      entry_idx_t position;
      position = buf_head_q + entry_idx_t'(i);
      if (buf_valid_q[position] && buf_q[position].state == BufLoaded) begin
        check_found = 1'b1;
        check_entry = position;
      end
    end
  end

  logic       submit_found;
  slot_idx_t  submit_slot;
  node_t      submit_node;
  queue_idx_t submit_chain;
  logic       submit_buf_hit;
  entry_idx_t submit_buf;

  always_comb begin
    submit_found = 1'b0;
    submit_slot  = '0;
    for (int s = NodeSlots - 1; s >= 0; s--) begin
      if (slot_q[s].waiting && !slot_q[s].job) begin
        submit_found = 1'b1;
        submit_slot  = slot_idx_t'(s);
      end
    end
    submit_node    = slot_q[submit_slot].node;
    submit_chain   = slot_q[submit_slot].waiter;
    submit_buf_hit = buf_find(submit_node, submit_buf);
  end

  logic flush_done;
  logic flush_blocked;
  logic write_busy;
  logic mem_busy;

  assign flush_done    = (32'(flush_line_q) >= Lines);
  assign flush_blocked = line_dirty && (write_busy || pinned(line_node));

  assign lookup_node[LookIntake] = in_node;
  assign lookup_node[LookPop]    = pop_entry.node;
  assign lookup_node[LookSubmit] = submit_node;
  assign lookup_node[LookProbe]  = probe_node_i;

  // ---------------------------------------------------------------------------------------
  // Emission from the queue head
  // ---------------------------------------------------------------------------------------

  // Fields for the wait and hash states are not used at emission
  /* verilator lint_off UNUSEDSIGNAL */
  chain_entry_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         head_final;
  logic         head_needs_expect;
  logic         head_sends_chain;
  logic         head_ready;
  logic         emit;

  assign head = chain_q[chain_head_q];
  assign head_final        = (head.state == ChainEnd) || (head.state == ChainForward) ||
                             (head.state == ChainHashed);
  assign head_needs_expect = head.child_fetched && !head.fetched;
  assign head_sends_chain = (head.state == ChainForward) || (head.state == ChainHashed);
  assign head_ready        = chain_valid_q[chain_head_q] && head_final &&
                             (!head_needs_expect || head.expect_ready);
  assign emit = head_ready && (!head_sends_chain || chain_ready_i);

  always_comb begin
    chain_valid_o         = head_ready && head_sends_chain;
    chain_o               = '0;
    chain_o.op            = (head.state == ChainHashed) ? ChainUpd : ChainVeri;
    chain_o.spec          = (head.state == ChainHashed) && head.spec;
    chain_o.child_fetched = head.fetched;
    chain_o.seq           = head.seq;
    chain_o.index         = BlockIdxWidth'(head.node);
    chain_o.entry         = (head.state == ChainHashed) ? head.entry : '0;
  end

  // ---------------------------------------------------------------------------------------
  // Central operation
  // ---------------------------------------------------------------------------------------

  op_e  op;
  logic finish_busy;

  assign finish_busy = (finish_q.kind != FinNone);

  always_comb begin
    op = OpNone;
    if (!finish_busy) begin
      if (pop_ready && !(pop_needs_write && write_busy)) begin
        op = OpPop;
      end else if (check_found && !hash_pending_q) begin
        op = OpCheck;
      end else if (submit_found && !hash_pending_q) begin
        op = OpSubmit;
      end else if (flush_active_q && !flush_done && !flush_blocked) begin
        op = OpFlush;
      end else if (intake_valid && !in_stall) begin
        op = OpIntake;
      end
    end
  end

  assign intake_take = (op == OpIntake);

  // New buffer entry and queue entry of an intake
  entry_idx_t   new_entry_idx;
  chain_entry_t new_chain;
  buf_entry_t   new_entry;
  tree_node_t   new_entry_data;
  logic         merge_previous;
  queue_idx_t   previous_waiter;

  assign new_entry_idx = buf_tail_q;

  always_comb begin
    new_chain               = '0;
    new_chain.seq           = in_msg.seq;
    new_chain.update        = in_update;
    new_chain.child_fetched = in_msg.child_fetched;
    new_chain.fetched       = in_miss;
    new_chain.spec          = !in_cache_hit || in_msg.spec;
    new_chain.trusted       = in_cache_hit && !in_update;
    new_chain.slot          = in_slot;
    new_chain.node          = in_node;
    new_chain.offset        = in_offset;
    new_chain.entry         = in_msg.entry;
    if (in_update) begin
      new_chain.state = ChainWait;
    end else if (in_miss) begin
      new_chain.state = ChainForward;
    end else begin
      new_chain.state = ChainEnd;
    end
    // A buffered node gives its expect at once, a cached one after the store read
    new_chain.expect_ready    = !in_msg.child_fetched || in_buf_hit;
    new_chain.expected        = buf_data_q[in_buf][in_offset];

    new_entry                 = '0;
    new_entry.state           = in_miss ? BufFetch : BufReady;
    new_entry.node            = in_node;
    new_entry.seq             = in_msg.seq;
    new_entry.dirty           = in_update;
    new_entry.fetch_seq       = in_msg.seq;
    new_entry.fetch_expect    = in_msg.child_fetched;
    new_entry.fetch_update    = in_update;
    new_entry.fetch_offset    = in_offset;
    new_entry.fetch_queue     = chain_tail_q;
    new_entry.slot            = in_slot;

    new_entry_data            = buf_data_q[in_buf];
    new_entry_data[in_offset] = in_msg.entry;

    // The older waiter on this node is merged into the new version
    merge_previous            = in_update && in_slot_hit && slot_q[in_slot].waiting;
    previous_waiter           = slot_q[in_slot].waiter;
  end

  // Tag writes and store port use
  always_comb begin
    tag_we      = 1'b0;
    tag_set     = '0;
    tag_way     = '0;
    tag_node    = '0;
    tag_dirty   = 1'b0;
    store_re    = 1'b0;
    store_raddr = '0;
    store_we    = '0;
    store_waddr = '0;
    store_wdata = '0;
    unique case (op)
      OpIntake: begin
        store_raddr = line_of(in_node, in_way);
        store_waddr = line_of(in_node, in_way);
        store_re    = in_read;
        if (in_trusted_update) begin
          store_we[in_offset]    = 1'b1;
          store_wdata[in_offset] = in_msg.entry;
          tag_we                 = 1'b1;
          tag_set                = set_of(in_node);
          tag_way                = in_way;
          tag_node               = in_node;
          tag_dirty              = 1'b1;
        end
      end
      OpPop: begin
        tag_node    = pop_entry.node;
        tag_set     = set_of(pop_entry.node);
        store_wdata = buf_data_q[buf_head_q];
        if (pop_hit) begin
          tag_we      = 1'b1;
          tag_way     = lookup_way[LookPop];
          tag_dirty   = view_dirty[lookup_way[LookPop]] || pop_entry.dirty;
          store_waddr = line_of(pop_entry.node, lookup_way[LookPop]);
          store_we    = '1;
        end else if (!pop_to_memory) begin
          // The victim is read in the cycle it is overwritten, which returns the old line
          tag_we      = 1'b1;
          tag_way     = pop_victim;
          tag_dirty   = pop_entry.dirty;
          store_waddr = line_of(pop_entry.node, pop_victim);
          store_raddr = line_of(pop_entry.node, pop_victim);
          store_we    = '1;
          store_re    = pop_victim_dirty;
        end
      end
      OpSubmit: begin
        store_raddr = line_of(submit_node, lookup_way[LookSubmit]);
        store_re    = !submit_buf_hit;
      end
      OpFlush: begin
        store_raddr = flush_line_q[LineAddrWidth-1:0];
        store_re    = line_dirty;
        tag_we      = line_dirty;
        tag_set     = set_of(line_node);
        tag_way     = way_t'(32'(flush_line_q) & (Ways - 1));
        tag_node    = line_node;
        tag_dirty   = 1'b0;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_ptr_q <= '0;
    end else if (op == OpPop && !pop_hit && !pop_to_memory) begin
      victim_ptr_q <= way_after(victim_ptr_q, 1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Chain queue, node table and buffer
  // ---------------------------------------------------------------------------------------

  localparam int unsigned RspIndexWidth = (QueueWidth > EntryIdxWidth) ? QueueWidth : EntryIdxWidth;

  logic                           hash_rsp_check;
  logic       [RspIndexWidth-1:0] hash_rsp_index;
  logic                           unused_hash_rsp;
  entry_idx_t                     hash_rsp_entry;
  queue_idx_t                     hash_rsp_chain;
  logic       [   EntryWidth-1:0] hash_rsp_value;
  logic                           fetch_rsp;
  entry_idx_t                     fetch_rsp_entry;

  assign hash_rsp_check  = hash_rsp_i.tag[AesTagWidth-1];
  assign hash_rsp_index  = hash_rsp_i.tag[RspIndexWidth-1:0];
  assign unused_hash_rsp = ^{hash_rsp_i.kind, hash_rsp_i.index, hash_rsp_i.tag};
  assign hash_rsp_entry  = entry_idx_t'(hash_rsp_index);
  assign hash_rsp_chain  = queue_idx_t'(hash_rsp_index);
  assign hash_rsp_value  = mac_entry(hash_rsp_i.block);
  assign fetch_rsp       = meta_rsp_valid_i && !meta_rsp_i.write;
  assign fetch_rsp_entry = entry_idx_t'(meta_rsp_i.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_valid_q <= '0;
      chain_head_q  <= '0;
      chain_tail_q  <= '0;
      for (int unsigned q = 0; q < QueueDepth; q++) chain_q[q] <= '0;
    end else begin
      if (emit) begin
        chain_valid_q[chain_head_q] <= 1'b0;
        chain_head_q                <= chain_head_q + 1'b1;
      end

      if (hash_rsp_valid_i && !hash_rsp_check) begin
        chain_q[hash_rsp_chain].entry <= hash_rsp_value;
        chain_q[hash_rsp_chain].state <= ChainHashed;
      end

      if (op == OpIntake) begin
        chain_valid_q[chain_tail_q] <= 1'b1;
        chain_q[chain_tail_q]       <= new_chain;
        chain_tail_q                <= chain_tail_q + 1'b1;
        // A merged waiter that fetched the node here goes on as VERI, so its check is paired
        if (merge_previous) begin
          chain_q[previous_waiter].state <= chain_q[previous_waiter].fetched ? ChainForward :
                                                                              ChainEnd;
        end
      end

      if (op == OpSubmit) chain_q[submit_chain].state <= ChainHashing;

      if (finish_q.kind == FinExpect || (finish_q.kind == FinCopy && finish_q.capture)) begin
        chain_q[finish_q.chain].expected     <= store_rdata[finish_q.offset];
        chain_q[finish_q.chain].expect_ready <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NodeSlots; s++) slot_q[s] <= '0;
    end else begin
      if (hash_rsp_valid_i) begin
        if (hash_rsp_check) begin
          slot_q[buf_q[hash_rsp_entry].slot].job <= 1'b0;
        end else begin
          slot_q[chain_q[hash_rsp_chain].slot].job <= 1'b0;
        end
      end

      // A fetched node holds its slot's job from intake until its check returns
      if (op == OpIntake && in_need_slot) begin
        if (!in_slot_hit) begin
          slot_q[in_slot].node <= in_node;
          slot_q[in_slot].job  <= in_miss;
        end
        if (in_update) begin
          slot_q[in_slot].waiting <= 1'b1;
          slot_q[in_slot].waiter  <= chain_tail_q;
        end
      end

      if (op == OpSubmit) begin
        slot_q[submit_slot].job     <= 1'b1;
        slot_q[submit_slot].waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= '0;
      buf_head_q  <= '0;
      buf_tail_q  <= '0;
      buf_count_q <= '0;
      for (int unsigned i = 0; i < Entries; i++) buf_q[i] <= '0;
    end else begin
      if (fetch_rsp) begin
        buf_q[fetch_rsp_entry].state <= BufLoaded;
        buf_q[fetch_rsp_entry].error <= meta_rsp_i.error;
      end

      unique case (op)
        OpIntake: begin
          if (in_merge) begin
            buf_q[in_buf].seq   <= in_msg.seq;
            buf_q[in_buf].dirty <= 1'b1;
          end else if (in_need_entry) begin
            buf_valid_q[new_entry_idx] <= 1'b1;
            buf_q[new_entry_idx]       <= new_entry;
            buf_tail_q                 <= buf_tail_q + 1'b1;
          end
        end
        OpCheck: begin
          buf_q[check_entry].state <= BufReady;
        end
        OpSubmit: begin
          if (submit_buf_hit) buf_q[submit_buf].sealed <= 1'b1;
        end
        OpPop: begin
          buf_valid_q[buf_head_q] <= 1'b0;
          buf_head_q              <= buf_head_q + 1'b1;
        end
        default: ;
      endcase

      buf_count_q <= buf_count_q +
                     (EntryIdxWidth + 1)'(op == OpIntake && in_need_entry && !in_merge) -
                     (EntryIdxWidth + 1)'(op == OpPop);
    end
  end

  // Buffer data has no reset, every entry is written before it is read
  always_ff @(posedge clk_i) begin
    if (fetch_rsp) buf_data_q[fetch_rsp_entry] <= meta_rsp_i.data;
    if (op == OpIntake && in_merge) begin
      buf_data_q[in_buf][in_offset] <= in_msg.entry;
    end else if (op == OpIntake && in_need_entry && in_buf_hit) begin
      buf_data_q[new_entry_idx] <= new_entry_data;
    end
    // The fetching chain's own update goes in once the raw node is on its way to the check
    if (op == OpCheck && buf_q[check_entry].fetch_update) begin
      buf_data_q[check_entry][buf_q[check_entry].fetch_offset] <=
          chain_q[buf_q[check_entry].fetch_queue].entry;
    end
    if (finish_q.kind == FinCopy) begin
      buf_data_q[finish_q.entry]                  <= store_rdata;
      buf_data_q[finish_q.entry][finish_q.offset] <= finish_q.value;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q <= '0;
    end else begin
      finish_q <= '0;
      unique case (op)
        OpIntake: begin
          if (in_read) begin
            finish_q.kind    <= in_copy ? FinCopy : FinExpect;
            finish_q.capture <= in_msg.child_fetched;
            finish_q.chain   <= chain_tail_q;
            finish_q.entry   <= new_entry_idx;
            finish_q.offset  <= in_offset;
            finish_q.value   <= in_msg.entry;
          end
        end
        OpPop: begin
          if (!pop_hit && !pop_to_memory && pop_victim_dirty) begin
            finish_q.kind <= FinWriteBack;
            finish_q.node <= view_node[pop_victim];
          end
        end
        OpSubmit: begin
          if (!submit_buf_hit) begin
            finish_q.kind  <= FinSubmit;
            finish_q.chain <= submit_chain;
            finish_q.node  <= submit_node;
          end
        end
        OpFlush: begin
          if (line_dirty) begin
            finish_q.kind <= FinWriteBack;
            finish_q.node <= line_node;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q     <= 1'b0;
      released_seq_q <= '0;
    end else if (release_valid_i && !release_i.early) begin
      released_q     <= 1'b1;
      released_seq_q <= release_i.seq;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Hash requests
  // ---------------------------------------------------------------------------------------

  assign hash_valid_o = hash_pending_q;
  assign hash_req_o   = hash_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hash_pending_q <= 1'b0;
      hash_q         <= '0;
    end else begin
      if (hash_pending_q && hash_ready_i) hash_pending_q <= 1'b0;
      if (op == OpCheck) begin
        hash_pending_q <= 1'b1;
        hash_q <= node_job(
            buf_q[check_entry].node, buf_data_q[check_entry], 1'b1, (AesTagWidth - 1)'(check_entry)
        );
      end else if (op == OpSubmit && submit_buf_hit) begin
        hash_pending_q <= 1'b1;
        hash_q <= node_job(
            submit_node, buf_data_q[submit_buf], 1'b0, (AesTagWidth - 1)'(submit_chain)
        );
      end else if (finish_q.kind == FinSubmit) begin
        hash_pending_q <= 1'b1;
        hash_q <= node_job(finish_q.node, store_rdata, 1'b0, (AesTagWidth - 1)'(finish_q.chain));
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Memory and flush
  // ---------------------------------------------------------------------------------------

  logic       write_valid;
  node_t      write_node;
  tree_node_t write_data;

  always_comb begin
    write_valid = 1'b0;
    write_node  = finish_q.node;
    write_data  = store_rdata;
    if (op == OpPop && pop_to_memory && pop_entry.dirty) begin
      write_valid = 1'b1;
      write_node  = pop_entry.node;
      write_data  = buf_data_q[buf_head_q];
    end else if (finish_q.kind == FinWriteBack) begin
      write_valid = 1'b1;
    end
  end

  ime_tree_lvl_mem #(
      .Level     (Level),
      .Entries   (Entries),
      .NodeWidth (NodeWidth),
      .meta_req_t(meta_req_t),
      .meta_rsp_t(meta_rsp_t)
  ) u_mem (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .read_valid_i    (op == OpIntake && in_miss),
      .read_entry_i    (new_entry_idx),
      .read_node_i     (in_node),
      .write_valid_i   (write_valid),
      .write_node_i    (write_node),
      .write_data_i    (write_data),
      .write_busy_o    (write_busy),
      .meta_valid_o    (meta_valid_o),
      .meta_req_o      (meta_req_o),
      .meta_ready_i    (meta_ready_i),
      .meta_rsp_valid_i(meta_rsp_valid_i),
      .meta_rsp_i      (meta_rsp_i),
      .busy_o          (mem_busy),
      .fault_valid_o   (fault_valid_o),
      .fault_o         (fault_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_active_q <= 1'b0;
      flush_line_q   <= '0;
    end else begin
      if (flush_i && !flush_active_q) begin
        flush_active_q <= 1'b1;
        flush_line_q   <= '0;
      end else if (op == OpFlush) begin
        flush_line_q <= flush_line_q + 1'b1;
      end else if (flush_active_q && flush_done && !finish_busy && !mem_busy) begin
        flush_active_q <= 1'b0;
      end
    end
  end

  assign flush_busy_o = flush_active_q;

  // ---------------------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------------------

  assign due_valid_o = (op == OpIntake) && in_msg.child_fetched;
  assign due_seq_o = in_msg.seq;

  // Expects of fetching chains wait in a queue, so that the head's own expect never holds
  // them up. At most one a buffer entry is queued.
  logic                                check_expect_push;
  expect_rec_t                         check_expect;
  logic                                expect_room;
  logic                                queued_expect_valid;
  expect_rec_t                         queued_expect;
  logic                                head_expect;
  logic        [$clog2(Entries+1)-1:0] unused_expect_count;

  assign check_expect_push = (op == OpCheck) && buf_q[check_entry].fetch_expect;
  assign check_expect = '{
          seq: buf_q[check_entry].fetch_seq,
          level: ChildLevel,
          entry: buf_data_q[check_entry][buf_q[check_entry].fetch_offset]
      };
  assign head_expect = emit && head_needs_expect;

  ime_fifo #(
      .T    (expect_rec_t),
      .Depth(Entries)
  ) u_expect_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (check_expect_push),
      .in_ready_o (expect_room),
      .in_data_i  (check_expect),
      .out_valid_o(queued_expect_valid),
      .out_ready_i(!head_expect),
      .out_data_o (queued_expect),
      .count_o    (unused_expect_count)
  );

  assign expect_valid_o = head_expect || queued_expect_valid;
  assign expect_o = head_expect ?
      '{seq: head.seq, level: ChildLevel, entry: head.expected}
      : queued_expect;

  assign end_valid_o = emit && (head.state == ChainEnd);
  assign end_o = '{seq: head.seq, level: ThisLevel, trusted: head.trusted};

  assign check_valid_o = hash_rsp_valid_i && hash_rsp_check;
  assign check_bad_o = buf_q[hash_rsp_entry].error;
  assign check_o = '{
          seq: buf_q[hash_rsp_entry].fetch_seq,
          level: ThisLevel,
          index: BlockIdxWidth'(buf_q[hash_rsp_entry].node),
          hash: hash_rsp_value
      };

  assign idle_o = !intake_valid && (chain_valid_q == '0) && (slot_active == '0) &&
                  !hash_pending_q && !finish_busy && !mem_busy && !check_found &&
                  !queued_expect_valid;

  // ---------------------------------------------------------------------------------------
  // Probe pins
  // ---------------------------------------------------------------------------------------

  if (Level == 1) begin : g_probe
    entry_idx_t unused_probe_entry;
    logic       probe_on_chip;

    always_comb probe_on_chip = buf_find(probe_node_i, unused_probe_entry) || lookup_hit[LookProbe];

    ime_tree_lvl_pin #(
        .Slots     (PinSlots),
        .NodeWidth (NodeWidth),
        .CountWidth(PinCountWidth)
    ) u_pin (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .probe_valid_i  (probe_valid_i && alive_q),
        .probe_node_i   (probe_node_i),
        .probe_on_chip_i(probe_on_chip),
        .probe_valid_o  (probe_valid_o),
        .probe_on_chip_o(probe_on_chip_o),
        .unpin_valid_i  (op == OpIntake && intake.pins != '0),
        .unpin_node_i   (in_node),
        .unpin_count_i  (intake.pins),
        .pin_valid_o    (pin_valid),
        .pin_node_o     (pin_node)
    );

    assign probe_ready_o = alive_q;
  end else begin : g_no_probe
    logic unused_probe;
    assign unused_probe    = probe_valid_i ^ (^probe_node_i) ^ (^intake.pins);
    assign probe_ready_o   = 1'b0;
    assign probe_valid_o   = 1'b0;
    assign probe_on_chip_o = 1'b0;
    assign pin_valid       = '0;
    assign pin_node        = '0;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  chain_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chain_valid_o && !chain_ready_i |=> chain_valid_o && $stable(
      chain_o
  ))
  else $error("ime_tree_lvl chain output changed while stalled");

  hash_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hash_valid_o && !hash_ready_i |=> hash_valid_o && $stable(
      hash_req_o
  ))
  else $error("ime_tree_lvl hash request changed while stalled");

  pop_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op == OpPop) |-> pop_ready && (pop_entry.state == BufReady))
  else $error("ime_tree_lvl buffer popped out of order or before its check");

  buffer_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op == OpIntake && in_need_entry && !in_merge) |-> !buf_full)
  else $error("ime_tree_lvl buffer overflow");

  chain_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (op == OpIntake) |-> !chain_full)
  else $error("ime_tree_lvl chain queue overflow");

  expect_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_expect_push |-> expect_room)
  else $error("ime_tree_lvl expect queue overflow");

  fetch_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_rsp |-> buf_valid_q[fetch_rsp_entry] &&
                                 buf_q[fetch_rsp_entry].state == BufFetch)
  else $error("ime_tree_lvl node data for an entry that is not fetching");

  hash_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hash_rsp_valid_i && !hash_rsp_check |->
                   chain_valid_q[hash_rsp_chain] && chain_q[hash_rsp_chain].state == ChainHashing)
  else $error("ime_tree_lvl hash result for a chain that is not hashing");

  check_result_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hash_rsp_valid_i && hash_rsp_check |->
                   buf_valid_q[hash_rsp_entry] && slot_q[buf_q[hash_rsp_entry].slot].job)
  else $error("ime_tree_lvl check result without a check job");

  submit_on_waiters_version :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op == OpSubmit) |->
                   (submit_buf_hit ? (buf_q[submit_buf].state == BufReady &&
                                      buf_q[submit_buf].seq == chain_q[submit_chain].seq)
                                   : lookup_hit[LookSubmit]))
  else $error("ime_tree_lvl job submitted on a version that is not the waiter's");

  merged_waiter_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op == OpIntake) && merge_previous |->
                   chain_q[previous_waiter].state == ChainWait)
  else $error("ime_tree_lvl merged a chain that was not waiting");

  release_moves_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_valid_i && !release_i.early && released_q |->
                   seq_le(
      released_seq_q, release_i.seq
  ) && release_i.seq != released_seq_q)
  else $error("ime_tree_lvl release out of order");

  one_slot_per_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nodes_unique())
  else $error("ime_tree_lvl two node table slots for one node");

  function automatic logic nodes_unique();
    logic unique_nodes;
    unique_nodes = 1'b1;
    for (int unsigned a = 0; a < NodeSlots; a++) begin
      for (int unsigned b = a + 1; b < NodeSlots; b++) begin
        if (slot_active[a] && slot_active[b] && slot_q[a].node == slot_q[b].node) begin
          unique_nodes = 1'b0;
        end
      end
    end
    return unique_nodes;
  endfunction

  no_ready_in_reset :
  assert property (@(posedge clk_i) !alive_q |-> !chain_ready_o)
  else $error("ime_tree_lvl ready before the first cycle after reset");
`endif

endmodule
