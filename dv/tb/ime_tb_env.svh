// Bench environment and end-of-test checks

class ime_tb_env;
  virtual ime_tb_if vif;
  ime_tb_rand rng;
  ime_tb_host host;
  ime_tb_mem mem;
  ime_tb_nv nv;
  ime_tb_apb apb;
  ime_tb_key_source keys;

  ime_tb_mem_store store;
  ime_tb_nv_store nv_store;
  ime_tb_crypto crypto;
  ime_tb_model model;
  ime_tb_image image;
  logic [255:0] data_key;
  logic [255:0] tree_key;

  int unsigned region_log2;
  addr_t meta_base;
  int unsigned stop_loss;
  int unsigned idle_cycles;
  int unsigned id_range;
  logic [31:0] irq_enable;

  function new(virtual ime_tb_if vif_in);
    vif = vif_in;
    rng = new(64'h1);
    host = new(vif, rng);
    mem = new(vif, rng);
    nv = new(vif, rng);
    apb = new(vif);
    keys = new(vif);
    vif.pf_warn_n = 1'b1;
  endfunction

  // Cover points of the test plan, listed so that one never hit shows up as zero
  static function void declare_cover_points();
    string dirs[2] = '{"read", "write"};
    string bursts[3] = '{"FIXED", "INCR", "WRAP"};
    string records[4] = '{"CLEAN", "CLOSED", "OPEN", "FORMATTING"};
    foreach (dirs[d]) begin
      foreach (bursts[b]) begin
        for (int unsigned size = 0; size <= SizeLog2; size++) begin
          ime_tb_cover::declare($sformatf("host_%s_%s_size%0d", dirs[d], bursts[b], size));
        end
      end
      ime_tb_cover::declare($sformatf("host_%s_unaligned", dirs[d]));
      ime_tb_cover::declare($sformatf("host_%s_several_lines", dirs[d]));
      ime_tb_cover::declare($sformatf("host_same_line_%s_after_read", dirs[d]));
      ime_tb_cover::declare($sformatf("host_same_line_%s_after_write", dirs[d]));
    end
    ime_tb_cover::declare("host_line_write_full");
    ime_tb_cover::declare("host_line_write_partial");
    ime_tb_cover::declare("host_b_out_of_order_across_ids");
    ime_tb_cover::declare("host_r_out_of_order_across_ids");
    ime_tb_cover::declare("host_r_interleaved_across_ids");
    ime_tb_cover::declare("host_request_stalled_by_engine");
    ime_tb_cover::declare("host_r_stalled_by_host");
    ime_tb_cover::declare("host_b_stalled_by_host");
    ime_tb_cover::declare("host_rresp_OKAY");
    ime_tb_cover::declare("host_rresp_SLVERR");
    ime_tb_cover::declare("host_rresp_DECERR");
    ime_tb_cover::declare("host_bresp_OKAY");
    ime_tb_cover::declare("host_bresp_SLVERR");
    ime_tb_cover::declare("host_bresp_DECERR");
    ime_tb_cover::declare("mem_aw_stalled");
    ime_tb_cover::declare("mem_w_stalled");
    ime_tb_cover::declare("mem_ar_stalled");
    ime_tb_cover::declare("mem_response_out_of_order");
    ime_tb_cover::declare("mem_r_interleaved");
    ime_tb_cover::declare("mem_data_read");
    ime_tb_cover::declare("mem_data_write");
    for (int unsigned level = 0; level <= TreeLevels; level++) begin
      ime_tb_cover::declare($sformatf("mem_meta_read_level%0d", level));
      ime_tb_cover::declare($sformatf("mem_meta_write_level%0d", level));
    end
    foreach (records[i]) ime_tb_cover::declare($sformatf("record_commit_%s", records[i]));
    ime_tb_cover::declare("idle_commit");
    ime_tb_cover::declare("page_reencrypted");
    ime_tb_cover::declare("drain_done");
    ime_tb_cover::declare("reset_with_traffic");
    ime_tb_cover::declare("pf_cut_OPEN");
    ime_tb_cover::declare("pf_cut_CLOSED");
    ime_tb_cover::declare("same_line_round");
  endfunction

  task start_agents();
    fork
      host.run();
      mem.run();
      nv.run();
    join_none
  endtask

  // Fresh models, keys and memory for one test, with the default knobs
  function void begin_test(logic [63:0] seed);
    rng = new(seed);
    host.rng = new(rng.next64());
    mem.rng = new(rng.next64());
    nv.rng = new(rng.next64());
    store = new();
    nv_store = new();
    data_key = rng.key();
    tree_key = rng.key();
    crypto = new(data_key, tree_key);
    model = new(crypto);
    image = null;

    apb.dead = 1'b0;
    host.model = model;
    host.reset();
    host.lines_read = 0;
    host.lines_written = 0;
    host.set_stalls(10, 10);
    host.record_first_r = 1'b0;
    host.offer_in_reset = 1'b0;
    host.first_r_cycle.delete();
    host.r_beat_line.delete();
    mem.model = model;
    mem.store = store;
    mem.nv = nv_store;
    mem.reset();
    mem.set_stalls(10, 10);
    mem.latency = 100;
    mem.reorder = 1'b1;
    mem.r_hold = 1'b1;
    mem.require_open = 1'b0;
    mem.require_quiet = 1'b1;
    mem.record_reads = 1'b0;
    mem.data_read_log.delete();
    mem.data_write_log.delete();
    mem.counter_read_log.delete();
    mem.error_lines.delete();
    mem.read_error_lines.delete();
    mem.write_error_lines.delete();
    mem.write_error_done.delete();
    mem.count_accesses = 1'b0;
    mem.access_count.delete();
    mem.track_reads = 1'b0;
    mem.first_read.delete();
    mem.reads_open.delete();
    mem.reads_taken.delete();
    mem.flipped_read.delete();
    mem.data_reads = 0;
    mem.data_writes = 0;
    mem.meta_reads = 0;
    mem.meta_writes = 0;
    mem.jitter = 0;
    mem.write_range = 1'b0;
    mem.extra_latency.delete();
    mem.flip_tag_once.delete();
    mem.flip_data_once.delete();
    mem.flip_data_always.delete();
    nv.store  = nv_store;
    nv.stall  = 20;
    nv.writes = 0;
    nv.reads  = 0;
    nv.reset();

    region_log2 = 20;
    meta_base = addr_t'(64'd1 << (RegionLog2Max + 1));
    stop_loss = 4;
    idle_cycles = 256;
    id_range = 16;
    irq_enable = IrqFault | IrqKeyRefused | IrqDrainDone | IrqCmdRefused;
    vif.pf_warn_n = 1'b1;
  endfunction

  // Image over the given blocks, loaded into memory and the model
  function ime_tb_image build_image(block_idx_t blocks[$], logic [15:0] generation = 16'd1);
    image = new(crypto, region_log2, meta_base, generation, stop_loss, rng.next64());
    foreach (blocks[i]) image.add_block(blocks[i]);
    return image;
  endfunction

  function void finish_image();
    image.build(store);
    model.load_image(image);
    nv.expect_region = region_log2;
  endfunction

  function void build_pages(block_idx_t first, int unsigned count);
    block_idx_t blocks[$];
    for (int unsigned i = 0; i < count; i++) blocks.push_back(first + block_idx_t'(i));
    void'(build_image(blocks));
    finish_image();
  endfunction

  // A clean record over the image, in a random slot with the other slot older or empty
  function void write_clean_record();
    ime_pkg::root_record_t record;
    logic [31:0] seq = 32'(rng.range(1, 1000));
    bit slot = rng.chance(50);
    record = image.record(seq, ime_pkg::RecClean);
    nv_store.slot[slot] = record;
    if (rng.chance(50)) begin
      ime_pkg::root_record_t older = image.record(seq - 1, ime_pkg::RecClosed);
      older.root = rng.next64();
      nv_store.slot[!slot] = older;
    end else begin
      nv_store.slot[!slot] = '0;
    end
  endfunction

  // Reset the engine alone; memory keeps what received its B and the slots stay
  task reset_engine(int unsigned hold = 8);
    @(posedge vif.clk);
    #2;
    vif.rst_n = 1'b0;
    // Power is back before the engine leaves reset
    vif.pf_warn_n = 1'b1;
    host.reset();
    mem.reset();
    nv.reset();
    if (model != null) model.on_reset();
    mem.require_open  = 1'b0;
    mem.require_quiet = 1'b1;
    repeat (hold) @(posedge vif.clk);
    #2;
    vif.rst_n = 1'b1;
    // The engine leaves reset on the second rising edge after rst_ni rises
    repeat (3) @(posedge vif.clk);
  endtask

  task wait_cycles(longint unsigned count);
    for (longint unsigned i = 0; i < count; i++) @(posedge vif.clk);
  endtask

  task read_reg(logic [11:0] addr, output logic [31:0] data);
    apb.read(addr, data);
  endtask

  task write_reg(logic [11:0] addr, logic [31:0] data);
    apb.write(addr, data);
  endtask

  task load_keys(output bit ok);
    bit taken;
    ok = 1'b1;
    keys.load(ime_pkg::KeyData, data_key, 256, taken);
    if (!taken) begin
      tb_error("data key not taken by the key port");
      ok = 1'b0;
      return;
    end
    keys.load(ime_pkg::KeyTree, tree_key, 256, taken);
    if (!taken) begin
      tb_error("tree key not taken by the key port");
      ok = 1'b0;
    end
  endtask

  task wait_status_bit(int unsigned index, bit value, longint unsigned timeout, output bit ok);
    logic [31:0] status;
    longint unsigned start = cycle;
    ok = 1'b0;
    do begin
      read_reg(RegStatus, status);
      if (status[index] == value) begin
        ok = 1'b1;
        return;
      end
    end while (cycle - start < timeout);
  endtask

  // Poll STATE after a command until it settles; STOPPED counts only with an outcome flag
  // or once the command has had time to take effect
  task wait_settled(longint unsigned timeout, output engine_state_e state,
                    output logic [31:0] status);
    longint unsigned start = cycle;
    do begin
      read_reg(RegStatus, status);
      state = engine_state_e'(status[3:0]);
      if (!(state inside {StateBooting, StateFormatting, StateRecovering, StateStopped})) return;
      if (state == StateStopped && (status[StatusLocked] || status[StatusNeedFormat] ||
                                    status[StatusConfigErr] || cycle - start > 200))
        return;
      wait_cycles(8);
    end while (cycle - start < timeout);
  endtask

  task configure();
    model.region_log2 = region_log2;
    model.meta_base   = meta_base;
    if (image == null) model.stop_loss = stop_loss;
    nv.expect_region = region_log2;
    write_reg(RegRegion, 32'(region_log2));
    write_reg(RegMetaBaseLo, meta_base[31:0]);
    write_reg(RegMetaBaseHi, 32'(meta_base[47:32]));
    write_reg(RegStopLoss, 32'(stop_loss));
    write_reg(RegIdleCycles, 32'(idle_cycles));
    write_reg(RegIrqEnable, irq_enable);
  endtask

  // Keys, registers and START; returns the state the boot settles in
  task start_engine(output engine_state_e state, output logic [31:0] status, output bit ok,
                    input longint unsigned timeout = 20000);
    bit ready;
    state  = StateStopped;
    status = '0;
    load_keys(ok);
    if (!ok) return;
    wait_status_bit(StatusKeysReady, 1'b1, 4000, ready);
    if (!ready) begin
      tb_error("STATUS.KEYS_READY did not rise after both keys were loaded");
      ok = 1'b0;
      return;
    end
    configure();
    mem.require_quiet = 1'b0;
    write_reg(RegCtrl, CtrlStart);
    wait_settled(timeout, state, status);
    if (state == StateRunning && !status[StatusLocked]) mem.require_open = 1'b1;
  endtask

  // The usual start: a clean record over a preformatted image, expected to run
  task boot_clean(output bit ok);
    engine_state_e state;
    logic [31:0] status;
    write_clean_record();
    reset_engine();
    start_engine(state, status, ok);
    if (!ok) return;
    if (state != StateRunning || status[StatusLocked]) begin
      tb_error($sformatf("clean boot ended in state %s with STATUS %h", state_name(state), status));
      ok = 1'b0;
    end
  endtask

  task wait_idle(longint unsigned timeout, output bit ok);
    longint unsigned start = cycle;
    ok = 1'b1;
    while (!(host.idle() && mem.idle())) begin
      if (cycle - start >= timeout) begin
        tb_abort($sformatf(
                 "traffic not finished after %0d cycles (%0d host bursts, memory %s)",
                 timeout,
                 host.outstanding(),
                 mem.idle() ? "idle" : "busy"
                 ));
        host.report_open(8);
        ok = 1'b0;
        return;
      end
      @(posedge vif.clk);
    end
  endtask

  // Bursts the engine accepted have their responses; queued ones may never be taken
  task wait_accepted(longint unsigned timeout, output bit ok);
    longint unsigned start = cycle;
    ok = 1'b1;
    while (host.writes.size() != 0 || host.reads.size() != 0 ||
           (host.w_current != null && host.w_current.addr_done)) begin
      if (cycle - start >= timeout) begin
        tb_abort($sformatf(
                 "%0d accepted bursts unanswered after %0d cycles",
                 host.writes.size() + host.reads.size(),
                 timeout
                 ));
        ok = 1'b0;
        return;
      end
      @(posedge vif.clk);
    end
  endtask

  // Traffic

  function ime_tb_txn line_txn(bit write, line_idx_t line);
    ime_tb_txn txn = new(
        write,
        8'(rng.below(
            id_range
        )),
        addr_t'({
          line, 6'h0
        }),
        BeatsPerLine - 1,
        SizeLog2,
        ime_pkg::AxiBurstIncr
    );
    if (write) txn.fill_write(rng, 1'b0);
    return txn;
  endfunction

  // A legal random burst inside [first, first + count) lines
  function ime_tb_txn random_burst(bit write, line_idx_t first, longint unsigned count, bit partial,
                                   bit allow_fixed = 1'b1, bit allow_wrap = 1'b1);
    ime_pkg::axi_burst_e burst;
    int unsigned size = int'(rng.range(0, SizeLog2));
    longint unsigned bytes = 64'd1 << size;
    longint unsigned base = 64'(first) << 6;
    longint unsigned span = count << 6;
    longint unsigned addr;
    int unsigned len;
    int unsigned pick = int'(rng.below(10));
    ime_tb_txn txn;
    if (pick == 0 && allow_fixed) burst = ime_pkg::AxiBurstFixed;
    else if (pick <= 2 && allow_wrap) burst = ime_pkg::AxiBurstWrap;
    else burst = ime_pkg::AxiBurstIncr;

    addr = base + rng.below(span);
    case (burst)
      ime_pkg::AxiBurstWrap: begin
        len  = (2 << rng.below(4)) - 1;
        addr = (addr / bytes) * bytes;
        if (bytes * (len + 1) > span) len = 1;
      end
      ime_pkg::AxiBurstFixed: begin
        len = int'(rng.below(16));
      end
      default: begin
        longint unsigned aligned;
        longint unsigned limit;
        if (rng.chance(70)) addr = (addr / bytes) * bytes;
        aligned = (addr / bytes) * bytes;
        limit   = ((aligned | 64'hfff) + 1);
        if (limit > base + span) limit = base + span;
        len = rng.chance(80) ? int'(rng.below(8)) : int'(rng.below(64));
        if (aligned + (len + 1) * bytes > limit) len = int'((limit - aligned) / bytes) - 1;
      end
    endcase
    txn = new(write, 8'(rng.below(id_range)), addr_t'(addr), len, size, burst);
    if (write) txn.fill_write(rng, partial);
    return txn;
  endfunction

  // Read every line the model knows, one line a burst
  task readback_all(output bit ok);
    int unsigned issued = 0;
    foreach (model.lines[line]) begin
      if (!model.in_region(line) || !model.covers_line(line)) continue;
      host.read(line_txn(1'b0, line));
      issued++;
      if (host.outstanding() > 256) begin
        while (host.outstanding() > 64) @(posedge vif.clk);
      end
    end
    wait_idle(200000, ok);
    tb_debug($sformatf("read back %0d lines", issued));
  endtask

  task read_root(output logic [63:0] root);
    logic [31:0] low;
    logic [31:0] high;
    read_reg(RegRootLo, low);
    read_reg(RegRootHi, high);
    root = {high, low};
  endtask

  // Wait for the CLOSED commit that follows a quiet period, if anything changed since
  task wait_idle_commit(output bit ok);
    ime_pkg::root_record_t newest;
    logic [63:0] expected = model.fold();
    longint unsigned start = cycle;
    ok = 1'b1;
    void'(nv_store.newest(newest));
    if (newest.state != ime_pkg::RecOpen && newest.root == expected) return;
    forever begin
      void'(nv_store.newest(newest));
      if (newest.state == ime_pkg::RecClosed && nv_store.history_cycle[$] > host.last_write) return;
      if (cycle - start > longint'(idle_cycles) + 20000) begin
        tb_error($sformatf("no CLOSED commit within %0d cycles of a quiet period", cycle - start));
        ok = 1'b0;
        return;
      end
      wait_cycles(32);
    end
  endtask

  // Root register and newest record against the tree folded over the model's counters
  task check_root(output bit ok);
    ime_pkg::root_record_t newest;
    logic [63:0] expected = model.fold();
    logic [63:0] root;
    logic [31:0] seq;
    ok = 1'b1;
    read_root(root);
    if (root != expected) begin
      tb_error($sformatf("ROOT registers %h, model root %h", root, expected));
      ok = 1'b0;
    end
    if (!nv_store.newest(newest)) begin
      tb_error("no valid record in the slots");
      ok = 1'b0;
      return;
    end
    if (newest.root != expected) begin
      tb_error($sformatf(
               "newest record (%s) holds root %h, model root %h",
               ime_tb_nv::describe(
                   newest
               ),
               newest.root,
               expected
               ));
      ok = 1'b0;
    end
    read_reg(RegRecordSeq, seq);
    if (seq != newest.seq) begin
      tb_error($sformatf("RECORD_SEQ %0d, newest record seq %0d", seq, newest.seq));
    end
  endtask

  // Invariants every test ends with while the region runs unlocked
  task check_invariants();
    bit ok;
    wait_idle(100000, ok);
    if (!ok) return;
    readback_all(ok);
    if (!ok) return;
    wait_idle_commit(ok);
    if (!ok) return;
    check_root(ok);
    model.check_memory_lines(store);
    model.check_memory_counters(store, 1'b0);
  endtask

  // Fault log and interrupt after a locking failure
  task expect_fault(ime_pkg::fault_kind_e kind, int unsigned level, logic [39:0] address,
                    bit locks = 1'b1);
    logic [31:0] info;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] status;
    logic [31:0] irq;
    read_reg(RegFaultInfo, info);
    read_reg(RegFaultAddrLo, low);
    read_reg(RegFaultAddrHi, high);
    read_reg(RegStatus, status);
    read_reg(RegIrqStatus, irq);
    if (info[3:0] != kind || info[7:4] != 4'(level)) begin
      tb_error($sformatf("FAULT_INFO %h, expected kind %s level %0d", info, fault_name(kind), level
               ));
    end
    if (info[31:16] == 0) tb_error("FAULT_INFO counts no fault");
    if ({high[7:0], low} != address) begin
      tb_error($sformatf("FAULT_ADDR %h, expected %h", {high[7:0], low}, address));
    end
    if (status[StatusLocked] != locks) begin
      tb_error($sformatf("STATUS.LOCKED %0d after %s", status[StatusLocked], fault_name(kind)));
    end
    if (!irq[0]) tb_error("IRQ_STATUS.FAULT not set after a fault");
    @(negedge vif.clk);
    if (!vif.irq) tb_error("irq_o low with IRQ_STATUS.FAULT set and enabled");
  endtask

  // Requests after a lock get SLVERR with poison and leave memory alone
  task expect_locked_traffic(line_idx_t first, longint unsigned count, int unsigned bursts);
    bit ok;
    longint unsigned writes_before = mem.data_writes;
    model.mode = ExpectRefuse;
    for (int unsigned i = 0; i < bursts; i++) begin
      if (rng.chance(50)) host.write(random_burst(1'b1, first, count, rng.chance(30)));
      else host.read(random_burst(1'b0, first, count, 1'b0));
    end
    wait_idle(50000, ok);
    if (mem.data_writes != writes_before) begin
      tb_error($sformatf(
               "%0d data writes reached memory while locked", mem.data_writes - writes_before));
    end
  endtask
endclass
