// The metadata path at the formal size: ime_ctr_cache, both tree levels, ime_pverify and
// ime_root wired as in ime_top. Line requests are free within their protocol, and memory and
// hash answers come for outstanding requests in any order and after any delay. Fetched data
// is free, so memory may be tampered, and a hash is the parity of its message under a free
// mask, which is equal for equal messages.

module fv_meta_path
  import ime_pkg::*;
#(
    // Cycles within which an outstanding request must get an answer once the drain has
    // started, zero for no limit
    parameter int unsigned Latency = 0,
    parameter int unsigned DrainBound = 1024,
    // Level 0 is the counter cache, or with FreeChains a source of chains held to its protocol
    parameter bit FreeChains = 1'b0,
    localparam ime_cfg_t Cfg = CfgFormal,
    localparam int unsigned Levels = Cfg.tree_levels,
    localparam int unsigned Units = Levels + 1,
    localparam int unsigned PinCountWidth = $clog2(Cfg.upd_credits + 1)
) (
    input logic                             clk_i,
    input logic       [              3:0]   stop_loss_i,
    input logic                             drain_i,
    input logic                             req_valid_i,
    input line_op_e                         req_op_i,
    input logic                             req_slot_i,
    input logic       [              1:0]   req_block_i,
    input logic                             req_offset_i,
    input logic                             ctr_ready_i,
    input logic       [        Units-1:0]   meta_ready_i,
    input logic       [        Units-1:0]   meta_rsp_valid_i,
    input logic       [Units-1:0][     3:0] meta_rsp_key_i,
    input logic       [Units-1:0][     6:0] meta_rsp_data_i,
    input logic       [        Units-1:0]   meta_rsp_error_i,
    input logic       [        Units-1:0]   hash_ready_i,
    input logic       [        Units-1:0]   hash_rsp_valid_i,
    input logic       [Units-1:0][     3:0] hash_rsp_key_i,
    input logic                             overflow_ready_i,
    input logic                             reenc_done_valid_i,
    input logic                             reenc_done_ok_i,
    input logic                             src_valid_i,
    input chain_op_e                        src_op_i,
    input logic       [              2:0]   src_child_i,
    input logic                             src_entry_i,
    input logic                             src_hash_i
);

  logic rst_ni;

  ime_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  // Hash mask, a free constant
  logic [CmacMsgWidth-1:0] mask;

  always_ff @(posedge clk_i) mask <= mask;

  // Requests over lines 0 and 1 of pages 0 to 3
  line_req_t req;
  ctl_t      ctl;

  always_comb begin
    req           = '0;
    req.op        = req_op_i;
    req.slot      = SlotWidth'(req_slot_i);
    req.line      = {(LineIdxWidth - PageOffsetWidth - 2)'(0), req_block_i,
                     (PageOffsetWidth - 1)'(0), req_offset_i};
    ctl           = '0;
    ctl.stop_loss = stop_loss_i;
  end

  // Units, numbered by level, with the root as level H+1
  logic        [    Units-1:0] meta_valid;
  meta_req_t   [    Units-1:0] meta_req;
  meta_rsp_t   [    Units-1:0] meta_rsp;
  logic        [    Units-1:0] hash_valid;
  aes_req_t    [    Units-1:0] hash_req;
  aes_rsp_t    [    Units-1:0] hash_rsp;
  logic        [   Levels+1:0] chain_valid;
  chain_msg_t  [   Levels+1:0] chain;
  logic        [   Levels+1:0] chain_ready;
  logic        [PinCountWidth-1:0] chain_pins;
  logic        [   Levels+0:0] check_valid;
  check_rec_t  [   Levels+0:0] check;
  logic        [   Levels+0:0] check_bad;
  logic        [   Levels+0:0] expect_valid;
  expect_rec_t [   Levels+0:0] expect_rec;
  logic        [   Levels+0:0] due_valid;
  logic        [   Levels+0:0][SeqWidth-1:0] due_seq;
  logic        [   Levels+1:0] end_valid;
  end_rec_t    [   Levels+1:0] end_rec;
  logic                        release_valid;
  release_t                    release_msg;
  logic        [ SeqWidth-1:0] head_seq;
  logic                        verify_fail;
  logic                        verify_fault_valid;
  fault_t                      verify_fault;
  logic                        verify_fault_pending;
  logic                        verify_lock;
  logic        [   Levels-1:0] level_fault_valid;
  fault_t      [   Levels-1:0] level_fault;
  logic                        ctr_fault_valid;
  fault_t                      ctr_fault;
  logic                        root_fault_valid;
  fault_t                      root_fault;

  // Faults lock the region one cycle later, as in the register block
  logic fault_lock_q;
  logic lock;
  logic any_fault;

  always_comb begin
    any_fault = (ctr_fault_valid && ctr_fault.kind != FaultMemError) ||
                (root_fault_valid && root_fault.kind != FaultMemError) ||
                (verify_fault_valid && verify_fault.kind != FaultMemError);
    for (int k = 0; k < Levels; k++) begin
      if (level_fault_valid[k] && level_fault[k].kind != FaultMemError) any_fault = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fault_lock_q <= 1'b0;
    else if (any_fault) fault_lock_q <= 1'b1;
  end

  assign lock = fault_lock_q || verify_lock;

  // Level 0
  logic                     req_ready;
  logic                     ctr_valid;
  line_ctr_t                ctr;
  logic                     probe_valid;
  logic [BlockIdxWidth-1:0] probe_node;
  logic                     probe_ready;
  logic                     probe_rsp_valid;
  logic                     probe_on_chip;
  logic                     overflow_valid;
  logic [BlockIdxWidth-1:0] overflow_block;
  logic [   MajorWidth-1:0] overflow_major;
  ctr_block_t               overflow_ctr;
  logic                     reenc_done_ready;
  logic                     write_answer_valid;
  logic [    SlotWidth-1:0] write_answer_slot;
  logic [              3:0] stop_loss_bound;
  logic                     flush_done;
  logic                     inc_pending;
  logic                     chains_live;
  logic                     ctr_idle;

  if (!FreeChains) begin : g_cache
    ime_ctr_cache #(
        .Cfg(Cfg)
    ) u_ctr_cache (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .ctl_i               (ctl),
        .lock_i              (lock),
        .fault_pending_i     (verify_fault_pending),
        .drain_i             (drain_i),
        .writes_open_i       (1'b1),
        .inc_pending_o       (inc_pending),
        .req_valid_i         (req_valid_i),
        .req_i               (req),
        .req_ready_o         (req_ready),
        .ctr_valid_o         (ctr_valid),
        .ctr_o               (ctr),
        .ctr_ready_i         (ctr_ready_i),
        .meta_valid_o        (meta_valid[0]),
        .meta_req_o          (meta_req[0]),
        .meta_ready_i        (meta_ready_i[0]),
        .meta_rsp_valid_i    (meta_rsp_valid_i[0]),
        .meta_rsp_i          (meta_rsp[0]),
        .hash_valid_o        (hash_valid[0]),
        .hash_req_o          (hash_req[0]),
        .hash_ready_i        (hash_ready_i[0]),
        .hash_rsp_valid_i    (hash_rsp_valid_i[0]),
        .hash_rsp_i          (hash_rsp[0]),
        .chain_valid_o       (chain_valid[0]),
        .chain_o             (chain[0]),
        .chain_pins_o        (chain_pins),
        .chain_ready_i       (chain_ready[0]),
        .check_valid_o       (check_valid[0]),
        .check_o             (check[0]),
        .check_ready_i       (1'b1),
        .release_valid_i     (release_valid),
        .release_i           (release_msg),
        .end_valid_i         (end_valid[Levels+1:1]),
        .end_i               (end_rec[Levels+1:1]),
        .probe_valid_o       (probe_valid),
        .probe_node_o        (probe_node),
        .probe_ready_i       (probe_ready),
        .probe_rsp_valid_i   (probe_rsp_valid),
        .probe_on_chip_i     (probe_on_chip),
        .overflow_valid_o    (overflow_valid),
        .overflow_block_o    (overflow_block),
        .overflow_major_o    (overflow_major),
        .overflow_ctr_o      (overflow_ctr),
        .overflow_ready_i    (overflow_ready_i),
        .reenc_done_valid_i  (reenc_done_valid_i),
        .reenc_done_ready_o  (reenc_done_ready),
        .reenc_done_ok_i     (reenc_done_ok_i),
        .write_answer_valid_o(write_answer_valid),
        .write_answer_slot_o (write_answer_slot),
        .stop_loss_bound_o   (stop_loss_bound),
        .flush_i             (1'b0),
        .flush_done_o        (flush_done),
        .chains_live_o       (chains_live),
        .chain_pending_o     (),
        .meta_idle_o         (),
        .idle_o              (ctr_idle),
        .fault_valid_o       (ctr_fault_valid),
        .fault_o             (ctr_fault)
    );
  end else begin : g_source
    // Consecutive seqs, no more chains live than the verifier's window, a VERI with its
    // check record, and nothing new once the drain has started
    localparam int unsigned Window = 1 << $clog2(Cfg.upd_credits + Cfg.ctr_mshrs);

    logic [SeqWidth-1:0] next_seq;
    logic [  Window-1:0] live;
    logic                held_q;
    chain_msg_t          last_q;
    logic                take;

    assign take = chain_valid[0] && chain_ready[0];

    chain_msg_t src_chain;
    check_rec_t src_check;

    always_comb begin
      src_chain               = '0;
      src_chain.op            = src_op_i;
      src_chain.child_fetched = (src_op_i == ChainVeri);
      src_chain.seq           = next_seq;
      src_chain.index         = BlockIdxWidth'({src_child_i[2:1], 2'b00, src_child_i[0]});
      src_chain.entry         = EntryWidth'(src_entry_i);
      src_check               = '0;
      src_check.seq           = next_seq;
      src_check.index         = src_chain.index;
      src_check.hash          = EntryWidth'(src_hash_i);
    end

    assign chain_valid[0] = src_valid_i;
    assign chain[0]       = src_chain;
    assign check_valid[0] = take && src_op_i == ChainVeri;
    assign check[0]       = src_check;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_seq <= '0;
        live     <= '0;
        held_q   <= 1'b0;
        last_q   <= '0;
      end else begin
        for (int e = 1; e <= Levels + 1; e++) begin
          if (end_valid[e]) live[$clog2(Window)'(end_rec[e].seq)] <= 1'b0;
        end
        if (take) begin
          live[$clog2(Window)'(next_seq)] <= 1'b1;
          next_seq <= next_seq + 1'b1;
        end
        held_q <= chain_valid[0] && !chain_ready[0];
        last_q <= chain[0];
      end
    end

    always_comb begin
      if (rst_ni) begin
        assume (!held_q || (chain_valid[0] && chain[0] == last_q));
        assume (!chain_valid[0] || held_q || (!drain_i && !live[$clog2(Window)'(next_seq)]));
      end
    end

    assign chain_pins         = '0;
    assign chains_live        = (live != '0);
    assign req_ready          = 1'b0;
    assign ctr_valid          = 1'b0;
    assign ctr                = '0;
    assign meta_valid[0]      = 1'b0;
    assign meta_req[0]        = '0;
    assign hash_valid[0]      = 1'b0;
    assign hash_req[0]        = '0;
    assign probe_valid        = 1'b0;
    assign probe_node         = '0;
    assign overflow_valid     = 1'b0;
    assign inc_pending        = 1'b0;
    assign stop_loss_bound    = 4'd1;
    assign ctr_fault_valid    = 1'b0;
    assign ctr_fault          = '0;
  end

  assign check_bad[0] = 1'b0;
  assign end_valid[0] = 1'b0;
  assign end_rec[0]   = '0;

  // Levels 1 and 2, level 1 answers the probe
  logic [Levels-1:0] level_flush_busy;
  logic [Levels-1:0] level_idle;
  logic              unused_probe;

  for (genvar k = 1; k <= Levels; k++) begin : g_level
    localparam int unsigned NodeBits = Cfg.region_log2_max - 12 - 3 * k;
    localparam int unsigned NodeWidth = (NodeBits > 0) ? NodeBits : 1;

    logic                 level_probe_ready;
    logic                 level_probe_rsp_valid;
    logic                 level_probe_on_chip;

    ime_tree_lvl #(
        .Cfg  (Cfg),
        .Level(k)
    ) u_level (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .chain_valid_i   (chain_valid[k-1]),
        .chain_i         (chain[k-1]),
        .chain_pins_i    ((k == 1) ? chain_pins : PinCountWidth'(0)),
        .chain_ready_o   (chain_ready[k-1]),
        .chain_valid_o   (chain_valid[k]),
        .chain_o         (chain[k]),
        .chain_ready_i   (chain_ready[k]),
        .meta_valid_o    (meta_valid[k]),
        .meta_req_o      (meta_req[k]),
        .meta_ready_i    (meta_ready_i[k]),
        .meta_rsp_valid_i(meta_rsp_valid_i[k]),
        .meta_rsp_i      (meta_rsp[k]),
        .hash_valid_o    (hash_valid[k]),
        .hash_req_o      (hash_req[k]),
        .hash_ready_i    (hash_ready_i[k]),
        .hash_rsp_valid_i(hash_rsp_valid_i[k]),
        .hash_rsp_i      (hash_rsp[k]),
        .due_valid_o     (due_valid[k-1]),
        .due_seq_o       (due_seq[k-1]),
        .check_valid_o   (check_valid[k]),
        .check_o         (check[k]),
        .check_bad_o     (check_bad[k]),
        .expect_valid_o  (expect_valid[k-1]),
        .expect_o        (expect_rec[k-1]),
        .end_valid_o     (end_valid[k]),
        .end_o           (end_rec[k]),
        .release_valid_i (release_valid),
        .release_i       (release_msg),
        .probe_valid_i   ((k == 1) ? probe_valid : 1'b0),
        .probe_node_i    ((k == 1) ? NodeWidth'(probe_node) : NodeWidth'(0)),
        .probe_ready_o   (level_probe_ready),
        .probe_valid_o   (level_probe_rsp_valid),
        .probe_on_chip_o (level_probe_on_chip),
        .flush_i         (1'b0),
        .flush_stop_i    (1'b0),
        .flush_busy_o    (level_flush_busy[k-1]),
        .idle_o          (level_idle[k-1]),
        .fault_valid_o   (level_fault_valid[k-1]),
        .fault_o         (level_fault[k-1])
    );

    if (k == 1) begin : g_probe
      assign probe_ready     = level_probe_ready;
      assign probe_rsp_valid = level_probe_rsp_valid;
      assign probe_on_chip   = level_probe_on_chip;
    end
  end

  assign unused_probe = ^{g_level[Levels].level_probe_ready, g_level[Levels].level_probe_rsp_valid,
                          g_level[Levels].level_probe_on_chip};

  // The root announces the pair of a fetched level-H node at intake
  assign due_valid[Levels] = chain_valid[Levels] && chain_ready[Levels] &&
                             chain[Levels].child_fetched;
  assign due_seq[Levels] = chain[Levels].seq;

  logic                       boot_done;
  logic                       boot_need_format;
  logic                       boot_config_err;
  logic                       boot_run;
  logic                       boot_recover;
  logic                       boot_open_fault;
  root_record_t               record;
  logic                       slots_read;
  logic [     EntryWidth-1:0] root;
  logic                       writes_open;
  logic                       commit_ready;
  nv_req_t                    nv_req;
  logic [GenerationWidth-1:0] generation;
  logic [               31:0] record_seq;
  logic                       root_busy;

  ime_root #(
      .Cfg(Cfg)
  ) u_root (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctl_i             (ctl),
      .start_i           (1'b0),
      .read_slots_i      (1'b0),
      .boot_done_o       (boot_done),
      .boot_need_format_o(boot_need_format),
      .boot_config_err_o (boot_config_err),
      .boot_run_o        (boot_run),
      .boot_recover_o    (boot_recover),
      .boot_open_fault_o (boot_open_fault),
      .record_o          (record),
      .slots_read_o      (slots_read),
      .chain_valid_i     (chain_valid[Levels]),
      .chain_i           (chain[Levels]),
      .chain_ready_o     (chain_ready[Levels]),
      .expect_valid_o    (expect_valid[Levels]),
      .expect_o          (expect_rec[Levels]),
      .expect_ready_i    (1'b1),
      .end_valid_o       (end_valid[Levels+1]),
      .end_o             (end_rec[Levels+1]),
      .end_ready_i       (1'b1),
      .release_valid_i   (release_valid),
      .release_i         (release_msg),
      .root_o            (root),
      .root_load_i       (1'b0),
      .root_value_i      ('0),
      .running_i         (1'b0),
      .lock_i            (lock),
      .meta_fail_i       (verify_lock),
      .inc_pending_i     (inc_pending),
      .writes_open_o     (writes_open),
      .quiet_i           (1'b0),
      .stop_loss_bound_i (stop_loss_bound),
      .commit_valid_i    (1'b0),
      .commit_state_i    (RecClosed),
      .commit_ready_o    (commit_ready),
      .nv_req_o          (nv_req),
      .nv_rsp_i          ('0),
      .generation_o      (generation),
      .record_seq_o      (record_seq),
      .busy_o            (root_busy),
      .fault_valid_o     (root_fault_valid),
      .fault_o           (root_fault)
  );

  ime_pverify #(
      .Cfg(Cfg)
  ) u_pverify (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .check_valid_i  (check_valid),
      .check_i        (check),
      .check_bad_i    (check_bad),
      .expect_valid_i (expect_valid),
      .expect_i       (expect_rec),
      .due_valid_i    (due_valid),
      .due_seq_i      (due_seq),
      .end_valid_i    (end_valid),
      .end_i          (end_rec),
      .release_valid_o(release_valid),
      .release_o      (release_msg),
      .head_seq_o     (head_seq),
      .fail_o         (verify_fail),
      .fault_valid_o  (verify_fault_valid),
      .fault_o        (verify_fault),
      .fault_pending_o(verify_fault_pending),
      .lock_o         (verify_lock)
  );

  // Memory and hash abstraction. Requests are open by a key of their tag until answered. A
  // hash answer carries the parity that its message had under the mask when it was taken.
  logic [Units-1:0][15:0] meta_open;
  logic [Units-1:0][15:0] hash_open;
  logic [Units-1:0][15:0] hash_value;
  logic [Units-1:0][ 3:0] meta_key;
  logic [Units-1:0][ 3:0] hash_key;
  logic [Units-1:0]       meta_take;
  logic [Units-1:0]       hash_take;

  always_comb begin
    for (int u = 0; u < Units; u++) begin
      meta_key[u]  = {meta_req[u].write, meta_req[u].tag[2:0]};
      hash_key[u]  = {hash_req[u].tag[AesTagWidth-1], hash_req[u].tag[2:0]};
      meta_take[u] = meta_valid[u] && meta_ready_i[u];
      hash_take[u] = hash_valid[u] && hash_ready_i[u];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_open  <= '0;
      hash_open  <= '0;
      hash_value <= '0;
    end else begin
      for (int u = 0; u < Units; u++) begin
        if (meta_rsp_valid_i[u]) meta_open[u][meta_rsp_key_i[u]] <= 1'b0;
        if (meta_take[u] && (u > 0 || !meta_req[u].write)) meta_open[u][meta_key[u]] <= 1'b1;
        if (hash_rsp_valid_i[u]) hash_open[u][hash_rsp_key_i[u]] <= 1'b0;
        if (hash_take[u]) begin
          hash_open[u][hash_key[u]]  <= 1'b1;
          hash_value[u][hash_key[u]] <= ^(hash_req[u].msg & mask);
        end
      end
    end
  end

  // A counter block carries a free major and free minors for the two lines in use, a node one
  // free bit in each of its first two entries and its last
  always_comb begin
    for (int u = 0; u < Units; u++) begin
      ctr_block_t block;
      tree_node_t node;

      block          = '0;
      block.major    = MajorWidth'(meta_rsp_data_i[u][0]);
      block.minor[0] = MaxMinorWidth'(meta_rsp_data_i[u][3:1]);
      block.minor[1] = MaxMinorWidth'(meta_rsp_data_i[u][6:4]);
      node           = '0;
      node[0]        = EntryWidth'(meta_rsp_data_i[u][0]);
      node[1]        = EntryWidth'(meta_rsp_data_i[u][1]);
      node[7]        = EntryWidth'(meta_rsp_data_i[u][2]);

      meta_rsp[u]       = '0;
      meta_rsp[u].write = meta_rsp_key_i[u][3];
      meta_rsp[u].tag   = MemTagWidth'(meta_rsp_key_i[u][2:0]);
      meta_rsp[u].data  = (u == 0) ? LineWidth'(block) : LineWidth'(node);
      meta_rsp[u].error = meta_rsp_error_i[u];

      hash_rsp[u]       = '0;
      hash_rsp[u].kind  = AesCmac;
      hash_rsp[u].tag   = {hash_rsp_key_i[u][3], (AesTagWidth - 4)'(0), hash_rsp_key_i[u][2:0]};
      hash_rsp[u].block = {hash_value[u][hash_rsp_key_i[u]], (BlockWidth - 1)'(0)};
    end
  end

  // Re-encryption answers its hand-off
  logic handed;
  logic req_held_q;
  logic drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed <= 1'b0;
    end else begin
      if (overflow_valid && overflow_ready_i) handed <= 1'b1;
      if (reenc_done_valid_i) handed <= 1'b0;
    end
  end

  ime_fv_host #(
      .Cfg(Cfg)
  ) u_host (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_valid_i (req_valid_i),
      .req_ready_i (req_ready),
      .req_i       (req),
      .ctr_valid_i (ctr_valid),
      .ctr_ready_i (ctr_ready_i),
      .ctr_i       (ctr),
      .stop_loss_i (stop_loss_i),
      .drain_i     (drain_i),
      .req_held_o  (req_held_q),
      .drain_held_o(drain_q)
  );

  always_comb begin
    if (rst_ni) begin
      assume (!reenc_done_valid_i || handed);
      for (int u = 0; u < Units; u++) begin
        assume (!meta_rsp_valid_i[u] || meta_open[u][meta_rsp_key_i[u]] ||
                (u == 0 && meta_rsp_key_i[u][3]));
        assume (!hash_rsp_valid_i[u] || hash_open[u][hash_rsp_key_i[u]]);
      end
    end
  end

  // In the drain no new line request arrives, and every port answers within Latency cycles
  if (Latency > 0) begin : g_latency
    logic [Units-1:0][7:0] meta_wait;
    logic [Units-1:0][7:0] hash_wait;
    logic [7:0]            ctr_wait;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_wait <= '0;
        hash_wait <= '0;
        ctr_wait  <= '0;
      end else begin
        for (int u = 0; u < Units; u++) begin
          meta_wait[u] <= (drain_i && (meta_open[u] != '0 || meta_valid[u]) &&
                           !meta_rsp_valid_i[u]) ? meta_wait[u] + 1'b1 : '0;
          hash_wait[u] <= (drain_i && (hash_open[u] != '0 || hash_valid[u]) &&
                           !hash_rsp_valid_i[u]) ? hash_wait[u] + 1'b1 : '0;
        end
        ctr_wait <= (drain_i && ctr_valid && !ctr_ready_i) ? ctr_wait + 1'b1 : '0;
      end
    end

    always_comb begin
      if (rst_ni) begin
        assume (!drain_i || !req_valid_i || req_held_q);
        assume (ctr_wait < 8'(Latency));
        for (int u = 0; u < Units; u++) begin
          assume (meta_wait[u] < 8'(Latency));
          assume (hash_wait[u] < 8'(Latency));
        end
      end
    end
  end

  ime_path_props #(
      .Bound(DrainBound)
  ) u_path_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .lock_i      (lock),
      .drain_i     (drain_i),
      .low_valid_i (chain_valid[0]),
      .low_ready_i (chain_ready[0]),
      .low_op_i    (chain[0].op),
      .low_seq_i   (chain[0].seq),
      .root_valid_i(chain_valid[Levels]),
      .root_ready_i(chain_ready[Levels]),
      .root_op_i   (chain[Levels].op),
      .root_seq_i  (chain[Levels].seq),
      .live_i      (chains_live)
  );

  // Cases the bounded tasks must reach: a level-1 node fetched, an UPD taken by the root, and
  // a drain that ends with no chain live after an UPD was sent
  logic upd_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) upd_sent <= 1'b0;
    else if (chain_valid[0] && chain_ready[0] && chain[0].op == ChainUpd) upd_sent <= 1'b1;
  end

  always_comb begin
    if (rst_ni) begin
      if (!FreeChains) begin
        cover (meta_take[1] && !meta_req[1].write);
      end else if (Latency == 0) begin
        cover (chain_valid[Levels] && chain_ready[Levels] && chain[Levels].op == ChainUpd);
      end else begin
        cover (drain_q && !chains_live && upd_sent);
      end
    end
  end

  // Tags fit the keys above
  always_comb begin
    if (rst_ni) begin
      for (int u = 0; u < Units; u++) begin
        assert (!meta_valid[u] || meta_req[u].tag[MemTagWidth-1:3] == '0);
        assert (!hash_valid[u] || hash_req[u].tag[AesTagWidth-2:3] == '0);
        assert (!meta_take[u] || (u == 0 && meta_req[u].write) ||
                                !meta_open[u][meta_key[u]]);
        assert (!hash_take[u] || !hash_open[u][hash_key[u]]);
      end
    end
  end

endmodule
