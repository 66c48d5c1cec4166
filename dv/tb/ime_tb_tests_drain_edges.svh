  // Drains at full load, drains that wait for the host, and boots after a locked drain,
  // included in ime_tb_tests

  function longint unsigned drain_edges_budget(string name);
    case (name)
      "top_drain_full_credits": return 80_000;
      "top_shutdown_pf_worst": return 600_000;
      "top_drain_bready_held", "top_drain_w_held": return 120_000;
      "top_drain_w_held_burst": return 30_000;
      "top_boot_after_locked_drain": return 300_000;
      default: return 0;
    endcase
  endfunction

  function string choose(bit condition, string yes, string no);
    return condition ? yes : no;
  endfunction

  // Full load

  // Writes of the target, hot and cold pages whose lines are in memory
  function int unsigned lines_in_memory(ime_tb_txn writes[$]);
    int unsigned count = 0;
    foreach (writes[i]) begin
      if (writes[i].run_write.size() != 0 && writes[i].run_write[0].matched) count++;
    end
    return count;
  endfunction

  // Pages of the full-credit load: one per miss credit under a level-1 node crowded out of
  // its set, one and a half times the update credits on cached counter blocks and level-1
  // nodes, and one per MSHR whose counter block is not cached
  task full_credit_pages(ref block_idx_t targets[$], ref block_idx_t hot[$],
                         ref block_idx_t cold[$], input block_idx_t extra[$], output bit ok);
    bit used[block_idx_t];
    block_idx_t crowd[$];
    block_idx_t pages[$];
    line_idx_t reads[$];
    int unsigned crowded;
    int unsigned credits = Cfg.upd_credits;
    targets.delete();
    hot.delete();
    cold.delete();
    l1_miss_pages(Cfg.miss_credits, targets, crowd);
    crowded = (targets.size() + 2 * Cfg.node_ways[0] - 1) / (2 * Cfg.node_ways[0]);
    foreach (targets[i]) used[targets[i]] = 1'b1;
    foreach (crowd[i]) used[crowd[i]] = 1'b1;
    clear_blocks(credits - Cfg.miss_credits + Cfg.wr_outstanding - Cfg.ctr_mshrs, crowded, used,
                 hot);
    // The counter misses share a level-1 node with a hot page, so that their probes find it
    // on chip and they hold an MSHR without a miss credit
    foreach (hot[i]) begin
      block_idx_t sibling = hot[i] ^ block_idx_t'(1);
      if (cold.size() == Cfg.ctr_mshrs) break;
      if (used.exists(sibling)) continue;
      used[sibling] = 1'b1;
      cold.push_back(sibling);
    end
    pages = hot;
    foreach (targets[i]) pages.push_back(targets[i]);
    foreach (crowd[i]) pages.push_back(crowd[i]);
    foreach (cold[i]) pages.push_back(cold[i]);
    foreach (extra[i]) if (!used.exists(extra[i])) pages.push_back(extra[i]);
    env.region_log2 = RegionLog2Max;
    void'(env.build_image(pages));
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;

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
  endtask

  // Write lines the host port holds, from the last W beat of a line to its burst's B
  function int unsigned write_slots_used();
    int unsigned count = 0;
    foreach (env.host.writes[i]) begin
      int unsigned lines = env.host.writes[i].w_sent / BeatsPerLine;
      count += lines < env.host.writes[i].runs() ? lines : env.host.writes[i].runs();
    end
    return count;
  endfunction

  // The load as it stands, from the monitors and the host port. The drain-cost counter is at
  // its limit when it has no room left for one more increment's chain and line.
  function bit full_load(output string text);
    int unsigned upd = 0;
    int unsigned miss = 0;
    int unsigned mshr = 0;
    int unsigned slots = write_slots_used();
    int unsigned cost = 0;
    int unsigned increment_cost = 5 * (Cfg.tree_levels + 1) + 5;
