// Tree levels 1..H and ime_pverify with a level-0 driver, memory, hash and root stand-ins

module tb_tree;
  import ime_pkg::*;
  import tb_tree_pkg::*;

`ifdef TB_LARGE
  localparam ime_cfg_t Cfg = CfgLarge;
  localparam string CfgName = "large";
  localparam int unsigned RegionBlocks = 32768;
`elsif TB_SMALL
  localparam ime_cfg_t Cfg = CfgSmall;
  localparam string CfgName = "small";
  localparam int unsigned RegionBlocks = 32768;
`else
  localparam ime_cfg_t Cfg = CfgFormal;
  localparam string CfgName = "formal";
  localparam int unsigned RegionBlocks = 64;
`endif

  // Tag arrays of every size in RAMs, to run the RAM path on the small configurations
`ifdef TB_TAG_RAM
  localparam int unsigned TagRamMinBits = 0;
`else
  localparam int unsigned TagRamMinBits = 4096;
`endif

  localparam int unsigned H = Cfg.tree_levels;
  localparam int unsigned Window = 1 << $clog2(Cfg.upd_credits + Cfg.ctr_mshrs);
  localparam int unsigned PinCountWidth = $clog2(Cfg.upd_credits + 1);
  localparam int unsigned SeqSpace = 1 << SeqWidth;
  localparam int unsigned StallLimit = 40000;
  localparam longint unsigned RunLimit = 64'd20_000_000;

  function automatic int unsigned NodeWidthOf(int unsigned level);
    int unsigned bits;
    bits = Cfg.region_log2_max - 12 - 3 * level;
    return (bits > 0) ? bits : 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Clock, reset and the design
  // ---------------------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Link k enters level k, link H+1 enters the root
  logic                            link_valid       [H+2];
  chain_msg_t                      link_msg         [H+2];
  logic                            link_ready       [H+2];
  logic        [PinCountWidth-1:0] link_pins;

  logic                            meta_valid       [H+1];
  meta_req_t                       meta_req         [H+1];
  logic                            meta_ready       [H+1];
  logic                            meta_rsp_valid   [H+1];
  meta_rsp_t                       meta_rsp         [H+1];
  logic                            hash_valid       [H+1];
  aes_req_t                        hash_req         [H+1];
  logic                            hash_ready       [H+1];
  logic                            hash_rsp_valid   [H+1];
  aes_rsp_t                        hash_rsp         [H+1];

  // Record ports by pair level (0..H) and end level (0..H+1)
  logic                            check_valid      [H+1];
  check_rec_t                      check_rec        [H+1];
  logic                            check_bad        [H+1];
  logic                            expect_valid     [H+1];
  expect_rec_t                     expect_rec       [H+1];
  logic                            due_valid        [H+1];
  logic        [     SeqWidth-1:0] due_seq          [H+1];
  logic                            end_valid        [H+2];
  end_rec_t                        end_rec          [H+2];

  logic                            flush_busy       [H+1];
  logic                            level_idle       [H+1];
  logic                            level_fault_valid[H+1];
  fault_t                          level_fault      [H+1];
  logic                            probe_ready      [H+1];
  logic                            probe_rsp_valid  [H+1];
  logic                            probe_on_chip    [H+1];

  logic                            probe_valid;
  logic        [BlockIdxWidth-1:0] probe_block;
  logic                            flush_req;

  logic                            release_valid;
  release_t                        release_r;
  logic        [     SeqWidth-1:0] head_seq;
  logic                            pv_fail;
  logic                            pv_fault_valid;
  fault_t                          pv_fault;
  logic                            pv_fault_pending;
  logic                            pv_lock;

  for (genvar k = 1; k <= H; k++) begin : g_lvl
    localparam int unsigned ProbeWidth = NodeWidthOf(k);

    ime_tree_lvl #(
        .Cfg          (Cfg),
        .Level        (k),
        .TagRamMinBits(TagRamMinBits)
    ) u_lvl (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .chain_valid_i   (link_valid[k]),
        .chain_i         (link_msg[k]),
        .chain_pins_i    ((k == 1) ? link_pins : '0),
        .chain_ready_o   (link_ready[k]),
        .chain_valid_o   (link_valid[k+1]),
        .chain_o         (link_msg[k+1]),
        .chain_ready_i   (link_ready[k+1]),
        .meta_valid_o    (meta_valid[k]),
        .meta_req_o      (meta_req[k]),
        .meta_ready_i    (meta_ready[k]),
        .meta_rsp_valid_i(meta_rsp_valid[k]),
        .meta_rsp_i      (meta_rsp[k]),
        .hash_valid_o    (hash_valid[k]),
        .hash_req_o      (hash_req[k]),
        .hash_ready_i    (hash_ready[k]),
        .hash_rsp_valid_i(hash_rsp_valid[k]),
        .hash_rsp_i      (hash_rsp[k]),
        .due_valid_o     (due_valid[k-1]),
        .due_seq_o       (due_seq[k-1]),
        .check_valid_o   (check_valid[k]),
        .check_o         (check_rec[k]),
        .check_bad_o     (check_bad[k]),
        .expect_valid_o  (expect_valid[k-1]),
        .expect_o        (expect_rec[k-1]),
        .end_valid_o     (end_valid[k]),
        .end_o           (end_rec[k]),
        .release_valid_i (release_valid),
        .release_i       (release_r),
        .probe_valid_i   ((k == 1) ? probe_valid : 1'b0),
        .probe_node_i    (ProbeWidth'(probe_block >> 3)),
        .probe_ready_o   (probe_ready[k]),
        .probe_valid_o   (probe_rsp_valid[k]),
        .probe_on_chip_o (probe_on_chip[k]),
        .flush_i         (flush_req),
        .flush_stop_i    (1'b0),
        .flush_busy_o    (flush_busy[k]),
        .idle_o          (level_idle[k]),
        .fault_valid_o   (level_fault_valid[k]),
        .fault_o         (level_fault[k])
    );
  end

  logic        [  H:0]               pv_check_valid;
  check_rec_t  [  H:0]               pv_check;
  logic        [  H:0]               pv_check_bad;
  logic        [  H:0]               pv_expect_valid;
  expect_rec_t [  H:0]               pv_expect;
  logic        [  H:0]               pv_due_valid;
  logic        [  H:0][SeqWidth-1:0] pv_due_seq;
  logic        [H+1:0]               pv_end_valid;
  end_rec_t    [H+1:0]               pv_end;

  always_comb begin
    for (int j = 0; j <= H; j++) begin
      pv_check_valid[j]  = check_valid[j];
      pv_check[j]        = check_rec[j];
      pv_check_bad[j]    = check_bad[j];
      pv_expect_valid[j] = expect_valid[j];
      pv_expect[j]       = expect_rec[j];
      pv_due_valid[j]    = due_valid[j];
      pv_due_seq[j]      = due_seq[j];
    end
    for (int e = 0; e <= H + 1; e++) begin
      pv_end_valid[e] = end_valid[e];
      pv_end[e]       = end_rec[e];
    end
  end

  ime_pverify #(
      .Cfg(Cfg)
  ) u_pverify (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .check_valid_i  (pv_check_valid),
      .check_i        (pv_check),
      .check_bad_i    (pv_check_bad),
      .expect_valid_i (pv_expect_valid),
      .expect_i       (pv_expect),
      .due_valid_i    (pv_due_valid),
      .due_seq_i      (pv_due_seq),
      .end_valid_i    (pv_end_valid),
      .end_i          (pv_end),
      .release_valid_o(release_valid),
      .release_o      (release_r),
      .head_seq_o     (head_seq),
      .fail_o         (pv_fail),
      .fault_valid_o  (pv_fault_valid),
      .fault_o        (pv_fault),
      .fault_pending_o(pv_fault_pending),
      .lock_o         (pv_lock)
  );

  // Level 0 ends nothing in this bench, and no level hashes for level 0 or H+1
  assign end_valid[0]         = 1'b0;
  assign end_rec[0]           = '0;
  assign meta_valid[0]        = 1'b0;
  assign meta_req[0]          = '0;
  assign hash_valid[0]        = 1'b0;
  assign hash_req[0]          = '0;
  assign probe_ready[0]       = 1'b0;
  assign flush_busy[0]        = 1'b0;
  assign level_idle[0]        = 1'b1;
  assign level_fault_valid[0] = 1'b0;
  assign level_fault[0]       = '0;
  assign probe_rsp_valid[0]   = 1'b0;
  assign probe_on_chip[0]     = 1'b0;
  assign link_valid[0]        = 1'b0;
  assign link_msg[0]          = '0;
  assign link_ready[0]        = 1'b0;

  // ---------------------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------------------

  int              passed_tests;
  int              failed_tests;
  int              skipped_tests;
  int              known_failed_tests;
  // Comma-separated cases that fail today and are listed as known issues
  string           known_tests;
  bit              ended_tests[string];
  int              errors;
  bit              abort;
  longint unsigned cycle;
  longint unsigned last_progress;

  // Knobs
  int unsigned     mem_lat_min;
  int unsigned     mem_lat_max;
  int unsigned     mem_ready_pct;
  int unsigned     hash_lat_min;
  int unsigned     hash_lat_max;
  int unsigned     hash_ready_pct;
  bit              hash_serial;
  bit              hash_reverse;
  // Hash results of one level held back by extra cycles, 0 for no level
  int unsigned     hash_slow_level;
  int unsigned     hash_slow_cycles;
  int unsigned     root_ready_pct;
  // Root expects held back, the first one with a flipped bit, until a test lets one go
  bit              root_expect_hold;
  bit              root_expect_release;
  expect_rec_t     held_root_expects[$];
  int unsigned     check_delay_min;
  int unsigned     check_delay_max;
  int              upd_credits;
  int              miss_credits;

  // Memory: key = level << 48 | index
  tree_node_t      mem_store        [longint unsigned];
  int unsigned     entries_per_node;
  int unsigned     region_blocks;
  tree_node_t      model_tree       [longint unsigned];
  int unsigned     mem_reads        [H+1];
  int unsigned     mem_writes       [H+1];

  function automatic longint unsigned key(int unsigned level, longint unsigned index);
    return (longint'(level) << 48) | index;
  endfunction

  // Level-0 driver and scoreboard
  tree_node_t         counters       [RegionBlocks];
  bit                 on_chip        [RegionBlocks];
  bit                 veri_live      [RegionBlocks];
  int                 l1_pending     [RegionBlocks];
  chain_info_t        chains         [int];
  int                 next_id;
  int                 released_count;
  int                 seq_owner      [    SeqSpace];
  int                 live_veri;
  int                 live_upd;
  int                 live_miss;
  int                 early_count;
  logic        [63:0] root_reg;

  typedef struct {
    chain_msg_t               msg;
    logic [PinCountWidth-1:0] pins;
  } send_t;

  typedef struct {
    check_rec_t      rec;
    longint unsigned at;
  } check_job_t;

  typedef struct {
    logic [SeqWidth-1:0] seq;
    logic [63:0]         value;
  } root_entry_t;

  typedef struct {
    bit                     write;
    logic [MemTagWidth-1:0] tag;
    tree_node_t             data;
    bit                     error;
    longint unsigned        at;
  } mem_job_t;

  typedef struct {
    logic [AesTagWidth-1:0] tag;
    logic [BlockWidth-1:0]  block;
    longint unsigned        at;
  } hash_job_t;

  send_t                          send_q               [  $];
  check_job_t                     check_q              [  $];
  root_entry_t                    root_buf             [  $];
  mem_job_t                       mem_jobs             [H+1]     [$];
  hash_job_t                      hash_jobs            [H+1]     [$];
  bit                             tamper_on;
  longint unsigned                tamper_key;
  bit                             error_on;
  longint unsigned                error_key;
  bit                             error_write;
  tree_node_t                     tamper_data;
  fault_t                         faults_seen          [  $];

  bit                             link_seen            [H+2];
  logic            [SeqWidth-1:0] link_last            [H+2];

  // Check and expect records by chain id * 16 + pair level
  logic            [        63:0] seen_check           [longint];
  logic            [        63:0] seen_expect          [longint];

  // Coverage of protocol events
  int unsigned                    cover_pop_memory;
  int unsigned                    cover_merged_fetcher;
  int unsigned                    cover_merged_end;
  int unsigned                    cover_pending_stall;
  int unsigned                    cover_buffer_full;
  int unsigned                    cover_probe_on_chip;
  int unsigned                    cover_multi_pop;
  int unsigned                    cover_store_reread;
  int unsigned                    cover_merge;
  int unsigned                    cover_fill_merge;
  int unsigned                    cover_pop_merge;
  int unsigned                    cover_copy_merge;
  int unsigned                    cover_pop_victim;
  int unsigned                    cover_write_held;
  int unsigned                    cover_refetch;
  int unsigned                    cover_probe_refused;
  int unsigned                    cover_fill_mask;
  int unsigned                    cover_fold;

  // ---------------------------------------------------------------------------------------
  // Tree model, folded from the counters
  // ---------------------------------------------------------------------------------------

  function automatic longint unsigned level_nodes(int unsigned level);
    longint unsigned nodes;
    nodes = RegionBlocks;
    for (int unsigned k = 0; k < level; k++) nodes = (nodes + 7) / 8;
    return nodes;
  endfunction

  function automatic logic [63:0] fold_tree();
    model_tree.delete();
    for (longint unsigned b = 0; b < region_blocks; b++) model_tree[key(0, b)] = counters[b];
    for (int unsigned k = 1; k <= H; k++) begin
      for (longint unsigned i = 0; i < level_nodes(k); i++) begin
        tree_node_t node;
        node = '0;
        for (int unsigned j = 0; j < entries_per_node; j++) begin
          longint unsigned child;
          child = 8 * i + j;
          if (child < level_nodes(k - 1)) begin
            node[j] = child_entry(k - 1, child, model_tree[key(k-1, child)]);
          end
        end
        model_tree[key(k, i)] = node;
      end
    end
    return child_entry(H, 0, model_tree[key(H, 0)]);
  endfunction

  // Memory holds exactly the folded tree, as after a format or a clean shutdown
  task automatic format_memory();
    logic [63:0] root;
    root = fold_tree();
    mem_store.delete();
    foreach (model_tree[k]) mem_store[k] = model_tree[k];
    root_reg = root;
  endtask

  // ---------------------------------------------------------------------------------------
  // Memory stand-in
  // ---------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k <= H; k++) begin
        mem_jobs[k].delete();
        meta_ready[k]     <= 1'b0;
        meta_rsp_valid[k] <= 1'b0;
        meta_rsp[k]       <= '0;
      end
    end else begin
      for (int k = 1; k <= H; k++) begin
        if (meta_valid[k] && meta_ready[k]) begin
          meta_req_t request;
          mem_job_t  job;
          request = meta_req[k];
          job.write = request.write;
          job.error = error_on && (error_write == request.write) &&
              (key(k, request.index) == error_key);
          job.tag = request.tag;
          job.at = cycle + longint'($urandom_range(mem_lat_max, mem_lat_min));
          if (request.level != LevelWidth'(k)) begin
            $display("ERROR: level %0d memory request carries level %0d", k, request.level);
            errors++;
          end
          if (request.write) begin
            mem_store[key(k, request.index)] = request.data;
            mem_writes[k]++;
            job.data = '0;
          end else begin
            if (!mem_store.exists(key(k, request.index))) begin
              $display("ERROR: level %0d read of node %0d outside the image", k, request.index);
              errors++;
              job.data = '0;
            end else begin
              job.data = mem_store[key(k, request.index)];
            end
            if (tamper_on && key(k, request.index) == tamper_key) job.data = tamper_data;
            mem_reads[k]++;
          end
          mem_jobs[k].push_back(job);
        end
        meta_ready[k]     <= ($urandom_range(99) < mem_ready_pct);
        meta_rsp_valid[k] <= 1'b0;
        begin
          int due[$];
          due.delete();
          for (int i = 0; i < mem_jobs[k].size(); i++) begin
            if (mem_jobs[k][i].at <= cycle) due.push_back(i);
          end
          if (due.size() > 0) begin
            int       pick;
            mem_job_t job;
            pick = due[$urandom_range(due.size()-1)];
            job  = mem_jobs[k][pick];
            mem_jobs[k].delete(pick);
            meta_rsp_valid[k] <= 1'b1;
            meta_rsp[k] <= '{write: job.write, tag: job.tag, data: job.data, error: job.error};
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Hash stand-in, latency and acceptance set by the knobs
  // ---------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k <= H; k++) begin
        hash_jobs[k].delete();
        hash_ready[k]     <= 1'b0;
        hash_rsp_valid[k] <= 1'b0;
        hash_rsp[k]       <= '0;
      end
    end else begin
      int serial_port;
      int accepted[$];
      serial_port = $urandom_range(H, 1);
      accepted.delete();
      for (int k = 1; k <= H; k++) begin
        if (hash_valid[k] && hash_ready[k]) accepted.push_back(k);
      end
      foreach (accepted[i]) begin
        aes_req_t  request;
        hash_job_t job;
        request = hash_req[accepted[i]];
        if (request.kind != AesCmac || request.key != KeyTree) begin
          $display("ERROR: level %0d hash request is not a tree-key CMAC", accepted[i]);
          errors++;
        end
        job.tag   = request.tag;
        job.block = stand_in_mac(request.msg);
        job.at    = cycle + longint'($urandom_range(hash_lat_max, hash_lat_min));
        if (accepted[i] == int'(hash_slow_level)) job.at += longint'(hash_slow_cycles);
        hash_jobs[accepted[i]].push_back(job);
      end
      for (int k = 1; k <= H; k++) begin
        hash_ready[k] <= ($urandom_range(
            99
        ) < hash_ready_pct) && (!hash_serial || k == serial_port);
        hash_rsp_valid[k] <= 1'b0;
        begin
          int due[$];
          due.delete();
          for (int i = 0; i < hash_jobs[k].size(); i++) begin
            if (hash_jobs[k][i].at <= cycle) due.push_back(i);
          end
          if (due.size() > 0) begin
            int        pick;
            hash_job_t job;
            pick = hash_reverse ? due[due.size()-1] : due[$urandom_range(due.size()-1)];
            job  = hash_jobs[k][pick];
            hash_jobs[k].delete(pick);
            hash_rsp_valid[k] <= 1'b1;
            hash_rsp[k]       <= '{kind: AesCmac, tag: job.tag, index: '0, block: job.block};
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Root stand-in: root register, root buffer, expect and end records
  // ---------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      root_buf.delete();
      link_ready[H+1] <= 1'b0;
      due_valid[H]    <= 1'b0;
      due_seq[H]      <= '0;
      expect_valid[H] <= 1'b0;
      expect_rec[H]   <= '0;
      end_valid[H+1]  <= 1'b0;
      end_rec[H+1]    <= '0;
    end else begin
      due_valid[H]    <= 1'b0;
      expect_valid[H] <= 1'b0;
      end_valid[H+1]  <= 1'b0;
      if (release_valid && !release_r.early) begin
        while (root_buf.size() > 0 && seq_le(
            root_buf[0].seq, release_r.seq
        )) begin
          root_reg = root_buf[0].value;
          void'(root_buf.pop_front());
        end
      end
      if (link_valid[H+1] && link_ready[H+1]) begin
        chain_msg_t msg;
        logic [63:0] newest;
        msg    = link_msg[H+1];
        newest = (root_buf.size() > 0) ? root_buf[$].value : root_reg;
        if (msg.index != '0) begin
          $display("ERROR: root got node index %0d", msg.index);
          errors++;
        end
        if (msg.child_fetched) begin
          due_valid[H] <= 1'b1;
          due_seq[H]   <= msg.seq;
          if (root_expect_hold) begin
            held_root_expects.push_back('{
                seq: msg.seq,
                level: LevelWidth'(H),
                entry: newest ^ 64'(held_root_expects.size() == 0)
            });
          end else begin
            expect_valid[H] <= 1'b1;
            expect_rec[H]   <= '{seq: msg.seq, level: LevelWidth'(H), entry: newest};
          end
        end
        end_valid[H+1] <= 1'b1;
        if (msg.op == ChainUpd) begin
          if (msg.spec) begin
            root_buf.push_back('{seq: msg.seq, value: msg.entry});
          end else begin
            if (root_buf.size() != 0) begin
              $display("ERROR: trusted root update %0d while the root buffer holds %0d", msg.seq,
                       root_buf.size());
              errors++;
            end
            root_reg = msg.entry;
          end
          end_rec[H+1] <= '{seq: msg.seq, level: LevelWidth'(H + 1), trusted: 1'b0};
        end else begin
          end_rec[H+1] <= '{
              seq: msg.seq,
              level: LevelWidth'(H + 1),
              trusted: root_buf.size() == 0
          };
        end
      end
      if (root_expect_release && held_root_expects.size() > 0) begin
        expect_valid[H] <= 1'b1;
        expect_rec[H]   <= held_root_expects.pop_front();
      end
      link_ready[H+1] <= ($urandom_range(
          99
      ) < root_ready_pct) && (root_buf.size() < Cfg.spec_entries);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Level-0 driver: chain messages, level-0 check records
  // ---------------------------------------------------------------------------------------

  always @(posedge clk) begin
    if (link_valid[1] && link_ready[1] && rst_n) begin
      send_t sent;
      sent = send_q.pop_front();
      if (sent.msg.op == ChainUpd) l1_pending[sent.msg.index]--;
    end
    if (!rst_n && link_ready[1]) begin
      $display("ERROR: level 1 ready in reset");
      errors++;
    end
    link_valid[1]  <= (send_q.size() > 0);
    link_msg[1]    <= (send_q.size() > 0) ? send_q[0].msg : '0;
    link_pins      <= (send_q.size() > 0) ? send_q[0].pins : '0;

    check_valid[0] <= 1'b0;
    if (rst_n && check_q.size() > 0 && check_q[0].at <= cycle) begin
      check_valid[0] <= 1'b1;
      check_rec[0]   <= check_q[0].rec;
      void'(check_q.pop_front());
    end
    check_bad[0] <= 1'b0;
  end

  function automatic void take_credit(logic [SeqWidth-1:0] seq);
    int id;
    id = seq_owner[seq];
    if (!chains.exists(id) || !chains[id].update || chains[id].credit) begin
      $display("ERROR: credit return for chain seq %0d that holds none", seq);
      errors++;
      return;
    end
    chains[id].credit = 1'b1;
    live_upd--;
    if (chains[id].miss_credit) live_miss--;
  endfunction

  // A passing chain has an expect for exactly the levels that sent a check, and they agree
  function automatic void pairs_complete(int id);
    for (int j = 0; j <= H; j++) begin
      longint pair;
      pair = longint'(id) * 16 + j;
      if (seen_check.exists(pair) != seen_expect.exists(pair)) begin
        $display("ERROR: chain %0d released with %s record of level %0d alone", id,
                 seen_check.exists(pair) ? "a check" : "an expect", j);
        errors++;
      end else if (seen_check.exists(pair) && seen_check[pair] != seen_expect[pair]) begin
        $display("ERROR: chain %0d released with a level %0d check that differs", id, j);
        errors++;
      end
    end
  endfunction

  function automatic void note_record(bit is_check, int j, logic [SeqWidth-1:0] seq,
                                      logic [63:0] value);
    longint pair;
    pair = longint'(seq_owner[seq]) * 16 + j;
    if (is_check) begin
      if (seen_check.exists(pair)) begin
        $display("ERROR: second check record of level %0d for seq %0d", j, seq);
        errors++;
      end
      seen_check[pair] = value;
    end else begin
      if (seen_expect.exists(pair)) begin
        $display("ERROR: second expect record of level %0d for seq %0d", j, seq);
        errors++;
      end
      seen_expect[pair] = value;
    end
  endfunction

  function automatic void counter_filled(int id);
    longint unsigned block;
    block = chains[id].block;
    if (mem_store[key(0, block)] != counters[block]) begin
      $display("ERROR: counter block %0d filled with a stale copy", block);
      errors++;
    end
    on_chip[block]   = 1'b1;
    veri_live[block] = 1'b0;
    live_veri--;
  endfunction

  // Releases, ends, credits and faults
  always @(posedge clk) begin
    if (rst_n) begin
      if (release_valid) begin
        int id;
        id = seq_owner[release_r.seq];
        last_progress = cycle;
        if (!chains.exists(id)) begin
          $display("ERROR: release of unknown seq %0d", release_r.seq);
          errors++;
        end else if (release_r.early) begin
          // Early only for a counter miss whose chain ended at a trusted node
          if (chains[id].update || chains[id].early || chains[id].released ||
              !chains[id].ended || !chains[id].end_trusted) begin
            $display("ERROR: early release of chain %0d not allowed", id);
            errors++;
          end else begin
            chains[id].early = 1'b1;
            early_count++;
            counter_filled(id);
          end
        end else begin
          if (id != released_count) begin
            $display("ERROR: release of chain %0d, expected %0d", id, released_count);
            errors++;
          end
          if (!chains[id].ended) begin
            $display("ERROR: chain %0d released before its end record", id);
            errors++;
          end
          chains[id].released = 1'b1;
          released_count++;
          pairs_complete(id);
          if (!chains[id].update && !chains[id].early) counter_filled(id);
        end
      end
      for (int e = 1; e <= H + 1; e++) begin
        if (end_valid[e]) begin
          int id;
          id = seq_owner[end_rec[e].seq];
          if (!chains.exists(id) || chains[id].ended) begin
            $display("ERROR: second or unknown end record for seq %0d", end_rec[e].seq);
            errors++;
          end else begin
            chains[id].ended       = 1'b1;
            chains[id].end_trusted = end_rec[e].trusted;
            chains[id].end_level   = e;
            if (32'(end_rec[e].level) != e) begin
              $display("ERROR: end record of level %0d on port %0d", end_rec[e].level, e);
              errors++;
            end
            // An update's credit returns where its chain ends, at the root or at a merge
            if (chains[id].update) take_credit(end_rec[e].seq);
          end
        end
      end
      // Every level emits in seq order
      for (int k = 2; k <= H + 1; k++) begin
        if (link_valid[k] && link_ready[k]) begin
          if (link_seen[k] && (!seq_le(
                  link_last[k], link_msg[k].seq
              ) || link_last[k] == link_msg[k].seq)) begin
            $display("ERROR: level %0d emitted seq %0d after %0d", k - 1, link_msg[k].seq,
                     link_last[k]);
            errors++;
          end
          link_seen[k] = 1'b1;
          link_last[k] = link_msg[k].seq;
        end
      end
      for (int j = 0; j <= H; j++) begin
        if (check_valid[j]) note_record(1'b1, j, check_rec[j].seq, check_rec[j].hash);
        if (expect_valid[j]) note_record(1'b0, j, expect_rec[j].seq, expect_rec[j].entry);
      end
      for (int k = 1; k <= H; k++) begin
        if (level_fault_valid[k]) faults_seen.push_back(level_fault[k]);
      end
      if (pv_fault_valid) faults_seen.push_back(pv_fault);
      if (probe_rsp_valid[1] && probe_on_chip[1]) cover_probe_on_chip++;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Coverage of internal protocol events, counted only
  // ---------------------------------------------------------------------------------------

  for (genvar k = 1; k <= H; k++) begin : g_cover
    longint unsigned trusted_at;
    longint unsigned trusted_node;
    longint unsigned fetch_at;
    longint unsigned copy_at;
    int unsigned     copy_entry;
    longint unsigned written_at;
    longint unsigned written_node;
    bit              job_read     [Cfg.spec_entries];

    always @(posedge clk) begin
      if (!rst_n) begin
        trusted_at = 0;
        fetch_at   = 0;
        copy_at    = 0;
        written_at = 0;
        for (int e = 0; e < Cfg.spec_entries; e++) job_read[e] = 1'b0;
      end else begin
        // Folds: an update merged into a buffered version that a job has already read
        if (g_lvl[k].u_lvl.op == 3'd5 && g_lvl[k].u_lvl.in_merge &&
            job_read[g_lvl[k].u_lvl.in_buf]) begin
          cover_fold++;
        end
        if (g_lvl[k].u_lvl.op == 3'd5 && g_lvl[k].u_lvl.in_need_entry) begin
          job_read[g_lvl[k].u_lvl.new_entry_idx] = 1'b0;
        end
        if (g_lvl[k].u_lvl.op == 3'd3 && g_lvl[k].u_lvl.submit_buf_hit) begin
          job_read[g_lvl[k].u_lvl.submit_buf] = 1'b1;
        end
        // Buffer rows: a merge into a row right behind the copy that made it, a release
        // whose line had a dirty victim, a write-back held by the memory, and a read of a
        // node whose write-back went out shortly before
        if (g_lvl[k].u_lvl.op == 3'd5 && g_lvl[k].u_lvl.in_merge && copy_at != 0 &&
            cycle - copy_at <= 3 && 32'(g_lvl[k].u_lvl.in_buf) == copy_entry) begin
          cover_copy_merge++;
        end
        if (g_lvl[k].u_lvl.finish_q.kind == 3'd2) begin
          copy_at    = cycle;
          copy_entry = 32'(g_lvl[k].u_lvl.finish_q.entry);
        end
        if (g_lvl[k].u_lvl.u_store.pop_commit && g_lvl[k].u_lvl.u_store.pop_plan_q.victim_dirty) begin
          cover_pop_victim++;
        end
        if (meta_valid[k] && meta_req[k].write && !meta_ready[k]) cover_write_held++;
        if (meta_valid[k] && meta_ready[k] && meta_req[k].write) begin
          written_at   = cycle;
          written_node = meta_req[k].index;
        end
        if (meta_valid[k] && meta_ready[k] && !meta_req[k].write && written_at != 0 &&
            cycle - written_at <= 400 && meta_req[k].index == written_node) begin
          cover_refetch++;
        end
        if (k == 1 && probe_rsp_valid[1] && !probe_on_chip[1] &&
            g_lvl[1].u_lvl.g_probe.u_pin.probe_on_chip_i) begin
          cover_probe_refused++;
        end
        // Pipeline cases of the level model: a read of the store right behind a trusted
        // write to the same line, merges close to a fill, and a merge into an entry whose
        // chain has ended and waits for its release. The write's job submission takes the
        // three cycles after it, so four cycles is as close as the read can follow.
        if (g_lvl[k].u_lvl.op == 3'd5 && g_lvl[k].u_lvl.in_read &&
            g_lvl[k].u_lvl.in_msg.child_fetched && trusted_at != 0 &&
            cycle - trusted_at <= 4 && g_lvl[k].u_lvl.in_node == trusted_node) begin
          cover_store_reread++;
        end
        if (g_lvl[k].u_lvl.op == 3'd5 && g_lvl[k].u_lvl.in_trusted_update) begin
          trusted_at   = cycle;
          trusted_node = g_lvl[k].u_lvl.in_node;
        end
        if (g_lvl[k].u_lvl.op == 3'd5 && g_lvl[k].u_lvl.in_merge &&
            g_lvl[k].u_lvl.buf_entries[g_lvl[k].u_lvl.in_buf].state == 2'd0) begin
          cover_fill_mask++;
        end
        if (g_lvl[k].u_lvl.op == 3'd5 && g_lvl[k].u_lvl.in_merge) begin
          cover_merge++;
          if (fetch_at != 0 && cycle - fetch_at <= 4) cover_fill_merge++;
          begin
            int owner;
            owner = seq_owner[g_lvl[k].u_lvl.buf_entries[g_lvl[k].u_lvl.in_buf].seq];
            if (chains.exists(owner) && chains[owner].ended && !chains[owner].released) begin
              cover_pop_merge++;
            end
          end
        end
        if (meta_rsp_valid[k] && !meta_rsp[k].write) fetch_at = cycle;
        // A popped entry carries the seq of the newest chain merged into it, which must
        // have passed
        if (g_lvl[k].u_lvl.op == 3'd1) begin
          int id;
          id = seq_owner[g_lvl[k].u_lvl.pop_entry.seq];
          if (!chains.exists(id) || !chains[id].released) begin
            $display("ERROR: level %0d entry released before every chain in it passed", k);
            errors++;
          end
        end
        if (g_lvl[k].u_lvl.op == 3'd1 && g_lvl[k].u_lvl.u_store.u_victim.to_memory) cover_pop_memory++;
        if (g_lvl[k].u_lvl.u_chain.emit && g_lvl[k].u_lvl.u_chain.head.update &&
            g_lvl[k].u_lvl.u_chain.head.state == 3'd4) begin
          cover_merged_fetcher++;
        end
        if (g_lvl[k].u_lvl.u_chain.emit && g_lvl[k].u_lvl.u_chain.head.update &&
            g_lvl[k].u_lvl.u_chain.head.state == 3'd3) begin
          cover_merged_end++;
        end
        if (g_lvl[k].u_lvl.intake_valid && g_lvl[k].u_lvl.u_intake.pending) cover_pending_stall++;
        if (g_lvl[k].u_lvl.intake_valid && g_lvl[k].u_lvl.in_need_entry &&
            g_lvl[k].u_lvl.buf_full) begin
          cover_buffer_full++;
        end
        if (g_lvl[k].u_lvl.op == 3'd1 && g_lvl[k].u_lvl.u_buf.released_q &&
            g_lvl[k].u_lvl.pop_entry.seq != g_lvl[k].u_lvl.u_buf.released_seq_q) begin
          cover_multi_pop++;
        end
      end
    end
  end

  // Level-1 pins as counts beside the tags: a release that chose its way while a line of
  // the set was held by counts alone, the most probe pins on lines at once, and probes of
  // a cached node answered off chip
  int unsigned cover_count_skip;
  int unsigned cover_cached_refused;
  int          line_pins;
  int          line_pins_peak;

  always @(posedge clk) begin
    if (!rst_n) begin
      line_pins = 0;
    end else begin
      if (g_lvl[1].u_lvl.early_op == 3'd1 && !g_lvl[1].u_lvl.u_store.pop_hit) begin
        bit counted_only;
        counted_only = 1'b0;
        for (int w = 0; w < Cfg.node_ways[0]; w++) begin
          if (g_lvl[1].u_lvl.u_store.view_valid[w] && g_lvl[1].u_lvl.u_store.view_counted[w] &&
              !g_lvl[1].u_lvl.u_store.view_pinned_i[w]) begin
            counted_only = 1'b1;
          end
        end
        if (counted_only) cover_count_skip++;
      end
      if (probe_rsp_valid[1] && !probe_on_chip[1] &&
          g_lvl[1].u_lvl.g_probe.u_pin.probe_cached_i) begin
        cover_cached_refused++;
      end
      line_pins = line_pins + int'(g_lvl[1].u_lvl.pin_line) - int'(g_lvl[1].u_lvl.unpin_line) +
                  int'(g_lvl[1].u_lvl.move_count);
      if (line_pins > line_pins_peak) line_pins_peak = line_pins;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Cycle count and watchdog
  // ---------------------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > RunLimit) begin
      $display("ERROR: run limit of %0d cycles reached", RunLimit);
      $display("%0d passed, %0d failed", passed_tests, failed_tests + 1);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------------------
  // Driver tasks
  // ---------------------------------------------------------------------------------------

  task automatic step(int unsigned count = 1);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit stalled();
    return (cycle - last_progress) > StallLimit;
  endfunction

  // Waits for window, MSHR and credit room, or for the watchdog
  task automatic wait_room(bit update, bit miss);
    while (!abort) begin
      bit room;
      room = (next_id - released_count) < int'(Window);
      if (update) room = room && (live_upd < upd_credits);
      if (update && miss) room = room && (live_miss < miss_credits);
      if (!update) room = room && (live_veri < int'(Cfg.ctr_mshrs));
      if (room) break;
      if (stalled()) begin
        $display("ERROR: no room for a new chain, live %0d updates %0d verifies", live_upd,
                 live_veri);
        errors++;
        abort = 1'b1;
      end
      step();
    end
  endtask

  function automatic void start_chain(bit update, longint unsigned block, logic [63:0] entry,
                                      bit pinned, bit miss);
    int         id;
    chain_msg_t msg;
    id = next_id++;
    chains[id] = '{
        update: update,
        block: block,
        released: 1'b0,
        early: 1'b0,
        ended: 1'b0,
        end_trusted: 1'b0,
        end_level: -1,
        credit: 1'b0,
        miss_credit: miss,
        check_sent: !update
    };
    seq_owner[id%SeqSpace] = id;
    msg = '{
        op: update ? ChainUpd : ChainVeri,
        spec: 1'b0,
        child_fetched: !update,
        seq: SeqWidth'(id),
        index: BlockIdxWidth'(block),
        entry: update ? entry : '0
    };
    send_q.push_back('{msg: msg, pins: pinned ? PinCountWidth'(1) : '0});
    if (update) begin
      live_upd++;
      if (miss) live_miss++;
      l1_pending[block]++;
    end else begin
      check_job_t job;
      live_veri++;
      veri_live[block] = 1'b1;
      job.rec = '{
          seq: SeqWidth'(id),
          level: '0,
          index: BlockIdxWidth'(block),
          hash:
          child_entry
          (
              0,
              block,
              (
              tamper_on && tamper_key == key(0, block)
              ) ?
              tamper_data :
              mem_store[key(0, block)]
          )
      };
      job.at = cycle + longint'($urandom_range(check_delay_max, check_delay_min));
      check_q.push_back(job);
    end
  endfunction

  // Counter miss: fetch the stored block and start a VERI chain
  task automatic exec_veri(longint unsigned block);
    while (!abort && (on_chip[block] || veri_live[block])) step();
    wait_room(1'b0, 1'b0);
    if (abort) return;
    start_chain(1'b0, block, '0, 1'b0, 1'b0);
  endtask

  // Increment on a trusted block, after a probe of level 1
  task automatic exec_upd(longint unsigned block);
    bit pinned;
    int line;
    while (!abort && !on_chip[block]) step();
    if (abort) return;
    probe_valid = 1'b1;
    probe_block = BlockIdxWidth'(block);
    step();
    if (!probe_ready[1]) begin
      $display("ERROR: level 1 did not take the probe");
      errors++;
    end
    pinned      = probe_rsp_valid[1] && probe_on_chip[1];
    probe_valid = 1'b0;
    wait_room(1'b1, !pinned);
    if (abort) return;
    line = $urandom_range(LinesPerPage - 1);
    counters[block][7*line+:7] = counters[block][7*line+:7] + 7'd1;
    counters[block][448+:49] = counters[block][448+:49] ^ 49'($urandom);
    start_chain(1'b1, block, child_entry(0, block, counters[block]), pinned, !pinned);
  endtask

  // Write the block back and drop it, once its newest hash is at level 1
  task automatic exec_evict(longint unsigned block);
    while (!abort && (l1_pending[block] != 0 || veri_live[block])) step();
    if (abort || !on_chip[block]) return;
    mem_store[key(0, block)] = counters[block];
    on_chip[block] = 1'b0;
  endtask

  // A block known to match memory, as if verified before this test
  function automatic void preload(longint unsigned block);
    if (mem_store[key(0, block)] != counters[block]) begin
      $display("ERROR: preload of a block that differs from memory");
      errors++;
    end
    on_chip[block] = 1'b1;
  endfunction

  function automatic bit all_idle();
    bit idle;
    idle = (send_q.size() == 0) && (check_q.size() == 0) && (released_count == next_id) &&
           (root_buf.size() == 0);
    for (int k = 1; k <= H; k++) begin
      idle = idle && level_idle[k] && (mem_jobs[k].size() == 0) && (hash_jobs[k].size() == 0);
    end
    return idle;
  endfunction

  task automatic exec_quiesce();
    last_progress = cycle;
    while (!abort && !all_idle()) begin
      if (stalled()) begin
        $display("ERROR: stall, released %0d of %0d chains", released_count, next_id);
        errors++;
        abort = 1'b1;
      end
      step();
    end
    step(4);
  endtask

  // ---------------------------------------------------------------------------------------
  // Test frame
  // ---------------------------------------------------------------------------------------

  function automatic void default_knobs();
    mem_lat_min     = 20;
    mem_lat_max     = 120;
    mem_ready_pct   = 80;
    hash_lat_min    = 20;
    hash_lat_max    = 90;
    hash_ready_pct  = 70;
    hash_serial     = 1'b0;
    hash_reverse    = 1'b0;
    hash_slow_level = 0;
    hash_slow_cycles = 0;
    root_ready_pct  = 80;
    root_expect_hold    = 1'b0;
    root_expect_release = 1'b0;
    held_root_expects.delete();
    check_delay_min = 0;
    check_delay_max = 30;
    upd_credits     = Cfg.upd_credits;
    miss_credits    = Cfg.miss_credits;
  endfunction

  // A reset that keeps memory, the root and the counters, after a flush left them current
  task automatic exec_reset_begin(bit keep);
    if (keep) begin
      for (int b = 0; b < region_blocks; b++) begin
        if (on_chip[b]) mem_store[key(0, b)] = counters[b];
      end
    end
    rst_n = 1'b0;
    step(3);
    for (int k = 0; k <= H + 1; k++) link_seen[k] = 1'b0;
    send_q.delete();
    check_q.delete();
    chains.delete();
    faults_seen.delete();
    seen_check.delete();
    seen_expect.delete();
    next_id        = 0;
    released_count = 0;
    live_veri      = 0;
    live_upd       = 0;
    live_miss      = 0;
    early_count    = 0;
    tamper_on      = 1'b0;
    error_on       = 1'b0;
    for (int b = 0; b < region_blocks; b++) begin
      on_chip[b]    = 1'b0;
      veri_live[b]  = 1'b0;
      l1_pending[b] = 0;
    end
    for (int k = 0; k <= H; k++) begin
      mem_reads[k]  = 0;
      mem_writes[k] = 0;
    end
    if (!keep) format_memory();
    last_progress = cycle;
  endtask

  task automatic reset_end();
    rst_n = 1'b1;
  endtask

  // Heavy tasks run in one executor process, so that each is expanded once
  typedef enum int {
    CmdVeri,
    CmdUpd,
    CmdEvict,
    CmdQuiesce,
    CmdFinal,
    CmdResetBegin,
    CmdResetKeep
  } cmd_e;

  typedef struct {
    cmd_e            kind;
    longint unsigned arg;
  } cmd_t;

  cmd_t cmd_q[$];
  bit cmd_busy;

  task automatic run(cmd_e kind, longint unsigned arg = 0);
    cmd_q.push_back('{kind: kind, arg: arg});
    while (cmd_q.size() != 0 || cmd_busy) @(negedge clk);
  endtask

  initial begin : executor
    cmd_busy = 1'b0;
    forever begin
      @(negedge clk);
      while (cmd_q.size() > 0) begin
        cmd_t command;
        command  = cmd_q[0];
        cmd_busy = 1'b1;
        case (command.kind)
          CmdVeri:       exec_veri(command.arg);
          CmdUpd:        exec_upd(command.arg);
          CmdEvict:      exec_evict(command.arg);
          CmdQuiesce:    exec_quiesce();
          CmdFinal:      exec_final_check();
          CmdResetBegin: exec_reset_begin(1'b0);
          CmdResetKeep:  exec_reset_begin(1'b1);
          default:       ;
        endcase
        void'(cmd_q.pop_front());
        cmd_busy = 1'b0;
      end
    end
  end

  task automatic veri(longint unsigned block);
    run(CmdVeri, block);
  endtask

  task automatic upd(longint unsigned block);
    run(CmdUpd, block);
  endtask

  task automatic evict(longint unsigned block);
    run(CmdEvict, block);
  endtask

  task automatic quiesce();
    run(CmdQuiesce);
  endtask

  task automatic final_check();
    run(CmdFinal);
  endtask

  task automatic reset_begin();
    run(CmdResetBegin);
  endtask

  task automatic reset_keep();
    run(CmdResetKeep);
    reset_end();
    step(2);
  endtask

  // Collision tests need more live update chains than the formal build's credits allow.
  // Credits belong to the counter cache, and a level must take any order of messages.
  function automatic void relax_credits();
    upd_credits  = (Cfg.upd_credits > 16) ? Cfg.upd_credits : 16;
    miss_credits = (Cfg.miss_credits > 8) ? Cfg.miss_credits : 8;
  endfunction

  task automatic begin_test(string name);
    $display("[%0d] test %s (%s)", cycle, name, CfgName);
    errors = 0;
    abort  = 1'b0;
    default_knobs();
    reset_begin();
    reset_end();
    step(2);
  endtask

  // Flush every level, then memory and the root register must hold the model's tree
  task automatic exec_final_check();
    logic [63:0] root;
    if (!abort) exec_quiesce();
    if (!abort) begin
      flush_req = 1'b1;
      step();
      flush_req = 1'b0;
      step(2);
      while (!abort) begin
        bit busy;
        busy = 1'b0;
        for (int k = 1; k <= H; k++) busy = busy || flush_busy[k];
        if (!busy) break;
        if (stalled()) begin
          $display("ERROR: flush did not finish");
          errors++;
          abort = 1'b1;
        end
        step();
      end
      exec_quiesce();
    end
    if (!abort) begin
      root = fold_tree();
      if (root_reg !== root) begin
        $display("ERROR: root %h, model %h", root_reg, root);
        errors++;
      end
      for (int k = 1; k <= H; k++) begin
        for (longint unsigned i = 0; i < level_nodes(k); i++) begin
          if (mem_store[key(k, i)] !== model_tree[key(k, i)]) begin
            $display("ERROR: level %0d node %0d in memory differs from the model", k, i);
            errors++;
          end
        end
      end
      foreach (chains[id]) begin
        if (!chains[id].released || !chains[id].ended) begin
          $display("ERROR: chain %0d not released or not ended", id);
          errors++;
        end
        if (chains[id].update && !chains[id].credit) begin
          $display("ERROR: update chain %0d never returned its credit", id);
          errors++;
        end
      end
      if (faults_seen.size() != 0 || pv_lock) begin
        $display("ERROR: unexpected fault kind %0d level %0d index %0d", faults_seen[0].kind,
                 faults_seen[0].level, faults_seen[0].index);
        errors++;
      end
    end
  endtask

  function automatic bit is_known(string name);
    string list;
    string item;
    list = {",", known_tests, ","};
    item = {",", name, ","};
    for (int i = 0; i + item.len() <= list.len(); i++) begin
      if (list.substr(i, i + item.len() - 1) == item) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A listed case counts as a known failure only when its own checks failed. A stall, or a
  // pass, fails the run, so an entry cannot outlive its reason.
  task automatic end_test(string name);
    bit listed;
    listed = is_known(name);
    ended_tests[name] = 1'b1;
    if (errors == 0 && !abort && listed) begin
      failed_tests++;
      $display("[%0d] FAIL %s: passes but is listed as a known failure", cycle, name);
    end else if (errors == 0 && !abort) begin
      passed_tests++;
      $display("[%0d] PASS %s: %0d chains, %0d early releases", cycle, name, next_id,
               early_count);
    end else if (listed && !abort) begin
      known_failed_tests++;
      $display("[%0d] KNOWN FAIL %s: %0d errors", cycle, name, errors);
    end else begin
      failed_tests++;
      $display("[%0d] FAIL %s: %0d errors", cycle, name, errors);
    end
  endtask

  // Every listed case that this run asked for must have ended
  task automatic check_known_ran();
    string item;
    item = "";
    for (int i = 0; i <= known_tests.len(); i++) begin
      if (i < known_tests.len() && known_tests[i] != ",") begin
        item = {item, string'(known_tests[i])};
        continue;
      end
      if (item != "" && wanted(item) && !ended_tests.exists(item)) begin
        failed_tests++;
        $display("[%0d] FAIL %s: listed as a known failure but did not run", cycle, item);
      end
      item = "";
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Block selection by tree position
  // ---------------------------------------------------------------------------------------

  // Block at offset o of level-1 node n
  function automatic longint unsigned block_at(longint unsigned node, int unsigned offset);
    return node * 8 + offset;
  endfunction

  // Level-1 nodes that share one set of the level-1 cache
  localparam int unsigned L1Sets = Cfg.node_lines[0] / Cfg.node_ways[0];

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------

  // Cold fetches on every level, then hits and early releases
  task automatic test_veri_cold_then_hit();
    int unsigned reads_before[H+1];
    int          first_hit;
    begin_test("veri_cold_then_hit");
    veri(block_at(0, 1));
    veri(block_at(1, 2));
    veri(block_at(0, 5));
    quiesce();
    evict(block_at(0, 1));
    evict(block_at(0, 5));
    for (int k = 1; k <= H; k++) reads_before[k] = mem_reads[k];
    first_hit = next_id;
    veri(block_at(0, 1));
    veri(block_at(0, 5));
    final_check();
    // Both verified level-1 fills were clean, so the chains end at level 1 without a fetch
    for (int k = 1; k <= H; k++) begin
      if (mem_reads[k] != reads_before[k]) begin
        $display("ERROR: level %0d fetched a node for a chain that should end at level 1", k);
        errors++;
      end
    end
    for (int id = first_hit; id < next_id; id++) begin
      if (chains[id].end_level != 1) begin
        $display("ERROR: chain %0d ended at level %0d, expected 1", id, chains[id].end_level);
        errors++;
      end
    end
    end_test("veri_cold_then_hit");
  endtask

  // Design review row 1: an UPD chain missing at level 1, then a VERI chain under the same
  // level-2 node
  task automatic test_row1_upd_then_veri();
    begin_test("row1_upd_then_veri");
    preload(block_at(0, 3));
    upd(block_at(0, 3));
    veri(block_at(1, 4));
    upd(block_at(0, 3));
    veri(block_at(2, 6));
    final_check();
    end_test("row1_upd_then_veri");
  endtask

  // Design review row 2: an UPD chain that misses only at level 1
  task automatic test_row2_upd_misses_level1_only();
    int unsigned reads_before[H+1];
    begin_test("row2_upd_misses_level1_only");
    veri(block_at(1, 0));
    quiesce();
    for (int k = 1; k <= H; k++) reads_before[k] = mem_reads[k];
    preload(block_at(0, 2));
    upd(block_at(0, 2));
    quiesce();
    for (int k = 1; k <= H; k++) begin
      if (mem_reads[k] != reads_before[k] + ((k == 1) ? 1 : 0)) begin
        $display("ERROR: level %0d read %0d nodes for the update, expected %0d", k,
                 mem_reads[k] - reads_before[k], (k == 1) ? 1 : 0);
        errors++;
      end
    end
    final_check();
    end_test("row2_upd_misses_level1_only");
  endtask

  // Design review row 3: many updates to one block and one node, hash service loaded
  task automatic test_row3_one_node_loaded();
    begin_test("row3_one_node_loaded");
    relax_credits();
    hash_serial    = 1'b1;
    hash_ready_pct = 40;
    hash_lat_min   = 60;
    hash_lat_max   = 120;
    for (int i = 0; i < 8; i++) preload(block_at(0, i));
    for (int i = 0; i < 60; i++) begin
      if (i % 2 == 0) upd(block_at(0, 0));
      else upd(block_at(0, $urandom_range(7)));
    end
    final_check();
    if (cover_merged_end + cover_merged_fetcher == 0) begin
      $display("ERROR: no update merged under load");
      errors++;
    end
    end_test("row3_one_node_loaded");
  endtask

  // Design review row S2: the first update misses W at level 1 and X at level 2, the
  // second merges into X's entry while X is fetched, and X's check must still be compared
  task automatic test_case2_merged_fetcher();
    int unsigned forwarded_before;
    begin_test("case2_merged_fetcher");
    relax_credits();
    mem_lat_min      = 100;
    mem_lat_max      = 120;
    forwarded_before = cover_merged_fetcher;
    preload(block_at(0, 1));
    preload(block_at(1, 1));
    upd(block_at(0, 1));
    upd(block_at(1, 1));
    final_check();
    if (cover_merged_fetcher == forwarded_before) begin
      $display("ERROR: the merged fetcher did not continue as VERI");
      errors++;
    end
    end_test("case2_merged_fetcher");
  endtask

  // Row S2 with X tampered: the merged fetcher's check fails, nothing is released and
  // nothing from X or its child reaches a cache
  task automatic test_case2_tampered();
    logic [63:0] root_before;
    tree_node_t original_w;
    int unsigned forwarded_before;
    begin_test("case2_tampered");
    relax_credits();
    forwarded_before   = cover_merged_fetcher;
    mem_lat_min        = 100;
    mem_lat_max        = 120;
    root_before        = root_reg;
    original_w         = mem_store[key(1, 0)];
    tamper_on          = 1'b1;
    tamper_key         = key(2, 0);
    tamper_data        = mem_store[key(2, 0)];
    tamper_data[3][17] = ~tamper_data[3][17];
    preload(block_at(0, 1));
    preload(block_at(1, 1));
    upd(block_at(0, 1));
    upd(block_at(1, 1));
    last_progress = cycle;
    while (!abort && !pv_lock) begin
      if (stalled()) begin
        $display("ERROR: the tampered node fetched by a merged chain was never caught");
        errors++;
        abort = 1'b1;
      end
      step();
    end
    step(300);
    if (!abort) begin
      if (faults_seen.size() != 1 || faults_seen[0].kind != FaultNode ||
          faults_seen[0].level != 4'd2 || faults_seen[0].index != 40'd0 ||
          released_count != 0 || root_reg != root_before) begin
        $display("ERROR: expected one level-2 node fault and nothing released");
        errors++;
      end
      flush_req = 1'b1;
      step();
      flush_req = 1'b0;
      step(400);
      if (mem_store[key(1, 0)] != original_w || mem_store[key(2, 0)] != model_tree[key(2, 0)]) begin
        $display("ERROR: a node of the failed chains left its buffer");
        errors++;
      end
      if (cover_merged_fetcher == forwarded_before) begin
        $display("ERROR: the tampered node was not fetched by a merged chain");
        errors++;
      end
    end
    end_test("case2_tampered");
  endtask

  // Design review row S3: chains on uncached A, B, A, where A's entry takes the newest seq
  task automatic test_case3_aba();
    int unsigned multi_before;
    begin_test("case3_aba");
    relax_credits();
    multi_before = cover_multi_pop;
    preload(block_at(0, 1));
    preload(block_at(0, 2));
    preload(block_at(1, 1));
    upd(block_at(0, 1));
    upd(block_at(1, 1));
    upd(block_at(0, 2));
    final_check();
    if (cover_multi_pop == multi_before) begin
      $display("ERROR: no release popped an entry older than the released seq");
      errors++;
    end
    end_test("case3_aba");
  endtask

  // Full buffers: updates to more uncached level-1 nodes than a buffer holds
  task automatic test_full_buffers();
    int unsigned full_before;
    begin_test("full_buffers");
    relax_credits();
    full_before = cover_buffer_full;
    mem_lat_min = 80;
    mem_lat_max = 120;
    for (int n = 0; n < 2 * Cfg.spec_entries + 2; n++) preload(block_at(n % (RegionBlocks / 8), 0));
    for (int n = 0; n < 2 * Cfg.spec_entries + 2; n++) upd(block_at(n % (RegionBlocks / 8), 0));
    final_check();
    if (cover_buffer_full == full_before) begin
      $display("ERROR: the speculative buffer never filled");
      errors++;
    end
    end_test("full_buffers");
  endtask

  // Design review row 7: updates to three blocks of one cold level-1 node that hold every
  // update credit, with slow hash jobs, so that every level of the shared path takes new
  // updates while the job on its node is out and its buffer fills with versions of that
  // node. Each later update folds into the newest version, so no chain waits for an entry
  // and the chains end a few job times after the last one starts rather than one hash after
  // another. The root takes every update.
  task automatic test_fold_path_backlog();
    int unsigned     full_before;
    int unsigned     fold_before;
    longint unsigned last_start;
    longint unsigned backlog;
    longint unsigned limit;
    begin_test("fold_path_backlog");
    relax_credits();
    full_before    = cover_buffer_full;
    fold_before    = cover_fold;
    mem_lat_min    = 100;
    mem_lat_max    = 120;
    hash_lat_min   = 80;
    hash_lat_max   = 100;
    hash_ready_pct = 100;
    for (int o = 0; o < 3; o++) preload(block_at(5, o));
    for (int i = 0; i < 4 * upd_credits && !abort; i++) upd(block_at(5, i % 3));
    last_start = cycle;
    quiesce();
    backlog = cycle - last_start;
    // One job and its level stages a level, two more for the job out when the last chain
    // arrives and for its release
    limit = longint'(H + 2) * (hash_lat_max + 20);
    $display("[%0d] fold_path_backlog: %0d chains ended %0d cycles after the last started",
             cycle, next_id, backlog);
    $display("[%0d] fold_path_backlog: limit %0d cycles", cycle, limit);
    if (backlog > limit) begin
      $display("ERROR: chains on one path ended %0d cycles after the last started", backlog);
      errors++;
    end
    if (cover_buffer_full != full_before) begin
      $display("ERROR: a chain waited for a buffer entry on one path");
      errors++;
    end
    if (cover_fold == fold_before) begin
      $display("ERROR: no update folded into a version whose job was out");
      errors++;
    end
    final_check();
    end_test("fold_path_backlog");
  endtask

  // Pinned sets: releases into a level-1 set whose ways are all pinned go to memory. Nodes of
  // a second set, twice as many as the buffer has entries, keep the buffer full, so that
  // releases come while chains that probed the cached lines wait behind a chain that needs
  // an entry. Updates to a buffered node fold once the buffer is full and wait for nothing.
  task automatic test_pinned_sets();
    int unsigned memory_before;
    longint unsigned nodes[$];
    begin_test("pinned_sets");
    relax_credits();
    memory_before  = cover_pop_memory;
    hash_serial    = 1'b1;
    hash_ready_pct = 30;
    hash_lat_min   = 80;
    hash_lat_max   = 160;
    for (int i = 0; i < Cfg.node_ways[0] + 3; i++) nodes.push_back(i * L1Sets);
    for (int i = 0; L1Sets > 1 && i < 2 * Cfg.spec_entries; i++) nodes.push_back(1 + i * L1Sets);
    foreach (nodes[i]) begin
      for (int o = 0; o < 3; o++) preload(block_at(nodes[i], o));
    end
    for (int round = 0; round < 12; round++) begin
      foreach (nodes[i]) upd(block_at(nodes[i], $urandom_range(2)));
    end
    final_check();
    if (cover_pop_memory == memory_before) begin
      $display("ERROR: no release went to memory for a fully pinned set");
      errors++;
    end
    end_test("pinned_sets");
  endtask

  // An uncached level-2 node is tampered while its level-1 child sits in a buffer
  task automatic test_tamper_node();
    logic            [63:0] root_before;
    longint unsigned        node;
    longint unsigned        w;
    tree_node_t             original_w;
    int                     failing;
    begin_test("tamper_node");
    w                       = 1;
    node                    = w >> 3;
    original_w              = mem_store[key(1, w)];
    tamper_on               = 1'b1;
    tamper_key              = key(2, node);
    tamper_data             = mem_store[key(2, node)];
    tamper_data[(w+1)%8][5] = ~tamper_data[(w+1)%8][5];
    failing                 = next_id;
    root_before             = root_reg;
    preload(block_at(w, 2));
    upd(block_at(w, 2));
    veri(block_at(w, 5));
    last_progress = cycle;
    while (!abort && !pv_lock) begin
      if (stalled()) begin
        $display("ERROR: tampered node never failed its check");
        errors++;
        abort = 1'b1;
      end
      step();
    end
    step(200);
    if (!abort) begin
      if (faults_seen.size() != 1 || faults_seen[0].kind != FaultNode ||
          faults_seen[0].level != 4'd2 || faults_seen[0].index != 40'(node)) begin
        $display("ERROR: expected one node fault at level 2 node %0d", node);
        errors++;
      end
      if (released_count != failing) begin
        $display("ERROR: %0d chains released after the failing one", released_count - failing);
        errors++;
      end
      flush_req = 1'b1;
      step();
      flush_req = 1'b0;
      step(400);
      if (mem_store[key(1, w)] != original_w) begin
        $display("ERROR: the unverified level-1 node left its buffer");
        errors++;
      end
      if (root_reg != root_before) begin
        $display("ERROR: the root register took an update of a failed chain");
        errors++;
      end
    end
    end_test("tamper_node");
  endtask

  // A tampered counter block fails its level-0 check
  task automatic test_tamper_counter();
    longint unsigned block;
    begin_test("tamper_counter");
    block = block_at(1, 3);
    tamper_on = 1'b1;
    tamper_key = key(0, block);
    mem_store[key(0, block)][100] = ~mem_store[key(0, block)][100];
    veri(block);
    last_progress = cycle;
    while (!abort && !pv_lock) begin
      if (stalled()) begin
        $display("ERROR: tampered counter block never failed");
        errors++;
        abort = 1'b1;
      end
      step();
    end
    step(100);
    if (!abort && (faults_seen.size() != 1 || faults_seen[0].kind != FaultCounter ||
                   faults_seen[0].level != 4'd0 || faults_seen[0].index != 40'(block))) begin
      $display("ERROR: expected one counter fault for block %0d", block);
      errors++;
    end
    if (!abort && on_chip[block]) begin
      $display("ERROR: the tampered counter block was filled");
      errors++;
    end
    // Restore the block so that later tests start from a clean image
    mem_store[key(0, block)] = counters[block];
    end_test("tamper_counter");
  endtask

  // The path entry of an uncached level-k node is flipped, so the child fails against it at
  // level k-1 and the node fails against its parent at level k. The child's check is held
  // back until the node's mismatch has locked. The fault must still name the child, which
  // is the counter block itself for k = 1.
  task automatic test_tamper_path_entry(int unsigned level);
    string           name;
    longint unsigned w;
    longint unsigned block;
    longint unsigned child;
    longint unsigned locked_at;
    longint unsigned lower_at;
    longint          lower_pair;
    bit              lower_pending;
    name = $sformatf("tamper_path_entry_l%0d", level);
    begin_test(name);
    w     = 1;
    block = block_at(w, 5);
    child = block >> (3 * (level - 1));
    tamper_on   = 1'b1;
    tamper_key  = key(level, child >> 3);
    tamper_data = mem_store[tamper_key];
    tamper_data[child%8][11] = ~tamper_data[child%8][11];
    if (level == 1) begin
      check_delay_min = 1500;
      check_delay_max = 1500;
    end else begin
      hash_slow_level  = level - 1;
      hash_slow_cycles = 1500;
    end
    lower_pair = longint'(next_id) * 16 + longint'(level - 1);
    veri(block);
    last_progress = cycle;
    while (!abort && !pv_lock) begin
      if (stalled()) begin
        $display("ERROR: the flipped path entry never failed a check");
        errors++;
        abort = 1'b1;
      end
      step();
    end
    locked_at     = cycle;
    lower_pending = !seen_check.exists(lower_pair);
    if (!abort && !pv_fault_pending) begin
      $display("ERROR: the lock does not show its fault as pending");
      errors++;
    end
    while (!abort && !seen_check.exists(lower_pair)) begin
      if (stalled()) begin
        $display("ERROR: the level-%0d check never arrived", level - 1);
        errors++;
        abort = 1'b1;
      end
      step();
    end
    lower_at = cycle;
    step(50);
    if (!abort && !lower_pending) begin
      $display("ERROR: the level-%0d check arrived before the lock", level - 1);
      errors++;
    end
    if (!abort && pv_fault_pending) begin
      $display("ERROR: the fault is still pending after it was reported");
      errors++;
    end
    if (!abort && level == 1) expect_one_fault(FaultCounter, 0, block);
    if (!abort && level > 1) expect_one_fault(FaultNode, level - 1, child);
    if (!abort && released_count != 0) begin
      $display("ERROR: %0d chains released after the failed one", released_count);
      errors++;
    end
    $display("%s: level-%0d check %0d cycles after the lock", name, level - 1,
             lower_at - locked_at);
    end_test(name);
  endtask

  // Two updates to one counter block that merge at level 1, cold and then warm
  task automatic test_two_updates_merge();
    int unsigned merged_before;
    begin_test("two_updates_merge");
    relax_credits();
    merged_before = cover_merged_fetcher + cover_merged_end;
    preload(block_at(3, 3));
    upd(block_at(3, 3));
    upd(block_at(3, 3));
    quiesce();
    hash_serial    = 1'b1;
    hash_ready_pct = 30;
    hash_lat_min   = 80;
    hash_lat_max   = 120;
    for (int i = 0; i < 3; i++) upd(block_at(3, 3));
    final_check();
    if (cover_merged_fetcher + cover_merged_end == merged_before) begin
      $display("ERROR: the two updates never merged");
      errors++;
    end
    end_test("two_updates_merge");
  endtask

  // Design review row S6: early release of a VERI chain behind a slow update chain
  task automatic test_early_release();
    int          early_before;
    int          update_id;
    int unsigned reads_before;
    begin_test("early_release");
    veri(block_at(4, 0));
    quiesce();
    evict(block_at(4, 0));
    early_before = early_count;
    mem_lat_min  = 300;
    mem_lat_max  = 320;
    preload(block_at(5, 1));
    update_id = next_id;
    reads_before = mem_reads[1];
    upd(block_at(5, 1));
    while (!abort && mem_reads[1] == reads_before) step();
    mem_lat_min = 20;
    mem_lat_max = 40;
    veri(block_at(4, 0));
    while (!abort && !on_chip[block_at(4, 0)]) step();
    if (early_count == early_before || released_count > update_id) begin
      $display("ERROR: the VERI chain was not filled early, %0d released", released_count);
      errors++;
    end
    final_check();
    end_test("early_release");
  endtask

  // Random traffic over a few hot level-1 nodes and the rest of the region
  task automatic random_traffic(int operations, int hot_nodes);
    for (int i = 0; i < operations && !abort; i++) begin
      longint unsigned block;
      int              choice;
      if ($urandom_range(99) < 80) begin
        block = block_at(
            $urandom_range(
                hot_nodes - 1
            ) * (($urandom_range(
                1
            ) == 0) ? 1 : L1Sets) % (RegionBlocks / 8),
            $urandom_range(
                7)
        );
      end else begin
        block = $urandom_range(RegionBlocks - 1);
      end
      choice = $urandom_range(99);
      if (on_chip[block]) begin
        if (choice < 85) upd(block);
        else evict(block);
      end else if (!veri_live[block]) begin
        if (choice < 70) veri(block);
        else if (mem_store[key(0, block)] == counters[block]) preload(block);
      end
      if ($urandom_range(99) < 10) step($urandom_range(30));
    end
  endtask

  task automatic test_random(int seed, int operations);
    string name;
    name = $sformatf("random_%0d", seed);
    begin_test(name);
    void'($urandom(seed));
    mem_lat_min    = $urandom_range(40, 5);
    mem_lat_max    = mem_lat_min + $urandom_range(120);
    mem_ready_pct  = $urandom_range(100, 30);
    hash_lat_min   = $urandom_range(60, 10);
    hash_lat_max   = hash_lat_min + $urandom_range(80);
    hash_ready_pct = $urandom_range(100, 20);
    hash_serial    = $urandom_range(1);
    root_ready_pct = $urandom_range(100, 30);
    random_traffic(operations, 4);
    final_check();
    end_test(name);
  endtask

  // A read error on a node fails its check, and a write-back error is a node fault
  task automatic test_memory_errors();
    longint unsigned w;
    begin_test("memory_errors");
    w           = 2;
    error_on    = 1'b1;
    error_write = 1'b0;
    error_key   = key(1, w);
    veri(block_at(w, 1));
    last_progress = cycle;
    while (!abort && !pv_lock) begin
      if (stalled()) begin
        $display("ERROR: a node read error never failed its chain");
        errors++;
        abort = 1'b1;
      end
      step();
    end
    step(50);
    if (!abort && (faults_seen.size() != 1 || faults_seen[0].kind != FaultNode ||
                   faults_seen[0].level != 4'd1 || faults_seen[0].index != 40'(w) ||
                   released_count != 0 || on_chip[block_at(
            w, 1
        )])) begin
      $display("ERROR: expected a level-1 node fault for node %0d and no release", w);
      errors++;
    end
    end_test("memory_errors");

    begin_test("memory_write_error");
    preload(block_at(w, 1));
    upd(block_at(w, 1));
    quiesce();
    error_on    = 1'b1;
    error_write = 1'b1;
    error_key   = key(1, w);
    flush_req   = 1'b1;
    step();
    flush_req = 1'b0;
    last_progress = cycle;
    while (!abort && faults_seen.size() == 0) begin
      if (stalled()) begin
        $display("ERROR: a write-back error raised no fault");
        errors++;
        abort = 1'b1;
      end
      step();
    end
    if (!abort && (faults_seen[0].kind != FaultNode || faults_seen[0].level != 4'd1 ||
                   faults_seen[0].index != 40'(w))) begin
      $display("ERROR: expected a level-1 node fault for the write-back of node %0d", w);
      errors++;
    end
    step(100);
    end_test("memory_write_error");
  endtask


  // ---------------------------------------------------------------------------------------
  // Counterexamples of the protocol models, one test each
  // ---------------------------------------------------------------------------------------

  // Waits for the lock, then for the chains to settle
  task automatic wait_lock(string what);
    last_progress = cycle;
    while (!abort && !pv_lock) begin
      if (stalled()) begin
        $display("ERROR: %s never locked the region", what);
        errors++;
        abort = 1'b1;
      end
      step();
    end
    step(200);
  endtask

  function automatic void expect_one_fault(fault_kind_e kind, int unsigned level,
                                           longint unsigned index);
    if (faults_seen.size() != 1 || faults_seen[0].kind != kind ||
        32'(faults_seen[0].level) != level || faults_seen[0].index != 40'(index)) begin
      $display("ERROR: expected one fault of kind %0d at level %0d index %0d", kind, level, index);
      errors++;
    end
  endfunction

  // In-order emission: two writes to one block with cold level-1 and level-2 nodes, hash
  // results returned newest first. Level 1 must still emit seq 0 before seq 1.
  task automatic test_emit_order_two_writes();
    begin_test("emit_order_two_writes");
    relax_credits();
    hash_reverse = 1'b1;
    preload(block_at(6, 2));
    upd(block_at(6, 2));
    upd(block_at(6, 2));
    veri(block_at(6, 5));
    upd(block_at(6, 2));
    final_check();
    end_test("emit_order_two_writes");
  endtask

  // End records: a write hit at level 1 whose level-2 node was evicted, with the level-2
  // fetch delayed. The chain is released only after the root's end record.
  task automatic test_end_record_write_hit();
    int unsigned     sets;
    int unsigned     nodes;
    int unsigned     reads_before[H+1];
    longint unsigned w;
    int              id;
    sets  = Cfg.node_lines[1] / Cfg.node_ways[1];
    nodes = region_blocks / 64;
    if (H < 2 || nodes / sets <= Cfg.node_ways[1]) begin
      skipped_tests++;
      $display("[%0d] SKIP end_record_write_hit: no level-2 set overflows within the region",
               cycle);
      return;
    end
    begin_test("end_record_write_hit");
    w = 1;
    veri(block_at(w, 0));
    quiesce();
    // Overfill the level-2 set of node 0 through level-1 nodes outside w's set
    for (int n = 1; n <= 2 * Cfg.node_ways[1]; n++) veri(block_at(8 * (n * sets) + 2, 0));
    quiesce();
    for (int k = 1; k <= H; k++) reads_before[k] = mem_reads[k];
    mem_lat_min = 300;
    mem_lat_max = 320;
    preload(block_at(w, 3));
    id = next_id;
    upd(block_at(w, 3));
    quiesce();
    if (mem_reads[1] != reads_before[1] || mem_reads[2] != reads_before[2] + 1) begin
      $display("ERROR: the write did not hit level 1 and miss level 2");
      errors++;
    end
    if (chains[id].end_level != H + 1) begin
      $display("ERROR: the write ended at level %0d, not at the root", chains[id].end_level);
      errors++;
    end
    final_check();
    end_test("end_record_write_hit");
  endtask

  // Due records: a read miss under a cached level-1 node, memory replaying the previous
  // counter block and the counter-block hash held back. No fill, a counter fault, a lock.
  task automatic test_due_counter_replay();
    longint unsigned block;
    tree_node_t      previous;
    begin_test("due_counter_replay");
    block = block_at(3, 1);
    veri(block_at(3, 0));
    quiesce();
    previous = mem_store[key(0, block)];
    preload(block);
    upd(block);
    quiesce();
    evict(block);
    check_delay_max = 400;
    tamper_on       = 1'b1;
    tamper_key      = key(0, block);
    tamper_data     = previous;
    veri(block);
    wait_lock("a replayed counter block");
    if (!abort) begin
      expect_one_fault(FaultCounter, 0, block);
      if (on_chip[block]) begin
        $display("ERROR: the replayed counter block was filled");
        errors++;
      end
    end
    end_test("due_counter_replay");
  endtask

  // Pop on older or equal: write B, read A, write B with both level-1 nodes cold, so that
  // B's merged entry stands ahead of A's
  task automatic test_pop_bab();
    int unsigned multi_before;
    begin_test("pop_bab");
    relax_credits();
    multi_before = cover_multi_pop;
    mem_lat_min  = 60;
    mem_lat_max  = 80;
    preload(block_at(1, 4));
    upd(block_at(1, 4));
    veri(block_at(0, 6));
    upd(block_at(1, 4));
    final_check();
    if (cover_multi_pop == multi_before) begin
      $display("ERROR: no release popped an entry older than the released seq");
      errors++;
    end
    end_test("pop_bab");
  endtask

  // Row S2 with a replay: memory returns the previous version of X to the chain that
  // fetched it and was then merged. Level-2 fault, nothing released.
  task automatic test_case2_replay();
    tree_node_t previous_x;
    logic [63:0] root_before;
    begin_test("case2_replay");
    relax_credits();
    previous_x = mem_store[key(2, 0)];
    preload(block_at(2, 2));
    upd(block_at(2, 2));
    final_check();
    reset_keep();
    mem_lat_min = 100;
    mem_lat_max = 120;
    root_before = root_reg;
    tamper_on   = 1'b1;
    tamper_key  = key(2, 0);
    tamper_data = previous_x;
    preload(block_at(0, 1));
    preload(block_at(1, 1));
    upd(block_at(0, 1));
    upd(block_at(1, 1));
    wait_lock("a replayed level-2 node");
    if (!abort) begin
      expect_one_fault(FaultNode, 2, 0);
      if (released_count != 0 || root_reg != root_before) begin
        $display("ERROR: a chain was released after the replayed node");
        errors++;
      end
    end
    end_test("case2_replay");
  endtask

  // Early fill with two reads: the older one waits for a slow level-1 fetch, the newer one
  // ends at a cached level-1 node and is filled first
  task automatic test_early_two_reads();
    begin_test("early_two_reads");
    veri(block_at(5, 0));
    quiesce();
    mem_lat_min = 300;
    mem_lat_max = 320;
    veri(block_at(4, 0));
    mem_lat_min = 20;
    mem_lat_max = 40;
    veri(block_at(5, 1));
    while (!abort && !on_chip[block_at(5, 1)]) step();
    if (!chains[2].early || chains[1].released) begin
      $display("ERROR: the second read was not filled before the first passed");
      errors++;
    end
    final_check();
    end_test("early_two_reads");
  endtask

  // Pinned lines: two writes to a cached node while its hash job is out, and a fill into
  // the same set. The node keeps its line, the fill goes to another way or to memory.
  task automatic test_pinned_line();
    begin_test("pinned_line");
    relax_credits();
    for (int n = 0; n < Cfg.node_ways[0]; n++) veri(block_at(n * L1Sets, 0));
    quiesce();
    hash_serial    = 1'b1;
    hash_ready_pct = 30;
    hash_lat_min   = 150;
    hash_lat_max   = 200;
    upd(block_at(0, 0));
    upd(block_at(0, 0));
    veri(block_at(Cfg.node_ways[0] * L1Sets, 0));
    upd(block_at(0, 0));
    final_check();
    end_test("pinned_line");
  endtask

  // More counter fetches than MSHRs, which the counter cache never starts. The level-0
  // check records fill the verifier's record pool before any expect arrives, and the one
  // that finds the pool full fails closed: a counter fault for its block and a lock. The
  // pool's own assertion that it never overflows is switched off for this case.
  task automatic test_pverify_pool_full();
    int              pool;
    longint unsigned overflow_block;
    begin_test("pverify_pool_full");
    pool            = Cfg.ctr_mshrs;
    mem_lat_min     = 300;
    mem_lat_max     = 320;
    check_delay_max = 0;
    overflow_block  = block_at(pool, 0);
    $assertoff(0, tb_tree.u_pverify.g_pair[0].u_pair.no_pool_overflow);
    for (int i = 0; i <= pool; i++) begin
      start_chain(1'b0, block_at(i, 0), '0, 1'b0, 1'b0);
      step();
    end
    // The lock must follow the overflowing check at once, long before any expect can
    // arrive from level 1 and end up in the pool itself
    for (int wait_cycles = 0; wait_cycles < 40 && !pv_lock; wait_cycles++) step();
    if (!pv_lock) begin
      $display("ERROR: the check record that found the pool full did not fail at once");
      errors++;
    end
    wait_lock("a check record that found the pool full");
    $asserton(0, tb_tree.u_pverify.g_pair[0].u_pair.no_pool_overflow);
    if (!abort) expect_one_fault(FaultCounter, 0, overflow_block);
    if (!abort && released_count != 0) begin
      $display("ERROR: %0d chains released after the pool overflowed", released_count);
      errors++;
    end
    end_test("pverify_pool_full");
  endtask

  // Two mismatches reach the verifier in one cycle: the older chain's level-H check against a
  // wrong root expect, and the younger chain's tampered counter block at level 0. The bench
  // holds back the root expect and the level-0 check until both partners are in, and lets
  // them go in the same cycle. The fault must name the older chain's level-H node.
  task automatic test_pverify_two_mismatches();
    int              older;
    int              younger;
    longint unsigned older_block;
    longint unsigned younger_block;
    int unsigned     together;
    begin_test("pverify_two_mismatches");
    relax_credits();
    older_block      = block_at(0, 1);
    younger_block    = block_at(1, 2);
    root_expect_hold = 1'b1;
    older            = next_id;
    veri(older_block);
    while (!abort && check_q.size() != 0) step();
    check_delay_min = 1000000;
    check_delay_max = 1000000;
    tamper_on       = 1'b1;
    tamper_key      = key(0, younger_block);
    tamper_data     = mem_store[key(0, younger_block)];
    tamper_data[2][9] = ~tamper_data[2][9];
    younger         = next_id;
    veri(younger_block);
    last_progress = cycle;
    while (!abort && !(seen_check.exists(longint'(older) * 16 + H) &&
                       seen_expect.exists(longint'(younger) * 16))) begin
      if (stalled() || pv_lock) begin
        $display("ERROR: the held records' partners never arrived");
        errors++;
        abort = 1'b1;
      end
      step();
    end
    together = 0;
    if (!abort) begin
      check_q[0].at       = cycle;
      root_expect_release = 1'b1;
      step();
      root_expect_release = 1'b0;
      for (int i = 0; i < 20 && !pv_lock; i++) begin
        if ($countones(u_pverify.bad_valid) > 1) together++;
        step();
      end
      if ($countones(u_pverify.bad_valid) > 1) together++;
    end
    wait_lock("two mismatches in one cycle");
    if (!abort && together == 0) begin
      $display("ERROR: the two mismatches did not reach the verifier in one cycle");
      errors++;
    end
    if (!abort) expect_one_fault(FaultNode, H, 0);
    if (!abort && released_count != 0) begin
      $display("ERROR: %0d chains released after two mismatches", released_count);
      errors++;
    end
    end_test("pverify_two_mismatches");
  endtask

  // Level pipeline cases. Each one sweeps the delay of its second event over a few cycles so
  // that one run of the sweep meets the first event, and a cover count shows that it did.

  // A trusted write to a cached node, then a read miss of the same block right behind it.
  // The read's expected entry must be the one the write left in the line.
  task automatic test_pipe_store_reread();
    int unsigned reread_before;
    begin_test("pipe_store_reread");
    relax_credits();
    reread_before = cover_store_reread;
    veri(block_at(6, 0));
    quiesce();
    for (int delay = 0; delay < 5 && !abort; delay++) begin
      upd(block_at(6, 0));
      evict(block_at(6, 0));
      step(delay);
      veri(block_at(6, 0));
      quiesce();
    end
    final_check();
    if (cover_store_reread == reread_before) begin
      $display("ERROR: no read of a line right behind a trusted write to it");
      errors++;
    end
    end_test("pipe_store_reread");
  endtask

  // Trusted writes to every cached node of one level-1 set, kept up while a read miss of
  // another node of that set is fetched and released. The release finds every way pinned
  // and goes to memory, and nothing hangs.
  task automatic test_pipe_pin_apply();
    int unsigned memory_before;
    longint unsigned other;
    begin_test("pipe_pin_apply");
    relax_credits();
    memory_before = cover_pop_memory;
    other = Cfg.node_ways[0] * L1Sets;
    for (int n = 0; n < Cfg.node_ways[0]; n++) begin
      veri(block_at(n * L1Sets, 0));
      for (int o = 1; o <= 6; o++) preload(block_at(n * L1Sets, o));
    end
    quiesce();
    mem_lat_min  = 20;
    mem_lat_max  = 30;
    hash_lat_min = 60;
    hash_lat_max = 80;
    for (int delay = 0; delay < 6 && !abort; delay++) begin
      for (int round = 0; round < 20 && !abort; round++) begin
        for (int n = 0; n < Cfg.node_ways[0]; n++) upd(block_at(n * L1Sets, 1 + delay));
        if (round == 2) veri(block_at(other, delay));
        step(2 + delay);
      end
      quiesce();
    end
    final_check();
    if (cover_pop_memory == memory_before) begin
      $display("ERROR: no release met a set with every way pinned");
      errors++;
    end
    end_test("pipe_pin_apply");
  endtask

  // Two speculative writes to one uncached node with the hash port free. The hash sent up
  // for the second chain covers both updates.
  task automatic test_pipe_grant_yields();
    int unsigned merge_before;
    begin_test("pipe_grant_yields");
    relax_credits();
    merge_before = cover_merge;
    for (int delay = 0; delay < 6 && !abort; delay++) begin
      hash_ready_pct = 100;
      hash_lat_min   = 20;
      hash_lat_max   = 30;
      preload(block_at(3, 0));
      preload(block_at(3, 1));
      upd(block_at(3, 0));
      step(delay);
      upd(block_at(3, 1));
      final_check();
      reset_keep();
    end
    if (cover_merge == merge_before) begin
      $display("ERROR: the second write never merged into the first one's entry");
      errors++;
    end
    end_test("pipe_grant_yields");
  endtask

  // Two speculative writes to an uncached node, the second timed against the fetch
  // response of the first. The hash sent up covers both updates.
  task automatic test_pipe_fill_merge();
    int unsigned fill_before;
    begin_test("pipe_fill_merge");
    relax_credits();
    fill_before = cover_fill_merge;
    for (int delay = 0; delay < 10 && !abort; delay++) begin
      mem_lat_min   = 40;
      mem_lat_max   = 40;
      mem_ready_pct = 100;
      preload(block_at(4, 2));
      preload(block_at(4, 3));
      upd(block_at(4, 2));
      step(34 + delay);
      upd(block_at(4, 3));
      final_check();
      reset_keep();
    end
    if (cover_fill_merge == fill_before) begin
      $display("ERROR: no merge close to a fill");
      errors++;
    end
    end_test("pipe_fill_merge");
  endtask

  // A read miss on an uncached node, then a speculative write to it timed against the
  // read's release. The entry stays in the buffer until the write's chain passes.
  task automatic test_pipe_pop_merge();
    int unsigned pop_merge_before;
    begin_test("pipe_pop_merge");
    relax_credits();
    pop_merge_before = cover_pop_merge;
    for (int delay = 0; delay < 12 && !abort; delay++) begin
      int              read_id;
      longint unsigned check_at;
      // The read's level-0 check comes late, so its chain ends first and its release
      // follows the check by a fixed few cycles
      mem_lat_min     = 30;
      mem_lat_max     = 30;
      mem_ready_pct   = 100;
      root_ready_pct  = 100;
      check_delay_min = 200;
      check_delay_max = 200;
      preload(block_at(5, 1));
      read_id = next_id;
      veri(block_at(5, 0));
      check_at = cycle + 200;
      foreach (check_q[i]) if (check_q[i].rec.seq == SeqWidth'(read_id)) check_at = check_q[i].at;
      while (!abort && cycle + 8 < check_at + delay) step();
      upd(block_at(5, 1));
      final_check();
      reset_keep();
    end
    if (cover_pop_merge == pop_merge_before) begin
      $display("ERROR: no merge into an entry whose chain waited for its release");
      errors++;
    end
    end_test("pipe_pop_merge");
  endtask

  // Buffer rows, review row R1: updates to every entry of one uncached node, back to back,
  // while its hash job waits. Each new version is a copy of the sealed row, and the next
  // update merges into the copy in the cycles right after it lands. The rounds are bursts
  // with growing gaps between them, so that a burst meets a version whose job is already out.
  // Back to back, the large build takes every update into the row while the node is still
  // being fetched.
  task automatic test_rows_consecutive_updates();
    int unsigned copy_merge_before;
    begin_test("rows_consecutive_updates");
    relax_credits();
    copy_merge_before = cover_copy_merge;
    hash_serial       = 1'b1;
    hash_ready_pct    = 20;
    hash_lat_min      = 100;
    hash_lat_max      = 150;
    for (int o = 0; o < 8; o++) preload(block_at(7, o));
    for (int round = 0; round < 6 && !abort; round++) begin
      for (int o = 0; o < 8; o++) upd(block_at(7, o));
      step(100 + 50 * round);
    end
    final_check();
    if (cover_copy_merge == copy_merge_before) begin
      $display("ERROR: no update merged into a row right behind its copy");
      errors++;
    end
    end_test("rows_consecutive_updates");
  endtask

  // Buffer rows, review row R2: a second update to a node that the first update is still
  // fetching, swept over the time left before the node arrives, once on the same entry.
  // It lands in the filling row under the row's mask, and the root and memory checks show
  // that neither the fill nor the check hash of the fetched node lost it.
  task automatic test_rows_update_while_filling();
    int unsigned mask_before;
    begin_test("rows_update_while_filling");
    relax_credits();
    mask_before = cover_fill_mask;
    for (int delay = 0; delay < 12 && !abort; delay++) begin
      int unsigned second;
      second        = (delay == 5) ? 1 : 2 + (delay % 6);
      mem_lat_min   = 40;
      mem_lat_max   = 40;
      mem_ready_pct = 100;
      preload(block_at(3, 1));
      preload(block_at(3, second));
      upd(block_at(3, 1));
      step(3 * delay);
      upd(block_at(3, second));
      final_check();
      reset_keep();
    end
    if (cover_fill_mask == mask_before) begin
      $display("ERROR: no update landed in a row that was still being filled");
      errors++;
    end
    end_test("rows_update_while_filling");
  endtask

  // Buffer rows, review row R3: releases into full level-1 sets with dirty victims while
  // the memory holds off most requests, so write-backs wait with their data in the level
  // while later fetches and releases go on
  task automatic test_rows_writeback_backpressure();
    int unsigned victim_before;
    int unsigned held_before;
    longint unsigned nodes[$];
    begin_test("rows_writeback_backpressure");
    relax_credits();
    victim_before = cover_pop_victim;
    held_before   = cover_write_held;
    mem_ready_pct = 15;
    mem_lat_min   = 60;
    mem_lat_max   = 150;
    for (int i = 0; i < Cfg.node_ways[0] + 3; i++) nodes.push_back(i * L1Sets);
    for (int i = 0; L1Sets > 1 && i < 2 * Cfg.spec_entries; i++) nodes.push_back(1 + i * L1Sets);
    foreach (nodes[i]) begin
      for (int o = 1; o < 4; o++) preload(block_at(nodes[i], o));
    end
    for (int round = 0; round < 8 && !abort; round++) begin
      foreach (nodes[i]) begin
        veri(block_at(nodes[i], 0));
        upd(block_at(nodes[i], 1 + (round % 3)));
      end
      foreach (nodes[i]) evict(block_at(nodes[i], 0));
    end
    final_check();
    if (cover_pop_victim == victim_before || cover_write_held == held_before) begin
      $display("ERROR: no release wrote back a dirty victim while the memory held writes off");
      errors++;
    end
    end_test("rows_writeback_backpressure");
  endtask

  // A dirty level-1 node is evicted by releases into its set and is read again right
  // behind its own write-back, swept over the delay between the two, with the memory slow
  // to take requests. The refetch must return the node that was written back.
  task automatic test_release_writeback_same_node();
    int unsigned refetch_before;
    begin_test("release_writeback_same_node");
    relax_credits();
    refetch_before = cover_refetch;
    mem_ready_pct  = 30;
    mem_lat_min    = 40;
    mem_lat_max    = 80;
    veri(block_at(0, 0));
    quiesce();
    for (int delay = 0; delay < 6 && !abort; delay++) begin
      upd(block_at(0, 0));
      upd(block_at(0, 0));
      quiesce();
      for (int i = 1; i <= Cfg.node_ways[0]; i++) veri(block_at(i * L1Sets, delay % 8));
      step(20 * delay);
      upd(block_at(0, 0));
      veri(block_at(0, 1 + (delay % 7)));
      quiesce();
      for (int i = 1; i <= Cfg.node_ways[0]; i++) evict(block_at(i * L1Sets, delay % 8));
      evict(block_at(0, 1 + (delay % 7)));
    end
    final_check();
    if (cover_refetch == refetch_before) begin
      $display("ERROR: no node was read again right behind its write-back");
      errors++;
    end
    end_test("release_writeback_same_node");
  endtask

  // Many probes of the cached nodes of one level-1 set, while fetches of other nodes of that
  // set keep releasing into it. Updates to nodes of a second set, twice as many as the
  // buffer has entries, keep the buffer full, so that releases come while probes hold the
  // lines. A pinned line is never the victim, and every chain passes. Probes that found
  // their node on chip but got no pin are counted and printed.
  task automatic test_pins_many_probes();
    int unsigned memory_before;
    int unsigned refused_before;
    int          crowd;
    begin_test("pins_many_probes");
    relax_credits();
    memory_before  = cover_pop_memory;
    refused_before = cover_probe_refused;
    hash_serial    = 1'b1;
    hash_ready_pct = 30;
    hash_lat_min   = 80;
    hash_lat_max   = 140;
    crowd = (L1Sets > 1) ? 2 * Cfg.spec_entries : 0;
    for (int n = 0; n < Cfg.node_ways[0]; n++) begin
      veri(block_at(n * L1Sets, 0));
      for (int o = 1; o < 8; o++) preload(block_at(n * L1Sets, o));
    end
    for (int i = 0; i < crowd; i++) preload(block_at(1 + i * L1Sets, 0));
    quiesce();
    for (int round = 0; round < 12 && !abort; round++) begin
      for (int n = 0; n < Cfg.node_ways[0]; n++) begin
        upd(block_at(n * L1Sets, 1 + (round % 7)));
        upd(block_at(n * L1Sets, 1 + ((round + 3) % 7)));
      end
      for (int i = 0; i < crowd; i++) upd(block_at(1 + i * L1Sets, 0));
      veri(block_at((Cfg.node_ways[0] + (round % 3)) * L1Sets, round % 8));
    end
    quiesce();
    for (int r = 0; r < 3; r++) begin
      for (int o = 0; o < 8; o++) evict(block_at((Cfg.node_ways[0] + r) * L1Sets, o));
    end
    final_check();
    $display("pins_many_probes: %0d probes of on-chip nodes answered off chip",
             cover_probe_refused - refused_before);
    if (cover_pop_memory == memory_before) begin
      $display("ERROR: no release met a set with every way pinned");
      errors++;
    end
    end_test("pins_many_probes");
  endtask

  // Level-1 pins as counts beside the tags: the cached nodes of one level-1 set are probed
  // more often than the level has pin slots while its chain queue is backed up, and nodes
  // of other sets sharing that set are fetched and released into it. Updates to nodes of a
  // second set, twice as many as the buffer has entries, keep the buffer full. Every probe
  // of a cached node is pinned, a counted line is never the victim, and the tree checks
  // pass.
  task automatic test_pins_count_under_eviction();
    int unsigned skip_before;
    int unsigned refused_before;
    // The formal build's two ways need more probes each to hold more than its two slots
    int          per_node = (Cfg.spec_entries < 4) ? 5 : 3;
    int          crowd = (L1Sets > 1) ? 2 * Cfg.spec_entries : 0;
    begin_test("pins_count_under_eviction");
    relax_credits();
    skip_before    = cover_count_skip;
    refused_before = cover_cached_refused;
    line_pins_peak = 0;
    hash_serial    = 1'b1;
    hash_ready_pct = 15;
    hash_lat_min   = 80;
    hash_lat_max   = 140;
    for (int n = 0; n < Cfg.node_ways[0]; n++) begin
      veri(block_at(n * L1Sets, 0));
      for (int o = 1; o < 8; o++) preload(block_at(n * L1Sets, o));
    end
    for (int i = 0; i < crowd; i++) preload(block_at(1 + i * L1Sets, 0));
    quiesce();
    for (int round = 0; round < 8 && !abort; round++) begin
      veri(block_at((Cfg.node_ways[0] + (round % 3)) * L1Sets, round % 8));
      for (int n = 0; n < Cfg.node_ways[0]; n++) begin
        for (int i = 0; i < per_node; i++) begin
          upd(block_at(n * L1Sets, 1 + ((round + n + 2 * i) % 7)));
        end
      end
      for (int i = 0; i < crowd; i++) upd(block_at(1 + i * L1Sets, 0));
    end
    quiesce();
    for (int r = 0; r < 3; r++) begin
      for (int o = 0; o < 8; o++) evict(block_at((Cfg.node_ways[0] + r) * L1Sets, o));
    end
    final_check();
    $display("pins_count_under_eviction: %0d probe pins on lines at most, %0d pin slots",
             line_pins_peak, Cfg.spec_entries);
    if (cover_count_skip == skip_before || line_pins_peak <= int'(Cfg.spec_entries)) begin
      $display("ERROR: no release chose its way while more probes held lines than pin slots");
      errors++;
    end
    // The bench relaxes the formal build's credits past what its counts can hold
    if (cover_cached_refused != refused_before && (1 << PinCountWidth) > upd_credits) begin
      $display("ERROR: %0d probes of cached nodes answered off chip",
               cover_cached_refused - refused_before);
      errors++;
    end
    end_test("pins_count_under_eviction");
  endtask

  // Reset in mid-traffic, then a message in the first cycle after reset
  task automatic test_reset_mid_traffic();
    begin_test("reset_mid_traffic");
    random_traffic(40, 3);
    step(50);
    reset_begin();
    // Queued before reset ends, so it is presented in the first cycle after reset
    veri(block_at(2, 2));
    reset_end();
    random_traffic(40, 3);
    final_check();
    end_test("reset_mid_traffic");
  endtask

  // ---------------------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------------------

  // +test=name runs one test, random runs the random group
  string only_test;

  function automatic bit wanted(string name);
    return (only_test == "") || (only_test == name);
  endfunction

  initial begin
    int seed_base;
    // Reset falls after time 0, so that every flop sees its edge whatever its first value
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    probe_valid   = 1'b0;
    probe_block   = '0;
    flush_req     = 1'b0;
    cycle         = 0;
    last_progress = 0;
    passed_tests  = 0;
    failed_tests  = 0;
    skipped_tests = 0;
    known_failed_tests = 0;
    root_reg      = '0;
    // Loop bounds read at run time, which keeps Verilator from expanding the loops
    if (!$value$plusargs("entries=%d", entries_per_node)) entries_per_node = EntriesPerNode;
    if (!$value$plusargs("region=%d", region_blocks)) region_blocks = RegionBlocks;
    for (int b = 0; b < region_blocks; b++) begin
      counters[b] = '0;
      for (int w = 0; w < entries_per_node; w++) counters[b][64*w+:64] = {$urandom, $urandom};
      counters[b][511:497] = '0;
    end
    if (!$value$plusargs("seed=%d", seed_base)) seed_base = 1;
    if (!$value$plusargs("test=%s", only_test)) only_test = "";
    if (!$value$plusargs("known=%s", known_tests)) known_tests = "";
    void'($urandom(seed_base));

    if (wanted("veri_cold_then_hit")) test_veri_cold_then_hit();
    if (wanted("row1_upd_then_veri")) test_row1_upd_then_veri();
    if (wanted("row2_upd_misses_level1_only")) test_row2_upd_misses_level1_only();
    if (wanted("row3_one_node_loaded")) test_row3_one_node_loaded();
    if (wanted("case2_merged_fetcher")) test_case2_merged_fetcher();
    if (wanted("case2_tampered")) test_case2_tampered();
    if (wanted("case3_aba")) test_case3_aba();
    if (wanted("full_buffers")) test_full_buffers();
    if (wanted("fold_path_backlog")) test_fold_path_backlog();
    if (wanted("pinned_sets")) test_pinned_sets();
    if (wanted("two_updates_merge")) test_two_updates_merge();
    if (wanted("early_release")) test_early_release();
    if (wanted("tamper_node")) test_tamper_node();
    if (wanted("tamper_counter")) test_tamper_counter();
    for (int unsigned k = 1; k <= 2; k++) begin
      if (wanted($sformatf("tamper_path_entry_l%0d", k))) test_tamper_path_entry(k);
    end
    if (wanted("memory_errors")) test_memory_errors();
    if (wanted("reset_mid_traffic")) test_reset_mid_traffic();
    if (wanted("emit_order_two_writes")) test_emit_order_two_writes();
    if (wanted("end_record_write_hit")) test_end_record_write_hit();
    if (wanted("due_counter_replay")) test_due_counter_replay();
    if (wanted("pop_bab")) test_pop_bab();
    if (wanted("case2_replay")) test_case2_replay();
    if (wanted("early_two_reads")) test_early_two_reads();
    if (wanted("pinned_line")) test_pinned_line();
    if (wanted("pverify_pool_full")) test_pverify_pool_full();
    if (wanted("pverify_two_mismatches")) test_pverify_two_mismatches();
    if (wanted("pipe_store_reread")) test_pipe_store_reread();
    if (wanted("pipe_pin_apply")) test_pipe_pin_apply();
    if (wanted("pipe_grant_yields")) test_pipe_grant_yields();
    if (wanted("pipe_fill_merge")) test_pipe_fill_merge();
    if (wanted("pipe_pop_merge")) test_pipe_pop_merge();
    if (wanted("rows_consecutive_updates")) test_rows_consecutive_updates();
    if (wanted("rows_update_while_filling")) test_rows_update_while_filling();
    if (wanted("rows_writeback_backpressure")) test_rows_writeback_backpressure();
    if (wanted("release_writeback_same_node")) test_release_writeback_same_node();
    if (wanted("pins_many_probes")) test_pins_many_probes();
    if (wanted("pins_count_under_eviction")) test_pins_count_under_eviction();
    if (wanted("random")) begin
      for (int s = 0; s < 4; s++) test_random(seed_base * 100 + s, 150);
    end

    $display(
        "coverage: pop to memory %0d, merged fetcher %0d, merged end %0d, pending stall %0d, buffer full %0d, probe on chip %0d, multi pop %0d",
        cover_pop_memory, cover_merged_fetcher, cover_merged_end, cover_pending_stall,
        cover_buffer_full, cover_probe_on_chip, cover_multi_pop);
    $display(
        "coverage: store re-read %0d, merge %0d, merge after fill %0d, merge before release %0d",
        cover_store_reread, cover_merge, cover_fill_merge, cover_pop_merge);
    $display(
        "coverage: merge behind copy %0d, release with dirty victim %0d, write held %0d, read behind write-back %0d, probe on chip without pin %0d",
        cover_copy_merge, cover_pop_victim, cover_write_held, cover_refetch, cover_probe_refused);
    $display("coverage: update into a filling row %0d, fold into a version a job has read %0d",
             cover_fill_mask, cover_fold);
    $display("coverage: release past a counted line %0d, cached probe answered off chip %0d",
             cover_count_skip, cover_cached_refused);
    check_known_ran();
    if (skipped_tests != 0) $display("%0d skipped", skipped_tests);
    if (known_failed_tests != 0) $display("%0d known failures", known_failed_tests);
    $display("%0d passed, %0d failed", passed_tests, failed_tests);
    if (failed_tests != 0) $fatal(1, "tree bench failed");
    $finish;
  end

endmodule
