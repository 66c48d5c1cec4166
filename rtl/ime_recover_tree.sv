// Counter blocks and the bottom-up tree build of format and recovery

// A node store of eight entry banks holds one row for each block slot and one for the node
// being filled at each level. In recovery a block slot's row is filled by the read of its
// stored counter block, which the line side reads for the stored minors, and the packer then
// writes the found minors over it entry by entry. In format the row is the generation's
// block. A finished row is a job: it is read once, written to memory and hashed, and the hash
// lands as one entry in the row of its parent, which is opened (cleared) for the first child.
// One job and one hash are in flight at a time, and the hash of the top node is the root.
module ime_recover_tree
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter int unsigned BlockSlots = 2,
    localparam int unsigned Pipes = Cfg.aes_pipes,
    localparam int unsigned Levels = Cfg.tree_levels,
    localparam int unsigned BlockSlotWidth = $clog2(BlockSlots)
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // Sweep control
    input  logic                                             start_i,
    input  logic                                             format_i,
    input  logic      [                                 5:0] region_log2_i,
    input  logic      [                 GenerationWidth-1:0] generation_i,
    input  logic                                             halt_i,
    output logic                                             finished_o,
    output logic                                             idle_o,
    output logic      [                      EntryWidth-1:0] root_o,
    output logic                                             fault_valid_o,
    output fault_t                                           fault_o,
    // Stored blocks for the line side
    output logic      [                      BlockSlots-1:0] slot_stored_o,
    output logic      [      BlockSlots-1:0][MajorWidth-1:0] major_o,
    input  logic                                             minor_want_i,
    input  logic      [                  BlockSlotWidth-1:0] minor_slot_i,
    output logic                                             minor_take_o,
    input  logic                                             minor_hold_i,
    output logic      [LinesPerPage-1:0][MaxMinorWidth-1:0]  stored_minor_o,
    // Found minors in line order
    input  logic      [                           Pipes-1:0] found_valid_i,
    input  logic      [           Pipes-1:0][MaxMinorWidth-1:0] found_minor_i,
    // Hashes, one at a time
    output logic                                             aes_valid_o,
    output aes_req_t                                         aes_req_o,
    input  logic                                             aes_ready_i,
    input  logic                                             aes_rsp_valid_i,
    input  aes_rsp_t                                         aes_rsp_i,
    // Block reads and block and node writes
    output logic                                             meta_valid_o,
    output meta_req_t                                        meta_req_o,
    input  logic                                             meta_ready_i,
    input  logic                                             meta_rsp_valid_i,
    input  meta_rsp_t                                        meta_rsp_i,
    input  logic                                             fill_done_i,
    input  logic      [                  BlockSlotWidth-1:0] fill_tag_i,
    input  logic                                             fill_error_i,
    input  logic                                             ack_done_i,
    input  logic      [                      LevelWidth-1:0] ack_tag_i,
    input  logic                                             ack_error_i
);

  localparam int unsigned Banks = EntriesPerNode;
  localparam int unsigned Rows = BlockSlots + Levels;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned LevelIdxWidth = $clog2(Levels + 1);
  localparam int unsigned FillWidth = 4;
  localparam int unsigned OutWidth = 8;
  localparam logic [AesTagWidth-1:0] TreeTag = AesTagWidth'(1) << (AesTagWidth - 1);

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [LevelIdxWidth-1:0] level_t;
  typedef logic [BlockSlotWidth-1:0] bslot_t;
  typedef logic [BlockIdxWidth-1:0] index_t;

  typedef enum logic [2:0] {
    SlotIdle,
    SlotFetch,
    SlotStored,
    SlotComplete,
    SlotFormat
  } slot_state_e;

  function automatic row_t level_row(level_t level);
    return row_t'(BlockSlots + 32'(level) - 1);
  endfunction

  logic active_q;
  logic format_q;
  logic fault_q;
  logic halt;
  index_t block_count;

  assign halt        = halt_i || fault_q || !active_q;
  assign block_count = index_t'(1) << (region_log2_i - 6'd12);

  // ---------------------------------------------------------------------------------------
  // Node store
  // ---------------------------------------------------------------------------------------

  // A block read fills a whole row and goes first, because its data is not held. The
  // packer's entries come next, then clears and hash results, one entry or row a cycle. A
  // parent is cleared when its first child's job starts, so its clear always lands before
  // that child's hash.
  logic                                fill;
  logic [Banks-1:0]                    store_we;
  row_t                                store_waddr;
  logic [Banks-1:0][EntryWidth-1:0]    store_wdata;
  logic [Banks-1:0][EntryWidth-1:0]    store_rdata;
  logic                                store_read_q;
  row_t                                store_row_q;
  logic [EntryWidth-1:0]               entry_bus;
  logic [Banks-1:0]                    entry_banks;
  row_t                                entry_row;
  logic                                entry_any;

  // Entry writers
  logic                      pack_valid;
  bslot_t                    pack_slot;
  logic [2:0]                pack_index;
  logic                      pack_last;
  logic [EntryWidth-1:0]     pack_entry;
  logic                      pack_taken;
  logic                      result_valid_q;
  row_t                      result_row_q;
  logic [2:0]                result_bank_q;
  logic [EntryWidth-1:0]     result_q;
  logic                      result_taken;
  logic                      clear_valid_q;
  row_t                      clear_row_q;
  logic [Banks-1:0]          clear_banks_q;
  logic [EntryWidth-1:0]     clear_data_q;
  logic                      clear_taken;

  assign fill         = meta_rsp_valid_i && !meta_rsp_i.write;
  assign pack_taken   = !fill && pack_valid;
  assign clear_taken  = !fill && !pack_valid && clear_valid_q;
  assign result_taken = !fill && !pack_valid && !clear_valid_q && result_valid_q;
  assign entry_any    = pack_taken || result_taken || clear_taken;

  always_comb begin
    if (pack_valid) begin
      entry_bus   = pack_entry;
      entry_banks = Banks'(1) << pack_index;
      entry_row   = row_t'(pack_slot);
    end else if (clear_valid_q) begin
      entry_bus   = clear_data_q;
      entry_banks = clear_banks_q;
      entry_row   = clear_row_q;
    end else begin
      entry_bus   = result_q;
      entry_banks = Banks'(1) << result_bank_q;
      entry_row   = result_row_q;
    end
    store_waddr = fill ? row_t'(meta_rsp_i.tag) : entry_row;
    for (int b = 0; b < Banks; b++) begin
      store_we[b]    = fill || (entry_any && entry_banks[b]);
      store_wdata[b] = fill ? meta_rsp_i.data[EntryWidth*b+:EntryWidth] : entry_bus;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    ime_ram_1r1w #(
        .Depth(Rows),
        .Width(EntryWidth)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (store_we[b]),
        .waddr_i(store_waddr),
        .wdata_i(store_wdata[b]),
        .re_i   (store_read_q),
        .raddr_i(store_row_q),
        .rdata_o(store_rdata[b])
    );
  end

  assign stored_minor_o = (LinesPerPage * MaxMinorWidth)'(store_rdata);

  // Found minors into their block rows
  ime_recover_pack #(
      .Lanes     (Pipes),
      .BlockSlots(BlockSlots)
  ) u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .minor_valid_i(found_valid_i),
      .minor_i      (found_minor_i),
      .entry_valid_o(pack_valid),
      .entry_slot_o (pack_slot),
      .entry_index_o(pack_index),
      .entry_last_o (pack_last),
      .entry_o      (pack_entry),
      .entry_taken_i(pack_taken)
  );

  // ---------------------------------------------------------------------------------------
  // Block slots, allocated, read and retired in block order
  // ---------------------------------------------------------------------------------------

  slot_state_e [BlockSlots-1:0]                slot_state_q;
  index_t      [BlockSlots-1:0]                slot_index_q;
  logic        [BlockSlots-1:0][MajorWidth-1:0] slot_major_q;
  bslot_t                                      alloc_q;
  bslot_t                                      fetch_q;
  bslot_t                                      retire_q;
  logic        [BlockIdxWidth:0]               next_block_q;
  logic                                        fetch_out_q;
  logic        [               1:0]            format_step_q;
  bslot_t                                      format_slot_q;
  logic                                        alloc;
  logic                                        fetch;

  function automatic bslot_t next_slot(bslot_t slot);
    return (32'(slot) == BlockSlots - 1) ? '0 : slot + 1'b1;
  endfunction

  assign alloc = !halt && (slot_state_q[alloc_q] == SlotIdle) &&
                 (next_block_q != {1'b0, block_count}) && (format_step_q == '0);

  always_comb begin
    for (int b = 0; b < BlockSlots; b++) begin
      slot_stored_o[b] = (slot_state_q[b] == SlotStored);
      major_o[b]       = slot_major_q[b];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Open nodes and jobs
  // ---------------------------------------------------------------------------------------

  logic   [Levels:1]                    node_valid_q;
  index_t [Levels:1]                    node_index_q;
  logic   [Levels:1][FillWidth-1:0]     node_want_q;
  logic   [Levels:1][FillWidth-1:0]     node_got_q;
  logic   [Levels:1]                    node_full;
  index_t [Levels:0]                    level_count;

  // Entries at level k cover 2^(region_log2 - 12 - 3k) children, at least one
  always_comb begin
    for (int k = 0; k <= Levels; k++) begin
      if (32'(region_log2_i) >= 12 + 3 * k) begin
        level_count[k] = index_t'(1) << (32'(region_log2_i) - 12 - 3 * k);
      end else begin
        level_count[k] = index_t'(1);
      end
    end
    for (int k = 1; k <= Levels; k++) begin
      node_full[k] = node_valid_q[k] && (node_got_q[k] == node_want_q[k]);
    end
  end

  function automatic logic [FillWidth-1:0] children(index_t count, index_t parent);
    index_t left;
    left = count - (parent << 3);
    return (left >= index_t'(8)) ? FillWidth'(8) : FillWidth'(left);
  endfunction

  // Job choice: the highest full node whose parent can take its entry, else the oldest block
  logic   job_valid_q;
  logic   job_issue_q;
  level_t job_level_q;
  index_t job_index_q;
  logic   job_meta_q;
  logic   job_cmac_q;
  logic   cmac_busy_q;
  level_t cmac_level_q;
  logic [2:0] cmac_offset_q;
  logic   root_done_q;
  logic   pick_any;
  level_t pick_level;
  index_t pick_index;
  row_t   pick_row;
  logic   pick_open;
  logic   read_free;
  logic   job_start;
  logic   job_end;
  logic   meta_q_valid;
  logic   meta_q_write;
  bslot_t meta_q_slot;
  logic [OutWidth-1:0] writes_out_q;

  always_comb begin
    pick_any   = 1'b0;
    pick_level = '0;
    pick_index = slot_index_q[retire_q];
    pick_row   = row_t'(retire_q);
    pick_open  = 1'b0;
    if (slot_state_q[retire_q] == SlotComplete) begin
      if (!node_valid_q[1]) begin
        pick_any  = 1'b1;
        pick_open = 1'b1;
      end else if (node_index_q[1] == (slot_index_q[retire_q] >> 3) && !node_full[1]) begin
        pick_any = 1'b1;
      end
    end
    for (int k = 1; k <= Levels; k++) begin
      logic parent_ok;
      logic parent_open;
      if (k == Levels) begin
        parent_ok   = 1'b1;
        parent_open = 1'b0;
      end else begin
        parent_open = !node_valid_q[k+1];
        parent_ok   = parent_open ||
                      (node_index_q[k+1] == (node_index_q[k] >> 3) && !node_full[k+1]);
      end
      if (node_full[k] && parent_ok) begin
        pick_any   = 1'b1;
        pick_level = level_t'(k);
        pick_index = node_index_q[k];
        pick_row   = level_row(level_t'(k));
        pick_open  = parent_open;
      end
    end
  end

  // The store is read into its outputs only when nobody holds them: the line side while its
  // GHASH waits, a job until its write and hash are taken, a block read waiting for the
  // metadata port because its request carries the outputs as data.
  assign read_free = !store_read_q && !minor_hold_i && !job_valid_q &&
                     !(meta_valid_o && !meta_req_o.write);
  assign job_start = !halt && read_free && pick_any && !cmac_busy_q && !clear_valid_q &&
                     (format_step_q == '0);
  assign minor_take_o = minor_want_i && read_free && !job_start;
  assign job_end      = job_valid_q && job_meta_q && job_cmac_q && !meta_q_valid;

  // Hash request, the header names the node's own level and index
  logic meta_fire;
  logic aes_fire;

  always_comb begin
    aes_req_o      = '0;
    aes_req_o.kind = AesCmac;
    aes_req_o.key  = KeyTree;
    aes_req_o.tag  = TreeTag;
    aes_req_o.msg  = {
      cmac_header_t'{level: 8'(job_level_q), zero: '0, index: 64'(job_index_q)}, store_rdata
    };
  end
  assign aes_valid_o = job_issue_q && !job_cmac_q;
  assign aes_fire    = aes_valid_o && aes_ready_i;

  // Metadata requests: block reads outside jobs, the job's write while it runs

  // A block read carries the store's outputs as its unused data, so no read may change them
  // while it waits
  assign fetch = !halt && !job_valid_q && !meta_q_valid && !fetch_out_q &&
                 (slot_state_q[fetch_q] == SlotFetch) && !store_read_q && !minor_take_o &&
                 !job_start;

  always_comb begin
    meta_req_o       = '0;
    meta_req_o.write = meta_q_write;
    meta_req_o.data  = store_rdata;
    if (meta_q_write) begin
      meta_req_o.tag   = MemTagWidth'(job_level_q);
      meta_req_o.level = LevelWidth'(job_level_q);
      meta_req_o.index = job_index_q;
    end else begin
      meta_req_o.tag   = MemTagWidth'(meta_q_slot);
      meta_req_o.level = '0;
      meta_req_o.index = slot_index_q[meta_q_slot];
    end
  end
  assign meta_valid_o = meta_q_valid;
  assign meta_fire    = meta_valid_o && meta_ready_i;

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q   <= {BlockSlots{SlotIdle}};
      slot_index_q   <= '0;
      slot_major_q   <= '0;
      alloc_q        <= '0;
      fetch_q        <= '0;
      retire_q       <= '0;
      next_block_q   <= '0;
      fetch_out_q    <= 1'b0;
      format_step_q  <= '0;
      format_slot_q  <= '0;
      node_valid_q   <= '0;
      node_index_q   <= '0;
      node_want_q    <= '0;
      node_got_q     <= '0;
      store_read_q   <= 1'b0;
      store_row_q    <= '0;
      job_valid_q    <= 1'b0;
      job_issue_q    <= 1'b0;
      job_level_q    <= '0;
      job_index_q    <= '0;
      job_meta_q     <= 1'b0;
      job_cmac_q     <= 1'b0;
      cmac_busy_q    <= 1'b0;
      cmac_level_q   <= '0;
      cmac_offset_q  <= '0;
      root_done_q    <= 1'b0;
      root_o         <= '0;
      result_valid_q <= 1'b0;
      result_row_q   <= '0;
      result_bank_q  <= '0;
      result_q       <= '0;
      clear_valid_q  <= 1'b0;
      clear_row_q    <= '0;
      clear_banks_q  <= '0;
      clear_data_q   <= '0;
      meta_q_valid   <= 1'b0;
      meta_q_write   <= 1'b0;
      meta_q_slot    <= '0;
      writes_out_q   <= '0;
    end else if (start_i) begin
      slot_state_q  <= {BlockSlots{SlotIdle}};
      alloc_q       <= '0;
      fetch_q       <= '0;
      retire_q      <= '0;
      next_block_q  <= '0;
      format_step_q <= '0;
      node_valid_q  <= '0;
      root_done_q   <= 1'b0;
    end else begin
      store_read_q <= job_start || minor_take_o;
      store_row_q  <= job_start ? pick_row : row_t'(minor_slot_i);
      writes_out_q <= writes_out_q + OutWidth'(meta_fire && meta_q_write) - OutWidth'(ack_done_i);

      // Allocation, in format with the generation's block written in two steps
      if (alloc) begin
        slot_state_q[alloc_q] <= format_q ? SlotFormat : SlotFetch;
        slot_index_q[alloc_q] <= next_block_q[BlockIdxWidth-1:0];
        slot_major_q[alloc_q] <= {generation_i, 33'd0};
        next_block_q          <= next_block_q + 1'b1;
        alloc_q               <= next_slot(alloc_q);
        format_slot_q         <= alloc_q;
        if (format_q) format_step_q <= 2'd1;
      end
      if (format_step_q != '0 && !clear_valid_q) begin
        clear_valid_q <= 1'b1;
        clear_row_q   <= row_t'(format_slot_q);
        if (format_step_q == 2'd1) begin
          clear_banks_q <= Banks'(8'h7f);
          clear_data_q  <= '0;
          format_step_q <= 2'd2;
        end else begin
          clear_banks_q <= Banks'(8'h80);
          clear_data_q  <= EntryWidth'({15'd0, generation_i, 33'd0});
          format_step_q <= 2'd3;
        end
      end
      if (format_step_q == 2'd3 && clear_taken) begin
        format_step_q <= '0;
        slot_state_q[format_slot_q] <= SlotComplete;
      end

      // Block reads, one outstanding
      if (fetch) begin
        meta_q_valid <= 1'b1;
        meta_q_write <= 1'b0;
        meta_q_slot  <= fetch_q;
        fetch_out_q  <= 1'b1;
        fetch_q      <= next_slot(fetch_q);
      end
      if (fill) slot_major_q[bslot_t'(meta_rsp_i.tag)] <= meta_rsp_i.data[LinesPerPage*
                                                          MaxMinorWidth+:MajorWidth];
      if (fill_done_i) begin
        fetch_out_q <= 1'b0;
        slot_state_q[bslot_t'(fill_tag_i)] <= SlotStored;
      end
      if (pack_taken && pack_last) slot_state_q[pack_slot] <= SlotComplete;

      // Jobs
      if (job_start) begin
        job_valid_q <= 1'b1;
        job_level_q <= pick_level;
        job_index_q <= pick_index;
        job_meta_q  <= 1'b0;
        job_cmac_q  <= 1'b0;
        if (pick_open) begin
          node_valid_q[pick_level+1] <= 1'b1;
          node_index_q[pick_level+1] <= pick_index >> 3;
          node_want_q[pick_level+1]  <= children(level_count[pick_level], pick_index >> 3);
          node_got_q[pick_level+1]   <= '0;
          clear_valid_q              <= 1'b1;
          clear_row_q                <= level_row(pick_level + 1'b1);
          clear_banks_q              <= '1;
          clear_data_q               <= '0;
        end
      end
      job_issue_q <= job_valid_q && !job_end;
      if (job_issue_q && !job_meta_q && !meta_q_valid) begin
        meta_q_valid <= 1'b1;
        meta_q_write <= 1'b1;
        job_meta_q   <= 1'b1;
      end else if (meta_fire) begin
        meta_q_valid <= 1'b0;
      end
      if (aes_fire) begin
        job_cmac_q    <= 1'b1;
        cmac_busy_q   <= 1'b1;
        cmac_level_q  <= job_level_q;
        cmac_offset_q <= job_index_q[2:0];
      end
      if (job_end) begin
        job_valid_q <= 1'b0;
        if (job_level_q == '0) begin
          slot_state_q[retire_q] <= SlotIdle;
          retire_q               <= next_slot(retire_q);
        end else begin
          node_valid_q[job_level_q] <= 1'b0;
        end
      end

      // Hash results land in the parent's row, the top one is the root
      if (aes_rsp_valid_i) begin
        if (32'(cmac_level_q) == Levels) begin
          root_o      <= mac_entry(aes_rsp_i.block);
          root_done_q <= 1'b1;
          cmac_busy_q <= 1'b0;
        end else begin
          result_valid_q <= 1'b1;
          result_row_q   <= level_row(cmac_level_q + 1'b1);
          result_bank_q  <= cmac_offset_q;
          result_q       <= mac_entry(aes_rsp_i.block);
        end
      end
      if (result_taken) begin
        result_valid_q <= 1'b0;
        cmac_busy_q    <= 1'b0;
        for (int k = 1; k <= Levels; k++) begin
          if (result_row_q == level_row(level_t'(k))) node_got_q[k] <= node_got_q[k] + 1'b1;
        end
      end
      if (clear_taken) clear_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Faults and the end
  // ---------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      format_q      <= 1'b0;
      fault_q       <= 1'b0;
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      fault_valid_o <= 1'b0;
      if (start_i) begin
        active_q <= 1'b1;
        format_q <= format_i;
        fault_q  <= 1'b0;
      end else begin
        // A failed block read or a refused write stops the sweep
        if (fill_done_i && fill_error_i && !fault_q) begin
          fault_q       <= 1'b1;
          fault_valid_o <= 1'b1;
          fault_o       <= '{
              kind: FaultCounter,
              level: '0,
              index: LineIdxWidth'(slot_index_q[bslot_t'(fill_tag_i)])
          };
        end else if (ack_done_i && ack_error_i && !fault_q) begin
          fault_q       <= 1'b1;
          fault_valid_o <= 1'b1;
          fault_o       <= '{
              kind: (ack_tag_i == '0) ? FaultCounter : FaultNode,
              level: LevelWidth'(ack_tag_i),
              index: '0
          };
        end
        if (idle_o && (halt_i || fault_q || finished_o)) active_q <= 1'b0;
      end
    end
  end

  assign idle_o = !fetch_out_q && !meta_q_valid && (writes_out_q == '0) && !cmac_busy_q &&
                  !job_valid_q;
  assign finished_o = root_done_q && (next_block_q == {1'b0, block_count}) &&
                      (slot_state_q == {BlockSlots{SlotIdle}}) && !result_valid_q;

  // The write answer carries only its tag and error
  logic unused_rsp;
  assign unused_rsp = ^{aes_rsp_i.kind, aes_rsp_i.index, aes_rsp_i.tag, meta_rsp_i.error,
                        meta_rsp_i.data[LineWidth-1:LinesPerPage*MaxMinorWidth+MajorWidth]};

`ifndef SYNTHESIS
  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meta_valid_o && !meta_ready_i |=> meta_valid_o && $stable(
      meta_req_o
  ))
  else $error("ime_recover_tree metadata request changed before it was taken");

  hash_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_valid_o && !aes_ready_i |=> aes_valid_o && $stable(
      aes_req_o
  ))
  else $error("ime_recover_tree hash changed before it was taken");

  one_hash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aes_rsp_valid_i |-> cmac_busy_q &&
                   !result_valid_q)
  else $error("ime_recover_tree hash result that was not asked for");

  fill_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill |-> fetch_out_q && slot_state_q[bslot_t'(meta_rsp_i.tag)] == SlotFetch)
  else $error("ime_recover_tree block read answer for a slot that did not read");

  packed_into_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pack_taken |-> slot_state_q[pack_slot] == SlotStored)
  else $error("ime_recover_tree minors packed into a block that is not being recovered");

  no_ack_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_done_i |-> writes_out_q != '0)
  else $error("ime_recover_tree write acknowledged that was not issued");
`endif

endmodule