`ifndef IME_TB_NO_PERF
    upd  = tb_top.u_perf.upd_now;
    miss = tb_top.u_perf.miss_now;
    mshr = tb_top.u_perf.mshr_now;
    cost = tb_top.u_perf.cost_now;
`endif
    text = $sformatf("%0d of %0d update credits, %0d of %0d miss credits, %0d of %0d MSHRs, %0d of %0d write slots, %0d of %0d drain-cost passes",
                     upd, Cfg.upd_credits, miss, Cfg.miss_credits, mshr, Cfg.ctr_mshrs, slots,
                     Cfg.wr_outstanding, cost, Cfg.drain_cost_limit);
    return upd == Cfg.upd_credits && miss == Cfg.miss_credits && mshr == Cfg.ctr_mshrs &&
        slots == Cfg.wr_outstanding && cost + increment_cost > Cfg.drain_cost_limit;
  endfunction

  // Builds the load the drain bound reasons about. Hot writes on cached counter blocks and
  // level-1 nodes come first, as many as the update credits that the miss credits leave, and
  // their chains hash upward. One write for each miss credit follows, on a cached counter
  // block whose level-1 node is crowded out, and memory holds those level-1 reads until
  // pf_warn_n falls. Chains leave level 1 in sequence order, so no chain behind them passes
  // level 1. The counter misses follow, one for each MSHR, on pages beside hot ones so that
  // their level-1 probes find the node on chip, and memory holds their counter-block reads
  // as well. The last hot writes should then find no update credit and fill the write
  // slots. When pf_warn_n falls memory answers every held read within the drain's latency,
  // as if it had been issued then. Putting the misses first, or the counter misses before
  // the first hot writes, held fewer update credits.
  task full_credit_load(block_idx_t targets[$], block_idx_t hot[$], block_idx_t cold[$],
                        ref ime_tb_txn writes[$], ref ime_tb_txn open[$],
                        ref bit l1_target[int unsigned], output bit met, output string load);
    longint unsigned start;
    int unsigned written;
    int unsigned l1_open;
    int unsigned l1_fetching;
    int unsigned first_hot = Cfg.upd_credits - Cfg.miss_credits;
    int unsigned order[4] = '{1, 0, 2, 3};
    string best = "";
    int unsigned best_upd = 0;
    longint unsigned best_at = 0;
    ime_tb_txn group[4][$];
    writes.delete();
    open.delete();
    l1_target.delete();
    met = 1'b0;
    env.mem.track_reads = 1'b1;
    foreach (targets[k]) env.mem.extra_latency[node_addr(1, 64'(targets[k]) >> 3)] = 50_000;
    foreach (cold[k]) env.mem.extra_latency[node_addr(0, 64'(cold[k]))] = 50_000;
    pf_release_held = 1'b1;
    foreach (targets[k]) begin
      ime_tb_txn txn = env.line_txn(1'b1, {targets[k], 6'(2 + k % 60)});
      l1_target[txn.serial] = 1'b1;
      group[0].push_back(txn);
    end
    for (int unsigned i = 0; i < hot.size() && i < first_hot; i++) begin
      group[1].push_back(env.line_txn(1'b1, {hot[i], 6'(2 + i % 60)}));
    end
    foreach (cold[i]) group[2].push_back(env.line_txn(1'b1, {cold[i], 6'(3 + i % 60)}));
    for (int unsigned i = first_hot; i < hot.size(); i++) begin
      group[3].push_back(env.line_txn(1'b1, {hot[i], 6'(2 + i % 60)}));
    end
    foreach (order[o]) begin
      foreach (group[order[o]][i]) begin
        writes.push_back(group[order[o]][i]);
        env.host.write(group[order[o]][i]);
      end
    end

    start = cycle;
    forever begin
      met = full_load(load);
