  // Drains after update chains back up on one tree path, and locks during a page move,
  // included in ime_tb_tests

  function longint unsigned backlog_budget(string name);
    case (name)
      "top_drain_path_backlog": return 300_000;
      "top_lock_reenc_inflight": return 100_000;
      "top_lock_reenc_reboot": return 300_000;
      "top_reenc_bus_fault_lines", "top_reenc_bus_fault_spread": return 50_000;
      default: return 0;
    endcase
  endfunction

  // Update chains backed up on one path

  task wait_host_answered(longint unsigned timeout, output bit ok);
    longint unsigned start = cycle;
    ok = 1'b1;
    while (!env.host.idle()) begin
      if (cycle - start >= timeout) begin
        tb_abort($sformatf("%0d host bursts unanswered after %0d cycles", env.host.outstanding(),
                           timeout));
        env.host.report_open(8);
        ok = 1'b0;
        return;
      end
      @(posedge env.vif.clk);
    end
  endtask

  // Full-line writes to lines 0 to 7 of the given pages on IDs 0 to 7, at most 16 bursts
  // outstanding, and then until the host has taken every B if asked. The lines are taken in
  // a shuffled round, so that no write waits behind another to its line and the increments
  // come as fast as the port takes them.
  task path_writes(block_idx_t blocks[$], int unsigned count, bit answered, output bit ok);
    line_idx_t round[$];
    env.id_range = 8;
    for (int unsigned i = 0; i < count; i++) begin
      if (round.size() == 0) begin
        foreach (blocks[b]) for (int unsigned l = 0; l < 8; l++) round.push_back({blocks[b], 6'(l)});
        for (int k = round.size() - 1; k > 0; k--) begin
          int j = int'(env.rng.below(k + 1));
          line_idx_t swap = round[k];
          round[k] = round[j];
          round[j] = swap;
        end
      end
      while (env.host.outstanding() >= 16) @(posedge env.vif.clk);
      env.host.write(env.line_txn(1'b1, round.pop_front()));
    end
    ok = 1'b1;
    if (answered) wait_host_answered(200_000, ok);
  endtask

  // Update credits and speculative entries of the path every 500 cycles, with +verbose
  task watch_backlog();
    string name = current_test;
    fork
      begin
        while (!test_abort && current_test == name) begin
          env.wait_cycles(500);
`ifndef IME_TB_NO_PERF
          tb_debug($sformatf("%0d update credits in use, speculative entries l1 %0d l2 %0d l3 %0d, %0d lines written",
                             tb_top.u_perf.upd_now, tb_top.u_perf.lvl_buf[1],
                             tb_top.u_perf.lvl_buf[2], tb_top.u_perf.lvl_buf[3],
                             env.mem.data_writes));
`endif
        end
      end
    join_none
  endtask

  // Puts the path of the hot pages into the speculative buffers before their writes. A page
  // under the other level-1 node is read first, so that every level above level 1 is cached.
  // The counter-block read of a second such page is then held by memory, and its VERI chain,
  // which ends at level 1, cannot pass for that long. Chains pass in order, so the chains of
  // the first hot page's writes keep their speculative entries at every level, and once
  // the buffers are full the later ones queue below level 1.
  task seed_speculative(block_idx_t first, longint unsigned hold, int unsigned writes,
                        output bit ok);
    ime_tb_txn txn;
    block_idx_t one[$];
    read_line({block_idx_t'(9), 6'd1}, txn);
    env.mem.extra_latency[node_addr(0, 64'd12)] = 32'(hold);
    env.host.read(env.line_txn(1'b0, {block_idx_t'(12), 6'd1}));
    env.wait_cycles(20);
    one.push_back(first);
    path_writes(one, writes, 1'b0, ok);
  endtask

  // Writes to three pages under one level-1 node of a 64 KiB region, N = 5, every B taken,
  // N raised to 7, ten more writes to one of the pages, every B taken, and pf_warn_n falls
  // in the next cycle. The first round is that traffic from a clean boot. The second seeds
  // the path's speculative buffers first, so that the chains queue behind full buffers on
  // the one path and hold every update credit, and the third does so with twice as many
  // writes. Each drain within the bound, CLOSED with the model's root, and a recovery that
  // reads every line back.
  task top_drain_path_backlog();
    int unsigned counts[3] = '{200, 200, 400};
    bit seeded[3] = '{1'b0, 1'b1, 1'b1};
    foreach (counts[round]) begin
      bit ok;
      bit used[block_idx_t];
      block_idx_t pages[$];
      block_idx_t hot[$];
      block_idx_t last[$];
      int unsigned upd = 0;
      int unsigned spec_l1 = 0;
      int unsigned spec_l2 = 0;
      int unsigned chains = 0;
      longint unsigned cycles;
      longint unsigned start;
      longint unsigned hold = 3000;
      int unsigned seed_writes = 150;
      string kind = "clean boot";
      if (seeded[round]) kind = "seeded";
      if (round != 0) begin
        env.reset_engine();
        env.begin_test(env.rng.next64());
      end
      env.region_log2 = 16;
      env.stop_loss = 5;
      for (int unsigned b = 0; b < 16; b++) pages.push_back(block_idx_t'(b));
      while (hot.size() < 3) begin
        block_idx_t block = block_idx_t'(env.rng.below(8));
        if (used.exists(block)) continue;
        used[block] = 1'b1;
        hot.push_back(block);
      end
      void'(env.build_image(pages));
      foreach (hot[i]) env.image.first_ctr[hot[i]].minor = '0;
      env.finish_image();
      env.boot_clean(ok);
      if (!ok) return;
      quiet_knobs();
      env.mem.reorder = 1'b1;
      env.mem.latency = 90;
      env.mem.jitter = 10;
      watch_backlog();

      start = cycle;
      if (seeded[round]) begin
        void'($value$plusargs("backlog_hold=%d", hold));
        void'($value$plusargs("backlog_seed_writes=%d", seed_writes));
        seed_speculative(hot[0], hold, seed_writes, ok);
        if (!ok) return;
      end
      path_writes(hot, counts[round], 1'b1, ok);
      if (!ok) return;
      env.write_reg(RegStopLoss, 32'd7);
      env.stop_loss = 7;
      env.model.stop_loss = 7;
      last.push_back(hot[0]);
      path_writes(last, 10, 1'b1, ok);
      if (!ok) return;

`ifndef IME_TB_NO_PERF
      upd = tb_top.u_perf.upd_now;
      spec_l1 = tb_top.u_perf.lvl_buf[1];
      spec_l2 = tb_top.u_perf.lvl_buf[2];
`endif
      $display("MEASURED drain_path_backlog_load on test-top-%s: round %0d (%s), pages %0h %0h %0h, %0d writes then 10, pf_warn_n %0d cycles after the first write, %0d of %0d update credits in use, speculative entries l1 %0d l2 %0d of %0d",
               BuildName, round, kind, hot[0], hot[1], hot[2],
               counts[round] + (seeded[round] ? seed_writes : 0), cycle - start, upd, Cfg.upd_credits,
               spec_l1, spec_l2, Cfg.spec_entries);
      // The bench's bound assertion ends the run one cycle past the bound, so the case names
      // the overrun first
      fork
        drain(cycles, ok);
        begin
          longint unsigned fall;
          wait (env.vif.pf_warn_n == 1'b0);
          fall = cycle;
          while (!env.vif.drain_done && cycle - fall < Cfg.drain_bound) @(negedge env.vif.clk);
          if (!env.vif.drain_done) begin
`ifndef IME_TB_NO_PERF
            upd = tb_top.u_perf.upd_now;
            chains = tb_top.u_perf.drain_chain_ends;
`endif
            tb_error($sformatf("round %0d (%s): drain_done_o still low %0d cycles after pf_warn_n fell, %0d update credits still in use, %0d chains ended since the fall",
                               round, kind, cycle - fall, upd, chains));
            $display("MEASURED drain_path_backlog on test-top-%s: round %0d, drain longer than %0d cycles, %0d update credits still in use and %0d chains ended then",
                     BuildName, round, cycle - fall, upd, chains);
          end
        end
      join
      if (!ok) return;
`ifndef IME_TB_NO_PERF
      chains = tb_top.u_perf.drain_chains_at_start;
`endif
      $display("MEASURED drain_path_backlog on test-top-%s: round %0d, %0d chains live at pf_warn_n, drain %0d cycles (bound %0d)",
               BuildName, round, chains, cycles, Cfg.drain_bound);
      env.wait_accepted(20000, ok);
      if (!ok) return;
      check_drain_record();
      if (test_errors != 0) return;

      // A region this size recovers in a simulation, so every line is read back
      power_cycle();
      boot_recover($sformatf("recovery after the drain of round %0d", round), ok);
      if (!ok) return;
      recovered_traffic();
      if (test_errors != 0) return;
    end
  endtask

  // A lock during a page move

  localparam block_idx_t MovePage = 3;
  localparam line_idx_t LockLine = 'h283;
  int unsigned move_idle_cycles = 256;

  // Progress of the page's move as the ports show it: lines read from memory, lines whose
  // re-encrypted write reached memory, and those whose write has its B
  function void move_progress(output int unsigned read, output int unsigned written,
                              output int unsigned answered, output longint unsigned first);
    read = 0;
    written = 0;
    answered = 0;
    first = 0;
    for (int unsigned l = 0; l < 64; l++) begin
      line_idx_t line = {MovePage, 6'(l)};
      mem_line_t addr = mem_line_t'(line);
      if (env.mem.first_read.exists(addr)) begin
        read++;
        if (first == 0 || env.mem.first_read[addr] < first) first = env.mem.first_read[addr];
      end
      if (!env.model.lines.exists(line)) continue;
      foreach (env.model.lines[line].versions[v]) begin
        if (!env.model.lines[line].versions[v].reencrypted) continue;
        written++;
        if (env.model.lines[line].versions[v].durable) answered++;
        break;
      end
    end
  endfunction

  // Cycles at which the page's re-encrypted lines reached memory, in order
  function void move_write_cycles(ref longint unsigned cycles[$]);
    cycles.delete();
    for (int unsigned l = 0; l < 64; l++) begin
      line_idx_t line = {MovePage, 6'(l)};
      if (!env.model.lines.exists(line)) continue;
      foreach (env.model.lines[line].versions[v]) begin
        if (env.model.lines[line].versions[v].reencrypted) begin
          cycles.push_back(env.model.lines[line].versions[v].cycle_commit);
          break;
        end
      end
    end
    cycles.sort();
  endfunction

  // A 64 KiB region whose page 3 holds line 0 at the top minor, memory answering reads in
  // 80 to 120 cycles, and the write to line 0 that overflows. The write may end either way,
  // because a lock can cut it before its increment. The flipped lines of the page get one
  // data bit flipped on the bus on their first read, which is the page's own read of them.
  task move_setup(line_idx_t flipped[$], output ime_tb_txn overflow, output bit ok);
    block_idx_t pages[$];
    longint unsigned start;
    env.region_log2 = 16;
    for (int unsigned b = 0; b < 16; b++) pages.push_back(block_idx_t'(b));
    void'(env.build_image(pages));
    env.image.first_ctr[MovePage].minor[0] = 7'(MinorMax);
    env.finish_image();
    env.idle_cycles = move_idle_cycles;
    env.boot_clean(ok);
    if (!ok) return;
    quiet_knobs();
    env.mem.reorder = 1'b1;
    env.mem.latency = 80;
    env.mem.jitter = 40;
    env.mem.track_reads = 1'b1;
    foreach (flipped[i]) env.mem.flip_data_once[mem_line_t'(flipped[i])] = 32'(env.rng.below(512));
    env.id_range = 8;
    env.model.mode = ExpectEither;
    overflow = env.line_txn(1'b1, {MovePage, 6'd0});
    env.host.write(overflow);
    start = cycle;
    while (!overflow.addr_done && cycle - start < 2000) @(posedge env.vif.clk);
    env.model.mode = ExpectOkay;
    if (!overflow.addr_done) begin
      tb_abort("the write to line 0 of the page was not accepted");
      ok = 1'b0;
    end
  endtask

  // Wait for the page's first line read at the memory port
  task wait_move_start(output longint unsigned first, output bit ok);
    int unsigned read;
    int unsigned written;
    int unsigned answered;
    longint unsigned start = cycle;
    ok = 1'b1;
    forever begin
      move_progress(read, written, answered, first);
      if (read != 0) return;
      if (cycle - start > 20000) begin
        tb_abort("the page that overflowed was not read for re-encryption within 20,000 cycles");
        ok = 1'b0;
        return;
      end
      @(posedge env.vif.clk);
    end
  endtask

  // A page moved without a fault, with the read of line 0x283 made when the page's first
  // line is read. Gives the cycles, from that first read, at which the page's lines reached
  // memory, and the cycles the read took to its first R beat.
  task move_calibrate(logic [63:0] seed, ref longint unsigned cycles[$],
                      output longint unsigned read_time, output bit ok);
    ime_tb_txn overflow;
    ime_tb_txn probe;
    longint unsigned first;
    longint unsigned start;
    env.begin_test(seed);
    move_setup('{}, overflow, ok);
    if (!ok) return;
    wait_move_start(first, ok);
    if (!ok) return;
    probe = env.line_txn(1'b0, LockLine);
    env.host.read(probe);
    start = cycle;
    while ((env.model.reenc_pages == 0 || !overflow.done) && cycle - start < 20000)
      @(posedge env.vif.clk);
    if (env.model.reenc_pages == 0 || !overflow.done || !probe.done) begin
      tb_abort($sformatf("without a fault the page was not moved within 20,000 cycles (%0d pages moved, write %s)",
                         env.model.reenc_pages, overflow.done ? "answered" : "open"));
      ok = 1'b0;
      return;
    end
    move_write_cycles(cycles);
    foreach (cycles[i]) cycles[i] -= first;
    read_time = probe.rcycle[0] - start;
    tb_info($sformatf("page moved without a fault: lines in memory from %0d to %0d cycles after its first read, read of line %0h answered in %0d",
                      cycles[0], cycles[$], LockLine, read_time));
    env.wait_idle(20000, ok);
  endtask

  // The lock: line 0x283 read with one data bit flipped on the bus, the given number of
  // cycles after the page's first line read. Checks SLVERR on the read, FaultDataTag and the
  // lock, and then the lock's outcome.
  task move_lock(logic [63:0] seed, longint unsigned delay, string moment, bit in_flight_goal,
                 output longint unsigned lock_delay, output bit record_ok, output bit ok);
    ime_tb_txn overflow;
    ime_tb_txn bad;
    longint unsigned first;
    longint unsigned trigger;
    longint unsigned lock_at;
    int unsigned read;
    int unsigned written;
    int unsigned answered;
    longint unsigned unused;
    int unsigned commits;
    record_ok = 1'b0;
    lock_delay = 0;
    env.begin_test(seed);
    move_setup('{}, overflow, ok);
    if (!ok) return;
    wait_move_start(first, ok);
    if (!ok) return;
    while (cycle < first + delay) @(posedge env.vif.clk);
    env.mem.flip_data_once[mem_line_t'(LockLine)] = 32'(env.rng.below(512));
    env.model.line_expect[LockLine] = ime_pkg::AxiSlverr;
    bad = env.line_txn(1'b0, LockLine);
    env.host.read(bad);
    trigger = cycle;
    while (!env.vif.irq && cycle - trigger < 20000) @(posedge env.vif.clk);
    lock_at = cycle;
    lock_delay = lock_at - trigger;
    move_progress(read, written, answered, unused);
    commits = env.nv_store.history.size();
    $display("MEASURED lock_during_move %s on test-top-%s: read of line %0h %0d cycles after the page's first line read, lock %0d cycles later, page then %0d of 64 lines read, %0d written, %0d with their B (%s)",
             current_test, BuildName, LockLine, trigger - first, lock_at - trigger, read,
             written, answered, moment);
    if (!env.vif.irq) begin
      tb_abort($sformatf("%s: no lock within 20,000 cycles of the read with a flipped bit", moment));
      ok = 1'b0;
      return;
    end
    if (in_flight_goal && (read != 64 || answered == 64)) begin
      tb_error($sformatf("%s: premise not met, the lock came with %0d of 64 lines read and %0d with their B, not with the last lines in flight",
                         moment, read, answered));
    end

    wait_txn(bad, 20000, ok);
    if (!ok) return;
    if (bad.rresp[0] != ime_pkg::AxiSlverr) begin
      tb_error($sformatf("%s: read of line %0h with a flipped bit got %s", moment, LockLine,
                         resp_name(bad.rresp[0])));
    end
    env.model.line_expect.delete();
    env.expect_fault(ime_pkg::FaultDataTag, 0, 40'(LockLine));
    lock_outcome(moment, overflow, lock_at, commits, record_ok, ok);
  endtask

  // After a data-tag lock during the move: SLVERR on the write that overflowed, and the
  // lock's CLOSED record with the model's root. A lock leaves only the work already
  // admitted, which the drain bound covers, so the record must follow within that bound,
  // IDLE_CYCLES and the commit.
  task lock_outcome(string moment, ime_tb_txn overflow, longint unsigned lock_at,
                    int unsigned commits, output bit record_ok, output bit ok);
    longint unsigned bound = Cfg.drain_bound + env.idle_cycles + 20;
    int unsigned read;
    int unsigned written;
    int unsigned answered;
    longint unsigned unused;
    ime_pkg::root_record_t record;
    record_ok = 1'b0;
    wait_txn(overflow, 20000, ok);
    if (!ok) return;
    if (overflow.bresp != ime_pkg::AxiSlverr || overflow.run_write[0].matched) begin
      tb_error($sformatf("%s: the write that overflowed got %s and %s memory, expected SLVERR and not written",
                         moment, resp_name(overflow.bresp),
                         overflow.run_write[0].matched ? "reached" : "did not reach"));
    end

    forever begin
      for (int i = commits; i < env.nv_store.history.size(); i++) begin
        if (env.nv_store.history[i].state == ime_pkg::RecClosed) begin
          record = env.nv_store.history[i];
          record_ok = 1'b1;
        end
      end
      if (record_ok || cycle - lock_at > bound) break;
      env.wait_cycles(8);
    end
    move_progress(read, written, answered, unused);
    if (!record_ok) begin
      void'(env.nv_store.newest(record));
      tb_error($sformatf("%s: no CLOSED record within %0d cycles of the lock (drain bound, IDLE_CYCLES %0d and the commit), %0d commits since, newest %s; page %0d of 64 lines written, %0d with their B, %0d pages moved",
                         moment, bound, env.idle_cycles, env.nv_store.history.size() - commits,
                         ime_tb_nv::describe(record), written, answered, env.model.reenc_pages));
    end else begin
      tb_info($sformatf("%s: CLOSED record %0d cycles after the lock, page %0d of 64 lines written, %0d pages moved",
                        moment, env.nv_store.history_cycle[$] - lock_at, written,
                        env.model.reenc_pages));
      if (record.root != env.model.fold()) begin
        tb_error($sformatf("%s: the lock's record %s, model root %h", moment,
                           ime_tb_nv::describe(record), env.model.fold()));
      end
    end
  endtask

  // The lock's moments: at the page's first line read, which is the input of the case, and
  // so that the lock comes as the page's 62nd line reaches memory in a move without a fault.
  // The second read is made that long before, less the time from the read to the lock at
  // the first moment, which is the longer one because the page's reads go ahead of it.
  task move_moments(output logic [63:0] seed, ref longint unsigned cycles[$], output bit ok);
    longint unsigned read_time;
    seed = env.rng.next64();
    move_calibrate(seed, cycles, read_time, ok);
  endtask

  function longint unsigned late_delay(longint unsigned cycles[$], longint unsigned lock_delay);
    longint unsigned target = cycles.size() >= 62 ? cycles[61] : cycles[$];
    return target > lock_delay ? target - lock_delay : 0;
  endfunction

  // pf_warn_n after a lock: drain_done within the bound, HALTED, and the lock's record kept.
  // A drain that does not end is reported without ending the case, so that the next moment
  // still runs.
  task locked_drain(string moment, output bit done);
    longint unsigned start;
    logic [31:0] status;
    ime_pkg::root_record_t newest;
    pf_start();
    start = cycle;
    while (!env.vif.drain_done && cycle - start < Cfg.drain_bound + 2000) @(negedge env.vif.clk);
    done = env.vif.drain_done;
    env.read_reg(RegStatus, status);
    if (!done) begin
      tb_error($sformatf("%s: drain_done_o still low %0d cycles after pf_warn_n fell (bound %0d), STATUS %h",
                         moment, cycle - start, Cfg.drain_bound, status));
      return;
    end
    note_drain(cycle - start);
    tb_info($sformatf("%s: drain took %0d cycles (bound %0d)", moment, cycle - start,
                      Cfg.drain_bound));
    ime_tb_cover::hit("drain_done");
    if (cycle - start > Cfg.drain_bound) begin
      tb_error($sformatf("%s: drain took %0d cycles, more than %0d", moment, cycle - start,
                         Cfg.drain_bound));
    end
    if (env.mem.worst_response > 128) begin
      tb_error($sformatf("memory took %0d cycles to answer during the drain, more than the 128 the bound assumes",
                         env.mem.worst_response));
    end
    if (status[3:0] != StateHalted || !status[StatusDrainDone] || !status[StatusLocked]) begin
      tb_error($sformatf("%s: after the drain STATUS is %h, expected HALTED, DRAIN_DONE and LOCKED",
                         moment, status));
    end
    void'(env.nv_store.newest(newest));
    if (newest.state != ime_pkg::RecClosed || newest.root != env.model.fold()) begin
      tb_error($sformatf("%s: record after the drain %s, model root %h", moment,
                         ime_tb_nv::describe(newest), env.model.fold()));
    end
  endtask

  // The record after a lock during a move, then pf_warn_n: drain_done within the bound
  task top_lock_reenc_inflight();
    bit ok;
    bit record_ok;
    bit done;
    logic [63:0] seed;
    longint unsigned cycles[$];
    longint unsigned delay = 0;
    longint unsigned lock_delay;
    string moments[2] = '{"lock at the page's first read", "lock with the page's last lines in flight"};
    move_idle_cycles = 256;
    move_moments(seed, cycles, ok);
    if (!ok) return;
    foreach (moments[m]) begin
      move_lock(seed, delay, moments[m], m == 1, lock_delay, record_ok, ok);
      if (!ok) return;
      delay = late_delay(cycles, lock_delay);
      locked_drain(moments[m], done);
      if (!done) continue;
      env.wait_accepted(20000, ok);
      if (!ok) return;
    end
  endtask

  // Reset and START after the lock: recovery must bring the region back unlocked, commit
  // CLOSED with the same root, and leave the found counters and the rebuilt tree in memory
  task reboot_after_lock(string moment, output bit ok);
    engine_state_e state;
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] low;
    logic [31:0] high;
    ime_pkg::root_record_t earlier;
    ime_pkg::root_record_t later;
    void'(env.nv_store.newest(earlier));
    env.reset_engine();
    env.start_engine(state, status, ok, recovery_cycles());
    if (!ok) return;
    if (state != StateRunning || status[StatusLocked]) begin
      env.read_reg(RegFaultInfo, info);
      env.read_reg(RegFaultAddrLo, low);
      env.read_reg(RegFaultAddrHi, high);
      tb_error($sformatf("%s: the boot on %s ended in %s with STATUS %h, %s at level %0d address %h",
                         moment, ime_tb_nv::describe(earlier), state_name(state), status,
                         fault_name(ime_pkg::fault_kind_e'(info[3:0])), info[7:4],
                         {high[7:0], low}));
      ok = 1'b0;
      return;
    end
    void'(env.nv_store.newest(later));
    if (later.state != ime_pkg::RecClosed || later.seq != earlier.seq + 1 ||
        later.root != earlier.root) begin
      tb_error($sformatf("%s: record after recovery is %s, expected CLOSED seq %0d root %h", moment,
                         ime_tb_nv::describe(later), earlier.seq + 1, earlier.root));
    end
    env.wait_idle(20000, ok);
    if (!ok) return;
    env.model.check_memory_counters(env.store, 1'b1);
    env.model.check_memory_nodes(env.store);
  endtask

  // The record after a lock during a move, reset, START: recovery brings the region back
  // and every line reads back as its last acknowledged plaintext, line 0 of the page as it
  // was before the write that got SLVERR
  task top_lock_reenc_reboot();
    bit ok;
    bit record_ok;
    logic [63:0] seed;
    longint unsigned cycles[$];
    longint unsigned delay = 0;
    longint unsigned lock_delay;
    string moments[2] = '{"lock at the page's first read", "lock with the page's last lines in flight"};
    move_idle_cycles = 64;
    move_moments(seed, cycles, ok);
    if (!ok) return;
    foreach (moments[m]) begin
      move_lock(seed, delay, moments[m], m == 1, lock_delay, record_ok, ok);
      if (!ok) return;
      delay = late_delay(cycles, lock_delay);
      env.wait_idle(20000, ok);
      if (!ok) return;

      // Without the record the boot locks on the OPEN one, which the case shows as well
      reboot_after_lock(moments[m], ok);
      if (!ok) continue;
      readback_region(ok);
      if (!ok) return;
    end
  endtask

  // Every line of the region read back, the page settled, and a write to every written line
  task readback_region(output bit ok);
    for (longint unsigned index = 0; index < 64'd1 << (env.region_log2 - 6); index++) begin
      void'(env.model.line_state(line_idx_t'(index)));
    end
    env.readback_all(ok);
    if (!ok) return;
    env.model.check_reenc_settled();
    recovered_traffic();
  endtask

  // Bus faults on the page's own reads

  // A fault logged on one of the given lines. Which of them fails first depends on the order
  // in which memory answers the page's reads.
  task expect_fault_among(ime_pkg::fault_kind_e kind, line_idx_t lines[$]);
    logic [31:0] low;
    logic [31:0] high;
    line_idx_t logged = lines[0];
    env.read_reg(RegFaultAddrLo, low);
    env.read_reg(RegFaultAddrHi, high);
    foreach (lines[i]) if (40'(lines[i]) == {high[7:0], low}) logged = lines[i];
    env.expect_fault(kind, 0, 40'(logged));
  endtask

  // Lines of the moving page read with one data bit flipped on the bus, each on its first
  // read only, while memory keeps every line intact. A failed check is a data-tag fault on
  // one of those lines and a lock, and the lock's outcome follows. Memory holds the whole
  // page, so reset and START must recover the region with every line as last acknowledged.
  task reenc_bus_fault(line_idx_t flipped[$], string moment);
    bit ok;
    bit record_ok;
    ime_tb_txn overflow;
    longint unsigned first;
    longint unsigned lock_at;
    int unsigned commits;
    int unsigned read;
    int unsigned written;
    int unsigned answered;
    longint unsigned unused;
    string reads = "";
    move_idle_cycles = 64;
    move_setup(flipped, overflow, ok);
    if (!ok) return;
    commits = env.nv_store.history.size();
    wait_move_start(first, ok);
    if (!ok) return;
    while (!env.vif.irq && cycle - first < 20000) @(posedge env.vif.clk);
    lock_at = cycle;
    if (!env.vif.irq) begin
      tb_abort($sformatf("%s: no lock within 20,000 cycles of the page's first line read", moment));
      return;
    end
    expect_fault_among(ime_pkg::FaultDataTag, flipped);
    lock_outcome(moment, overflow, lock_at, commits, record_ok, ok);
    if (!ok) return;
    env.wait_idle(20000, ok);
    if (!ok) return;

    // Each flip must have met the line's first read, and a page that completes reads every
    // line
    foreach (flipped[i]) begin
      mem_line_t addr = mem_line_t'(flipped[i]);
      if (!env.mem.first_read.exists(addr)) begin
        tb_error($sformatf("%s: line %0h of the page was never read", moment, flipped[i]));
        reads = {reads, $sformatf(", line %0h not read", flipped[i])};
        continue;
      end
      if (!env.mem.flipped_read.exists(addr) || env.mem.flipped_read[addr] != env.mem.first_read[addr]) begin
        tb_error($sformatf("%s: premise not met, line %0h was not flipped on its first read",
                           moment, flipped[i]));
      end
      reads = {reads, $sformatf(", line %0h read %0d times", flipped[i], env.mem.reads_taken[addr])};
    end
    move_progress(read, written, answered, unused);
    $display("MEASURED reenc_bus_fault %s on test-top-%s: lock %0d cycles after the page's first line read%s, %0d of 64 lines moved (%s)",
             current_test, BuildName, lock_at - first, reads, written, moment);
    if (env.model.reenc_pages != 1) begin
      tb_error($sformatf("%s: the page was not completed under the lock, %0d of 64 lines re-encrypted in memory",
                         moment, written));
    end

    reboot_after_lock(moment, ok);
    if (!ok) return;
    readback_region(ok);
  endtask

  // Two consecutive lines, as one bus event over both would
  task top_reenc_bus_fault_lines();
    line_idx_t flipped[$];
    line_idx_t line = {MovePage, 6'(8 + env.rng.below(48))};
    flipped.push_back(line);
    flipped.push_back(line + 1);
    reenc_bus_fault(flipped, "two consecutive lines flipped");
  endtask

  // One line from each third of the page, line 0 aside
  task top_reenc_bus_fault_spread();
    line_idx_t flipped[$];
    flipped.push_back({MovePage, 6'(1 + env.rng.below(20))});
    flipped.push_back({MovePage, 6'(22 + env.rng.below(20))});
    flipped.push_back({MovePage, 6'(43 + env.rng.below(21))});
    reenc_bus_fault(flipped, "three lines apart flipped");
  endtask
