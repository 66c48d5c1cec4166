// Bottom-up tree build for format and recovery

// Counter blocks arrive in block order. Every finished block or node is written to memory
// and hashed, and its entry lands in the one node of the level above that is being filled.
// A node is finished when all of its children inside the region have their entries, and the
// entries beyond the region stay zero. The hash of the single top node is the root.
module ime_recover_tree
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    localparam int unsigned Levels = Cfg.tree_levels
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  logic      [              5:0] region_log2_i,
    input  logic                          halt_i,
    output logic                          done_o,
    output logic                          root_valid_o,
    output logic      [   EntryWidth-1:0] root_o,
    output logic                          busy_o,
    output logic                          fault_valid_o,
    output fault_t                        fault_o,
    // Counter blocks in order
    input  logic                          block_valid_i,
    input  logic      [BlockIdxWidth-1:0] block_index_i,
    input  logic      [    LineWidth-1:0] block_data_i,
    output logic                          block_ready_o,
    // CMAC jobs, tags with the top bit set
    output logic                          aes_valid_o,
    output aes_req_t                      aes_req_o,
    input  logic                          aes_ready_i,
    input  logic                          aes_rsp_valid_i,
    input  aes_rsp_t                      aes_rsp_i,
    // Block and node writes
    output logic                          meta_valid_o,
    output meta_req_t                     meta_req_o,
    input  logic                          meta_ready_i,
    input  logic                          meta_ack_valid_i,
    input  meta_rsp_t                     meta_ack_i
);

  localparam int unsigned LevelIdxWidth = $clog2(Levels + 1);
  localparam int unsigned FillWidth = 4;
  localparam int unsigned OutWidth = 16;
  localparam logic [AesTagWidth-1:0] TreeTag = AesTagWidth'(1) << (AesTagWidth - 1);

  // Node k holds a counter block (k = 0) or the level-k node being filled
  logic [      Levels:0]                    node_valid_q;
  logic [      Levels:0][BlockIdxWidth-1:0] node_index_q;
  logic [      Levels:0][    FillWidth-1:0] node_want_q;
  logic [      Levels:0][    FillWidth-1:0] node_got_q;
  logic [      Levels:0]                    node_written_q;
  logic [      Levels:0]                    node_hashed_q;
  logic [      Levels:0][    LineWidth-1:0] node_data_q;
  logic [      Levels:0]                    node_full;
  logic [      Levels:0][BlockIdxWidth-1:0] level_count;

  logic                                     active_q;
  logic                                     root_done_q;
  logic [EntryWidth-1:0]                    root_q;
  logic [  OutWidth-1:0]                    writes_out_q;
  logic [  OutWidth-1:0]                    hashes_out_q;
  logic                                     fault_q;
  logic                                     halted_q;

  // Entries at level k cover 2^(region_log2 - 12 - 3k) children, at least one
  always_comb begin
    for (int k = 0; k <= Levels; k++) begin
      if (32'(region_log2_i) >= 12 + 3 * k) begin
        level_count[k] = BlockIdxWidth'(1) << (32'(region_log2_i) - 12 - 3 * k);
      end else begin
        level_count[k] = BlockIdxWidth'(1);
      end
      node_full[k] = node_valid_q[k] && (node_got_q[k] == node_want_q[k]);
    end
  end

  // Children that a node of level k+1 takes, from its index
  function automatic logic [FillWidth-1:0] children(logic [BlockIdxWidth-1:0] count,
                                                    logic [BlockIdxWidth-1:0] parent);
    logic [BlockIdxWidth-1:0] left;
    left = count - (parent << 3);
    return (left >= BlockIdxWidth'(8)) ? FillWidth'(8) : FillWidth'(left);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Request registers
  // ---------------------------------------------------------------------------------------

  logic                     meta_q_valid;
  logic [LevelIdxWidth-1:0] meta_q_level;
  logic                     aes_q_valid;
  logic [LevelIdxWidth-1:0] aes_q_level;
  logic                     meta_fire;
  logic                     aes_fire;
  logic                     write_any;
  logic [LevelIdxWidth-1:0] write_level;
  logic                     hash_any;
  logic [LevelIdxWidth-1:0] hash_level;
  logic                     load_write;
  logic                     load_hash;
  logic [         Levels:0] node_free;
  logic                     halt;

  assign halt      = halt_i || fault_q || halted_q || !active_q;
  assign meta_fire = meta_valid_o && meta_ready_i;
  assign aes_fire  = aes_valid_o && aes_ready_i;

  // A full node's hash needs the node above free or filling the same parent
  always_comb begin
    write_any   = 1'b0;
    write_level = '0;
    hash_any    = 1'b0;
    hash_level  = '0;
    for (int k = Levels; k >= 0; k--) begin
      logic parent_ok;
      if (k == Levels) begin
        parent_ok = 1'b1;
      end else begin
        parent_ok = !node_valid_q[k+1] ||
                    (node_index_q[k+1] == (node_index_q[k] >> 3) && !node_full[k+1]);
      end
      if (node_full[k] && !node_written_q[k]) begin
        write_any   = 1'b1;
        write_level = LevelIdxWidth'(k);
      end
      if (node_full[k] && !node_hashed_q[k] && parent_ok) begin
        hash_any   = 1'b1;
        hash_level = LevelIdxWidth'(k);
      end
    end
  end

  assign load_write = !halt && write_any && (!meta_q_valid || meta_fire);
  assign load_hash  = !halt && hash_any && (!aes_q_valid || aes_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q_valid <= 1'b0;
      meta_q_level <= '0;
      aes_q_valid  <= 1'b0;
      aes_q_level  <= '0;
    end else begin
      if (load_write) begin
        meta_q_valid <= 1'b1;
        meta_q_level <= write_level;
      end else if (meta_fire) begin
        meta_q_valid <= 1'b0;
      end
      if (load_hash) begin
        aes_q_valid <= 1'b1;
        aes_q_level <= hash_level;
      end else if (aes_fire) begin
        aes_q_valid <= 1'b0;
      end
    end
  end

  always_comb begin
    meta_req_o       = '0;
    meta_req_o.write = 1'b1;
    meta_req_o.tag   = MemTagWidth'(meta_q_level);
    meta_req_o.level = LevelWidth'(meta_q_level);
    meta_req_o.index = node_index_q[meta_q_level];
    meta_req_o.data  = node_data_q[meta_q_level];
  end
  assign meta_valid_o = meta_q_valid;

  always_comb begin
    aes_req_o = '0;
    aes_req_o.kind = AesCmac;
    aes_req_o.key = KeyTree;
    aes_req_o.tag = TreeTag | AesTagWidth'({aes_q_level, node_index_q[aes_q_level][2:0]});
    aes_req_o.msg = {
      cmac_header_t'{level: 8'(aes_q_level), zero: '0, index: 64'(node_index_q[aes_q_level])},
      node_data_q[aes_q_level]
    };
  end
  assign aes_valid_o = aes_q_valid;

  // ---------------------------------------------------------------------------------------
  // Nodes
  // ---------------------------------------------------------------------------------------

  logic                     rsp_level_top;
  logic [LevelIdxWidth-1:0] rsp_level;
  logic [              2:0] rsp_offset;
  logic [BlockIdxWidth-1:0] open_index;
  logic [    FillWidth-1:0] open_want;

  assign rsp_level     = aes_rsp_i.tag[3+:LevelIdxWidth];
  assign rsp_offset    = aes_rsp_i.tag[2:0];
  assign rsp_level_top = (32'(rsp_level) == Levels);
  assign block_ready_o = active_q && !halt && !node_valid_q[0];
  assign open_index    = node_index_q[hash_level] >> 3;
  assign open_want     = children(level_count[hash_level], open_index);

  always_comb begin
    for (int k = 0; k <= Levels; k++) begin
      node_free[k] = node_written_q[k] && node_hashed_q[k] &&
                     !(meta_q_valid && 32'(meta_q_level) == k) &&
                     !(aes_q_valid && 32'(aes_q_level) == k);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_valid_q   <= '0;
      node_index_q   <= '0;
      node_want_q    <= '0;
      node_got_q     <= '0;
      node_written_q <= '0;
      node_hashed_q  <= '0;
      node_data_q    <= '0;
      root_done_q    <= 1'b0;
      root_q         <= '0;
    end else if (start_i) begin
      node_valid_q <= '0;
      root_done_q  <= 1'b0;
    end else begin
      if (load_write) node_written_q[write_level] <= 1'b1;
      if (load_hash) node_hashed_q[hash_level] <= 1'b1;

      // Nodes are written level by level with fixed indices, because a write through the
      // response's level and offset becomes a shifter across every node in synthesis
      for (int k = 1; k <= Levels; k++) begin
        // A hash issued for a child opens its parent node when that is still empty
        if (load_hash && 32'(hash_level) + 1 == k && !node_valid_q[k]) begin
          node_valid_q[k]   <= 1'b1;
          node_index_q[k]   <= open_index;
          node_want_q[k]    <= open_want;
          node_got_q[k]     <= '0;
          node_written_q[k] <= 1'b0;
          node_hashed_q[k]  <= 1'b0;
          node_data_q[k]    <= '0;
        end

        if (aes_rsp_valid_i && !rsp_level_top && 32'(rsp_level) + 1 == k) begin
          node_got_q[k] <= node_got_q[k] + 1'b1;
          for (int e = 0; e < 8; e++) begin
            if (rsp_offset == 3'(e)) begin
              node_data_q[k][EntryWidth*e+:EntryWidth] <= mac_entry(aes_rsp_i.block);
            end
          end
        end
      end

      if (aes_rsp_valid_i && rsp_level_top) begin
        root_q      <= mac_entry(aes_rsp_i.block);
        root_done_q <= 1'b1;
      end

      for (int k = 0; k <= Levels; k++) begin
        if (node_valid_q[k] && node_free[k]) begin
          node_valid_q[k] <= 1'b0;
        end
      end

      if (block_valid_i && block_ready_o) begin
        node_valid_q[0]   <= 1'b1;
        node_index_q[0]   <= block_index_i;
        node_want_q[0]    <= '0;
        node_got_q[0]     <= '0;
        node_written_q[0] <= 1'b0;
        node_hashed_q[0]  <= 1'b0;
        node_data_q[0]    <= block_data_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outstanding work and the end
  // ---------------------------------------------------------------------------------------

  assign busy_o = meta_q_valid || aes_q_valid || (writes_out_q != '0) || (hashes_out_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      halted_q      <= 1'b0;
      writes_out_q  <= '0;
      hashes_out_q  <= '0;
      fault_q       <= 1'b0;
      done_o        <= 1'b0;
      root_valid_o  <= 1'b0;
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      done_o        <= 1'b0;
      root_valid_o  <= 1'b0;
      fault_valid_o <= 1'b0;
      writes_out_q  <= writes_out_q + OutWidth'(meta_fire) - OutWidth'(meta_ack_valid_i);
      hashes_out_q  <= hashes_out_q + OutWidth'(aes_fire) - OutWidth'(aes_rsp_valid_i);
      if (start_i) begin
        active_q <= 1'b1;
        fault_q  <= 1'b0;
        halted_q <= 1'b0;
      end else if (active_q) begin
        if (halt_i) halted_q <= 1'b1;
        // A write the memory refused counts as a failed check of that block or node
        if (meta_ack_valid_i && meta_ack_i.error && !fault_q) begin
          fault_q <= 1'b1;
          fault_valid_o <= 1'b1;
          fault_o <= '{
              kind: (meta_ack_i.tag == '0) ? FaultCounter : FaultNode,
              level: LevelWidth'(meta_ack_i.tag),
              index: '0
          };
        end
        if (!busy_o && (halt_i || fault_q || halted_q || (root_done_q && node_valid_q == '0))) begin
          active_q     <= 1'b0;
          done_o       <= 1'b1;
          root_valid_o <= root_done_q && !halt;
        end
      end
    end
  end

  assign root_o = root_q;

  // Only the tag names a result, the other fields are fixed for a CMAC
  logic unused_rsp;
  assign unused_rsp = ^{aes_rsp_i.kind, aes_rsp_i.index, aes_rsp_i.tag[AesTagWidth-1:3+LevelIdxWidth],
                        meta_ack_i.write,
                        meta_ack_i.data};

`ifndef SYNTHESIS
  write_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meta_valid_o && !meta_ready_i |=> meta_valid_o && $stable(
      meta_req_o
  ))
  else $error("ime_recover_tree write changed before it was taken");

  hash_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_valid_o && !aes_ready_i |=> aes_valid_o && $stable(
      aes_req_o
  ))
  else $error("ime_recover_tree hash changed before it was taken");

  entry_into_open_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_rsp_valid_i && !rsp_level_top |-> node_valid_q[rsp_level+1] &&
                   !node_full[rsp_level+1])
  else $error("ime_recover_tree entry for a node that is not being filled");

  no_result_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aes_rsp_valid_i |-> hashes_out_q != '0)
  else $error("ime_recover_tree hash result that was not asked for");

  no_ack_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meta_ack_valid_i |-> writes_out_q != '0)
  else $error("ime_recover_tree write acknowledged that was not issued");
`endif

endmodule
