// Host AXI4 master

class ime_tb_host;
  virtual ime_tb_if vif;
  ime_tb_model model;
  ime_tb_rand rng;

  // Percent of cycles a channel idles or stalls
  int unsigned aw_gap;
  int unsigned w_gap;
  int unsigned ar_gap;
  int unsigned b_stall;
  int unsigned r_stall;
  // R beats and B responses the host may still take, or -1 for no limit
  int r_allowed = -1;
  int b_allowed = -1;

  ime_tb_txn aw_queue[$];
  ime_tb_txn w_queue[$];
  ime_tb_txn ar_queue[$];
  ime_tb_txn writes[$];
  ime_tb_txn reads[$];
  ime_tb_txn aw_current;
  ime_tb_txn ar_current;
  ime_tb_txn w_current;
  int unsigned w_beat;
  bit w_offered;

  longint unsigned last_write;
  longint unsigned lines_read;
  longint unsigned lines_written;
  longint unsigned first_r_cycle[line_idx_t];
  // Line of the R beat taken in each cycle, while record_first_r is set
  line_idx_t r_beat_line[longint unsigned];
  ime_tb_txn last_r_txn;
  bit record_first_r;
  // Keep offering AW, W and AR while the engine is in reset, to check that none is taken
  bit offer_in_reset;

  function new(virtual ime_tb_if vif_in, ime_tb_rand rng_in);
    vif = vif_in;
    rng = rng_in;
  endfunction

  function void set_stalls(int unsigned gap, int unsigned stall);
    aw_gap  = gap;
    w_gap   = gap;
    ar_gap  = gap;
    b_stall = stall;
    r_stall = stall;
  endfunction

  function void write(ime_tb_txn txn);
    txn.cycle_queued = cycle;
    aw_queue.push_back(txn);
    w_queue.push_back(txn);
  endfunction

  function void read(ime_tb_txn txn);
    txn.cycle_queued = cycle;
    ar_queue.push_back(txn);
  endfunction

  function bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && ar_queue.size() == 0 &&
        writes.size() == 0 && reads.size() == 0 && aw_current == null && ar_current == null &&
        w_current == null;
  endfunction

  function int unsigned outstanding();
    return writes.size() + reads.size() + aw_queue.size() + ar_queue.size();
  endfunction

  // Everything in flight is abandoned with the engine's reset
  function void reset();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    writes.delete();
    reads.delete();
    aw_current = null;
    ar_current = null;
    w_current = null;
    w_offered = 1'b0;
    w_beat = 0;
    r_allowed = -1;
    b_allowed = -1;
  endfunction

  // What the open bursts are waiting for, after a time-out
  function void report_open(int unsigned limit);
    int unsigned shown = 0;
    foreach (writes[i]) begin
      if (shown++ < limit) begin
        tb_info($sformatf(
                "  open %s: %0d of %0d W beats taken, no B",
                writes[i].describe(),
                writes[i].w_sent,
                writes[i].beats()
                ));
      end
    end
    foreach (reads[i]) begin
      if (shown++ < limit) begin
        tb_info($sformatf(
                "  open %s: %0d of %0d R beats",
                reads[i].describe(),
                reads[i].rdata.size(),
                reads[i].beats()
                ));
      end
    end
    if (aw_current != null)
      tb_info($sformatf("  AW offered, not taken: %s", aw_current.describe()));
    if (ar_current != null)
      tb_info($sformatf("  AR offered, not taken: %s", ar_current.describe()));
    if (w_current != null) begin
      tb_info($sformatf("  W beat %0d offered for %s", w_beat, w_current.describe()));
    end
    tb_info($sformatf("  %0d AW, %0d AR queued behind", aw_queue.size(), ar_queue.size()));
  endfunction

  static function host_ax_t make_ax(ime_tb_txn txn);
    host_ax_t ax = '0;
    ax.id = txn.id;
    ax.addr = txn.addr;
    ax.len = 8'(txn.len);
    ax.size = 3'(txn.size);
    ax.burst = txn.burst;
    ax.lock = txn.lock;
    ax.cache = txn.cache;
    ax.prot = txn.prot;
    ax.qos = txn.qos;
    return ax;
  endfunction

  // Every model drives at the falling edge and samples handshakes one time unit later, so
  // all of them see the values of the next rising edge
  task run();
    host_req_t req = '0;
    vif.host_req = '0;
    forever begin
      @(negedge vif.clk);
      drive(req);
      vif.host_req = req;
      #1;
      sample (req);
    end
  endtask

  function void drive(ref host_req_t req);
    if (!vif.rst_n && !offer_in_reset) begin
      req = '0;
      return;
    end

    if (aw_current == null && aw_queue.size() != 0 && !rng.chance(aw_gap)) begin
      aw_current = aw_queue.pop_front();
    end
    req.aw_valid = aw_current != null;
    if (aw_current != null) req.aw = make_ax(aw_current);

    if (w_current == null && w_queue.size() != 0) begin
      w_current = w_queue.pop_front();
      w_beat = 0;
    end
    if (w_current != null && !w_offered && w_beat < w_current.w_hold_at && !rng.chance(w_gap))
      w_offered = 1'b1;
    req.w_valid = w_offered;
    if (w_offered) begin
      req.w.data = w_current.wdata[w_beat];
      req.w.strb = w_current.wstrb[w_beat];
      req.w.last = w_beat == w_current.len;
      req.w.user = w_current.wuser;
    end

    if (ar_current == null && ar_queue.size() != 0 && !rng.chance(ar_gap)) begin
      ar_current = ar_queue.pop_front();
    end
    req.ar_valid = ar_current != null;
    if (ar_current != null) req.ar = make_ax(ar_current);

    req.b_ready = !rng.chance(b_stall) && b_allowed != 0;
    req.r_ready = !rng.chance(r_stall) && r_allowed != 0;
  endfunction

  function void sample (host_req_t req);
    host_rsp_t rsp = vif.host_rsp;
    if (!vif.rst_n) return;

    if (req.aw_valid && rsp.aw_ready) begin
      aw_current.addr_done  = 1'b1;
      aw_current.cycle_addr = cycle;
      model.on_write_addr(aw_current);
      if (aw_current.illegal) ime_tb_cover::hit("host_write_illegal");
      else cover_burst(aw_current);
      writes.push_back(aw_current);
      aw_current = null;
      last_write = cycle;
    end
    if ((req.aw_valid && !rsp.aw_ready) || (req.ar_valid && !rsp.ar_ready) ||
        (req.w_valid && !rsp.w_ready)) begin
      ime_tb_cover::hit("host_request_stalled_by_engine");
    end
    if (rsp.r_valid && !req.r_ready) ime_tb_cover::hit("host_r_stalled_by_host");
    if (rsp.b_valid && !req.b_ready) ime_tb_cover::hit("host_b_stalled_by_host");

    if (req.w_valid && rsp.w_ready) begin
      w_current.w_sent++;
      w_offered = 1'b0;
      if (w_beat == w_current.len) w_current = null;
      else w_beat++;
    end

    if (req.ar_valid && rsp.ar_ready) begin
      ar_current.addr_done  = 1'b1;
      ar_current.cycle_addr = cycle;
      model.on_read_addr(ar_current);
      if (ar_current.illegal) ime_tb_cover::hit("host_read_illegal");
      else cover_burst(ar_current);
      reads.push_back(ar_current);
      ar_current = null;
    end

    if (rsp.b_valid && req.b_ready) begin
      if (b_allowed > 0) b_allowed--;
      take_b(rsp.b.id, rsp.b.resp);
    end
    if (rsp.r_valid && req.r_ready) begin
      if (r_allowed > 0) r_allowed--;
      take_r(rsp.r.id, rsp.r.data, rsp.r.resp, rsp.r.last);
    end
  endfunction

  function void cover_burst(ime_tb_txn txn);
    string dir = txn.write ? "write" : "read";
    ime_tb_cover::hit($sformatf("host_%s_%s_size%0d", dir, burst_name(txn.burst), txn.size));
    if (txn.addr % (64'd1 << txn.size) != 0) ime_tb_cover::hit($sformatf("host_%s_unaligned", dir));
    if (txn.runs() > 1) ime_tb_cover::hit($sformatf("host_%s_several_lines", dir));
    if (txn.write) begin
      for (int unsigned r = 0; r < txn.runs(); r++) begin
        line_t data;
        logic [63:0] mask;
        txn.run_merge(r, data, mask);
        ime_tb_cover::hit(mask == '1 ? "host_line_write_full" : "host_line_write_partial");
      end
    end
    // Another burst on the same line still open
    foreach (writes[i]) begin
      foreach (writes[i].run_line[a]) begin
        foreach (txn.run_line[b]) begin
          if (writes[i].run_line[a] == txn.run_line[b]) begin
            ime_tb_cover::hit($sformatf("host_same_line_%s_after_write", dir));
            return;
          end
        end
      end
    end
    foreach (reads[i]) begin
      foreach (reads[i].run_line[a]) begin
        foreach (txn.run_line[b]) begin
          if (reads[i].run_line[a] == txn.run_line[b]) begin
            ime_tb_cover::hit($sformatf("host_same_line_%s_after_read", dir));
            return;
          end
        end
      end
    end
  endfunction

  function void take_b(logic [ime_pkg::HostIdWidth-1:0] id, ime_pkg::axi_resp_e resp);
    ime_tb_txn txn;
    int index = -1;
    foreach (writes[i]) begin
      if (writes[i].id == id) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      tb_error($sformatf("host B with ID %0d and no write outstanding on it", id));
      return;
    end
    txn = writes[index];
    if (index != 0) ime_tb_cover::hit("host_b_out_of_order_across_ids");
    writes.delete(index);
    ime_tb_cover::hit($sformatf("host_bresp_%s", resp_name(resp)));
    last_write = cycle;
    if (txn.w_sent != txn.beats()) begin
      tb_error($sformatf("%s: B before its last W beat", txn.describe()));
    end
    txn.bresp = resp;
    txn.done = 1'b1;
    txn.cycle_done = cycle;
    lines_written += txn.runs();
    model.on_write_resp(txn, resp);
  endfunction

  function void take_r(logic [ime_pkg::HostIdWidth-1:0] id, beat_t data, ime_pkg::axi_resp_e resp,
                       logic last);
    ime_tb_txn txn;
    int index = -1;
    int unsigned beat;
    foreach (reads[i]) begin
      if (reads[i].id == id) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      tb_error($sformatf("host R with ID %0d and no read outstanding on it", id));
      return;
    end
    txn  = reads[index];
    beat = txn.rdata.size();
    if (beat == 0 && index != 0) ime_tb_cover::hit("host_r_out_of_order_across_ids");
    if (beat != 0 && last_r_txn != null && last_r_txn != txn) begin
      ime_tb_cover::hit("host_r_interleaved_across_ids");
    end
    last_r_txn = txn;
    ime_tb_cover::hit($sformatf("host_rresp_%s", resp_name(resp)));
    txn.rdata.push_back(data);
    txn.rresp.push_back(resp);
    txn.rcycle.push_back(cycle);
    if (last != (beat == txn.len)) begin
      tb_error($sformatf("%s: RLAST %0d on beat %0d", txn.describe(), last, beat));
    end

    for (int unsigned r = 0; r < txn.runs(); r++) begin
      if (record_first_r && beat >= txn.run_first[r] && beat <= txn.run_last[r])
        r_beat_line[cycle] = txn.run_line[r];
      if (txn.run_first[r] == beat && record_first_r && !first_r_cycle.exists(txn.run_line[r]))
        first_r_cycle[txn.run_line[r]] = cycle;
      if (txn.run_last[r] == beat) begin
        model.check_read_run(txn, r);
        lines_read++;
      end
    end

    if (beat == txn.len) begin
      reads.delete(index);
      txn.done = 1'b1;
      txn.cycle_done = cycle;
    end
  endfunction
endclass
