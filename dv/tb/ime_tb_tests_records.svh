  // Idle and lock commits, shutdowns that meet a lock, the fault log's lowest level and
  // CONFIG_ERR beside refused STARTs, included in ime_tb_tests

  function longint unsigned records_budget(string name);
    case (name)
      "top_idle_commit_reads", "top_lock_record_prompt": return 40_000;
      "top_shutdown_meta_error": return 30_000;
      "top_shutdown_tag_lock", "top_fault_lowest_level": return 80_000;
      "top_config_err_keys": return 10_000;
      "top_config_err_boot_region": return 20_000;
      default: return 0;
    endcase
  endfunction

  // The bench sees the last chain end when ROOT reaches the model's root. The specification
  // counts 20 cycles for a commit in the drain bound (the record port takes a write within
  // 16 cycles, and 4 for the step). The slack rounds that up for the registered cycles
  // between a chain's end and the idle count.
  localparam longint unsigned IdleCommitSlack = 32;

  bit reads_on;
  longint unsigned read_depth_sum;
  longint unsigned read_depth_cycles;

  // Reads of the given lines, the given number outstanding, until reads_on falls
  task keep_reads(line_idx_t lines[$], int unsigned depth);
    read_depth_sum = 0;
    read_depth_cycles = 0;
    while (reads_on) begin
      while (reads_on && env.host.reads.size() + env.host.ar_queue.size() +
             int'(env.host.ar_current != null) < depth) begin
        env.host.read(env.line_txn(1'b0, lines[env.rng.below(lines.size())]));
      end
      @(posedge env.vif.clk);
      read_depth_sum += env.host.reads.size();
      read_depth_cycles++;
    end
  endtask

  function void distinct_pages(int unsigned count, int unsigned pages, ref block_idx_t out[$]);
    bit used[block_idx_t];
    while (out.size() < count) begin
      block_idx_t page = block_idx_t'(env.rng.below(pages));
      if (used.exists(page)) continue;
      used[page] = 1'b1;
      out.push_back(page);
    end
  endfunction

  // Idle commit while reads go on

  // Four writes to four pages, every B taken, then reads on counter hits with six
  // outstanding at all times. Reads are not live, so the CLOSED record follows
  // IDLE_CYCLES after the last chain ends. A reset at that point recovers.
  task top_idle_commit_reads();
    bit ok;
    block_idx_t pages[$];
    line_idx_t lines[$];
    ime_tb_txn writes[$];
    ime_pkg::root_record_t newest;
    ime_pkg::root_record_t record;
    logic [63:0] root;
    logic [63:0] expected;
    longint unsigned last_b = 0;
    longint unsigned chains_done = 0;
    longint unsigned quiet;
    longint unsigned commit_at = 0;
    int unsigned commits;
    env.region_log2 = 16;
    env.idle_cycles = int'(env.rng.range(100, 500));
    boot_pages(0, 16, ok);
    if (!ok) return;
    quiet_knobs();
    env.mem.latency = 40;
    env.mem.jitter  = 20;
    env.id_range = 32;
    distinct_pages(4, 16, pages);
    foreach (pages[i]) begin
      writes.push_back(env.line_txn(1'b1, {pages[i], 6'(env.rng.below(64))}));
      env.host.write(writes[$]);
    end
    foreach (writes[i]) begin
      wait_txn(writes[i], 20000, ok);
      if (!ok) return;
      if (writes[i].cycle_done > last_b) last_b = writes[i].cycle_done;
    end
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecOpen) begin
      tb_error($sformatf("newest record after the writes is %s, expected OPEN",
                         ime_tb_nv::describe(newest)));
    end
    commits = env.nv_store.history.size();

    foreach (pages[i]) for (int off = 0; off < 64; off++) lines.push_back({pages[i], 6'(off)});
    reads_on = 1'b1;
    fork
      keep_reads(lines, 6);
    join_none
    expected = env.model.fold();
    while (commit_at == 0 && cycle - last_b < longint'(env.idle_cycles) + 20000) begin
      if (chains_done == 0) begin
        env.read_root(root);
        if (root == expected) chains_done = cycle;
      end else begin
        env.wait_cycles(4);
      end
      if (env.nv_store.history.size() > commits) begin
        commit_at = env.nv_store.history_cycle[commits];
        record = env.nv_store.history[commits];
      end
    end
    reads_on = 1'b0;
    quiet = chains_done > last_b ? chains_done : last_b;
    tb_info($sformatf(
            "IDLE_CYCLES %0d, last B at %0d, root settled at %0d, first commit at %0d, %0.1f reads taken by the engine on average",
            env.idle_cycles, last_b, chains_done, commit_at,
            read_depth_cycles == 0 ? 0.0 : real'(read_depth_sum) / real'(read_depth_cycles)));
    if (chains_done == 0) begin
      tb_error($sformatf("ROOT never reached the model's root %h after the four writes", expected));
      return;
    end
    if (commit_at == 0) begin
      tb_error($sformatf(
               "no record within %0d cycles of the last write's B while reads on counter hits went on (IDLE_CYCLES %0d, chains ended at cycle %0d)",
               cycle - last_b, env.idle_cycles, chains_done));
      return;
    end
    if (record.state != ime_pkg::RecClosed || record.root != expected) begin
      tb_error($sformatf("first commit after the writes is %s, expected CLOSED with root %h",
                         ime_tb_nv::describe(record), expected));
    end
    if (commit_at > quiet + env.idle_cycles + IdleCommitSlack) begin
      tb_error($sformatf(
               "CLOSED record %0d cycles after the last write and chain ended, IDLE_CYCLES %0d plus %0d",
               commit_at - quiet, env.idle_cycles, IdleCommitSlack));
    end
    if (commit_at + 2 < env.mem.data_write_done + env.idle_cycles) begin
      tb_error($sformatf("CLOSED record %0d cycles after the last data write's memory B, IDLE_CYCLES %0d",
                         commit_at - env.mem.data_write_done, env.idle_cycles));
    end
    if (test_errors != 0) return;

    // Reset at the quiet point with reads still in flight
    env.reset_engine();
    boot_recover("boot after a reset at the quiet point", ok);
    if (!ok) return;
    foreach (lines[i]) begin
      while (env.host.outstanding() >= 32) @(posedge env.vif.clk);
      env.host.read(env.line_txn(1'b0, lines[i]));
    end
    env.wait_idle(50000, ok);
    if (!ok) return;
    env.check_invariants();
  endtask

  // The lock's record

  // With IDLE_CYCLES at 0x7FFF_FFFF a read whose data is flipped on the bus locks the
  // region. Every chain passes, so the lock's CLOSED record follows once they have ended,
  // well inside the drain bound, which covers every live chain's end and a commit. A reset
  // then recovers every line.
  task top_lock_record_prompt();
    bit ok;
    ime_tb_txn txn;
    ime_pkg::root_record_t newest;
    line_idx_t written[$];
    line_idx_t line;
    longint unsigned locked_at;
    longint unsigned commit_at = 0;
    int unsigned commits;
    env.region_log2 = 16;
    env.idle_cycles = 32'h7fff_ffff;
    boot_pages(0, 16, ok);
    if (!ok) return;
    random_traffic(0, 1024, 80, 60, 10, 16, ok);
    if (!ok) return;
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecOpen) begin
      tb_error($sformatf("newest record after the writes is %s, expected OPEN",
                         ime_tb_nv::describe(newest)));
      return;
    end
    foreach (env.model.lines[l]) begin
      if (env.model.lines[l].versions.size() > 1 && env.model.covers_line(l)) written.push_back(l);
    end
    if (written.size() == 0) begin
      tb_error("the traffic wrote no line");
      return;
    end
    line = written[env.rng.below(written.size())];

    // Memory within 128 cycles from here, as the drain bound assumes
    env.mem.set_stalls(0, 0);
    env.mem.latency = 64;
    env.mem.reorder = 1'b0;
    env.mem.flip_data_once[mem_line_t'(line)] = int'(env.rng.below(512));
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    commits = env.nv_store.history.size();
    read_line(line, txn);
    if (!txn.done) return;
    locked_at = txn.cycle_done;
    env.model.line_expect.delete();
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(line));
    while (commit_at == 0 && cycle - locked_at <= Cfg.drain_bound) begin
      if (env.nv_store.history.size() > commits) commit_at = env.nv_store.history_cycle[commits];
      else env.wait_cycles(8);
    end
    void'(env.nv_store.newest(newest));
    if (commit_at == 0) begin
      tb_error($sformatf(
               "no record within %0d cycles of the data-tag lock (IDLE_CYCLES 0x7FFF_FFFF), newest %s",
               Cfg.drain_bound, ime_tb_nv::describe(newest)));
      return;
    end
    tb_info($sformatf("lock's record %0d cycles after the failed read's last R beat",
                      longint'(commit_at) - longint'(locked_at)));
    if (newest.state != ime_pkg::RecClosed || newest.root != env.model.fold()) begin
      tb_error($sformatf("record after the data-tag lock: %s, expected CLOSED with root %h",
                         ime_tb_nv::describe(newest), env.model.fold()));
      return;
    end

    env.idle_cycles = 256;
    env.reset_engine();
    boot_recover("boot after the lock's record", ok);
    if (!ok) return;
    recovered_traffic();
  endtask

  // Shutdowns that meet a lock

  // STOP_LOSS 8 and three writes to each of six pages leave their counter blocks dirty. The
  // shutdown's write-back of one of them is answered SLVERR, which locks with FaultCounter.
  // Nothing is committed from then on, the engine halts, and the CLOSED record of the idle
  // commit before the shutdown leads the next boot into recovery.
  task top_shutdown_meta_error();
    bit ok;
    block_idx_t pages[$];
    block_idx_t failed;
    mem_line_t failed_addr;
    int unsigned commits;
    longint unsigned failed_at;
    env.region_log2 = 16;
    env.stop_loss = 8;
    boot_pages(0, 16, ok);
    if (!ok) return;
    env.id_range = 32;
    distinct_pages(6, 16, pages);
    foreach (pages[i]) begin
      for (int n = 0; n < 3; n++) env.host.write(env.line_txn(1'b1, {pages[i], 6'(env.rng.below(64))}));
    end
    env.wait_idle(50000, ok);
    if (!ok) return;
    env.wait_idle_commit(ok);
    if (!ok) return;

    failed = pages[env.rng.below(pages.size())];
    failed_addr = node_addr(0, 64'(failed));
    env.mem.write_error_lines[failed_addr] = ime_pkg::AxiSlverr;
    commits = env.nv_store.history.size();
    env.write_reg(RegCtrl, CtrlShutdown);
    wait_drain_done(60_000, ok);
    env.wait_accepted(20000, ok);
    if (!env.mem.write_error_done.exists(failed_addr)) begin
      tb_error($sformatf("the shutdown never wrote back dirty counter block %h", failed));
      return;
    end
    failed_at = env.mem.write_error_done[failed_addr];
    env.expect_fault(ime_pkg::FaultCounter, 0, 40'(failed));
    for (int i = commits; i < env.nv_store.history.size(); i++) begin
      if (env.nv_store.history_cycle[i] > failed_at || env.nv_store.history[i].state == ime_pkg::RecClean) begin
        tb_error($sformatf(
                 "record %s committed %0d cycles after memory answered SLVERR to the write-back of counter block %h",
                 ime_tb_nv::describe(env.nv_store.history[i]),
                 longint'(env.nv_store.history_cycle[i]) - longint'(failed_at), failed));
      end
    end
    if (test_errors != 0) return;

    env.mem.write_error_lines.delete();
    env.reset_engine();
    boot_recover("boot after the failed write-back", ok);
    if (!ok) return;
    recovered_traffic();
  endtask

  // A data tag fails during a shutdown. In the first round a partial write's AW is taken
  // before SHUTDOWN and its W beats after it, so its read, whose tag is flipped on the bus,
  // locks while the shutdown waits for the host. In the second round memory holds back a
  // read taken before SHUTDOWN and answers it, tag flipped, once the first write-back is
  // issued, or after a while if the shutdown waits for the read. A read in flight may be
  // refused without its check, and then the shutdown ends with CLEAN as usual.
  task top_shutdown_tag_lock();
    for (int unsigned round = 0; round < 2; round++) begin
      bit ok;
      if (round != 0) begin
        env.reset_engine();
        env.begin_test(env.rng.next64());
      end
      shutdown_tag_lock_round(round == 0, ok);
      if (test_abort) return;
    end
  endtask

  // A round's outcome, so that the second round runs whatever the first showed
  task shutdown_tag_lock_round(bit hold_w, output bit ok);
    int unsigned errors = test_errors;
    line_idx_t bad;
    ime_tb_txn txn;
    ime_pkg::root_record_t newest;
    int unsigned commits;
    longint unsigned start;
    longint unsigned meta_before;
    logic [31:0] status;
    logic [31:0] info;
    bit locked;
    string label = hold_w ? "partial write in the shutdown" : "read in flight at the shutdown";
    env.region_log2 = 16;
    env.stop_loss = 8;
    boot_pages(0, 16, ok);
    if (!ok) return;
    env.id_range = 32;
    for (int p = 0; p < 16; p++) begin
      for (int n = 0; n < 3; n++) env.host.write(env.line_txn(1'b1, {block_idx_t'(p), 6'(env.rng.below(64))}));
    end
    env.wait_idle(50000, ok);
    if (!ok) return;
    bad = line_idx_t'(64 * env.rng.below(16) + env.rng.below(64));
    env.mem.flip_tag_once[mem_line_t'(bad)] = 1'b1;
    env.model.line_expect[bad] = ime_pkg::AxiSlverr;

    if (hold_w) begin
      txn = new(1'b1, 8'(env.rng.below(env.id_range)), addr_t'({bad, 6'h0} + 8 * env.rng.below(8)),
                0, 3, ime_pkg::AxiBurstIncr);
      txn.fill_write(env.rng, 1'b0);
      txn.w_hold_at = 0;
      env.host.write(txn);
    end else begin
      txn = env.line_txn(1'b0, bad);
      env.mem.extra_latency[mem_line_t'(bad)] = 100_000;
      env.host.read(txn);
    end
    start = cycle;
    while (!txn.addr_done && cycle - start < 2000) @(posedge env.vif.clk);
    if (!hold_w) begin
      while (!env.mem.data_reads_out.exists(mem_line_t'(bad)) && cycle - start < 2000)
        @(posedge env.vif.clk);
    end
    if (!txn.addr_done || (!hold_w && !env.mem.data_reads_out.exists(mem_line_t'(bad)))) begin
      tb_abort($sformatf("%s: %s not taken by the engine or not issued to memory", label,
                         txn.describe()));
      ok = 1'b0;
      return;
    end

    commits = env.nv_store.history.size();
    meta_before = env.mem.meta_writes;
    env.write_reg(RegCtrl, CtrlShutdown);
    env.read_reg(RegStatus, status);
    if (status[3:0] != StateShuttingDown) begin
      tb_error($sformatf("%s: STATUS %h after SHUTDOWN, expected SHUTTING_DOWN", label, status));
    end
    if (hold_w) begin
      txn.w_hold_at = 32'hffff_ffff;
    end else begin
      start = cycle;
      while (env.mem.meta_writes == meta_before && cycle - start < 3000) @(posedge env.vif.clk);
      tb_info($sformatf("%s: %0d write-backs issued when the read is answered", label,
                        env.mem.meta_writes - meta_before));
      env.mem.answer_within(2);
    end
    wait_txn(txn, 20000, ok);
    if (!ok) return;
    env.read_reg(RegFaultInfo, info);
    locked = info[3:0] == ime_pkg::FaultDataTag;
    if (hold_w && !locked) begin
      tb_error($sformatf("%s: FAULT_INFO %h after the partial write's read, expected FaultDataTag",
                         label, info));
    end
    if (locked) env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(bad));
    else tb_info($sformatf("%s: the read was refused without its check", label));
    wait_drain_done(60_000, ok);
    env.wait_accepted(20000, ok);

    void'(env.nv_store.newest(newest));
    if (locked) begin
      for (int i = commits; i < env.nv_store.history.size(); i++) begin
        if (env.nv_store.history[i].state == ime_pkg::RecClean) begin
          tb_error($sformatf("%s: CLEAN record committed after a data-tag lock in the shutdown, %s",
                             label, ime_tb_nv::describe(env.nv_store.history[i])));
        end
      end
      if (newest.state != ime_pkg::RecClosed || newest.root != env.model.fold()) begin
        tb_error($sformatf("%s: record after the lock in the shutdown is %s, expected CLOSED with root %h",
                           label, ime_tb_nv::describe(newest), env.model.fold()));
      end
    end else if (newest.state != ime_pkg::RecClean || newest.root != env.model.fold()) begin
      tb_error($sformatf("%s: record after the shutdown is %s, expected CLEAN with root %h", label,
                         ime_tb_nv::describe(newest), env.model.fold()));
    end
    if (test_errors != errors) begin
      ok = 1'b0;
      return;
    end

    env.reset_engine();
    env.model.line_expect.delete();
    env.model.mode = ExpectOkay;
    if (locked) begin
      boot_recover($sformatf("%s: boot after the lock's record", label), ok);
      if (!ok) return;
      recovered_traffic();
    end else begin
      start_expect_running($sformatf("%s: boot after the shutdown", label), ok);
      if (!ok) return;
      env.check_invariants();
    end
    ok = test_errors == errors;
  endtask

  // Lowest failing level

  // Clean boots with empty caches over regions from 64 KiB to 8 MiB. For each level k a bit
  // of the level-k entry over the path's child is flipped in memory and the line is read.
  // The child fails against that entry and the node against its parent, and the log shows
  // the child's level and index once. Each level is tried twice, the second time with the
  // child's fetch answered late, so that the node's own check finishes first.
  task top_fault_lowest_level();
    int unsigned regions[$];
    regions.push_back(16);
    regions.push_back(int'(env.rng.range(17, 22)));
    regions.push_back(23);
    foreach (regions[r]) begin
      block_idx_t blocks[$];
      block_idx_t block;
      line_idx_t line;
      env.region_log2 = regions[r];
      block = block_idx_t'(env.rng.below(64'd1 << (env.region_log2 - 12)));
      line = {block, 6'(env.rng.below(64))};
      blocks.push_back(block);
      void'(env.build_image(blocks));
      env.finish_image();
      for (int unsigned level = 1; level <= TreeLevels; level++) begin
        for (int unsigned slow = 0; slow < 2; slow++) begin
          bit ok;
          lowest_level_trial(block, line, level, slow == 1, ok);
          if (!ok) return;
        end
      end
    end
  endtask

  // Extra cycles on the late child's fetch, several hashes' worth
  localparam int unsigned LateChild = 400;

  task lowest_level_trial(block_idx_t block, line_idx_t line, int unsigned level, bit slow_child,
                          output bit ok);
    logic [63:0] index = 64'(block) >> (3 * level);
    logic [63:0] child = 64'(block) >> (3 * (level - 1));
    int unsigned bit_index = 64 * int'(child & 7) + int'(env.rng.below(64));
    mem_line_t addr = node_addr(level, index);
    ime_pkg::fault_kind_e kind = level == 1 ? ime_pkg::FaultCounter : ime_pkg::FaultNode;
    ime_tb_txn txn;
    logic [31:0] info;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] status;
    string late = slow_child ? ", child late" : "";
    env.model.line_expect.delete();
    env.model.mode = ExpectOkay;
    env.boot_clean(ok);
    if (!ok) return;
    env.store.flip_data_bit(addr, bit_index);
    if (slow_child) env.mem.extra_latency[node_addr(level - 1, child)] = LateChild;
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    ok = txn.done;
    env.store.flip_data_bit(addr, bit_index);
    env.mem.extra_latency.delete();
    if (!ok) return;
    env.read_reg(RegFaultInfo, info);
    env.read_reg(RegFaultAddrLo, low);
    env.read_reg(RegFaultAddrHi, high);
    env.read_reg(RegStatus, status);
    tb_info($sformatf("region 2^%0d, level-%0d node %h entry %0d flipped%s: FAULT_INFO %h FAULT_ADDR %h",
                      env.region_log2, level, index, child & 7, late,
                      info, {high[7:0], low}));
    if (info[3:0] != kind || info[7:4] != 4'(level - 1) || {high[7:0], low} != 40'(child) ||
        info[31:16] != 16'd1 || !status[StatusLocked]) begin
      tb_error($sformatf(
               "region 2^%0d, level-%0d entry over child %h flipped%s: %s at level %0d index %h, %0d faults counted, LOCKED %0d; expected %s at level %0d index %h, one fault, LOCKED",
               env.region_log2, level, child, late,
               fault_name(ime_pkg::fault_kind_e'(info[3:0])), info[7:4], {high[7:0], low},
               info[31:16], status[StatusLocked],
               fault_name(kind), level - 1, child));
    end
  endtask

  // CONFIG_ERR and refused STARTs

  // START, then STOPPED with CMD_REFUSED in STATUS and IRQ_STATUS, CONFIG_ERR as given, and
  // no record read
  task expect_start_refused(string label, bit config_err, longint unsigned nv_reads);
    logic [31:0] status;
    logic [31:0] irq;
    env.wait_cycles(16);
    env.read_reg(RegStatus, status);
    env.read_reg(RegIrqStatus, irq);
    if (status[3:0] != StateStopped || !status[StatusCmdRefused] || !irq[3]) begin
      tb_error($sformatf("%s: STATUS %h IRQ_STATUS %h, expected STOPPED and CMD_REFUSED", label,
                         status, irq));
    end
    if (status[StatusConfigErr] != config_err) begin
      tb_error($sformatf("%s: CONFIG_ERR %0d, expected %0d (STATUS %h)", label,
                         status[StatusConfigErr], config_err, status));
    end
    if (env.nv.reads != nv_reads) begin
      tb_error($sformatf("%s: %0d record reads after a refused START", label,
                         env.nv.reads - nv_reads));
    end
  endtask

  // A START without keys, one with META_BASE below the region, and one right after a
  // replacing key's handshake while KEYS_READY is low. Only the second is refused for its
  // configuration, and an accepted START then clears CONFIG_ERR.
  task top_config_err_keys();
    bit ok;
    bit taken;
    engine_state_e state;
    logic [31:0] status;
    longint unsigned handshake;
    longint unsigned start_gap;
    longint unsigned nv_reads;
    env.region_log2 = 20;
    env.meta_base = addr_t'(32'h10_0000);
    env.build_pages(0, 4);
    env.write_clean_record();
    env.reset_engine();
    env.write_reg(RegIrqEnable, env.irq_enable);

    env.write_reg(RegRegion, 32'd20);
    env.write_reg(RegMetaBaseLo, 32'h1000);
    env.write_reg(RegMetaBaseHi, 32'h0);
    nv_reads = env.nv.reads;
    env.write_reg(RegCtrl, CtrlStart);
    expect_start_refused("START without keys", 1'b0, nv_reads);

    env.load_keys(ok);
    if (!ok) return;
    env.wait_status_bit(StatusKeysReady, 1'b1, 4000, ok);
    if (!ok) begin
      tb_error("KEYS_READY did not rise after both keys");
      return;
    end
    env.write_reg(RegIrqStatus, IrqCmdRefused);
    nv_reads = env.nv.reads;
    env.write_reg(RegCtrl, CtrlStart);
    expect_start_refused("START with META_BASE 0x1000 below the 1 MiB region", 1'b1, nv_reads);

    env.write_reg(RegMetaBaseLo, 32'h10_0000);
    env.write_reg(RegIrqStatus, IrqCmdRefused);
    env.keys.load(ime_pkg::KeyData, env.data_key, 256, taken);
    if (!taken) begin
      tb_error("replacing data key not taken");
      return;
    end
    // The key port returns just after the edge of the handshake, and the APB write takes
    // effect at the edge ending its access phase
    handshake = cycle;
    nv_reads = env.nv.reads;
    env.write_reg(RegCtrl, CtrlStart);
    start_gap = cycle - handshake;
    env.read_reg(RegStatus, status);
    tb_info($sformatf("START %0d cycles after the replacing key's handshake", start_gap));
    if (start_gap > 4) begin
      tb_error($sformatf("START written %0d cycles after the key handshake, not within 4", start_gap));
    end
    // KEYS_READY stays low from the handshake until the key is expanded, so low now means low
    // at the START
    if (status[StatusKeysReady]) begin
      tb_error($sformatf("KEYS_READY already high %0d cycles after a replacing key, STATUS %h",
                         cycle - handshake, status));
      return;
    end
    expect_start_refused("START while a replacing key is expanded", 1'b1, nv_reads);

    env.wait_status_bit(StatusKeysReady, 1'b1, 4000, ok);
    if (!ok) begin
      tb_error("KEYS_READY did not rise after the replacing key");
      return;
    end
    env.configure();
    env.mem.require_quiet = 1'b0;
    env.write_reg(RegCtrl, CtrlStart);
    env.wait_settled(20000, state, status);
    if (state != StateRunning || status[StatusLocked] || status[StatusConfigErr]) begin
      tb_error($sformatf("accepted START: %s with STATUS %h, expected RUNNING with CONFIG_ERR clear",
                         state_name(state), status));
      return;
    end
    env.mem.require_open = 1'b1;
    random_traffic(0, 256, 30, 60, 10, 16, ok);
    if (!ok) return;
    env.check_invariants();
  endtask

  // A boot refused for the record's region sets CONFIG_ERR and CMD_REFUSED once. The refusal
  // can be cleared from IRQ_STATUS, and the next accepted START clears CONFIG_ERR.
  task top_config_err_boot_region();
    bit ok;
    engine_state_e state;
    logic [31:0] status;
    logic [31:0] irq;
    ime_pkg::root_record_t record;
    env.build_pages(0, 4);
    record = env.image.record(32'h40, ime_pkg::RecClean);
    record.region_log2 = 8'(env.region_log2 + 1);
    env.nv_store.slot[0] = record;
    env.nv_store.slot[1] = '0;
    env.reset_engine();
    env.write_reg(RegIrqEnable, env.irq_enable);
    env.start_engine(state, status, ok);
    if (!ok) return;
    if (state != StateStopped || !status[StatusConfigErr] || !status[StatusCmdRefused]) begin
      tb_error($sformatf("boot of a record of another region: %s with STATUS %h, expected STOPPED with CONFIG_ERR and CMD_REFUSED",
                         state_name(state), status));
      return;
    end
    env.write_reg(RegIrqStatus, IrqCmdRefused);
    repeat (8) @(posedge env.vif.clk);
    env.read_reg(RegIrqStatus, irq);
    if (irq & IrqCmdRefused) begin
      tb_error($sformatf("IRQ_STATUS.CMD_REFUSED set again after it was cleared, IRQ_STATUS %h", irq));
    end

    record.region_log2 = 8'(env.region_log2);
    env.nv_store.slot[0] = record;
    env.write_reg(RegCtrl, CtrlStart);
    env.wait_settled(20000, state, status);
    if (state != StateRunning || status[StatusLocked] || status[StatusConfigErr]) begin
      tb_error($sformatf("accepted START: %s with STATUS %h, expected RUNNING with CONFIG_ERR clear",
                         state_name(state), status));
      return;
    end
    env.mem.require_open = 1'b1;
    env.read_reg(RegIrqStatus, irq);
    if (irq & IrqCmdRefused) tb_error($sformatf("accepted START raised CMD_REFUSED, IRQ_STATUS %h", irq));
    random_traffic(0, 256, 30, 60, 10, 16, ok);
    if (!ok) return;
    env.check_invariants();
  endtask

