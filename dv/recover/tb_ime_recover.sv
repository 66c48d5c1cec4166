// ime_recover with the AES pipelines, the GHASH array, the memory master and a memory model

// Bench code: blocking assignments in processes and loose integer widths on purpose
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PINCONNECTEMPTY */

module tb_ime_recover;
  import ime_pkg::*;
  import ime_tb_base_pkg::*;
  import ime_tb_pkg::ime_tb_crypto;
  import ime_tb_pkg::ime_tb_image;

  localparam int unsigned Pipes = Cfg.aes_pipes;
  localparam int unsigned Levels = Cfg.tree_levels;
  localparam int unsigned Region = 16;
  localparam int unsigned Blocks = 1 << (Region - 12);
  localparam addr_t MetaBase = addr_t'(64'd1 << (RegionLog2Max + 1));

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------------------

  ctl_t ctl;
  logic key_valid;
  key_sel_e key_sel;
  logic [KeyWidth-1:0] key;
  logic keys_ready;
  logic powers_ready;
  logic h_valid;
  logic [BlockWidth-1:0] h_value;

  logic start;
  logic format;
  logic [GenerationWidth-1:0] generation;
  logic [3:0] stop_loss;
  logic [EntryWidth-1:0] root_expect;
  logic halt;
  logic done;
  logic ok;
  logic [EntryWidth-1:0] root;
  logic busy;
  logic fault_valid;
  fault_t fault;

  logic aes_valid;
  aes_req_t aes_req;
  logic aes_ready;
  logic [Pipes-1:0] aes_rsp_valid;
  aes_rsp_t [Pipes-1:0] aes_rsp;
  logic ghash_valid;
  ghash_req_t ghash_req;
  logic ghash_ready;
  logic ghash_rsp_valid;
  ghash_rsp_t ghash_rsp;
  logic [0:0] data_rd_valid;
  data_rd_req_t [0:0] data_rd_req;
  logic [0:0] data_rd_ready;
  logic [0:0] data_rd_rsp_valid;
  data_rd_rsp_t [0:0] data_rd_rsp;
  logic [0:0] data_wr_valid;
  data_wr_req_t [0:0] data_wr_req;
  logic [0:0] data_wr_ready;
  logic [0:0] data_wr_rsp_valid;
  data_wr_rsp_t [0:0] data_wr_rsp;
  logic [0:0] meta_valid;
  meta_req_t [0:0] meta_req;
  logic [0:0] meta_ready;
  logic [0:0] mst_meta_valid;
  meta_req_t [0:0] mst_meta_req;
  logic [0:0] mst_meta_ready;
  logic [0:0] meta_rsp_valid;
  meta_rsp_t [0:0] meta_rsp;
  mem_req_t mem_req;
  mem_rsp_t mem_rsp;

  ime_recover #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ctl_i              (ctl),
      .start_i            (start),
      .format_i           (format),
      .generation_i       (generation),
      .stop_loss_i        (stop_loss),
      .root_expect_i      (root_expect),
      .halt_i             (halt),
      .done_o             (done),
      .ok_o               (ok),
      .root_o             (root),
      .busy_o             (busy),
      .fault_valid_o      (fault_valid),
      .fault_o            (fault),
      .aes_valid_o        (aes_valid),
      .aes_req_o          (aes_req),
      .aes_ready_i        (aes_ready),
      .aes_rsp_valid_i    (aes_rsp_valid),
      .aes_rsp_i          (aes_rsp),
      .ghash_valid_o      (ghash_valid),
      .ghash_req_o        (ghash_req),
      .ghash_ready_i      (ghash_ready),
      .ghash_rsp_valid_i  (ghash_rsp_valid),
      .ghash_rsp_i        (ghash_rsp),
      .data_rd_valid_o    (data_rd_valid[0]),
      .data_rd_req_o      (data_rd_req[0]),
      .data_rd_ready_i    (data_rd_ready[0]),
      .data_rd_rsp_valid_i(data_rd_rsp_valid[0]),
      .data_rd_rsp_i      (data_rd_rsp[0]),
      .data_wr_valid_o    (data_wr_valid[0]),
      .data_wr_req_o      (data_wr_req[0]),
      .data_wr_ready_i    (data_wr_ready[0]),
      .data_wr_rsp_valid_i(data_wr_rsp_valid[0]),
      .data_wr_rsp_i      (data_wr_rsp[0]),
      .meta_valid_o       (meta_valid[0]),
      .meta_req_o         (meta_req[0]),
      .meta_ready_i       (meta_ready[0]),
      .meta_rsp_valid_i   (meta_rsp_valid[0]),
      .meta_rsp_i         (meta_rsp[0])
  );

  ime_aes #(
      .Cfg         (Cfg),
      .NumHashPorts(1)
  ) u_aes (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .key_valid_i        (key_valid),
      .key_sel_i          (key_sel),
      .key_i              (key),
      .data_key_loaded_o  (),
      .tree_key_loaded_o  (),
      .keys_ready_o       (keys_ready),
      .h_valid_o          (h_valid),
      .h_o                (h_value),
      .rd_pad_valid_i     (1'b0),
      .rd_pad_req_i       ('0),
      .rd_pad_ready_o     (),
      .rd_pad_rsp_valid_o (),
      .rd_pad_rsp_o       (),
      .wr_pad_valid_i     (1'b0),
      .wr_pad_req_i       ('0),
      .wr_pad_ready_o     (),
      .wr_pad_rsp_valid_o (),
      .wr_pad_rsp_o       (),
      .reenc_valid_i      (1'b0),
      .reenc_req_i        ('0),
      .reenc_ready_o      (),
      .reenc_rsp_valid_o  (),
      .reenc_rsp_o        (),
      .recover_valid_i    (aes_valid),
      .recover_req_i      (aes_req),
      .recover_ready_o    (aes_ready),
      .recover_rsp_valid_o(aes_rsp_valid),
      .recover_rsp_o      (aes_rsp),
      .hash_valid_i       (1'b0),
      .hash_req_i         ('0),
      .hash_ready_o       (),
      .hash_rsp_valid_o   (),
      .hash_rsp_o         ()
  );

  ime_ghash #(
      .Cfg(Cfg)
  ) u_ghash (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .h_valid_i      (h_valid),
      .h_i            (h_value),
      .powers_ready_o (powers_ready),
      .rd_beat_valid_i(1'b0),
      .rd_beat_i      ('0),
      .rd_rsp_valid_o (),
      .rd_rsp_o       (),
      .wr_req_valid_i (1'b0),
      .wr_req_ready_o (),
      .wr_req_i       ('0),
      .wr_rsp_valid_o (),
      .wr_rsp_o       (),
      .rec_req_valid_i(ghash_valid),
      .rec_req_ready_o(ghash_ready),
      .rec_req_i      (ghash_req),
      .rec_rsp_valid_o(ghash_rsp_valid),
      .rec_rsp_o      (ghash_rsp)
  );

  ime_mem_mst #(
      .Cfg         (Cfg),
      .mem_req_t   (mem_req_t),
      .mem_rsp_t   (mem_rsp_t),
      .NumDataPorts(1),
      .NumMetaPorts(1)
  ) u_mem_mst (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ctl_i              (ctl),
      .data_rd_valid_i    (data_rd_valid),
      .data_rd_req_i      (data_rd_req),
      .data_rd_ready_o    (data_rd_ready),
      .data_rd_rsp_valid_o(data_rd_rsp_valid),
      .data_rd_rsp_o      (data_rd_rsp),
      .data_wr_valid_i    (data_wr_valid),
      .data_wr_req_i      (data_wr_req),
      .data_wr_ready_o    (data_wr_ready),
      .data_wr_rsp_valid_o(data_wr_rsp_valid),
      .data_wr_rsp_o      (data_wr_rsp),
      .meta_valid_i       (mst_meta_valid),
      .meta_req_i         (mst_meta_req),
      .meta_ready_o       (mst_meta_ready),
      .meta_rsp_valid_o   (meta_rsp_valid),
      .meta_rsp_o         (meta_rsp),
      .mem_req_o          (mem_req),
      .mem_rsp_i          (mem_rsp),
      .idle_o             (),
      .writes_idle_o      (),
      .meta_writes_idle_o ()
  );

  ime_mem_model #(
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t),
      .DataWidth(Cfg.data_width)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------------------

  ime_tb_crypto crypto;
  ctr_block_t stored_ctr[Blocks];
  ctr_block_t true_ctr[Blocks];
  line_t expected_nodes[logic [63:0]];
  int unsigned passed;
  int unsigned failed;
  int unsigned errors;
  fault_t faults_seen[$];
  // Metadata port stalls. Below 100 percent a one-entry slice that opens at random stands
  // between the sweep and the memory master, so the sweep sees its requests refused.
  int unsigned     meta_open_pct = 100;
  logic            meta_open;
  logic            slice_full;
  meta_req_t       slice_req;

  always @(posedge clk) meta_open <= ($urandom % 100) < meta_open_pct;

  always_comb begin
    if (meta_open_pct >= 100) begin
      mst_meta_valid = meta_valid;
      mst_meta_req   = meta_req;
      meta_ready     = mst_meta_ready;
    end else begin
      mst_meta_valid[0] = slice_full;
      mst_meta_req[0]   = slice_req;
      meta_ready[0]     = !slice_full && meta_open;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_full <= 1'b0;
    end else begin
      if (mst_meta_valid[0] && mst_meta_ready[0]) slice_full <= 1'b0;
      if (meta_open_pct < 100 && meta_valid[0] && meta_ready[0]) begin
        slice_full <= 1'b1;
        slice_req  <= meta_req[0];
      end
    end
  end

  longint unsigned data_writes;
  longint unsigned meta_writes;
  longint unsigned writes_at_done;
  longint unsigned meta_refused;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && fault_valid) faults_seen.push_back(fault);
    if (rst_n && data_wr_valid[0] && data_wr_ready[0]) data_writes++;
    if (rst_n && meta_valid[0] && meta_ready[0] && meta_req[0].write) meta_writes++;
    if (rst_n && meta_valid[0] && !meta_ready[0]) meta_refused++;
  end

  function automatic void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic addr_t meta_addr(int unsigned level, logic [63:0] index);
    return ime_tb_image::meta_addr(MetaBase, level, index);
  endfunction

  function automatic logic [63:0] level_limit(int unsigned level);
    if (Region <= 12 + 3 * level) return 1;
    return 64'd1 << (Region - 12 - 3 * level);
  endfunction

  // Tree folded over the given counter blocks, nodes kept for the memory check
  function automatic logic [63:0] fold(ctr_block_t blocks[Blocks]);
    line_t below[$];
    line_t above[$];
    expected_nodes.delete();
    foreach (blocks[b]) below.push_back(line_t'(blocks[b]));
    for (int unsigned level = 1; level <= Levels; level++) begin
      above.delete();
      for (longint unsigned n = 0; n < level_limit(level); n++) begin
        tree_node_t node = '0;
        for (int unsigned j = 0; j < 8; j++) begin
          longint unsigned child = 8 * n + j;
          if (child < below.size()) node[j] = crypto.entry(level - 1, child, below[child]);
        end
        above.push_back(line_t'(node));
        expected_nodes[{8'(level), 56'(n)}] = line_t'(node);
      end
      below = above;
    end
    return crypto.entry(Levels, 0, below[0]);
  endfunction

  function automatic void check_tree_memory();
    foreach (expected_nodes[key]) begin
      addr_t addr = meta_addr(key[63:56], key[55:0]);
      if (u_mem.peek(addr) !== expected_nodes[key]) begin
        error($sformatf("level-%0d node %0d in memory differs from the model", key[63:56], key[55:0]
              ));
      end
    end
  endfunction

  function automatic void check_counters(ctr_block_t blocks[Blocks]);
    foreach (blocks[b]) begin
      if (u_mem.peek(meta_addr(0, b)) !== line_t'(blocks[b])) begin
        error($sformatf("counter block %0d in memory differs from the model", b));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------------------

  task automatic reset_all();
    rst_n = 1'b0;
    start = 1'b0;
    halt = 1'b0;
    key_valid = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    foreach (crypto.data_key[i]) key[i] = crypto.data_key[i];
    key_sel   = KeyData;
    key_valid = 1'b1;
    @(posedge clk);
    key = crypto.tree_key;
    key_sel = KeyTree;
    @(posedge clk);
    key_valid = 1'b0;
    while (!(keys_ready && powers_ready)) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  function automatic void dump_state();
    $display("  lines: issued %0d hashed %0d written %0d answers %0d idle %0d, arrived %b",
             u_dut.u_lines.issue_q, u_dut.u_lines.hash_q, u_dut.u_lines.write_q,
             u_dut.u_lines.answer_q, u_dut.lines_idle, u_dut.u_lines.arrived_q);
    $display("  trials: answers %0d fetched %0d trial line %0d done %0d idle %0d",
             u_dut.u_trials.answer_q, u_dut.u_trials.fetch_q, u_dut.u_trials.trial_q,
             u_dut.u_trials.done_q, u_dut.trials_idle);
    $display("  tree: slots %p next block %0d nodes %b got %p want %p job %0d hash %0d root %0d",
             u_dut.u_tree.slot_state_q, u_dut.u_tree.next_block_q, u_dut.u_tree.node_valid_q,
             u_dut.u_tree.node_got_q, u_dut.u_tree.node_want_q, u_dut.u_tree.job_valid_q,
             u_dut.u_tree.cmac_busy_q, u_dut.u_tree.root_done_q);
    $display("  data writes %0d meta writes %0d", data_writes, meta_writes);
  endfunction

  task automatic run_sweep(bit is_format, int unsigned timeout, int unsigned halt_at,
                           output longint unsigned cycles);
    longint unsigned begin_cycle;
    faults_seen.delete();
    data_writes = 0;
    meta_writes = 0;
    format = is_format;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    begin_cycle = cycle;
    while (!done) begin
      if (halt_at != 0 && cycle - begin_cycle == halt_at) halt = 1'b1;
      // A hung sweep ends the run, since every later case would wait out its own budget
      if (cycle - begin_cycle > timeout) begin
        error("sweep did not finish");
        dump_state();
        $fatal(1, "tb_ime_recover: sweep hung, run stopped");
      end
      @(negedge clk);
    end
    // The CLOSED commit follows done at once, so every block, node and line written by the
    // sweep must have had its B by now. The memory model applies a write with its B.
    if (u_mem.aw_q.size() != 0 || u_mem.wl_q.size() != 0 || u_mem.writes_q.size() != 0) begin
      error("sweep ended before every write had its B");
    end
    writes_at_done = data_writes + meta_writes;
    cycles = cycle - begin_cycle;
    halt   = 1'b0;
    repeat (4) @(negedge clk);
    if (busy) error("busy after done");
  endtask

  // A region image whose lines are ahead of their stored counters by the given lags
  task automatic build_image(int unsigned lag_max, int unsigned stretch);
    for (int unsigned b = 0; b < Blocks; b++) begin
      stored_ctr[b] = '0;
      stored_ctr[b].major = {16'(3), 33'($urandom_range(0, 1000))};
      true_ctr[b] = stored_ctr[b];
      for (int unsigned j = 0; j < 64; j++) begin
        int unsigned minor = $urandom_range(0, MinorMax - 10);
        int unsigned lag = ($urandom_range(0, 9) == 0) ? $urandom_range(0, lag_max) : 0;
        stored_ctr[b].minor[j] = 7'(minor);
        true_ctr[b].minor[j]   = 7'(minor + lag);
      end
    end
    for (int unsigned b = 0; b < Blocks; b++) begin
      u_mem.poke(meta_addr(0, b), line_t'(stored_ctr[b]), '0);
      for (int unsigned j = 0; j < 64; j++) begin
        line_idx_t line = line_idx_t'(64 * b + j);
        iv_t iv = '{line: line, major: true_ctr[b].major, minor: true_ctr[b].minor[j]};
        line_t plain;
        line_t cipher;
        tag_t tag;
        for (int w = 0; w < 16; w++) plain[32*w+:32] = $urandom();
        if (stretch != 0 && b == 3 && j == 17) iv.minor = iv.minor + 7'(stretch);
        crypto.encrypt_line(plain, iv, cipher, tag);
        u_mem.poke(addr_t'({line, 6'b0}), cipher, tag);
      end
    end
  endtask

  function automatic void finish(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endfunction

  function automatic void expect_fault(fault_kind_e kind, logic [LineIdxWidth-1:0] index);
    if (faults_seen.size() != 1 || faults_seen[0].kind != kind || faults_seen[0].index != index) begin
      error($sformatf(
            "expected one %s fault at %h, saw %0d faults (first %s at %h)",
            fault_name(
                kind
            ),
            index,
            faults_seen.size(),
            faults_seen.size() ? fault_name(
                faults_seen[0].kind
            ) : "none",
            faults_seen.size() ? faults_seen[0].index : 0
            ));
    end
  endfunction

  // Format: every line zero under the generation, blocks, nodes and the root
  task automatic test_format();
    int unsigned errors_at_start = errors;
    longint unsigned cycles;
    ctr_block_t blocks[Blocks];
    logic [63:0] expected_root;
    generation = 16'($urandom_range(1, 500));
    reset_all();
    run_sweep(1'b1, 200000, 0, cycles);
    foreach (blocks[b]) begin
      blocks[b] = '0;
      blocks[b].major = {generation, 33'd0};
    end
    expected_root = fold(blocks);
    if (!ok) error("format did not end well");
    if (root !== expected_root) error($sformatf("format root %h, model %h", root, expected_root));
    for (int unsigned l = 0; l < 64 * Blocks; l++) begin
      line_t cipher;
      tag_t  tag;
      crypto.encrypt_line('0, '{line: 40'(l), major: {generation, 33'd0}, minor: '0}, cipher,
                          tag);
      if (u_mem.peek(
              addr_t'({40'(l), 6'b0})
          ) !== cipher || u_mem.user_store[addr_t'({40'(l), 6'b0})] !== tag) begin
        error($sformatf("formatted line %0d differs from the model", l));
      end
    end
    check_counters(blocks);
    check_tree_memory();
    if (faults_seen.size() != 0) error("format reported a fault");
    $display("MEASURED unit_format_lines_per_cycle %0.3f", real'(64 * Blocks) / real'(cycles));
    finish("format", errors_at_start);
  endtask

  // Recovery with lines up to N ahead: counters written back exactly, root accepted. Below
  // 100 percent open, the metadata port refuses most requests, which the memory master
  // alone hardly ever does behind its port buffers.
  task automatic test_recover(int unsigned n, int unsigned open_pct = 100);
    int unsigned errors_at_start = errors;
    longint unsigned cycles;
    reset_all();
    build_image(n, 0);
    stop_loss     = 4'(n);
    root_expect   = fold(true_ctr);
    meta_refused  = 0;
    meta_open_pct = open_pct;
    run_sweep(1'b0, (open_pct < 100) ? 2000000 : 400000, 0, cycles);
    meta_open_pct = 100;
    if (!ok) error("recovery did not end well");
    if (root !== root_expect) error($sformatf("recovered root %h, record %h", root, root_expect));
    check_counters(true_ctr);
    check_tree_memory();
    if (data_writes != 0) error("recovery wrote data lines");
    if (faults_seen.size() != 0) error("recovery reported a fault");
    if (open_pct < 100) begin
      if (meta_refused == 0) error("the metadata port never refused a request");
      $display("MEASURED unit_recover_meta_stalls_refused %0d cycles", meta_refused);
      finish("recover_meta_stalls", errors_at_start);
    end else begin
      $display("MEASURED unit_recover_n%0d_lines_per_cycle %0.3f", n,
               real'(64 * Blocks) / real'(cycles));
      finish($sformatf("recover_n%0d", n), errors_at_start);
    end
  endtask

  // A line one past the trial window fails with its index
  task automatic test_recover_line_fail();
    int unsigned errors_at_start = errors;
    longint unsigned cycles;
    reset_all();
    build_image(2, 0);
    stop_loss   = 4'd2;
    root_expect = fold(true_ctr);
    build_image(2, 3);
    run_sweep(1'b0, 400000, 0, cycles);
    if (ok) error("recovery passed with a line beyond the window");
    expect_fault(FaultRecovery, 40'(64 * 3 + 17));
    finish("recover_line_fail", errors_at_start);
  endtask

  // A root other than the record's fails with FaultRoot
  task automatic test_recover_root_mismatch();
    int unsigned errors_at_start = errors;
    longint unsigned cycles;
    reset_all();
    build_image(3, 0);
    stop_loss   = 4'd3;
    root_expect = fold(true_ctr) ^ 64'h1;
    run_sweep(1'b0, 400000, 0, cycles);
    if (ok) error("recovery passed with a wrong root");
    expect_fault(FaultRoot, '0);
    finish("recover_root_mismatch", errors_at_start);
  endtask

  // Some lines of a page under (major+1, 0) while the record's root and the stored block
  // still name the old major, as a given-up re-encryption leaves memory. The engine keeps
  // the record OPEN after a give-up, so no boot recovers such an image, but recovery must
  // still refuse it. It finds no trial for the first moved line and fails.
  task automatic test_recover_after_reenc_lock();
    int unsigned errors_at_start = errors;
    longint unsigned cycles;
    int unsigned page;
    reset_all();
    build_image(2, 0);
    stop_loss   = 4'd2;
    root_expect = fold(true_ctr);
    page = 5;
    for (int unsigned j = 0; j < 12; j++) begin
      line_idx_t line = line_idx_t'(64 * page + j);
      iv_t iv = '{line: line, major: true_ctr[page].major + 1'b1, minor: '0};
      line_t plain;
      line_t cipher;
      tag_t tag;
      for (int w = 0; w < 16; w++) plain[32*w+:32] = $urandom();
      crypto.encrypt_line(plain, iv, cipher, tag);
      u_mem.poke(addr_t'({line, 6'b0}), cipher, tag);
    end
    run_sweep(1'b0, 400000, 0, cycles);
    if (ok) error("recovery passed with lines moved under an uncommitted major");
    expect_fault(FaultRecovery, 40'(64 * page));
    finish("recover_after_reenc_lock", errors_at_start);
  endtask

  // A halt stops the sweep and waits only for what is outstanding
  task automatic test_halt(bit is_format);
    int unsigned errors_at_start = errors;
    longint unsigned cycles;
    longint unsigned writes_at_done;
    reset_all();
    build_image(2, 0);
    stop_loss   = 4'd2;
    root_expect = fold(true_ctr);
    generation  = 16'd9;
    run_sweep(is_format, 400000, 400, cycles);
    if (ok) error("a halted sweep reported success");
    if (cycles > 400 + 1024) error($sformatf("halt took %0d cycles", cycles - 400));
    writes_at_done = data_writes + meta_writes;
    repeat (500) @(negedge clk);
    if (data_writes + meta_writes != writes_at_done) error("writes after the halted sweep ended");
    finish(is_format ? string'("halt_format") : string'("halt_recover"), errors_at_start);
  endtask

  initial begin
    ctl = '0;
    ctl.region_log2 = 6'(Region);
    ctl.meta_base = MetaBase;
    ctl.stop_loss = 4'd4;
    ctl.idle_cycles = 32'd1024;
    generation = 16'd1;
    stop_loss = 4'd4;
    root_expect = '0;
    format = 1'b0;
    crypto = new(
        {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        },
        {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        }
    );
    u_mem.min_latency = 20;
    u_mem.max_latency = 100;
    test_format();
    test_recover(1);
    test_recover(4);
    test_recover(8);
    test_recover(4, 30);
    test_recover_line_fail();
    test_recover_root_mismatch();
    test_recover_after_reenc_lock();
    test_halt(1'b1);
    test_halt(1'b0);
    errors += u_mem.errors;
    $display("%s build: %0d passed, %0d failed, %0d errors, memory model %0d errors", BuildName,
             passed, failed, errors, u_mem.errors);
    if (failed != 0 || errors != 0) $fatal(1, "ime_recover bench failed");
    $finish;
  end

endmodule
