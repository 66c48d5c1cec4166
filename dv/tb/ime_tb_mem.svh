// Memory AXI4 slave model

class ime_tb_mem_rsp;
  bit write;
  logic [ime_pkg::MemIdWidth-1:0] id;
  addr_t addr;
  longint unsigned due;
  line_t data;
  tag_t user;
  ime_pkg::axi_resp_e resp;
  int unsigned beat;
  longint unsigned issued;
  longint unsigned first_beat;
  longint unsigned last_beat;
  ime_tb_version version;
endclass

class ime_tb_mem;
  virtual ime_tb_if vif;
  ime_tb_mem_store store;
  ime_tb_nv_store nv;
  ime_tb_model model;
  ime_tb_rand rng;

  int unsigned latency = 100;
  int unsigned jitter;
  // Writes take their own latency range when write_range is set
  bit write_range;
  int unsigned write_latency;
  int unsigned write_jitter;
  int unsigned extra_latency[mem_line_t];
  bit flip_tag_once[mem_line_t];
  // A data bit flipped on the bus for one read, memory keeps the good line
  int unsigned flip_data_once[mem_line_t];
  // A data bit flipped on the bus on every read, as when memory holds the line bad
  int unsigned flip_data_always[mem_line_t];
  int unsigned aw_stall;
  int unsigned w_stall;
  int unsigned ar_stall;
  int unsigned b_gap;
  int unsigned r_gap;
  // RVALID, once raised, stays up until RREADY takes the beat, as AXI4 requires. Every case
  // runs with it set. Clearing it lets the R gap withdraw a beat that was not taken.
  bit r_hold;
  bit r_offered;
  bit reorder = 1'b1;
  bit require_open;
  bit require_quiet;
  bit record_reads;
  // Two data reads answered beat by beat in turn once both are due, the first named line
  // first. AXI4 allows this across IDs, so the reads must be on two IDs.
  mem_line_t pair_line[$];
  ime_tb_mem_rsp pair_read[$];
  bit pair_active;

  mem_ax_t aw_pending[$];
  longint unsigned aw_cycle[$];
  line_t w_line;
  tag_t w_user;
  int unsigned w_count;
  bit w_bad;
  line_t w_done_data[$];
  tag_t w_done_user[$];
  bit w_done_bad[$];

  ime_tb_mem_rsp b_list[$];
  ime_tb_mem_rsp r_list[$];
  ime_tb_mem_rsp b_current;
  ime_tb_mem_rsp r_current;

  int unsigned data_writes_out[mem_line_t];
  int unsigned data_reads_out[mem_line_t];
  logic [ime_pkg::MemIdWidth-1:0] meta_write_id[mem_line_t][$];
  ime_pkg::axi_resp_e error_lines[mem_line_t];
  ime_pkg::axi_resp_e read_error_lines[mem_line_t];
  ime_pkg::axi_resp_e write_error_lines[mem_line_t];
  // Cycle of the first B with an error response, by address
  longint unsigned write_error_done[mem_line_t];

  longint unsigned data_reads;
  longint unsigned data_writes;
  longint unsigned meta_reads;
  longint unsigned meta_writes;
  // Every data read and write (last_beat is the B cycle) and the AR cycles of counter-block
  // reads, while record_reads is set
  ime_tb_mem_rsp data_read_log[line_idx_t][$];
  ime_tb_mem_rsp data_write_log[line_idx_t][$];
  longint unsigned counter_read_log[block_idx_t][$];
  longint unsigned access_count[mem_line_t];
  bit count_accesses;
  // Reads of each address once track_reads is set: the first one's AR cycle, how many are
  // still unanswered, how many were taken, and the AR cycle of the read whose data was
  // flipped on the bus
  bit track_reads;
  longint unsigned first_read[mem_line_t];
  int unsigned reads_open[mem_line_t];
  int unsigned reads_taken[mem_line_t];
  longint unsigned flipped_read[mem_line_t];
  longint unsigned track_from;
  longint unsigned worst_response;
  longint unsigned untracked_done;
  // Cycle of the latest answer of each kind, for the drain's phases
  longint unsigned meta_read_done[int unsigned];
  longint unsigned meta_write_done;
  longint unsigned data_write_done;

  function new(virtual ime_tb_if vif_in, ime_tb_rand rng_in);
    vif = vif_in;
    rng = rng_in;
  endfunction

  function void set_stalls(int unsigned stall, int unsigned gap);
    aw_stall = stall;
    w_stall = stall;
    ar_stall = stall;
    b_gap = gap;
    r_gap = gap;
  endfunction

  function bit idle();
    return aw_pending.size() == 0 && w_count == 0 && w_done_data.size() == 0 &&
        b_list.size() == 0 && r_list.size() == 0 && b_current == null && r_current == null;
  endfunction

  // Power loss or reset: writes without a B never happened
  // Slowest answer, from address handshake to the last response handshake. An answer queued
  // behind one that was asked before tracking began (a case's own slow answer) is timed from
  // that answer's end, because memory answers in order after pf_warn_n
  function void note_response(ime_tb_mem_rsp entry);
    longint unsigned from;
    if (entry.issued < track_from) begin
      untracked_done = cycle;
      return;
    end
    from = (untracked_done > entry.issued) ? untracked_done : entry.issued;
    if (cycle - from > worst_response) worst_response = cycle - from;
  endfunction

  // Answers due later than the given number of cycles from now are brought forward to it,
  // and no address keeps its extra latency
  function void answer_within(int unsigned cycles);
    extra_latency.delete();
    foreach (r_list[i]) if (r_list[i].due > cycle + cycles) r_list[i].due = cycle + cycles;
    foreach (b_list[i]) if (b_list[i].due > cycle + cycles) b_list[i].due = cycle + cycles;
  endfunction

  function void reset();
    aw_pending.delete();
    aw_cycle.delete();
    w_count = 0;
    w_bad   = 1'b0;
    w_done_data.delete();
    w_done_user.delete();
    w_done_bad.delete();
    b_list.delete();
    r_list.delete();
    b_current = null;
    r_current = null;
    r_offered = 1'b0;
    pair_line.delete();
    pair_read.delete();
    pair_active = 1'b0;
    data_writes_out.delete();
    data_reads_out.delete();
    meta_write_id.delete();
    reads_open.delete();
  endfunction

  function bit is_meta(addr_t addr);
    return model != null && addr >= model.meta_base;
  endfunction

  // Level and index of a metadata address, from the build's largest region
  function bit meta_decode(addr_t addr, output int unsigned level, output logic [63:0] index);
    logic [63:0] offset = 64'(addr - model.meta_base) >> 6;
    level = 0;
    index = 0;
    for (int unsigned k = 0; k <= TreeLevels; k++) begin
      logic [63:0] count = 64'd1 << (RegionLog2Max - 12 - 3 * k);
      if (offset < count) begin
        level = k;
        index = offset;
        return 1'b1;
      end
      offset -= count;
    end
    return 1'b0;
  endfunction

  function void check_ax(mem_ax_t ax, bit write);
    string what = write ? "AW" : "AR";
    bit meta = is_meta(ax.addr);
    if (ax.addr[5:0] != 0)
      tb_error($sformatf("memory %s address %h not line aligned", what, ax.addr));
    if (ax.len != 8'(BeatsPerLine - 1) || ax.size != 3'(SizeLog2) ||
        ax.burst != ime_pkg::AxiBurstIncr) begin
      tb_error($sformatf(
               "memory %s %h is not one INCR line (len %0d size %0d burst %0d)",
               what,
               ax.addr,
               ax.len,
               ax.size,
               ax.burst
               ));
    end
    if (ax.lock != 0 || ax.prot != 0 || ax.cache != 4'b0010) begin
      tb_error(
          $sformatf(
          "memory %s %h has lock %0d prot %0d cache %b", what, ax.addr, ax.lock, ax.prot, ax.cache
          ));
    end
    if (ax.id[ime_pkg::MemIdWidth-1] != meta) begin
      tb_error($sformatf("memory %s %h has ID %h, its top bit must mark metadata", what, ax.addr, ax.id));
    end
    if (meta ? ax.qos != (write ? 4'd0 : 4'd2) : ax.qos != 4'd1) begin
      tb_error($sformatf("memory %s %h has QOS %0d", what, ax.addr, ax.qos));
    end
    if (meta) begin
      int unsigned level;
      logic [63:0] index;
      if (!meta_decode(ax.addr, level, index)) begin
        tb_error($sformatf("memory %s %h beyond the metadata window", what, ax.addr));
      end else if (index >= model.level_limit(level)) begin
        tb_error($sformatf("memory %s of level-%0d entry %h beyond the region", what, level, index
                 ));
      end
    end else if (!model.in_region(line_idx_t'(ax.addr >> 6))) begin
      tb_error($sformatf("memory %s of data line %h outside the region", what, ax.addr));
    end
    if (require_quiet)
      tb_error($sformatf("memory %s %h while the engine is stopped", what, ax.addr));
  endfunction

  task run();
    mem_rsp_t rsp = '0;
    vif.mem_rsp = '0;
    forever begin
      @(negedge vif.clk);
      drive(rsp);
      vif.mem_rsp = rsp;
      #1;
      sample (rsp);
    end
  endtask

  // Oldest response of its ID that is due, picked at random across IDs
  function ime_tb_mem_rsp pick(ref ime_tb_mem_rsp list[$]);
    int candidates[$];
    bit seen[logic [ime_pkg::MemIdWidth-1:0]];
    foreach (list[i]) begin
      if (seen.exists(list[i].id)) continue;
      seen[list[i].id] = 1'b1;
      if (paired(list[i])) continue;
      if (list[i].due <= cycle) begin
        candidates.push_back(i);
        if (!reorder) break;
      end
    end
    if (candidates.size() == 0) return null;
    begin
      int choice = candidates[rng.below(candidates.size())];
      ime_tb_mem_rsp chosen = list[choice];
      list.delete(choice);
      if (choice != 0) ime_tb_cover::hit("mem_response_out_of_order");
      return chosen;
    end
  endfunction

  function void drive(ref mem_rsp_t rsp);
    if (!vif.rst_n) begin
      rsp = '0;
      r_offered = 1'b0;
      return;
    end
    rsp.aw_ready = !rng.chance(aw_stall);
    rsp.w_ready  = !rng.chance(w_stall);
    rsp.ar_ready = !rng.chance(ar_stall);

    if (b_current == null && !rng.chance(b_gap)) b_current = pick(b_list);
    rsp.b_valid = b_current != null;
    if (b_current != null) begin
      rsp.b.id   = b_current.id;
      rsp.b.resp = b_current.resp;
    end

    if (r_current == null && pair_line.size() != 0) start_pair();
    if (r_current == null) r_current = pick(r_list);
    rsp.r_valid = r_current != null && ((r_hold && r_offered) || !rng.chance(r_gap));
    r_offered = rsp.r_valid;
    if (r_current != null) begin
      rsp.r.id   = r_current.id;
      rsp.r.resp = r_current.resp;
      rsp.r.data = r_current.data[DataWidth*r_current.beat+:DataWidth];
      rsp.r.user = (r_current.beat == 0 && !is_meta(r_current.addr)) ? r_current.user : '0;
      rsp.r.last = r_current.beat == BeatsPerLine - 1;
    end
  endfunction

  function void sample (mem_rsp_t rsp);
    mem_req_t req = vif.mem_req;
    if (!vif.rst_n) return;

    if (req.aw_valid && !rsp.aw_ready) ime_tb_cover::hit("mem_aw_stalled");
    if (req.w_valid && !rsp.w_ready) ime_tb_cover::hit("mem_w_stalled");
    if (req.ar_valid && !rsp.ar_ready) ime_tb_cover::hit("mem_ar_stalled");
    // The engine takes every R beat and B response in the cycle memory offers it
    if (rsp.r_valid && !req.r_ready) tb_error("memory R beat offered and RREADY low");
    if (rsp.b_valid && !req.b_ready) tb_error("memory B offered and BREADY low");
    if (req.aw_valid && rsp.aw_ready) begin
      check_ax(req.aw, 1'b1);
      aw_pending.push_back(req.aw);
      aw_cycle.push_back(cycle);
      on_write_issue(req.aw);
    end
    if (req.w_valid && rsp.w_ready) take_w(req.w);
    while (aw_pending.size() != 0 && w_done_data.size() != 0) finish_write();

    if (req.ar_valid && rsp.ar_ready) begin
      check_ax(req.ar, 1'b0);
      take_ar(req.ar);
    end

    if (rsp.b_valid && req.b_ready) begin
      note_response(b_current);
      if (is_meta(b_current.addr)) meta_write_done = cycle;
      else data_write_done = cycle;
      commit_write(b_current);
      b_current = null;
    end
    if (rsp.r_valid && req.r_ready) begin
      ime_tb_mem_rsp taken = r_current;
      bit taken_last = r_current.beat == BeatsPerLine - 1;
      r_offered = 1'b0;
      if (r_current.beat == 0) r_current.first_beat = cycle;
      if (r_current.beat == BeatsPerLine - 1) begin
        mem_line_t addr = mem_line_t'(r_current.addr >> 6);
        note_response(r_current);
        if (reads_open.exists(addr)) begin
          if (reads_open[addr] == 1) reads_open.delete(addr);
          else reads_open[addr]--;
        end
        if (is_meta(r_current.addr)) begin
          int unsigned level;
          logic [63:0] index;
          meta_reads++;
          if (meta_decode(r_current.addr, level, index)) meta_read_done[level] = cycle;
        end else begin
          data_reads++;
          if (data_reads_out[addr] == 1) data_reads_out.delete(addr);
          else data_reads_out[addr]--;
          if (record_reads) begin
            r_current.last_beat = cycle;
            data_read_log[line_idx_t'(addr)].push_back(r_current);
          end
        end
        r_current = null;
      end else begin
        r_current.beat++;
      end
      if (pair_active) next_pair_beat(taken, taken_last);
    end
  endfunction

  // Interleaved answers

  function void interleave(mem_line_t first, mem_line_t second);
    pair_line = '{first, second};
    pair_read.delete();
    pair_active = 1'b0;
  endfunction

  function bit paired(ime_tb_mem_rsp entry);
    if (entry.write || is_meta(entry.addr)) return 1'b0;
    foreach (pair_line[k]) if (pair_line[k] == mem_line_t'(entry.addr >> 6)) return 1'b1;
    return 1'b0;
  endfunction

  function bit pair_match(ime_tb_mem_rsp entry, int k);
    return !entry.write && !is_meta(entry.addr) && mem_line_t'(entry.addr >> 6) == pair_line[k];
  endfunction

  // Both reads due and each the oldest of its ID
  function void start_pair();
    int found[2] = '{-1, -1};
    bit seen[logic [ime_pkg::MemIdWidth-1:0]];
    foreach (r_list[i]) begin
      for (int k = 0; k < 2; k++) begin
        if (found[k] < 0 && !seen.exists(r_list[i].id) && pair_match(r_list[i], k)) found[k] = i;
      end
      seen[r_list[i].id] = 1'b1;
    end
    if (found[0] < 0 || found[1] < 0) return;
    if (r_list[found[0]].due > cycle || r_list[found[1]].due > cycle) return;
    if (r_list[found[0]].id == r_list[found[1]].id) begin
      tb_error($sformatf(
               "reads of %h and %h to interleave share ID %h",
               r_list[found[0]].addr,
               r_list[found[1]].addr,
               r_list[found[0]].id
               ));
    end
    pair_read = '{r_list[found[0]], r_list[found[1]]};
    if (found[0] > found[1]) begin
      r_list.delete(found[0]);
      r_list.delete(found[1]);
    end else begin
      r_list.delete(found[1]);
      r_list.delete(found[0]);
    end
    pair_line.delete();
    pair_active = 1'b1;
    r_current   = pair_read[0];
    ime_tb_cover::hit("mem_r_interleaved");
  endfunction

  function void next_pair_beat(ime_tb_mem_rsp taken, bit taken_last);
    ime_tb_mem_rsp other = (taken == pair_read[0]) ? pair_read[$] : pair_read[0];
    if (taken_last) begin
      foreach (pair_read[i]) begin
        if (pair_read[i] == taken) begin
          pair_read.delete(i);
          break;
        end
      end
    end
    if (pair_read.size() == 0) begin
      pair_active = 1'b0;
      r_current   = null;
    end else if (pair_read.size() == 1) begin
      r_current = pair_read[0];
    end else begin
      r_current = other;
    end
  endfunction

  // Ordering the memory port promises, checked as each request is issued
  function void cover_meta(addr_t addr, string what);
    int unsigned level;
    logic [63:0] index;
    if (meta_decode(addr, level, index))
      ime_tb_cover::hit($sformatf("mem_meta_%s_level%0d", what, level));
  endfunction

  function void on_write_issue(mem_ax_t ax);
    mem_line_t addr = mem_line_t'(ax.addr >> 6);
    if (is_meta(ax.addr)) cover_meta(ax.addr, "write");
    else ime_tb_cover::hit("mem_data_write");
    if (count_accesses) access_count[addr]++;
    if (is_meta(ax.addr)) begin
      foreach (meta_write_id[addr][i]) begin
        if (meta_write_id[addr][i] != ax.id) begin
          tb_error($sformatf(
                   "two writes to metadata %h outstanding on IDs %h and %h",
                   ax.addr,
                   meta_write_id[addr][i],
                   ax.id
                   ));
        end
      end
      meta_write_id[addr].push_back(ax.id);
    end else begin
      if (data_writes_out.exists(addr) || data_reads_out.exists(addr)) begin
        tb_error($sformatf(
                 "data write to %h while another access of the line is outstanding", ax.addr));
      end
      data_writes_out[addr]++;
      if (require_open) begin
        ime_pkg::root_record_t record;
        if (!nv.last_written(record) || record.state != ime_pkg::RecOpen) begin
          tb_error($sformatf("data write to %h issued while the newest record is not OPEN", ax.addr
                   ));
        end
      end
    end
  endfunction

  function void take_w(mem_w_t w_in);
    w_line[DataWidth*w_count+:DataWidth] = w_in.data;
    if (w_in.strb != '1) w_bad = 1'b1;
    if (w_count == 0) w_user = w_in.user;
    else if (w_in.user != '0) w_bad = 1'b1;
    if (w_in.last != (w_count == BeatsPerLine - 1)) begin
      tb_error($sformatf("memory WLAST %0d on beat %0d", w_in.last, w_count));
    end
    if (w_count == BeatsPerLine - 1 || w_in.last) begin
      w_done_data.push_back(w_line);
      w_done_user.push_back(w_user);
      w_done_bad.push_back(w_bad);
      w_count = 0;
      w_bad   = 1'b0;
    end else begin
      w_count++;
    end
  endfunction

  function void finish_write();
    mem_ax_t ax = aw_pending.pop_front();
    longint unsigned issued = aw_cycle.pop_front();
    line_t data = w_done_data.pop_front();
    tag_t user = w_done_user.pop_front();
    bit bad = w_done_bad.pop_front();
    mem_line_t addr = mem_line_t'(ax.addr >> 6);
    ime_tb_mem_rsp entry = new();
    if (bad)
      tb_error($sformatf(
               "memory write %h with strobes not all set or user bits on a later beat", ax.addr));
    entry.write = 1'b1;
    entry.issued = issued;
    entry.id = ax.id;
    entry.addr = ax.addr;
    if (write_range) entry.due = cycle + write_latency + rng.below(write_jitter + 1);
    else entry.due = cycle + latency + rng.below(jitter + 1);
    if (extra_latency.exists(addr)) entry.due += extra_latency[addr];
    entry.data = data;
    entry.user = user;
    entry.resp = error_lines.exists(addr) ? error_lines[addr] : ime_pkg::AxiOkay;
    if (write_error_lines.exists(addr)) entry.resp = write_error_lines[addr];
    if (is_meta(ax.addr)) begin
      meta_writes++;
      if (user != '0) tb_error($sformatf("metadata write %h with nonzero WUSER", ax.addr));
    end else begin
      data_writes++;
      if (model != null && entry.resp == ime_pkg::AxiOkay) begin
        entry.version = model.on_mem_data_write(line_idx_t'(addr), data, user);
      end
    end
    b_list.push_back(entry);
  endfunction

  function void commit_write(ime_tb_mem_rsp entry);
    mem_line_t addr = mem_line_t'(entry.addr >> 6);
    if (entry.resp == ime_pkg::AxiOkay) store.write(addr, entry.data, entry.user);
    else if (!write_error_done.exists(addr)) write_error_done[addr] = cycle;
    if (is_meta(entry.addr)) begin
      if (meta_write_id.exists(addr)) begin
        void'(meta_write_id[addr].pop_front());
        if (meta_write_id[addr].size() == 0) meta_write_id.delete(addr);
      end
    end else begin
      if (data_writes_out.exists(addr)) begin
        if (data_writes_out[addr] == 1) data_writes_out.delete(addr);
        else data_writes_out[addr]--;
      end
      if (entry.version != null) model.on_mem_data_durable(entry.version);
      if (record_reads) begin
        entry.last_beat = cycle;
        data_write_log[line_idx_t'(addr)].push_back(entry);
      end
    end
  endfunction

  function void take_ar(mem_ax_t ax);
    mem_line_t addr = mem_line_t'(ax.addr >> 6);
    ime_tb_mem_rsp entry = new();
    if (is_meta(ax.addr)) cover_meta(ax.addr, "read");
    else ime_tb_cover::hit("mem_data_read");
    if (record_reads && is_meta(ax.addr)) begin
      int unsigned level;
      logic [63:0] index;
      if (meta_decode(ax.addr, level, index) && level == 0) begin
        counter_read_log[block_idx_t'(index)].push_back(cycle);
      end
    end
    if (count_accesses) access_count[addr]++;
    if (track_reads) begin
      if (!first_read.exists(addr)) first_read[addr] = cycle;
      reads_open[addr]++;
      reads_taken[addr]++;
    end
    if (is_meta(ax.addr)) begin
      if (meta_write_id.exists(addr)) begin
        tb_error($sformatf("metadata read of %h while a write to it is outstanding", ax.addr));
      end
    end else begin
      if (data_writes_out.exists(addr)) begin
        tb_error($sformatf("data read of %h while a write of the line is outstanding", ax.addr));
      end
      data_reads_out[addr]++;
    end
    entry.write = 1'b0;
    entry.issued = cycle;
    entry.id = ax.id;
    entry.addr = ax.addr;
    entry.due = cycle + latency + rng.below(jitter + 1) +
        (extra_latency.exists(addr) ? extra_latency[addr] : 0);
    entry.resp = error_lines.exists(addr) ? error_lines[addr] : ime_pkg::AxiOkay;
    if (read_error_lines.exists(addr)) entry.resp = read_error_lines[addr];
    void'(store.read(addr, entry.data, entry.user));
    // A tag corrupted on the bus only, memory keeps the good one
    if (flip_tag_once.exists(addr)) begin
      entry.user[0] = ~entry.user[0];
      flip_tag_once.delete(addr);
    end
    if (flip_data_once.exists(addr)) begin
      entry.data[flip_data_once[addr]] = ~entry.data[flip_data_once[addr]];
      flip_data_once.delete(addr);
      if (track_reads) flipped_read[addr] = cycle;
    end
    if (flip_data_always.exists(addr)) begin
      entry.data[flip_data_always[addr]] = ~entry.data[flip_data_always[addr]];
    end
    r_list.push_back(entry);
  endfunction
endclass