`ifndef IME_TB_NO_PERF
      if (tb_top.u_perf.upd_now > best_upd) begin
        best_upd = tb_top.u_perf.upd_now;
        best = load;
        best_at = cycle - start;
      end
`endif
      if (met || cycle - start >= 8000) break;
      @(posedge env.vif.clk);
    end
    if (!met) tb_info($sformatf("most update credits at %0d cycles: %s", best_at, best));
    drain_load(writes, l1_target, written, l1_open, l1_fetching, open);
    $display("MEASURED drain_load %s on test-top-%s: %s, %s, pf_warn_n %0d cycles after the first write (lines in memory: %0d of %0d missing level 1, %0d of %0d first hot, %0d of %0d counter misses, %0d of %0d last hot)",
             current_test, BuildName, load, choose(met, "load reached", "LOAD NOT REACHED"),
             cycle - start, lines_in_memory(group[0]), group[0].size(),
             lines_in_memory(group[1]), group[1].size(), lines_in_memory(group[2]),
             group[2].size(), lines_in_memory(group[3]), group[3].size());
  endtask

  // Every update credit in use and every miss credit held by a chain short of level 1, with
  // a re-encryption running, when pf_warn_n falls
  task top_drain_full_credits();
    bit ok;
    bit met;
    bit l1_target[int unsigned];
    block_idx_t targets[$];
    block_idx_t hot[$];
    block_idx_t cold[$];
    ime_tb_txn writes[$];
    ime_tb_txn open[$];
    block_idx_t none[$];
    int unsigned okay;
    int unsigned refused;
    longint unsigned cycles;
    string load;
    full_credit_pages(targets, hot, cold, none, ok);
    if (!ok) return;
    full_credit_load(targets, hot, cold, writes, open, l1_target, met, load);
    if (!met) tb_miss("drain_load", $sformatf("the full-credit load was not reached: %s", load));
    drain(cycles, ok);
    if (!ok) return;
    env.wait_accepted(20000, ok);
    if (!ok) return;
    check_drain_load(writes, open, "full-credit write", okay, refused);
    tb_info($sformatf("%0d writes got OKAY, %0d SLVERR", okay, refused));
    check_drain_record();
  endtask

  // Orderly shutdown over the full-credit load, with every level dirty. The first trial runs
  // the shutdown to its end and counts its metadata writes. The others let pf_warn_n fall
  // as SHUTDOWN is written, with the load still live, and once a quarter, a half and three
  // quarters of those writes have been issued, and the longest drain is the figure.
  task top_shutdown_pf_worst();
    logic [63:0] seed = env.rng.next64();
    longint unsigned total = 0;
    longint unsigned longest = 0;
    longint unsigned worst_point = 0;
    int unsigned missed = 0;
    string missed_load = "";
    for (int unsigned trial = 0; trial < 5; trial++) begin
      bit ok;
      bit met;
      bit l1_target[int unsigned];
      block_idx_t targets[$];
      block_idx_t hot[$];
      block_idx_t cold[$];
      block_idx_t spread[$];
      ime_tb_txn writes[$];
      ime_tb_txn open[$];
      longint unsigned meta_before;
      longint unsigned goal;
      longint unsigned start;
      longint unsigned cycles;
      logic [31:0] status;
      int unsigned commits;
      string load;
      if (trial != 0) env.reset_engine();
      env.begin_test(seed);
      env.stop_loss = 8;
      spread_blocks(spread, 0);
      full_credit_pages(targets, hot, cold, spread, ok);
      if (!ok) return;

      // Dirty counter blocks and nodes on every level for the write-back
      foreach (spread[i]) begin
        while (env.host.outstanding() >= 48) @(posedge env.vif.clk);
        env.host.write(env.line_txn(1'b1, {spread[i], 6'd4}));
      end
      env.wait_idle(100_000, ok);
      if (!ok) return;
      full_credit_load(targets, hot, cold, writes, open, l1_target, met, load);
      if (!met) begin
        if (missed == 0) missed_load = $sformatf("trial %0d: %s", trial, load);
        missed++;
      end

      commits = env.nv_store.history.size();
      meta_before = env.mem.meta_writes;
      goal = (trial == 0 || trial == 1) ? 0 : total * (trial - 1) / 4;
      env.write_reg(RegCtrl, CtrlShutdown);
      env.mem.answer_within(env.mem.latency);
      if (trial == 0) begin
        ime_pkg::root_record_t newest;
        expect_either_in_flight();
        env.mem.set_stalls(pf_stall, 0);
        wait_drain_done(400_000, ok);
        if (!ok) return;
        env.wait_accepted(20000, ok);
        if (!ok) return;
        total = env.mem.meta_writes - meta_before;
        tb_info($sformatf("the shutdown issued %0d metadata writes", total));
        void'(env.nv_store.newest(newest));
        if (newest.state != ime_pkg::RecClean || newest.root != env.model.fold()) begin
          tb_error($sformatf("record after the shutdown: %s, model root %h",
                             ime_tb_nv::describe(newest), env.model.fold()));
        end
        continue;
      end
      if (trial > 1) begin
        env.mem.set_stalls(pf_stall, 0);
        start = cycle;
        while (env.mem.meta_writes - meta_before < goal && !env.vif.drain_done &&
               cycle - start < 400_000)
          @(posedge env.vif.clk);
        env.read_reg(RegStatus, status);
        if (status[3:0] != StateShuttingDown) begin
          tb_abort($sformatf("shutdown not in progress at %0d of %0d metadata writes, STATUS %h",
                             env.mem.meta_writes - meta_before, total, status));
          return;
        end
      end
      meta_before = env.mem.meta_writes;
      drain(cycles, ok);
      if (!ok) return;
      tb_info($sformatf("pf_warn_n at %0d of %0d metadata writes of the shutdown: drain of %0d cycles, %0d metadata writes issued in it",
                        goal, total, cycles, env.mem.meta_writes - meta_before));
      if (cycles > longest) begin
        longest = cycles;
        worst_point = goal;
      end
      env.wait_accepted(20000, ok);
      if (!ok) return;
      for (int i = commits; i < env.nv_store.history.size(); i++) begin
        if (env.nv_store.history[i].state == ime_pkg::RecClean) begin
          tb_error("a CLEAN record was committed after pf_warn_n fell in the shutdown");
        end
      end
      check_drain_record();
      if (test_errors != 0) return;
    end
    $display("MEASURED shutdown_pf_worst on test-top-%s: longest drain %0d cycles with pf_warn_n at %0d of %0d metadata writes (bound %0d)",
             BuildName, longest, worst_point, total, Cfg.drain_bound);
    if (missed != 0) begin
      tb_miss("drain_load", $sformatf(
              "the full-credit load was not reached in %0d of 5 trials, first %s", missed,
              missed_load));
    end
  endtask

  // Host holds

  // Fails the case if drain_done_o is high while an accepted write burst has no B taken
  bit drain_watch_stop;

  task watch_drain_done_after_b();
    while (!drain_watch_stop && !test_abort) begin
      @(negedge env.vif.clk);
      #2;
      if (env.vif.drain_done && (env.host.writes.size() != 0 ||
                                 (env.host.w_current != null && env.host.w_current.addr_done))) begin
        tb_error($sformatf("drain_done_o high while %0d accepted write bursts have no B",
                           env.host.writes.size()));
        break;
      end
    end
  endtask

  // BREADY held low from before pf_warn_n until well past the drain bound. drain_done_o may
  // rise only once every B has been taken, and the drain stays within the bound plus the
  // hold
  task top_drain_bready_held();
    bit ok;
    line_idx_t warm[$];
    ime_tb_txn writes[$];
    longint unsigned cycles;
    longint unsigned hold = Cfg.drain_bound + 1000;
    longint unsigned released = 0;
    longint unsigned start;
    int unsigned waiting = 0;
    boot_pages(0, 16, ok);
    if (!ok) return;
    quiet_knobs();
    env.id_range = 64;
    for (int b = 0; b < 16; b++) warm.push_back(line_idx_t'(64 * b + 1));
    warm_lines(warm, 1'b0);

    env.host.b_stall = 100;
    for (int i = 0; i < 24; i++) begin
      writes.push_back(env.line_txn(1'b1, line_idx_t'(64 * (i % 16) + 8 + i / 16)));
      env.host.write(writes[$]);
    end
    for (int i = 0; i < 8; i++) env.host.read(env.line_txn(1'b0, line_idx_t'(64 * i + 30)));
    start = cycle;
    while (lines_in_memory(writes) < 12 && cycle - start < 4000) @(posedge env.vif.clk);

    drain_watch_stop = 1'b0;
    fork
      watch_drain_done_after_b();
      begin
        env.wait_cycles(hold);
        waiting = env.host.writes.size();
        released = cycle;
        env.host.b_stall = 0;
      end
    join_none
    drain(cycles, ok, hold);
    drain_watch_stop = 1'b1;
    if (!ok) return;
    if (waiting == 0) tb_error("no write burst waited for its B when BREADY was released");
    if (released == 0 || released >= cycle) begin
      tb_error($sformatf("drain_done_o rose %0d cycles into a %0d-cycle hold of BREADY", cycles,
                         hold));
    end
    $display("MEASURED drain_bready_held on test-top-%s: drain_done %0d cycles after pf_warn_n, BREADY held %0d, %0d bursts waiting, %0d cycles from the last B to drain_done",
             BuildName, cycles, hold, waiting, cycle - env.host.last_write);
    env.wait_accepted(20000, ok);
    if (!ok) return;
    foreach (writes[i]) check_drain_outcome(writes[i], "write whose B was held");
    check_drain_record();
  endtask

  // A one-line full write whose W beats are held back from AW across pf_warn_n. With N = 1
  // every increment persists its counter block at once, so the stored block shows whether
  // the line took its increment before the beats came. A line that did completes with OKAY
  // once its beats arrive, and one that did not gets SLVERR and stays out of memory. Either
  // way drain_done_o waits for the beats and the B.
  task top_drain_w_held();
    int unsigned rounds = BeatsPerLine > 1 ? 2 : 1;
    for (int unsigned round = 0; round < rounds; round++) begin
      bit ok;
      bit incremented;
      line_idx_t warm[$];
      ime_tb_txn others[$];
      ime_tb_txn held;
      line_idx_t line = 64 * 3 + 9;
      block_idx_t block = 3;
      line_t stored;
      ime_pkg::ctr_block_t stored_block;
      tag_t user;
      longint unsigned cycles;
      longint unsigned hold = Cfg.drain_bound + 1000;
      longint unsigned start;
      longint unsigned released = 0;
      int unsigned sent;
      if (round != 0) begin
        env.reset_engine();
        env.begin_test(env.rng.next64());
      end
      env.stop_loss = 1;
      boot_pages(0, 16, ok);
      if (!ok) return;
      quiet_knobs();
      env.id_range = 64;
      for (int b = 0; b < 16; b++) warm.push_back(line_idx_t'(64 * b + 1));
      warm_lines(warm, 1'b0);

      for (int i = 0; i < 12; i++) begin
        others.push_back(env.line_txn(1'b1, line_idx_t'(64 * (4 + i % 12) + 8 + i / 12)));
        env.host.write(others[$]);
      end
      held = env.line_txn(1'b1, line);
      held.w_hold_at = round == 0 ? 0 : 32'(env.rng.range(1, BeatsPerLine - 1));
      env.host.write(held);
      start = cycle;
      while (!(held.addr_done && held.w_sent == held.w_hold_at) && cycle - start < 4000)
        @(posedge env.vif.clk);
      env.wait_cycles(600);
      if (!env.mem.idle() || !held.addr_done) env.wait_cycles(400);
      void'(env.store.read(node_addr(0, 64'(block)), stored, user));
      stored_block = ime_pkg::ctr_block_t'(stored);
      incremented = stored_block.minor[9] == env.model.ctr[block].minor[9] + 1;
      sent = held.w_sent;
      tb_info($sformatf("line %h accepted with %0d of %0d W beats, increment %s before pf_warn_n",
                        line, sent, held.beats(), choose(incremented, "persisted", "not seen")));

      drain_watch_stop = 1'b0;
      fork
        watch_drain_done_after_b();
        begin
          env.wait_cycles(hold);
          released = cycle;
          held.w_hold_at = held.beats();
        end
      join_none
      drain(cycles, ok, hold);
      drain_watch_stop = 1'b1;
      if (!ok) return;
      if (released == 0 || released >= cycle) begin
        tb_error($sformatf("drain_done_o rose %0d cycles into a %0d-cycle hold of W", cycles,
                           hold));
      end
      $display("MEASURED drain_w_held on test-top-%s: %0d of %0d W beats before the hold, drain_done %0d cycles after pf_warn_n, W held %0d, %0d cycles from the last B to drain_done",
               BuildName, sent, held.beats(), cycles, hold, cycle - env.host.last_write);
      env.wait_accepted(20000, ok);
      if (!ok) return;
      if (incremented) begin
        if (held.bresp != ime_pkg::AxiOkay || !held.run_write[0].matched) begin
          tb_error($sformatf("line with its increment: BRESP %s, %s memory", resp_name(held.bresp),
                             choose(held.run_write[0].matched, "in", "not in")));
        end
      end else begin
        expect_refused_line(held, 0, "line waiting for W data without an increment");
      end
      foreach (others[i]) check_drain_outcome(others[i], "write in flight");
      check_drain_record();
      if (test_errors != 0) return;
    end
  endtask

  // A four-line full write burst whose first three lines have their W beats and the last
  // line's beats held back from the start of that line, or on the small build from one to
  // three beats into it, across pf_warn_n. N = 1, so the stored counter block shows each
  // increment. The first three lines take their increments and reach memory before
  // pf_warn_n, and drain_done_o must wait for the held beats and the burst's B. The last
  // line completes if it had its increment, and otherwise gets SLVERR, which makes the
  // burst's B SLVERR, and stays out of memory.
  task top_drain_w_held_burst();
    int unsigned rounds = BeatsPerLine > 1 ? 2 : 1;
    for (int unsigned round = 0; round < rounds; round++) begin
      bit ok;
      line_idx_t warm[$];
      ime_tb_txn others[$];
      ime_tb_txn burst;
      block_idx_t block = 3;
      int unsigned first_line = 20;
      ime_pkg::ctr_block_t counters_before;
      ime_pkg::ctr_block_t stored_block;
      line_t stored;
      tag_t user;
      int unsigned incremented;
      int unsigned in_memory;
      bit last_incremented;
      longint unsigned cycles;
      longint unsigned hold = Cfg.drain_bound + 1000;
      longint unsigned start;
      longint unsigned released = 0;
      int unsigned held_at;
      if (round != 0) begin
        env.reset_engine();
        env.begin_test(env.rng.next64());
      end
      env.stop_loss = 1;
      boot_pages(0, 16, ok);
      if (!ok) return;
      quiet_knobs();
      env.id_range = 64;
      for (int b = 0; b < 16; b++) warm.push_back(line_idx_t'(64 * b + 1));
      warm_lines(warm, 1'b0);
      counters_before = env.model.ctr[block];

      for (int i = 0; i < 8; i++) begin
        others.push_back(env.line_txn(1'b1, line_idx_t'(64 * (4 + i) + 8)));
        env.host.write(others[$]);
      end
      burst = new(1'b1, 8'd70, addr_t'({line_idx_t'(64 * block + first_line), 6'h0}),
                  4 * BeatsPerLine - 1, SizeLog2, ime_pkg::AxiBurstIncr);
      burst.fill_write(env.rng, 1'b0);
      held_at = 3 * BeatsPerLine + (round == 0 ? 0 : 32'(env.rng.range(1, BeatsPerLine - 1)));
      burst.w_hold_at = held_at;
      env.host.write(burst);
      start = cycle;
      while (!(burst.addr_done && burst.w_sent == burst.w_hold_at) && cycle - start < 4000)
        @(posedge env.vif.clk);
      if (!burst.addr_done) begin
        tb_abort("the four-line burst was not accepted");
        return;
      end
      start = cycle;
      while (cycle - start < 3000) begin
        in_memory = 0;
        for (int r = 0; r < 3; r++) if (burst.run_write[r].matched) in_memory++;
        if (in_memory == 3 && env.mem.idle()) break;
        @(posedge env.vif.clk);
      end
      env.wait_cycles(200);

      void'(env.store.read(node_addr(0, 64'(block)), stored, user));
      stored_block = ime_pkg::ctr_block_t'(stored);
      incremented = 0;
      for (int r = 0; r < 3; r++) begin
        if (stored_block.minor[first_line+r] == counters_before.minor[first_line+r] + 1) incremented++;
      end
      last_incremented = stored_block.minor[first_line+3] == counters_before.minor[first_line+3] + 1;
      tb_info($sformatf("burst accepted with %0d of %0d W beats, %0d of the first 3 lines in memory with %0d increments persisted, last line's increment %s",
                        burst.w_sent, burst.beats(), in_memory, incremented,
                        choose(last_incremented, "persisted", "not seen")));
      if (in_memory != 3 || incremented != 3) begin
        tb_error($sformatf("before pf_warn_n only %0d of the first 3 lines reached memory and %0d increments were persisted",
                           in_memory, incremented));
      end
      if (burst.done) tb_error("the burst was answered before its last W beat");

      drain_watch_stop = 1'b0;
      fork
        watch_drain_done_after_b();
        begin
          env.wait_cycles(hold);
          released = cycle;
          burst.w_hold_at = burst.beats();
        end
      join_none
      drain(cycles, ok, hold);
      drain_watch_stop = 1'b1;
      if (!ok) return;
      if (released == 0 || released >= cycle) begin
        tb_error($sformatf("drain_done_o rose %0d cycles into a %0d-cycle hold of W", cycles,
                           hold));
      end
      $display("MEASURED drain_w_held_burst on test-top-%s: 3 lines with increments in memory, last line held from beat %0d of %0d with increment %s, drain_done %0d cycles after pf_warn_n, W held %0d, %0d cycles from the last B to drain_done",
               BuildName, held_at, burst.beats(), choose(last_incremented, "taken", "not taken"),
               cycles, hold, cycle - env.host.last_write);
      env.wait_accepted(20000, ok);
      if (!ok) return;
      for (int r = 0; r < 3; r++) begin
        if (!burst.run_write[r].matched) tb_error($sformatf("burst line %0d not in memory", r));
      end
      if (last_incremented) begin
        if (burst.bresp != ime_pkg::AxiOkay || !burst.run_write[3].matched) begin
          tb_error($sformatf("burst whose lines all have their increments: BRESP %s, last line %s memory",
                             resp_name(burst.bresp), choose(burst.run_write[3].matched, "in",
                                                            "not in")));
        end
      end else begin
        expect_refused_line(burst, 3, "last line waiting for W data without an increment");
      end
      foreach (others[i]) check_drain_outcome(others[i], "write in flight");
      check_drain_record();
      if (test_errors != 0) return;
    end
  endtask

  // Boot after a locked drain

  // A lock with traffic in flight, pf_warn_n soon after it, a power cut at drain_done and a
  // boot. A tag flipped on the bus only leaves a CLOSED record, and the boot recovers. A
  // line still bad in memory leaves one too, and recovery then fails on that line. A node
  // fault commits nothing, so the OPEN record stays and the boot locks on it.
  task top_boot_after_locked_drain();
    for (int unsigned kind = 0; kind < 3; kind++) begin
      bit ok;
      if (kind != 0) begin
        env.reset_engine();
        env.begin_test(env.rng.next64());
      end
      locked_drain_boot(kind, ok);
      if (!ok || test_errors != 0) return;
    end
  endtask

  task locked_drain_boot(int unsigned kind, output bit ok);
    bit node = kind == 2;
    line_idx_t bad;
    block_idx_t block = 200;
    ime_tb_txn txn;
    ime_tb_txn writes[$];
    ime_pkg::root_record_t newest;
    longint unsigned cycles;
    longint unsigned start;
    int unsigned commits;
    string label = choose(kind == 0, "transient tag fault",
                          choose(kind == 1, "line bad in memory", "node fault"));

    // No idle commit, so the record stays OPEN from the first write on
    env.idle_cycles = 200_000;
    if (node) begin
      boot_pages(0, 256, ok);
      bad = {block, 6'd0};
    end else begin
      env.region_log2 = 16;
      boot_pages(0, 16, ok);
      bad = line_idx_t'(64 * 5 + 17);
    end
    if (!ok) return;
    random_traffic(0, 1024, 30, 80, 10, 16, ok);
    if (!ok) return;
    if (!node) read_line(bad, txn);

    case (kind)
      0: env.mem.flip_tag_once[mem_line_t'(bad)] = 1'b1;
      1: env.store.flip_data_bit(mem_line_t'(bad), int'(env.rng.below(512)));
      default: tamper_node(1, block);
    endcase
    env.model.line_expect[bad] = ime_pkg::AxiSlverr;
    env.model.mode = ExpectEither;
    env.model.skip_limit = 64;
    env.id_range = 32;
    for (int i = 0; i < 24; i++) begin
      line_idx_t line = line_idx_t'(env.rng.below(1024));
      if (i == 8) env.host.read(env.line_txn(1'b0, bad));
      if (line == bad) continue;
      if (env.rng.chance(70)) begin
        writes.push_back(env.line_txn(1'b1, line));
        env.host.write(writes[$]);
      end else begin
        env.host.read(env.line_txn(1'b0, line));
      end
    end
    start = cycle;
    while (!env.vif.irq && cycle - start < 20000) @(posedge env.vif.clk);
    if (node) env.expect_fault(ime_pkg::FaultNode, 1, 40'(block >> 3));
    else env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(bad));
    commits = env.nv_store.history.size();

    env.wait_cycles(env.rng.below(40));
    drain(cycles, ok);
    if (!ok) return;
    env.wait_accepted(20000, ok);
    if (!ok) return;
    foreach (writes[i]) check_drain_outcome(writes[i], $sformatf("write around a %s", label));
    void'(env.nv_store.newest(newest));
    if (node) begin
      if (env.nv_store.history.size() != commits || newest.state != ime_pkg::RecOpen) begin
        tb_error($sformatf("drain after a node fault left %s, expected the OPEN record untouched",
                           ime_tb_nv::describe(newest)));
      end
    end else if (newest.state != ime_pkg::RecClosed || newest.root != env.model.fold()) begin
      tb_error($sformatf("drain after a %s left %s, model root %h", label,
                         ime_tb_nv::describe(newest), env.model.fold()));
    end
    if (test_errors != 0) return;

    env.idle_cycles = 256;
    power_cycle();
    env.model.line_expect.delete();
    case (kind)
      0: begin
        boot_recover("boot after a drain locked by a transient tag fault", ok);
        if (!ok) return;
        recovered_traffic();
      end
      1: expect_recovery_fault(ime_pkg::FaultRecovery, 0, 40'(bad),
                               "boot after a drain locked by a bad line");
      default: start_expect_open_lock("boot after a drain locked by a node fault");
    endcase
    ok = test_errors == 0;
  endtask
