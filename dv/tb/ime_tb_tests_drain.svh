// Long same-line traffic, drain, shutdown and locked-command cases, included in ime_tb_tests

  longint unsigned drain_longest;
  bit drain_seen;
  string drain_phases;

  // The large build keeps every drain under this, 5 percent inside the 4,096 of the
  // requirements
  localparam longint unsigned DrainMargin = 3900;

  // Memory and record port during a drain, inside what the bound assumes
  int unsigned pf_latency = 64;
  int unsigned pf_jitter = 0;
  int unsigned pf_stall = 0;
  int unsigned pf_nv_stall = 20;
  // Answers that memory holds back to build a load are released when pf_warn_n falls
  bit pf_release_held;

  function void drain_knobs_default();
    drain_longest = 0;
    drain_seen = 1'b0;
    drain_phases = "";
    pf_latency = 64;
    pf_jitter = 0;
    pf_stall = 0;
    pf_nv_stall = 20;
    pf_release_held = 1'b0;
  endfunction

  function void note_drain(longint unsigned cycles);
    if (!drain_seen || cycles > drain_longest) drain_phases = phase_breakdown(cycle - cycles, cycle);
    drain_seen = 1'b1;
    if (cycles > drain_longest) drain_longest = cycles;
  endfunction

  // The drain cases of the large build stay under the margin, plus any host hold
  function void check_drain_margin(longint unsigned cycles, longint unsigned allowance);
    if (BuildName != "large") return;
    if (!(current_test.substr(0, 8) inside {"top_drain", "top_shutd"} ||
          current_test.substr(0, 5) == "top_pf"))
      return;
    if (cycles >= DrainMargin + allowance) begin
      tb_miss("drain_margin", $sformatf("drain took %0d cycles, not under the margin of %0d",
                                        cycles, DrainMargin + allowance));
    end
  endfunction

  function longint unsigned clip(longint unsigned at, longint unsigned from, longint unsigned to);
    if (at < from) return from;
    if (at > to) return to;
    return at;
  endfunction

  // Phases of a drain laid end to end: the last level-1 read answered, the last chain ended,
  // the last memory B, then drain_done. Hash queueing counts the cycles of the chain phase
  // in which a hash port waited for the AES.
  function string phase_breakdown(longint unsigned from, longint unsigned to);
`ifndef IME_TB_NO_PERF
    longint unsigned l1_end = from;
    longint unsigned chain_end;
    longint unsigned b_end;
    longint unsigned queued = 0;
    longint unsigned log_from = tb_top.u_perf.drain_from;
    longint unsigned nv_first = tb_top.u_perf.drain_nv_first;
    longint unsigned nv_taken = tb_top.u_perf.drain_nv_taken;
    if (env.mem.meta_read_done.exists(1)) l1_end = clip(env.mem.meta_read_done[1], from, to);
    chain_end = clip(tb_top.u_perf.drain_chain_last, l1_end, to);
    b_end = clip(env.mem.meta_write_done > env.mem.data_write_done ? env.mem.meta_write_done :
                 env.mem.data_write_done, chain_end, to);
    for (longint unsigned c = l1_end; c < chain_end; c++) begin
      if (c >= log_from && c - log_from < tb_top.u_perf.drain_hash_queued.size() &&
          tb_top.u_perf.drain_hash_queued[c-log_from])
        queued++;
    end
    return $sformatf("level-1 reads %0d + chains %0d (hash queueing %0d) + memory B %0d + commit %0d = %0d; %0d chains live at pf_warn_n, %0d ended, longest %0d; record asked at %0d, taken at %0d",
                     l1_end - from, chain_end - l1_end, queued, b_end - chain_end, to - b_end,
                     to - from, tb_top.u_perf.drain_chains_at_start, tb_top.u_perf.drain_chain_ends,
                     tb_top.u_perf.drain_chain_longest,
                     nv_first >= from ? nv_first - from : 0, nv_taken >= from ? nv_taken - from : 0);
`else
    return "not measured, the gate bench has no monitor";
