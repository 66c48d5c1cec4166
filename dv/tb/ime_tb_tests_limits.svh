// Cases at the read and write line limits, included in ime_tb_tests

  // Lines in flight, seen at the host port and behind it at the memory port
  int unsigned limit_generation;
  int unsigned limit_read_open_max;
  int unsigned limit_write_open_max;
  int unsigned limit_read_issued_max;
  int unsigned limit_write_issued_max;
  longint unsigned limit_read_refused;
  longint unsigned limit_write_refused;
  bit limit_read_over_seen;
  bit limit_write_over_seen;
  int unsigned limit_next_line;
  int unsigned limit_pages;
  bit limit_stretches_on;

  function longint unsigned limit_budget(string name);
    case (name)
      "top_limit_reads", "top_limit_writes": return 15_000;
      "top_limit_host_backpressure": return 100_000;
      default: return 0;
    endcase
  endfunction

  // Setup

  // Pages booted from a clean image, their counters cached by one read of line 63 each.
  // Every other line is handed out once by limit_line, so no line is touched twice.
  task limit_boot(int unsigned pages, output bit ok);
    line_idx_t lines[$];
    boot_pages(0, pages, ok);
    if (!ok) return;
    limit_pages = pages;
    limit_next_line = 0;
    stress_issued.delete();
    env.id_range = 256;
    for (int unsigned p = 0; p < pages; p++) lines.push_back(line_idx_t'(64 * p + 63));
    warm_lines(lines, 1'b0);
    env.mem.count_accesses = 1'b1;
    env.mem.access_count.delete();
  endtask

  function line_idx_t limit_line();
    int unsigned index = limit_next_line++;
    if (index >= 63 * limit_pages) tb_abort("limit case ran out of fresh lines");
    return line_idx_t'(64 * (index % limit_pages) + index / limit_pages);
  endfunction

  // One full line on a fresh line, with a given ID
  function ime_tb_txn limit_txn(bit write, int unsigned id);
    ime_tb_txn txn = env.line_txn(write, limit_line());
    txn.id = 8'(id);
    return txn;
  endfunction

  // A slow memory that takes every request at once, or a fast one that answers out of order
  function void limit_memory(int unsigned latency, int unsigned jitter);
    env.mem.set_stalls(0, 0);
    env.mem.latency = latency;
    env.mem.jitter  = jitter;
    env.mem.reorder = 1'b1;
  endfunction

  // Monitor

  // Open lines whose memory access has been issued. Every line of a limit case is touched
  // once after the warming reads, so an access count on it is this request's own.
  function int unsigned issued_lines(ref ime_tb_txn list[$]);
    int unsigned count = 0;
    foreach (list[i]) begin
      foreach (list[i].run_line[r]) begin
        if (env.mem.access_count.exists(mem_line_t'(list[i].run_line[r]))) count++;
      end
    end
    return count;
  endfunction

  function void limit_clear();
    limit_read_open_max = 0;
    limit_write_open_max = 0;
    limit_read_issued_max = 0;
    limit_write_issued_max = 0;
    limit_read_refused = 0;
    limit_write_refused = 0;
    limit_read_over_seen = 1'b0;
    limit_write_over_seen = 1'b0;
  endfunction

  // Sampled after the host and memory models have taken this cycle's handshakes. A line
  // issued to memory and not yet answered to the host is in flight whatever the engine
  // does with it, so the issued counts may never pass the limits. The accepted counts may,
  // because an address can be accepted before its line is split off, and they are only
  // reported.
  function void limit_sample();
    int unsigned reads_open = open_lines(env.host.reads);
    int unsigned writes_open = open_lines(env.host.writes);
    int unsigned reads_issued = issued_lines(env.host.reads);
    int unsigned writes_issued = issued_lines(env.host.writes);
    if (reads_open > limit_read_open_max) limit_read_open_max = reads_open;
    if (writes_open > limit_write_open_max) limit_write_open_max = writes_open;
    if (reads_issued > limit_read_issued_max) limit_read_issued_max = reads_issued;
    if (writes_issued > limit_write_issued_max) limit_write_issued_max = writes_issued;

    if (reads_issued > Cfg.rd_outstanding && !limit_read_over_seen) begin
      tb_error($sformatf("%0d read lines issued to memory and unanswered, limit %0d",
                         reads_issued, Cfg.rd_outstanding));
      limit_read_over_seen = 1'b1;
    end
    if (writes_issued > Cfg.wr_outstanding && !limit_write_over_seen) begin
      tb_error($sformatf("%0d write lines issued to memory and unanswered, limit %0d",
                         writes_issued, Cfg.wr_outstanding));
      limit_write_over_seen = 1'b1;
    end

    if (env.vif.host_req.ar_valid && !env.vif.host_rsp.ar_ready &&
        reads_issued >= Cfg.rd_outstanding) begin
      limit_read_refused++;
    end
    if (env.vif.host_req.aw_valid && !env.vif.host_rsp.aw_ready &&
        writes_issued >= Cfg.wr_outstanding) begin
      limit_write_refused++;
    end
  endfunction

  // A case that ends early leaves its monitor behind, so the monitor also stops with its case
  task limit_monitor(int unsigned generation, string name);
    while (limit_generation == generation && current_test == name) begin
      @(negedge env.vif.clk);
      #2;
      if (env.vif.rst_n) limit_sample();
    end
  endtask

  task limit_start();
    limit_generation++;
    limit_clear();
    fork
      limit_monitor(limit_generation, current_test);
    join_none
  endtask

  function void limit_stop();
    limit_generation++;
  endfunction

  // The phase must have reached each limit asked for, on both ports, with the address
  // channel refused there for at least the given number of cycles
  function void limit_expect(string phase, bit reads, bit writes, longint unsigned refused);
    $display("MEASURED test-top-%s %s reads open %0d issued %0d (limit %0d), writes open %0d issued %0d (limit %0d), refused at the limit AR %0d AW %0d cycles",
             BuildName, phase, limit_read_open_max, limit_read_issued_max, Cfg.rd_outstanding,
             limit_write_open_max, limit_write_issued_max, Cfg.wr_outstanding,
             limit_read_refused, limit_write_refused);
    if (reads) begin
      if (limit_read_open_max < Cfg.rd_outstanding ||
          limit_read_issued_max < Cfg.rd_outstanding) begin
        tb_error($sformatf("%s: read lines in flight peaked at %0d accepted and %0d issued, limit %0d",
                           phase, limit_read_open_max, limit_read_issued_max, Cfg.rd_outstanding));
      end
      if (limit_read_refused < refused) begin
        tb_error($sformatf("%s: AR refused at the read limit for %0d cycles, expected at least %0d",
                           phase, limit_read_refused, refused));
      end
    end
    if (writes) begin
      if (limit_write_open_max < Cfg.wr_outstanding ||
          limit_write_issued_max < Cfg.wr_outstanding) begin
        tb_error($sformatf("%s: write lines in flight peaked at %0d accepted and %0d issued, limit %0d",
                           phase, limit_write_open_max, limit_write_issued_max,
                           Cfg.wr_outstanding));
      end
      if (limit_write_refused < refused) begin
        tb_error($sformatf("%s: AW refused at the write limit for %0d cycles, expected at least %0d",
                           phase, limit_write_refused, refused));
      end
    end
  endfunction

  // Traffic

  // Three times the limit of one-line bursts on fresh lines and rotating IDs, against a
  // memory that answers after 1,200 to 1,600 cycles, with the host always ready
  task limit_fill(bit write, output bit ok);
    int unsigned limit = write ? Cfg.wr_outstanding : Cfg.rd_outstanding;
    quiet_knobs();
    limit_memory(1200, 400);
    limit_start();
    for (int unsigned i = 0; i < 3 * limit; i++) stress_send(limit_txn(write, i % 256));
    env.wait_idle(40 * 1200, ok);
    limit_stop();
    if (!ok) return;
    limit_expect(write ? "limit_writes" : "limit_reads", !write, write, 200);
    env.mem.latency = 100;
  endtask

  // Lines a cycle of a stream of fresh one-line bursts with nothing stalling, between the
  // 10 % and 90 % points of its responses
  task limit_rate(bit write, int unsigned count, output real rate, output bit ok);
    longint unsigned start_cycle;
    longint unsigned start_lines;
    quiet_knobs();
    limit_memory(100, 0);
    env.host.lines_read = 0;
    env.host.lines_written = 0;
    for (int unsigned i = 0; i < count; i++) stress_send(limit_txn(write, i % 256));
    while ((write ? env.host.lines_written : env.host.lines_read) < count / 10) begin
      @(posedge env.vif.clk);
    end
    start_cycle = cycle;
    start_lines = write ? env.host.lines_written : env.host.lines_read;
    while ((write ? env.host.lines_written : env.host.lines_read) < count - count / 10) begin
      if (cycle - start_cycle > 400 * count) begin
        tb_abort("limit rate stream stalled");
        ok = 1'b0;
        return;
      end
      @(posedge env.vif.clk);
    end
    rate = real'((write ? env.host.lines_written : env.host.lines_read) - start_lines) /
        real'(cycle - start_cycle);
    env.wait_idle(100_000, ok);
  endtask

  // Host R and B ready held low or high in stretches, the low ones long, until stopped
  task limit_stretches(logic [63:0] seed, string name);
    ime_tb_rand rng = new(seed);
    while (limit_stretches_on && current_test == name) begin
      longint unsigned length;
      bit r_low = rng.chance(70);
      bit b_low = rng.chance(70);
      env.host.r_stall = r_low ? 100 : 0;
      env.host.b_stall = b_low ? 100 : 0;
      length = (r_low || b_low) ? rng.range(400, 2000) : rng.range(20, 200);
      for (longint unsigned i = 0; i < length && limit_stretches_on; i++) begin
        @(posedge env.vif.clk);
      end
    end
  endtask

  // Cases

  task top_limit_reads();
    bit ok;
    limit_boot(BuildName == "large" ? 16 : 4, ok);
    if (!ok) return;
    stress_start(1'b0);
    limit_fill(1'b0, ok);
    stress_stop();
    if (!ok) return;
    stress_check_responses();
    env.check_invariants();
  endtask

  task top_limit_writes();
    bit ok;
    limit_boot(BuildName == "large" ? 16 : 4, ok);
    if (!ok) return;
    stress_start(1'b0);
    limit_fill(1'b1, ok);
    stress_stop();
    if (!ok) return;
    stress_check_responses();
    env.check_invariants();
  endtask

  // Both limits filled while the host takes no R beat and no B, held there, then R and B
  // ready in long low and short high stretches with bursts kept queued on eight IDs a
  // channel, so that many lines of one ID wait behind each other. The limits must be
  // reached again afterwards, and the read and write rates must come back.
  task top_limit_host_backpressure();
    bit ok;
    real read_before;
    real write_before;
    real read_after;
    real write_after;
    int unsigned reads = Cfg.rd_outstanding;
    int unsigned writes = Cfg.wr_outstanding;
    int unsigned stretched = 0;
    limit_boot(BuildName == "large" ? 48 : 10, ok);
    if (!ok) return;
    stress_start(1'b0);
    limit_rate(1'b0, 2 * reads, read_before, ok);
    if (!ok) return;
    limit_rate(1'b1, 2 * writes, write_before, ok);
    if (!ok) return;

    // Both limits held with R and B ready low
    quiet_knobs();
    limit_memory(100, 100);
    env.host.r_stall = 100;
    env.host.b_stall = 100;
    limit_start();
    for (int unsigned i = 0; i < 2 * reads; i++) stress_send(limit_txn(1'b0, i % 8));
    for (int unsigned i = 0; i < 2 * writes; i++) stress_send(limit_txn(1'b1, 8 + i % 8));
    env.wait_cycles(3000);
    if (open_lines(env.host.reads) < reads || issued_lines(env.host.reads) != reads ||
        open_lines(env.host.writes) < writes || issued_lines(env.host.writes) != writes) begin
      tb_error($sformatf("with R and B ready low for 3,000 cycles, %0d read lines open (%0d issued) and %0d write lines open (%0d issued), limits %0d and %0d",
                         open_lines(env.host.reads), issued_lines(env.host.reads),
                         open_lines(env.host.writes), issued_lines(env.host.writes), reads,
                         writes));
    end
    if (!env.mem.idle()) tb_error("memory still busy after 3,000 cycles of host backpressure");
    limit_expect("limit_backpressure_held", 1'b1, 1'b1, 1000);

    // Stretches with the queue topped up, then everything released
    limit_stretches_on = 1'b1;
    fork
      limit_stretches(env.rng.next64(), current_test);
    join_none
    while (stretched < 4 * (reads + writes)) begin
      while (env.host.ar_queue.size() + env.host.aw_queue.size() >= reads + writes) begin
        @(posedge env.vif.clk);
      end
      if (env.rng.chance(60)) stress_send(limit_txn(1'b0, int'(env.rng.below(8))));
      else stress_send(limit_txn(1'b1, 8 + int'(env.rng.below(8))));
      stretched++;
    end
    limit_stretches_on = 1'b0;
    env.host.r_stall = 0;
    env.host.b_stall = 0;
    env.wait_idle(400_000, ok);
    limit_stop();
    if (!ok) return;
    limit_expect("limit_backpressure_stretches", 1'b1, 1'b1, 0);

    // No slot left behind
    quiet_knobs();
    limit_memory(1200, 400);
    limit_start();
    for (int unsigned i = 0; i < 2 * reads; i++) stress_send(limit_txn(1'b0, i % 256));
    for (int unsigned i = 0; i < 2 * writes; i++) stress_send(limit_txn(1'b1, i % 256));
    env.wait_idle(40 * 1200, ok);
    limit_stop();
    if (!ok) return;
    limit_expect("limit_backpressure_after", 1'b1, 1'b1, 200);

    limit_rate(1'b0, 2 * reads, read_after, ok);
    if (!ok) return;
    limit_rate(1'b1, 2 * writes, write_after, ok);
    if (!ok) return;
    $display("MEASURED test-top-%s limit_backpressure reads %0.3f then %0.3f, writes %0.4f then %0.4f lines per cycle",
             BuildName, read_before, read_after, write_before, write_after);
    if (read_after < 0.9 * read_before || write_after < 0.9 * write_before) begin
      tb_error($sformatf("rates after the backpressure are reads %0.3f and writes %0.4f, below 90 %% of %0.3f and %0.4f before",
                         read_after, write_after, read_before, write_before));
    end
    stress_stop();
    stress_check_responses();
    env.check_invariants();
  endtask
