// Format and boot recovery over the configured region

// One sweep either formats the region or recovers it. The line sweep works through the
// counter blocks in order, several at a time, and the tree build takes each finished block,
// writes it and hashes it up to the root while later blocks are still in flight. In format
// the blocks are known from the generation, so the tree is built alongside the line writes.
// A recovered root must equal the record's. A halt stops both at the next request and waits
// for what is outstanding, so nothing is committed.
module ime_recover
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    localparam int unsigned Pipes = Cfg.aes_pipes
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  ctl_t                               ctl_i,
    // Sweep control from the mode block
    input  logic                               start_i,
    input  logic                               format_i,
    input  logic         [GenerationWidth-1:0] generation_i,
    input  logic         [                3:0] stop_loss_i,
    input  logic         [     EntryWidth-1:0] root_expect_i,
    input  logic                               halt_i,
    output logic                               done_o,
    output logic                               ok_o,
    output logic         [     EntryWidth-1:0] root_o,
    output logic                               busy_o,
    output logic                               fault_valid_o,
    output fault_t                             fault_o,
    // AES, recovery class
    output logic                               aes_valid_o,
    output aes_req_t                           aes_req_o,
    input  logic                               aes_ready_i,
    input  logic         [          Pipes-1:0] aes_rsp_valid_i,
    input  aes_rsp_t     [          Pipes-1:0] aes_rsp_i,
    // GHASH, recovery port
    output logic                               ghash_valid_o,
    output ghash_req_t                         ghash_req_o,
    input  logic                               ghash_ready_i,
    input  logic                               ghash_rsp_valid_i,
    input  ghash_rsp_t                         ghash_rsp_i,
    // Data lines
    output logic                               data_rd_valid_o,
    output data_rd_req_t                       data_rd_req_o,
    input  logic                               data_rd_ready_i,
    input  logic                               data_rd_rsp_valid_i,
    input  data_rd_rsp_t                       data_rd_rsp_i,
    output logic                               data_wr_valid_o,
    output data_wr_req_t                       data_wr_req_o,
    input  logic                               data_wr_ready_i,
    input  logic                               data_wr_rsp_valid_i,
    input  data_wr_rsp_t                       data_wr_rsp_i,
    // Metadata
    output logic                               meta_valid_o,
    output meta_req_t                          meta_req_o,
    input  logic                               meta_ready_i,
    input  logic                               meta_rsp_valid_i,
    input  meta_rsp_t                          meta_rsp_i
);

  localparam logic [LevelWidth-1:0] RootLevel = LevelWidth'(Cfg.tree_levels + 1);

  logic                  running_q;
  logic                  format_q;
  logic                  failed_q;
  logic                  lines_done_q;
  logic                  tree_done_q;
  logic                  root_ok_q;
  logic [EntryWidth-1:0] root_q;
  logic                  halt;
  logic                  both_done;

  assign halt = halt_i || failed_q;

  // Only the region size is used here
  logic unused_ctl;
  assign unused_ctl = ^{ctl_i.meta_base, ctl_i.stop_loss, ctl_i.idle_cycles};

  // ---------------------------------------------------------------------------------------
  // Line sweep and tree build
  // ---------------------------------------------------------------------------------------

  logic                          lines_done;
  logic                          lines_busy;
  logic                          lines_fault_valid;
  fault_t                        lines_fault;
  logic                          lines_block_valid;
  logic      [BlockIdxWidth-1:0] lines_block_index;
  logic      [    LineWidth-1:0] lines_block_data;
  logic                          tree_block_valid;
  logic      [BlockIdxWidth-1:0] tree_block_index;
  logic      [    LineWidth-1:0] tree_block_data;
  logic                          tree_block_ready;
  logic                          lines_aes_valid;
  aes_req_t                      lines_aes_req;
  logic                          lines_aes_ready;
  logic      [        Pipes-1:0] lines_aes_rsp_valid;
  logic                          lines_meta_valid;
  meta_req_t                     lines_meta_req;
  logic                          lines_meta_ready;
  logic                          lines_meta_rsp_valid;
  logic                          tree_done;
  logic                          tree_root_valid;
  logic      [   EntryWidth-1:0] tree_root;
  logic                          tree_busy;
  logic                          tree_fault_valid;
  fault_t                        tree_fault;
  logic                          tree_aes_valid;
  aes_req_t                      tree_aes_req;
  logic                          tree_aes_ready;
  logic                          tree_aes_rsp_valid;
  aes_rsp_t                      tree_aes_rsp;
  logic                          tree_meta_valid;
  meta_req_t                     tree_meta_req;
  logic                          tree_meta_ready;
  logic                          tree_meta_ack_valid;

  ime_recover_lines #(
      .Cfg(Cfg)
  ) u_lines (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .format_i           (format_i),
      .region_log2_i      (ctl_i.region_log2),
      .generation_i       (generation_i),
      .stop_loss_i        (stop_loss_i),
      .halt_i             (halt),
      .done_o             (lines_done),
      .busy_o             (lines_busy),
      .fault_valid_o      (lines_fault_valid),
      .fault_o            (lines_fault),
      .block_valid_o      (lines_block_valid),
      .block_index_o      (lines_block_index),
      .block_data_o       (lines_block_data),
      .block_ready_i      (tree_block_ready && !format_q),
      .aes_valid_o        (lines_aes_valid),
      .aes_req_o          (lines_aes_req),
      .aes_ready_i        (lines_aes_ready),
      .aes_rsp_valid_i    (lines_aes_rsp_valid),
      .aes_rsp_i          (aes_rsp_i),
      .ghash_valid_o      (ghash_valid_o),
      .ghash_req_o        (ghash_req_o),
      .ghash_ready_i      (ghash_ready_i),
      .ghash_rsp_valid_i  (ghash_rsp_valid_i),
      .ghash_rsp_i        (ghash_rsp_i),
      .data_rd_valid_o    (data_rd_valid_o),
      .data_rd_req_o      (data_rd_req_o),
      .data_rd_ready_i    (data_rd_ready_i),
      .data_rd_rsp_valid_i(data_rd_rsp_valid_i),
      .data_rd_rsp_i      (data_rd_rsp_i),
      .data_wr_valid_o    (data_wr_valid_o),
      .data_wr_req_o      (data_wr_req_o),
      .data_wr_ready_i    (data_wr_ready_i),
      .data_wr_rsp_valid_i(data_wr_rsp_valid_i),
      .data_wr_rsp_i      (data_wr_rsp_i),
      .meta_valid_o       (lines_meta_valid),
      .meta_req_o         (lines_meta_req),
      .meta_ready_i       (lines_meta_ready),
      .meta_rsp_valid_i   (lines_meta_rsp_valid),
      .meta_rsp_i         (meta_rsp_i)
  );

  // Format blocks carry the generation in the major and zero minors
  logic       [BlockIdxWidth-1:0] format_block_q;
  logic       [BlockIdxWidth-1:0] block_count;
  ctr_block_t                     format_ctr;

  assign block_count = BlockIdxWidth'(1) << (ctl_i.region_log2 - 6'd12);

  always_comb begin
    format_ctr       = '0;
    format_ctr.major = {generation_i, 33'd0};
  end

  assign tree_block_valid = format_q ? (running_q && !halt && format_block_q != block_count)
                                     : lines_block_valid;
  assign tree_block_index = format_q ? format_block_q : lines_block_index;
  assign tree_block_data = format_q ? LineWidth'(format_ctr) : lines_block_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      format_block_q <= '0;
    end else if (start_i) begin
      format_block_q <= '0;
    end else if (format_q && tree_block_valid && tree_block_ready) begin
      format_block_q <= format_block_q + 1'b1;
    end
  end

  ime_recover_tree #(
      .Cfg(Cfg)
  ) u_tree (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .region_log2_i   (ctl_i.region_log2),
      .halt_i          (halt),
      .done_o          (tree_done),
      .root_valid_o    (tree_root_valid),
      .root_o          (tree_root),
      .busy_o          (tree_busy),
      .fault_valid_o   (tree_fault_valid),
      .fault_o         (tree_fault),
      .block_valid_i   (tree_block_valid),
      .block_index_i   (tree_block_index),
      .block_data_i    (tree_block_data),
      .block_ready_o   (tree_block_ready),
      .aes_valid_o     (tree_aes_valid),
      .aes_req_o       (tree_aes_req),
      .aes_ready_i     (tree_aes_ready),
      .aes_rsp_valid_i (tree_aes_rsp_valid),
      .aes_rsp_i       (tree_aes_rsp),
      .meta_valid_o    (tree_meta_valid),
      .meta_req_o      (tree_meta_req),
      .meta_ready_i    (tree_meta_ready),
      .meta_ack_valid_i(tree_meta_ack_valid),
      .meta_ack_i      (meta_rsp_i)
  );

  // ---------------------------------------------------------------------------------------
  // Shared ports, a request that was offered stays chosen until it is taken
  // ---------------------------------------------------------------------------------------

  logic aes_hold_q;
  logic aes_tree_q;
  logic aes_last_tree_q;
  logic aes_pick_tree;
  logic meta_hold_q;
  logic meta_tree_q;
  logic meta_last_tree_q;
  logic meta_pick_tree;

  assign aes_pick_tree = aes_hold_q ? aes_tree_q :
                         (tree_aes_valid && (!lines_aes_valid || !aes_last_tree_q));
  assign aes_valid_o = aes_pick_tree ? tree_aes_valid : lines_aes_valid;
  assign aes_req_o = aes_pick_tree ? tree_aes_req : lines_aes_req;
  assign tree_aes_ready = aes_ready_i && aes_pick_tree;
  assign lines_aes_ready = aes_ready_i && !aes_pick_tree;

  assign meta_pick_tree = meta_hold_q ? meta_tree_q :
                          (tree_meta_valid && (!lines_meta_valid || !meta_last_tree_q));
  assign meta_valid_o = meta_pick_tree ? tree_meta_valid : lines_meta_valid;
  assign meta_req_o = meta_pick_tree ? tree_meta_req : lines_meta_req;
  assign tree_meta_ready = meta_ready_i && meta_pick_tree;
  assign lines_meta_ready = meta_ready_i && !meta_pick_tree;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aes_hold_q       <= 1'b0;
      aes_tree_q       <= 1'b0;
      aes_last_tree_q  <= 1'b0;
      meta_hold_q      <= 1'b0;
      meta_tree_q      <= 1'b0;
      meta_last_tree_q <= 1'b0;
    end else begin
      aes_hold_q  <= aes_valid_o && !aes_ready_i;
      aes_tree_q  <= aes_pick_tree;
      meta_hold_q <= meta_valid_o && !meta_ready_i;
      meta_tree_q <= meta_pick_tree;
      if (aes_valid_o && aes_ready_i) aes_last_tree_q <= aes_pick_tree;
      if (meta_valid_o && meta_ready_i) meta_last_tree_q <= meta_pick_tree;
    end
  end

  // CMAC results have the top tag bit and come back at most one a cycle
  always_comb begin
    tree_aes_rsp_valid = 1'b0;
    tree_aes_rsp       = aes_rsp_i[0];
    for (int p = 0; p < Pipes; p++) begin
      lines_aes_rsp_valid[p] = aes_rsp_valid_i[p] && !aes_rsp_i[p].tag[AesTagWidth-1];
      if (aes_rsp_valid_i[p] && aes_rsp_i[p].tag[AesTagWidth-1]) begin
        tree_aes_rsp_valid = 1'b1;
        tree_aes_rsp       = aes_rsp_i[p];
      end
    end
  end

  assign lines_meta_rsp_valid = meta_rsp_valid_i && !meta_rsp_i.write;
  assign tree_meta_ack_valid  = meta_rsp_valid_i && meta_rsp_i.write;

  // ---------------------------------------------------------------------------------------
  // Outcome
  // ---------------------------------------------------------------------------------------

  logic root_mismatch;

  assign both_done = (lines_done_q || lines_done) && (tree_done_q || tree_done);
  assign busy_o = running_q || lines_busy || tree_busy;
  assign root_mismatch = !format_q && (tree_root != root_expect_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      format_q      <= 1'b0;
      failed_q      <= 1'b0;
      lines_done_q  <= 1'b0;
      tree_done_q   <= 1'b0;
      root_ok_q     <= 1'b0;
      root_q        <= '0;
      done_o        <= 1'b0;
      ok_o          <= 1'b0;
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      done_o        <= 1'b0;
      fault_valid_o <= 1'b0;
      if (start_i) begin
        running_q    <= 1'b1;
        format_q     <= format_i;
        failed_q     <= 1'b0;
        lines_done_q <= 1'b0;
        tree_done_q  <= 1'b0;
        root_ok_q    <= 1'b0;
      end else if (running_q) begin
        if (lines_done) lines_done_q <= 1'b1;
        if (tree_done) tree_done_q <= 1'b1;
        if (tree_root_valid) begin
          root_ok_q <= 1'b1;
          root_q    <= tree_root;
        end

        // One report a cycle, the first failure stops the sweep
        if (lines_fault_valid) begin
          fault_valid_o <= 1'b1;
          fault_o       <= lines_fault;
          if (lines_fault.kind != FaultMemError) failed_q <= 1'b1;
        end else if (tree_fault_valid) begin
          fault_valid_o <= 1'b1;
          fault_o       <= tree_fault;
          failed_q      <= 1'b1;
        end else if (tree_root_valid && root_mismatch && !failed_q) begin
          fault_valid_o <= 1'b1;
          fault_o       <= '{kind: FaultRoot, level: RootLevel, index: '0};
          failed_q      <= 1'b1;
        end

        if (both_done && !lines_fault_valid && !tree_fault_valid && !tree_root_valid) begin
          running_q <= 1'b0;
          done_o    <= 1'b1;
          ok_o      <= root_ok_q && !halt;
        end
      end
    end
  end

  assign root_o = root_q;

`ifndef SYNTHESIS
  aes_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_valid_o && !aes_ready_i |=> aes_valid_o && $stable(
      aes_req_o
  ))
  else $error("ime_recover AES request changed before it was taken");

  meta_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meta_valid_o && !meta_ready_i |=> meta_valid_o && $stable(
      meta_req_o
  ))
  else $error("ime_recover metadata request changed before it was taken");

  one_tree_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      aes_rsp_valid_i & ~lines_aes_rsp_valid
  ) <= 1)
  else $error("ime_recover two CMAC results in one cycle");

  done_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !running_q)
  else $error("ime_recover reported done while still running");
`endif

endmodule
