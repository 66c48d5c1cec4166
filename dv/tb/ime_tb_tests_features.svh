  // Illegal bursts, memory errors, boot records, keys, and power fail outside RUNNING,
  // included in ime_tb_tests

  function longint unsigned features_budget(string name);
    case (name)
      "top_illegal_bursts", "top_mem_error_counter", "top_mem_error_node",
      "top_mem_error_write", "top_mem_error_persist", "top_wrong_key":
      return 60_000;
      "top_boot_records", "top_pf_stopped": return 80_000;
      "top_keys_ready": return 20_000;
      "top_format_locked_running": return 150_000;
      "top_stress_crash_mix": return 100_000 + 120_000 * crash_rounds();
      default: return 0;
    endcase
  endfunction

  // Illegal bursts

  // A burst of one of the kinds AXI4 does not allow, at a random line of the window
  function ime_tb_txn illegal_burst(bit write, int unsigned kind, line_idx_t first,
                                    longint unsigned count);
    ime_tb_txn txn;
    longint unsigned addr = (64'(first) << 6) + env.rng.below(count << 6);
    ime_pkg::axi_burst_e burst = ime_pkg::AxiBurstIncr;
    int unsigned size = int'(env.rng.range(0, SizeLog2));
    int unsigned len = int'(env.rng.below(8));
    int unsigned odd_lengths[$] = '{0, 2, 4, 5, 6, 8, 9, 10, 11, 12, 13, 14};
    case (kind)
      0: burst = ime_pkg::axi_burst_e'(2'b11);
      1: size = int'(env.rng.range(SizeLog2 + 1, 7));
      2: begin
        burst = ime_pkg::AxiBurstWrap;
        len = odd_lengths[env.rng.below(odd_lengths.size())];
        addr = (addr >> size) << size;
      end
      default: begin
        burst = ime_pkg::AxiBurstWrap;
        size = int'(env.rng.range(1, SizeLog2));
        len = (2 << env.rng.below(4)) - 1;
        addr = ((addr >> size) << size) | 64'(env.rng.range(1, (1 << size) - 1));
      end
    endcase
    txn = new(write, 8'(env.rng.below(env.id_range)), addr_t'(addr), len, size, burst);
    txn.illegal = 1'b1;
    if (write) txn.fill_write(env.rng, env.rng.chance(50));
    return txn;
  endfunction

  // Attributes the engine ignores, on a legal burst
  function void ignored_attributes(ime_tb_txn txn);
    txn.lock = env.rng.chance(30);
    txn.cache = 4'(env.rng.below(16));
    txn.prot = 3'(env.rng.below(8));
    txn.qos = 4'(env.rng.below(16));
    txn.wuser = env.rng.chance(50);
  endfunction

  task expect_no_fault(string when);
    logic [31:0] info;
    logic [31:0] status;
    logic [31:0] irq;
    env.read_reg(RegFaultInfo, info);
    env.read_reg(RegStatus, status);
    env.read_reg(RegIrqStatus, irq);
    if (info != 0 || irq[0] || status[StatusLocked]) begin
      tb_error($sformatf("%s: FAULT_INFO %h IRQ_STATUS %h STATUS %h", when, info, irq, status));
    end
  endtask

  // Reserved burst type, beats wider than the bus, WRAP of another length and unaligned
  // WRAP, as reads and writes inside and beyond the region. Each gets SLVERR or DECERR on
  // every beat with poison, its W beats are taken, memory is not touched and no fault is
  // raised. Then the same mixed into legal traffic that sets AxLOCK, AxCACHE, AxPROT, AxQOS
  // and WUSER at random, which the engine ignores.
  task top_illegal_bursts();
    bit ok;
    longint unsigned accesses;
    boot_pages(0, 4, ok);
    if (!ok) return;
    random_traffic(0, 256, 20, 50, 20, 16, ok);
    if (!ok) return;

    accesses = env.mem.data_reads + env.mem.data_writes + env.mem.meta_reads +
        env.mem.meta_writes;
    for (int unsigned kind = 0; kind < 4; kind++) begin
      for (int unsigned i = 0; i < 6; i++) begin
        bit write = i[0];
        line_idx_t first = i < 4 ? line_idx_t'(0) : line_idx_t'(64'd1 << (env.region_log2 - 6));
        if (write) env.host.write(illegal_burst(1'b1, kind, first, 256));
        else env.host.read(illegal_burst(1'b0, kind, first, 256));
      end
    end

    // Starting in the last line of the region and running past its end: SLVERR
    for (int unsigned i = 0; i < 4; i++) begin
      ime_tb_txn txn;
      bit write = i[0];
      addr_t last = addr_t'((64'd1 << env.region_log2) - 64);
      if (i < 2) begin
        txn = new(write, 8'(i), last, 7, SizeLog2 + 1, ime_pkg::AxiBurstIncr);
      end else begin
        txn = new(write, 8'(i), last, 15, SizeLog2, ime_pkg::axi_burst_e'(2'b11));
      end
      txn.illegal = 1'b1;
      if (write) begin
        txn.fill_write(env.rng, 1'b0);
        env.host.write(txn);
      end else begin
        env.host.read(txn);
      end
    end
    env.wait_idle(20000, ok);
    if (!ok) return;
    if (env.mem.data_reads + env.mem.data_writes + env.mem.meta_reads + env.mem.meta_writes !=
        accesses) begin
      tb_error("memory accessed for an illegal burst");
    end
    expect_no_fault("after illegal bursts");

    // INCR bursts across a 4 KiB boundary wrap within their page
    for (int unsigned i = 0; i < 6; i++) begin
      ime_tb_txn txn;
      bit write = i[0];
      int unsigned size = int'(env.rng.range(2, SizeLog2));
      longint unsigned boundary = 64'd4096 * (1 + env.rng.below(3));
      longint unsigned start = boundary - (64'd1 << size) * (1 + env.rng.below(12));
      txn = new(write, 8'(i), addr_t'(start), int'(env.rng.range(16, 40)), size,
                ime_pkg::AxiBurstIncr);
      if (write) begin
        txn.fill_write(env.rng, env.rng.chance(50));
        env.host.write(txn);
      end else begin
        env.host.read(txn);
      end
    end
    env.wait_idle(20000, ok);
    if (!ok) return;
    expect_no_fault("after bursts that wrap at 4 KiB");

    for (int unsigned i = 0; i < 120; i++) begin
      ime_tb_txn txn;
      while (env.host.outstanding() >= 24) @(posedge env.vif.clk);
      if (env.rng.chance(15)) begin
        txn = illegal_burst(env.rng.chance(50), int'(env.rng.below(4)), 0, 256);
      end else begin
        txn = env.random_burst(env.rng.chance(50), 0, 256, env.rng.chance(30));
        ignored_attributes(txn);
      end
      if (txn.write) env.host.write(txn);
      else env.host.read(txn);
    end
    env.wait_idle(40000, ok);
    if (!ok) return;
    expect_no_fault("after mixed traffic");
    env.check_invariants();
  endtask

  // Memory errors

  // Memory answers the read of an uncached counter block with SLVERR
  task top_mem_error_counter();
    bit ok;
    ime_tb_txn txn;
    block_idx_t block = 2;
    line_idx_t line = line_idx_t'(64 * block + 9);
    boot_pages(0, 4, ok);
    if (!ok) return;
    random_traffic(0, 128, 20, 50, 0, 16, ok);
    if (!ok) return;
    env.mem.read_error_lines[node_addr(0, 64'(block))] = ime_pkg::AxiSlverr;
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.expect_fault(ime_pkg::FaultCounter, 0, 40'(block));
    env.expect_locked_traffic(0, 256, 20);
    check_lock_record(1'b0);
  endtask

  // Memory answers the read of an uncached node at a random level with SLVERR
  task top_mem_error_node();
    bit ok;
    ime_tb_txn txn;
    int unsigned level = int'(env.rng.range(1, TreeLevels));
    block_idx_t block = 9;
    line_idx_t line = line_idx_t'(64 * block + 3);
    logic [63:0] index = 64'(block) >> (3 * level);
    boot_pages(8, 4, ok);
    if (!ok) return;
    env.mem.read_error_lines[node_addr(level, index)] = ime_pkg::AxiSlverr;
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.expect_fault(ime_pkg::FaultNode, level, 40'(index));
    env.expect_locked_traffic(512, 256, 20);
    check_lock_record(1'b0);
  endtask

  // Memory answers a data line's write with SLVERR. The host gets SLVERR and
  // FaultMemError without a lock. The line took its increment, so the model raises its
  // minor, and the next read of the line fails its tag check and locks.
  task top_mem_error_write();
    bit ok;
    ime_tb_txn txn;
    line_idx_t line = line_idx_t'(64 + env.rng.below(64));
    block_idx_t block = block_idx_t'(line >> 6);
    logic [31:0] info;
    logic [31:0] status;
    boot_pages(0, 4, ok);
    if (!ok) return;
    read_line(line, txn);
    random_traffic(0, 256, 20, 50, 10, 16, ok);
    if (!ok) return;
    env.mem.write_error_lines[mem_line_t'(line)] = ime_pkg::AxiSlverr;
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    write_line(line, txn);
    env.wait_idle(20000, ok);
    if (!ok) return;
    env.mem.write_error_lines.delete();
    env.expect_fault(ime_pkg::FaultMemError, 0, 40'(line), 1'b0);
    env.model.ctr[block].minor[line[5:0]] = env.model.ctr[block].minor[line[5:0]] + 1;
    env.model.dirty[block] = 1'b1;
    env.write_reg(RegIrqStatus, IrqFault);

    // Other lines keep working
    random_traffic(128, 128, 20, 50, 10, 16, ok);
    if (!ok) return;
    expect_state(StateRunning, 1'b0, "after the memory error");

    read_line(line, txn);
    env.read_reg(RegFaultInfo, info);
    env.read_reg(RegStatus, status);
    if (!status[StatusLocked] || info[3:0] != ime_pkg::FaultMemError || info[31:16] < 2) begin
      tb_error($sformatf(
               "read of the line memory did not write: STATUS %h FAULT_INFO %h, expected a lock, the first fault kept and two counted",
               status, info));
    end
    env.expect_locked_traffic(0, 256, 20);
    check_lock_record(1'b1);
  endtask

  // With N = 1 memory answers the counter block's persist write with SLVERR
  task top_mem_error_persist();
    bit ok;
    ime_tb_txn txn;
    block_idx_t block = 3;
    line_idx_t line = line_idx_t'(64 * block + 17);
    env.stop_loss = 1;
    boot_pages(0, 4, ok);
    if (!ok) return;
    read_line(line, txn);
    random_traffic(0, 128, 20, 50, 10, 16, ok);
    if (!ok) return;
    env.mem.write_error_lines[node_addr(0, 64'(block))] = ime_pkg::AxiSlverr;
    // The write has its increment before the persist is answered, so either response is
    // allowed for it
    env.model.mode = ExpectEither;
    env.model.skip_limit = 0;
    write_line(line, txn);
    env.wait_idle(20000, ok);
    env.model.mode = ExpectOkay;
    if (!ok) return;
    env.expect_fault(ime_pkg::FaultCounter, 0, 40'(block));
    env.expect_locked_traffic(0, 256, 20);
    check_lock_record(1'b0);
  endtask

  // Boot records

  task boot_expect(string when, engine_state_e expected, bit locked, output bit ok);
    engine_state_e state;
    logic [31:0] status;
    env.reset_engine();
    env.start_engine(state, status, ok);
    if (!ok) return;
    if (state != expected || status[StatusLocked] != locked) begin
      tb_error($sformatf("%s: boot ended in %s with STATUS %h", when, state_name(state), status));
      ok = 1'b0;
    end
  endtask

  // Slots chosen by serial order across the wrap, slot 0 on a tie, a record of another
  // region refused, and FORMAT refused at generation 0xFFFF
  task top_boot_records();
    bit ok;
    ime_pkg::root_record_t stale;
    ime_pkg::root_record_t record;
    logic [31:0] status;
    longint unsigned accesses;
    int unsigned commits;

    // Seq 0 follows 0xFFFF_FFFF
    env.build_pages(0, 4);
    record = env.image.record(32'h0, ime_pkg::RecClean);
    stale = env.image.record(32'hffff_ffff, ime_pkg::RecClosed);
    stale.root = ~record.root;
    env.nv_store.slot[0] = stale;
    env.nv_store.slot[1] = record;
    boot_expect("seq 0 against 0xFFFF_FFFF", StateRunning, 1'b0, ok);
    if (!ok) return;
    random_traffic(0, 256, 30, 60, 10, 16, ok);
    if (!ok) return;
    env.check_invariants();
    if (env.nv_store.history.size() == 0 || env.nv_store.history[0].seq != 32'd1 ||
        env.nv_store.history_slot[0] != 0) begin
      tb_error("first commit after the wrap is not seq 1 in slot 0");
    end

    // Equal seqs, slot 0 wins
    env.build_pages(16, 4);
    record = env.image.record(32'h1234, ime_pkg::RecClean);
    stale = env.image.record(32'h1234, ime_pkg::RecClosed);
    stale.root = ~record.root;
    env.nv_store.slot[0] = record;
    env.nv_store.slot[1] = stale;
    boot_expect("equal seqs", StateRunning, 1'b0, ok);
    if (!ok) return;
    random_traffic(1024, 256, 30, 60, 10, 16, ok);
    if (!ok) return;
    env.check_invariants();

    // A record of another region size
    env.build_pages(32, 4);
    record = env.image.record(32'h50, ime_pkg::RecClean);
    record.region_log2 = 8'(env.region_log2 + 1);
    env.nv_store.slot[0] = record;
    env.nv_store.slot[1] = '0;
    commits = env.nv_store.history.size();
    accesses = env.mem.data_reads + env.mem.data_writes + env.mem.meta_reads +
        env.mem.meta_writes;
    boot_expect("record of another region", StateStopped, 1'b0, ok);
    if (!ok) return;
    env.read_reg(RegStatus, status);
    if (!status[StatusConfigErr] || !status[StatusCmdRefused]) begin
      tb_error($sformatf("record of another region: STATUS %h, expected CONFIG_ERR and CMD_REFUSED",
                         status));
    end
    if (env.nv_store.history.size() != commits) tb_error("commit after a refused boot");
    if (env.mem.data_reads + env.mem.data_writes + env.mem.meta_reads + env.mem.meta_writes !=
        accesses) begin
      tb_error("memory accessed after a refused boot");
    end

    // No format past generation 0xFFFF
    env.build_pages(48, 4);
    record = env.image.record(32'h60, ime_pkg::RecOpen);
    record.generation = 16'hffff;
    env.nv_store.slot[0] = '0;
    env.nv_store.slot[1] = record;
    boot_expect("OPEN record at generation 0xFFFF", StateStopped, 1'b1, ok);
    if (!ok) return;
    env.expect_fault(ime_pkg::FaultOpenRecord, 0, 0);
    expect_refused_command(CtrlFormat, StateStopped, "FORMAT at generation 0xFFFF");
  endtask

  // A clean boot with the wrong data key locks on its first read, and with the wrong tree
  // key on its first counter fetch
  task top_wrong_key();
    bit ok;
    ime_tb_txn txn;
    logic [255:0] right;
    logic [31:0] info;
    logic [31:0] status;
    line_idx_t line = line_idx_t'(64 * 2 + env.rng.below(64));

    right = env.data_key;
    env.data_key = env.rng.key();
    boot_pages(0, 4, ok);
    if (!ok) return;
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(line));
    env.expect_locked_traffic(0, 256, 10);
    env.data_key = right;

    env.model.line_expect.delete();
    env.model.mode = ExpectOkay;
    env.tree_key = env.rng.key();
    boot_pages(8, 4, ok);
    if (!ok) return;
    line = line_idx_t'(64 * 9 + 5);
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    read_line(line, txn);
    if (!env.vif.irq) tb_error("wrong tree key: irq_o low when the failing read was answered");
    // Every fetched level fails, and the chain reports its lowest level once
    env.expect_fault(ime_pkg::FaultCounter, 0, 40'(9));
    env.read_reg(RegFaultInfo, info);
    if (info[31:16] != 16'd1) tb_error($sformatf("wrong tree key: FAULT_INFO %h counts more than one fault", info));

    // Requests refused under the lock are not faults
    env.expect_locked_traffic(512, 256, 10);
    env.read_reg(RegFaultInfo, status);
    if (status != info) begin
      tb_error($sformatf("FAULT_INFO %h after requests refused under the lock, %h before", status,
                         info));
    end
  endtask

  // Lock and power fail outside RUNNING

  // FORMAT while LOCKED in RUNNING ends STOPPED and LOCKED, and the next boot runs the new
  // region
  task top_format_locked_running();
    bit ok;
    env.region_log2 = 16;
    lock_running(ok);
    if (!ok) return;
    env.wait_cycles(env.rng.below(200));
    format_region(1'b1, ok);
    if (!ok) return;
    env.reset_engine();
    start_expect_running("boot of the region formatted while locked", ok);
    if (!ok) return;
    random_traffic(0, 1024, 40, 60, 10, 16, ok);
    env.check_invariants();
  endtask

  // pf_warn_n in STOPPED, with and without keys, goes to HALTED with drain_done_o and
  // commits nothing. A pf_warn_n right after START stops the boot the same way.
  task top_pf_stopped();
    bit ok;
    bit keys;
    logic [31:0] status;
    logic [31:0] irq;
    longint unsigned accesses;
    int unsigned commits;
    int unsigned reads;
    ime_pkg::root_record_t newest;
    env.build_pages(0, 4);
    env.write_clean_record();

    for (int round = 0; round < 2; round++) begin
      env.reset_engine();
      if (round == 1) begin
        env.load_keys(keys);
        if (!keys) return;
        env.configure();
      end else begin
        env.write_reg(RegIrqEnable, env.irq_enable);
      end
      commits = env.nv_store.history.size();
      reads = int'(env.nv.reads);
      accesses = env.mem.data_reads + env.mem.data_writes + env.mem.meta_reads +
          env.mem.meta_writes;
      @(negedge env.vif.clk);
      env.vif.pf_warn_n = 1'b0;
      for (int i = 0; i < 200 && !env.vif.drain_done; i++) @(negedge env.vif.clk);
      if (!env.vif.drain_done) tb_error($sformatf("round %0d: drain_done_o not raised in STOPPED", round));
      env.vif.pf_warn_n = 1'b1;
      env.wait_cycles(100);
      env.read_reg(RegStatus, status);
      env.read_reg(RegIrqStatus, irq);
      if (status[3:0] != StateHalted || !status[StatusDrainDone] || !irq[2] || !env.vif.drain_done ||
          !env.vif.irq) begin
        tb_error($sformatf("round %0d: after pf_warn_n in STOPPED, STATUS %h IRQ_STATUS %h",
                           round, status, irq));
      end
      if (env.nv_store.history.size() != commits || env.nv.reads != reads) begin
        tb_error($sformatf("round %0d: record port used in STOPPED", round));
      end
      if (env.mem.data_reads + env.mem.data_writes + env.mem.meta_reads + env.mem.meta_writes !=
          accesses) begin
        tb_error($sformatf("round %0d: memory accessed in STOPPED", round));
      end
      env.write_reg(RegIrqStatus, IrqCmdRefused | IrqDrainDone);
      env.write_reg(RegCtrl, CtrlStart);
      env.wait_cycles(200);
      env.read_reg(RegStatus, status);
      if (status[3:0] != StateHalted || !status[StatusCmdRefused]) begin
        tb_error($sformatf("round %0d: START in HALTED, STATUS %h", round, status));
      end
    end

    // pf_warn_n in the cycle after START
    env.reset_engine();
    env.load_keys(keys);
    if (!keys) return;
    env.wait_status_bit(StatusKeysReady, 1'b1, 4000, ok);
    if (!ok) return;
    env.configure();
    commits = env.nv_store.history.size();
    env.mem.require_quiet = 1'b0;
    env.write_reg(RegCtrl, CtrlStart);
    env.vif.pf_warn_n = 1'b0;
    for (int i = 0; i < 40000 && !env.vif.drain_done; i++) @(negedge env.vif.clk);
    if (!env.vif.drain_done) begin
      tb_error("drain_done_o not raised after pf_warn_n in the boot");
      return;
    end
    env.read_reg(RegStatus, status);
    if (status[3:0] != StateHalted || status[StatusLocked]) begin
      tb_error($sformatf("after pf_warn_n in the boot, STATUS %h", status));
    end
    void'(env.nv_store.newest(newest));
    if (env.nv_store.history.size() != commits) begin
      tb_error($sformatf("after pf_warn_n in the boot, %0d commits, newest %s",
                         env.nv_store.history.size() - commits, ime_tb_nv::describe(newest)));
    end

    // The region still boots and runs
    power_cycle();
    start_expect_running("boot after the power fails", ok);
    if (!ok) return;
    random_traffic(0, 256, 30, 60, 10, 16, ok);
    env.check_invariants();
  endtask

  // Mixed crashes

  function int unsigned crash_rounds();
    int unsigned rounds = 4;
    void'($value$plusargs("crash_rounds=%d", rounds));
    return rounds;
  endfunction

  // Rounds of random traffic over a 64 KiB region with a random N and two pages a few
  // writes from overflow, each ended by pf_warn_n at a random cycle, a power cut at
  // drain_done and a recovery. One round in four flips a tag on the bus under the traffic
  // instead, so the drain follows a lock and the boot still recovers. Those rounds keep to
  // pages 8 to 15, because a page moved under a lock is not recovered.
  task top_stress_crash_mix();
    bit ok;
    block_idx_t blocks[$];
    block_idx_t hot[$] = '{3, 6};
    int unsigned hot_lines[2];
    env.region_log2 = 16;
    env.stop_loss = int'(env.rng.range(1, 8));
    for (int b = 0; b < 16; b++) blocks.push_back(block_idx_t'(b));
    void'(env.build_image(blocks));
    foreach (hot[i]) begin
      hot_lines[i] = int'(env.rng.below(64));
      for (int off = 0; off < 64; off++) begin
        env.image.first_ctr[hot[i]].minor[off] = 7'(MinorMax - 12 + int'(env.rng.below(8)));
      end
      env.image.first_ctr[hot[i]].minor[hot_lines[i]] = 7'(MinorMax - int'(env.rng.below(4)));
    end
    env.finish_image();
    env.boot_clean(ok);
    if (!ok) return;
    tb_info($sformatf("crash mix: N = %0d, %0d rounds", env.stop_loss, crash_rounds()));

    for (int unsigned round = 0; round < crash_rounds(); round++) begin
      bit tamper = round != 0 && env.rng.chance(25);
      longint unsigned cycles;
      line_idx_t bad = line_idx_t'(64 * env.rng.range(8, 15) + env.rng.below(64));
      line_idx_t first = tamper ? line_idx_t'(512) : line_idx_t'(0);
      longint unsigned span = tamper ? 512 : 1024;
      ime_tb_txn txn;
      int unsigned bursts = 30 + int'(env.rng.below(50));
      env.id_range = 32;
      env.host.set_stalls(int'(env.rng.below(40)), int'(env.rng.below(40)));
      env.mem.set_stalls(int'(env.rng.below(40)), int'(env.rng.below(40)));
      env.mem.latency = 100;
      env.mem.jitter = int'(env.rng.below(60));
      env.mem.reorder = 1'b1;
      env.nv.stall = 20;

      if (tamper) begin
        read_line(bad, txn);
        env.mem.flip_tag_once[mem_line_t'(bad)] = 1'b1;
        env.model.line_expect[bad] = ime_pkg::AxiSlverr;
        env.model.mode = ExpectEither;
        env.model.skip_limit = 64;
      end
      for (int unsigned i = 0; i < bursts; i++) begin
        int unsigned pick = int'(env.rng.below(20));
        line_idx_t line = line_idx_t'(first + env.rng.below(span));
        if (tamper && i == 10) env.host.read(env.line_txn(1'b0, bad));
        if (line == bad) continue;
        if (!tamper && pick < 3) begin
          int unsigned which = int'(env.rng.below(2));
          env.host.write(env.line_txn(1'b1, line_idx_t'(64 * hot[which] + hot_lines[which])));
        end else if (pick < 9) begin
          env.host.write(env.line_txn(1'b1, line));
        end else if (pick < 13) begin
          env.host.write(env.random_burst(1'b1, first, span, 1'b1));
        end else begin
          env.host.read(env.random_burst(1'b0, first, span, 1'b0));
        end
      end

      if (tamper) begin
        longint unsigned start = cycle;
        while (!env.vif.irq && cycle - start < 20000) @(posedge env.vif.clk);
        env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(bad));
        env.wait_cycles(env.rng.below(60));
      end else begin
        env.wait_cycles(env.rng.below(1500));
      end
      tb_info($sformatf("round %0d: pf_warn_n at cycle %0d%s", round, cycle,
                        tamper ? " after a tag fault" : ""));
      drain(cycles, ok);
      if (!ok) return;
      env.wait_accepted(20000, ok);
      if (!ok) return;
      if (env.model.reenc.num() != 0) tb_error("a page is left half re-encrypted by the drain");
      check_drain_record();
      if (test_errors != 0) return;
      power_cycle();
      env.model.line_expect.delete();
      boot_recover($sformatf("recovery after round %0d", round), ok);
      if (!ok) return;
    end
    recovered_traffic();
  endtask

  // Keys

  localparam int unsigned KeysReadyBound = 256;

  // Cycles from the handshake of the last key until STATUS.KEYS_READY reads 1
  task keys_ready_after(string label, bit replacing);
    logic [31:0] status;
    longint unsigned start = cycle;
    env.read_reg(RegStatus, status);
    if (replacing && status[StatusKeysReady]) begin
      tb_error($sformatf("%s: KEYS_READY still high right after the key was taken", label));
    end
    while (!status[StatusKeysReady] && cycle - start < 4 * KeysReadyBound) begin
      env.read_reg(RegStatus, status);
    end
    $display("MEASURED test-top-%s %s KEYS_READY %0d cycles after the key handshake", BuildName,
             label, cycle - start);
    if (!status[StatusKeysReady] || cycle - start > KeysReadyBound) begin
      tb_error($sformatf("%s: KEYS_READY rose %0d cycles after the key, bound %0d", label,
                         cycle - start, KeysReadyBound));
    end
  endtask

  // KEYS_READY within its bound after both keys, low while a replacing key is expanded
  task top_keys_ready();
    bit taken;
    bit ok;
    env.reset_engine();
    env.keys.load(ime_pkg::KeyData, env.data_key, 256, taken);
    env.keys.load(ime_pkg::KeyTree, env.tree_key, 256, taken);
    if (!taken) begin
      tb_error("tree key not taken");
      return;
    end
    keys_ready_after("both keys", 1'b0);
    env.keys.load(ime_pkg::KeyData, env.data_key, 256, taken);
    keys_ready_after("replacing data key", 1'b1);
    env.keys.load(ime_pkg::KeyTree, env.tree_key, 256, taken);
    keys_ready_after("replacing tree key", 1'b1);

    // The replaced keys serve a clean boot
    env.build_pages(0, 4);
    env.write_clean_record();
    env.configure();
    start_expect_running("boot on replaced keys", ok);
    if (!ok) return;
    random_traffic(0, 256, 30, 60, 10, 16, ok);
    if (!ok) return;

    // irq_o follows IRQ_STATUS and IRQ_ENABLE at most one cycle after the APB access
    env.keys.load(ime_pkg::KeyData, env.data_key, 256, taken);
    env.write_reg(RegIrqEnable, 32'h0);
    @(negedge env.vif.clk);
    if (env.vif.irq) tb_error("irq_o high a cycle after IRQ_ENABLE was cleared");
    env.write_reg(RegIrqEnable, IrqKeyRefused);
    @(negedge env.vif.clk);
    if (!env.vif.irq) tb_error("irq_o low a cycle after KEY_REFUSED was enabled");
    env.write_reg(RegIrqStatus, IrqKeyRefused);
    @(negedge env.vif.clk);
    if (env.vif.irq) tb_error("irq_o high a cycle after KEY_REFUSED was cleared");
    env.write_reg(RegIrqEnable, env.irq_enable);

    // IDLE_CYCLES of 0 commits once the writes and their chains are done
    env.idle_cycles = 0;
    env.write_reg(RegIdleCycles, 32'h0);
    random_traffic(0, 256, 20, 100, 0, 16, ok);
    if (!ok) return;
    begin
      ime_pkg::root_record_t newest;
      longint unsigned start = cycle;
      do begin
        env.wait_cycles(16);
        void'(env.nv_store.newest(newest));
      end while (!(newest.state == ime_pkg::RecClosed &&
                   env.nv_store.history_cycle[$] > env.host.last_write) && cycle - start < 4000);
      $display("MEASURED test-top-%s idle commit at IDLE_CYCLES 0 %0d cycles after the last B",
               BuildName, cycle - start);
      if (newest.state != ime_pkg::RecClosed || newest.root != env.model.fold()) begin
        tb_error($sformatf("IDLE_CYCLES 0: no CLOSED commit of the model's root within 4000 cycles, newest %s",
                           ime_tb_nv::describe(newest)));
      end
    end
    env.check_invariants();
  endtask
