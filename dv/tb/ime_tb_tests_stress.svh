// Handshake stress cases, included in ime_tb_tests

  // Stall levels in percent of cycles. Each host and memory channel knob takes one of them
  // for a phase of its own, and now and then every channel takes the top two together.
  int unsigned stress_levels[5] = '{0, 20, 45, 70, 90};
  int unsigned stress_generation;
  bit stress_phases_on;
  bit stress_count_on;
  longint unsigned stress_b_taken;
  longint unsigned stress_r_taken;
  longint unsigned fault_cycle;
  bit refuse_after_fault;
  longint unsigned fault_margin = 16;

  ime_tb_txn stress_issued[$];
  bit fill_separate;
  bit fill_read[line_idx_t];
  bit fill_written[line_idx_t];
  int unsigned stress_written[line_idx_t];
  block_idx_t stress_pages[$];
  line_idx_t stress_hot[3];
  line_idx_t stress_avoid[$];

  function longint unsigned stress_budget(string name);
    longint unsigned bursts = BuildName == "large" ? 700 : 400;
    void'($value$plusargs("stress_bursts=%d", bursts));
    case (name)
      "top_stress_mixed": return 150 * bursts + 40_000;
      "top_stress_fill_release", "top_stress_tamper_line", "top_stress_tamper_node":
      return 60_000;
      default: return 0;
    endcase
  endfunction

  // Setup

  // Four adjacent hot pages under one level-1 node and twelve pages spread over the region,
  // with minors low enough that no line can overflow within a case. Blocks at or above
  // avoid_from stay out of the traffic.
  task stress_boot(int unsigned region_log2, block_idx_t extra[$], block_idx_t avoid_from,
                   output bit ok);
    block_idx_t blocks[$];
    stress_pages.delete();
    stress_written.delete();
    stress_issued.delete();
    stress_avoid.delete();
    env.region_log2 = region_log2;
    for (int unsigned b = 0; b < 4; b++) stress_pages.push_back(block_idx_t'(b));
    while (stress_pages.size() < 16) begin
      block_idx_t block = block_idx_t'(env.rng.range(8, avoid_from - 1));
      bit seen = 1'b0;
      foreach (stress_pages[i]) seen |= stress_pages[i] == block;
      if (!seen) stress_pages.push_back(block);
    end
    blocks = stress_pages;
    foreach (extra[i]) blocks.push_back(extra[i]);
    void'(env.build_image(blocks));
    foreach (blocks[b]) begin
      for (int off = 0; off < 64; off++) begin
        env.image.first_ctr[blocks[b]].minor[off] = 7'(env.rng.below(16));
      end
    end
    env.finish_image();
    foreach (stress_hot[i]) stress_hot[i] = line_idx_t'(64 * env.rng.below(4) + env.rng.below(64));
    stress_hot[1] = stress_hot[0] ^ 1;
    env.boot_clean(ok);
    if (!ok) return;
    env.id_range = 48;
    env.mem.r_hold = 1'b1;
    env.mem.jitter = 40;
    env.mem.reorder = 1'b1;
  endtask

  // Stall knobs

  function int unsigned stress_level(ime_tb_rand rng);
    return stress_levels[int'(rng.below(5))];
  endfunction

  function void stress_set_knobs(ime_tb_rand rng);
    bit together = rng.chance(20);
    int unsigned high = rng.chance(50) ? stress_levels[4] : stress_levels[3];
    env.host.aw_gap = together ? high : stress_level(rng);
    env.host.w_gap = together ? high : stress_level(rng);
    env.host.ar_gap = together ? high : stress_level(rng);
    env.host.b_stall = together ? high : stress_level(rng);
    env.host.r_stall = together ? high : stress_level(rng);
    env.mem.aw_stall = together ? high : stress_level(rng);
    env.mem.w_stall = together ? high : stress_level(rng);
    env.mem.ar_stall = together ? high : stress_level(rng);
    env.mem.b_gap = together ? high : stress_level(rng);
    env.mem.r_gap = together ? high : stress_level(rng);
    env.nv.stall = together ? high : stress_level(rng);
  endfunction

  // New stall levels every 200 to 1,500 cycles until the case stops the phases
  task stress_phases(int unsigned generation, logic [63:0] seed);
    ime_tb_rand rng = new(seed);
    while (stress_generation == generation && stress_phases_on) begin
      longint unsigned length = rng.range(200, 1500);
      stress_set_knobs(rng);
      for (longint unsigned i = 0; i < length && stress_phases_on; i++) begin
        @(posedge env.vif.clk);
      end
    end
  endtask

  function void stress_quiet_knobs();
    env.host.set_stalls(10, 10);
    env.mem.set_stalls(10, 10);
    env.nv.stall = 20;
  endfunction

  // Host B and R handshakes counted at the port, and the first cycle with irq_o high. From
  // that cycle on every new request must be refused, if the case asks for it.
  task stress_monitor(int unsigned generation);
    while (stress_generation == generation) begin
      @(negedge env.vif.clk);
      if (env.vif.rst_n && env.vif.irq && fault_cycle == 0) begin
        fault_cycle = cycle;
        if (refuse_after_fault) env.model.mode = ExpectRefuse;
      end
      #1;
      if (!stress_count_on || !env.vif.rst_n) continue;
      if (env.vif.host_rsp.b_valid && env.vif.host_req.b_ready) stress_b_taken++;
      if (env.vif.host_rsp.r_valid && env.vif.host_req.r_ready) stress_r_taken++;
    end
  endtask

  task stress_start(bit phases);
    stress_generation++;
    stress_b_taken = 0;
    stress_r_taken = 0;
    stress_count_on = 1'b1;
    fault_cycle = 0;
    refuse_after_fault = 1'b0;
    stress_phases_on = phases;
    fork
      stress_monitor(stress_generation);
    join_none
    if (phases) begin
      logic [63:0] seed = env.rng.next64();
      fork
        stress_phases(stress_generation, seed);
      join_none
    end
  endtask

  // Traffic

  // Same line, same page, or any line of any stress page, as reads, full-line writes,
  // partial and narrow writes, and bursts over several lines
  function ime_tb_txn stress_burst(bit write);
    bit partial;
    int unsigned pick;
    line_idx_t hot;
    line_idx_t hot_page;
    line_idx_t page_base;
    int page;
    partial = env.rng.chance(35);
    pick = int'(env.rng.below(100));
    hot = stress_hot[int'(env.rng.below(3))];
    hot_page = line_idx_t'({hot[ime_pkg::LineIdxWidth-1:6], 6'd0});
    page = int'(env.rng.below(stress_pages.size()));
    page_base = line_idx_t'({stress_pages[page], 6'd0});
    if (pick < 25) return env.random_burst(write, hot, 1, partial);
    if (pick < 45) return env.random_burst(write, hot_page, 64, partial);
    if (pick < 80) return env.line_txn(write, page_base + line_idx_t'(env.rng.below(64)));
    return env.random_burst(write, page_base, 64, partial);
  endfunction

  function bit stress_allowed(ime_tb_txn txn);
    foreach (txn.run_line[r]) begin
      foreach (stress_avoid[a]) if (txn.run_line[r] == stress_avoid[a]) return 1'b0;
    end
    if (txn.write) return write_allowed(txn, stress_written, MinorMax - 20);
    return 1'b1;
  endfunction

  function void stress_send(ime_tb_txn txn);
    if (txn.write) begin
      count_writes(txn, stress_written);
      env.host.write(txn);
    end else begin
      env.host.read(txn);
    end
    stress_issued.push_back(txn);
  endfunction

  // Within a fill that keeps lines separate, no line is written twice or both read and
  // written, so no request waits at its line for another and the queues fill up
  function bit fill_allowed(ime_tb_txn txn);
    if (!fill_separate) return 1'b1;
    foreach (txn.run_line[r]) begin
      if (fill_written.exists(txn.run_line[r])) return 1'b0;
      if (txn.write && fill_read.exists(txn.run_line[r])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void fill_note(ime_tb_txn txn);
    foreach (txn.run_line[r]) begin
      if (txn.write) fill_written[txn.run_line[r]] = 1'b1;
      else fill_read[txn.run_line[r]] = 1'b1;
    end
  endfunction

  // A read of a line of a spread page stands in once nothing else is allowed
  function ime_tb_txn stress_pick(bit write);
    for (int tries = 0; tries < 1000; tries++) begin
      ime_tb_txn txn = stress_burst(write);
      if (stress_allowed(txn) && fill_allowed(txn)) return txn;
    end
    return env.line_txn(1'b0, line_idx_t'({stress_pages[15], 6'd0}));
  endfunction

  function ime_tb_txn stress_next(int unsigned write_percent);
    return stress_pick(env.rng.chance(write_percent));
  endfunction

  // Bursts issued as fast as the host may, never more than in_flight open or queued
  task stress_traffic(int unsigned bursts, int unsigned write_percent, int unsigned in_flight);
    for (int unsigned i = 0; i < bursts; i++) begin
      while (env.host.outstanding() >= in_flight) @(posedge env.vif.clk);
      stress_send(stress_next(write_percent));
    end
  endtask

  function int unsigned open_lines(ref ime_tb_txn list[$]);
    int unsigned count = 0;
    foreach (list[i]) count += list[i].runs();
    return count;
  endfunction

  // Memory stops answering on every channel, one and a half times as many bursts as the
  // engine has read and write lines are queued back to back with the target in the middle,
  // and memory is released once the host port has taken nothing for 400 cycles
  task stress_fill(int unsigned release_level, bit separate, ime_tb_txn target, output bit ok);
    int unsigned reads = 3 * Cfg.rd_outstanding / 2;
    int unsigned writes = 3 * Cfg.wr_outstanding / 2;
    int unsigned total = reads + writes;
    longint unsigned taken;
    longint unsigned quiet_since;
    fill_separate = separate;
    fill_read.delete();
    fill_written.delete();
    if (target != null) fill_note(target);
    env.mem.set_stalls(100, 100);
    env.host.set_stalls(0, 0);
    for (int unsigned i = 0; i < total; i++) begin
      bit write = env.rng.below(reads + writes) < writes;
      ime_tb_txn txn;
      if (target != null && i == total / 2) begin
        if (target.write) env.host.write(target);
        else env.host.read(target);
        stress_issued.push_back(target);
        target_queued();
      end
      txn = stress_pick(write);
      fill_note(txn);
      stress_send(txn);
      if (write) writes--;
      else reads--;
    end

    // Filled once the port has stopped taking requests
    taken = env.host.reads.size() + env.host.writes.size();
    quiet_since = cycle;
    while (cycle - quiet_since < 400) begin
      @(posedge env.vif.clk);
      if (env.host.reads.size() + env.host.writes.size() != taken) begin
        taken = env.host.reads.size() + env.host.writes.size();
        quiet_since = cycle;
      end
    end
    tb_info($sformatf(
            "memory stalled: %0d read lines and %0d write lines accepted and open (limits %0d, %0d), %0d bursts queued",
            open_lines(env.host.reads), open_lines(env.host.writes), Cfg.rd_outstanding,
            Cfg.wr_outstanding, env.host.aw_queue.size() + env.host.ar_queue.size()));

    env.mem.set_stalls(release_level, release_level);
    env.host.set_stalls(release_level / 2, release_level / 2);
    env.wait_idle(400_000, ok);
    fill_separate = 1'b0;
  endtask

  // A target is queued: every line in flight may now be cut by the coming lock
  function void target_queued();
    foreach (env.host.writes[i]) begin
      foreach (env.host.writes[i].run_either[r]) env.host.writes[i].run_either[r] = 1'b1;
    end
    foreach (env.host.reads[i]) begin
      foreach (env.host.reads[i].run_either[r]) env.host.reads[i].run_either[r] = 1'b1;
    end
    env.model.mode = ExpectEither;
    env.model.skip_limit = 64;
    refuse_after_fault = 1'b1;
  endfunction

  // Checks

  // Every burst was taken and answered once: each write one B after all of its W beats,
  // each read all of its beats, and no handshake at the port beyond those
  function void stress_check_responses();
    longint unsigned b_expected = 0;
    longint unsigned r_expected = 0;
    int unsigned unanswered = 0;
    foreach (stress_issued[i]) begin
      ime_tb_txn txn = stress_issued[i];
      if (!txn.addr_done || !txn.done) begin
        if (unanswered++ < 8) tb_error($sformatf("%s was never answered", txn.describe()));
        continue;
      end
      if (txn.write) begin
        b_expected++;
        if (txn.w_sent != txn.beats()) begin
          tb_error($sformatf("%s: %0d of %0d W beats taken", txn.describe(), txn.w_sent,
                             txn.beats()));
        end
      end else begin
        r_expected += txn.beats();
        if (txn.rdata.size() != txn.beats()) begin
          tb_error($sformatf("%s: %0d R beats for %0d", txn.describe(), txn.rdata.size(),
                             txn.beats()));
        end
      end
    end
    if (stress_b_taken != b_expected || stress_r_taken != r_expected) begin
      tb_error($sformatf(
               "host port gave %0d B and %0d R beats for %0d write bursts and %0d read beats",
               stress_b_taken, stress_r_taken, b_expected, r_expected));
    end
    tb_info($sformatf("%0d bursts, %0d B and %0d R beats, each answered once",
                      stress_issued.size(), stress_b_taken, stress_r_taken));
  endfunction

  // Around a lock: a line answered well before the fault report is OKAY, a request taken
  // after it is refused, and the target is refused with poison. The margin covers the
  // report's own latency, which the specification does not give.
  function void stress_check_fault_split(ime_tb_txn target);
    longint unsigned margin = fault_margin;
    if (fault_cycle == 0) begin
      tb_error("irq_o never rose for the fault");
      return;
    end
    if (!target.done) return;
    if (target.write && target.bresp != ime_pkg::AxiSlverr) begin
      tb_error($sformatf("%s saw the failed check and was answered %s", target.describe(),
                         resp_name(target.bresp)));
    end
    foreach (target.rresp[n]) begin
      if (target.rresp[n] != ime_pkg::AxiSlverr) begin
        tb_error($sformatf("%s saw the failed check and beat %0d was answered %s",
                           target.describe(), n, resp_name(target.rresp[n])));
        break;
      end
    end
    foreach (stress_issued[i]) begin
      ime_tb_txn txn = stress_issued[i];
      if (txn == target || !txn.done) continue;
      if (txn.write) begin
        if (txn.cycle_done + margin < fault_cycle && txn.bresp != ime_pkg::AxiOkay) begin
          tb_error($sformatf("%s answered %s at cycle %0d, before the fault at %0d",
                             txn.describe(), resp_name(txn.bresp), txn.cycle_done, fault_cycle));
        end
        if (txn.cycle_addr > fault_cycle && txn.bresp != ime_pkg::AxiSlverr) begin
          tb_error($sformatf("%s taken at cycle %0d after the fault and answered %s",
                             txn.describe(), txn.cycle_addr, resp_name(txn.bresp)));
        end
      end else begin
        foreach (txn.rresp[n]) begin
          if (txn.rcycle[n] + margin < fault_cycle && txn.rresp[n] != ime_pkg::AxiOkay) begin
            tb_error($sformatf("%s beat %0d answered %s at cycle %0d, before the fault at %0d",
                               txn.describe(), n, resp_name(txn.rresp[n]), txn.rcycle[n],
                               fault_cycle));
            break;
          end
          if (txn.cycle_addr > fault_cycle && txn.rresp[n] != ime_pkg::AxiSlverr) begin
            tb_error($sformatf("%s taken at cycle %0d after the fault and answered %s",
                               txn.describe(), txn.cycle_addr, resp_name(txn.rresp[n])));
            break;
          end
        end
      end
    end
  endfunction

  // The fault log holds exactly one report, of the given kind, level and address
  task expect_single_fault(ime_pkg::fault_kind_e kind, int unsigned level, logic [39:0] address);
    logic [31:0] info;
    env.expect_fault(kind, level, address);
    env.read_reg(RegFaultInfo, info);
    if (info[31:16] != 16'd1) begin
      tb_error($sformatf("FAULT_INFO counts %0d faults for one failed check", info[31:16]));
    end
  endtask

  // Under the lock more stressed traffic is answered SLVERR and writes nothing
  task stress_locked_traffic(int unsigned bursts, output bit ok);
    longint unsigned writes_before;
    env.wait_idle(400_000, ok);
    if (!ok) return;
    env.model.mode = ExpectRefuse;
    writes_before = env.mem.data_writes;
    stress_traffic(bursts, 50, 4 * (Cfg.rd_outstanding + Cfg.wr_outstanding));
    env.wait_idle(400_000, ok);
    if (env.mem.data_writes != writes_before) begin
      tb_error($sformatf("%0d data writes reached memory for requests made under the lock",
                         env.mem.data_writes - writes_before));
    end
  endtask

  task stress_stop();
    stress_phases_on = 1'b0;
    stress_count_on = 1'b0;
    refuse_after_fault = 1'b0;
    stress_generation++;
    stress_quiet_knobs();
  endtask

  // Cases

  // Mixed traffic under changing stalls on every channel, with the host keeping up to twice
  // the engine's read and write lines in bursts open or queued
  task top_stress_mixed();
    bit ok;
    block_idx_t none[$];
    int unsigned bursts = BuildName == "large" ? 700 : 400;
    int unsigned in_flight = 2 * (Cfg.rd_outstanding + Cfg.wr_outstanding);
    void'($value$plusargs("stress_bursts=%d", bursts));
    stress_boot(30, none, block_idx_t'(64'd1 << 18), ok);
    if (!ok) return;
    stress_start(1'b1);
    stress_traffic(bursts, 50, in_flight);
    env.wait_idle(400_000, ok);
    stress_stop();
    if (!ok) return;
    stress_check_responses();
    env.check_invariants();
  endtask

  // Queues filled while memory stalls and released at three levels, first on cold counters.
  // The second round lets requests meet at their lines.
  task top_stress_fill_release();
    bit ok;
    block_idx_t none[$];
    int unsigned levels[3] = '{0, 40, 80};
    stress_boot(30, none, block_idx_t'(64'd1 << 18), ok);
    if (!ok) return;
    stress_start(1'b0);
    foreach (levels[round]) begin
      stress_fill(levels[round], round != 1, null, ok);
      if (!ok) break;
    end
    stress_stop();
    if (!ok) return;
    stress_check_responses();
    env.check_invariants();
  endtask

  // A data bit of an untouched line of a hot page flipped, and that line read once in the
  // middle of a filled queue. Stressed traffic before and after.
  task top_stress_tamper_line();
    bit ok;
    block_idx_t none[$];
    ime_tb_txn target;
    line_idx_t line;
    int unsigned flipped;
    int unsigned mixed = BuildName == "large" ? 200 : 100;
    int unsigned in_flight = 2 * (Cfg.rd_outstanding + Cfg.wr_outstanding);
    stress_boot(30, none, block_idx_t'(64'd1 << 18), ok);
    if (!ok) return;
    do line = line_idx_t'(64 * env.rng.below(4) + env.rng.below(64));
    while (line == stress_hot[0] || line == stress_hot[1] || line == stress_hot[2]);
    stress_avoid.push_back(line);
    stress_start(1'b1);
    stress_traffic(mixed, 50, in_flight);
    env.wait_idle(400_000, ok);
    if (!ok) return;

    flipped = int'(env.rng.below(512));
    tb_info($sformatf("line %h tampered, bit %0d", line, flipped));
    env.store.flip_data_bit(mem_line_t'(line), flipped);
    env.model.line_expect[line] = ime_pkg::AxiSlverr;
    target = env.line_txn(1'b0, line);
    stress_phases_on = 1'b0;
    stress_fill(40, 1'b1, target, ok);
    if (!ok) return;
    stress_check_fault_split(target);
    expect_single_fault(ime_pkg::FaultDataTag, 0, 40'(line));

    stress_phases_on = 1'b1;
    fork
      stress_phases(stress_generation, env.rng.next64());
    join_none
    stress_locked_traffic(mixed / 2, ok);
    stress_stop();
    if (!ok) return;
    stress_check_responses();
    env.store.flip_data_bit(mem_line_t'(line), flipped);
    env.model.check_memory_lines(env.store);
    check_lock_record(1'b1);
  endtask

  // A node entry off the path flipped at a random level below the top, in a subtree that
  // only the target reads. The target reads a line there in the middle of a filled queue.
  task top_stress_tamper_node();
    bit ok;
    ime_tb_txn target;
    block_idx_t extra[$];
    block_idx_t block;
    longint unsigned cycles;
    int unsigned level = int'(env.rng.range(1, TreeLevels - 1));
    logic [63:0] nodes_at_level = 64'd1 << (RegionLog2Max - 12 - 3 * level);
    logic [63:0] node = nodes_at_level - 1;
    int unsigned mixed = BuildName == "large" ? 200 : 100;
    int unsigned in_flight = 2 * (Cfg.rd_outstanding + Cfg.wr_outstanding);
    block = block_idx_t'((node << (3 * level)) + env.rng.below(64'd1 << (3 * level)));
    extra.push_back(block);
    stress_boot(RegionLog2Max, extra, block_idx_t'(node << (3 * level)), ok);
    if (!ok) return;
    tb_info($sformatf("tampered level-%0d node %h, read of block %h", level, node, block));
    stress_start(1'b1);
    stress_traffic(mixed, 50, in_flight);
    env.wait_idle(400_000, ok);
    if (!ok) return;

    tamper_node(level, block);
    target = env.line_txn(1'b0, line_idx_t'({block, 6'(env.rng.below(64))}));
    env.model.line_expect[target.run_line[0]] = ime_pkg::AxiSlverr;
    stress_phases_on = 1'b0;
    stress_fill(40, 1'b1, target, ok);
    if (!ok) return;
    stress_check_fault_split(target);
    expect_single_fault(ime_pkg::FaultNode, level, 40'(node));

    stress_phases_on = 1'b1;
    fork
      stress_phases(stress_generation, env.rng.next64());
    join_none
    stress_locked_traffic(mixed / 2, ok);
    stress_stop();
    if (!ok) return;
    stress_check_responses();
    env.model.check_memory_lines(env.store);

    // The failed node check holds its chains, so neither a quiet period nor a drain commits
    env.wait_cycles(env.idle_cycles + 3000);
    drain(cycles, ok);
    foreach (env.nv_store.history_cycle[i]) begin
      if (env.nv_store.history_cycle[i] > fault_cycle + fault_margin) begin
        tb_error($sformatf("record %s committed at cycle %0d, after the node fault at %0d",
                           ime_tb_nv::describe(env.nv_store.history[i]),
                           env.nv_store.history_cycle[i], fault_cycle));
      end
    end
  endtask