`endif
  endfunction

  function void report_measured(string name);
    if (drain_seen) begin
      $display("MEASURED drain_cycles %s %0d on test-top-%s (bound %0d)", name, drain_longest,
               BuildName, Cfg.drain_bound);
      $display("MEASURED drain_phases %s on test-top-%s: %s", name, BuildName, drain_phases);
    end
  endfunction

  // Same line and same block

  // Lines whose written count stays under the minor's range, so no page overflows
  function bit write_allowed(ime_tb_txn txn, ref int unsigned written[line_idx_t],
                           input int unsigned limit);
    foreach (txn.run_line[r]) begin
      if (written.exists(txn.run_line[r]) && written[txn.run_line[r]] >= limit) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void count_writes(ime_tb_txn txn, ref int unsigned written[line_idx_t]);
    foreach (txn.run_line[r]) begin
      if (!written.exists(txn.run_line[r])) written[txn.run_line[r]] = 0;
      written[txn.run_line[r]]++;
    end
  endfunction

  // Random FIXED, INCR and WRAP bursts, full, partial and narrow, on a few hot lines and
  // the rest of their pages, with every channel stalling, for a fixed number of cycles
  task top_same_line_long();
    bit ok;
    block_idx_t blocks[$];
    int unsigned written[line_idx_t];
    line_idx_t hot[4];
    longint unsigned span = 200_000;
    longint unsigned start;
    longint unsigned bursts = 0;
    longint unsigned last_rotate;
    int unsigned pages = 4;
    int unsigned limit = MinorMax - 3;
    int unsigned in_flight = BuildName == "large" ? 96 : 40;
    void'($value$plusargs("same_line_cycles=%d", span));

    for (int unsigned b = 0; b < pages; b++) blocks.push_back(block_idx_t'(b));
    void'(env.build_image(blocks));
    foreach (blocks[b]) env.image.first_ctr[blocks[b]].minor = '0;
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;

    env.id_range = 256;
    env.host.set_stalls(25, 35);
    env.mem.set_stalls(30, 30);
    env.mem.jitter = 50;
    env.nv.stall = 40;
    foreach (hot[i]) hot[i] = line_idx_t'(env.rng.below(64 * pages));
    hot[1] = hot[0] ^ 1;
    start = cycle;
    last_rotate = cycle;

    while (cycle - start < span) begin
      ime_tb_txn txn;
      int unsigned pick = int'(env.rng.below(100));
      line_idx_t line = hot[2'(env.rng.below(4))];
      bit write = env.rng.chance(60);
      bit partial = env.rng.chance(50);
      while (env.host.outstanding() >= in_flight) @(posedge env.vif.clk);

      // A new hot set now and then, and whenever a hot line nears the top minor
      if (cycle - last_rotate > 20_000 ||
          (written.exists(line) && written[line] >= limit - 8)) begin
        foreach (hot[i]) hot[i] = line_idx_t'(env.rng.below(64 * pages));
        hot[1] = hot[0] ^ 1;
        last_rotate = cycle;
        continue;
      end

      if (pick < 60) begin
        txn = env.random_burst(write, line, 1, partial);
      end else if (pick < 85) begin
        txn = env.random_burst(write, line_idx_t'({line[ime_pkg::LineIdxWidth-1:6], 6'd0}), 64,
                               partial);
      end else begin
        txn = env.line_txn(write, line_idx_t'(env.rng.below(64 * pages)));
      end

      if (write && !write_allowed(txn, written, limit)) continue;
      if (write) begin
        count_writes(txn, written);
        env.host.write(txn);
      end else begin
        env.host.read(txn);
      end
      bursts++;
      if (line == hot[0] || line == hot[1]) ime_tb_cover::hit("same_line_round");
    end
    tb_info($sformatf("%0d bursts in %0d cycles", bursts, cycle - start));
    env.wait_idle(200_000, ok);
    if (!ok) return;
    env.host.set_stalls(10, 10);
    env.mem.set_stalls(10, 10);
    env.mem.jitter = 0;
    env.check_invariants();
  endtask

  // Random same-line and same-block traffic as above over pages whose minors start near the
  // top, with no limit on writes, so hot lines overflow and their pages are re-encrypted
  // while the traffic goes on
  task top_same_line_overflow();
    bit ok;
    block_idx_t blocks[$];
    line_idx_t hot[4];
    longint unsigned span = 60_000;
    longint unsigned start;
    longint unsigned bursts = 0;
    longint unsigned last_rotate;
    int unsigned pages = 4;
    int unsigned in_flight = BuildName == "large" ? 96 : 40;
    void'($value$plusargs("same_line_overflow_cycles=%d", span));

    for (int unsigned b = 0; b < pages; b++) blocks.push_back(block_idx_t'(b));
    void'(env.build_image(blocks));
    foreach (blocks[b]) begin
      for (int off = 0; off < 64; off++) begin
        env.image.first_ctr[blocks[b]].minor[off] = 7'(MinorMax - 40 + int'(env.rng.below(40)));
      end
    end
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;
    watch_one_page();

    env.id_range = 256;
    env.host.set_stalls(25, 35);
    env.mem.set_stalls(30, 30);
    env.mem.jitter = 50;
    env.nv.stall = 40;
    foreach (hot[i]) hot[i] = line_idx_t'(env.rng.below(64 * pages));
    hot[1] = hot[0] ^ 1;
    start = cycle;
    last_rotate = cycle;

    while (cycle - start < span) begin
      ime_tb_txn txn;
      int unsigned pick = int'(env.rng.below(100));
      line_idx_t line = hot[2'(env.rng.below(4))];
      bit write = env.rng.chance(60);
      bit partial = env.rng.chance(50);
      while (env.host.outstanding() >= in_flight) @(posedge env.vif.clk);

      if (cycle - last_rotate > 10_000) begin
        foreach (hot[i]) hot[i] = line_idx_t'(env.rng.below(64 * pages));
        hot[1] = hot[0] ^ 1;
        last_rotate = cycle;
      end

      if (pick < 60) begin
        txn = env.random_burst(write, line, 1, partial);
      end else if (pick < 85) begin
        txn = env.random_burst(write, line_idx_t'({line[ime_pkg::LineIdxWidth-1:6], 6'd0}), 64,
                               partial);
      end else begin
        txn = env.line_txn(write, line_idx_t'(env.rng.below(64 * pages)));
      end
      if (write) env.host.write(txn);
      else env.host.read(txn);
      bursts++;
      if (line == hot[0] || line == hot[1]) ime_tb_cover::hit("same_line_round");
    end
    tb_info($sformatf("%0d bursts in %0d cycles, %0d pages re-encrypted so far", bursts,
                      cycle - start, env.model.reenc_pages));
    env.wait_idle(200_000, ok);
    if (!ok) return;
    if (env.model.reenc_pages == 0) tb_error("no page overflowed under the traffic");
    env.host.set_stalls(10, 10);
    env.mem.set_stalls(10, 10);
    env.mem.jitter = 0;
    env.check_invariants();
  endtask

  // Drain

  // Distinct random pages over the largest region
  function void random_blocks(int unsigned count, ref bit used[block_idx_t],
                              ref block_idx_t blocks[$]);
    while (count != 0) begin
      block_idx_t block = block_idx_t'(env.rng.below(64'd1 << (RegionLog2Max - 12)));
      if (used.exists(block)) continue;
      used[block] = 1'b1;
      blocks.push_back(block);
      count--;
    end
  endfunction

  // The worst drain the specification reasons about: every update credit held by a chain
  // that hashes up to the root, more increments waiting for credits, counter misses whose
  // chains fetch every level below the top, slow memory with ready stalls, and the record
  // port stalling. Pages are spread over the largest region so that chains share only the
  // top levels. pf_warn_n falls once a quarter, a half, three quarters and all of the
  // credits' worth of lines have been written, one round each.
  task top_drain_worst(bit overflow);
    int unsigned credits = Cfg.upd_credits;
    int unsigned targets[4] = '{credits / 4, credits / 2, 3 * credits / 4, credits};
    for (int unsigned round = 0; round < 4; round++) begin
      bit ok;
      bit used[block_idx_t];
      block_idx_t hot[$];
      block_idx_t cold[$];
      block_idx_t pages[$];
      line_idx_t reads[$];
      longint unsigned cycles;
      longint unsigned start;
      longint unsigned writes_before;
      longint unsigned pages_before;
      bit moved_before;
      ime_tb_txn overflow_write;
      // The host's queued writes are dropped in a reset, never while AWVALID waits
      if (round != 0) begin
        env.reset_engine();
        env.begin_test(env.rng.next64());
      end
      random_blocks(credits + credits / 2, used, hot);
      random_blocks(Cfg.ctr_mshrs, used, cold);
      env.region_log2 = RegionLog2Max;
      pages = hot;
      foreach (cold[i]) pages.push_back(cold[i]);
      void'(env.build_image(pages));
      if (overflow) env.image.first_ctr[hot[0]].minor[0] = 7'(MinorMax);
      env.finish_image();
      env.boot_clean(ok);
      if (!ok) return;

      // Counter blocks of the hot pages cached, the cold ones not
      quiet_knobs();
      env.id_range = 256;
      foreach (hot[i]) reads.push_back({hot[i], 6'd1});
      warm_lines(reads, 1'b0);
      env.mem.latency = 100;
      env.mem.jitter = 20;
      env.mem.set_stalls(20, 0);
      pf_latency = 96;
      pf_jitter = 16;
      pf_stall = 20;
      pf_nv_stall = 60;

      writes_before = env.mem.data_writes;
      pages_before = env.model.reenc_pages;
      if (overflow) begin
        overflow_write = env.line_txn(1'b1, {hot[0], 6'd0});
        env.host.write(overflow_write);
      end
      foreach (hot[i]) env.host.write(env.line_txn(1'b1, {hot[i], 6'(2 + i % 60)}));
      foreach (cold[i]) env.host.write(env.line_txn(1'b1, {cold[i], 6'(3 + i % 60)}));
      start = cycle;
      while (env.mem.data_writes - writes_before < targets[round] && cycle - start < 4000)
        @(posedge env.vif.clk);
      tb_info($sformatf(
              "round %0d: pf_warn_n %0d cycles after the first write, %0d lines written",
              round,
              cycle - start,
              env.mem.data_writes - writes_before
              ));
      moved_before = env.model.reenc_pages != pages_before;
      drain(cycles, ok);
      if (!ok) return;
      env.wait_accepted(20000, ok);
      if (!ok) return;

      // A page not yet moved when pf_warn_n falls still holds back the write that overflowed
      if (overflow && !moved_before) begin
        expect_refused_line(overflow_write, 0, $sformatf("round %0d overflowing write", round));
      end

      // Recovery of a region this size does not fit in a simulation, so the record is checked
      check_drain_record();
      if (test_errors != 0) return;
    end
  endtask

  // Pages whose counter blocks stay cached while their level-1 nodes do not, each under a
  // level-(H-2) node of its own. Twice as many level-1 nodes as a set has ways go into each
  // level-1 set, and as many blocks under other nodes of those sets are read after them. We
  // use the set index of the upd cases (node index modulo sets), under which at least half
  // of the nodes then miss whatever the replacement, and all of them under LRU. Their counter
  // blocks take eight counter sets per level-1 set, a few to a set. The cases check the miss
  // at the memory port and do not rely on this.
  function void l1_miss_pages(int unsigned count, ref block_idx_t targets[$],
                              ref block_idx_t crowd[$]);
    bit used[longint unsigned];
    longint unsigned l1_sets = Cfg.node_lines[0] / Cfg.node_ways[0];
    int unsigned per_set = 2 * Cfg.node_ways[0];
    int unsigned sets = (count + per_set - 1) / per_set;
    int unsigned shift = 3 * (TreeLevels - 3);
    longint unsigned spread = (64'd1 << shift) / l1_sets;
    longint unsigned uppers = 64'd1 << (RegionLog2Max - 12 - shift - 3);
    for (int unsigned k = 0; k < count + sets * per_set; k++) begin
      bit target = k < count;
      longint unsigned set = target ? k / per_set : (k - count) / per_set;
      longint unsigned upper = target ? 64'(k) % uppers : env.rng.below(uppers);
      longint unsigned node = (upper << shift) + set + l1_sets * env.rng.below(spread);
      if (used.exists(node)) begin
        k--;
        continue;
      end
      used[node] = 1'b1;
      if (target) targets.push_back(block_idx_t'((node << 3) + k % 8));
      else crowd.push_back(block_idx_t'((node << 3) + (k + 3) % 8));
    end
  endfunction

  // Random pages clear of the level-1 and counter sets that l1_miss_pages crowds
  function void clear_blocks(int unsigned count, int unsigned crowded, ref bit used[block_idx_t],
                             ref block_idx_t blocks[$]);
    longint unsigned l1_sets = Cfg.node_lines[0] / Cfg.node_ways[0];
    longint unsigned ctr_sets = Cfg.ctr_lines / Cfg.ctr_ways;
    while (count != 0) begin
      block_idx_t block = block_idx_t'(env.rng.below(64'd1 << (RegionLog2Max - 12)));
      if (used.exists(block) || (64'(block) >> 3) % l1_sets < crowded ||
          64'(block) % ctr_sets < 8 * crowded)
        continue;
      used[block] = 1'b1;
      blocks.push_back(block);
      count--;
    end
  endfunction

  // The load a drain starts from, as the ports show it. A write whose line is in memory has
  // its increment and so an update credit. If its counter block was not read since the
  // writes began and memory has not answered a read of its level-1 node, its chain has not
  // passed level 1 and still holds its credits. Of those, a write whose level-1 read is out
  // holds a miss credit as well, because a level-1 node found on chip by the probe stays
  // pinned and is never fetched.
  function void drain_load(ime_tb_txn writes[$], bit l1_target[int unsigned],
                           output int unsigned written, output int unsigned l1_open,
                           output int unsigned l1_fetching, ref ime_tb_txn open[$]);
    written = 0;
    l1_open = 0;
    l1_fetching = 0;
    open.delete();
    foreach (writes[i]) begin
      block_idx_t block;
      mem_line_t l1;
      if (writes[i].run_write.size() == 0 || !writes[i].run_write[0].matched) continue;
      written++;
      block = block_idx_t'(writes[i].run_line[0] >> 6);
      if (env.mem.first_read.exists(node_addr(0, 64'(block)))) continue;
      l1 = node_addr(1, 64'(block) >> 3);
      if (env.mem.reads_open.exists(l1)) l1_fetching++;
      if (l1_target.exists(writes[i].serial) &&
          (env.mem.reads_open.exists(l1) || !env.mem.first_read.exists(l1))) begin
        l1_open++;
        open.push_back(writes[i]);
      end
    end
  endfunction

  // Memory and record port of the worst drain, inside what the bound assumes
  task worst_drain_knobs();
    env.mem.latency = 100;
    env.mem.jitter = 20;
    env.mem.set_stalls(20, 0);
    pf_latency = 96;
    pf_jitter = 16;
    pf_stall = 20;
    pf_nv_stall = 60;
  endtask

  // Wait until the load is reached or the time is up. More writes fetching their level-1
  // node at once than there are miss credits is an error, since each of them holds one.
  task wait_drain_load(ime_tb_txn writes[$], bit l1_target[int unsigned],
                       int unsigned written_goal, int unsigned l1_goal, bit reenc_goal,
                       block_idx_t reenc_page, longint unsigned pages_before,
                       longint unsigned timeout, output bit met, ref ime_tb_txn open[$],
                       output int unsigned written, output int unsigned l1_open,
                       output bit reenc_running);
    longint unsigned start = cycle;
    int unsigned l1_fetching;
    bit over_reported = 1'b0;
    forever begin
      drain_load(writes, l1_target, written, l1_open, l1_fetching, open);
      reenc_running = 1'b0;
      if (reenc_goal && env.model.reenc_pages == pages_before) begin
        for (int unsigned l = 0; l < 64; l++) begin
          if (env.mem.first_read.exists(mem_line_t'({reenc_page, 6'(l)}))) reenc_running = 1'b1;
        end
      end
      if (l1_fetching > Cfg.miss_credits && !over_reported) begin
        tb_error($sformatf("%0d writes fetch their level-1 node at once with %0d miss credits",
                           l1_fetching, Cfg.miss_credits));
        over_reported = 1'b1;
      end
      met = written >= written_goal && l1_open >= l1_goal && (reenc_running || !reenc_goal);
      if (met || cycle - start >= timeout) break;
      @(posedge env.vif.clk);
    end
  endtask

  // After the drain: every write counted as missing level 1 fetched its level-1 node, lines
  // in memory got OKAY
  function void check_drain_load(ime_tb_txn writes[$], ime_tb_txn open[$], string label,
                                 output int unsigned okay, output int unsigned refused);
    okay = 0;
    refused = 0;
    foreach (open[i]) begin
      mem_line_t l1 = node_addr(1, 64'(open[i].run_line[0] >> 6) >> 3);
      if (!env.mem.first_read.exists(l1)) begin
        tb_error($sformatf("%s: premise not met, line %h was counted as missing level 1 but its level-1 node was never read",
                           label, open[i].run_line[0]));
      end
    end
    foreach (writes[i]) begin
      check_drain_outcome(writes[i], label);
      if (writes[i].done && writes[i].bresp == ime_pkg::AxiOkay) okay++;
      if (writes[i].done && writes[i].bresp == ime_pkg::AxiSlverr) refused++;
    end
  endfunction

  // As many writes as update credits, each on a cached counter block under a level-(H-2)
  // node of its own and missing level 1. Each takes a miss credit as well, so at most as
  // many as there are miss credits have chains at once. pf_warn_n falls when that many have
  // their line in memory and their chain short of level 1.
  task top_drain_l1_miss_worst();
    bit ok;
    bit met;
    bit reenc_running;
    bit l1_target[int unsigned];
    block_idx_t targets[$];
    block_idx_t crowd[$];
    block_idx_t pages[$];
    line_idx_t reads[$];
    ime_tb_txn writes[$];
    ime_tb_txn open[$];
    int unsigned count = Cfg.upd_credits;
    int unsigned goal = Cfg.miss_credits < count ? Cfg.miss_credits : count;
    int unsigned written;
    int unsigned l1_open;
    int unsigned okay;
    int unsigned refused;
    longint unsigned cycles;
    longint unsigned start;
    l1_miss_pages(count, targets, crowd);
    pages = targets;
    foreach (crowd[i]) pages.push_back(crowd[i]);
    env.region_log2 = RegionLog2Max;
    void'(env.build_image(pages));
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;

    // Counter blocks and level-1 nodes of the targets cached, then the level-1 nodes crowded out
    quiet_knobs();
    env.id_range = 256;
    foreach (targets[i]) reads.push_back({targets[i], 6'd1});
    warm_lines(reads, 1'b0);
    reads.delete();
    foreach (crowd[i]) reads.push_back({crowd[i], 6'd1});
    warm_lines(reads, 1'b0);
    worst_drain_knobs();

    env.mem.track_reads = 1'b1;
    foreach (targets[i]) begin
      ime_tb_txn txn = env.line_txn(1'b1, {targets[i], 6'(2 + i % 60)});
      l1_target[txn.serial] = 1'b1;
      writes.push_back(txn);
      env.host.write(txn);
    end
    start = cycle;
    wait_drain_load(writes, l1_target, goal, goal, 1'b0, '0, env.model.reenc_pages, 6000, met,
                    open, written, l1_open, reenc_running);
    $display("MEASURED drain_premise top_drain_l1_miss_worst on test-top-%s: %0d of %0d writes missing level 1 in flight, %0d of %0d lines in memory, pf_warn_n %0d cycles after the first write",
             BuildName, l1_open, goal, written, count, cycle - start);
    if (!met) begin
      tb_error($sformatf("pf_warn_n at %0d of %0d writes missing level 1 in flight, premise not met",
                         l1_open, goal));
    end
    drain(cycles, ok);
    if (!ok) return;
    env.wait_accepted(20000, ok);
    if (!ok) return;
    check_drain_load(writes, open, "l1 miss write", okay, refused);
    tb_info($sformatf("%0d writes got OKAY, %0d SLVERR", okay, refused));

    // Recovery of a region this size does not fit in a simulation, so the record is checked
    check_drain_record();
  endtask

  // Of the writes counted as missing level 1, those whose level-1 read memory has taken and
  // not answered, and the earliest of those reads
  function void l1_issued(ime_tb_txn open[$], output int unsigned issued,
                          output longint unsigned earliest);
    issued = 0;
    earliest = cycle;
    foreach (open[i]) begin
      mem_line_t l1 = node_addr(1, 64'(open[i].run_line[0] >> 6) >> 3);
      if (!env.mem.reads_open.exists(l1)) continue;
      issued++;
      if (env.mem.first_read[l1] < earliest) earliest = env.mem.first_read[l1];
    end
  endfunction

  // The worst mix we can build on the large build. A write that overflows its page starts a
  // re-encryption, as many writes as there are miss credits follow on cached counter blocks
  // whose level-1 nodes are crowded out, and then writes on cached counter blocks and level-1
  // nodes, one and a half times the update credits, and as many counter misses as the counter
  // cache has MSHRs, whose chains fetch the tree below the top. pf_warn_n falls while the
  // re-encryption is running and every miss credit is held by a chain whose level-1 read is
  // out, as late as memory's latency allows, so that as many hot lines as possible are in
  // memory by then.
  task top_drain_worst_large();
    bit ok;
    bit met;
    bit reenc_running;
    bit used[block_idx_t];
    bit l1_target[int unsigned];
    block_idx_t targets[$];
    block_idx_t crowd[$];
    block_idx_t hot[$];
    block_idx_t cold[$];
    block_idx_t pages[$];
    line_idx_t reads[$];
    ime_tb_txn writes[$];
    ime_tb_txn open[$];
    ime_tb_txn overflow_write;
    int unsigned credits = Cfg.upd_credits;
    int unsigned written;
    int unsigned l1_open;
    int unsigned issued;
    int unsigned okay;
    int unsigned refused;
    int unsigned crowded;
    longint unsigned earliest;
    longint unsigned cycles;
    longint unsigned start;
    longint unsigned pages_before;
    string reenc_state;
    if (BuildName != "large") return;
    l1_miss_pages(Cfg.miss_credits, targets, crowd);
    crowded = (targets.size() + 2 * Cfg.node_ways[0] - 1) / (2 * Cfg.node_ways[0]);
    foreach (targets[i]) used[targets[i]] = 1'b1;
    foreach (crowd[i]) used[crowd[i]] = 1'b1;
    clear_blocks(1 + credits + credits / 2, crowded, used, hot);
    random_blocks(Cfg.ctr_mshrs, used, cold);
    pages = hot;
    foreach (targets[i]) pages.push_back(targets[i]);
    foreach (crowd[i]) pages.push_back(crowd[i]);
    foreach (cold[i]) pages.push_back(cold[i]);
    env.region_log2 = RegionLog2Max;
    void'(env.build_image(pages));
    env.image.first_ctr[hot[0]].minor[0] = 7'(MinorMax);
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;

    // Counter blocks of the hot pages and targets cached, the targets' level-1 nodes crowded out
    quiet_knobs();
    env.id_range = 256;
    foreach (hot[i]) reads.push_back({hot[i], 6'd1});
    warm_lines(reads, 1'b0);
    reads.delete();
    foreach (targets[i]) reads.push_back({targets[i], 6'd1});
    warm_lines(reads, 1'b0);
    reads.delete();
    foreach (crowd[i]) reads.push_back({crowd[i], 6'd1});
    warm_lines(reads, 1'b0);
    worst_drain_knobs();

    env.mem.track_reads = 1'b1;
    pages_before = env.model.reenc_pages;
    overflow_write = env.line_txn(1'b1, {hot[0], 6'd0});
    env.host.write(overflow_write);
    foreach (targets[k]) begin
      ime_tb_txn txn = env.line_txn(1'b1, {targets[k], 6'(2 + k % 60)});
      l1_target[txn.serial] = 1'b1;
      writes.push_back(txn);
      env.host.write(txn);
    end
    for (int unsigned i = 1; i < hot.size(); i++) begin
      writes.push_back(env.line_txn(1'b1, {hot[i], 6'(2 + i % 60)}));
      env.host.write(writes[$]);
    end
    foreach (cold[i]) begin
      writes.push_back(env.line_txn(1'b1, {cold[i], 6'(3 + i % 60)}));
      env.host.write(writes[$]);
    end
    start = cycle;
    wait_drain_load(writes, l1_target, Cfg.miss_credits, Cfg.miss_credits, 1'b1, hot[0],
                    pages_before, 6000, met, open, written, l1_open, reenc_running);

    // Held while none of the counted level-1 reads can have been answered, because memory
    // answers no read sooner than its latency, so that more hot lines reach memory meanwhile
    l1_issued(open, issued, earliest);
    while (met && cycle - start < 6000 && (issued == 0 || cycle + 2 < earliest + env.mem.latency))
    begin
      @(posedge env.vif.clk);
      wait_drain_load(writes, l1_target, Cfg.miss_credits, Cfg.miss_credits, 1'b1, hot[0],
                      pages_before, 0, met, open, written, l1_open, reenc_running);
      l1_issued(open, issued, earliest);
    end
    reenc_state = "not running";
    if (reenc_running) reenc_state = "running";
    $display("MEASURED drain_premise top_drain_worst_large on test-top-%s: %0d of %0d writes missing level 1 in flight with %0d level-1 reads out, %0d lines in memory against %0d update credits, re-encryption %s, pf_warn_n %0d cycles after the first write",
             BuildName, l1_open, Cfg.miss_credits, issued, written, credits,
             reenc_state, cycle - start);
    if (!met) begin
      tb_error($sformatf("pf_warn_n at %0d of %0d writes missing level 1 in flight (%0d reads out), re-encryption %s, premise not met",
                         l1_open, Cfg.miss_credits, issued, reenc_state));
    end
    drain(cycles, ok);
    if (!ok) return;
    env.wait_accepted(20000, ok);
    if (!ok) return;
    check_drain_load(writes, open, "worst mix write", okay, refused);
    tb_info($sformatf("%0d writes got OKAY, %0d SLVERR", okay, refused));

    // The page was running, so it completes and the write that overflowed is refused
    if (reenc_running) expect_refused_line(overflow_write, 0, "overflowing write");
    if (env.model.reenc_pages == pages_before) tb_error("the running re-encryption did not complete");

    // Recovery of a region this size does not fit in a simulation, so the record is checked
    check_drain_record();
  endtask

  // Single-line writes after a drain: a line in memory got OKAY, a line with SLVERR is not
  // in memory
  function void check_drain_outcome(ime_tb_txn txn, string label);
    foreach (txn.run_write[r]) begin
      ime_tb_line_write write = txn.run_write[r];
      if (txn.runs() == 1 && write.matched && txn.bresp != ime_pkg::AxiOkay) begin
        tb_error($sformatf("%s: line %h reached memory but its B is %s", label, write.line,
                           resp_name(txn.bresp)));
      end
    end
  endfunction

  function void expect_refused_line(ime_tb_txn txn, int unsigned index, string label);
    if (!txn.done) begin
      tb_error($sformatf("%s: %s has no B", label, txn.describe()));
      return;
    end
    if (txn.bresp != ime_pkg::AxiSlverr) begin
      tb_error($sformatf("%s: BRESP %s, expected SLVERR", label, resp_name(txn.bresp)));
    end
    if (txn.run_write[index].matched) begin
      tb_error($sformatf("%s: line %h reached memory", label, txn.run_line[index]));
    end
  endfunction

  // Lines that wait for W data, a counter fill or a line hazard when pf_warn_n falls get
  // SLVERR and stay out of memory, a line that has its increment completes with OKAY. A
  // line waiting for a credit cannot be told apart from outside, so the other writes in
  // flight are only held to OKAY in memory and SLVERR not in memory. W beats follow AW
  // order and the port may take no AW behind a write that waits, so each kind of wait
  // gets a drain of its own: W data, then a counter fill, then a line hazard.
  task top_drain_refused_lines();
    for (int unsigned round = 0; round < 3; round++) begin
      bit ok;
      if (round != 0) begin
        env.reset_engine();
        env.begin_test(env.rng.next64());
      end
      drain_refused_round(round, ok);
      if (!ok) return;
    end
  endtask

  task drain_refused_round(int unsigned kind, output bit ok);
    bit hazard = kind == 2;
    bit fill = kind == 1;
    longint unsigned cycles;
    longint unsigned start;
    block_idx_t cold = 40;
    line_idx_t done_line = 2;
    line_idx_t hazard_line = 64 + 5;
    line_idx_t fill_line = {cold, 6'd1};
    mem_line_t cold_addr;
    ime_tb_txn done_write;
    ime_tb_txn hazard_read;
    ime_tb_txn hazard_write;
    ime_tb_txn fill_write;
    ime_tb_txn w_wait;
    ime_tb_txn flood[$];
    line_idx_t warm[$];

    boot_pages(0, 48, ok);
    if (!ok) return;
    quiet_knobs();
    env.id_range = 256;
    for (int b = 0; b < 16; b++) warm.push_back(line_idx_t'(64 * b + 9));
    warm_lines(warm, 1'b0);
    cold_addr = node_addr(0, 64'(cold));
    env.mem.count_accesses = 1'b1;
    env.mem.extra_latency[mem_line_t'(hazard_line)] = 1500;
    env.mem.extra_latency[mem_line_t'(done_line)] = 1000;
    env.mem.extra_latency[cold_addr] = 1000;

    // A read that holds its line
    if (hazard) begin
      hazard_read = env.line_txn(1'b0, hazard_line);
      env.host.read(hazard_read);
      start = cycle;
      while (!env.mem.data_reads_out.exists(mem_line_t'(hazard_line)) && cycle - start < 2000)
        @(posedge env.vif.clk);
    end

    // A write that has its increment and waits for its memory B
    done_write = env.line_txn(1'b1, done_line);
    env.host.write(done_write);
    start = cycle;
    while (!(done_write.run_write.size() != 0 && done_write.run_write[0].matched) &&
           cycle - start < 2000)
      @(posedge env.vif.clk);
    tb_info("incremented line in memory, its B held back by memory");

    if (hazard) begin
      // A write behind the read of its line
      hazard_write = env.line_txn(1'b1, hazard_line);
      env.host.write(hazard_write);
      start = cycle;
      while (hazard_write.w_sent != hazard_write.beats() && cycle - start < 2000)
        @(posedge env.vif.clk);
      if (done_write.done || !hazard_write.addr_done || hazard_read.done) begin
        tb_abort($sformatf("set-up not reached: done %0d, write %0d, read %0d", done_write.done,
                           hazard_write.addr_done, hazard_read.done));
        return;
      end
    end else if (fill) begin
      // A write waiting for its counter block
      fill_write = env.line_txn(1'b1, fill_line);
      env.host.write(fill_write);
      start = cycle;
      while (!(fill_write.w_sent == fill_write.beats() && env.mem.access_count.exists(cold_addr))
             && cycle - start < 2000)
        @(posedge env.vif.clk);
      if (done_write.done || !fill_write.addr_done || !env.mem.access_count.exists(cold_addr)) begin
        tb_abort($sformatf("set-up not reached: done %0d, fill %0d, counter read %0d",
                           done_write.done, fill_write.addr_done,
                           env.mem.access_count.exists(cold_addr)));
        return;
      end
    end else begin
      // Writes on cached counters, then two lines, the second still waiting for its W beats
      for (int i = 0; i < int'(Cfg.wr_outstanding) - 4; i++) begin
        ime_tb_txn txn = env.line_txn(1'b1, line_idx_t'(64 * (i % 16) + 20 + i / 16));
        flood.push_back(txn);
        env.host.write(txn);
      end
      start = cycle;
      while (!(env.host.w_queue.size() == 0 && env.host.w_current == null) && cycle - start < 2000)
        @(posedge env.vif.clk);
      w_wait = new(1'b1, 8'd200, addr_t'({line_idx_t'(3), 6'd0}), 2 * BeatsPerLine - 1,
                   SizeLog2, ime_pkg::AxiBurstIncr);
      w_wait.fill_write(env.rng, 1'b0);
      env.host.write(w_wait);
      start = cycle;
      while (w_wait.w_sent < BeatsPerLine && cycle - start < 2000) @(posedge env.vif.clk);
      env.host.w_gap = 100;
      tb_info($sformatf("two-line write accepted with %0d of %0d W beats", w_wait.w_sent,
                        w_wait.beats()));
      if (done_write.done || !w_wait.addr_done) begin
        tb_abort($sformatf("set-up not reached: done %0d, W %0d", done_write.done,
                           w_wait.addr_done));
        env.host.report_open(12);
        return;
      end
    end

    // Requests made from the drain on get the memory the drain bound assumes. Responses stay
    // out of order across IDs, so none of them queues behind the slow ones made before.
    env.mem.extra_latency.delete();
    fork
      drain(cycles, ok);
      begin
        env.wait_cycles(1);
        env.mem.reorder = 1'b1;
        env.wait_cycles(19);
        if (w_wait != null) begin
          tb_info($sformatf("W beats sent from here, %0d of %0d taken", w_wait.w_sent,
                            w_wait.beats()));
        end
        env.host.w_gap = 0;
      end
    join
    if (!ok) return;
    env.wait_accepted(20000, ok);
    if (!ok) begin
      env.host.report_open(8);
      return;
    end
    env.wait_cycles(500);

    if (done_write.bresp != ime_pkg::AxiOkay) begin
      tb_error($sformatf("incremented line: BRESP %s, expected OKAY", resp_name(done_write.bresp)));
    end
    if (hazard) begin
      expect_refused_line(hazard_write, 0, "line waiting behind a read of the line");
    end else if (fill) begin
      expect_refused_line(fill_write, 0, "line waiting for a counter fill");
    end else begin
      int unsigned refused = 0;
      expect_refused_line(w_wait, 1, "line waiting for W data");
      foreach (flood[i]) check_drain_outcome(flood[i], "write in flight");
      foreach (flood[i]) if (flood[i].bresp == ime_pkg::AxiSlverr) refused++;
      tb_info($sformatf("%0d of %0d other writes in flight got SLVERR", refused, flood.size()));
    end
    check_drain_outcome(done_write, "incremented line");
    check_drain_record();
  endtask

  // Orderly shutdown

  // Blocks whose paths differ at every level, so that each level has several nodes on them
  function void spread_blocks(ref block_idx_t blocks[$], input int unsigned extra);
    bit used[block_idx_t];
    for (int unsigned level = 1; level < TreeLevels; level++) begin
      for (int unsigned j = 0; j < 8; j++) begin
        block_idx_t block = block_idx_t'((64'(j) << (3 * level)) + env.rng.below(8));
        if (used.exists(block)) continue;
        used[block] = 1'b1;
        blocks.push_back(block);
      end
    end
    while (extra != 0) begin
      block_idx_t block = block_idx_t'(env.rng.below(64'd1 << (RegionLog2Max - 12)));
      if (used.exists(block)) continue;
      used[block] = 1'b1;
      blocks.push_back(block);
      extra--;
    end
  endfunction

  // A few writes to every block, fewer than N, so blocks and nodes stay dirty on chip
  task dirty_everywhere(block_idx_t blocks[$], output bit ok);
    foreach (blocks[i]) begin
      int unsigned count = int'(env.rng.range(1, env.stop_loss - 2));
      for (int unsigned k = 0; k < count; k++) begin
        while (env.host.outstanding() >= 48) @(posedge env.vif.clk);
        env.host.write(env.line_txn(1'b1, {blocks[i], 6'(env.rng.below(64))}));
      end
    end
    env.wait_idle(200_000, ok);
  endtask

  // Counter blocks behind in memory and changed nodes at each level, before the shutdown
  function void report_dirty(output int unsigned blocks_behind, output int unsigned levels_changed);
    blocks_behind = 0;
    levels_changed = 0;
    foreach (env.model.ctr[block]) begin
      line_t value;
      tag_t user;
      void'(env.store.read(node_addr(0, 64'(block)), value, user));
      if (value != line_t'(env.model.ctr[block])) blocks_behind++;
    end
    void'(env.model.fold());
    for (int unsigned level = 1; level <= TreeLevels; level++) begin
      bit changed = 1'b0;
      foreach (env.model.nodes[key]) begin
        line_t value;
        tag_t user;
        if (key[63:56] != 8'(level)) continue;
        void'(env.store.read(node_addr(level, {8'h0, key[55:0]}), value, user));
        if (value != env.model.nodes[key]) changed = 1'b1;
      end
      if (changed) levels_changed++;
    end
  endfunction

  task wait_drain_done(longint unsigned timeout, output bit ok);
    longint unsigned start = cycle;
    logic [31:0] status;
    while (!env.vif.drain_done && cycle - start < timeout) @(posedge env.vif.clk);
    env.read_reg(RegStatus, status);
    ok = env.vif.drain_done && status[3:0] == StateHalted && status[StatusDrainDone];
    if (!ok) begin
      tb_error($sformatf("not HALTED with DRAIN_DONE %0d cycles on, STATUS %h", cycle - start,
                         status));
    end
  endtask

  // Dirty counter blocks and nodes at every level, SHUTDOWN, everything written back, a
  // CLEAN record, and a boot from it reads every line back
  task top_shutdown_every_level();
    bit ok;
    block_idx_t blocks[$];
    int unsigned behind;
    int unsigned levels;
    ime_pkg::root_record_t newest;
    logic [31:0] status;
    env.region_log2 = RegionLog2Max;
    env.stop_loss = 8;
    spread_blocks(blocks, 16);
    void'(env.build_image(blocks));
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;
    env.id_range = 64;
    dirty_everywhere(blocks, ok);
    if (!ok) return;
    report_dirty(behind, levels);
    tb_info($sformatf("%0d of %0d counter blocks behind in memory, changed nodes on %0d of %0d levels",
                      behind, blocks.size(), levels, TreeLevels));
    if (behind == 0 || levels != TreeLevels) begin
      tb_error("the writes left no dirty counter block or not every level with a changed node");
    end

    env.write_reg(RegCtrl, CtrlShutdown);
    env.read_reg(RegStatus, status);
    if (!(status[3:0] inside {StateShuttingDown, StateHalted})) begin
      tb_error($sformatf("STATUS %h right after SHUTDOWN", status));
    end
    wait_drain_done(200_000, ok);
    if (!ok) return;
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecClean || newest.root != env.model.fold()) begin
      tb_error($sformatf("record after shutdown: %s, model root %h", ime_tb_nv::describe(newest),
                         env.model.fold()));
    end
    env.model.check_memory_lines(env.store);
    env.model.check_memory_counters(env.store, 1'b1);
    env.model.check_memory_nodes(env.store);
    if (test_errors != 0) return;

    env.reset_engine();
    start_expect_running("boot from the CLEAN record", ok);
    if (!ok) return;
    env.check_invariants();
  endtask

  // pf_warn_n while the shutdown writes back: the shutdown becomes a drain that commits
  // CLOSED within the drain bound
  task top_shutdown_pf();
    bit ok;
    block_idx_t blocks[$];
    longint unsigned cycles;
    longint unsigned start;
    longint unsigned meta_before;
    int unsigned commits;
    logic [31:0] status;
    ime_pkg::root_record_t newest;
    env.region_log2 = RegionLog2Max;
    env.stop_loss = 8;
    spread_blocks(blocks, 64);
    void'(env.build_image(blocks));
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;
    env.id_range = 64;
    dirty_everywhere(blocks, ok);
    if (!ok) return;
    env.wait_cycles(env.idle_cycles + 2000);

    commits = env.nv_store.history.size();
    meta_before = env.mem.meta_writes;
    env.write_reg(RegCtrl, CtrlShutdown);
    start = cycle;
    while (env.mem.meta_writes < meta_before + 16 && !env.vif.drain_done && cycle - start < 50_000)
      @(posedge env.vif.clk);
    env.read_reg(RegStatus, status);
    if (status[3:0] != StateShuttingDown) begin
      tb_abort($sformatf("shutdown not in progress before pf_warn_n, STATUS %h, %0d write-backs",
                         status, env.mem.meta_writes - meta_before));
      return;
    end
    drain(cycles, ok);
    if (!ok) return;
    env.wait_accepted(20000, ok);
    for (int i = commits; i < env.nv_store.history.size(); i++) begin
      if (env.nv_store.history[i].state == ime_pkg::RecClean) begin
        tb_error("a CLEAN record was committed after pf_warn_n fell in the shutdown");
      end
    end
    check_drain_record();
  endtask

  // Commands while LOCKED

  // Quiet after a command: the state, LOCKED and CMD_REFUSED as given, nothing on the
  // memory or record port
  task expect_refused_command(logic [31:0] command, engine_state_e state, string label);
    longint unsigned nv_reads = env.nv.reads;
    longint unsigned nv_writes = env.nv.writes;
    longint unsigned mem_before = env.mem.data_reads + env.mem.data_writes + env.mem.meta_reads +
        env.mem.meta_writes;
    bit done_before = env.vif.drain_done;
    logic [31:0] status;
    logic [31:0] irq;
    env.read_reg(RegStatus, status);
    if (status[StatusCmdRefused]) tb_error($sformatf("%s: CMD_REFUSED already set", label));
    env.write_reg(RegIrqStatus, IrqCmdRefused);
    env.write_reg(RegCtrl, command);
    env.wait_cycles(3000);
    env.read_reg(RegStatus, status);
    env.read_reg(RegIrqStatus, irq);
    if (status[3:0] != state || !status[StatusLocked]) begin
      tb_error($sformatf("%s: STATUS %h, expected %s and LOCKED", label, status, state_name(state)));
    end
    if (!status[StatusCmdRefused] || !irq[3]) begin
      tb_error($sformatf("%s: not refused, STATUS %h IRQ_STATUS %h", label, status, irq));
    end
    if (env.nv.reads != nv_reads || env.nv.writes != nv_writes) begin
      tb_error($sformatf("%s: %0d record reads and %0d commits after the command", label,
                         env.nv.reads - nv_reads, env.nv.writes - nv_writes));
    end
    if (env.mem.data_reads + env.mem.data_writes + env.mem.meta_reads + env.mem.meta_writes !=
        mem_before) begin
      tb_error($sformatf("%s: memory accessed after the command", label));
    end
    if (env.vif.drain_done != done_before) begin
      tb_error($sformatf("%s: drain_done_o changed to %0d", label, env.vif.drain_done));
    end
  endtask

  // START after a boot that locked on an OPEN record, still in STOPPED
  task top_locked_start_stopped();
    bit ok;
    env.idle_cycles = 200_000;
    boot_pages(0, 4, ok);
    if (!ok) return;
    for (int i = 0; i < 16; i++) env.host.write(env.line_txn(1'b1, line_idx_t'(env.rng.below(256))));
    env.wait_idle(50_000, ok);
    if (!ok) return;
    env.reset_engine();
    start_expect_open_lock("boot after writes without a commit");
    if (test_errors != 0) return;
    expect_refused_command(CtrlStart, StateStopped, "START while LOCKED in STOPPED");
    env.expect_locked_traffic(0, 256, 10);
  endtask

  // A data-tag lock in RUNNING, then SHUTDOWN
  task lock_running(output bit ok);
    ime_tb_txn txn;
    line_idx_t line = line_idx_t'(64 + env.rng.below(64));
    boot_pages(0, 4, ok);
    if (!ok) return;
    random_traffic(0, 256, 30, 60, 0, 16, ok);
    if (!ok) return;
    read_line(line, txn);
    env.store.flip_data_bit(mem_line_t'(line), int'(env.rng.below(512)));
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(line));
    ok = test_errors == 0;
  endtask

  task top_locked_shutdown();
    bit ok;
    lock_running(ok);
    if (!ok) return;
    check_lock_record(1'b1);
    expect_refused_command(CtrlShutdown, StateRunning, "SHUTDOWN while LOCKED");
  endtask

  // FORMAT while LOCKED in HALTED, after the drain of a locked region
  task top_locked_format_halted();
    bit ok;
    longint unsigned cycles;
    lock_running(ok);
    if (!ok) return;
    drain(cycles, ok);
    if (!ok) return;
    env.wait_accepted(20000, ok);
    if (!ok) return;
    expect_refused_command(CtrlFormat, StateHalted, "FORMAT while LOCKED in HALTED");
  endtask
