  // Cases on when a line stops counting toward the host port's limits and on the addresses
  // taken ahead of their lines, included in ime_tb_tests

  localparam int unsigned AddressesAhead = 4;

  int unsigned rule_generation;
  int unsigned rule_read_held_max;
  int unsigned rule_write_held_max;
  bit rule_read_over_seen;
  bit rule_write_over_seen;
  int unsigned rule_next_page;
  int unsigned rule_next_offset;
  int unsigned rule_last_page;
  ime_tb_txn rule_sent[$];

  function longint unsigned limit_rules_budget(string name);
    case (name)
      "top_limit_read_release", "top_limit_write_release": return 10_000;
      "top_limit_write_slow_w", "top_limit_long_burst": return 12_000;
      default: return 0;
    endcase
  endfunction

  // Setup

  // Single lines come from the first pages through limit_line, and runs of consecutive lines
  // from the pages after them. Every page has its counter block cached.
  task rule_boot(int unsigned single_pages, int unsigned run_pages, output bit ok);
    limit_boot(single_pages + run_pages, ok);
    if (!ok) return;
    limit_pages = single_pages;
    rule_next_page = single_pages;
    rule_next_offset = 0;
    rule_last_page = single_pages + run_pages;
    rule_sent.delete();
  endtask

  // A full-line INCR burst of the bus size over a run of fresh lines inside one page
  function ime_tb_txn rule_run(bit write, int unsigned lines, int unsigned id);
    ime_tb_txn txn;
    if (rule_next_offset + lines > 64) begin
      rule_next_page++;
      rule_next_offset = 0;
    end
    if (rule_next_page >= rule_last_page) tb_abort("limit rule case ran out of fresh pages");
    txn = new(write, 8'(id), addr_t'({line_idx_t'(64 * rule_next_page + rule_next_offset), 6'h0}),
              lines * BeatsPerLine - 1, SizeLog2, ime_pkg::AxiBurstIncr);
    if (write) txn.fill_write(env.rng, 1'b0);
    rule_next_offset += lines;
    return txn;
  endfunction

  function void rule_send(ime_tb_txn txn);
    stress_send(txn);
    rule_sent.push_back(txn);
  endfunction

  // Counts

  function int unsigned rule_accepted(bit write);
    int unsigned count = 0;
    foreach (rule_sent[i]) if (rule_sent[i].write == write && rule_sent[i].addr_done) count++;
    return count;
  endfunction

  function int unsigned rule_issued(bit write);
    int unsigned count = 0;
    foreach (rule_sent[i]) begin
      if (rule_sent[i].write != write) continue;
      foreach (rule_sent[i].run_line[r]) begin
        if (env.mem.access_count.exists(mem_line_t'(rule_sent[i].run_line[r]))) count++;
      end
    end
    return count;
  endfunction

  // Lines that the rules count and that are seen to have started, because memory took their
  // access. A read line counts until its last R beat is taken. A write line counts until
  // its burst's B is taken, except in a burst with more lines than the write limit, where a
  // line stops counting once memory has answered its write.
  function int unsigned rule_reads_held();
    int unsigned count = 0;
    foreach (env.host.reads[i]) begin
      ime_tb_txn txn = env.host.reads[i];
      foreach (txn.run_line[r]) begin
        if (env.mem.access_count.exists(mem_line_t'(txn.run_line[r])) &&
            txn.rdata.size() <= txn.run_last[r])
          count++;
      end
    end
    return count;
  endfunction

  function int unsigned rule_writes_held();
    int unsigned count = 0;
    foreach (env.host.writes[i]) begin
      ime_tb_txn txn = env.host.writes[i];
      bit long_burst = txn.runs() > Cfg.wr_outstanding;
      foreach (txn.run_line[r]) begin
        mem_line_t line = mem_line_t'(txn.run_line[r]);
        if (!env.mem.access_count.exists(line)) continue;
        if (long_burst && !env.mem.data_writes_out.exists(line)) continue;
        count++;
      end
    end
    return count;
  endfunction

  function void rule_sample();
    int unsigned reads = rule_reads_held();
    int unsigned writes = rule_writes_held();
    if (reads > rule_read_held_max) rule_read_held_max = reads;
    if (writes > rule_write_held_max) rule_write_held_max = writes;
    if (reads > Cfg.rd_outstanding && !rule_read_over_seen) begin
      tb_error($sformatf("%0d read lines issued to memory before their last R beat was taken, limit %0d",
                         reads, Cfg.rd_outstanding));
      rule_read_over_seen = 1'b1;
    end
    if (writes > Cfg.wr_outstanding && !rule_write_over_seen) begin
      tb_error($sformatf("%0d write lines issued to memory that still count, limit %0d", writes,
                         Cfg.wr_outstanding));
      rule_write_over_seen = 1'b1;
    end
  endfunction

  task rule_monitor(int unsigned generation, string name);
    while (rule_generation == generation && current_test == name) begin
      @(negedge env.vif.clk);
      #2;
      if (env.vif.rst_n) rule_sample();
    end
  endtask

  task rule_start();
    rule_generation++;
    rule_read_held_max = 0;
    rule_write_held_max = 0;
    rule_read_over_seen = 1'b0;
    rule_write_over_seen = 1'b0;
    fork
      rule_monitor(rule_generation, current_test);
    join_none
  endtask

  // Waits until no address is accepted and no line issued for the given quiet time
  task rule_settle(longint unsigned quiet, longint unsigned timeout);
    longint unsigned start = cycle;
    longint unsigned since = cycle;
    int unsigned last = 0;
    while (cycle - since < quiet && cycle - start < timeout) begin
      int unsigned now = rule_accepted(1'b0) + rule_accepted(1'b1) + rule_issued(1'b0) +
          rule_issued(1'b1);
      if (now != last) begin
        last  = now;
        since = cycle;
      end
      @(posedge env.vif.clk);
    end
    if (cycle - since < quiet) tb_error($sformatf("port still moving after %0d cycles", timeout));
  endtask

  // Addresses accepted and lines issued against what the rules give
  function void rule_expect(string phase, bit write, int unsigned accepted, int unsigned issued);
    string what = write ? "AW" : "AR";
    $display("MEASURED test-top-%s %s %s accepted %0d (expected %0d), lines issued %0d (expected %0d), held now %0d",
             BuildName, phase, what, rule_accepted(write), accepted, rule_issued(write), issued,
             write ? rule_writes_held() : rule_reads_held());
    if (rule_accepted(write) != accepted) begin
      tb_error($sformatf("%s: %0d %s handshakes, expected %0d", phase, rule_accepted(write), what,
                         accepted));
    end
    if (rule_issued(write) != issued) begin
      tb_error($sformatf("%s: %0d lines issued to memory, expected %0d", phase, rule_issued(write),
                         issued));
    end
  endfunction

  // One-line bursts against a held channel

  // The line limit fills with RREADY or BREADY low, the port takes exactly four more
  // addresses and then holds AxREADY low. Each line released by its last R beat or its B
  // lets exactly one more line start and one more address in. On the small build the first
  // beats of a line are taken alone first, and nothing may move until its last beat.
  task rule_release(bit write);
    bit ok;
    int unsigned limit = write ? Cfg.wr_outstanding : Cfg.rd_outstanding;
    int unsigned sent = limit + AddressesAhead + 12;
    string phase = write ? "write_release" : "read_release";
    rule_boot(BuildName == "large" ? 4 : 2, 0, ok);
    if (!ok) return;
    stress_start(1'b0);
    quiet_knobs();
    limit_memory(100, 50);
    env.host.r_stall = 0;
    env.host.b_stall = 0;
    if (write) env.host.b_allowed = 0;
    else env.host.r_allowed = 0;
    rule_start();
    for (int unsigned i = 0; i < sent; i++) rule_send(limit_txn(write, i % 256));
    rule_settle(600, 8000);
    rule_expect({phase, "_held"}, write, limit + AddressesAhead, limit);
    if (!(write ? env.host.aw_current != null : env.host.ar_current != null)) begin
      tb_error($sformatf("%s: no address offered at the limit", phase));
    end

    for (int unsigned step = 1; step <= 3; step++) begin
      longint unsigned start = cycle;
      if (!write && BeatsPerLine > 1) begin
        env.host.r_allowed = BeatsPerLine - 1;
        while (env.host.r_allowed != 0 && cycle - start < 2000) @(posedge env.vif.clk);
        env.wait_cycles(400);
        rule_expect($sformatf("%s_beats_before_last_%0d", phase, step), write,
                    limit + AddressesAhead + step - 1, limit + step - 1);
      end
      if (write) env.host.b_allowed = 1;
      else env.host.r_allowed = 1;
      while ((write ? env.host.b_allowed : env.host.r_allowed) != 0 && cycle - start < 4000)
        @(posedge env.vif.clk);
      if ((write ? env.host.b_allowed : env.host.r_allowed) != 0) begin
        tb_error($sformatf("%s: nothing offered to the host in step %0d", phase, step));
        break;
      end
      rule_settle(400, 4000);
      rule_expect($sformatf("%s_step_%0d", phase, step), write, limit + AddressesAhead + step,
                  limit + step);
    end

    env.host.r_allowed = -1;
    env.host.b_allowed = -1;
    env.wait_idle(40_000, ok);
    rule_generation++;
    if (!ok) return;
    stress_stop();
    stress_check_responses();
    env.check_invariants();
  endtask

  // Cases

  task top_limit_read_release();
    rule_release(1'b0);
  endtask

  task top_limit_write_release();
    rule_release(1'b1);
  endtask

  // Bursts of two to four lines, W beats offered in one cycle of ten and BREADY held low,
  // against a fast memory, so that most lines finish long before the last W beat of their
  // burst. Those lines still count until the B, so the write lines issued and counted must
  // reach the limit and never pass it.
  task top_limit_write_slow_w();
    bit ok;
    int unsigned limit = Cfg.wr_outstanding;
    int unsigned lines = 0;
    int unsigned longest = limit < 4 ? limit : 4;
    rule_boot(1, BuildName == "large" ? 8 : 2, ok);
    if (!ok) return;
    stress_start(1'b0);
    quiet_knobs();
    limit_memory(20, 10);
    env.host.w_gap = 90;
    env.host.b_stall = 0;
    env.host.b_allowed = 0;
    rule_start();
    while (lines < 3 * limit) begin
      int unsigned count = int'(env.rng.range(2, longest));
      rule_send(rule_run(1'b1, count, lines % 256));
      lines += count;
    end
    rule_settle(1500, 40_000);
    $display("MEASURED test-top-%s write_slow_w lines issued and counted %0d, most %0d (limit %0d), %0d AW accepted",
             BuildName, rule_writes_held(), rule_write_held_max, limit, rule_accepted(1'b1));
    if (rule_writes_held() != limit) begin
      tb_error($sformatf("with BREADY held low, %0d write lines issued and counted, limit %0d",
                         rule_writes_held(), limit));
    end

    env.host.b_allowed = -1;
    env.host.w_gap = 10;
    env.wait_idle(60_000, ok);
    rule_generation++;
    if (!ok) return;
    stress_stop();
    stress_check_responses();
    env.check_invariants();
  endtask

  // Half the write limit held by one-line writes whose B the host does not take, then one
  // burst of exactly the write limit, which may start only as many lines as are free and
  // then waits for BREADY. On the small build a second round sends a burst of twice the
  // limit instead, whose finished lines stop counting, so all of them reach memory with
  // BREADY still low. No legal burst of the large build has more lines than its limit,
  // because an INCR burst stays within 4 KiB.
  task top_limit_long_burst();
    int unsigned limit = Cfg.wr_outstanding;
    int unsigned rounds = 64 > limit ? 2 : 1;
    for (int unsigned round = 0; round < rounds; round++) begin
      bit ok;
      int unsigned held = limit / 2;
      int unsigned lines = round == 0 ? limit : 2 * limit;
      ime_tb_txn burst;
      longint unsigned start;
      int unsigned burst_issued;
      if (round != 0) begin
        env.reset_engine();
        env.begin_test(env.rng.next64());
      end
      rule_boot(1, 1, ok);
      if (!ok) return;
      stress_start(1'b0);
      quiet_knobs();
      limit_memory(60, 20);
      env.host.w_gap = 50;
      env.host.b_stall = 0;
      env.host.b_allowed = 0;
      rule_start();
      for (int unsigned i = 0; i < held; i++) rule_send(limit_txn(1'b1, i));
      start = cycle;
      while (rule_issued(1'b1) < held && cycle - start < 4000) @(posedge env.vif.clk);
      burst = rule_run(1'b1, lines, 200);
      rule_send(burst);
      rule_settle(1500, 20_000);
      burst_issued = 0;
      foreach (burst.run_line[r]) begin
        if (env.mem.access_count.exists(mem_line_t'(burst.run_line[r]))) burst_issued++;
      end
      $display("MEASURED test-top-%s long_burst of %0d lines (limit %0d) with %0d slots held: %0d of its lines issued with BREADY low, most lines counted %0d",
               BuildName, lines, limit, held, burst_issued, rule_write_held_max);
      if (lines > limit) begin
        if (burst_issued != lines || !env.mem.idle()) begin
          tb_error($sformatf("burst of %0d lines over a limit of %0d: %0d lines issued with BREADY low, memory %s",
                             lines, limit, burst_issued, choose(env.mem.idle(), "idle", "busy")));
        end
      end else if (burst_issued != limit - held) begin
        tb_error($sformatf("burst of %0d lines with %0d of %0d slots held: %0d lines issued with BREADY low, expected %0d",
                           lines, held, limit, burst_issued, limit - held));
      end

      env.host.b_allowed = -1;
      env.host.w_gap = 10;
      env.wait_idle(40_000, ok);
      rule_generation++;
      if (!ok) return;
      if (burst.bresp != ime_pkg::AxiOkay) begin
        tb_error($sformatf("burst of %0d lines got %s", lines, resp_name(burst.bresp)));
      end
      stress_stop();
      stress_check_responses();
      env.check_invariants();
    end
  endtask
