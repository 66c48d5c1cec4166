  // Pages given up during their move, and what memory may do before the next boot, included
  // in ime_tb_tests

  function longint unsigned giveup_budget(string name);
    case (name)
      "top_reenc_giveup_replay": return 80_000;
      "top_reenc_giveup_drain": return 10_000;
      default: return 0;
    endcase
  endfunction

  localparam block_idx_t GiveUpPage = 3;
  localparam line_idx_t GiveUpLine = {GiveUpPage, 6'd0};

  // A 64 KiB region whose page 3 holds line 0 at the top minor and line j at minor j, memory
  // answering reads in 80 to 120 cycles, and every read of line 0 of the page coming back
  // with one data bit flipped. The lines of the page as memory holds them go into old.
  task giveup_setup(ime_tb_snapshot old, output bit ok);
    block_idx_t pages[$];
    env.region_log2 = 16;
    for (int unsigned b = 0; b < 16; b++) pages.push_back(block_idx_t'(b));
    void'(env.build_image(pages));
    for (int unsigned j = 0; j < 64; j++) env.image.first_ctr[GiveUpPage].minor[j] = 7'(j);
    env.image.first_ctr[GiveUpPage].minor[0] = 7'(MinorMax);
    env.finish_image();
    env.mem.latency = 80;
    env.mem.jitter = 40;
    env.boot_clean(ok);
    if (!ok) return;
    for (int unsigned j = 0; j < 64; j++) old.take(env.store, mem_line_t'({GiveUpPage, 6'(j)}));
    env.mem.track_reads = 1'b1;
    env.mem.flip_data_always[mem_line_t'(GiveUpLine)] = 32'(env.rng.below(512));
  endtask

  // The full-line write to line 0 that overflows, the page's move and its give-up: FaultDataTag
  // on line 0, LOCKED, and SLVERR for the write, which never reaches memory. Gives the cycle
  // of the lock.
  task giveup_overflow(output longint unsigned lock_at, output bit ok);
    ime_tb_txn overflow;
    longint unsigned start;
    env.model.mode = ExpectEither;
    overflow = env.line_txn(1'b1, GiveUpLine);
    env.host.write(overflow);
    start = cycle;
    while (!overflow.addr_done && cycle - start < 2000) @(posedge env.vif.clk);
    env.model.mode = ExpectOkay;
    if (!overflow.addr_done) begin
      tb_abort("the write to line 0 of the page was not accepted");
      ok = 1'b0;
      return;
    end
    start = cycle;
    while (!env.vif.irq && cycle - start < 20000) @(posedge env.vif.clk);
    lock_at = cycle;
    if (!env.vif.irq) begin
      tb_abort("no lock within 20,000 cycles of the write that overflowed");
      ok = 1'b0;
      return;
    end
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(GiveUpLine));
    wait_txn(overflow, 20000, ok);
    if (!ok) return;
    if (overflow.bresp != ime_pkg::AxiSlverr || overflow.run_write[0].matched) begin
      tb_error($sformatf("the write that overflowed got %s and %s memory, expected SLVERR and not written",
                         resp_name(overflow.bresp),
                         overflow.run_write[0].matched ? "reached" : "did not reach"));
    end
  endtask

  // Lines of the page that reached memory under the next major
  function int unsigned giveup_moved();
    int unsigned moved = 0;
    for (int unsigned j = 0; j < 64; j++) begin
      line_idx_t line = {GiveUpPage, 6'(j)};
      if (!env.model.lines.exists(line)) continue;
      foreach (env.model.lines[line].versions[v]) begin
        if (env.model.lines[line].versions[v].reencrypted) begin
          moved++;
          break;
        end
      end
    end
    return moved;
  endfunction

  // The page was given up, not completed: line 0 read twice, some lines moved, the block in
  // memory still at the old major
  function void check_given_up(string when);
    line_t value;
    tag_t user;
    ime_pkg::ctr_block_t stored;
    int unsigned reads = 0;
    int unsigned moved = giveup_moved();
    if (env.mem.reads_taken.exists(mem_line_t'(GiveUpLine))) begin
      reads = env.mem.reads_taken[mem_line_t'(GiveUpLine)];
    end
    $display("MEASURED giveup %s on test-top-%s: line %0h read %0d times, %0d of 64 lines moved under the next major (%s)",
             current_test, BuildName, GiveUpLine, reads, moved, when);
    if (reads < 2) begin
      tb_error($sformatf("%s: premise not met, line %0h was read %0d times, not twice", when,
                         GiveUpLine, reads));
    end
    if (moved == 0) begin
      tb_error($sformatf("%s: premise not met, no line of the page was moved before the give-up",
                         when));
    end
    if (env.model.reenc_pages != 0) begin
      tb_error($sformatf("%s: the page was completed, although line %0h failed both reads", when,
                         GiveUpLine));
    end
    void'(env.store.read(node_addr(0, 64'(GiveUpPage)), value, user));
    stored = ime_pkg::ctr_block_t'(value);
    if (stored.major != env.image.first_ctr[GiveUpPage].major) begin
      tb_error($sformatf("%s: counter block of the page stored with major %h, expected the old %h",
                         when, stored.major, env.image.first_ctr[GiveUpPage].major));
    end
  endfunction

  // After a give-up no record is committed until reset, so the OPEN record of the increment
  // that handed the page over stays the newest
  function void check_no_record_since(longint unsigned since, string when);
    ime_pkg::root_record_t newest;
    foreach (env.nv_store.history_cycle[i]) begin
      if (env.nv_store.history_cycle[i] >= since) begin
        tb_error($sformatf("%s: record %s committed at cycle %0d, after the lock at %0d", when,
                           ime_tb_nv::describe(env.nv_store.history[i]),
                           env.nv_store.history_cycle[i], since));
      end
    end
    if (!env.nv_store.newest(newest) || newest.state != ime_pkg::RecOpen) begin
      tb_error($sformatf("%s: newest record is %s, expected OPEN", when,
                         ime_tb_nv::describe(newest)));
    end
  endfunction

  // Memory puts back the lines of the page as they were before the move, and stops flipping
  // line 0. The model follows, while it keeps every IV already used.
  function void giveup_replay(ime_tb_snapshot old);
    old.restore(env.store);
    env.mem.flip_data_always.delete();
    env.model.reenc.delete(GiveUpPage);
    env.model.overflow_refused.delete(GiveUpPage);
    env.model.ctr[GiveUpPage] = env.image.first_ctr[GiveUpPage];
    for (int unsigned j = 0; j < 64; j++) env.model.lines.delete({GiveUpPage, 6'(j)});
  endfunction

  // A boot that must lock on the OPEN record, with nothing on the memory or record port
  task expect_open_boot(string when, output bit locked);
    engine_state_e state;
    logic [31:0] status;
    logic [31:0] info;
    bit ok;
    int unsigned commits = env.nv_store.history.size();
    longint unsigned data_writes = env.mem.data_writes;
    longint unsigned data_reads = env.mem.data_reads;
    locked = 1'b0;
    env.start_engine(state, status, ok, recovery_cycles());
    if (!ok) return;
    env.wait_idle(20000, ok);
    if (!ok) return;
    if (state != StateStopped || !status[StatusLocked]) begin
      env.read_reg(RegFaultInfo, info);
      tb_error($sformatf("%s: boot ended in %s with STATUS %h and FAULT_INFO %h, expected a lock on the OPEN record",
                         when, state_name(state), status, info));
      return;
    end
    locked = 1'b1;
    env.expect_fault(ime_pkg::FaultOpenRecord, 0, 0);
    if (env.nv_store.history.size() != commits) begin
      tb_error($sformatf("%s: the boot committed %0d records", when,
                         env.nv_store.history.size() - commits));
    end
    if (env.mem.data_writes != data_writes || env.mem.data_reads != data_reads) begin
      tb_error($sformatf("%s: the boot read %0d and wrote %0d data lines", when,
                         env.mem.data_reads - data_reads, env.mem.data_writes - data_writes));
    end
  endtask

  // Full-line writes of new data to lines 1 to 63 of the page, then to line 0, which
  // overflows the page again if the region runs
  task giveup_second_round(bit locked, output bit ok);
    longint unsigned data_writes = env.mem.data_writes;
    env.model.mode = locked ? ExpectRefuse : ExpectOkay;
    env.id_range = 32;
    for (int unsigned j = 1; j < 64; j++) env.host.write(env.line_txn(1'b1, {GiveUpPage, 6'(j)}));
    env.wait_idle(100000, ok);
    if (!ok) return;
    env.host.write(env.line_txn(1'b1, GiveUpLine));
    env.wait_idle(100000, ok);
    if (!ok) return;
    if (locked && env.mem.data_writes != data_writes) begin
      tb_error($sformatf("%0d data lines written while locked", env.mem.data_writes - data_writes));
    end
    env.model.mode = ExpectOkay;
  endtask

  // Each repeat has failed the case where it was seen, and this gives the count and the first
  function void report_iv_repeats(string when);
    if (env.model.iv_repeats == 0) begin
      $display("MEASURED giveup_iv %s on test-top-%s: no IV repeated (%s)", current_test,
               BuildName, when);
      return;
    end
    $display("MEASURED giveup_iv %s on test-top-%s: %0d IV repeats, the first line %0h major %h minor %0d (%s)",
             current_test, BuildName, env.model.iv_repeats, env.model.first_repeat.line,
             env.model.first_repeat.major, env.model.first_repeat.minor, when);
  endfunction

  // The input of the case: the page given up, its old lines put back, reset, START and writes
  // that overflow the page again. No IV may repeat, the lock leaves the OPEN record, and the
  // boot locks on it. A format under the next generation then brings the region back, and
  // page 3 is written and read under it.
  task top_reenc_giveup_replay();
    bit ok;
    bit locked;
    longint unsigned lock_at;
    logic [31:0] generation;
    ime_tb_snapshot old = new();
    giveup_setup(old, ok);
    if (!ok) return;
    giveup_overflow(lock_at, ok);
    if (!ok) return;
    env.wait_idle(20000, ok);
    if (!ok) return;
    env.wait_cycles(Cfg.drain_bound + env.idle_cycles + 1000);
    check_given_up("after the lock");
    check_no_record_since(lock_at, "after the give-up");

    giveup_replay(old);
    env.reset_engine();
    expect_open_boot("boot after the page's old lines were put back", locked);
    if (locked) env.mem.require_quiet = 1'b1;
    giveup_second_round(locked, ok);
    if (!ok) return;
    report_iv_repeats("after the second round of writes");
    // FORMAT is allowed only under a lock or in STOPPED, so a region that runs ends here
    if (!locked) return;

    format_region(1'b1, ok);
    if (!ok) return;
    env.reset_engine();
    start_expect_running("boot of the region formatted after the give-up", ok);
    if (!ok) return;
    env.read_reg(RegGeneration, generation);
    if (generation[15:0] != env.image.generation) begin
      tb_error($sformatf("GENERATION %0d after the format, expected %0d", generation[15:0],
                         env.image.generation));
    end
    env.id_range = 32;
    for (int unsigned j = 0; j < 64; j++) env.host.write(env.line_txn(1'b1, {GiveUpPage, 6'(j)}));
    env.wait_idle(100000, ok);
    if (!ok) return;
    for (int unsigned j = 0; j < 64; j++) env.host.read(env.line_txn(1'b0, {GiveUpPage, 6'(j)}));
    env.wait_idle(100000, ok);
    if (!ok) return;
    env.check_invariants();
    report_iv_repeats("after the format and page 3 written and read");
  endtask

  // The same give-up with pf_warn_n a few cycles after the lock: the drain ends within its
  // bound and commits nothing, and the boot after the power cycle locks on the OPEN record
  task top_reenc_giveup_drain();
    bit ok;
    bit locked;
    longint unsigned lock_at;
    longint unsigned cycles;
    ime_tb_snapshot old = new();
    giveup_setup(old, ok);
    if (!ok) return;
    giveup_overflow(lock_at, ok);
    if (!ok) return;
    env.wait_cycles(env.rng.below(40));
    drain(cycles, ok);
    if (!ok) return;
    env.wait_accepted(20000, ok);
    if (!ok) return;
    env.wait_idle(20000, ok);
    if (!ok) return;
    check_given_up("after the drain");
    check_no_record_since(lock_at, "after the give-up and the drain");
    power_cycle();
    expect_open_boot("boot after the drain of a given-up page", locked);
  endtask
