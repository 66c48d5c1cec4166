// Cache tags, node store and write-backs of one tree level

// The level's central operation drives the tags and the one-read one-write node store,
// whose rows hold the cache lines and, past them, one row a speculative buffer entry. An
// operation that reads the store leaves its work in the finish register for the next cycle,
// when the read data is there. A pop reads its buffer row and chooses its way in its own
// cycle, and writes the tags and the cache line in the next, so the victim choice never
// reaches the store's addresses. A fetched node waits one cycle in the fill register and is
// then written into its row, and the level starts no store write that would meet it. Dirty
// victims and flushed lines go to memory through ime_tree_lvl_mem, which also issues the
// node fetches.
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
    // Check job on the oldest loaded entry, with the fetching chain's own update
    input  logic       [EntryIdxWidth-1:0]                check_buf_i,
    input  logic       [    NodeWidth-1:0]                check_node_i,
    input  logic                                          check_expect_i,
    input  logic       [     SeqWidth-1:0]                check_seq_i,
    input  logic                                          check_update_i,
    input  logic       [  OffsetWidth-1:0]                check_offset_i,
    input  logic       [   EntryWidth-1:0]                check_entry_i,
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
    // Write-back of every dirty line
    input  logic                                          flush_i,
    output logic       [    NodeWidth-1:0]                flush_node_o,
    input  logic                                          flush_pinned_i,
    input  logic                                          flush_probe_i,
    output logic                                          flush_ready_o,
    output logic                                          flush_busy_o,
    // Work of the cycle after a store read
    output finish_t                                       finish_o,
    output tree_node_t                                    store_rdata_o,
    output logic                                          write_busy_o,
    output logic                                          busy_o,
    // Fetched node into its buffer row
    output logic                                          fill_now_o,
    output logic                                          fill_busy_o,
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
  localparam int unsigned StoreRows = Lines + Entries;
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

  function automatic way_t way_after(way_t way, int unsigned step);
    return way_t'((32'(way) + step) & (Ways - 1));
  endfunction

  way_t                      victim_ptr_q;
  finish_t                   finish_q;
  logic                      flush_active_q;
  logic    [LineAddrWidth:0] flush_line_q;
  line_t                     flush_line_next;

  assign finish_o = finish_q;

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
  row_t                                           store_raddr;
  logic       [EntriesPerNode-1:0]                store_we;
  row_t                                           store_waddr;
  tree_node_t                                     store_wdata;
  tree_node_t                                     store_rdata;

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
      .StoreRows  (StoreRows)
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
      .line_i       (flush_line_q[LineAddrWidth-1:0]),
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
      .store_re_i   (store_re),
      .store_raddr_i(store_raddr),
      .store_we_i   (store_we),
      .store_waddr_i(store_waddr),
      .store_wdata_i(store_wdata),
      .store_rdata_o(store_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Victim of a pop
  // ---------------------------------------------------------------------------------------

  // Way chosen in the pop's first cycle. Nothing else runs before its second cycle, so the
  // tags and pins it saw still hold then. A probe in between is answered from the tags after
  // the write, so evicting its node is still seen correctly.
  typedef struct packed {
    logic  hit;
    logic  to_memory;
    way_t  way;
    logic  victim_dirty;
    node_t victim_node;
    logic  dirty;
  } pop_plan_t;

  logic      pop_hit;
  logic      pop_has_victim;
  way_t      pop_victim;
  logic      pop_victim_dirty;
  logic      pop_to_memory;
  logic      pop_commit;
  pop_plan_t pop_plan_q;

  assign new_way = pop_plan_q.way;

  assign pop_hit    = lookup_hit[LookPop];
  assign view_set   = set_of(pop_node_i);
  assign pop_commit = (finish_q.kind == FinPop);

  // An invalid way first, then the first unpinned way from the rotating pointer. The ways
  // are rotated so that the pointer's way comes first, and searched as one vector.
  logic [Ways-1:0] way_free;
  logic [Ways-1:0] way_invalid;
  logic [Ways-1:0] way_rotated;
  way_t            rotated_pick;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      way_free[w]    = !(view_valid[w] && view_pinned_i[w]);
      way_invalid[w] = !view_valid[w];
    end
    for (int unsigned i = 0; i < Ways; i++) way_rotated[i] = way_free[way_after(victim_ptr_q, i)];
    rotated_pick   = way_t'(onehot_index(first_one(pick_t'(way_rotated))));
    pop_has_victim = |way_free;
    pop_victim     = way_after(victim_ptr_q, 32'(rotated_pick));
    if (way_invalid != '0) pop_victim = way_t'(onehot_index(first_one(pick_t'(way_invalid))));
    pop_victim_dirty = view_valid[pop_victim] && view_dirty[pop_victim];
    pop_to_memory    = !pop_hit && !pop_has_victim;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_plan_q <= '0;
    end else if (op_i == OpPop) begin
      pop_plan_q.hit <= pop_hit;
      pop_plan_q.to_memory <= pop_to_memory;
      pop_plan_q.way <= pop_hit ? lookup_way[LookPop] : pop_victim;
      pop_plan_q.victim_dirty <= !pop_hit && !pop_to_memory && pop_victim_dirty;
      pop_plan_q.victim_node <= view_node[pop_victim];
      pop_plan_q.dirty <= pop_hit ? (view_dirty[lookup_way[LookPop]] || pop_dirty_i) : pop_dirty_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_ptr_q <= '0;
    end else if (pop_commit && !pop_plan_q.hit && !pop_plan_q.to_memory) begin
      victim_ptr_q <= way_after(victim_ptr_q, 1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Fill register
  // ---------------------------------------------------------------------------------------

  // A fetched node is written into its row one cycle after it arrives. An operation whose
  // finish writes the store is not started in the cycle a node arrives, and an intake that
  // writes the store waits while the fill register is full, so the fill never meets another
  // write.
  logic       fill_q;
  entry_idx_t fill_buf_q;
  logic       fill_error_q;
  tree_node_t fill_data_q;

  assign fill_now_o   = meta_rsp_valid_i && !meta_rsp_i.write;
  assign fill_busy_o  = fill_q;
  assign fill_valid_o = fill_q;
  assign fill_buf_o   = fill_buf_q;
  assign fill_error_o = fill_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q       <= 1'b0;
      fill_buf_q   <= '0;
      fill_error_q <= 1'b0;
    end else begin
      fill_q <= fill_now_o;
      if (fill_now_o) begin
        fill_buf_q   <= entry_idx_t'(meta_rsp_i.tag);
        fill_error_q <= meta_rsp_i.error;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_now_o) fill_data_q <= meta_rsp_i.data;
  end

  // ---------------------------------------------------------------------------------------
  // Tag writes and store port use
  // ---------------------------------------------------------------------------------------

  // The intake's addresses and data are driven whenever no other operation uses the store,
  // and only its write enables follow the intake decision, which settles last. Its read is
  // harmless when the intake is not taken, because the read data is only used through the
  // finish register. A buffered node is read and written in the row of its newest entry.
  row_t in_row;

  assign in_row = in_source_hit_i ? buf_row(
      in_source_i
  ) : line_of(
      in_node_i, lookup_way[LookIntake]
  );

  always_comb begin
    tag_we                   = 1'b0;
    tag_new                  = 1'b0;
    tag_set                  = set_of(in_node_i);
    tag_way                  = lookup_way[LookIntake];
    tag_node                 = in_node_i;
    tag_dirty                = 1'b1;
    store_re                 = in_read_i;
    store_raddr              = in_row;
    store_we                 = '0;
    store_waddr              = in_row;
    store_wdata              = '0;
    store_wdata[in_offset_i] = in_entry_i;
    unique case (op_i)
      OpPop: begin
        store_raddr = buf_row(pop_buf_i);
        store_re    = 1'b1;
      end
      OpCheck: begin
        store_raddr = buf_row(check_buf_i);
        store_re    = 1'b1;
      end
      OpSubmit: begin
        store_raddr = submit_buf_hit_i ? buf_row(submit_buf_i) :
            line_of(submit_node_i, lookup_way[LookSubmit]);
        store_re = 1'b1;
      end
      OpFlush: begin
        store_raddr = row_t'(flush_line_q[LineAddrWidth-1:0]);
        store_re    = line_dirty;
        tag_we      = line_dirty;
        tag_set     = set_of(line_node);
        tag_way     = way_t'(32'(flush_line_q) & (Ways - 1));
        tag_node    = line_node;
        tag_dirty   = 1'b0;
      end
      default: ;
    endcase

    if (intake_i && in_trusted_update_i) begin
      store_we[in_offset_i] = 1'b1;
      tag_we                = 1'b1;
    end
    if (intake_i && in_merge_i) store_we[in_offset_i] = 1'b1;

    if (fill_q) begin
      store_we    = '1;
      store_waddr = buf_row(fill_buf_q);
      store_wdata = fill_data_q;
    end

    // Second cycle of an operation, while no other runs. A copy writes the new entry's row
    // from the source row read in the first cycle, with one entry replaced.
    unique case (finish_q.kind)
      FinCopy: begin
        store_we                     = '1;
        store_waddr                  = buf_row(finish_q.entry);
        store_wdata                  = store_rdata;
        store_wdata[finish_q.offset] = finish_q.value;
      end
      FinCheck: begin
        // The fetching chain's own update goes in once the raw node is on its way to the check
        store_we[finish_q.offset]    = finish_q.update;
        store_waddr                  = buf_row(finish_q.entry);
        store_wdata                  = '0;
        store_wdata[finish_q.offset] = finish_q.value;
      end
      default: ;
    endcase

    if (pop_commit && !pop_plan_q.to_memory) begin
      tag_we      = 1'b1;
      tag_new     = !pop_plan_q.hit;
      tag_set     = set_of(pop_node_i);
      tag_way     = pop_plan_q.way;
      tag_node    = pop_node_i;
      tag_dirty   = pop_plan_q.dirty;
      store_we    = '1;
      store_waddr = line_of(pop_node_i, pop_plan_q.way);
      store_wdata = store_rdata;
      // The victim is read in the cycle it is overwritten, which returns the old line
      store_raddr = line_of(pop_node_i, pop_plan_q.way);
      store_re    = pop_plan_q.victim_dirty;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q <= '0;
    end else begin
      finish_q <= '0;
      unique case (op_i)
        OpPop: begin
          finish_q.kind <= FinPop;
        end
        OpCheck: begin
          finish_q.kind    <= FinCheck;
          finish_q.capture <= check_expect_i;
          finish_q.seq     <= check_seq_i;
          finish_q.update  <= check_update_i;
          finish_q.entry   <= check_buf_i;
          finish_q.offset  <= check_offset_i;
          finish_q.value   <= check_entry_i;
          finish_q.node    <= check_node_i;
        end
        OpSubmit: begin
          finish_q.kind  <= FinSubmit;
          finish_q.chain <= submit_chain_i;
          finish_q.node  <= submit_node_i;
        end
        OpFlush: begin
          if (line_dirty) begin
            finish_q.kind <= FinWriteBack;
            finish_q.node <= line_node;
          end
        end
        default: ;
      endcase
      if (intake_i && in_read_i) begin
        finish_q.kind    <= in_copy_i ? FinCopy : FinExpect;
        finish_q.capture <= in_child_fetched_i;
        finish_q.seq     <= in_seq_i;
        finish_q.chain   <= in_chain_i;
        finish_q.entry   <= in_buf_i;
        finish_q.offset  <= in_offset_i;
        finish_q.value   <= in_entry_i;
      end
      if (pop_commit && pop_plan_q.victim_dirty) begin
        finish_q.kind <= FinWriteBack;
        finish_q.node <= pop_plan_q.victim_node;
      end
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
  logic       flush_done;
  logic       flush_blocked;

  assign write_busy_o = write_busy;
  assign busy_o       = mem_busy || fill_q;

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

  // The pin check of a flush step is registered from the cycle before. A cycle that changed
  // the line, the tags or the pins (intake, a flush step, a pop's write) voids it, and only a
  // probe arriving now is checked late.
  logic flush_unpinned_q;
  logic flush_quiet_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_unpinned_q <= 1'b0;
      flush_quiet_q    <= 1'b0;
    end else begin
      flush_unpinned_q <= !flush_pinned_i;
      flush_quiet_q    <= !intake_i && (op_i != OpFlush) && !pop_commit &&
                          !(flush_i && !flush_active_q);
    end
  end

  assign flush_done    = (32'(flush_line_q) >= Lines);
  assign flush_blocked = line_dirty && (write_busy || !flush_unpinned_q || flush_probe_i);
  assign flush_ready_o = flush_active_q && flush_quiet_q && !flush_done && !flush_blocked;
  assign flush_busy_o  = flush_active_q;

  // Line of the next cycle, for the tag read a cycle ahead
  always_comb begin
    flush_line_next = flush_line_q[LineAddrWidth-1:0];
    if (flush_i && !flush_active_q) begin
      flush_line_next = '0;
    end else if (op_i == OpFlush) begin
      flush_line_next = flush_line_q[LineAddrWidth-1:0] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_active_q <= 1'b0;
      flush_line_q   <= '0;
    end else begin
      if (flush_i && !flush_active_q) begin
        flush_active_q <= 1'b1;
        flush_line_q   <= '0;
      end else if (op_i == OpFlush) begin
        flush_line_q <= flush_line_q + 1'b1;
      end else if (flush_active_q && flush_done && finish_q.kind == FinNone && !mem_busy) begin
        flush_active_q <= 1'b0;
      end
    end
  end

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

  flush_step_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op_i == OpFlush) |-> flush_active_q && !flush_done)
  else $error("ime_tree_lvl_store flush step outside a flush");

  flush_skips_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op_i == OpFlush) && line_dirty |-> !flush_pinned_i && !write_busy)
  else $error("ime_tree_lvl_store pinned or blocked line written back");

  victim_not_pinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op_i == OpPop) && !pop_hit && !pop_to_memory |->
                   !(view_valid[pop_victim] && view_pinned_i[pop_victim]))
  else $error("ime_tree_lvl_store pinned line chosen as victim");

  fill_meets_no_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_q |-> !(intake_i && (in_trusted_update_i || in_merge_i)) &&
                              !(pop_commit && !pop_plan_q.to_memory) &&
                              (finish_q.kind != FinCopy) && (finish_q.kind != FinCheck))
  else $error("ime_tree_lvl_store fill met another store write");

  intake_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) intake_i |-> (op_i == OpNone))
  else $error("ime_tree_lvl_store intake chosen with another operation");

  finish_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (op_i != OpNone) || intake_i |-> finish_q.kind == FinNone)
  else $error("ime_tree_lvl_store operation started before the last one finished");
`endif

endmodule
