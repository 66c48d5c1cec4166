  // Crash sweeps, recovery and re-encryption cases, included in ime_tb_tests

  // Sweep sizes

  // pf_warn_n falls at every cycle of this many cycles of steady mixed traffic
  function longint unsigned sweep_traffic_window();
    return 64;
  endfunction

  // Traffic runs this long before the sweep window opens, so every window sees writes in
  // all their phases
  function longint unsigned sweep_traffic_lead();
    return 300;
  endfunction

  // Both builds sweep every cycle; +sweep_stride sets a coarser stride for a local run
  function longint unsigned sweep_stride();
    longint unsigned stride = 1;
    void'($value$plusargs("sweep_stride=%d", stride));
    if (stride == 0) stride = 1;
    return stride;
  endfunction

  // Each sweep runs as this many cases, top_sweep_<name>_part<k>, so that the parts go to
  // parallel processes. Part k takes every trial whose index modulo the parts is k.
  function int unsigned sweep_parts();
    return 4;
  endfunction

  // Base name and part of a sweep part's case name, or the whole sweep for the base name
  function bit sweep_part_of(string name, output string base, output int unsigned part,
                             output int unsigned parts);
    int unsigned cut = 0;
    base  = name;
    part  = 0;
    parts = 1;
    for (int i = name.len() - 5; i > 0; i--) begin
      if (name.substr(i, i + 4) == "_part") begin
        cut = i;
        break;
      end
    end
    if (cut == 0 || cut + 5 >= name.len()) return 1'b0;
    for (int i = cut + 5; i < name.len(); i++) begin
      if (name[i] < "0" || name[i] > "9") return 1'b0;
    end
    base  = name.substr(0, cut - 1);
    part  = name.substr(cut + 5, name.len() - 1).atoi();
    parts = sweep_parts();
    return part < parts;
  endfunction

  // Cycles a recovery of the configured region may take: the line reads on the bus, the
  // trials and the tree, with room to spare
  function longint unsigned recovery_cycles();
    longint unsigned lines = 64'd1 << (env.region_log2 - 6);
    return 20000 + lines * (2 * BeatsPerLine + 8);
  endfunction

  // Budgets, sized so that a case whose feature is missing ends soon after its first
  // stuck step
  function longint unsigned persist_budget(string name);
    longint unsigned stride = sweep_stride();
    longint unsigned traffic_trials = (sweep_traffic_window() + stride - 1) / stride;
    string base;
    int unsigned part;
    int unsigned parts;
    void'(sweep_part_of(name, base, part, parts));
    case (base)
      "top_sweep_pf_traffic_n1", "top_sweep_pf_traffic_n4", "top_sweep_pf_traffic_n8":
      return (traffic_trials + parts - 1) / parts * 60_000;
      "top_sweep_cut_drain": return (Cfg.drain_bound + 3) * 6000 / stride / parts + 400_000;
      "top_recover_replay_after_reboot", "top_recover_tamper_line",
      "top_recover_tamper_counter", "top_recover_no_trial", "top_recover_root_differs":
      return 160_000;
      "top_recover_tamper_node": return 120_000;
      "top_recover_region_sizes": return 400_000;
      "top_recover_stop_loss": return 8 * 80_000;
      "top_reenc_traffic_full", "top_reenc_traffic_partial", "top_reenc_two_pages_back_to_back",
      "top_reenc_two_pages_at_once", "top_reenc_other_page_miss":
      return 120_000;
      "top_reenc_tamper_line", "top_reenc_major_limit", "top_reenc_read_error": return 60_000;
      "top_reenc_pf_points": return 5 * 90_000;
      "top_reenc_throughput": return 200_000;
      "top_format_refused_after_reset", "top_format_refused_after_boot": return 60_000;
      "top_format_after_reset_generation", "top_format_after_reset_last_generation":
      return 200_000;
      default: return 0;
    endcase
  endfunction

  // Setup

  // Pages 0 to 15 of a 64 KiB region with stop-loss N, then block 1 written so that its
  // stored copy lags its lines by exactly N-1 updates
  task persist_setup(int unsigned stop_loss, output int unsigned lag, output bit ok);
    int unsigned updates;
    env.region_log2 = 16;
    env.stop_loss   = stop_loss;
    boot_pages(0, 16, ok);
    lag = stop_loss - 1;
    if (!ok) return;
    updates = lag + stop_loss * int'(env.rng.below(2));
    for (int unsigned i = 0; i < updates; i++) begin
      env.host.write(env.line_txn(1'b1, line_idx_t'(64 + i)));
    end
    env.wait_idle(20000, ok);
  endtask

  // Full and partial writes and reads over pages 2 to 15 on many IDs
  task queue_mixed_traffic(int unsigned bursts);
    env.id_range = 32;
    for (int unsigned i = 0; i < bursts; i++) begin
      int unsigned pick = int'(env.rng.below(10));
      if (pick < 4) env.host.write(env.line_txn(1'b1, line_idx_t'(env.rng.range(128, 1023))));
      else if (pick < 6) env.host.write(env.random_burst(1'b1, 128, 896, 1'b1));
      else env.host.read(env.random_burst(1'b0, 128, 896, 1'b0));
    end
  endtask

  // Boot and recovery

  // Boot on a CLOSED record: recovery, a CLOSED commit of the same root, RUNNING, and the
  // found counters and the rebuilt tree in memory
  task boot_recover(string when, output bit ok);
    ime_pkg::root_record_t earlier;
    ime_pkg::root_record_t later;
    engine_state_e state;
    logic [31:0] status;
    logic [63:0] expected;
    ok = 1'b0;
    if (!env.nv_store.newest(earlier) || earlier.state != ime_pkg::RecClosed) begin
      tb_error($sformatf("%s: newest record is %s, not CLOSED", when, ime_tb_nv::describe(earlier)
               ));
      return;
    end
    expected = env.model.fold();
    if (earlier.root != expected) begin
      tb_error($sformatf(
               "%s: CLOSED record holds root %h, model root %h", when, earlier.root, expected));
    end
    env.start_engine(state, status, ok, recovery_cycles());
    if (!ok) return;
    if (state != StateRunning || status[StatusLocked]) begin
      tb_error($sformatf("%s: boot ended in %s with STATUS %h", when, state_name(state), status));
      ok = 1'b0;
      return;
    end
    void'(env.nv_store.newest(later));
    if (later.state != ime_pkg::RecClosed || later.seq != earlier.seq + 1 ||
        later.root != earlier.root) begin
      tb_error($sformatf(
               "%s: record after recovery is %s, expected CLOSED seq %0d root %h",
               when,
               ime_tb_nv::describe(
                   later
               ),
               earlier.seq + 1,
               earlier.root
               ));
    end
    env.wait_idle(20000, ok);
    if (!ok) return;
    env.model.check_memory_counters(env.store, 1'b1);
    env.model.check_memory_nodes(env.store);
  endtask

  // After recovery: a write to every line already written and to the lagging block, so a
  // counter found too low repeats an IV, then the usual invariants
  task recovered_traffic();
    bit ok;
    line_idx_t written[$];
    foreach (env.model.lines[line]) begin
      if (env.model.lines[line].versions.size() > 1 && env.model.covers_line(line))
        written.push_back(line);
    end
    foreach (written[i]) begin
      while (env.host.outstanding() >= 32) @(posedge env.vif.clk);
      env.host.write(env.line_txn(1'b1, written[i]));
    end
    env.wait_idle(100000, ok);
    if (!ok) return;
    env.check_invariants();
  endtask

  // A boot that must fail recovery: the fault, LOCKED in STOPPED, no data write and no
  // commit. The next boot must fail the same way
  task expect_recovery_fault(ime_pkg::fault_kind_e kind, int unsigned level, logic [39:0] address,
                             string when);
    for (int attempt = 0; attempt < 2; attempt++) begin
      engine_state_e state;
      logic [31:0] status;
      bit ok;
      int unsigned commits = env.nv_store.history.size();
      longint unsigned data_writes = env.mem.data_writes;
      if (attempt != 0) env.reset_engine();
      env.start_engine(state, status, ok, recovery_cycles());
      if (!ok) return;
      if (state != StateStopped || !status[StatusLocked]) begin
        tb_error($sformatf(
                 "%s (boot %0d): ended in %s with STATUS %h, expected a lock in STOPPED",
                 when,
                 attempt + 1,
                 state_name(
                     state
                 ),
                 status
                 ));
        return;
      end
      env.expect_fault(kind, level, address);
      env.wait_idle(20000, ok);
      if (env.nv_store.history.size() != commits) begin
        tb_error($sformatf(
                 "%s (boot %0d): %0d records committed by a failed recovery",
                 when,
                 attempt + 1,
                 env.nv_store.history.size() - commits
                 ));
      end
      if (env.mem.data_writes != data_writes) begin
        tb_error($sformatf(
                 "%s (boot %0d): recovery wrote %0d data lines",
                 when,
                 attempt + 1,
                 env.mem.data_writes - data_writes
                 ));
      end
      if (test_errors != 0) return;
    end
  endtask

  // Writes over the region, then a drain and a power cut at drain_done, which leaves a
  // CLOSED record for the next boot
  task closed_by_drain(output bit ok);
    longint unsigned cycles;
    queue_mixed_traffic(30);
    env.wait_cycles(400);
    drain(cycles, ok);
    if (!ok) return;
    power_cycle();
  endtask

  // Crash sweeps

  // One trial: steady traffic, pf_warn_n at the given cycle of the window, power cut at
  // drain_done, recovery
  task pf_traffic_trial(int unsigned stop_loss, longint unsigned offset, output bit ok);
    int unsigned lag;
    longint unsigned cycles;
    persist_setup(stop_loss, lag, ok);
    if (!ok) return;
    queue_mixed_traffic(40);
    env.wait_cycles(sweep_traffic_lead() + offset);
    drain(cycles, ok);
    if (!ok) return;
    power_cycle();
    check_block_lag(1, lag);
    boot_recover($sformatf("pf_warn_n at window cycle %0d", offset), ok);
    if (!ok) return;
    recovered_traffic();
  endtask

  task top_sweep_pf_traffic(int unsigned stop_loss, int unsigned part = 0,
                            int unsigned parts = 1);
    longint unsigned window = sweep_traffic_window();
    longint unsigned stride = sweep_stride();
    logic [63:0] seed = env.rng.next64();
    int unsigned trials = 0;
    longint unsigned first = 0;
    void'($value$plusargs("sweep_from=%d", first));
    for (longint unsigned offset = first + part * stride; offset < window;
         offset += stride * parts) begin
      bit ok;
      env.begin_test(seed);
      pf_traffic_trial(stop_loss, offset, ok);
      trials++;
      if (!ok || test_errors != 0) begin
        tb_info($sformatf(
                "sweep stopped at its trial %0d, pf_warn_n at window cycle %0d", trials, offset));
        return;
      end
    end
    tb_info($sformatf(
            "sweep part %0d of %0d, %0d trials, pf_warn_n at cycles %0d to %0d of the window, stride %0d",
            part,
            parts,
            trials,
            first + part * stride,
            window - 1,
            stride * parts
            ));
  endtask

  // One trial: a drain of steady traffic cut at the given cycle, or at drain_done when
  // measuring. Returns the record state the next boot found
  task cut_drain_trial(longint unsigned cut, bit measure, output longint unsigned window,
                       output ime_pkg::rec_state_e found, output bit ok);
    int unsigned lag;
    ime_pkg::root_record_t newest;
    string when = measure ? "cut at drain_done" : $sformatf("cut %0d cycles into the drain", cut);
    found  = ime_pkg::rec_state_e'(8'h0);
    window = 0;
    persist_setup(4, lag, ok);
    if (!ok) return;
    queue_mixed_traffic(12);
    env.wait_cycles(150);
    if (measure) begin
      drain(window, ok);
      if (!ok) return;
    end else begin
      pf_start();
      env.wait_cycles(cut);
    end
    power_cycle();
    check_block_lag(1, lag);
    void'(env.nv_store.newest(newest));
    found = newest.state;
    ime_tb_cover::hit($sformatf("pf_cut_%s", rec_state_name(newest.state)));
    if (newest.state == ime_pkg::RecClosed) begin
      boot_recover(when, ok);
      if (!ok) return;
      recovered_traffic();
    end else if (newest.state == ime_pkg::RecOpen) begin
      start_expect_open_lock(when);
    end else begin
      tb_error($sformatf("%s left %s", when, ime_tb_nv::describe(newest)));
    end
    ok = test_errors == 0;
  endtask

  // Power cut at every cycle of one drain window, from the cut after drain_done down to
  // the cut in the cycle pf_warn_n falls, then a format of the last locked region. Every
  // part measures the window first, and the part that holds the cut at cycle 0 formats.
  task top_sweep_cut_drain(int unsigned part = 0, int unsigned parts = 1);
    logic [63:0] seed = env.rng.next64();
    longint unsigned stride = sweep_stride();
    longint unsigned window;
    longint unsigned unused;
    longint unsigned cut;
    longint unsigned index = 0;
    ime_pkg::rec_state_e found;
    int unsigned trials = 0;
    int unsigned closed = 0;
    int unsigned locked = 0;
    bit ok;

    window = 0;
    if (!$value$plusargs("sweep_from=%d", cut)) begin
      env.begin_test(seed);
      cut_drain_trial(0, 1'b1, window, found, ok);
      trials++;
      if (!ok) return;
      closed++;
      cut = window + 1;
    end
    forever begin
      if (index % parts == part) begin
        env.begin_test(seed);
        cut_drain_trial(cut, 1'b0, unused, found, ok);
        trials++;
        if (found == ime_pkg::RecClosed) closed++;
        if (found == ime_pkg::RecOpen) locked++;
        if (!ok) begin
          tb_info($sformatf(
                  "sweep stopped at its trial %0d, cut %0d cycles into the drain", trials, cut));
          return;
        end
      end
      if (cut == 0) break;
      cut = cut > stride ? cut - stride : 0;
      index++;
    end
    tb_info($sformatf(
            "sweep part %0d of %0d, %0d trials over a drain of %0d cycles, stride %0d: %0d recovered, %0d locked on OPEN",
            part,
            parts,
            trials,
            window,
            stride,
            closed,
            locked
            ));
    if (index % parts != part) return;
    if (found != ime_pkg::RecOpen) begin
      tb_error("a cut in the cycle pf_warn_n fell did not lock on the OPEN record");
      return;
    end

    // The last trial locked; format, boot the new region and keep writing
    format_region(1'b1, ok);
    if (!ok) return;
    env.reset_engine();
    boot_recover("boot of the region formatted after the lock", ok);
    if (!ok) return;
    random_traffic(0, 1024, 40, 70, 20, 16, ok);
    env.check_invariants();
  endtask

  // Recovery cases

  // An old line, its tag and its counter block put back between a drain and the next boot.
  // Every trial matches, so the rebuilt root differs from the record
  task top_recover_replay_after_reboot();
    bit ok;
    int unsigned lag;
    ime_tb_txn txn;
    ime_tb_snapshot old = new();
    line_idx_t line = 64 * 5 + 7;
    persist_setup(4, lag, ok);
    if (!ok) return;
    write_line(line, txn);
    env.wait_idle(20000, ok);
    old.take(env.store, mem_line_t'(line));
    old.take(env.store, node_addr(0, 64'(line >> 6)));
    for (int i = 0; i < 5; i++) write_line(line, txn);
    closed_by_drain(ok);
    if (!ok) return;
    old.restore(env.store);
    expect_recovery_fault(ime_pkg::FaultRoot, TreeLevels + 1, 0, "boot over a replayed line");
  endtask

  // A data bit flipped in a written line while power is off
  task top_recover_tamper_line();
    bit ok;
    int unsigned lag;
    ime_tb_txn txn;
    line_idx_t line = 64 * 9 + 33;
    persist_setup(4, lag, ok);
    if (!ok) return;
    write_line(line, txn);
    closed_by_drain(ok);
    if (!ok) return;
    env.store.flip_data_bit(mem_line_t'(line), int'(env.rng.below(512)));
    expect_recovery_fault(ime_pkg::FaultRecovery, 0, 40'(line), "boot over a tampered line");
  endtask

  // A stored minor moved by 64, more than any N, so its line matches no trial
  task top_recover_tamper_counter();
    bit ok;
    int unsigned lag;
    block_idx_t block = 6;
    int unsigned offset = 20;
    persist_setup(4, lag, ok);
    if (!ok) return;
    closed_by_drain(ok);
    if (!ok) return;
    env.store.flip_data_bit(node_addr(0, 64'(block)), 7 * offset + 6);
    expect_recovery_fault(ime_pkg::FaultRecovery, 0, 40'({block, 6'(offset)}),
                          "boot over a tampered counter block");
  endtask

  // A stored node is never read by recovery. The rebuilt tree replaces it and the region
  // runs
  task top_recover_tamper_node();
    bit ok;
    int unsigned lag;
    persist_setup(4, lag, ok);
    if (!ok) return;
    closed_by_drain(ok);
    if (!ok) return;
    tamper_node(1, 12);
    tamper_node(2, 12);
    boot_recover("boot over tampered nodes", ok);
    if (!ok) return;
    recovered_traffic();
  endtask

  // An old counter block put back after its line was written N+1 times
  task top_recover_no_trial();
    bit ok;
    int unsigned lag;
    ime_tb_txn txn;
    ime_tb_snapshot old = new();
    line_idx_t line = 64 * 7 + 3;
    persist_setup(4, lag, ok);
    if (!ok) return;
    old.take(env.store, node_addr(0, 64'(line >> 6)));
    for (int unsigned i = 0; i < env.stop_loss + 1; i++) write_line(line, txn);
    closed_by_drain(ok);
    if (!ok) return;
    old.restore(env.store);
    expect_recovery_fault(ime_pkg::FaultRecovery, 0, 40'(line), "boot over an old counter block");
  endtask

  // The newest record's root changed in its slot
  task top_recover_root_differs();
    bit ok;
    int unsigned lag;
    ime_pkg::root_record_t newest;
    bit slot;
    int unsigned flip;
    persist_setup(4, lag, ok);
    if (!ok) return;
    closed_by_drain(ok);
    if (!ok) return;
    void'(env.nv_store.newest(newest));
    slot = env.nv_store.newest_slot();
    flip = int'(env.rng.below(64));
    newest.root[flip] = ~newest.root[flip];
    env.nv_store.slot[slot] = newest;
    expect_recovery_fault(ime_pkg::FaultRoot, TreeLevels + 1, 0, "boot with a changed root");
  endtask

  // Drain and recovery of a 64 KiB and a 256 KiB region
  task top_recover_region_sizes();
    int unsigned sizes[2] = '{16, 18};
    foreach (sizes[i]) begin
      bit ok;
      longint unsigned pages = 64'd1 << (sizes[i] - 12);
      if (i != 0) env.begin_test(env.rng.next64());
      env.region_log2 = sizes[i];
      env.stop_loss   = 4;
      boot_pages(0, int'(pages), ok);
      if (!ok) return;
      random_traffic(0, pages * 64, 60, 70, 20, 16, ok);
      queue_mixed_traffic(20);
      env.wait_cycles(200);
      closed_by_drain(ok);
      if (!ok) return;
      boot_recover($sformatf("recovery of a region of 2^%0d bytes", sizes[i]), ok);
      if (!ok) return;
      recovered_traffic();
      if (test_errors != 0) return;
    end
  endtask

  // Drain, cut and recovery with N from 1 to 8, one block exactly N-1 behind each time
  task top_recover_stop_loss();
    for (int unsigned stop_loss = 1; stop_loss <= 8; stop_loss++) begin
      bit ok;
      int unsigned lag;
      if (stop_loss != 1) env.begin_test(env.rng.next64());
      persist_setup(stop_loss, lag, ok);
      if (!ok) return;
      closed_by_drain(ok);
      if (!ok) return;
      check_block_lag(1, lag);
      boot_recover($sformatf("recovery with N = %0d", stop_loss), ok);
      if (!ok) return;
      recovered_traffic();
      if (test_errors != 0) return;
    end
  endtask

  // Re-encryption cases

  // Minors a few writes below the top and majors close to their last value, so one write
  // overflows the hot line of each hot page
  function void near_limit_pages(block_idx_t blocks[$], block_idx_t hot[$], int unsigned hot_line);
    void'(env.build_image(blocks));
    foreach (blocks[i]) begin
      block_idx_t block = blocks[i];
      env.image.first_ctr[block].major = {
        env.image.generation, 33'h1_ffff_ff00 + 33'(env.rng.below(128))
      };
      for (int off = 0; off < 64; off++) begin
        env.image.first_ctr[block].minor[off] = 7'(MinorMax - 16 + int'(env.rng.below(8)));
      end
    end
    foreach (hot[i]) env.image.first_ctr[hot[i]].minor[hot_line] = 7'(MinorMax);
    env.finish_image();
  endfunction

  // Fails the case when two pages are ever re-encrypted at the same time
  task watch_one_page();
    string name = current_test;
    fork
      begin
        while (!test_abort && current_test == name) begin
          if (env.model.reenc.num() > 1) begin
            tb_error("two pages are re-encrypted at the same time");
            break;
          end
          @(posedge env.vif.clk);
        end
      end
    join_none
  endtask

  task wait_reenc_lines(longint unsigned lines, longint unsigned timeout, output bit ok);
    longint unsigned start = cycle;
    ok = 1'b1;
    while (env.model.reenc_lines < lines) begin
      if (cycle - start > timeout) begin
        tb_abort(
            $sformatf(
            "%0d of %0d lines re-encrypted after %0d cycles", env.model.reenc_lines, lines, timeout
            ));
        ok = 1'b0;
        return;
      end
      @(posedge env.vif.clk);
    end
  endtask

  // Reads and writes of the page in flight around its overflow, on many IDs, with every
  // memory channel stalling
  task reenc_traffic(bit partial);
    bit ok;
    block_idx_t blocks[$] = '{2, 3, 4};
    block_idx_t hot[$] = '{3};
    line_idx_t line = 64 * 3 + 9;
    near_limit_pages(blocks, hot, 9);
    env.boot_clean(ok);
    if (!ok) return;
    watch_one_page();
    env.id_range = 32;
    env.mem.set_stalls(40, 40);
    env.mem.jitter = 40;
    env.host.set_stalls(20, 20);
    for (int i = 0; i < 4; i++) begin
      env.host.write(env.line_txn(1'b1, line));
      for (int k = 0; k < 8; k++) begin
        line_idx_t   other = line_idx_t'(64 * 3 + env.rng.below(64));
        int unsigned pick = int'(env.rng.below(10));
        if (pick < 4) env.host.read(env.random_burst(1'b0, other, 1, 1'b0, 1'b1, 1'b0));
        else if (partial && pick < 8)
          env.host.write(env.random_burst(1'b1, other, 1, 1'b1, 1'b1, 1'b0));
        else env.host.write(env.line_txn(1'b1, other));
      end
      env.host.read(env.line_txn(1'b0, line_idx_t'(64 * 2 + env.rng.below(128))));
    end
    env.wait_idle(60000, ok);
    if (!ok) return;
    if (env.model.reenc_pages != 1) begin
      tb_error($sformatf("%0d pages re-encrypted, expected 1", env.model.reenc_pages));
    end
    env.mem.set_stalls(10, 10);
    env.mem.jitter = 0;
    env.check_invariants();
  endtask

  // Two pages overflowing in the same cycle, or the second while the first is re-encrypted
  task reenc_two_pages(bit at_once);
    bit ok;
    block_idx_t blocks[$] = '{3, 5, 6};
    block_idx_t hot[$] = '{3, 5};
    near_limit_pages(blocks, hot, 9);
    env.boot_clean(ok);
    if (!ok) return;
    watch_one_page();
    env.id_range = 32;
    env.host.write(env.line_txn(1'b1, 64 * 3 + 9));
    if (!at_once) begin
      wait_reenc_lines(1, 20000, ok);
      if (!ok) return;
    end
    env.host.write(env.line_txn(1'b1, 64 * 5 + 9));
    for (int k = 0; k < 16; k++) begin
      line_idx_t other = line_idx_t'(64 * (env.rng.chance(50) ? 3 : 5) + env.rng.below(64));
      if (env.rng.chance(50)) env.host.read(env.line_txn(1'b0, other));
      else env.host.write(env.line_txn(1'b1, other));
    end
    env.wait_idle(60000, ok);
    if (!ok) return;
    if (env.model.reenc_pages != 2) begin
      tb_error($sformatf("%0d pages re-encrypted, expected 2", env.model.reenc_pages));
    end
    env.check_invariants();
  endtask

  // Counter misses on other pages while a page is re-encrypted
  task top_reenc_other_page_miss();
    bit ok;
    block_idx_t blocks[$] = '{3, 40, 41, 42};
    block_idx_t hot[$] = '{3};
    ime_tb_txn others[$];
    near_limit_pages(blocks, hot, 9);
    env.boot_clean(ok);
    if (!ok) return;
    env.id_range = 32;
    env.host.write(env.line_txn(1'b1, 64 * 3 + 9));
    wait_reenc_lines(1, 20000, ok);
    if (!ok) return;
    for (int k = 0; k < 8; k++) begin
      ime_tb_txn txn = env.line_txn(k % 2 == 0, line_idx_t'(64 * (40 + k % 3) + 5 * k));
      others.push_back(txn);
      if (txn.write) env.host.write(txn);
      else env.host.read(txn);
    end
    foreach (others[i]) begin
      wait_txn(others[i], 20000, ok);
      if (!ok) return;
    end
    env.wait_idle(60000, ok);
    if (!ok) return;
    if (env.model.reenc_pages != 1) tb_error("the page was not re-encrypted");
    env.check_invariants();
  endtask

  // A bad line in the page fails its check under the old counter during re-encryption, and
  // again on its second read, so the page is given up and no record follows the lock
  task top_reenc_tamper_line();
    bit ok;
    block_idx_t blocks[$] = '{3, 4};
    block_idx_t hot[$] = '{3};
    line_idx_t bad = 64 * 3 + 30;
    longint unsigned lock_at;
    near_limit_pages(blocks, hot, 9);
    env.boot_clean(ok);
    if (!ok) return;
    env.store.flip_data_bit(mem_line_t'(bad), int'(env.rng.below(512)));
    env.model.mode = ExpectEither;
    env.model.skip_limit = 8;
    env.host.write(env.line_txn(1'b1, 64 * 3 + 9));
    begin
      longint unsigned start = cycle;
      while (!env.vif.irq && cycle - start < 20000) @(posedge env.vif.clk);
    end
    lock_at = cycle;
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(bad));
    env.wait_idle(20000, ok);
    env.expect_locked_traffic(64 * 3, 128, 10);
    env.wait_cycles(Cfg.drain_bound + env.idle_cycles + 1000);
    check_no_record_since(lock_at, "after the page was given up");
  endtask

  // Memory answers the re-encryption's reads of one line with an error: a data-tag fault on
  // that line, a lock, the overflowing write refused, the block not committed, and no record
  // after the lock, because the line's second read fails too and the page is given up
  task top_reenc_read_error();
    bit ok;
    block_idx_t blocks[$] = '{3, 4};
    block_idx_t hot[$] = '{3};
    line_idx_t bad = line_idx_t'(64 * 3 + 10 + env.rng.below(54));
    ime_tb_txn txn;
    line_t value;
    tag_t user;
    ime_pkg::ctr_block_t stored;
    longint unsigned lock_at;
    near_limit_pages(blocks, hot, 9);
    env.boot_clean(ok);
    if (!ok) return;
    env.mem.read_error_lines[mem_line_t'(bad)] = ime_pkg::AxiSlverr;
    env.model.mode = ExpectEither;
    env.model.skip_limit = 8;
    txn = env.line_txn(1'b1, 64 * 3 + 9);
    env.host.write(txn);
    begin
      longint unsigned start = cycle;
      while (!env.vif.irq && cycle - start < 20000) @(posedge env.vif.clk);
    end
    lock_at = cycle;
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(bad));
    wait_txn(txn, 20000, ok);
    if (!ok) return;
    if (txn.bresp != ime_pkg::AxiSlverr) begin
      tb_error($sformatf("the write that overflowed got %s after the lock", resp_name(txn.bresp)));
    end
    env.wait_idle(20000, ok);
    void'(env.store.read(node_addr(0, 3), value, user));
    stored = ime_pkg::ctr_block_t'(value);
    if (stored.major != env.model.ctr[3].major) begin
      tb_error($sformatf(
               "counter block of the page stored with major %h after the lock, expected %h",
               stored.major,
               env.model.ctr[3].major
               ));
    end
    env.mem.read_error_lines.delete();
    env.expect_locked_traffic(64 * 3, 128, 10);
    env.wait_cycles(Cfg.drain_bound + env.idle_cycles + 1000);
    check_no_record_since(lock_at, "after the page was given up");
  endtask

  // An overflow with the major's low 33 bits all set: a counter fault, a lock, and neither
  // the page nor its block written
  task top_reenc_major_limit();
    bit ok;
    block_idx_t blocks[$] = '{3, 4};
    block_idx_t hot[$] = '{3};
    line_idx_t line = 64 * 3 + 9;
    ime_tb_txn txn;
    line_t block_before;
    line_t block_after;
    tag_t user;
    longint unsigned data_writes;
    void'(env.build_image(blocks));
    env.image.first_ctr[3].major = {env.image.generation, 33'h1_ffff_ffff};
    env.image.first_ctr[3].minor[9] = 7'(MinorMax);
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;
    read_line(line, txn);
    void'(env.store.read(node_addr(0, 3), block_before, user));
    data_writes = env.mem.data_writes;
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    txn = env.line_txn(1'b1, line);
    env.host.write(txn);
    wait_txn(txn, 20000, ok);
    if (!ok) return;
    env.expect_fault(ime_pkg::FaultCounter, 0, 40'(3));
    env.wait_idle(20000, ok);
    void'(env.store.read(node_addr(0, 3), block_after, user));
    if (env.mem.data_writes != data_writes) begin
      tb_error($sformatf(
               "%0d data lines written after the major reached its last value",
               env.mem.data_writes - data_writes
               ));
    end
    if (block_after != block_before) tb_error("the counter block of the page was written");
    env.expect_locked_traffic(64 * 3, 128, 10);
  endtask

  // pf_warn_n before the hand-off, after 1, 32 and 63 moved lines and after the page:
  // the drain finishes the page, commits, and recovery finds every line
  task top_reenc_pf_points();
    longint unsigned points[5] = '{0, 1, 32, 63, 64};
    foreach (points[p]) begin
      bit ok;
      longint unsigned cycles;
      block_idx_t blocks[$] = '{2, 3, 4, 5};
      block_idx_t hot[$] = '{3};
      ime_tb_txn txn;
      if (p != 0) env.begin_test(env.rng.next64());
      env.region_log2 = 16;
      void'(env.build_image(blocks));
      for (block_idx_t b = 0; b < 16; b++) env.image.add_block(b);
      env.image.first_ctr[3].major = {env.image.generation, 33'h1_ffff_fff0};
      env.image.first_ctr[3].minor[9] = 7'(MinorMax);
      env.finish_image();
      env.boot_clean(ok);
      if (!ok) return;
      env.id_range = 32;
      txn = env.line_txn(1'b1, 64 * 3 + 9);
      env.host.write(txn);
      for (int k = 0; k < 6; k++) env.host.write(env.line_txn(1'b1, 64 * 3 + 20 + k));
      for (int k = 0; k < 6; k++) env.host.write(env.line_txn(1'b1, 64 * 4 + 3 * k));
      if (points[p] == 0) begin
        while (!txn.addr_done) @(posedge env.vif.clk);
        env.wait_cycles(16);
      end else begin
        wait_reenc_lines(points[p], 20000, ok);
        if (!ok) return;
      end
      drain(cycles, ok);
      if (!ok) return;
      env.wait_accepted(20000, ok);
      if (!ok) return;
      if (env.model.reenc.num() != 0) begin
        tb_error($sformatf("drain after %0d moved lines left a page half re-encrypted", points[p]));
      end
      check_drain_record();
      power_cycle();
      boot_recover($sformatf("recovery after pf_warn_n at %0d moved lines", points[p]), ok);
      if (!ok) return;
      recovered_traffic();
      if (test_errors != 0) return;
    end
  endtask

  // Reads of other pages during a re-encryption keep at least three quarters of their rate
  // without one. The stream is set by the AES pipelines, five blocks a line, and
  // re-encryption wins at most one grant in four while the reads request.
  task top_reenc_throughput();
    bit ok;
    int unsigned pages = BuildName == "large" ? 32 : 16;
    block_idx_t blocks[$];
    block_idx_t hot[$] = '{3};
    line_idx_t lines[$];
    ime_tb_txn stream[$];
    real baseline;
    real during;
    longint unsigned first;
    longint unsigned last;
    longint unsigned reenc_start = 0;
    longint unsigned reenc_end = 0;
    longint unsigned window_end;
    int unsigned in_window = 0;
    blocks.push_back(3);
    for (int unsigned i = 0; i < pages; i++) blocks.push_back(block_idx_t'(16 + i));
    near_limit_pages(blocks, hot, 9);
    env.boot_clean(ok);
    if (!ok) return;
    quiet_knobs();
    env.id_range = 128;
    for (int unsigned i = 0; i < pages; i++) lines.push_back(line_idx_t'(64 * (16 + i)));
    warm_lines(lines, 1'b0);

    // Undisturbed stream
    for (int unsigned i = 0; i < pages * 64; i++) begin
      ime_tb_txn txn = env.line_txn(1'b0, line_idx_t'(64 * 16 + i));
      stream.push_back(txn);
      env.host.read(txn);
    end
    env.wait_idle(200000, ok);
    if (!ok) return;
    first = stream[0].cycle_queued;
    last  = stream[$].cycle_done;
    foreach (stream[i]) if (stream[i].cycle_done > last) last = stream[i].cycle_done;
    baseline = real'(stream.size()) / real'(last - first);

    // The same stream with the overflow issued first. The re-encryption runs from its first
    // line read to the write of its last line.
    stream.delete();
    first = cycle;
    env.mem.track_reads = 1'b1;
    env.host.write(env.line_txn(1'b1, 64 * 3 + 9));
    for (int unsigned i = 0; i < pages * 64; i++) begin
      ime_tb_txn txn = env.line_txn(1'b0, line_idx_t'(64 * 16 + i));
      stream.push_back(txn);
      env.host.read(txn);
    end
    while (!env.host.idle() || !env.mem.idle() || reenc_end == 0) begin
      if (reenc_start == 0) begin
        for (int unsigned l = 0; l < 64; l++) begin
          if (env.mem.first_read.exists(mem_line_t'(64 * 3 + l))) reenc_start = cycle;
        end
      end
      if (reenc_end == 0 && env.model.reenc_pages != 0) reenc_end = cycle;
      if (reenc_start == 0 && cycle - first > 30000) break;
      if (cycle - first > 150000) break;
      @(posedge env.vif.clk);
    end
    if (reenc_start == 0 || reenc_end == 0) begin
      tb_error("the page was not re-encrypted");
      return;
    end
    last = 0;
    foreach (stream[i])
      if (stream[i].done && stream[i].cycle_done > last) last = stream[i].cycle_done;
    window_end = last < reenc_end ? last : reenc_end;
    foreach (stream[i]) begin
      longint unsigned done = stream[i].cycle_done;
      if (stream[i].done && done >= reenc_start && done <= window_end) in_window++;
    end
    if (window_end <= reenc_start + 64) begin
      tb_error($sformatf(
               "the stream did not overlap the re-encryption (%0d to %0d)", reenc_start, reenc_end
               ));
      return;
    end
    during = real'(in_window) / real'(window_end - reenc_start);
    $display(
        "MEASURED test-top-%s reenc_other_pages %0.3f lines a cycle during re-encryption, %0.3f without, %0.3f of it (%0d cycles of re-encryption)",
        BuildName, during, baseline, during / baseline, reenc_end - reenc_start);
    if (during < 0.75 * baseline) begin
      tb_error($sformatf(
               "other pages fell to %0.3f lines a cycle during re-encryption, under three quarters of %0.3f",
               during,
               baseline
               ));
    end
    env.check_invariants();
  endtask

  // Format and its generation

  // Keys and registers after a reset, with no START
  task keys_and_registers(output bit ok);
    env.load_keys(ok);
    if (!ok) return;
    env.wait_status_bit(StatusKeysReady, 1'b1, 4000, ok);
    if (!ok) begin
      tb_error("STATUS.KEYS_READY did not rise after both keys were loaded");
      return;
    end
    env.configure();
  endtask

  // A refused FORMAT reads the slots at most once, writes nothing and ends in STOPPED
  task expect_format_refused(string label, bit slots_read, logic [15:0] generation,
                             bit need_format);
    longint unsigned nv_reads = env.nv.reads;
    longint unsigned nv_writes = env.nv.writes;
    longint unsigned mem_before = env.mem.data_reads + env.mem.data_writes + env.mem.meta_reads +
        env.mem.meta_writes;
    bit seen_formatting = 1'b0;
    logic [31:0] status;
    logic [31:0] irq;
    logic [31:0] value;
    longint unsigned start;
    string reads_seen = "";
    bit watching = 1'b1;
    logic [1:0] first_slots = 2'b11;

    env.mem.require_quiet = 1'b1;
    env.read_reg(RegStatus, status);
    if (status[StatusCmdRefused]) tb_error($sformatf("%s: CMD_REFUSED already set", label));
    env.write_reg(RegIrqStatus, IrqCmdRefused);
    fork
      begin
        longint unsigned count = env.nv.reads;
        while (watching) begin
          @(posedge env.vif.clk);
          if (env.nv.reads != count && env.nv.reads - nv_reads <= 2)
            first_slots = {first_slots[0], env.nv.read_slot};
          if (env.nv.reads != count) reads_seen = {reads_seen, $sformatf(" slot %0d at %0d",
                                                                     env.nv.read_slot, cycle)};
          count = env.nv.reads;
        end
      end
    join_none
    env.write_reg(RegCtrl, CtrlFormat);
    start = cycle;
    do begin
      env.read_reg(RegStatus, status);
      if (status[3:0] == StateFormatting) seen_formatting = 1'b1;
    end while (cycle - start < 3000 && !(status[3:0] == StateStopped && status[StatusCmdRefused]));
    env.wait_cycles(2000);
    watching = 1'b0;

    env.read_reg(RegStatus, status);
    env.read_reg(RegIrqStatus, irq);
    if (status[3:0] != StateStopped || status[StatusLocked] || status[StatusNeedFormat] !=
        need_format) begin
      tb_error($sformatf("%s: STATUS %h, expected STOPPED, not LOCKED, NEED_FORMAT %0d", label,
                         status, need_format));
    end
    if (!status[StatusCmdRefused] || (irq & IrqCmdRefused) == 0) begin
      tb_error($sformatf("%s: not refused, STATUS %h IRQ_STATUS %h", label, status, irq));
    end
    if (!env.vif.irq) tb_error($sformatf("%s: irq_o low with CMD_REFUSED enabled", label));
    if (env.nv.writes != nv_writes) begin
      tb_error($sformatf("%s: %0d commits after the refused FORMAT", label,
                         env.nv.writes - nv_writes));
    end
    if (slots_read && (env.nv.reads - nv_reads < 2 || env.nv.reads - nv_reads > 6 ||
                       first_slots != 2'b01)) begin
      tb_error($sformatf("%s: %0d record reads, expected slot 0 and then slot 1:%s", label,
                         env.nv.reads - nv_reads, reads_seen));
    end
    if (!slots_read && env.nv.reads != nv_reads) begin
      tb_error($sformatf("%s: %0d record reads after a boot had read the slots", label,
                         env.nv.reads - nv_reads));
    end
    if (env.mem.data_reads + env.mem.data_writes + env.mem.meta_reads + env.mem.meta_writes !=
        mem_before) begin
      tb_error($sformatf("%s: memory accessed after the refused FORMAT", label));
    end
    env.read_reg(RegGeneration, value);
    if (value[15:0] != generation) begin
      tb_error($sformatf("%s: GENERATION %h, expected %h", label, value[15:0], generation));
    end
    if (slots_read) $display("%s: STATE FORMATTING seen while the slots were read: %0d", label,
                             seen_formatting);
    env.write_reg(RegIrqStatus, IrqCmdRefused);
  endtask

  // Pages at generation 0xFFFF under a CLEAN record, with an older record at 0xFFFE
  function void last_generation_image(ime_pkg::rec_state_e state);
    block_idx_t blocks[$];
    ime_pkg::root_record_t older;
    logic [31:0] seq = 32'(env.rng.range(2, 1000));
    bit slot = env.rng.chance(50);
    for (int unsigned b = 0; b < 4; b++) blocks.push_back(block_idx_t'(b));
    void'(env.build_image(blocks, 16'hffff));
    env.finish_image();
    env.nv_store.slot[slot] = env.image.record(seq, state);
    older = env.image.record(seq - 1, ime_pkg::RecClosed);
    older.generation = 16'hfffe;
    older.root = env.rng.next64();
    env.nv_store.slot[!slot] = older;
  endfunction

  // FORMAT right after reset, before any START, at generation 0xFFFF
  task top_format_refused_after_reset();
    bit ok;
    env.region_log2 = 16;
    last_generation_image(ime_pkg::RecClean);
    env.reset_engine();
    keys_and_registers(ok);
    if (!ok) return;
    expect_format_refused("FORMAT after reset at generation 0xFFFF", 1'b1, 16'hffff, 1'b0);

    // The region is untouched and boots
    start_expect_running("boot after the refused FORMAT", ok);
    if (!ok) return;
    random_traffic(0, 256, 40, 60, 10, 16, ok);
    if (!ok) return;
    env.check_invariants();
  endtask

  // FORMAT after a boot has read a FORMATTING record at generation 0xFFFF
  task top_format_refused_after_boot();
    bit ok;
    engine_state_e state;
    logic [31:0] status;
    env.region_log2 = 16;
    last_generation_image(ime_pkg::RecFormatting);
    env.reset_engine();
    env.start_engine(state, status, ok);
    if (!ok) return;
    if (state != StateStopped || !status[StatusNeedFormat] || status[StatusLocked]) begin
      tb_error($sformatf("boot on a FORMATTING record ended in %s with STATUS %h",
                         state_name(state), status));
      return;
    end
    expect_format_refused("FORMAT after a boot at generation 0xFFFF", 1'b0, 16'hffff, 1'b1);
  endtask

  // FORMAT right after reset over a region whose newest record has the given generation,
  // then traffic, a quiet commit, and a second FORMAT after reset
  task format_after_reset_twice(logic [15:0] generation, output bit ok);
    block_idx_t blocks[$];
    ime_pkg::root_record_t newest;
    for (int unsigned b = 0; b < 16; b++) blocks.push_back(block_idx_t'(b));
    void'(env.build_image(blocks, generation));
    env.finish_image();
    env.write_clean_record();
    env.reset_engine();
    keys_and_registers(ok);
    if (!ok) return;
    format_region(1'b0, ok);
    if (!ok) return;
    void'(env.nv_store.newest(newest));
    if (newest.generation != generation + 16'd1) begin
      tb_error($sformatf("format after reset at generation %h gave %h", generation,
                         newest.generation));
      ok = 1'b0;
      return;
    end
    random_traffic(0, 1024, 60, 80, 10, 16, ok);
    if (!ok) return;
    env.wait_idle_commit(ok);
    if (!ok) return;
    env.reset_engine();
    keys_and_registers(ok);
  endtask

  // Ordinary generation: both formats go ahead, and no IV repeats across them
  task top_format_after_reset_generation();
    bit ok;
    logic [15:0] generation = 16'(env.rng.range(2, 16'hfff0));
    ime_pkg::root_record_t newest;
    env.region_log2 = 16;
    format_after_reset_twice(generation, ok);
    if (!ok) return;
    format_region(1'b0, ok);
    if (!ok) return;
    void'(env.nv_store.newest(newest));
    if (newest.generation != generation + 16'd2) begin
      tb_error($sformatf("second format gave generation %h, expected %h", newest.generation,
                         generation + 16'd2));
    end
    random_traffic(0, 1024, 60, 80, 10, 16, ok);
    env.check_invariants();
  endtask

  // Generation 0xFFFE: the first format reaches 0xFFFF, the second is refused, and the
  // region recovers from its CLOSED record
  task top_format_after_reset_last_generation();
    bit ok;
    env.region_log2 = 16;
    format_after_reset_twice(16'hfffe, ok);
    if (!ok) return;
    expect_format_refused("second FORMAT after reset at generation 0xFFFF", 1'b1, 16'hffff,
                          1'b0);
    start_expect_running("recovery after the refused FORMAT", ok);
    if (!ok) return;
    random_traffic(0, 1024, 40, 60, 10, 16, ok);
    env.check_invariants();
  endtask
