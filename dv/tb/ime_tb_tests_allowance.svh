  // Cases on the read rule with other lines checked or offered ahead of a line, included in
  // ime_tb_tests

  localparam longint unsigned AllowNever = 64'hffff_ffff_ffff_ffff;

  // A read or a partial write with its memory read, a full write, or a line without a
  // memory read
  typedef enum {
    AllowLineRead,
    AllowLinePartial,
    AllowLineWrite,
    AllowLineUnread
  } allow_kind_e;

  // One host line from port events only. It is open from its AR or AW handshake until its
  // first R beat or its burst's B.
  typedef struct {
    int unsigned txn;
    int unsigned run;
    line_idx_t line;
    bit write;
    allow_kind_e kind;
    logic [7:0] id;
    longint unsigned opened;
    longint unsigned closed;
    longint unsigned mem_ar;
    longint unsigned mem_first;
    longint unsigned mem_last;
  } allow_line_t;

  ime_tb_txn allow_sent[$];
  longint unsigned allow_warm_end;

  function longint unsigned allowance_budget(string name);
    case (name)
      "top_read_allowance_held": return 10_000;
      "top_read_allowance_partial": return 6_000;
      "top_read_allowance_zero": return 4_000;
      "top_read_check_partial_ahead", "top_read_check_held_ahead",
      "top_read_check_partials_ahead":
      return 4_000;
      "top_read_check_random": return 45_000;
      default: return 0;
    endcase
  endfunction

  // Port events

  function void allow_send(ime_tb_txn txn);
    if (txn.write) env.host.write(txn);
    else env.host.read(txn);
    allow_sent.push_back(txn);
  endfunction

  function ime_tb_txn allow_read(line_idx_t line, int unsigned id);
    ime_tb_txn txn = env.line_txn(1'b0, line);
    txn.id = 8'(id);
    return txn;
  endfunction

  // The first data read of a line issued in [from, end_cycle)
  function bit allow_mem_read(line_idx_t line, longint unsigned from, longint unsigned end_cycle,
                              output ime_tb_mem_rsp read);
    read = null;
    if (!env.mem.data_read_log.exists(line)) return 1'b0;
    foreach (env.mem.data_read_log[line][i]) begin
      read = env.mem.data_read_log[line][i];
      if (read.issued >= from && read.issued < end_cycle) return 1'b1;
    end
    read = null;
    return 1'b0;
  endfunction

  function void allow_collect(output allow_line_t lines[$]);
    lines.delete();
    foreach (allow_sent[t]) begin
      ime_tb_txn txn = allow_sent[t];
      if (!txn.addr_done) continue;
      for (int unsigned r = 0; r < txn.runs(); r++) begin
        allow_line_t item;
        ime_tb_mem_rsp access;
        line_t data;
        logic [63:0] mask;
        item = '{
            txn: t,
            run: r,
            line: txn.run_line[r],
            write: txn.write,
            kind: AllowLineUnread,
            id: txn.id,
            opened: txn.cycle_addr,
            closed: AllowNever,
            default: 0
        };
        if (txn.write) begin
          txn.run_merge(r, data, mask);
          if (txn.done) item.closed = txn.cycle_done;
          if (mask != '1) begin
            if (allow_mem_read(item.line, item.opened, item.closed, access)) begin
              item.kind = AllowLinePartial;
            end
          end else begin
            item.kind = AllowLineWrite;
          end
        end else begin
          if (txn.rcycle.size() > txn.run_first[r]) item.closed = txn.rcycle[txn.run_first[r]];
          if (allow_mem_read(item.line, item.opened, item.closed, access))
            item.kind = AllowLineRead;
        end
        if (access != null) begin
          item.mem_ar = access.issued;
          item.mem_first = access.first_beat;
          item.mem_last = access.last_beat;
        end
        lines.push_back(item);
      end
    end
  endfunction

  // Read rule

  // Read lines in the order of the read channel
  function bit allow_earlier(allow_line_t first, allow_line_t second);
    return first.opened < second.opened || (first.txn == second.txn && first.run < second.run);
  endfunction

  // A read line is at the head of its ID at its last memory R beat when no earlier line of
  // the ID is still without an R beat
  function bit allow_at_head(allow_line_t lines[$], int index);
    foreach (lines[e]) begin
      if (e == index || lines[e].write || lines[e].id != lines[index].id) continue;
      if (allow_earlier(lines[e], lines[index]) && lines[e].closed > lines[index].mem_last) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The count starts at the line's last memory R beat, or at the first R beat of the line
  // before it on its ID if that comes later
  function longint unsigned allow_count_start(allow_line_t lines[$], int index);
    int previous = -1;
    foreach (lines[e]) begin
      if (e == index || lines[e].write || lines[e].id != lines[index].id) continue;
      if (!allow_earlier(lines[e], lines[index])) continue;
      if (previous < 0 || allow_earlier(lines[previous], lines[e])) previous = e;
    end
    if (previous >= 0 && lines[previous].closed != AllowNever &&
        lines[previous].closed > lines[index].mem_last) begin
      return lines[previous].closed;
    end
    return lines[index].mem_last;
  endfunction

  // A counter hit when the line's counter block was not read from memory since warming
  function bit allow_counter_hit(allow_line_t item);
    block_idx_t block = block_idx_t'(item.line >> 6);
    if (!env.mem.counter_read_log.exists(block)) return 1'b1;
    foreach (env.mem.counter_read_log[block][k]) begin
      longint unsigned read = env.mem.counter_read_log[block][k];
      if (read >= allow_warm_end && read <= item.mem_last) return 1'b0;
    end
    return 1'b1;
  endfunction

  function int allow_find(allow_line_t lines[$], ime_tb_txn txn, int unsigned line_run = 0);
    foreach (lines[i]) if (allow_sent[lines[i].txn] == txn && lines[i].run == line_run) return i;
    return -1;
  endfunction

  // A measured line must be a read line with a memory read at the premise and a counter hit
  function bit allow_measurable(string label, allow_line_t lines[$], int index, ime_tb_txn txn);
    if (index < 0 || lines[index].kind != AllowLineRead || lines[index].closed == AllowNever) begin
      tb_error($sformatf("%s: %s has no memory read or no R beat", label, txn.describe()));
      return 1'b0;
    end
    if (lines[index].mem_first - lines[index].mem_ar < ReadRulePremise) begin
      tb_error($sformatf(
               "%s: line %h answered %0d cycles after its memory AR, under the premise",
               label,
               lines[index].line,
               lines[index].mem_first - lines[index].mem_ar
               ));
      return 1'b0;
    end
    if (!allow_counter_hit(lines[index])) begin
      tb_error($sformatf("%s: line %h was not a counter hit", label, lines[index].line));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Cycles from the count start to the line's first R beat, less the cycles in which the
  // host took R beats of other lines
  function longint unsigned allow_cycles(allow_line_t lines[$], int index, output string text);
    longint unsigned start = allow_count_start(lines, index);
    longint unsigned other = 0;
    longint unsigned cycles;
    for (longint unsigned c = start + 1; c < lines[index].closed; c++) begin
      if (env.host.r_beat_line.exists(c) && env.host.r_beat_line[c] != lines[index].line) other++;
    end
    cycles = lines[index].closed - start - other;
    text = $sformatf(
        "line %h on ID %0d: %0d cycles from cycle %0d to its first R beat at %0d (last memory beat %0d, AR %0d cycles before its first, %0d cycles of other lines' beats)",
        lines[index].line,
        lines[index].id,
        cycles,
        start,
        lines[index].closed,
        lines[index].mem_last,
        lines[index].mem_first - lines[index].mem_ar,
        other
    );
    return cycles;
  endfunction

  // The read rule on the first line of each given read, at most 16 cycles whatever other
  // lines were checked or offered ahead
  task allow_measure(string label, ime_tb_txn txns[$]);
    allow_line_t lines[$];
    longint unsigned worst = 0;
    string worst_text = "none";
    int unsigned count = 0;
    int unsigned over = 0;
    string first_over = "";
    allow_collect(lines);
    foreach (txns[k]) begin
      int index = allow_find(lines, txns[k]);
      longint unsigned cycles;
      string text;
      if (!allow_measurable(label, lines, index, txns[k])) continue;
      cycles = allow_cycles(lines, index, text);
      count++;
      $display("MEASURED test-top-%s %s %s", BuildName, label, text);
      if (cycles > worst || count == 1) begin
        worst = cycles;
        worst_text = text;
      end
      if (cycles > 16) begin
        if (over++ == 0) first_over = text;
        tb_info({"over 16: ", text});
      end
    end
    if (count == 0) begin
      tb_error($sformatf("%s: no line measured", label));
      return;
    end
    $display("MEASURED test-top-%s %s read_latency_max %0d over %0d of %0d lines (limit 16), the worst %s",
             BuildName, label, worst, count, txns.size(), worst_text);
    if (over != 0) begin
      tb_miss("read_rule", $sformatf(
              "%0d lines over 16 (%s), the first %s", over, label, first_over));
    end
  endtask

  // Setup

  // Sixteen pages, the upper eight with their counter blocks cached. Memory answers in
  // order at the premise and the host holds RREADY high.
  task allow_setup(output bit ok);
    line_idx_t warm[$];
    boot_pages(0, 16, ok);
    if (!ok) return;
    quiet_knobs();
    env.mem.latency = ReadRulePremise;
    for (int unsigned p = 8; p < 16; p++) warm.push_back(line_idx_t'(64 * p));
    warm_lines(warm, 1'b0);
    env.mem.record_reads = 1'b1;
    env.host.record_first_r = 1'b1;
    allow_sent.delete();
    allow_warm_end = cycle;
  endtask

  function line_idx_t allow_page_line(int unsigned page);
    return line_idx_t'(64 * page + 1 + env.rng.below(63));
  endfunction

  // Memory sent the beats of two reads in turn, the first line's beat first
  function void allow_check_pair(line_idx_t first, line_idx_t second, longint unsigned from);
    ime_tb_mem_rsp first_read;
    ime_tb_mem_rsp second_read;
    bit first_found = allow_mem_read(first, from, AllowNever, first_read);
    bit second_found = allow_mem_read(second, from, AllowNever, second_read);
    if (!first_found || !second_found) begin
      tb_error($sformatf("no memory reads of lines %h and %h to interleave", first, second));
    end else if (second_read.first_beat != first_read.first_beat + 1 ||
                 second_read.last_beat != first_read.last_beat + 1) begin
      tb_error($sformatf("memory beats of lines %h and %h did not alternate", first, second));
    end
  endfunction

  task allow_wait(ime_tb_txn txns[$], output bit ok);
    foreach (txns[i]) begin
      wait_txn(txns[i], 5000, ok);
      if (!ok) return;
    end
    env.wait_idle(20000, ok);
  endtask

  // Cases

  // A read waits on its ID behind a counter miss whose counter block memory holds back,
  // while a read on another ID reaches the engine with it, their memory beats interleaved.
  // Even rounds put the waiting read's beat first, odd rounds the other.
  task top_read_allowance_held();
    bit ok;
    ime_tb_txn measured[$];
    allow_setup(ok);
    if (!ok) return;
    for (int unsigned round = 0; round < 4; round++) begin
      line_idx_t held_line = allow_page_line(8 + 2 * round);
      line_idx_t free_line = allow_page_line(9 + 2 * round);
      ime_tb_txn miss = allow_read(allow_page_line(round), 1);
      ime_tb_txn held = allow_read(held_line, 1);
      ime_tb_txn free = allow_read(free_line, 2);
      ime_tb_txn round_txns[$];
      longint unsigned from;
      env.mem.extra_latency[node_addr(0, 64'(round))] = 600;
      allow_send(miss);
      while (!miss.addr_done) @(posedge env.vif.clk);
      from = cycle;
      if (round % 2 == 0) env.mem.interleave(mem_line_t'(held_line), mem_line_t'(free_line));
      else env.mem.interleave(mem_line_t'(free_line), mem_line_t'(held_line));
      allow_send(held);
      allow_send(free);
      round_txns = '{miss, held, free};
      allow_wait(round_txns, ok);
      if (!ok) return;
      env.mem.extra_latency.delete();
      if (round % 2 == 0) allow_check_pair(held_line, free_line, from);
      else allow_check_pair(free_line, held_line, from);
      if (free.rcycle[0] > held.rcycle[0]) begin
        tb_error($sformatf("round %0d: the read on ID 1 was offered before the one on ID 2", round
                 ));
      end
      measured.push_back(held);
      measured.push_back(free);
    end
    allow_measure("allowance_held", measured);
    env.check_invariants();
  endtask

  // A narrow write, which reads its line first, and a read whose memory beats interleave
  // with that read's. Even rounds put the write's beat first.
  task top_read_allowance_partial();
    bit ok;
    ime_tb_txn measured[$];
    allow_setup(ok);
    if (!ok) return;
    for (int unsigned round = 0; round < 4; round++) begin
      line_idx_t written_line = allow_page_line(8 + 2 * round);
      line_idx_t measured_line = allow_page_line(9 + 2 * round);
      ime_tb_txn write = new(
          1'b1, 8'd3, addr_t'({written_line, 6'(8 * env.rng.below(8))}), 0, 3, ime_pkg::AxiBurstIncr
      );
      ime_tb_txn read = allow_read(measured_line, 4);
      ime_tb_txn round_txns[$];
      longint unsigned from = cycle;
      write.fill_write(env.rng, 1'b0);
      if (round % 2 == 0) env.mem.interleave(mem_line_t'(written_line), mem_line_t'(measured_line));
      else env.mem.interleave(mem_line_t'(measured_line), mem_line_t'(written_line));
      allow_send(write);
      allow_send(read);
      round_txns = '{write, read};
      allow_wait(round_txns, ok);
      if (!ok) return;
      if (round % 2 == 0) allow_check_pair(written_line, measured_line, from);
      else allow_check_pair(measured_line, written_line, from);
      measured.push_back(read);
    end
    allow_measure("allowance_partial", measured);
    env.check_invariants();
  endtask

  // Single-line reads, each alone on its ID, answered in order without interleaving. The
  // later rounds space the AR handshakes.
  task top_read_allowance_zero();
    bit ok;
    ime_tb_txn measured[$];
    allow_setup(ok);
    if (!ok) return;
    for (int unsigned round = 0; round < 4; round++) begin
      ime_tb_txn reads[$];
      for (int unsigned k = 0; k < 6; k++) begin
        reads.push_back(allow_read(allow_page_line(8 + (k + round) % 8), 10 + k));
        allow_send(reads[$]);
        if (round >= 2) env.wait_cycles(round);
      end
      allow_wait(reads, ok);
      if (!ok) return;
      foreach (reads[k]) measured.push_back(reads[k]);
    end
    allow_measure("allowance_zero", measured);
    env.check_invariants();
  endtask

  // Layouts with lines checked ahead

  // A request of a layout, whose address handshake comes the given number of cycles after
  // the layout's first. A write's W beat is held until w_gap cycles after its AW.
  typedef struct {
    ime_tb_txn txn;
    int unsigned at;
    int unsigned w_gap;
  } ahead_step_t;

  localparam int unsigned AheadLatency = 87;

  longint unsigned ahead_w_done[int unsigned];

  // A 64 KiB region with pages 0 to 7 warmed by one read each. Memory answers every read 87
  // cycles after its AR, over the premise of both builds, in order, and RREADY stays high.
  task ahead_setup(output bit ok);
    line_idx_t warm[$];
    boot_pages(0, 16, ok);
    if (!ok) return;
    quiet_knobs();
    env.mem.latency = AheadLatency;
    for (int unsigned p = 0; p < 8; p++) warm.push_back(line_idx_t'(64 * p));
    warm_lines(warm, 1'b0);
    env.mem.record_reads = 1'b1;
    env.host.record_first_r = 1'b1;
    allow_sent.delete();
    ahead_w_done.delete();
    allow_warm_end = cycle;
  endtask

  // One beat with a byte strobe clear, so that the engine reads the line to merge it
  function ime_tb_txn ahead_partial(line_idx_t line, int unsigned id, int unsigned beat = 0);
    ime_tb_txn txn = new(
        1'b1, 8'(id), addr_t'({line, 6'h0}) + addr_t'(beat * DataBytes), 0, SizeLog2,
        ime_pkg::AxiBurstIncr
    );
    txn.fill_write(env.rng, 1'b1);
    if (txn.wstrb[0] == '1) txn.wstrb[0] &= ~(strb_t'(1) << env.rng.below(DataBytes));
    return txn;
  endfunction

  task ahead_release(ime_tb_txn txn, int unsigned gap);
    fork
      begin
        while (!txn.addr_done || cycle + 1 < txn.cycle_addr + gap) begin
          @(negedge env.vif.clk);
          #2;
        end
        txn.w_hold_at = 32'hffff_ffff;
        while (txn.w_sent < txn.beats()) begin
          @(negedge env.vif.clk);
          #2;
        end
        ahead_w_done[txn.serial] = cycle;
      end
    join_none
  endtask

  // Each request is queued in the cycle before its handshake. The models drive at the
  // falling edge and sample just after it, so the queue is filled two time units later.
  task ahead_send(ahead_step_t steps[$]);
    longint unsigned first;
    int unsigned sent = 0;
    @(negedge env.vif.clk);
    #2;
    first = cycle + 1;
    while (sent < steps.size()) begin
      foreach (steps[i]) begin
        if (first + steps[i].at != cycle + 1) continue;
        if (steps[i].txn.write) begin
          steps[i].txn.w_hold_at = 0;
          ahead_release(steps[i].txn, steps[i].w_gap);
        end
        allow_send(steps[i].txn);
        sent++;
      end
      @(negedge env.vif.clk);
      #2;
    end
  endtask

  task ahead_wait(ahead_step_t steps[$], output bit ok);
    ime_tb_txn txns[$];
    foreach (steps[i]) txns.push_back(steps[i].txn);
    allow_wait(txns, ok);
  endtask

  function longint ahead_at(longint unsigned event_cycle, longint unsigned zero);
    return longint'(event_cycle) - longint'(zero);
  endfunction

  // Every line's port events, in cycles from the measured read's AR handshake
  function void ahead_layout(string label, ime_tb_txn measured);
    allow_line_t lines[$];
    longint unsigned zero = measured.cycle_addr;
    allow_collect(lines);
    foreach (lines[i]) begin
      ime_tb_txn txn = allow_sent[lines[i].txn];
      string text = $sformatf("%s line %h on ID %0d: %s at %0d",
                              txn.write ? "write" : "read", lines[i].line, lines[i].id,
                              txn.write ? "AW" : "AR", ahead_at(lines[i].opened, zero));
      if (txn.write && ahead_w_done.exists(txn.serial)) begin
        text = {text, $sformatf(", last W beat at %0d", ahead_at(ahead_w_done[txn.serial], zero))};
      end
      if (lines[i].kind == AllowLineRead || lines[i].kind == AllowLinePartial) begin
        text = {text, $sformatf(", memory AR at %0d, memory beats %0d to %0d",
                                ahead_at(lines[i].mem_ar, zero), ahead_at(lines[i].mem_first, zero),
                                ahead_at(lines[i].mem_last, zero))};
      end
      if (!txn.write && lines[i].closed != AllowNever) begin
        text = {text, $sformatf(", first host R beat at %0d", ahead_at(lines[i].closed, zero))};
      end
      if (txn.write && txn.done) begin
        text = {text, $sformatf(", B at %0d", ahead_at(txn.cycle_done, zero))};
      end
      $display("LAYOUT test-top-%s %s %s", BuildName, label, text);
    end
  endfunction

  // The read rule on a layout's measured line, which must be alone at the head of its ID
  task ahead_measure(string label, ime_tb_txn measured);
    allow_line_t lines[$];
    int index;
    longint unsigned cycles;
    string text;
    ahead_layout(label, measured);
    allow_collect(lines);
    index = allow_find(lines, measured);
    if (!allow_measurable(label, lines, index, measured)) return;
    if (!allow_at_head(lines, index)) begin
      tb_error($sformatf("%s: an earlier line of ID %0d waited at the last memory beat of %h",
                         label, lines[index].id, lines[index].line));
      return;
    end
    cycles = allow_cycles(lines, index, text);
    $display("MEASURED test-top-%s %s read_latency %0d (limit 16), %s", BuildName, label, cycles,
             text);
    if (cycles > 16) tb_miss("read_rule", $sformatf("%0d cycles over 16 (%s), %s", cycles, label,
                                                    text));
  endtask

  // A partial write's read interleaved with a counter-hit read on another ID. Its last
  // memory beat comes a cycle before the read's on the small build.
  task top_read_check_partial_ahead();
    bit ok;
    ime_tb_txn read;
    ime_tb_txn write;
    ahead_step_t steps[$];
    ahead_setup(ok);
    if (!ok) return;
    read  = allow_read(line_idx_t'('h16c), 2);
    write = ahead_partial(line_idx_t'('h91), 1);
    if (BeatsPerLine > 1) env.mem.interleave(mem_line_t'('h91), mem_line_t'('h16c));
    steps = '{'{read, 0, 0}, '{write, 2, 2}};
    ahead_send(steps);
    ahead_wait(steps, ok);
    if (!ok) return;
    if (BeatsPerLine > 1) allow_check_pair(line_idx_t'('h91), line_idx_t'('h16c), read.cycle_addr);
    ahead_measure("read_check_partial_ahead", read);
    env.check_invariants();
  endtask

  // A cached line held on its ID behind a counter miss, interleaved with a counter-hit read
  // on another ID, whose last memory beat comes a cycle after the held line's
  task top_read_check_held_ahead();
    bit ok;
    ime_tb_txn miss;
    ime_tb_txn held;
    ime_tb_txn read;
    ahead_step_t steps[$];
    ahead_setup(ok);
    if (!ok) return;
    miss = allow_read(line_idx_t'('h2dc), 5);
    held = allow_read(line_idx_t'('hbd), 5);
    read = allow_read(line_idx_t'('h138), 2);
    if (BeatsPerLine > 1) env.mem.interleave(mem_line_t'('hbd), mem_line_t'('h138));
    steps = '{'{miss, 0, 0}, '{held, 1, 0}, '{read, 2, 0}};
    ahead_send(steps);
    ahead_wait(steps, ok);
    if (!ok) return;
    if (BeatsPerLine > 1) allow_check_pair(line_idx_t'('hbd), line_idx_t'('h138), miss.cycle_addr);
    if (held.rcycle[0] < read.rcycle[0]) begin
      tb_error("the read held on ID 5 was offered before the measured read");
    end
    ahead_measure("read_check_held_ahead", read);
    env.check_invariants();
  endtask

  // Six partial writes on IDs 1 to 6, each W beat two cycles after its AW, whose reads reach
  // memory just ahead of a counter-hit read on ID 8. On the small build the last written
  // line's beats interleave with the read's.
  task top_read_check_partials_ahead();
    bit ok;
    ime_tb_txn read;
    line_idx_t written[6] = '{'h011, 'h05a, 'h0a3, 'h0e7, 'h16c, 'h1b5};
    ahead_step_t steps[$];
    ahead_setup(ok);
    if (!ok) return;
    foreach (written[k]) steps.push_back('{ahead_partial(written[k], k + 1), k, 2});
    read = allow_read(line_idx_t'('h116), 8);
    steps.push_back('{read, 7, 0});
    if (BeatsPerLine > 1) env.mem.interleave(mem_line_t'(written[5]), mem_line_t'('h116));
    ahead_send(steps);
    ahead_wait(steps, ok);
    if (!ok) return;
    if (BeatsPerLine > 1) allow_check_pair(written[5], line_idx_t'('h116), read.cycle_addr);
    ahead_measure("read_check_partials_ahead", read);
    env.check_invariants();
  endtask

  // Random mix

  function bit ahead_line_free(line_idx_t first, int unsigned count, ref ime_tb_txn open[$]);
    foreach (open[i]) begin
      if (open[i].done) continue;
      foreach (open[i].run_line[r]) begin
        if (open[i].run_line[r] >= first && open[i].run_line[r] < first + count) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  localparam int unsigned PairWait = 1000;

  // A read, or a write that merges into its line, reads its first line from memory
  function bit ahead_reads_memory(ime_tb_txn txn);
    line_t data;
    logic [63:0] mask;
    if (!txn.write) return 1'b1;
    txn.run_merge(0, data, mask);
    return mask != '1;
  endfunction

  // A pair of lines that memory has not started to interleave is dropped after a while, in
  // case the engine never reads one of them. Memory holds back both lines until it starts.
  function void ahead_pair_expire(longint unsigned armed);
    if (BeatsPerLine > 1 && env.mem.pair_line.size() != 0 && cycle - armed > PairWait) begin
      env.mem.pair_line.delete();
    end
  endfunction

  // A request on one of eight IDs over the warm pages, its lines in no open request
  function ime_tb_txn ahead_random_request(ref ime_tb_txn open[$], input bit partial);
    int unsigned pick = partial ? 60 : int'(env.rng.below(100));
    int unsigned id = int'(env.rng.below(8));
    int unsigned count = (pick < 40 || pick >= 55) ? 1 : int'(env.rng.range(2, 4));
    line_idx_t first;
    ime_tb_txn txn;
    do begin
      first = line_idx_t'(64 * env.rng.below(8) + env.rng.below(64 - count + 1));
    end while (!ahead_line_free(first, count, open));
    if (pick < 55) begin
      txn = new(1'b0, 8'(id), addr_t'({first, 6'h0}), count * BeatsPerLine - 1, SizeLog2,
                ime_pkg::AxiBurstIncr);
    end else if (pick < 90) begin
      txn = ahead_partial(first, id, int'(env.rng.below(BeatsPerLine)));
    end else begin
      txn = env.line_txn(1'b1, first);
      txn.id = 8'(id);
    end
    return txn;
  endfunction

  // Reads of one line and of two to four lines, partial writes of one beat and full-line
  // writes on eight shared IDs over the warm pages. They are sent a cycle apart in groups of
  // up to six partial writes and then one to three requests of any kind, with at most 16
  // requests open and no line in two of them. Memory answers at the premise and up to two
  // cycles later. On the small build two requests sent one after the other, each with a
  // memory read, get the beats of their first lines interleaved whenever memory has no other
  // pair waiting.
  task top_read_check_random();
    localparam int unsigned Requests = 600;
    localparam int unsigned Open = 16;
    bit ok;
    ime_tb_txn open[$];
    ime_tb_txn previous;
    allow_line_t lines[$];
    longint unsigned armed = 0;
    longint unsigned worst = 0;
    string worst_text = "none";
    string first_over = "";
    int unsigned measured = 0;
    int unsigned over = 0;
    int unsigned behind = 0;
    int unsigned misses = 0;
    int unsigned pairs = 0;
    int unsigned sent = 0;
    ahead_setup(ok);
    if (!ok) return;
    env.mem.latency = ReadRulePremise;
    env.mem.jitter  = 2;

    while (sent < Requests) begin
      int unsigned lead = int'(env.rng.below(7));
      int unsigned group = lead + int'(env.rng.range(1, 3));
      while (count_open(open) + group > Open) begin
        ahead_pair_expire(armed);
        @(posedge env.vif.clk);
      end
      ahead_pair_expire(armed);
      drop_done(open);
      for (int unsigned k = 0; k < group && sent < Requests; k++) begin
        ime_tb_txn txn = ahead_random_request(open, k < lead);
        allow_send(txn);
        open.push_back(txn);
        sent++;

        // Interleaving
        if (BeatsPerLine > 1 && previous != null && ahead_reads_memory(txn) &&
            ahead_reads_memory(previous) && env.mem.pair_line.size() == 0 &&
            !env.mem.pair_active) begin
          if (env.rng.chance(50)) begin
            env.mem.interleave(mem_line_t'(previous.run_line[0]), mem_line_t'(txn.run_line[0]));
          end else begin
            env.mem.interleave(mem_line_t'(txn.run_line[0]), mem_line_t'(previous.run_line[0]));
          end
          armed = cycle;
          pairs++;
        end
        previous = txn;
        @(posedge env.vif.clk);
      end
      env.wait_cycles(env.rng.below(13));
    end
    env.wait_cycles(PairWait);
    env.mem.pair_line.delete();
    foreach (open[i]) begin
      wait_txn(open[i], 20000, ok);
      if (!ok) return;
    end
    env.wait_idle(20000, ok);
    if (!ok) return;

    // Every counter-hit read line at the head of its ID
    allow_collect(lines);
    foreach (lines[i]) begin
      longint unsigned cycles;
      string text;
      if (lines[i].write) continue;
      if (lines[i].kind != AllowLineRead || lines[i].closed == AllowNever) begin
        tb_error($sformatf("read line %h on ID %0d has no memory read or no R beat",
                           lines[i].line, lines[i].id));
        continue;
      end
      if (lines[i].mem_first - lines[i].mem_ar < ReadRulePremise) begin
        tb_error($sformatf("line %h answered %0d cycles after its memory AR, under the premise",
                           lines[i].line, lines[i].mem_first - lines[i].mem_ar));
        continue;
      end
      if (!allow_counter_hit(lines[i])) begin
        misses++;
        continue;
      end
      if (!allow_at_head(lines, i)) begin
        behind++;
        continue;
      end
      cycles = allow_cycles(lines, i, text);
      measured++;
      if (cycles > worst || measured == 1) begin
        worst = cycles;
        worst_text = text;
      end
      if (cycles > 16) begin
        if (over++ == 0) first_over = text;
        if (over <= 20) tb_info({"over 16: ", text});
      end
    end
    $display(
        "MEASURED test-top-%s read_check_random read_latency_max %0d over %0d lines (limit 16), %0d behind an earlier line of their ID and %0d counter misses not measured, %0d pairs set to interleave, the worst %s",
        BuildName, worst, measured, behind, misses, pairs, worst_text);
    if (measured < Requests / 8) begin
      tb_error($sformatf("only %0d read lines measured of %0d requests", measured, Requests));
    end
    if (over != 0) begin
      tb_miss("read_rule", $sformatf("%0d lines over 16 (read_check_random), the first %s", over,
                                     first_over));
    end
    env.check_invariants();
  endtask
