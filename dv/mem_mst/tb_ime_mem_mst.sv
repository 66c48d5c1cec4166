// Unit bench for ime_mem_mst against a reordering AXI4 memory

// Bench code: processes use blocking assignments and loose integer widths on purpose, and
// some unit outputs are left open or unread
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PINCONNECTEMPTY */

`timescale 1ns / 1ps

module tb_ime_mem_mst;
  import ime_pkg::*;

`ifdef SMALL
  localparam ime_cfg_t Cfg = CfgSmall;
  typedef mem128_req_t mem_req_t;
  typedef mem128_rsp_t mem_rsp_t;
`else
  localparam ime_cfg_t Cfg = CfgLarge;
  typedef mem512_req_t mem_req_t;
  typedef mem512_rsp_t mem_rsp_t;
`endif

  localparam int unsigned NumData = 2;
  localparam int unsigned NumMeta = 3;
  localparam int unsigned TableRows = 8;
  // Read tags of each port, so each port has its own range of memory IDs
  localparam int unsigned DataTags = 64;
  localparam int unsigned MetaTags = 32;
  localparam int unsigned MetaReadIds = NumMeta * MetaTags;
  localparam int unsigned AgeLimit = 256;
  localparam int unsigned IntakeAge = 64;
  localparam int unsigned Watchdog = 400000;
  localparam logic [MemAddrWidth-1:0] MetaBase = (Cfg.data_width == 512) ? 48'h80_0000_0000
                                                                         : 48'h2_0000_0000;

  typedef logic [MemAddrWidth-1:0] addr_t;
  typedef logic [LineWidth-1:0] line_t;

  // Level start offsets from the specification's metadata map table
  function automatic addr_t spec_level_start(int unsigned level);
    addr_t large_start[10] = '{
        48'h0,
        48'h2_0000_0000,
        48'h2_4000_0000,
        48'h2_4800_0000,
        48'h2_4900_0000,
        48'h2_4920_0000,
        48'h2_4924_0000,
        48'h2_4924_8000,
        48'h2_4924_9000,
        48'h2_4924_9200
    };
    addr_t small_start[8] = '{
        48'h0,
        48'h800_0000,
        48'h900_0000,
        48'h920_0000,
        48'h924_0000,
        48'h924_8000,
        48'h924_9000,
        48'h924_9200
    };
    return (Cfg.data_width == 512) ? large_start[level] : small_start[level];
  endfunction

  function automatic addr_t spec_meta_addr(int unsigned level, longint unsigned index);
    return MetaBase + spec_level_start(level) + addr_t'(index * 64);
  endfunction

  function automatic longint unsigned level_nodes(int unsigned level);
    return longint'(1) << (Cfg.region_log2_max - 12 - 3 * level);
  endfunction

  logic clk;
  logic rst_n;
  ctl_t ctl;

  logic         [NumData-1:0] data_rd_valid;
  data_rd_req_t [NumData-1:0] data_rd_req;
  logic         [NumData-1:0] data_rd_ready;
  logic         [NumData-1:0] data_rd_rsp_valid;
  data_rd_rsp_t [NumData-1:0] data_rd_rsp;
  logic         [NumData-1:0] data_wr_valid;
  data_wr_req_t [NumData-1:0] data_wr_req;
  logic         [NumData-1:0] data_wr_ready;
  logic         [NumData-1:0] data_wr_rsp_valid;
  data_wr_rsp_t [NumData-1:0] data_wr_rsp;
  logic         [NumMeta-1:0] meta_valid;
  meta_req_t    [NumMeta-1:0] meta_req;
  logic         [NumMeta-1:0] meta_ready;
  logic         [NumMeta-1:0] meta_rsp_valid;
  meta_rsp_t    [NumMeta-1:0] meta_rsp;
  mem_req_t                   mem_req;
  mem_rsp_t                   mem_rsp;
  logic                       idle;
  logic                       writes_idle;
  logic                       meta_writes_idle;
  data_rd_rsp_t               data_rd_answer;
  logic         [NumData-1:0] data_rd_beat_valid;
  data_rd_beat_t              data_rd_beat;
  data_wr_rsp_t               data_wr_answer;

  // Data answers share one bus a class, and a port's valid picks it up
  for (genvar p = 0; p < NumData; p++) begin : g_data_answer
    assign data_rd_rsp[p] = data_rd_answer;
    assign data_wr_rsp[p] = data_wr_answer;
  end

  ime_mem_mst #(
      .Cfg              (Cfg),
      .mem_req_t        (mem_req_t),
      .mem_rsp_t        (mem_rsp_t),
      .NumDataPorts     (NumData),
      .NumMetaPorts     (NumMeta),
      .DataReadTags     ({NumData{16'(DataTags)}}),
      .MetaReadTags     ({NumMeta{16'(MetaTags)}}),
      .MetaWriteEntries (TableRows),
      .WriteBackAgeLimit(AgeLimit),
      .IntakeWriteAgeLimit(IntakeAge)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ctl_i              (ctl),
      .data_rd_valid_i    (data_rd_valid),
      .data_rd_req_i      (data_rd_req),
      .data_rd_ready_o    (data_rd_ready),
      .data_rd_beat_valid_o(data_rd_beat_valid),
      .data_rd_beat_o      (data_rd_beat),
      .data_rd_rsp_valid_o(data_rd_rsp_valid),
      .data_rd_rsp_o      (data_rd_answer),
      .data_wr_valid_i    (data_wr_valid),
      .data_wr_req_i      (data_wr_req),
      .data_wr_ready_o    (data_wr_ready),
      .data_wr_rsp_valid_o(data_wr_rsp_valid),
      .data_wr_rsp_o      (data_wr_answer),
      .meta_valid_i       (meta_valid),
      .meta_req_i         (meta_req),
      .meta_ready_o       (meta_ready),
      .meta_rsp_valid_o   (meta_rsp_valid),
      .meta_rsp_o         (meta_rsp),
      .mem_req_o          (mem_req),
      .mem_rsp_i          (mem_rsp),
      .idle_o             (idle),
      .writes_idle_o      (writes_idle),
      .meta_writes_idle_o (meta_writes_idle)
  );

  ime_mem_model #(
      .mem_req_t(mem_req_t),
      .mem_rsp_t(mem_rsp_t),
      .DataWidth(Cfg.data_width)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .mem_req_i(mem_req),
      .mem_rsp_o(mem_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------------------

  `include "ime_bench_tests.svh"

  task automatic finish_test(string name, int unsigned errors_before, int unsigned mem_before);
    count_test(name, (errors - errors_before) + (u_mem.errors - mem_before));
  endtask

  // Reference contents
  line_t               ref_line[addr_t];
  logic [TagWidth-1:0] ref_user[addr_t];
  line_t               ref_meta[addr_t];

  // Outstanding requests by port and tag
  typedef struct {
    bit                  write;
    addr_t               addr;
    longint unsigned     index;
    line_t               data;
    logic [TagWidth-1:0] user;
  } pending_t;

  pending_t data_pending[NumData][int];
  pending_t meta_pending[NumMeta][int];
  bit       line_busy[addr_t];
  int       meta_reads_out[NumMeta][addr_t];
  int unsigned meta_writes_made[NumMeta];
  int unsigned meta_acks[NumMeta];
  bit       stop_traffic;

  // AXI request log for ordering checks
  typedef struct {
    longint unsigned     cycle;
    logic [MemIdWidth-1:0] id;
    addr_t               addr;
  } log_t;
  log_t ar_log[$];
  log_t aw_log[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_req.ar_valid && mem_rsp.ar_ready) begin
        ar_log.push_back('{cycle, mem_req.ar.id, mem_req.ar.addr});
      end
      if (mem_req.aw_valid && mem_rsp.aw_ready) begin
        aw_log.push_back('{cycle, mem_req.aw.id, mem_req.aw.addr});
      end
    end
  end

  // RREADY and BREADY never hold back a response outside reset
  always @(posedge clk) begin
    if (rst_n && u_dut.active_q) begin
      if (mem_rsp.r_valid && !mem_req.r_ready) fail("R beat offered and RREADY low");
      if (mem_rsp.b_valid && !mem_req.b_ready) fail("B offered and BREADY low");
    end
  end

  // Events of interest inside the unit, so a test can show it reached them
  int unsigned cov_replace;
  int unsigned cov_wait;
  int unsigned cov_read_blocked;
  int unsigned cov_behind_read;

  initial begin
    cov_behind_read = 0;
    cov_replace = 0;
    cov_wait = 0;
    cov_read_blocked = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_wtab.head_take_o && u_dut.u_wtab.head_replace) cov_replace++;
      if (u_dut.u_wtab.head_take_o && u_dut.u_wtab.head_flight != '0) cov_wait++;
      if (u_dut.head_valid && !u_dut.head.write && u_dut.head_blocked) cov_read_blocked++;
      if (u_dut.u_wtab.head_take_o && u_dut.u_wtab.head_read_open) cov_behind_read++;
    end
  end

  // A metadata ready comes from a register of the port's own buffer, so it may move only at
  // a rising edge or in reset. The drivers change requests at the falling edge, where a ready
  // that followed any port's request through logic would move as well.
  realtime last_edge;

  always @(posedge clk) last_edge = $realtime;

  always @(meta_ready) begin
    if (rst_n && $realtime != last_edge) begin
      fail($sformatf("metadata ready changed between clock edges (%b)", meta_ready));
    end
  end

  // Each data read's beats leave on their port in order as they arrive, and the whole line
  // follows in the cycle after the last one
  localparam int unsigned BusBeats = LineWidth / Cfg.data_width;

  logic [LineWidth-1:0] beat_line [NumData][int];
  int                   beat_next [NumData][int];
  int                   beat_ended[NumData][int];
  int                   beats_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NumData; p++) begin
        beat_line[p].delete();
        beat_next[p].delete();
        beat_ended[p].delete();
      end
    end else begin
      for (int p = 0; p < NumData; p++) begin
        if (data_rd_beat_valid[p]) begin
          int t;
          int b;
          t = int'(data_rd_beat.tag);
          b = beat_next[p].exists(t) ? beat_next[p][t] : 0;
          if (int'(data_rd_beat.beat) != b || data_rd_beat.last != (b == BusBeats - 1)) begin
            fail($sformatf("data beat %0d of tag %0d on port %0d came as beat %0d last %0b", b, t,
                           p, data_rd_beat.beat, data_rd_beat.last));
          end
          if (b == 0) beat_line[p][t] = '0;
          beat_line[p][t][b*Cfg.data_width+:Cfg.data_width] = data_rd_beat.data[Cfg.data_width-1:0];
          beat_next[p][t] = data_rd_beat.last ? 0 : b + 1;
          if (data_rd_beat.last) beat_ended[p][t] = cycle;
          beats_seen++;
        end
      end
    end
  end

  // Responses
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumData; p++) begin
        if (data_rd_rsp_valid[p]) begin
          int t;
          t = int'(data_rd_rsp[p].tag);
          if (!beat_ended[p].exists(t) || beat_ended[p][t] != cycle - 1) begin
            fail($sformatf("data line of tag %0d on port %0d not a cycle after its last beat", t, p));
          end else if (!data_rd_rsp[p].error && beat_line[p][t] != data_rd_rsp[p].data) begin
            fail($sformatf("data beats of tag %0d on port %0d differ from its line", t, p));
          end
          if (!data_pending[p].exists(t) || data_pending[p][t].write) begin
            fail($sformatf("data read response on port %0d for unknown tag %0d", p, t));
          end else begin
            pending_t pend;
            pend = data_pending[p][t];
            if (data_rd_rsp[p].error != u_mem.is_error_addr(pend.addr)) begin
              fail($sformatf("data read %h error flag %0b", pend.addr, data_rd_rsp[p].error));
            end else if (!data_rd_rsp[p].error &&
                         (data_rd_rsp[p].data != pend.data || data_rd_rsp[p].user != pend.user)) begin
              fail($sformatf("data read %h returned wrong data or tag: %h %h exp %h %h", pend.addr, data_rd_rsp[p].data[63:0], data_rd_rsp[p].user, pend.data[63:0], pend.user));
            end
            line_busy.delete(pend.addr);
            data_pending[p].delete(t);
          end
        end
        if (data_wr_rsp_valid[p]) begin
          int t;
          t = int'(data_wr_rsp[p].tag);
          if (!data_pending[p].exists(t) || !data_pending[p][t].write) begin
            fail($sformatf("data write response on port %0d for unknown tag %0d", p, t));
          end else begin
            pending_t pend;
            pend = data_pending[p][t];
            if (data_wr_rsp[p].error != u_mem.is_error_addr(pend.addr)) begin
              fail($sformatf("data write %h error flag %0b", pend.addr, data_wr_rsp[p].error));
            end
            line_busy.delete(pend.addr);
            data_pending[p].delete(t);
          end
        end
      end
      for (int p = 0; p < NumMeta; p++) begin
        if (meta_rsp_valid[p]) begin
          int t;
          t = int'(meta_rsp[p].tag);
          if (!meta_pending[p].exists(t) || meta_pending[p][t].write != meta_rsp[p].write) begin
            fail($sformatf("metadata response on port %0d for unknown tag %0d", p, t));
          end else begin
            pending_t pend;
            pend = meta_pending[p][t];
            if (pend.write) begin
              meta_acks[p]++;
              if (meta_rsp[p].error && !u_mem.is_error_addr(pend.addr)) begin
                fail($sformatf("metadata write %h answered with an error", pend.addr));
              end
              // The answer names the whole block or node index in its low bits, for the fault
              // log, and the other bits are not defined
              if (meta_rsp[p].data[BlockIdxWidth-1:0] != BlockIdxWidth'(pend.index)) begin
                fail($sformatf("metadata write %h answered for index %0h, expected %0h",
                               pend.addr, meta_rsp[p].data[BlockIdxWidth-1:0], pend.index));
              end
            end else begin
              if (meta_rsp[p].error != u_mem.is_error_addr(pend.addr)) begin
                fail($sformatf("metadata read %h error flag %0b", pend.addr, meta_rsp[p].error));
              end else if (!meta_rsp[p].error && meta_rsp[p].data != pend.data) begin
                fail($sformatf("metadata read %h returned stale or wrong data", pend.addr));
              end
              meta_reads_out[p][pend.addr]--;
            end
            meta_pending[p].delete(t);
          end
        end
      end
    end
  end

  // A metadata write is outstanding from its handshake to its answer, and the idle flag of
  // metadata writes stays low all that time
  int meta_writes_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_writes_open = 0;
    end else begin
      if (meta_writes_open > 0 && meta_writes_idle) begin
        fail($sformatf("metadata writes idle with %0d outstanding", meta_writes_open));
      end
      for (int p = 0; p < NumMeta; p++) begin
        if (meta_valid[p] && meta_ready[p] && meta_req[p].write) meta_writes_open++;
        if (meta_rsp_valid[p] && meta_rsp[p].write) meta_writes_open--;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Drivers, inputs change on the falling edge
  // ---------------------------------------------------------------------------------------

  function automatic line_t random_line();
    line_t value;
    for (int i = 0; i < LineWidth / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  // A read takes a tag of its port's range that is not in flight, as the units do, and waits
  // for one. A write may use any tag.
  task automatic free_tag(int p, bit meta, bit write, output int tag);
    int range;
    range = write ? 256 : (meta ? MetaTags : DataTags);
    tag   = -1;
    while (tag < 0) begin
      int start;
      start = $urandom % range;
      for (int i = 0; i < range; i++) begin
        int t;
        t = (start + i) % range;
        if (meta ? !meta_pending[p].exists(t) : !data_pending[p].exists(t)) begin
          tag = t;
          break;
        end
      end
      if (tag < 0) @(negedge clk);
    end
  endtask

  task automatic data_read(int p, logic [LineIdxWidth-1:0] line);
    addr_t    addr;
    int       t;
    pending_t pend;
    addr = addr_t'({line, 6'b0});
    free_tag(p, 1'b0, 1'b0, t);
    pend.write = 1'b0;
    pend.addr  = addr;
    pend.data  = ref_line.exists(addr) ? ref_line[addr] : '0;
    pend.user  = ref_user.exists(addr) ? ref_user[addr] : '0;
    data_pending[p][t] = pend;
    line_busy[addr]    = 1'b1;
    data_rd_valid[p]    = 1'b1;
    data_rd_req[p].tag  = MemTagWidth'(t);
    data_rd_req[p].line = line;
    do @(posedge clk); while (!data_rd_ready[p] && rst_n);
    @(negedge clk);
    data_rd_valid[p] = 1'b0;
  endtask

  task automatic data_write(int p, logic [LineIdxWidth-1:0] line);
    addr_t    addr;
    int       t;
    pending_t pend;
    addr = addr_t'({line, 6'b0});
    free_tag(p, 1'b0, 1'b1, t);
    pend.write = 1'b1;
    pend.addr  = addr;
    pend.data  = random_line();
    pend.user  = {$urandom, $urandom};
    data_pending[p][t] = pend;
    line_busy[addr]    = 1'b1;
    if (!u_mem.is_error_addr(addr)) begin
      ref_line[addr] = pend.data;
      ref_user[addr] = pend.user;
    end
    data_wr_valid[p]    = 1'b1;
    data_wr_req[p].tag  = MemTagWidth'(t);
    data_wr_req[p].line = line;
    data_wr_req[p].data = pend.data;
    data_wr_req[p].user = pend.user;
    do @(posedge clk); while (!data_wr_ready[p] && rst_n);
    @(negedge clk);
    data_wr_valid[p] = 1'b0;
  endtask

  task automatic meta_access(int p, bit write, int unsigned level, longint unsigned index);
    addr_t    addr;
    int       t;
    pending_t pend;
    addr = spec_meta_addr(level, index);
    free_tag(p, 1'b1, write, t);
    pend.write = write;
    pend.addr  = addr;
    pend.index = index;
    if (write) begin
      pend.data = random_line();
      if (!u_mem.is_error_addr(addr)) ref_meta[addr] = pend.data;
      meta_writes_made[p]++;
    end else begin
      pend.data = ref_meta.exists(addr) ? ref_meta[addr] : '0;
      if (!meta_reads_out[p].exists(addr)) meta_reads_out[p][addr] = 0;
      meta_reads_out[p][addr]++;
    end
    meta_pending[p][t] = pend;
    meta_valid[p]       = 1'b1;
    meta_req[p].write   = write;
    meta_req[p].tag     = MemTagWidth'(t);
    meta_req[p].level   = LevelWidth'(level);
    meta_req[p].index   = BlockIdxWidth'(index);
    meta_req[p].data    = pend.data;
    do @(posedge clk); while (!meta_ready[p] && rst_n);
    @(negedge clk);
    meta_valid[p] = 1'b0;
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned n;
    n = 0;
    while (n < limit) begin
      @(posedge clk);
      if (idle && data_pending[0].size() == 0 && data_pending[1].size() == 0 &&
          meta_pending[0].size() == 0 && meta_pending[1].size() == 0 &&
          meta_pending[2].size() == 0) begin
        break;
      end
      n++;
    end
    if (n == limit) fail("traffic did not drain");
    repeat (4) @(negedge clk);
  endtask

  // Random data traffic on one port over lines no other request holds
  task automatic data_traffic(int p, int unsigned count, int unsigned lines);
    for (int unsigned i = 0; i < count && !stop_traffic; i++) begin
      logic [LineIdxWidth-1:0] line;
      int tries;
      tries = 0;
      do begin
        line = LineIdxWidth'($urandom % lines);
        tries++;
      end while (line_busy.exists(addr_t'({line, 6'b0})) && tries < 50);
      if (line_busy.exists(addr_t'({line, 6'b0}))) begin
        @(negedge clk);
        continue;
      end
      while (data_pending[p].size() > 40 && !stop_traffic) @(negedge clk);
      if ($urandom % 2) data_write(p, line);
      else data_read(p, line);
      if ($urandom % 4 == 0) repeat ($urandom % 5) @(negedge clk);
    end
  endtask

  // Metadata traffic on a few hot addresses of one level
  task automatic meta_traffic(int p, int unsigned level, int unsigned count, int unsigned hot);
    longint unsigned base;
    base = (level_nodes(level) > hot) ? longint'($urandom) % (level_nodes(level) - hot) : 0;
    for (int unsigned i = 0; i < count && !stop_traffic; i++) begin
      longint unsigned index;
      addr_t           addr;
      bit              write;
      index = base + longint'($urandom % hot);
      addr  = spec_meta_addr(level, index);
      write = ($urandom % 3) != 0;
      // A client never writes an address it is still reading
      if (write && meta_reads_out[p].exists(addr) && meta_reads_out[p][addr] > 0) write = 1'b0;
      while (meta_pending[p].size() > 30 && !stop_traffic) @(negedge clk);
      meta_access(p, write, level, index);
      if ($urandom % 3 == 0) repeat ($urandom % 4) @(negedge clk);
    end
  endtask

  task automatic reset_dut(bit release_now);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int p = 0; p < NumData; p++) begin
      data_pending[p].delete();
    end
    for (int p = 0; p < NumMeta; p++) begin
      meta_pending[p].delete();
      meta_reads_out[p].delete();
      meta_writes_made[p] = 0;
      meta_acks[p] = 0;
    end
    line_busy.delete();
    data_rd_valid = '0;
    data_wr_valid = '0;
    meta_valid    = '0;
    if (release_now) rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------

  // Every level's start and a node inside it land where the map table says
  task automatic test_address_map();
    int unsigned e0;
    int unsigned m0;
    e0 = errors;
    m0 = u_mem.errors;
    u_mem.ready_pct = 100;
    for (int unsigned level = 0; level <= Cfg.tree_levels; level++) begin
      longint unsigned index;
      index = (level_nodes(level) > 1) ? level_nodes(level) - 1 : 0;
      if (index != 0) begin
        meta_access(0, 1'b1, level, 0);
        wait_idle(2000);
        if (aw_log[$].addr != spec_meta_addr(level, 0)) begin
          fail($sformatf("level %0d start address %h", level, aw_log[$].addr));
        end
      end
      meta_access(0, 1'b1, level, index);
      wait_idle(2000);
      if (aw_log[$].addr != spec_meta_addr(level, index)) begin
        fail($sformatf("level %0d node %0d address %h", level, index, aw_log[$].addr));
      end
      if (u_mem.peek(spec_meta_addr(level, index)) != ref_meta[spec_meta_addr(level, index)]) begin
        fail($sformatf("level %0d node %0d not stored at its address", level, index));
      end
      meta_access(0, 1'b0, level, index);
      wait_idle(2000);
      if (ar_log[$].addr != spec_meta_addr(level, index)) begin
        fail($sformatf("level %0d read address", level));
      end
    end
    // A data line keeps its host address
    data_write(0, 40'h12_3456);
    wait_idle(2000);
    if (aw_log[$].addr != 48'h48d_1580 || aw_log[$].id[MemIdWidth-1] != 1'b0) begin
      fail("data line address or ID range");
    end
    if (ar_log.size() > 0 && ar_log[$].id[MemIdWidth-1] != 1'b1) fail("metadata ID range");
    finish_test("address_map", e0, m0);
  endtask

  // Whole lines over one or four beats with the tag in the first beat
  task automatic test_data_lines();
    int unsigned e0;
    int unsigned m0;
    e0 = errors;
    m0 = u_mem.errors;
    u_mem.ready_pct   = 60;
    u_mem.rsp_pct     = 70;
    u_mem.interleave  = 1'b1;
    u_mem.min_latency = 2;
    u_mem.max_latency = 60;
    fork
      data_traffic(0, 1500, 256);
      data_traffic(1, 1500, 256);
    join
    wait_idle(20000);
    finish_test("data_lines_beats_and_tags", e0, m0);
  endtask

  // Same-address metadata order against a memory that reorders across IDs
  task automatic test_meta_order();
    int unsigned e0;
    int unsigned m0;
    e0 = errors;
    m0 = u_mem.errors;
    u_mem.ready_pct   = 50;
    u_mem.rsp_pct     = 60;
    u_mem.min_latency = 1;
    u_mem.max_latency = 80;
    fork
      meta_traffic(0, 0, 1200, 3);
      meta_traffic(1, 1, 1200, 2);
      meta_traffic(2, Cfg.tree_levels, 600, 1);
      data_traffic(0, 600, 128);
    join
    wait_idle(20000);
    for (int p = 0; p < NumMeta; p++) begin
      if (meta_acks[p] != meta_writes_made[p]) begin
        fail($sformatf("port %0d: %0d writes made, %0d answered", p, meta_writes_made[p],
                       meta_acks[p]));
      end
    end
    foreach (ref_meta[a]) begin
      if (!u_mem.is_error_addr(a) && u_mem.peek(a) != ref_meta[a]) begin
        fail($sformatf("metadata %h does not hold its last write", a));
      end
    end
    if (u_mem.meta_read_after_write != 0) fail("metadata read issued behind an open write");
    $display("  replaced writes %0d, writes behind one in flight %0d, read cycles held %0d",
             cov_replace, cov_wait, cov_read_blocked);
    if (cov_replace == 0 || cov_wait == 0 || cov_read_blocked == 0) begin
      fail("same-address cases not reached");
    end
    finish_test("meta_same_address_order", e0, m0);
  endtask

  // A metadata read and a later write to the same address from another port, against a
  // memory that takes read data when the read starts and applies a write at its B. The
  // read must return the old content, so the write waits until the read has its data.
  task automatic test_meta_read_then_write();
    int unsigned e0;
    int unsigned m0;
    e0 = errors;
    m0 = u_mem.errors;
    u_mem.ready_pct   = 100;
    u_mem.rsp_pct     = 100;
    u_mem.min_latency = 20;
    u_mem.max_latency = 60;
    for (int i = 0; i < 24; i++) begin
      int unsigned     level;
      longint unsigned index;
      level = (i % 2) ? 1 : 0;
      index = longint'(300 + i);
      meta_access(2, 1'b1, level, index);
      wait_idle(2000);
      fork
        meta_access(0, 1'b0, level, index);
        begin
          repeat (i % 3) @(negedge clk);
          meta_access(1, 1'b1, level, index);
        end
      join
      wait_idle(2000);
      if (u_mem.peek(spec_meta_addr(level, index)) != ref_meta[spec_meta_addr(level, index)]) begin
        fail($sformatf("metadata %h does not hold the later write", spec_meta_addr(level, index)));
      end
    end
    if (u_mem.meta_write_after_read != 0) fail("metadata write issued behind an open read");
    $display("  writes taken behind a read in flight %0d", cov_behind_read);
    if (cov_behind_read == 0) fail("no write taken behind a read of its address");
    finish_test("meta_read_then_write", e0, m0);
  endtask

  // Metadata reads before data reads, data writes before write-backs, write-back age limit
  task automatic test_qos();
    int unsigned     e0;
    int unsigned     m0;
    int              meta_pos;
    int              data_pos;
    int unsigned     first;
    longint unsigned start;
    longint unsigned issued;
    e0 = errors;
    m0 = u_mem.errors;

    // Fill the read path while AR is held, then offer both classes at once
    u_mem.ready_pct = 0;
    repeat (4) @(negedge clk);
    first = ar_log.size();
    for (int i = 0; i < 3; i++) data_read(0, LineIdxWidth'(1000 + i));
    fork
      data_read(1, LineIdxWidth'(2000));
      meta_access(1, 1'b0, 1, 7);
    join_none
    repeat (10) @(negedge clk);
    u_mem.ready_pct = 100;
    wait fork;
    wait_idle(2000);
    meta_pos = -1;
    data_pos = -1;
    for (int i = int'(first); i < ar_log.size(); i++) begin
      if (ar_log[i].addr == spec_meta_addr(1, 7)) meta_pos = i;
      if (ar_log[i].addr == addr_t'({40'd2000, 6'b0})) data_pos = i;
    end
    if (meta_pos < 0 || data_pos < 0 || meta_pos > data_pos) begin
      fail($sformatf("metadata read not ahead of data read (%0d, %0d)", meta_pos, data_pos));
    end

    // Saturate data writes and offer one write-back
    u_mem.min_latency = 1;
    u_mem.max_latency = 8;
    u_mem.rsp_pct     = 100;
    stop_traffic = 1'b0;
    first = aw_log.size();
    fork
      begin
        for (int i = 0; i < 800; i++) begin
          while (data_pending[0].size() > 20) @(negedge clk);
          data_write(0, LineIdxWidth'(3000 + i));
        end
      end
      begin
        repeat (40) @(negedge clk);
        start = cycle;
        meta_access(2, 1'b1, 0, 77);
      end
    join
    wait_idle(20000);
    issued = 0;
    for (int i = int'(first); i < aw_log.size(); i++) begin
      if (aw_log[i].addr == spec_meta_addr(0, 77)) issued = aw_log[i].cycle;
    end
    $display("  write-back issued %0d cycles after it was offered", issued - start);
    if (issued == 0 || issued - start < AgeLimit - 16 || issued - start > AgeLimit + 40) begin
      fail($sformatf("write-back age limit: issued after %0d cycles", issued - start));
    end
    finish_test("qos_and_age_limit", e0, m0);
  endtask

  // A lone port streams one request a cycle, and ports that stream together share the cycles
  int unsigned meta_taken[NumMeta];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumMeta; p++) begin
        if (meta_valid[p] && meta_ready[p]) meta_taken[p]++;
      end
    end
  end

  task automatic stream(int p, bit write, int unsigned count, longint unsigned first);
    for (int unsigned i = 0; i < count; i++) meta_access(p, write, 1, first + i);
  endtask

  task automatic test_stream_rate();
    int unsigned     e0;
    int unsigned     m0;
    longint unsigned start;
    int unsigned     taken[NumMeta];
    int unsigned     count;
    e0 = errors;
    m0 = u_mem.errors;
    u_mem.ready_pct   = 100;
    u_mem.rsp_pct     = 100;
    u_mem.min_latency = 10;
    u_mem.max_latency = 20;

    // Reads, then writes into rows the table has free, each on a port that was not the last
    for (int kind = 0; kind < 2; kind++) begin
      int p;
      p     = kind + 1;
      count = kind ? 6 : 24;
      taken = meta_taken;
      start = cycle;
      stream(p, kind != 0, count, 500 + 100 * kind);
      $display("  lone port %0d %s: %0d in %0d cycles", p, kind ? "writes" : "reads", count,
               cycle - start);
      if (meta_taken[p] - taken[p] != count || cycle - start > count + 3) begin
        fail($sformatf("lone port %0d took %0d cycles for %0d requests", p, cycle - start, count));
      end
      wait_idle(2000);
    end

    // Three ports at once, within the read IDs so that the small build's beats do not limit
    count = (Cfg.data_width == 512) ? 20 : 10;
    taken = meta_taken;
    start = cycle;
    fork
      stream(0, 1'b0, count, 800);
      stream(1, 1'b0, count, 900);
      stream(2, 1'b0, count, 1000);
    join
    $display("  three ports: %0d reads in %0d cycles", 3 * count, cycle - start);
    if (cycle - start > 3 * count + 6) begin
      fail($sformatf("three ports took %0d cycles for %0d reads", cycle - start, 3 * count));
    end
    for (int p = 0; p < NumMeta; p++) begin
      if (meta_taken[p] - taken[p] != count) fail($sformatf("port %0d not served in full", p));
    end
    wait_idle(2000);
    finish_test("meta_stream_rate", e0, m0);
  endtask

  // Error responses reach the requester
  task automatic test_errors();
    int unsigned e0;
    int unsigned m0;
    e0 = errors;
    m0 = u_mem.errors;
    u_mem.ready_pct = 80;
    u_mem.error_addr.push_back(addr_t'({40'd5555, 6'b0}));
    u_mem.error_addr.push_back(spec_meta_addr(1, 33));
    u_mem.error_addr.push_back(spec_meta_addr(0, 70001));
    data_write(0, 40'd5555);
    wait_idle(2000);
    data_read(1, 40'd5555);
    meta_access(1, 1'b1, 1, 33);
    wait_idle(2000);
    // A write error on a block past the tag's range is answered with its whole index
    meta_access(2, 1'b1, 0, 70001);
    wait_idle(2000);
    meta_access(1, 1'b0, 1, 33);
    wait_idle(2000);
    u_mem.error_addr.delete();
    finish_test("error_responses", e0, m0);
  endtask

  // Reset with traffic in flight, then requests in the first cycle after reset
  task automatic test_reset();
    int unsigned e0;
    int unsigned m0;
    e0 = errors;
    m0 = u_mem.errors;
    u_mem.ready_pct = 60;
    stop_traffic = 1'b0;
    fork
      data_traffic(0, 100000, 256);
      meta_traffic(0, 0, 100000, 4);
      begin
        repeat (300) @(negedge clk);
        stop_traffic = 1'b1;
      end
    join_any
    // Reset lands while drivers may still hold a request, which reset abandons
    rst_n = 1'b0;
    wait fork;
    reset_dut(1'b0);
    stop_traffic = 1'b0;
    // Drop what memory held for abandoned writes, they may or may not have landed
    ref_meta.delete();
    ref_line.delete();
    ref_user.delete();
    u_mem.store.delete();
    u_mem.user_store.delete();
    // Both requests are offered in the first cycle with reset released
    @(negedge clk);
    rst_n = 1'b1;
    fork
      data_write(0, 40'd42);
      meta_access(0, 1'b1, 0, 9);
    join
    wait_idle(2000);
    fork
      data_read(1, 40'd42);
      meta_access(0, 1'b0, 0, 9);
    join
    wait_idle(2000);
    if (meta_acks[0] != 1) fail("write after reset not answered once");
    finish_test("reset_mid_traffic", e0, m0);
  endtask

  // Every row of the write table taken while memory refuses AW and W, then released. Each
  // line must leave from its own row, so memory ends up with every payload at its address.
  int unsigned table_full_cycles;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_wtab.entry_used_q == '1) table_full_cycles++;
  end

  task automatic test_write_table_full();
    int unsigned     e0;
    int unsigned     m0;
    int unsigned     taken[NumMeta];
    int unsigned     total;
    int unsigned     per_port;
    longint unsigned first_aw;
    e0 = errors;
    m0 = u_mem.errors;
    u_mem.ready_pct   = 0;
    u_mem.rsp_pct     = 100;
    u_mem.min_latency = 1;
    u_mem.max_latency = 30;
    table_full_cycles = 0;
    taken = meta_taken;
    first_aw = aw_log.size();
    per_port = (TableRows + 4 + NumMeta - 1) / NumMeta;
    for (int p = 0; p < NumMeta; p++) begin
      automatic int port = p;
      fork
        for (int i = 0; i < per_port; i++) begin
          meta_access(port, 1'b1, port % 2, longint'(4000 + 16 * port + i));
        end
      join_none
    end
    repeat (200) @(negedge clk);
    total = 0;
    for (int p = 0; p < NumMeta; p++) total += meta_taken[p] - taken[p];
    $display("  writes taken with memory refusing: %0d of %0d, table full for %0d cycles", total,
             per_port * NumMeta, table_full_cycles);
    if (total != TableRows) fail($sformatf("%0d writes taken into %0d rows", total, TableRows));
    if (table_full_cycles == 0) fail("write table never full");
    if (aw_log.size() != first_aw) fail("write issued while memory refused AW");
    u_mem.ready_pct = 100;
    wait fork;
    wait_idle(4000);
    if (aw_log.size() - first_aw != per_port * NumMeta) begin
      fail($sformatf("%0d metadata writes reached memory, %0d made", aw_log.size() - first_aw,
                     per_port * NumMeta));
    end
    for (int p = 0; p < NumMeta; p++) begin
      for (int i = 0; i < per_port; i++) begin
        addr_t addr;
        addr = spec_meta_addr(p % 2, longint'(4000 + 16 * p + i));
        if (u_mem.peek(addr) != ref_meta[addr]) begin
          fail($sformatf("metadata %h holds another row's line", addr));
        end
      end
    end
    finish_test("write_table_full", e0, m0);
  endtask

  // More metadata reads than read tags while memory holds every R beat. Every tag of every
  // port goes out, the reads beyond them wait at their ports, and each one is answered
  // exactly once.
  task automatic test_reads_held();
    int unsigned     e0;
    int unsigned     m0;
    int unsigned     first_ar;
    int unsigned     per_port;
    int unsigned     answered;
    e0 = errors;
    m0 = u_mem.errors;
    per_port = (MetaReadIds + 8 + NumMeta - 1) / NumMeta;
    for (int p = 0; p < NumMeta; p++) begin
      for (int i = 0; i < per_port; i++) begin
        addr_t addr;
        addr = spec_meta_addr(1, longint'(6000 + 64 * p + i));
        ref_meta[addr] = random_line();
        u_mem.poke(addr, ref_meta[addr], '0);
      end
    end
    u_mem.ready_pct   = 100;
    u_mem.rsp_pct     = 0;
    u_mem.min_latency = 1;
    u_mem.max_latency = 10;
    first_ar = ar_log.size();
    for (int p = 0; p < NumMeta; p++) begin
      automatic int port = p;
      fork
        for (int i = 0; i < per_port; i++) begin
          meta_access(port, 1'b0, 1, longint'(6000 + 64 * port + i));
        end
      join_none
    end
    repeat (300) @(negedge clk);
    $display("  reads issued with R held: %0d of %0d, IDs %0d", ar_log.size() - first_ar,
             per_port * NumMeta, MetaReadIds);
    if (ar_log.size() - first_ar != MetaReadIds) begin
      fail($sformatf("%0d metadata reads issued on %0d IDs", ar_log.size() - first_ar,
                     MetaReadIds));
    end
    u_mem.rsp_pct = 100;
    wait fork;
    wait_idle(8000);
    answered = 0;
    for (int p = 0; p < NumMeta; p++) begin
      foreach (meta_reads_out[p][a]) begin
        if (meta_reads_out[p][a] != 0) fail($sformatf("read of %h answered %0d times too few", a,
                                                        meta_reads_out[p][a]));
      end
    end
    if (ar_log.size() - first_ar != per_port * NumMeta) begin
      fail($sformatf("%0d reads issued for %0d made", ar_log.size() - first_ar,
                     per_port * NumMeta));
    end
    finish_test("reads_held_never_dropped", e0, m0);
  endtask

  // The master compares a write with the reads in flight by a 12-bit key, bits i and i+12
  // of {level, index} folded together. A write to another address with the same key waits
  // for the read all the same, and then lands.
  task automatic test_key_twin();
    int unsigned     e0;
    int unsigned     m0;
    int unsigned     first_aw;
    longint unsigned index;
    longint unsigned twin;
    e0 = errors;
    m0 = u_mem.errors;
    index = 64'h155;
    twin  = index ^ 64'h1001;
    u_mem.ready_pct   = 100;
    u_mem.rsp_pct     = 0;
    u_mem.min_latency = 1;
    u_mem.max_latency = 4;
    first_aw = aw_log.size();
    meta_access(0, 1'b0, 0, index);
    repeat (4) @(negedge clk);
    meta_access(1, 1'b1, 0, twin);
    repeat (100) @(negedge clk);
    if (aw_log.size() != first_aw) fail("write issued past a read with the same key");
    u_mem.rsp_pct = 100;
    wait_idle(2000);
    if (aw_log.size() != first_aw + 1) fail("write behind a read with the same key lost");
    if (u_mem.peek(spec_meta_addr(0, twin)) != ref_meta[spec_meta_addr(0, twin)]) begin
      fail("write behind a read with the same key did not land");
    end
    finish_test("write_waits_for_key_twin", e0, m0);
  endtask

  // A port waiting with a metadata read is granted ahead of a port waiting with a write, so a
  // drain's fetches do not queue behind write-backs. All three ports offer at once, the read
  // port granted last takes its read at once, and the other read must be taken before the
  // write whatever the round-robin order.
  task automatic test_reads_before_writes();
    int unsigned     e0;
    int unsigned     m0;
    longint unsigned taken[NumMeta];
    e0 = errors;
    m0 = u_mem.errors;
    u_mem.ready_pct   = 100;
    u_mem.rsp_pct     = 100;
    u_mem.min_latency = 1;
    u_mem.max_latency = 4;
    for (int w = 0; w < NumMeta; w++) begin
      int first_read;
      first_read = (w + 1) % NumMeta;
      for (int lead = 0; lead < 2; lead++) begin
        int last_read;
        last_read = lead ? (w + 2) % NumMeta : first_read;
        meta_access(last_read, 1'b0, 1, longint'(7100 + w));
        wait_idle(2000);
        for (int p = 0; p < NumMeta; p++) begin
          automatic int port = p;
          fork
            begin
              meta_access(port, port == w, 1, longint'(7200 + 8 * w + port));
              taken[port] = cycle;
            end
          join_none
        end
        wait fork;
        for (int p = 0; p < NumMeta; p++) begin
          if (p != w && taken[p] >= taken[w]) begin
            fail($sformatf("write on port %0d taken at %0d, not after the read on port %0d at %0d",
                           w, taken[w], p, taken[p]));
          end
        end
        wait_idle(2000);
        if (u_mem.peek(spec_meta_addr(1, 7200 + 8 * w + w)) != ref_meta[spec_meta_addr(1, 7200 + 8 * w + w)]) begin
          fail("write taken after the reads did not land");
        end
      end
    end
    finish_test("meta_reads_before_writes", e0, m0);
  endtask

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    stop_traffic = 1'b0;
    ctl = '0;
    ctl.meta_base = MetaBase;
    ctl.region_log2 = 6'(Cfg.region_log2_max);
    data_rd_valid = '0;
    data_rd_req   = '0;
    data_wr_valid = '0;
    data_wr_req   = '0;
    meta_valid    = '0;
    meta_req      = '0;
    for (int p = 0; p < NumMeta; p++) begin
      meta_writes_made[p] = 0;
      meta_acks[p] = 0;
      meta_taken[p] = 0;
    end
    reset_dut(1'b1);
    @(negedge clk);

    test_address_map();
    test_data_lines();
    test_meta_order();
    test_meta_read_then_write();
    test_qos();
    test_stream_rate();
    test_write_table_full();
    test_reads_held();
    test_reads_before_writes();
    test_key_twin();
    test_errors();
    test_reset();

    if (beats_seen == 0) fail("no data read beat seen");
    if (!idle) fail("not idle at the end");
    if (!meta_writes_idle || meta_writes_open != 0) fail("metadata writes not idle at the end");
    end_bench("ime_mem_mst");
  end

endmodule

/* verilator lint_on PINCONNECTEMPTY */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on BLKSEQ */
