// Format and boot recovery over the configured region

// One sweep either formats the region or recovers it. The line side reads or pads the lines
// in order and hashes them, the trial side finds each recovered line's minor, and the tree
// side keeps the counter blocks, packs the found minors into them and builds the tree while
// later lines are still in flight. In format the blocks are known from the generation, so
// the tree is built alongside the line writes. A recovered root must equal the record's. A
// halt stops every side at its next request and waits for what is outstanding.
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

  localparam int unsigned LineSlots = (Pipes > 1) ? 64 : 32;
  localparam int unsigned BlockSlots = (Pipes > 1) ? Pipes : 2;
  localparam int unsigned SlotIdxWidth = $clog2(LineSlots);
  localparam int unsigned BlockSlotWidth = $clog2(BlockSlots);
  localparam logic [LevelWidth-1:0] RootLevel = LevelWidth'(Cfg.tree_levels + 1);

  logic running_q;
  logic format_q;
  logic failed_q;
  logic halt;
  logic stop;

  // Every side stops at its next request on a halt, a failure or the end of the sweep
  assign halt = halt_i || failed_q;
  assign stop = halt || !running_q;

  // Only the region size is used here. It is copied into a register of our own, because it
  // comes through the register block's decode and feeds the line count of both sides. The
  // region is written only while stopped, long before a sweep starts.
  logic unused_ctl;
  assign unused_ctl = ^{ctl_i.meta_base, ctl_i.stop_loss, ctl_i.idle_cycles};

  logic [5:0] region_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) region_log2_q <= '0;
    else region_log2_q <= ctl_i.region_log2;
  end

  // ---------------------------------------------------------------------------------------
  // Answers of the memory master, registered for the control. Line and block data go
  // straight into the RAMs in the cycle they arrive.
  // ---------------------------------------------------------------------------------------

  logic                      read_done_q;
  logic [  SlotIdxWidth-1:0] read_tag_q;
  logic                      write_done_q;
  logic [  SlotIdxWidth-1:0] write_tag_q;
  logic                      write_error_q;
  logic                      fill_done_q;
  logic [BlockSlotWidth-1:0] fill_tag_q;
  logic                      fill_error_q;
  logic                      ack_done_q;
  logic [    LevelWidth-1:0] ack_tag_q;
  logic                      ack_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q   <= 1'b0;
      read_tag_q    <= '0;
      write_done_q  <= 1'b0;
      write_tag_q   <= '0;
      write_error_q <= 1'b0;
      fill_done_q   <= 1'b0;
      fill_tag_q    <= '0;
      fill_error_q  <= 1'b0;
      ack_done_q    <= 1'b0;
      ack_tag_q     <= '0;
      ack_error_q   <= 1'b0;
    end else begin
      read_done_q   <= data_rd_rsp_valid_i;
      read_tag_q    <= SlotIdxWidth'(data_rd_rsp_i.tag);
      write_done_q  <= data_wr_rsp_valid_i;
      write_tag_q   <= SlotIdxWidth'(data_wr_rsp_i.tag);
      write_error_q <= data_wr_rsp_i.error;
      fill_done_q   <= meta_rsp_valid_i && !meta_rsp_i.write;
      fill_tag_q    <= BlockSlotWidth'(meta_rsp_i.tag);
      fill_error_q  <= meta_rsp_i.error;
      ack_done_q    <= meta_rsp_valid_i && meta_rsp_i.write;
      ack_tag_q     <= LevelWidth'(meta_rsp_i.tag);
      ack_error_q   <= meta_rsp_i.error;
    end
  end

  // CMAC results have the top tag bit and come back at most one a cycle
  logic [Pipes-1:0] lane_valid;
  logic             tree_rsp_valid;
  aes_rsp_t         tree_rsp;

  always_comb begin
    tree_rsp_valid = 1'b0;
    tree_rsp       = aes_rsp_i[0];
    for (int p = 0; p < Pipes; p++) begin
      lane_valid[p] = aes_rsp_valid_i[p] && !aes_rsp_i[p].tag[AesTagWidth-1];
      if (aes_rsp_valid_i[p] && aes_rsp_i[p].tag[AesTagWidth-1]) begin
        tree_rsp_valid = 1'b1;
        tree_rsp       = aes_rsp_i[p];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Line, trial and tree sides
  // ---------------------------------------------------------------------------------------

  logic                                         lines_finished;
  logic                                         lines_idle;
  logic                                         lines_fault_valid;
  fault_t                                       lines_fault;
  logic                                         trials_idle;
  logic     [                   SlotIdxWidth:0] trials_done;
  logic                                         trials_fault_valid;
  fault_t                                       trials_fault;
  logic                                         tree_finished;
  logic                                         tree_idle;
  logic                                         tree_fault_valid;
  fault_t                                       tree_fault;
  logic     [                   BlockSlots-1:0] slot_stored;
  logic     [  BlockSlots-1:0][MajorWidth-1:0]  slot_major;
  logic                                         minor_want;
  logic     [               BlockSlotWidth-1:0] minor_slot;
  logic                                         minor_take;
  logic                                         minor_hold;
  logic     [LinesPerPage-1:0][MaxMinorWidth-1:0] stored_minor;
  logic                                         tag_read;
  logic     [                    SlotIdxWidth-1:0] tag_row;
  logic     [                     TagWidth-1:0] tag_value;
  logic     [                        Pipes-1:0] found_valid;
  logic     [     Pipes-1:0][MaxMinorWidth-1:0] found_minor;
  logic                                         pads_valid;
  aes_req_t                                     pads_req;
  logic                                         pads_ready;
  logic                                         trial_valid;
  aes_req_t                                     trial_req;
  logic                                         trial_ready;
  logic                                         hash_valid;
  aes_req_t                                     hash_req;
  logic                                         hash_ready;

  ime_recover_lines #(
      .Cfg       (Cfg),
      .LineSlots (LineSlots),
      .BlockSlots(BlockSlots)
  ) u_lines (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .format_i           (format_i),
      .region_log2_i      (region_log2_q),
      .generation_i       (generation_i),
      .halt_i             (stop),
      .finished_o         (lines_finished),
      .idle_o             (lines_idle),
      .fault_valid_o      (lines_fault_valid),
      .fault_o            (lines_fault),
      .trials_done_i      (trials_done),
      .slot_stored_i      (slot_stored),
      .minor_want_o       (minor_want),
      .minor_slot_o       (minor_slot),
      .minor_take_i       (minor_take),
      .minor_hold_o       (minor_hold),
      .stored_minor_i     (stored_minor),
      .tag_read_o         (tag_read),
      .tag_row_o          (tag_row),
      .tag_i              (tag_value),
      .aes_valid_o        (pads_valid),
      .aes_req_o          (pads_req),
      .aes_ready_i        (pads_ready),
      .aes_rsp_valid_i    (lane_valid),
      .aes_rsp_i          (aes_rsp_i),
      .ghash_valid_o      (ghash_valid_o),
      .ghash_req_o        (ghash_req_o),
      .ghash_ready_i      (ghash_ready_i),
      .ghash_rsp_valid_i  (ghash_rsp_valid_i),
      .data_rd_valid_o    (data_rd_valid_o),
      .data_rd_req_o      (data_rd_req_o),
      .data_rd_ready_i    (data_rd_ready_i),
      .data_rd_rsp_valid_i(data_rd_rsp_valid_i),
      .data_rd_rsp_i      (data_rd_rsp_i),
      .read_done_i        (read_done_q),
      .read_done_tag_i    (read_tag_q),
      .data_wr_valid_o    (data_wr_valid_o),
      .data_wr_req_o      (data_wr_req_o),
      .data_wr_ready_i    (data_wr_ready_i),
      .write_done_i       (write_done_q),
      .write_done_tag_i   (write_tag_q),
      .write_done_error_i (write_error_q)
  );

  ime_recover_trials #(
      .Cfg       (Cfg),
      .LineSlots (LineSlots),
      .BlockSlots(BlockSlots)
  ) u_trials (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i),
      .format_i         (format_i),
      .stop_loss_i      (stop_loss_i),
      .halt_i           (stop),
      .idle_o           (trials_idle),
      .done_lines_o     (trials_done),
      .fault_valid_o    (trials_fault_valid),
      .fault_o          (trials_fault),
      .major_i          (slot_major),
      .ghash_rsp_valid_i(ghash_rsp_valid_i),
      .ghash_rsp_i      (ghash_rsp_i),
      .tag_read_i       (tag_read),
      .tag_row_i        (tag_row),
      .tag_o            (tag_value),
      .aes_valid_o      (trial_valid),
      .aes_req_o        (trial_req),
      .aes_ready_i      (trial_ready),
      .aes_rsp_valid_i  (lane_valid),
      .aes_rsp_i        (aes_rsp_i),
      .found_valid_o    (found_valid),
      .found_minor_o    (found_minor)
  );

  ime_recover_tree #(
      .Cfg       (Cfg),
      .BlockSlots(BlockSlots)
  ) u_tree (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .format_i        (format_i),
      .region_log2_i   (region_log2_q),
      .generation_i    (generation_i),
      .halt_i          (stop),
      .finished_o      (tree_finished),
      .idle_o          (tree_idle),
      .root_o          (root_o),
      .fault_valid_o   (tree_fault_valid),
      .fault_o         (tree_fault),
      .slot_stored_o   (slot_stored),
      .major_o         (slot_major),
      .minor_want_i    (minor_want),
      .minor_slot_i    (minor_slot),
      .minor_take_o    (minor_take),
      .minor_hold_i    (minor_hold),
      .stored_minor_o  (stored_minor),
      .found_valid_i   (found_valid),
      .found_minor_i   (found_minor),
      .aes_valid_o     (hash_valid),
      .aes_req_o       (hash_req),
      .aes_ready_i     (hash_ready),
      .aes_rsp_valid_i (tree_rsp_valid),
      .aes_rsp_i       (tree_rsp),
      .meta_valid_o    (meta_valid_o),
      .meta_req_o      (meta_req_o),
      .meta_ready_i    (meta_ready_i),
      .meta_rsp_valid_i(meta_rsp_valid_i),
      .meta_rsp_i      (meta_rsp_i),
      .fill_done_i     (fill_done_q),
      .fill_tag_i      (fill_tag_q),
      .fill_error_i    (fill_error_q),
      .ack_done_i      (ack_done_q),
      .ack_tag_i       (ack_tag_q),
      .ack_error_i     (ack_error_q)
  );

  // ---------------------------------------------------------------------------------------
  // AES port, a request that was offered stays chosen until it is taken
  // ---------------------------------------------------------------------------------------

  // Pads and trials never run in one sweep. Only a hash carries a message above its first
  // block, and the other requests send zeros there.
  logic     sweep_valid;
  aes_req_t sweep_req;
  logic     aes_hold_q;
  logic     aes_tree_q;
  logic     aes_last_tree_q;
  logic     pick_tree;

  assign sweep_valid = format_q ? pads_valid : trial_valid;
  assign sweep_req   = format_q ? pads_req : trial_req;
  assign pick_tree   = aes_hold_q ? aes_tree_q : (hash_valid && (!sweep_valid || !aes_last_tree_q));

  always_comb begin
    aes_req_o      = pick_tree ? hash_req : sweep_req;
    aes_req_o.msg  = {
      pick_tree ? hash_req.msg[CmacMsgWidth-1:BlockWidth] : '0,
      pick_tree ? hash_req.msg[BlockWidth-1:0] : sweep_req.msg[BlockWidth-1:0]
    };
  end

  assign aes_valid_o = pick_tree ? hash_valid : sweep_valid;
  assign hash_ready  = aes_ready_i && pick_tree;
  assign pads_ready  = aes_ready_i && !pick_tree && format_q;
  assign trial_ready = aes_ready_i && !pick_tree && !format_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aes_hold_q      <= 1'b0;
      aes_tree_q      <= 1'b0;
      aes_last_tree_q <= 1'b0;
    end else begin
      aes_hold_q <= aes_valid_o && !aes_ready_i;
      aes_tree_q <= pick_tree;
      if (aes_valid_o && aes_ready_i) aes_last_tree_q <= pick_tree;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outcome
  // ---------------------------------------------------------------------------------------

  logic all_idle;
  logic complete;
  logic root_mismatch;

  assign all_idle = lines_idle && trials_idle && tree_idle;
  assign complete = lines_finished && tree_finished && all_idle;
  assign busy_o = running_q || !all_idle;
  assign root_mismatch = !format_q && (root_o != root_expect_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q     <= 1'b0;
      format_q      <= 1'b0;
      failed_q      <= 1'b0;
      done_o        <= 1'b0;
      ok_o          <= 1'b0;
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      done_o        <= 1'b0;
      fault_valid_o <= 1'b0;
      if (start_i) begin
        running_q <= 1'b1;
        format_q  <= format_i;
        failed_q  <= 1'b0;
      end else if (running_q) begin
        // One report a cycle, the first failure stops the sweep
        if (lines_fault_valid) begin
          fault_valid_o <= 1'b1;
          fault_o       <= lines_fault;
          if (lines_fault.kind != FaultMemError) failed_q <= 1'b1;
        end else if (trials_fault_valid) begin
          fault_valid_o <= 1'b1;
          fault_o       <= trials_fault;
          failed_q      <= 1'b1;
        end else if (tree_fault_valid) begin
          fault_valid_o <= 1'b1;
          fault_o       <= tree_fault;
          failed_q      <= 1'b1;
        end

        // The CLOSED commit that follows waits for this, and so for every write's B
        if (complete && !halt && !lines_fault_valid && !trials_fault_valid && !tree_fault_valid) begin
          running_q <= 1'b0;
          done_o    <= 1'b1;
          ok_o      <= !root_mismatch;
          if (root_mismatch) begin
            fault_valid_o <= 1'b1;
            fault_o       <= '{kind: FaultRoot, level: RootLevel, index: '0};
          end
        end else if (halt && all_idle && !lines_fault_valid && !trials_fault_valid &&
                     !tree_fault_valid) begin
          running_q <= 1'b0;
          done_o    <= 1'b1;
          ok_o      <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  aes_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_valid_o && !aes_ready_i |=> aes_valid_o && $stable(
      aes_req_o
  ))
  else $error("ime_recover AES request changed before it was taken");

  one_tree_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      aes_rsp_valid_i & ~lane_valid
  ) <= 1)
  else $error("ime_recover two CMAC results in one cycle");

  done_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !running_q)
  else $error("ime_recover reported done while still running");

  // The CLOSED commit follows done, so every block, node and line write must have its B
  writes_answered_at_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> all_idle)
  else $error("ime_recover ended with a write still unanswered");
`endif

endmodule
