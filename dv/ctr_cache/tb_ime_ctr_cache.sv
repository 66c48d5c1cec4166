// Unit bench for ime_ctr_cache with ime_mem_mst and a reordering memory behind it

// The bench stands in for the host slave, the line data path, level 1 with the verifier, the
// AES hash port and the level-1 probe. A keyed non-cryptographic hash stands in for CMAC,
// because the unit only moves MACs. The reference model keeps every counter block, applies
// writes in arrival order, and keeps the level-1 entry of every block as its UPD chains set
// it, so a fetched block passes its check only if memory holds its newest content. The
// stand-in for level 1 counts the pins its probe answers take, and every pin must come back
// with an UPD chain of that node unless the test locks or drains.

// Bench code: processes use blocking assignments and loose integer widths on purpose, and
// some unit outputs are left open or unread
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PINCONNECTEMPTY */

`timescale 1ns / 1ps

module tb_ime_ctr_cache;
  import ime_pkg::*;

`ifdef SMALL
  localparam ime_cfg_t Cfg = CfgSmall;
  typedef mem128_req_t mem_req_t;
  typedef mem128_rsp_t mem_rsp_t;
`else
  localparam ime_cfg_t Cfg = CfgLarge;
  typedef mem512_req_t mem_req_t;
  typedef mem512_rsp_t mem_rsp_t;
`endif

  localparam int unsigned NumEnds = 3;
  localparam int unsigned Sets = Cfg.ctr_lines / Cfg.ctr_ways;
  localparam int unsigned Ways = Cfg.ctr_ways;
  localparam int unsigned MinorMax = (1 << Cfg.minor_width) - 1;
  localparam longint unsigned Watchdog = 400000;
  // Write-backs that may still leave once a drain has begun: sweep steps already in the four
  // pipeline stages, the six queued descriptors and the request register
  localparam int unsigned DrainWritebacks = 4 + 6 + 1;
  localparam logic [MemAddrWidth-1:0] MetaBase = 48'h40_0000_0000;

  typedef logic [BlockIdxWidth-1:0] block_t;
  typedef logic [LineIdxWidth-1:0] line_t;
  typedef logic [EntryWidth-1:0] entry_t;

  logic clk;
  logic rst_n;
  ctl_t ctl;
  logic lock;
  logic fault_pending;
  logic drain;
  logic writes_open;
  logic inc_pending;

  logic       req_valid;
  line_req_t  req;
  logic       req_ready;
  logic       ctr_valid;
  line_ctr_t  ctr;
  logic       ctr_ready;
  logic       meta_valid;
  meta_req_t  meta_req;
  logic       meta_ready;
  logic       meta_rsp_valid;
  meta_rsp_t  meta_rsp;
  logic       hash_valid;
  aes_req_t   hash_req;
  logic       hash_ready;
  logic       hash_rsp_valid;
  aes_rsp_t   hash_rsp;
  logic       chain_valid;
  chain_msg_t chain;
  logic [$clog2(Cfg.upd_credits+1)-1:0] chain_pins;
  logic       chain_ready;
  logic       check_valid;
  check_rec_t check;
  logic       check_ready;
  logic       release_valid;
  release_t   release_rec;
  logic [NumEnds-1:0] end_valid;
  end_rec_t [NumEnds-1:0] end_rec;
  logic       probe_valid;
  block_t     probe_node;
  logic       probe_ready;
  logic       probe_rsp_valid;
  logic       probe_on_chip;
  logic       overflow_valid;
  block_t     overflow_block;
  logic [MajorWidth-1:0] overflow_major;
  logic       overflow_ready;
  ctr_block_t overflow_ctr;
  logic       reenc_done_valid;
  logic       reenc_done_ready;
  logic       reenc_done_ok;
  logic [3:0] stop_loss_bound;
  logic       flush;
  logic       flush_done;
  logic       chains_live;
  logic       idle;
  logic       fault_valid;
  fault_t     fault;
  mem_req_t   mem_req;
  mem_rsp_t   mem_rsp;
  logic       mem_idle;

  ime_ctr_cache #(
      .Cfg    (Cfg),
      .NumEnds(NumEnds)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ctl_i            (ctl),
      .lock_i           (lock),
      .fault_pending_i  (fault_pending),
      .drain_i          (drain),
      .writes_open_i    (writes_open),
      .inc_pending_o    (inc_pending),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .req_ready_o      (req_ready),
      .ctr_valid_o      (ctr_valid),
      .ctr_o            (ctr),
      .ctr_ready_i      (ctr_ready),
      .meta_valid_o     (meta_valid),
      .meta_req_o       (meta_req),
      .meta_ready_i     (meta_ready),
      .meta_rsp_valid_i (meta_rsp_valid),
      .meta_rsp_i       (meta_rsp),
      .hash_valid_o     (hash_valid),
      .hash_req_o       (hash_req),
      .hash_ready_i     (hash_ready),
      .hash_rsp_valid_i (hash_rsp_valid),
      .hash_rsp_i       (hash_rsp),
      .chain_valid_o    (chain_valid),
      .chain_o          (chain),
      .chain_pins_o     (chain_pins),
      .chain_ready_i    (chain_ready),
      .check_valid_o    (check_valid),
      .check_o          (check),
      .check_ready_i    (check_ready),
      .release_valid_i  (release_valid),
      .release_i        (release_rec),
      .end_valid_i      (end_valid),
      .end_i            (end_rec),
      .probe_valid_o    (probe_valid),
      .probe_node_o     (probe_node),
      .probe_ready_i    (probe_ready),
      .probe_rsp_valid_i(probe_rsp_valid),
      .probe_on_chip_i  (probe_on_chip),
      .overflow_valid_o (overflow_valid),
      .overflow_block_o (overflow_block),
      .overflow_major_o (overflow_major),
      .overflow_ctr_o   (overflow_ctr),
      .overflow_ready_i (overflow_ready),
      .reenc_done_valid_i(reenc_done_valid),
      .reenc_done_ready_o(reenc_done_ready),
      .reenc_done_ok_i  (reenc_done_ok),
      .write_answer_valid_o(),
      .write_answer_slot_o(),
      .stop_loss_bound_o(stop_loss_bound),
      .flush_i          (flush),
      .flush_done_o     (flush_done),
      .chains_live_o    (chains_live),
      .chain_pending_o  (),
      .meta_idle_o      (),
      .idle_o           (idle),
      .fault_valid_o    (fault_valid),
      .fault_o          (fault)
  );

  ime_mem_mst #(
      .Cfg         (Cfg),
      .mem_req_t   (mem_req_t),
      .mem_rsp_t   (mem_rsp_t),
      .NumDataPorts(1),
      .NumMetaPorts(1),
      .MetaReadTags(16'(Cfg.ctr_mshrs))
  ) u_mem_mst (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ctl_i              (ctl),
      .data_rd_valid_i    (1'b0),
      .data_rd_req_i      ('0),
      .data_rd_ready_o    (),
      .data_rd_beat_valid_o(),
      .data_rd_beat_o      (),
      .data_rd_rsp_valid_o(),
      .data_rd_rsp_o      (),
      .data_wr_valid_i    (1'b0),
      .data_wr_req_i      ('0),
      .data_wr_ready_o    (),
      .data_wr_rsp_valid_o(),
      .data_wr_rsp_o      (),
      .meta_valid_i       (meta_valid),
      .meta_req_i         (meta_req),
      .meta_ready_o       (meta_ready),
      .meta_rsp_valid_o   (meta_rsp_valid),
      .meta_rsp_o         (meta_rsp),
      .mem_req_o          (mem_req),
      .mem_rsp_i          (mem_rsp),
      .idle_o             (mem_idle),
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
  // Bench bookkeeping
  // ---------------------------------------------------------------------------------------

  `include "ime_bench_tests.svh"

  task automatic finish_test(string name, int unsigned errors_before, int unsigned mem_before);
    $display("  at cycle %0d: %0d reads and %0d writes answered, %0d refused, %0d VERI and %0d UPD chains, %0d early fills, %0d persists and write-backs, %0d level-1 pins taken and %0d given back so far",
             cycle, answered_reads, answered_writes, refused_answers, veri_chains, upd_chains,
             early_fills, total_writebacks, pins_taken, pins_returned);
    count_test(name, (errors - errors_before) + (u_mem.errors - mem_before));
  endtask

  function automatic logic [MemAddrWidth-1:0] block_addr(block_t block);
    return MetaBase + (MemAddrWidth'(block) << 6);
  endfunction

  // Keyed stand-in for the CMAC of a header and a child
  function automatic logic [BlockWidth-1:0] standin_mac(logic [CmacMsgWidth-1:0] msg);
    logic [63:0] a;
    logic [63:0] b;
    a = 64'h9e37_79b9_7f4a_7c15;
    b = 64'hc2b2_ae3d_27d4_eb4f;
    for (int i = 0; i < CmacMsgWidth / 64; i++) begin
      a = (a ^ msg[64*i+:64]) * 64'h0000_0100_0000_01b3 + b;
      b = {b[40:0], b[63:41]} ^ a;
    end
    return {a, b};
  endfunction

  function automatic entry_t block_entry(block_t block, ctr_block_t content);
    cmac_header_t header;
    header = '{level: '0, zero: '0, index: 64'(block)};
    return mac_entry(standin_mac({header, content}));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------

  ctr_block_t model_blk[block_t];
  entry_t     l1_entry[block_t];
  entry_t     upd_expect[block_t][$];
  bit         touched[block_t];
  block_t     ovf_block;
  bit         ovf_seen;

  // A block that memory holds and the model starts from
  task automatic preload(block_t block, bit near_max);
    ctr_block_t content;
    content = '0;
    content.major = {$urandom, $urandom};
    for (int j = 0; j < LinesPerPage; j++) begin
      content.minor[j] = MaxMinorWidth'($urandom % (near_max ? MinorMax + 1 : MinorMax / 2));
    end
    u_mem.poke(block_addr(block), content, '0);
    model_blk[block] = content;
    l1_entry[block]  = block_entry(block, content);
    upd_expect[block].delete();
    touched[block] = 1'b1;
  endtask

  // A block whose line 5 sits at the largest minor, so its next write overflows
  task automatic preload_at_overflow(block_t block);
    preload(block, 1'b0);
    model_blk[block].minor[5] = MaxMinorWidth'(MinorMax);
    u_mem.poke(block_addr(block), model_blk[block], '0);
    l1_entry[block] = block_entry(block, model_blk[block]);
  endtask

  // After a reset the engine starts from what memory holds
  task automatic model_from_memory();
    foreach (touched[b]) begin
      ctr_block_t content;
      content = ctr_block_t'(u_mem.peek(block_addr(b)));
      model_blk[b] = content;
      l1_entry[b]  = block_entry(b, content);
      upd_expect[b].delete();
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Host slave side: requests and answers
  // ---------------------------------------------------------------------------------------

  typedef struct {
    line_op_e              op;
    line_t                 line;
    logic [MajorWidth-1:0] major;
    logic [MaxMinorWidth-1:0] minor;
    bit                    parked;
    bit                    may_refuse;
    bit                    must_refuse;
  } pending_t;

  pending_t rd_pending[int];
  pending_t wr_pending[int];
  int       line_reads[line_t];
  bit       line_write[line_t];
  int unsigned answered_writes;
  int unsigned answered_reads;
  int unsigned refused_answers;
  int unsigned ctr_ready_pct;
  bit       refuse_writes;
  bit       stop_traffic;
  bit       port_busy;

  always @(posedge clk) begin
    if (rst_n && ctr_valid && ctr_ready) begin
      int       slot;
      pending_t pend;
      bit       found;
      slot  = int'(ctr.slot);
      found = (ctr.op == LineWrite) ? wr_pending.exists(slot) : rd_pending.exists(slot);
      if (!found) begin
        fail($sformatf("answer for op %0d slot %0d that is not outstanding", ctr.op, slot));
      end else begin
        pend = (ctr.op == LineWrite) ? wr_pending[slot] : rd_pending[slot];
        if (pend.op != ctr.op || pend.line != ctr.line) begin
          fail($sformatf("answer slot %0d carries op %0d line %h, expected op %0d line %h", slot,
                         ctr.op, ctr.line, pend.op, pend.line));
        end else if (ctr.refused) begin
          refused_answers++;
          if (!pend.may_refuse && !pend.must_refuse) fail($sformatf("line %h refused", ctr.line));
        end else if (pend.must_refuse) begin
          fail($sformatf("line %h answered after the lock", ctr.line));
        end else if (pend.parked) begin
          fail($sformatf("parked write to line %h answered", ctr.line));
        end else if (ctr.major != pend.major || ctr.minor != pend.minor) begin
          fail($sformatf("line %h op %0d counter %h/%0d, expected %h/%0d", ctr.line, ctr.op,
                         ctr.major, ctr.minor, pend.major, pend.minor));
        end
        if (ctr.op == LineWrite) begin
          answered_writes++;
          wr_pending.delete(slot);
          line_write.delete(ctr.line);
        end else begin
          answered_reads++;
          rd_pending.delete(slot);
          line_reads[ctr.line]--;
          if (line_reads[ctr.line] == 0) line_reads.delete(ctr.line);
        end
      end
    end
  end

  always @(negedge clk) ctr_ready = ($urandom % 100) < ctr_ready_pct;

  function automatic int free_slot(bit write);
    int limit;
    limit = write ? int'(Cfg.wr_outstanding) : int'(Cfg.rd_outstanding);
    for (int tries = 0; tries < 200; tries++) begin
      int s;
      s = $urandom % limit;
      if (write ? !wr_pending.exists(s) : !rd_pending.exists(s)) return s;
    end
    return -1;
  endfunction

  // One request, issued once its line is free of conflicting requests, called at a falling edge
  task automatic issue(line_op_e op, line_t line);
    pending_t pend;
    block_t   block;
    int       slot;
    int       j;
    block = block_t'(line >> 6);
    j     = int'(line[5:0]);
    while (port_busy && rst_n) @(negedge clk);
    port_busy = 1'b1;
    while (rst_n && (line_write.exists(line) ||
                     (op == LineWrite && line_reads.exists(line)))) @(negedge clk);
    do begin
      slot = free_slot(op == LineWrite);
      if (slot < 0) @(negedge clk);
    end while (slot < 0 && rst_n);
    if (!rst_n) begin
      port_busy = 1'b0;
      return;
    end
    if (!model_blk.exists(block)) preload(block, 1'b0);
    pend.op          = op;
    pend.line        = line;
    pend.major       = model_blk[block].major;
    pend.parked      = 1'b0;
    pend.may_refuse  = lock || (op != LineWrite && drain);
    pend.must_refuse = lock || (op == LineWrite && refuse_writes);
    if (op == LineWrite && refuse_writes) begin
      pend.minor       = model_blk[block].minor[j];
      wr_pending[slot] = pend;
      line_write[line] = 1'b1;
    end else if (op == LineWrite) begin
      if (!lock && ((ovf_seen && block == ovf_block) || model_blk[block].minor[j] == MinorMax)) begin
        pend.parked = 1'b1;
        if (!ovf_seen) begin
          ovf_seen  = 1'b1;
          ovf_block = block;
        end
      end else if (!lock) begin
        model_blk[block].minor[j] = model_blk[block].minor[j] + 1'b1;
        upd_expect[block].push_back(block_entry(block, model_blk[block]));
      end
      pend.minor       = model_blk[block].minor[j];
      wr_pending[slot] = pend;
      line_write[line] = 1'b1;
    end else begin
      pend.minor       = model_blk[block].minor[j];
      rd_pending[slot] = pend;
      if (!line_reads.exists(line)) line_reads[line] = 0;
      line_reads[line]++;
    end
    req_valid = 1'b1;
    req.op    = op;
    req.slot  = SlotWidth'(slot);
    req.line  = line;
    do @(posedge clk); while (!req_ready && rst_n);
    @(negedge clk);
    req_valid = 1'b0;
    port_busy = 1'b0;
  endtask

  function automatic line_t line_of(block_t block, int j);
    return {block, 6'(j)};
  endfunction

  // Random traffic over a set of blocks
  task automatic traffic(block_t blocks[$], int unsigned count, int unsigned write_pct);
    for (int unsigned i = 0; i < count && !stop_traffic && rst_n; i++) begin
      block_t b;
      b = blocks[$urandom % blocks.size()];
      issue((($urandom % 100) < write_pct) ? LineWrite : LineRead, line_of(b, $urandom % 64));
      if ($urandom % 4 == 0) repeat ($urandom % 3) @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Level 1 and the verifier
  // ---------------------------------------------------------------------------------------

  typedef struct {
    chain_op_e       op;
    block_t          block;
    entry_t          want;
    bit              checked;
    bit              ended;
    bit              released;
    bit              early_done;
    longint unsigned end_at;
  } chain_t;

  chain_t          chains[int];
  check_rec_t      stashed_checks[int];
  logic [SeqWidth-1:0] expect_seq;
  logic [SeqWidth-1:0] release_seq;
  int unsigned     chain_ready_pct;
  int unsigned     check_ready_pct;
  int unsigned     early_pct;
  int unsigned     end_delay_max;
  bit              hold_ends;
  bit              hold_releases;
  int unsigned     veri_chains;
  int unsigned     upd_chains;
  int unsigned     fetches[block_t];
  int unsigned     writebacks[block_t];
  int unsigned     early_fills;
  int unsigned     total_writebacks;
  int unsigned     flushes_done;

  always @(negedge clk) begin
    chain_ready = ($urandom % 100) < chain_ready_pct;
    check_ready = ($urandom % 100) < check_ready_pct;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      chains.delete();
      stashed_checks.delete();
      expect_seq  <= '0;
      release_seq <= '0;
      release_valid <= 1'b0;
      end_valid <= '0;
    end else begin
      logic [SeqWidth-1:0] next_expect;
      next_expect = expect_seq;

      // Chain messages in sequence order
      if (chain_valid && chain_ready) begin
        chain_t c;
        if (chain.seq != expect_seq) begin
          fail($sformatf("chain seq %0d, expected %0d", chain.seq, expect_seq));
        end
        if (chain.spec) fail("level 0 sent a speculative chain");
        c.op         = chain.op;
        c.block      = chain.index;
        c.checked    = (chain.op == ChainUpd);
        c.ended      = 1'b0;
        c.released   = 1'b0;
        c.early_done = 1'b0;
        c.end_at     = cycle + 2 + ($urandom % (end_delay_max + 1));
        c.want       = l1_entry.exists(chain.index) ? l1_entry[chain.index] : '0;
        if (chain.op == ChainVeri) begin
          veri_chains++;
          if (!chain.child_fetched) fail("VERI chain without child fetched");
        end else begin
          upd_chains++;
          if (chain.child_fetched) fail("UPD chain with child fetched");
          if (upd_expect[chain.index].size() == 0) begin
            fail($sformatf("UPD chain for block %h that had no increment", chain.index));
          end else begin
            entry_t want;
            want = upd_expect[chain.index].pop_front();
            if (chain.entry != want) begin
              fail($sformatf("UPD chain %0d for block %h carries %h, expected %h", chain.seq,
                             chain.index, chain.entry, want));
            end
          end
          l1_entry[chain.index] = chain.entry;
        end
        chains[int'(chain.seq)] = c;
        next_expect = expect_seq + 1'b1;
      end
      expect_seq <= next_expect;

      // Check records may come before their chain, which waits behind an older UPD
      if (check_valid && check_ready) begin
        if (check.level != 0) fail($sformatf("check record of level %0d", check.level));
        stashed_checks[int'(check.seq)] = check;
      end
      foreach (stashed_checks[s]) begin
        if (chains.exists(s)) begin
          check_rec_t rec;
          rec = stashed_checks[s];
          if (chains[s].op != ChainVeri || rec.index != chains[s].block) begin
            fail($sformatf("check record seq %0d for block %h does not match its chain", s,
                           rec.index));
          end else if (rec.hash != chains[s].want) begin
            fail($sformatf("block %h fetched stale: hash %h, level 1 holds %h", rec.index,
                           rec.hash, chains[s].want));
          end
          chains[s].checked = 1'b1;
          stashed_checks.delete(s);
        end
      end

      // End records, several ports, any order
      end_valid <= '0;
      if (!hold_ends) begin
        int port;
        port = 0;
        foreach (chains[s]) begin
          if (port < NumEnds && !chains[s].ended && chains[s].end_at <= cycle &&
              ($urandom % 3 != 0)) begin
            end_valid[port]       <= 1'b1;
            end_rec[port].seq     <= SeqWidth'(s);
            end_rec[port].level   <= LevelWidth'(1 + $urandom % 3);
            end_rec[port].trusted <= (chains[s].op == ChainVeri);
            chains[s].ended = 1'b1;
            port++;
          end
        end
      end

      // Releases: in order once passed, or early for a checked VERI chain
      release_valid <= 1'b0;
      if (!hold_releases) begin
        bit done;
        done = 1'b0;
        if (chains.exists(int'(release_seq)) && chains[int'(release_seq)].checked &&
            chains[int'(release_seq)].ended) begin
          release_valid     <= 1'b1;
          release_rec.seq   <= release_seq;
          release_rec.early <= 1'b0;
          chains.delete(int'(release_seq));
          release_seq <= release_seq + 1'b1;
          done = 1'b1;
        end
        if (!done && ($urandom % 100) < early_pct) begin
          foreach (chains[s]) begin
            if (!done && chains[s].op == ChainVeri && chains[s].checked && !chains[s].early_done) begin
              release_valid     <= 1'b1;
              release_rec.seq   <= SeqWidth'(s);
              release_rec.early <= 1'b1;
              chains[s].early_done = 1'b1;
              early_fills++;
              done = 1'b1;
            end
          end
        end
      end
    end
  end

  // Fetches and write-backs seen at the metadata port
  always @(posedge clk) begin
    if (rst_n && meta_valid && meta_ready) begin
      if (meta_req.level != 0) fail("counter cache request for a level other than 0");
      if (meta_req.write) begin
        total_writebacks++;
        if (!writebacks.exists(meta_req.index)) writebacks[meta_req.index] = 0;
        writebacks[meta_req.index]++;
      end else begin
        if (!fetches.exists(meta_req.index)) fetches[meta_req.index] = 0;
        fetches[meta_req.index]++;
      end
    end
    if (rst_n && fault_valid) fail($sformatf("fault raised for block %h", fault.index));
    if (rst_n && flush_done) flushes_done++;
  end

  // ---------------------------------------------------------------------------------------
  // AES hash port and level-1 probe
  // ---------------------------------------------------------------------------------------

  typedef struct {
    aes_req_t        job;
    longint unsigned due;
  } aes_job_t;

  aes_job_t aes_jobs[$];
  int       aes_pick[$];
  int unsigned aes_ready_pct;
  int unsigned aes_latency_max;
  bit          hold_upd_hash;
  int unsigned probe_on_chip_pct;
  int unsigned probe_ready_pct;
  bit          probe_same_cycle;
  int          probe_delay;

  always @(negedge clk) begin
    hash_ready  = ($urandom % 100) < aes_ready_pct;
    probe_ready = ($urandom % 100) < probe_ready_pct;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aes_jobs.delete();
      hash_rsp_valid <= 1'b0;
    end else begin
      if (hash_valid && hash_ready) begin
        aes_job_t j;
        if (hash_req.kind != AesCmac || hash_req.key != KeyTree) fail("hash request not a tree CMAC");
        j.job = hash_req;
        j.due = cycle + 5 + ($urandom % (aes_latency_max + 1));
        aes_jobs.push_back(j);
      end
      hash_rsp_valid <= 1'b0;
      begin
        aes_pick.delete();
        foreach (aes_jobs[i]) begin
          if (aes_jobs[i].due <= cycle && !(hold_upd_hash && !aes_jobs[i].job.tag[AesTagWidth-1])) begin
            aes_pick.push_back(i);
          end
        end
        if (aes_pick.size() > 0) begin
          int i;
          i = aes_pick[$urandom % aes_pick.size()];
          hash_rsp_valid   <= 1'b1;
          hash_rsp.kind    <= AesCmac;
          hash_rsp.tag     <= aes_jobs[i].job.tag;
          hash_rsp.index   <= '0;
          hash_rsp.block   <= standin_mac(aes_jobs[i].job.msg);
          aes_jobs.delete(i);
        end
      end
    end
  end

  // Probe answers in the same cycle as the handshake or a few cycles later
  logic probe_late_q;
  logic probe_value_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_late_q <= 1'b0;
      probe_delay  = -1;
    end else begin
      probe_late_q <= 1'b0;
      if (probe_delay > 0) begin
        probe_delay--;
      end else if (probe_delay == 0) begin
        probe_late_q  <= 1'b1;
        probe_value_q <= ($urandom % 100) < probe_on_chip_pct;
        probe_delay = -1;
      end
      if (!probe_same_cycle && probe_valid && probe_ready) probe_delay = $urandom % 3;
    end
  end

  logic probe_now_value;
  always @(negedge clk) probe_now_value = ($urandom % 100) < probe_on_chip_pct;

  assign probe_rsp_valid = probe_same_cycle ? (probe_valid && probe_ready) : probe_late_q;
  assign probe_on_chip   = probe_same_cycle ? probe_now_value : probe_value_q;

  // Level-1 pins: an answer on chip takes one, an UPD chain of the node gives its pins back.
  // The probe names the level-1 node, and a delayed answer belongs to the probe sent before
  // it, because only one is outstanding.
  int unsigned l1_pins[block_t];
  block_t      probe_sent_node;
  bit          pins_may_leak;
  int unsigned pins_taken;
  int unsigned pins_returned;

  function automatic block_t l1_node(block_t block);
    return block >> 3;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_pins.delete();
    end else begin
      block_t node;
      node = probe_same_cycle ? probe_node : probe_sent_node;
      if (probe_valid && probe_ready) probe_sent_node = probe_node;
      if (probe_rsp_valid && probe_on_chip) begin
        if (!l1_pins.exists(node)) l1_pins[node] = 0;
        l1_pins[node]++;
        pins_taken++;
      end
      if (chain_valid && chain_ready && chain_pins != 0) begin
        block_t chain_node;
        chain_node = l1_node(chain.index);
        if (chain.op != ChainUpd) begin
          fail($sformatf("VERI chain %0d gives back %0d level-1 pins", chain.seq, chain_pins));
        end else if (!l1_pins.exists(chain_node) || l1_pins[chain_node] < chain_pins) begin
          fail($sformatf("UPD chain %0d gives back %0d pins of node %h, which holds fewer",
                         chain.seq, chain_pins, chain_node));
        end else begin
          l1_pins[chain_node] -= chain_pins;
          if (l1_pins[chain_node] == 0) l1_pins.delete(chain_node);
          pins_returned += chain_pins;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Common checks
  // ---------------------------------------------------------------------------------------

  task automatic wait_quiet(int unsigned limit);
    int unsigned n;
    n = 0;
    while (n < limit) begin
      @(negedge clk);
      if (rd_pending.size() == 0 && wr_pending.size() == 0 && idle && mem_idle &&
          aes_jobs.size() == 0 && chains.size() == 0) begin
        break;
      end
      n++;
    end
    if (n >= limit) begin
      fail($sformatf("not quiet: %0d reads %0d writes outstanding, idle %0b, chains %0d",
                     rd_pending.size(), wr_pending.size(), idle, chains.size()));
    end
    repeat (4) @(negedge clk);
    if (!pins_may_leak) begin
      foreach (l1_pins[node]) begin
        fail($sformatf("%0d level-1 pins of node %h never given back", l1_pins[node], node));
      end
    end
  endtask

  // Memory lags each block by fewer than N increments, none if it must be exact
  task automatic check_memory(block_t blocks[$], int unsigned n, bit exact);
    foreach (blocks[i]) begin
      ctr_block_t mem;
      int         lag;
      block_t     b;
      b   = blocks[i];
      mem = ctr_block_t'(u_mem.peek(block_addr(b)));
      lag = 0;
      if (mem.major != model_blk[b].major) begin
        fail($sformatf("block %h major in memory %h, model %h", b, mem.major, model_blk[b].major));
      end
      for (int j = 0; j < LinesPerPage; j++) begin
        if (mem.minor[j] > model_blk[b].minor[j]) begin
          fail($sformatf("block %h minor %0d ahead in memory", b, j));
        end
        lag += int'(model_blk[b].minor[j]) - int'(mem.minor[j]);
      end
      if (exact ? lag != 0 : lag > int'(n) - 1) begin
        fail($sformatf("block %h lags memory by %0d increments with N = %0d", b, lag, n));
      end
    end
  endtask

  // Blocks that memory holds behind the model
  function automatic int unsigned lagging_blocks(block_t blocks[$]);
    int unsigned count;
    count = 0;
    foreach (blocks[i]) begin
      if (ctr_block_t'(u_mem.peek(block_addr(blocks[i]))) != model_blk[blocks[i]]) count++;
    end
    return count;
  endfunction

  task automatic set_defaults();
    ctr_ready_pct     = 80;
    chain_ready_pct   = 80;
    check_ready_pct   = 80;
    early_pct         = 30;
    end_delay_max     = 40;
    hold_ends         = 1'b0;
    hold_releases     = 1'b0;
    aes_ready_pct     = 80;
    aes_latency_max   = 40;
    hold_upd_hash     = 1'b0;
    probe_on_chip_pct = 70;
    probe_ready_pct   = 70;
    probe_same_cycle  = 1'b0;
    overflow_ready    = 1'b1;
    reenc_done_valid  = 1'b0;
    reenc_done_ok     = 1'b0;
    writes_open       = 1'b1;
    u_mem.ready_pct   = 70;
    u_mem.rsp_pct     = 80;
    u_mem.min_latency = 5;
    u_mem.max_latency = 60;
    u_mem.interleave  = 1'b1;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    req_valid = 1'b0;
    lock = 1'b0;
    fault_pending = 1'b0;
    drain = 1'b0;
    refuse_writes = 1'b0;
    flush = 1'b0;
    pins_may_leak = 1'b0;
    repeat (3) @(negedge clk);
    rd_pending.delete();
    wr_pending.delete();
    port_busy = 1'b0;
    line_reads.delete();
    line_write.delete();
    ovf_seen = 1'b0;
    model_from_memory();
    rst_n = 1'b1;
  endtask

  // Blocks spread over the sets, or all in one set
  function automatic void pick_blocks(output block_t blocks[$], input int unsigned count,
                                      input block_t base, input bit one_set);
    blocks.delete();
    for (int unsigned i = 0; i < count; i++) begin
      blocks.push_back(one_set ? base + block_t'(i * Sets) : base + block_t'(i));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------

  // Hits and misses over more blocks than the cache holds, with evictions
  task automatic test_hits_misses();
    int unsigned e0;
    int unsigned m0;
    block_t      blocks[$];
    e0 = errors;
    m0 = u_mem.errors;
    ctl.stop_loss = 4'd4;
    pick_blocks(blocks, Cfg.ctr_lines + Cfg.ctr_lines / 2, block_t'(32'h100), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    traffic(blocks, 4000, 40);
    wait_quiet(200000);
    check_memory(blocks, 4, 1'b0);
    if (veri_chains == 0 || upd_chains == 0) fail("no chains seen");
    finish_test("hits_misses_evictions", e0, m0);
  endtask

  // Requests to one missing block share one fetch and proceed in arrival order
  task automatic test_mshr_merge();
    int unsigned e0;
    int unsigned m0;
    block_t      b;
    e0 = errors;
    m0 = u_mem.errors;
    b  = block_t'(32'h7_0001);
    preload(b, 1'b0);
    fetches.delete();
    u_mem.min_latency = 150;
    u_mem.max_latency = 200;
    issue(LineRead, line_of(b, 1));
    issue(LineWrite, line_of(b, 2));
    issue(LineRead, line_of(b, 3));
    issue(LineWrite, line_of(b, 4));
    issue(LineWrite, line_of(b, 2));
    issue(LineRead, line_of(b, 5));
    issue(LineWrite, line_of(b, 4));
    wait_quiet(20000);
    if (!fetches.exists(b) || fetches[b] != 1) begin
      fail($sformatf("block fetched %0d times for one miss", fetches.exists(b) ? fetches[b] : 0));
    end
    set_defaults();
    finish_test("mshr_merge_arrival_order", e0, m0);
  endtask

  // More misses than MSHRs: the rest wait, every fetch stays within the MSHR count
  task automatic test_full_mshrs();
    int unsigned e0;
    int unsigned m0;
    int unsigned max_fetching;
    int unsigned stalls;
    block_t      blocks[$];
    e0 = errors;
    m0 = u_mem.errors;
    pick_blocks(blocks, Cfg.ctr_mshrs + 6, block_t'(32'h9_0000), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    u_mem.min_latency = 200;
    u_mem.max_latency = 260;
    max_fetching = 0;
    stalls = 0;
    fork
      foreach (blocks[i]) issue((i % 2) ? LineWrite : LineRead, line_of(blocks[i], 7));
      begin
        repeat (600) begin
          @(negedge clk);
          if (u_dut.u_miss.u_mshr.free_count == 0 && req_valid && !req_ready) stalls++;
          if (32'(Cfg.ctr_mshrs - u_dut.u_miss.u_mshr.free_count) > max_fetching) begin
            max_fetching = Cfg.ctr_mshrs - u_dut.u_miss.u_mshr.free_count;
          end
        end
      end
    join
    wait_quiet(40000);
    if (stalls == 0) fail("requests never waited for a free MSHR");
    if (max_fetching != Cfg.ctr_mshrs) fail($sformatf("only %0d MSHRs in use", max_fetching));
    set_defaults();
    finish_test("full_mshrs", e0, m0);
  endtask

  // Fills by early release only, then by in-order release only
  task automatic test_release_modes();
    int unsigned e0;
    int unsigned m0;
    int unsigned early0;
    block_t      blocks[$];
    e0 = errors;
    m0 = u_mem.errors;
    pick_blocks(blocks, 40, block_t'(32'hA_0000), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    early_pct = 100;
    early0 = early_fills;
    traffic(blocks, 300, 30);
    wait_quiet(60000);
    if (early_fills == early0) fail("no early release seen");
    pick_blocks(blocks, 40, block_t'(32'hB_0000), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    early_pct     = 0;
    end_delay_max = 150;
    traffic(blocks, 300, 30);
    wait_quiet(60000);
    set_defaults();
    finish_test("releases_early_and_in_order", e0, m0);
  endtask

  // Two pages written over and over with N = 1, refetched through evictions, memory reordering
  task automatic test_stop_loss_n1();
    int unsigned e0;
    int unsigned m0;
    block_t      hot[$];
    block_t      evict[$];
    block_t      all[$];
    e0 = errors;
    m0 = u_mem.errors;
    ctl.stop_loss = 4'd1;
    repeat (4) @(negedge clk);
    pick_blocks(hot, 2, block_t'(32'hC_0000), 1'b1);
    pick_blocks(evict, Ways + 2, block_t'(32'hC_0000) + block_t'(2 * Sets), 1'b1);
    foreach (hot[i]) preload(hot[i], 1'b0);
    foreach (evict[i]) preload(evict[i], 1'b0);
    all = {hot, evict};
    u_mem.min_latency = 1;
    u_mem.max_latency = 120;
    u_mem.rsp_pct     = 50;
    fork
      traffic(hot, 600, 85);
      begin
        repeat (40) begin
          traffic(evict, 6, 10);
          repeat (20) @(negedge clk);
        end
      end
    join
    wait_quiet(100000);
    check_memory(all, 1, 1'b1);
    set_defaults();
    finish_test("stop_loss_n1_two_writes_one_page_reordering_memory", e0, m0);
  endtask

  // A dirty block written back on eviction holds its newest content
  task automatic test_dirty_eviction();
    int unsigned e0;
    int unsigned m0;
    block_t      x;
    block_t      others[$];
    e0 = errors;
    m0 = u_mem.errors;
    ctl.stop_loss = 4'd8;
    repeat (4) @(negedge clk);
    x = block_t'(32'hD_0005);
    preload(x, 1'b0);
    pick_blocks(others, Ways + 1, x + block_t'(Sets), 1'b1);
    foreach (others[i]) preload(others[i], 1'b0);
    writebacks.delete();
    for (int i = 0; i < 3; i++) issue(LineWrite, line_of(x, 10 + i));
    wait_quiet(20000);
    foreach (others[i]) issue(LineRead, line_of(others[i], 0));
    wait_quiet(20000);
    if (!writebacks.exists(x)) fail("dirty block evicted without a write-back");
    check_memory(others, 8, 1'b0);
    begin
      ctr_block_t mem;
      mem = ctr_block_t'(u_mem.peek(block_addr(x)));
      if (mem != model_blk[x]) fail("written-back block is not the newest content");
    end
    set_defaults();
    finish_test("dirty_eviction", e0, m0);
  endtask

  // A block whose hash has not yet reached level 1 is not evicted by older misses' fills. The
  // rounds differ in the block and in where the victim pointer stands.
  task automatic test_pinning();
    int unsigned e0;
    int unsigned m0;
    e0 = errors;
    m0 = u_mem.errors;
    ctl.stop_loss = 4'd8;
    for (int round = 0; round < 6; round++) begin
      int unsigned reads0;
      block_t      x;
      block_t      others[$];
      x = block_t'(32'hE_0003) + block_t'(round);
      preload(x, 1'b0);
      // One MSHR stays free for the write, which may not pass the gate without one
      pick_blocks(others, Cfg.ctr_mshrs - 1, x + block_t'(Sets), 1'b1);
      foreach (others[i]) preload(others[i], 1'b0);
      // Replacement goes round the ways, so the block is filled first and is the next victim
      issue(LineRead, line_of(x, 0));
      wait_quiet(20000);
      for (int i = 0; i < int'(Ways) - 1; i++) begin
        preload(x + block_t'((i + 40) * Sets), 1'b0);
        issue(LineRead, line_of(x + block_t'((i + 40) * Sets), 0));
        wait_quiet(20000);
      end
      fetches.delete();
      writebacks.delete();
      // Misses first, so their chains are older than the UPD and may fill while it waits
      u_mem.min_latency = 250;
      u_mem.max_latency = 300;
      reads0 = answered_reads;
      foreach (others[i]) issue(LineRead, line_of(others[i], 1));
      hold_upd_hash = 1'b1;
      issue(LineWrite, line_of(x, 9));
      repeat (1500) @(negedge clk);
      if (answered_reads - reads0 != Cfg.ctr_mshrs - 1) begin
        fail("older misses did not fill during the hold");
      end
      if (writebacks.exists(x)) fail($sformatf("pinned block %h was evicted", x));
      hold_upd_hash = 1'b0;
      wait_quiet(20000);
      issue(LineRead, line_of(x, 9));
      wait_quiet(20000);
      if (fetches.exists(x)) fail($sformatf("pinned block %h had to be fetched again", x));
      set_defaults();
    end
    finish_test("pinning", e0, m0);
  endtask

  // Increments stop when update credits or miss credits run out and go on when chains end
  task automatic test_credits();
    int unsigned e0;
    int unsigned m0;
    int unsigned answered0;
    block_t      blocks[$];
    e0 = errors;
    m0 = u_mem.errors;
    ctl.stop_loss = 4'd8;
    pick_blocks(blocks, 4, block_t'(32'hF_0000), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    foreach (blocks[i]) issue(LineRead, line_of(blocks[i], 0));
    wait_quiet(20000);

    // Update credits
    hold_ends = 1'b1;
    probe_on_chip_pct = 100;
    answered0 = answered_writes;
    fork
      for (int i = 0; i < int'(Cfg.upd_credits) + 6; i++) issue(LineWrite, line_of(blocks[i % 4], i % 64));
    join_none
    repeat (3000) @(negedge clk);
    if (answered_writes - answered0 != Cfg.upd_credits) begin
      fail($sformatf("%0d writes passed with %0d update credits", answered_writes - answered0,
                     Cfg.upd_credits));
    end
    hold_ends = 1'b0;
    wait fork;
    wait_quiet(40000);

    // Miss credits, the probe says level 1 is not on chip
    hold_ends = 1'b1;
    probe_on_chip_pct = 0;
    probe_same_cycle  = 1'b1;
    answered0 = answered_writes;
    fork
      for (int i = 0; i < int'(Cfg.miss_credits) + 4; i++) issue(LineWrite, line_of(blocks[i % 4], 20 + i));
    join_none
    repeat (3000) @(negedge clk);
    if (answered_writes - answered0 != Cfg.miss_credits) begin
      fail($sformatf("%0d writes passed with %0d miss credits", answered_writes - answered0,
                     Cfg.miss_credits));
    end
    hold_ends = 1'b0;
    wait fork;
    wait_quiet(40000);
    set_defaults();
    finish_test("credits_exhausted", e0, m0);
  endtask

  // The drain cost counter fills up with pending fills, level-1 misses and chains, and an
  // increment then waits although update credits are free, until chains end
  task automatic test_drain_cost();
    localparam int unsigned ChainCost = 5 * (Cfg.tree_levels + 1) + 5;
    localparam int unsigned MissCost = 5 * Cfg.tree_levels;
    localparam int unsigned FillCost = 5 * (Cfg.tree_levels + 1);
    int unsigned e0;
    int unsigned m0;
    int unsigned answered0;
    int unsigned held;
    int unsigned passed;
    int unsigned expected;
    int unsigned fills;
    block_t      cached[$];
    block_t      missing[$];
    e0 = errors;
    m0 = u_mem.errors;
    ctl.stop_loss = 4'd8;
    pick_blocks(cached, 4, block_t'(32'h1A_0000), 1'b0);
    pick_blocks(missing, Cfg.ctr_mshrs - 1, block_t'(32'h1B_0000), 1'b0);
    foreach (cached[i]) preload(cached[i], 1'b0);
    foreach (missing[i]) preload(missing[i], 1'b0);
    foreach (cached[i]) issue(LineRead, line_of(cached[i], 0));
    wait_quiet(20000);

    // Fills held before their release, one MSHR left for the writes' lookups
    hold_ends = 1'b1;
    hold_releases = 1'b1;
    foreach (missing[i]) issue(LineRead, line_of(missing[i], 1));
    repeat (600) @(negedge clk);
    fills = Cfg.ctr_mshrs - 32'(u_dut.u_miss.u_mshr.free_count);
    if (fills != Cfg.ctr_mshrs - 1) fail($sformatf("%0d fills pending, not %0d", fills,
                                                   Cfg.ctr_mshrs - 1));

    // Writes that miss level 1, then writes that find it on chip
    probe_on_chip_pct = 0;
    probe_same_cycle  = 1'b1;
    answered0 = answered_writes;
    for (int i = 0; i < int'(Cfg.miss_credits); i++) issue(LineWrite, line_of(cached[i % 4], 10 + i));
    repeat (600) @(negedge clk);
    if (answered_writes - answered0 != Cfg.miss_credits) fail("writes within the miss credits did not pass");
    probe_on_chip_pct = 100;
    fork
      for (int i = 0; i < int'(Cfg.upd_credits - Cfg.miss_credits); i++) begin
        issue(LineWrite, line_of(cached[i % 4], 30 + i));
      end
    join_none
    repeat (3000) @(negedge clk);

    held = 32'(u_dut.cost_q);
    passed = answered_writes - answered0;
    expected = Cfg.miss_credits + (Cfg.drain_cost_limit - fills * FillCost -
                                   Cfg.miss_credits * (ChainCost + MissCost)) / ChainCost;
    $display("MEASURED ctr_cache drain cost %0d of %0d passes held by %0d fills and %0d writes, %0d of %0d update credits in use",
             held, Cfg.drain_cost_limit, fills, passed, 32'(u_dut.upd_used), Cfg.upd_credits);
    if (expected >= Cfg.upd_credits) fail("drain cost limit does not bind in this case");
    if (passed != expected) fail($sformatf("%0d writes passed the drain cost limit, expected %0d",
                                           passed, expected));
    if (held + ChainCost <= Cfg.drain_cost_limit) fail("a write waits below the drain cost limit");
    if (32'(u_dut.upd_used) >= Cfg.upd_credits) fail("writes wait for credits, not for the cost");

    // Ends and releases give the cost back, and the waiting writes go on
    hold_ends = 1'b0;
    hold_releases = 1'b0;
    wait fork;
    wait_quiet(40000);
    if (answered_writes - answered0 != Cfg.upd_credits) fail("waiting writes never passed");
    if (u_dut.cost_q != '0) fail($sformatf("%0d passes of drain cost left when quiet",
                                           32'(u_dut.cost_q)));
    set_defaults();
    finish_test("drain_cost_limit", e0, m0);
  endtask

  // Writes to one block in back-to-back cycles, each sees the one before
  task automatic test_back_to_back();
    int unsigned e0;
    int unsigned m0;
    block_t      b;
    e0 = errors;
    m0 = u_mem.errors;
    ctl.stop_loss = 4'd3;
    b = block_t'(32'h10_0040);
    preload(b, 1'b0);
    issue(LineRead, line_of(b, 0));
    wait_quiet(20000);
    probe_same_cycle  = 1'b1;
    probe_ready_pct   = 100;
    probe_on_chip_pct = 100;
    ctr_ready_pct     = 100;
    aes_ready_pct     = 100;
    for (int i = 0; i < 64; i++) issue(LineWrite, line_of(b, i));
    wait_quiet(20000);
    for (int i = 0; i < 40; i++) issue(LineWrite, line_of(b, 3 * (i % 3)));
    wait_quiet(20000);
    begin
      block_t one[$];
      one.push_back(b);
      check_memory(one, 3, 1'b0);
    end
    set_defaults();
    finish_test("back_to_back_increments_one_block", e0, m0);
  endtask

  // Persists and write-backs read their block from the data store as they leave, here with
  // the memory stalling and hashes slow, while fills evict dirty blocks of the same set and
  // writes to one block wait for the UPD jobs queued before them
  task automatic test_store_readers();
    int unsigned e0;
    int unsigned m0;
    block_t      blocks[$];
    block_t      b;
    e0 = errors;
    m0 = u_mem.errors;
    ctl.stop_loss = 4'd1;
    repeat (4) @(negedge clk);
    pick_blocks(blocks, Ways + 2, block_t'(32'h16_0003), 1'b1);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    u_mem.ready_pct = 15;
    aes_ready_pct   = 30;
    ctr_ready_pct   = 100;
    traffic(blocks, 600, 70);
    wait_quiet(100000);
    check_memory(blocks, 1, 1'b1);
    b = blocks[0];
    aes_ready_pct   = 10;
    probe_same_cycle  = 1'b1;
    probe_ready_pct   = 100;
    probe_on_chip_pct = 100;
    for (int i = 0; i < 24; i++) issue(LineWrite, line_of(b, i % 5));
    wait_quiet(100000);
    check_memory(blocks, 1, 1'b1);
    set_defaults();
    finish_test("store_reads_under_backpressure_with_fills_in_one_set", e0, m0);
  endtask

  // Writes wait for the OPEN record and say so, reads do not
  task automatic test_writes_open();
    int unsigned e0;
    int unsigned m0;
    int unsigned writes0;
    int unsigned reads0;
    block_t      b;
    e0 = errors;
    m0 = u_mem.errors;
    b = block_t'(32'h11_0000);
    preload(b, 1'b0);
    issue(LineRead, line_of(b, 0));
    wait_quiet(20000);
    writes_open = 1'b0;
    writes0 = answered_writes;
    reads0  = answered_reads;
    fork
      issue(LineWrite, line_of(b, 1));
    join_none
    repeat (50) @(negedge clk);
    issue(LineRead, line_of(b, 2));
    repeat (200) @(negedge clk);
    if (!inc_pending) fail("waiting write does not raise inc_pending");
    if (answered_writes != writes0) fail("write passed before the record was OPEN");
    if (answered_reads == reads0) fail("read waited behind a write at the gate");
    writes_open = 1'b1;
    wait fork;
    wait_quiet(20000);
    if (answered_writes != writes0 + 1) fail("write did not pass once the record was OPEN");
    set_defaults();
    finish_test("writes_wait_for_open_record", e0, m0);
  endtask

  // Lowering N persists every dirty block before the bound follows
  task automatic test_sweep();
    int unsigned e0;
    int unsigned m0;
    block_t      blocks[$];
    e0 = errors;
    m0 = u_mem.errors;
    ctl.stop_loss = 4'd8;
    repeat (4) @(negedge clk);
    if (stop_loss_bound != 4'd8) fail("bound does not follow a raised N at once");
    pick_blocks(blocks, 30, block_t'(32'h12_0000), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    traffic(blocks, 400, 80);
    wait_quiet(60000);
    ctl.stop_loss = 4'd2;
    @(negedge clk);
    @(negedge clk);
    if (stop_loss_bound != 4'd8) fail("bound dropped before the sweep");
    while (stop_loss_bound != 4'd2) @(negedge clk);
    wait_quiet(60000);
    check_memory(blocks, 1, 1'b1);
    traffic(blocks, 300, 80);
    wait_quiet(60000);
    check_memory(blocks, 2, 1'b0);

    // A flush persists every dirty block as well
    ctl.stop_loss = 4'd8;
    traffic(blocks, 300, 80);
    wait_quiet(60000);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    begin
      int unsigned n;
      n = 0;
      while (!flush_done && n < 20000) begin
        @(negedge clk);
        n++;
      end
      if (!flush_done) fail("flush did not finish");
    end
    wait_quiet(60000);
    check_memory(blocks, 1, 1'b1);
    set_defaults();
    finish_test("stop_loss_lowered_sweep_and_flush", e0, m0);
  endtask

  // An increment at the largest minor hands the page off and waits, other pages go on
  task automatic test_overflow();
    int unsigned e0;
    int unsigned m0;
    int unsigned writes0;
    block_t      b;
    block_t      other;
    logic [MajorWidth-1:0] major;
    e0 = errors;
    m0 = u_mem.errors;
    b     = block_t'(32'h13_0000);
    other = block_t'(32'h13_0001);
    preload_at_overflow(b);
    preload(other, 1'b0);
    major = model_blk[b].major;
    overflow_ready = 1'b0;
    writes0 = answered_writes;
    issue(LineWrite, line_of(b, 5));
    repeat (400) @(negedge clk);
    if (!overflow_valid || overflow_block != b || overflow_major != major) begin
      fail("overflow hand-off not raised with the page and its major");
    end
    overflow_ready = 1'b1;
    @(negedge clk);
    issue(LineWrite, line_of(b, 6));
    issue(LineWrite, line_of(other, 6));
    issue(LineRead, line_of(b, 7));
    repeat (1500) @(negedge clk);
    if (answered_writes != writes0 + 1) fail("only the other page's write may pass");
    if (wr_pending.size() != 2) fail("overflowing page's writes are not waiting");
    finish_test("overflow_hand_off", e0, m0);
  endtask

  // A finished re-encryption commits (major+1, all minors 0), then the parked writes go on
  task automatic test_overflow_commit();
    int unsigned e0;
    int unsigned m0;
    int unsigned writes0;
    block_t      b;
    logic [MajorWidth-1:0] major;
    ctr_block_t  stored;
    ctr_block_t  handed;
    e0 = errors;
    m0 = u_mem.errors;
    b  = block_t'(32'h14_0000);
    preload_at_overflow(b);
    major = model_blk[b].major;
    overflow_ready = 1'b0;
    writes0 = answered_writes;
    issue(LineWrite, line_of(b, 5));
    issue(LineWrite, line_of(b, 6));
    repeat (400) @(negedge clk);
    handed = model_blk[b];
    if (!overflow_valid || overflow_block != b || overflow_ctr != handed) begin
      fail("overflow hand-off does not carry the page's block");
    end
    overflow_ready = 1'b1;
    @(negedge clk);
    overflow_ready = 1'b0;
    issue(LineRead, line_of(b, 7));
    repeat (600) @(negedge clk);
    if (answered_writes != writes0) fail("a parked write was answered before the commit");

    // The model commits the page, then applies the parked writes in their order
    model_blk[b].major = major + 1'b1;
    model_blk[b].minor = '0;
    upd_expect[b].push_back(block_entry(b, model_blk[b]));
    for (int j = 5; j <= 6; j++) begin
      foreach (wr_pending[s]) begin
        if (wr_pending[s].line == line_of(b, j)) begin
          model_blk[b].minor[j] = 1;
          upd_expect[b].push_back(block_entry(b, model_blk[b]));
          wr_pending[s].parked = 1'b0;
          wr_pending[s].major  = model_blk[b].major;
          wr_pending[s].minor  = 1;
        end
      end
    end
    reenc_done_ok    = 1'b1;
    reenc_done_valid = 1'b1;
    do @(posedge clk); while (!reenc_done_ready);
    @(negedge clk);
    reenc_done_valid = 1'b0;
    ovf_seen = 1'b0;
    wait_quiet(60000);
    if (answered_writes != writes0 + 2) fail("parked writes not answered after the commit");
    stored = ctr_block_t'(u_mem.peek(block_addr(b)));
    if (stored.major != major + 1'b1) fail("committed block not persisted with major+1");
    if (upd_expect[b].size() != 0) fail("commit or parked increments missing from the chains");
    overflow_ready = 1'b1;
    finish_test("overflow_commit", e0, m0);
  endtask

  // A page that finished moving before the lock, or whose done comes under lock, is still
  // committed: (major+1, all minors 0) persisted and hashed, the parked writes refused, and
  // the cache idle afterwards
  task automatic test_overflow_commit_locked(bit lock_before_done);
    int unsigned e0;
    int unsigned m0;
    int unsigned writes0;
    block_t      b;
    logic [MajorWidth-1:0] major;
    ctr_block_t  stored;
    string       name;
    name = lock_before_done ? "overflow_commit_lock_then_done" : "overflow_commit_done_then_lock";
    e0 = errors;
    m0 = u_mem.errors;
    b  = block_t'(lock_before_done ? 32'h15_0000 : 32'h16_0000);
    preload_at_overflow(b);
    major = model_blk[b].major;
    overflow_ready = 1'b0;
    writes0 = answered_writes;
    issue(LineWrite, line_of(b, 5));
    issue(LineWrite, line_of(b, 6));
    repeat (400) @(negedge clk);
    if (!overflow_valid || overflow_block != b) fail("overflow hand-off not raised");
    overflow_ready = 1'b1;
    @(negedge clk);
    overflow_ready = 1'b0;
    repeat (200) @(negedge clk);

    // The lock refuses the parked writes, the commit itself goes on
    model_blk[b].major = major + 1'b1;
    model_blk[b].minor = '0;
    upd_expect[b].push_back(block_entry(b, model_blk[b]));
    pins_may_leak = 1'b1;
    if (lock_before_done) begin
      lock = 1'b1;
      foreach (wr_pending[s]) wr_pending[s].must_refuse = 1'b1;
      repeat (20) @(negedge clk);
    end
    reenc_done_ok    = 1'b1;
    reenc_done_valid = 1'b1;
    while (!reenc_done_ready) @(negedge clk);
    @(negedge clk);
    reenc_done_valid = 1'b0;
    if (!lock_before_done) begin
      lock = 1'b1;
      foreach (wr_pending[s]) wr_pending[s].must_refuse = 1'b1;
    end
    ovf_seen = 1'b0;
    wait_quiet(60000);
    if (answered_writes != writes0 + 2) fail("parked writes not answered under lock");
    stored = ctr_block_t'(u_mem.peek(block_addr(b)));
    if (stored != model_blk[b]) fail("page committed under lock not persisted as (major+1, 0)");
    if (upd_expect[b].size() != 0) fail("commit under lock missing from the chains");
    overflow_ready = 1'b1;
    lock = 1'b0;
    finish_test(name, e0, m0);
  endtask

  // From the lock on every waiting and new request is refused
  task automatic test_lock();
    int unsigned e0;
    int unsigned m0;
    block_t      blocks[$];
    e0 = errors;
    m0 = u_mem.errors;
    pick_blocks(blocks, 60, block_t'(32'h14_0000), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    stop_traffic = 1'b0;
    fork
      traffic(blocks, 100000, 40);
      begin
        repeat (800) @(negedge clk);
        lock = 1'b1;
        pins_may_leak = 1'b1;
        foreach (rd_pending[s]) rd_pending[s].may_refuse = 1'b1;
        foreach (wr_pending[s]) wr_pending[s].may_refuse = 1'b1;
        repeat (200) @(negedge clk);
        stop_traffic = 1'b1;
      end
    join
    begin
      int unsigned n;
      n = 0;
      while ((rd_pending.size() != 0 || wr_pending.size() != 0) && n < 40000) begin
        @(negedge clk);
        n++;
      end
      if (n >= 40000) fail("requests still waiting under lock");
    end
    if (refused_answers == 0) fail("nothing was refused under lock");
    stop_traffic = 1'b0;
    finish_test("lock_refuses", e0, m0);
  endtask

  // A lock from the verifier whose fault is not yet logged holds the waiting lists, so that
  // the request whose check failed is refused only after the fault log shows it
  task automatic test_lock_fault_pending();
    int unsigned e0;
    int unsigned m0;
    int unsigned answers0;
    int unsigned refused0;
    block_t      blocks[$];
    e0 = errors;
    m0 = u_mem.errors;
    pick_blocks(blocks, 3, block_t'(32'h18_0000), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    hold_releases = 1'b1;
    refuse_writes = 1'b1;
    refused0 = refused_answers;
    foreach (blocks[i]) begin
      issue(LineRead, line_of(blocks[i], 1));
      issue(LineWrite, line_of(blocks[i], 2));
      issue(LineRead, line_of(blocks[i], 3));
    end
    repeat (600) @(negedge clk);
    if (rd_pending.size() + wr_pending.size() != 9) fail("requests answered before their fill");
    foreach (rd_pending[s]) rd_pending[s].may_refuse = 1'b1;
    foreach (wr_pending[s]) wr_pending[s].may_refuse = 1'b1;
    pins_may_leak = 1'b1;
    answers0 = answered_reads + answered_writes;
    lock = 1'b1;
    fault_pending = 1'b1;
    repeat (300) @(negedge clk);
    if (answered_reads + answered_writes != answers0) begin
      fail("a waiting request was answered before the verifier's fault was reported");
    end
    fault_pending = 1'b0;
    wait_answers(5000, "once the fault was reported");
    if (refused_answers - refused0 != 9) fail("waiting requests were not refused under lock");
    hold_releases = 1'b0;
    finish_test("lock_waits_for_fault_report", e0, m0);
  endtask

  // Wait until every outstanding request has its answer
  task automatic wait_answers(int unsigned limit, string what);
    int unsigned n;
    n = 0;
    while ((rd_pending.size() != 0 || wr_pending.size() != 0) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) fail($sformatf("requests still waiting %s", what));
  endtask

  // From the drain on, writes that wait for a credit, a fill or an overflow are refused and
  // take no increment, while chains already started run to their end
  task automatic test_drain();
    int unsigned e0;
    int unsigned m0;
    int unsigned writes0;
    int unsigned refused0;
    int unsigned upd0;
    int unsigned writebacks0;
    int unsigned writebacks_drain;
    int unsigned flushes0;
    int unsigned lagging;
    block_t      blocks[$];
    block_t      b;
    e0 = errors;
    m0 = u_mem.errors;
    ctl.stop_loss = 4'd8;

    // Writes waiting for update credits
    pick_blocks(blocks, 4, block_t'(32'h16_0000), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    foreach (blocks[i]) issue(LineRead, line_of(blocks[i], 0));
    wait_quiet(20000);
    hold_ends = 1'b1;
    probe_on_chip_pct = 100;
    writes0 = answered_writes;
    for (int i = 0; i < int'(Cfg.upd_credits); i++) issue(LineWrite, line_of(blocks[i % 4], i % 64));
    repeat (500) @(negedge clk);
    if (answered_writes - writes0 != Cfg.upd_credits) fail("writes within the credits did not pass");
    refuse_writes = 1'b1;
    refused0 = refused_answers;
    upd0 = upd_chains;
    fork
      for (int i = 0; i < 6; i++) issue(LineWrite, line_of(blocks[i % 4], 40 + i));
    join_none
    repeat (500) @(negedge clk);
    if (answered_writes - writes0 != Cfg.upd_credits) fail("a write passed without a credit");
    drain = 1'b1;
    pins_may_leak = 1'b1;
    wait fork;
    wait_answers(5000, "for a credit in the drain");
    if (refused_answers - refused0 != 6) fail("writes waiting for a credit were not refused");
    hold_ends = 1'b0;
    wait_quiet(40000);
    if (upd_chains != upd0) fail("a refused write started an UPD chain");
    finish_test("drain_refuses_credit_waiters", e0, m0);

    // Writes waiting for a counter fill, reads beside them may go either way
    e0 = errors;
    m0 = u_mem.errors;
    reset_dut();
    set_defaults();
    pick_blocks(blocks, 3, block_t'(32'h17_0000), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    hold_releases = 1'b1;
    refuse_writes = 1'b1;
    refused0 = refused_answers;
    upd0 = upd_chains;
    writes0 = answered_writes;
    foreach (blocks[i]) begin
      issue(LineRead, line_of(blocks[i], 1));
      issue(LineWrite, line_of(blocks[i], 2));
      issue(LineWrite, line_of(blocks[i], 3));
    end
    repeat (600) @(negedge clk);
    if (answered_writes != writes0) fail("a write passed before its block was filled");
    foreach (rd_pending[s]) rd_pending[s].may_refuse = 1'b1;
    drain = 1'b1;
    pins_may_leak = 1'b1;
    wait_answers(5000, "for a fill in the drain");
    if (refused_answers - refused0 < 6) fail("writes waiting for a fill were not refused");
    hold_releases = 1'b0;
    wait_quiet(40000);
    if (upd_chains != upd0) fail("a refused write started an UPD chain");
    finish_test("drain_refuses_fill_waiters", e0, m0);

    // Writes waiting behind a page overflow, with a flush under way when the drain begins.
    // The drain stops the sweep. Write-backs already on their way get their B, and no sweep
    // step starts after the drain begins.
    e0 = errors;
    m0 = u_mem.errors;
    reset_dut();
    set_defaults();
    b = block_t'(32'h18_0000);
    preload_at_overflow(b);
    pick_blocks(blocks, 40, block_t'(32'h19_0000), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    traffic(blocks, 400, 100);
    issue(LineRead, line_of(b, 0));
    wait_quiet(40000);
    lagging = lagging_blocks(blocks);
    if (lagging < 10) fail($sformatf("only %0d dirty blocks before the flush", lagging));
    writes0 = answered_writes;
    refused0 = refused_answers;
    issue(LineWrite, line_of(b, 5));
    issue(LineWrite, line_of(b, 6));
    repeat (600) @(negedge clk);
    if (answered_writes != writes0) fail("a write to the overflowing page passed");
    foreach (wr_pending[s]) wr_pending[s].must_refuse = 1'b1;
    writebacks0 = total_writebacks;
    flushes0 = flushes_done;
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    begin
      int unsigned n;
      n = 0;
      while (total_writebacks - writebacks0 < 2 && n < 20000) begin
        @(negedge clk);
        n++;
      end
    end
    if (total_writebacks - writebacks0 < 2) fail("the flush wrote nothing back");
    drain = 1'b1;
    pins_may_leak = 1'b1;
    writebacks_drain = total_writebacks;
    wait_answers(5000, "behind the overflow in the drain");
    if (refused_answers - refused0 != 2) fail("writes waiting for the overflow were not refused");
    wait_quiet(40000);
    repeat (2000) @(negedge clk);
    if (!idle || !mem_idle) fail("not idle with the sweep stopped in the drain");
    if (total_writebacks - writebacks_drain > DrainWritebacks) begin
      fail($sformatf("%0d write-backs left after the drain began, at most %0d were on their way",
                     total_writebacks - writebacks_drain, DrainWritebacks));
    end
    if (flushes_done != flushes0) fail("the flush finished in the drain");
    if (lagging_blocks(blocks) == 0) fail("the sweep wrote back every dirty block in the drain");
    check_memory(blocks, 8, 1'b0);
    begin
      block_t one[$];
      one.push_back(b);
      check_memory(one, 1, 1'b1);
    end
    set_defaults();
    finish_test("drain_refuses_overflow_waiters", e0, m0);
  endtask

  // Reset in mid-traffic, then a request in the first cycle after reset
  task automatic test_reset();
    int unsigned e0;
    int unsigned m0;
    block_t      blocks[$];
    e0 = errors;
    m0 = u_mem.errors;
    pick_blocks(blocks, 80, block_t'(32'h15_0000), 1'b0);
    foreach (blocks[i]) preload(blocks[i], 1'b0);
    stop_traffic = 1'b0;
    fork
      traffic(blocks, 100000, 50);
      begin
        repeat (700) @(negedge clk);
        stop_traffic = 1'b1;
        rst_n = 1'b0;
      end
    join
    reset_dut();
    stop_traffic = 1'b0;
    // The request is on the port in the cycle reset is released
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    issue(LineWrite, line_of(blocks[3], 33));
    issue(LineRead, line_of(blocks[3], 34));
    traffic(blocks, 400, 50);
    wait_quiet(60000);
    finish_test("reset_mid_traffic_and_first_cycle", e0, m0);
  endtask

  initial begin
    clk          = 1'b0;
    rst_n        = 1'b0;
    stop_traffic = 1'b0;
    port_busy    = 1'b0;
    ctl          = '0;
    ctl.meta_base = MetaBase;
    ctl.stop_loss = 4'd4;
    req          = '0;
    req_valid    = 1'b0;
    lock         = 1'b0;
    drain        = 1'b0;
    flush        = 1'b0;
    pins_taken   = 0;
    pins_returned = 0;
    veri_chains  = 0;
    upd_chains   = 0;
    early_fills  = 0;
    total_writebacks = 0;
    flushes_done = 0;
    answered_reads  = 0;
    answered_writes = 0;
    refused_answers = 0;
    ovf_seen     = 1'b0;
    set_defaults();
    reset_dut();
    @(negedge clk);

    test_hits_misses();
    test_mshr_merge();
    test_full_mshrs();
    test_release_modes();
    test_stop_loss_n1();
    test_dirty_eviction();
    test_pinning();
    test_credits();
    test_drain_cost();
    test_back_to_back();
    test_store_readers();
    test_writes_open();
    test_sweep();
    test_overflow();
    test_lock();
    reset_dut();
    set_defaults();
    test_lock_fault_pending();
    reset_dut();
    set_defaults();
    test_drain();
    reset_dut();
    set_defaults();
    test_reset();
    reset_dut();
    set_defaults();
    test_overflow_commit();
    reset_dut();
    set_defaults();
    test_overflow_commit_locked(1'b1);
    reset_dut();
    set_defaults();
    test_overflow_commit_locked(1'b0);

    end_bench("ime_ctr_cache");
  end

endmodule

/* verilator lint_on PINCONNECTEMPTY */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on BLKSEQ */
