// Cache tags, node store and write-backs of one tree level

// The level's central operation drives the tags and the one-read one-write node store,
// whose rows hold the cache lines and, past them, one row a speculative buffer entry. Every
// store port is decided a cycle ahead into a port register, one set per entry RAM, so the
// macros see flops only and an operation's read data comes two cycles after its decision,
// when the finish register holds its work. A pop reads its buffer row and chooses its way,
// and writes the tags and the cache line when its read data is there. A fetched node is
// written into its row as it arrives unless the write port is taken, and then waits one
// cycle in the fill register. Updates may land in a row whose node is still being fetched.
// Its mask marks their entries, and the fill puts the arriving entries that they cover into
// the entry's shadow row, from which the check reads them. Dirty victims and flushed lines
// go to memory through ime_tree_lvl_mem, which also issues the node fetches.
module ime_tree_lvl_store
  import ime_pkg::*;
  import ime_tree_lvl_pkg::*;
#(
    parameter int unsigned Level = 1,
    parameter int unsigned Lines = 8,
    parameter int unsigned Ways = 2,
    parameter int unsigned Entries = 4,
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned NodeWidth = 8,
    parameter int unsigned TagRamMinBits = 256,
    parameter int unsigned PinWidth = 1,
    parameter type finish_t = logic,
    parameter type meta_req_t = ime_pkg::meta_req_t,
    parameter type meta_rsp_t = ime_pkg::meta_rsp_t,
    localparam int unsigned WayBits = $clog2(Ways),
    localparam int unsigned WayWidth = (WayBits > 0) ? WayBits : 1,
    localparam int unsigned EntryIdxWidth = $clog2(Entries),
    localparam int unsigned QueueWidth = $clog2(QueueDepth),
    localparam int unsigned OffsetWidth = 3
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Central operation other than an intake, and the intake, which is never chosen with one
    input  op_e                                           op_i,
    input  logic                                          intake_i,
    // Intake
    input  logic       [    NodeWidth-1:0]                in_node_i,
    input  logic       [    NodeWidth-1:0]                in_node_next_i,
    input  logic       [  OffsetWidth-1:0]                in_offset_i,
    input  logic       [   EntryWidth-1:0]                in_entry_i,
    input  logic                                          in_child_fetched_i,
    input  logic       [     SeqWidth-1:0]                in_seq_i,
    input  logic                                          in_read_i,
    input  logic                                          in_copy_i,
    input  logic                                          in_update_i,
    input  logic                                          in_trusted_update_i,
    input  logic                                          in_miss_i,
    input  logic                                          in_merge_i,
    input  logic                                          in_source_hit_i,
    input  logic       [EntryIdxWidth-1:0]                in_source_i,
    input  logic       [   QueueWidth-1:0]                in_chain_i,
    input  logic       [EntryIdxWidth-1:0]                in_buf_i,
    output logic                                          in_hit_o,
    // Buffer head
    input  logic       [    NodeWidth-1:0]                pop_node_i,
    input  logic       [    NodeWidth-1:0]                pop_node_next_i,
    input  logic       [EntryIdxWidth-1:0]                pop_buf_i,
    input  logic                                          pop_dirty_i,
    output logic       [         Ways-1:0][NodeWidth-1:0] view_node_o,
    input  logic       [         Ways-1:0]                view_pinned_i,
    output logic                                          evict_valid_o,
    output logic       [    NodeWidth-1:0]                evict_node_o,
    // Check job on the oldest loaded entry, with the fetching chain's own update
    input  logic       [EntryIdxWidth-1:0]                check_buf_i,
    input  logic       [    NodeWidth-1:0]                check_node_i,
    input  logic                                          check_expect_i,
    input  logic       [     SeqWidth-1:0]                check_seq_i,
    input  logic       [  OffsetWidth-1:0]                check_offset_i,
    // Job submission on a buffered or cached node
    input  logic       [    NodeWidth-1:0]                submit_node_i,
    input  logic       [    NodeWidth-1:0]                submit_node_next_i,
    input  logic                                          submit_buf_hit_i,
    input  logic       [EntryIdxWidth-1:0]                submit_buf_i,
    input  logic       [   QueueWidth-1:0]                submit_chain_i,
    output logic                                          submit_hit_o,
    // Counter-cache probe
    input  logic       [    NodeWidth-1:0]                probe_node_i,
    input  logic       [    NodeWidth-1:0]                probe_node_next_i,
    output logic                                          probe_hit_o,
    // Level-1 pin counts beside the tags: a probe's pin on its cached line, pins a chain gives
    // back from its cached node, and pins of a released node moved onto its line
    input  logic                                          pin_line_i,
    output logic                                          pin_full_o,
    input  logic       [     PinWidth-1:0]                unpin_line_i,
    output logic                                          pop_cached_o,
    input  logic       [     PinWidth-1:0]                move_count_i,
    // Write-back of every dirty line
    input  logic                                          flush_i,
    input  logic                                          flush_stop_i,
    output logic       [    NodeWidth-1:0]                flush_node_o,
    input  logic                                          flush_pinned_i,
    input  logic                                          flush_probe_i,
    output logic                                          flush_ready_o,
    output logic                                          flush_busy_o,
    // Work of an operation once its store read data is there, and the cycle before that
    output finish_t                                       finish_o,
    output logic                                          finish_wait_o,
    output tree_node_t                                    store_rdata_o,
    output logic                                          write_busy_o,
    output logic                                          busy_o,
    // Fetched node into its buffer row
    output logic                                          fill_held_o,
    output logic                                          fill_valid_o,
    output logic       [EntryIdxWidth-1:0]                fill_buf_o,
    output logic                                          fill_error_o,
    // Node reads and write-backs
    output logic                                          meta_valid_o,
    output meta_req_t                                     meta_req_o,
    input  logic                                          meta_ready_i,
    input  logic                                          meta_rsp_valid_i,
    input  meta_rsp_t                                     meta_rsp_i,
    output logic                                          fault_valid_o,
    output fault_t                                        fault_o
);

  localparam int unsigned Sets = Lines / Ways;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned SetWidth = (SetBits > 0) ? SetBits : 1;
  localparam int unsigned LineAddrWidth = (Lines > 1) ? $clog2(Lines) : 1;
  localparam int unsigned StoreRows = Lines + 2 * Entries;
  localparam int unsigned RowAddrWidth = $clog2(StoreRows);
  localparam int unsigned Lookups = 4;
  localparam int unsigned LookIntake = 0;
  localparam int unsigned LookPop = 1;
  localparam int unsigned LookSubmit = 2;
  localparam int unsigned LookProbe = 3;

  typedef logic [NodeWidth-1:0] node_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [RowAddrWidth-1:0] row_t;
  typedef logic [EntryIdxWidth-1:0] entry_idx_t;

  function automatic set_t set_of(node_t node);
    return set_t'(node & node_t'(Sets - 1));
  endfunction

  function automatic row_t line_of(node_t node, way_t way);
    return row_t'(((32'(node) & (Sets - 1)) << WayBits) | (32'(way) & (Ways - 1)));
  endfunction

  function automatic row_t buf_row(entry_idx_t entry);
    return row_t'(Lines + 32'(entry));
  endfunction

  function automatic row_t shadow_row(entry_idx_t entry);
    return row_t'(Lines + Entries + 32'(entry));
  endfunction

  // Row of each entry RAM for a buffer entry, its masked entries in the shadow row
  typedef row_t [EntriesPerNode-1:0] rows_t;

  function automatic rows_t split_rows(entry_idx_t entry, logic [EntriesPerNode-1:0] mask);
    rows_t rows;
    for (int unsigned e = 0; e < EntriesPerNode; e++) begin
      rows[e] = mask[e] ? shadow_row(entry) : buf_row(entry);
    end
    return rows;
  endfunction

  logic    [Entries-1:0][EntriesPerNode-1:0] mask_q;
  finish_t                                   finish_next;
  finish_t                                   finish_wait_q;
  finish_t                                   finish_q;
  line_t                                     flush_line;
  line_t                                     flush_line_next;

  assign finish_o      = finish_q;
  assign finish_wait_o = (finish_wait_q.kind != FinNone);

  // ---------------------------------------------------------------------------------------
  // Tags and store
  // ---------------------------------------------------------------------------------------

  logic       [       Lookups-1:0][NodeWidth-1:0] lookup_node;
  logic       [       Lookups-1:0][NodeWidth-1:0] lookup_next;
  logic       [       Lookups-1:0]                lookup_hit;
  logic       [       Lookups-1:0][ WayWidth-1:0] lookup_way;
  set_t                                           view_set;
  logic       [          Ways-1:0]                view_valid;
  logic       [          Ways-1:0]                view_dirty;
  logic       [          Ways-1:0][NodeWidth-1:0] view_node;
  logic                                           line_dirty;
  node_t                                          line_node;
  logic                                           tag_we;
  logic                                           tag_new;
  set_t                                           tag_set;
  way_t                                           tag_way;
  node_t                                          tag_node;
  logic                                           tag_dirty;
  way_t                                           new_way;
  logic                                           store_re;
  rows_t                                          store_raddr;
  logic       [EntriesPerNode-1:0]                store_we;
  rows_t                                          store_waddr;
  tree_node_t                                     store_wdata;
  tree_node_t                                     store_rdata;
  logic       [          Ways-1:0]                view_counted;
  logic                                           line_counted;

  assign lookup_node[LookIntake] = in_node_i;
  assign lookup_node[LookPop]    = pop_node_i;
  assign lookup_node[LookSubmit] = submit_node_i;
  assign lookup_node[LookProbe]  = probe_node_i;
  assign lookup_next[LookIntake] = in_node_next_i;
  assign lookup_next[LookPop]    = pop_node_next_i;
  assign lookup_next[LookSubmit] = submit_node_next_i;
  assign lookup_next[LookProbe]  = probe_node_next_i;
  assign in_hit_o                = lookup_hit[LookIntake];
  assign submit_hit_o            = lookup_hit[LookSubmit];
  assign probe_hit_o             = lookup_hit[LookProbe];
  assign view_node_o             = view_node;
  assign flush_node_o            = line_node;
  assign store_rdata_o           = store_rdata;

  ime_tree_lvl_tags #(
      .Lines      (Lines),
      .Ways       (Ways),
      .NodeWidth  (NodeWidth),
      .Lookups    (Lookups),
      .ViewLookup (LookPop),
      .LookupsUsed((Level == 1) ? {Lookups{1'b1}} : ~(Lookups'(1) << LookProbe)),
      .RamMinBits (TagRamMinBits),
      .Pins       (Level == 1),
      .PinWidth   (PinWidth),
      .PinLookup  (LookProbe),
      .UnpinLookup(LookIntake)
  ) u_tags (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lookup_node_i(lookup_node),
      .lookup_next_i(lookup_next),
      .lookup_hit_o (lookup_hit),
      .lookup_way_o (lookup_way),
      .view_set_i   (view_set),
      .view_valid_o (view_valid),
      .view_dirty_o (view_dirty),
      .view_node_o  (view_node),
      .line_i       (flush_line),
      .line_next_i  (flush_line_next),
      .line_dirty_o (line_dirty),
      .line_node_o  (line_node),
      .tag_we_i     (tag_we),
      .tag_new_i    (tag_new),
      .tag_set_i    (tag_set),
      .tag_way_i    (tag_way),
      .tag_node_i   (tag_node),
      .tag_dirty_i  (tag_dirty),
      .new_set_i    (set_of(pop_node_i)),
      .new_way_i    (new_way),
      .new_node_i   (pop_node_i),
      .pin_i        (pin_line_i),
      .pin_full_o   (pin_full_o),
      .unpin_i      (intake_i && unpin_line_i != '0),
      .unpin_count_i(unpin_line_i),
      .move_i       (pop_cached_o),
      .move_count_i (move_count_i),
      .view_pinned_o(view_counted),
      .line_pinned_o(line_counted)
  );

  // ---------------------------------------------------------------------------------------
  // Victim of a pop
  // ---------------------------------------------------------------------------------------

  // Way chosen when the pop is decided. Nothing else runs before it commits two cycles
  // later, so the tags and pins it saw still hold then. A probe that arrives in between is
  // answered in the commit cycle from the tags before the write, so the level answers it off
  // chip if it names the victim.
  typedef struct packed {
    logic  hit;
    logic  to_memory;
    way_t  way;
    logic  victim_valid;
    logic  victim_dirty;
    node_t victim_node;
    logic  dirty;
  } pop_plan_t;

  logic      pop_hit;
  logic      pop_commit;
  pop_plan_t pop_plan_q;

  assign new_way       = pop_plan_q.way;

  assign pop_hit       = lookup_hit[LookPop];
  assign view_set      = set_of(pop_node_i);
  assign pop_commit    = (finish_q.kind == FinPop);
  assign evict_valid_o = pop_commit && pop_plan_q.victim_valid;
  assign evict_node_o  = pop_plan_q.victim_node;
  assign pop_cached_o  = pop_commit && !pop_plan_q.to_memory;

  ime_tree_lvl_victim #(
      .Ways     (Ways),
      .NodeWidth(NodeWidth),
      .plan_t   (pop_plan_t)
  ) u_victim (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .decide_i     (op_i == OpPop),
      .commit_i     (pop_commit),
      .hit_i        (pop_hit),
      .hit_way_i    (lookup_way[LookPop]),
      .dirty_i      (pop_dirty_i),
      .view_valid_i (view_valid),
      .view_dirty_i (view_dirty),
      .view_node_i  (view_node),
      .view_pinned_i(view_pinned_i | view_counted),
      .plan_o       (pop_plan_q)
  );

  // ---------------------------------------------------------------------------------------
  // Store reads and tag writes
  // ---------------------------------------------------------------------------------------

  // The intake's read address is driven whenever no other operation reads the store, and
  // only its write enables follow the intake decision, which settles last. Its read is
  // harmless when the intake is not taken, because the read data is only used through the
  // finish register. A buffered node is read and written in the row of its newest entry.
  row_t in_row;

  assign in_row = in_source_hit_i ? buf_row(
      in_source_i
  ) : line_of(
      in_node_i, lookup_way[LookIntake]
  );

  always_comb begin
    tag_we      = 1'b0;
    tag_new     = 1'b0;
    tag_set     = set_of(in_node_i);
    tag_way     = lookup_way[LookIntake];
    tag_node    = in_node_i;
    tag_dirty   = 1'b1;
    store_re    = in_read_i;
    store_raddr = {EntriesPerNode{in_row}};
    unique case (op_i)
      OpPop: begin
        store_raddr = {EntriesPerNode{buf_row(pop_buf_i)}};
        store_re    = 1'b1;
      end
      OpCheck: begin
        // The fetched node as it arrived, for its check hash and its child's expected entry
        store_raddr = split_rows(check_buf_i, mask_q[check_buf_i]);
        store_re    = 1'b1;
      end
      OpSubmit: begin
        store_raddr = {EntriesPerNode{submit_buf_hit_i ? buf_row(submit_buf_i) :
                                      line_of(submit_node_i, lookup_way[LookSubmit])}};
        store_re = 1'b1;
      end
      OpFlush: begin
        store_raddr = {EntriesPerNode{row_t'(flush_line)}};
        store_re    = line_dirty;
        tag_we      = line_dirty;
        tag_set     = set_of(line_node);
        tag_way     = way_t'(32'(flush_line) & (Ways - 1));
        tag_node    = line_node;
        tag_dirty   = 1'b0;
      end
      default: ;
    endcase

    if (intake_i && in_trusted_update_i) tag_we = 1'b1;

    if (pop_commit && !pop_plan_q.to_memory) begin
      tag_we      = 1'b1;
      tag_new     = !pop_plan_q.hit;
      tag_set     = set_of(pop_node_i);
      tag_way     = pop_plan_q.way;
      tag_node    = pop_node_i;
      tag_dirty   = pop_plan_q.dirty;
      // The victim is read in the cycle it is overwritten, which returns the old line
      store_raddr = {EntriesPerNode{line_of(pop_node_i, pop_plan_q.way)}};
      store_re    = pop_plan_q.victim_dirty;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Store writes
  // ---------------------------------------------------------------------------------------

  // An intake writes in its own cycle and a finish two cycles after its decision. The two
  // never meet, because no operation starts while a finish is pending. An update that
  // fetches its node writes its entry into the new row at once, under the row's mask.
  logic                            op_write;
  logic       [EntriesPerNode-1:0] op_we;
  row_t                            op_waddr;
  tree_node_t                      op_wdata;
  logic                            in_fetch_update;

  assign in_fetch_update = in_miss_i && in_update_i;

  always_comb begin
    op_we                 = '0;
    op_waddr              = in_fetch_update ? buf_row(in_buf_i) : in_row;
    op_wdata              = '0;
    op_wdata[in_offset_i] = in_entry_i;
    if (intake_i && (in_trusted_update_i || in_merge_i || in_fetch_update)) begin
      op_we[in_offset_i] = 1'b1;
    end

    // A copy writes the new entry's row from the source row, with one entry replaced
    unique case (finish_q.kind)
      FinCopy: begin
        op_we                     = '1;
        op_waddr                  = buf_row(finish_q.entry);
        op_wdata                  = store_rdata;
        op_wdata[finish_q.offset] = finish_q.value;
      end
      default: ;
    endcase

    if (pop_commit && !pop_plan_q.to_memory) begin
      op_we    = '1;
      op_waddr = line_of(pop_node_i, pop_plan_q.way);
      op_wdata = store_rdata;
    end
    op_write = (op_we != '0);
  end

  // A fetched node goes straight to the store port unless an operation writes in its cycle.
  // Then it waits in the fill register, and while that is full the level starts no operation
  // that writes the store, so a held node always goes out in the next cycle.
  logic       fill_arrive;
  logic       fill_direct;
  logic       fill_hold;
  logic       fill_held_q;
  entry_idx_t fill_buf_q;
  logic       fill_error_q;
  tree_node_t fill_data_q;

  assign fill_arrive  = meta_rsp_valid_i && !meta_rsp_i.write;
  assign fill_direct  = fill_arrive && !fill_held_q && !op_write;
  assign fill_hold    = fill_arrive && (fill_held_q || op_write);
  assign fill_held_o  = fill_held_q;
  assign fill_valid_o = fill_held_q || fill_direct;
  assign fill_buf_o   = fill_held_q ? fill_buf_q : entry_idx_t'(meta_rsp_i.tag);
  assign fill_error_o = fill_held_q ? fill_error_q : meta_rsp_i.error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_held_q  <= 1'b0;
      fill_buf_q   <= '0;
      fill_error_q <= 1'b0;
    end else begin
      fill_held_q <= fill_hold;
      if (fill_hold) begin
        fill_buf_q   <= entry_idx_t'(meta_rsp_i.tag);
        fill_error_q <= meta_rsp_i.error;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_hold) fill_data_q <= meta_rsp_i.data;
  end

  always_comb begin
    store_we    = op_we;
    store_waddr = {EntriesPerNode{op_waddr}};
    store_wdata = op_wdata;
    if (fill_held_q) begin
      store_we    = '1;
      store_waddr = split_rows(fill_buf_q, mask_q[fill_buf_q]);
      store_wdata = fill_data_q;
    end else if (fill_direct) begin
      store_we    = '1;
      store_waddr = split_rows(fill_buf_o, mask_q[fill_buf_o]);
      store_wdata = meta_rsp_i.data;
    end
  end

  // Entry masks of the buffer rows. A row allocated by an update that fetches its node
  // starts with that update's entry, and every merge adds its entry. The mask only matters
  // until the fill has landed, because later updates wait for the check read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (intake_i) begin
      if (in_merge_i) begin
        mask_q[in_source_i][in_offset_i] <= 1'b1;
      end else if (in_miss_i || in_copy_i) begin
        mask_q[in_buf_i]              <= '0;
        mask_q[in_buf_i][in_offset_i] <= in_fetch_update;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Node store
  // ---------------------------------------------------------------------------------------

  // Every macro pin is driven from a port register. Each entry RAM has its own address
  // registers, so one register drives the macros of one RAM only.
  logic       [EntriesPerNode-1:0] port_re_q;
  logic       [EntriesPerNode-1:0] port_we_q;
  (* keep *)row_t       [EntriesPerNode-1:0] port_raddr_q;
  (* keep *)row_t       [EntriesPerNode-1:0] port_waddr_q;
  tree_node_t                      port_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_re_q <= '0;
      port_we_q <= '0;
    end else begin
      port_re_q <= {EntriesPerNode{store_re}};
      port_we_q <= store_we;
    end
  end

  always_ff @(posedge clk_i) begin
    port_wdata_q <= store_wdata;
    for (int unsigned e = 0; e < EntriesPerNode; e++) begin
      port_raddr_q[e] <= store_raddr[e];
      port_waddr_q[e] <= store_waddr[e];
    end
  end

  for (genvar e = 0; e < EntriesPerNode; e++) begin : g_store
    ime_ram_1r1w #(
        .Depth(StoreRows),
        .Width(EntryWidth)
    ) u_store (
        .clk_i  (clk_i),
        .we_i   (port_we_q[e]),
        .waddr_i(port_waddr_q[e]),
        .wdata_i(port_wdata_q[e]),
        .re_i   (port_re_q[e]),
        .raddr_i(port_raddr_q[e]),
        .rdata_o(store_rdata[e])
    );
  end

  // ---------------------------------------------------------------------------------------
  // Finish pipeline
  // ---------------------------------------------------------------------------------------

  always_comb begin
    finish_next = '0;
    unique case (op_i)
      OpPop: begin
        finish_next.kind = FinPop;
      end
      OpCheck: begin
        finish_next.kind    = FinCheck;
        finish_next.capture = check_expect_i;
        finish_next.seq     = check_seq_i;
        finish_next.entry   = check_buf_i;
        finish_next.offset  = check_offset_i;
        finish_next.node    = check_node_i;
      end
      OpSubmit: begin
        finish_next.kind  = FinSubmit;
        finish_next.chain = submit_chain_i;
        finish_next.node  = submit_node_i;
      end
      OpFlush: begin
        if (line_dirty) begin
          finish_next.kind = FinWriteBack;
          finish_next.node = line_node;
        end
      end
      default: ;
    endcase
    if (intake_i && in_read_i) begin
      finish_next.kind    = in_copy_i ? FinCopy : FinExpect;
      finish_next.capture = in_child_fetched_i;
      finish_next.seq     = in_seq_i;
      finish_next.chain   = in_chain_i;
      finish_next.entry   = in_buf_i;
      finish_next.offset  = in_offset_i;
      finish_next.value   = in_entry_i;
    end
    if (pop_commit && pop_plan_q.victim_dirty) begin
      finish_next.kind = FinWriteBack;
      finish_next.node = pop_plan_q.victim_node;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_wait_q <= '0;
      finish_q      <= '0;
    end else begin
      finish_wait_q <= finish_next;
      finish_q      <= finish_wait_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Memory and flush
  // ---------------------------------------------------------------------------------------

  logic       write_valid;
  node_t      write_node;
  tree_node_t write_data;
  logic       write_busy;
  logic       mem_busy;

  assign write_busy_o = write_busy;
  assign busy_o       = mem_busy || fill_held_q || (port_we_q != '0);

  always_comb begin
    write_valid = 1'b0;
    write_node  = finish_q.node;
    write_data  = store_rdata;
    if (pop_commit && pop_plan_q.to_memory && pop_plan_q.dirty) begin
      write_valid = 1'b1;
      write_node  = pop_node_i;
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
      .read_valid_i    (intake_i && in_miss_i),
      .read_entry_i    (in_buf_i),
      .read_node_i     (in_node_i),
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

  ime_tree_lvl_flush #(
      .Lines(Lines)
  ) u_flush (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .stop_i      (flush_stop_i),
      .step_i      (op_i == OpFlush),
      .changed_i   (intake_i || pop_commit),
      .line_dirty_i(line_dirty),
      .pinned_i    (flush_pinned_i || line_counted),
      .probe_i     (flush_probe_i),
      .write_busy_i(write_busy),
      .drained_i   (finish_q.kind == FinNone && finish_wait_q.kind == FinNone && !mem_busy),
      .line_o      (flush_line),
      .line_next_o (flush_line_next),
      .ready_o     (flush_ready_o),
      .busy_o      (flush_busy_o)
  );

`ifndef SYNTHESIS
  pop_write_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_commit && (pop_plan_q.to_memory ? pop_plan_q.dirty : pop_plan_q.victim_dirty)
                   |-> !write_busy)
  else $error("ime_tree_lvl_store pop wrote back while the write-back register was full");

  pop_plan_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_commit |-> pop_hit == pop_plan_q.hit && (!pop_hit || lookup_way[LookPop] == pop_plan_q.way))
  else $error("ime_tree_lvl_store pop lookup changed between its two cycles");

  fill_meets_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_held_q |-> !op_write)
  else $error("ime_tree_lvl_store held fill met another store write");

  intake_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intake_i |-> (op_i == OpNone))
  else $error("ime_tree_lvl_store intake chosen with another operation");

  finish_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op_i != OpNone) || intake_i |->
                   finish_q.kind == FinNone && finish_wait_q.kind == FinNone)
  else $error("ime_tree_lvl_store operation started before the last one finished");
`endif

endmodule
