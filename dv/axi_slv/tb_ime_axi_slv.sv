// Unit testbench of ime_axi_slv with a behavioral line back end

// The model mixes int and longint arithmetic on values that stay in range, updates its
// state with blocking assignments inside the clocked process, and keeps its classes in
// this file. Verilator also reports class members as unused.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */

module tb_axi_slv_bench #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    parameter type host_req_t = ime_pkg::host512_req_t,
    parameter type host_rsp_t = ime_pkg::host512_rsp_t,
    parameter string ConfigName = "large"
) (
    output bit done_o,
    output int passed_o,
    output int failed_o
);

  localparam int DataWidth = Cfg.data_width;
  localparam int BusBytes = DataWidth / 8;
  localparam int BusLog2 = $clog2(BusBytes);
  localparam int RdSlots = Cfg.rd_outstanding;
  localparam int WrSlots = Cfg.wr_outstanding;
  localparam logic [7:0] PoisonByte = 8'hde;
  localparam int RegionLog2 = 20;
  localparam longint WatchdogCycles = 300_000;
  localparam int LatencyBudget = 4;
  localparam int MaxPrintedFailures = 40;

  localparam int KindFixed = 0;
  localparam int KindIncr = 1;
  localparam int KindWrap = 2;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  typedef logic [511:0] line_t;
  typedef logic [63:0] line_mask_t;

  // DUT
  logic                clk;
  logic                rst_n;
  host_req_t           host_req;
  host_rsp_t           host_rsp;
  ime_pkg::ctl_t       ctl;
  logic                running;
  logic                locked;
  logic                accept;
  logic                drain;
  logic                line_req_valid;
  logic                line_req_ready;
  ime_pkg::line_req_t  line_req;
  logic                line_done_valid;
  logic                line_done_ready;
  ime_pkg::line_done_t line_done;
  logic                line_ack_valid;
  logic                line_ack_ready;
  ime_pkg::line_ack_t  line_ack;
  logic                wbuf_req_valid;
  logic                wbuf_req_ready;
  ime_pkg::wbuf_req_t  wbuf_req;
  logic                wbuf_rsp_valid;
  ime_pkg::wbuf_rsp_t  wbuf_rsp;
  logic                reenc_lock_free;
  logic                writes_open;
  logic                write_answer_valid;
  ime_pkg::line_req_t  write_answer;

  // The counter cache stand-in answers each write one cycle after its line request
  always @(posedge clk) begin
    write_answer_valid <= rst_n && line_req_valid && line_req_ready &&
                          (line_req.op == ime_pkg::LineWrite);
    write_answer <= line_req;
  end

  ime_axi_slv #(
      .Cfg       (Cfg),
      .host_req_t(host_req_t),
      .host_rsp_t(host_rsp_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .host_req_i       (host_req),
      .host_rsp_o       (host_rsp),
      .ctl_i            (ctl),
      .running_i        (running),
      .lock_i           (locked),
      .accept_i         (accept),
      .drain_i          (drain),
      .writes_open_o    (writes_open),
      .line_req_valid_o (line_req_valid),
      .line_req_ready_i (line_req_ready),
      .line_req_o       (line_req),
      .line_done_valid_i(line_done_valid),
      .line_done_ready_o(line_done_ready),
      .line_done_i      (line_done),
      .line_ack_valid_i (line_ack_valid),
      .line_ack_ready_o (line_ack_ready),
      .line_ack_i       (line_ack),
      .wbuf_req_valid_i (wbuf_req_valid),
      .wbuf_req_ready_o (wbuf_req_ready),
      .wbuf_req_i       (wbuf_req),
      .wbuf_rsp_valid_o (wbuf_rsp_valid),
      .wbuf_rsp_o       (wbuf_rsp),
      .write_answer_valid_i(write_answer_valid),
      .write_answer_slot_i(write_answer.slot),
      .reenc_page_valid_i(1'b0),
      .reenc_page_i('0),
      .reenc_held_i('0),
      .reenc_lock_line_i('0),
      .reenc_lock_free_o(reenc_lock_free)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Results
  int     passed;
  int     failed;
  longint cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxPrintedFailures) $display("FAIL %s [%0d] %s", ConfigName, cycle, what);
    end
  endfunction

  // Transactions, as the model sees them
  typedef class burst_c;

  class seg_c;
    bit               is_write;
    longint           line;
    line_mask_t       mask;
    line_t            wdata;
    bit               at_back_end;
    bit               rmw_read_done;
    int               slot;
    bit               done;
    logic       [1:0] resp;
    line_t            rdata;
    longint           done_cycle;
    bit               counted;
    burst_c           parent;
  endclass

  class w_beat_c;
    logic [  DataWidth-1:0] data;
    logic [DataWidth/8-1:0] strb;
    bit                     last;
  endclass

  class burst_c;
    bit            is_write;
    int            id;
    longint        addr;
    int            len;
    int            size;
    int            kind;
    logic    [1:0] cls;
    longint        beat_addr       [$];
    int            beat_seg        [$];
    seg_c          segs            [$];
    w_beat_c       beats           [$];
    int            beats_seen;
    longint        order;
    bit            long_burst;
    line_t         first_line_data;
  endclass

  // Back-end request
  class be_c;
    ime_pkg::line_op_e op;
    int                slot;
    longint            line;
    seg_c              seg;
    longint            ready_at;
    longint            wbuf_at;
    int                state;
    line_t             data;
    bit                refuse;
  endclass

  localparam int BeNeedData = 0;
  localparam int BeDataAsked = 1;
  localparam int BeReady = 2;

  // Model state
  burst_c ar_pending[$];
  burst_c aw_pending[$];
  w_beat_c w_pending[$];
  burst_c rd_expect[256][$];
  burst_c wr_expect[256][$];
  seg_c rd_line_q[longint][$];
  seg_c wr_line_q[longint][$];
  line_t image[longint];
  bit error_line[longint];
  be_c be_list[$];
  burst_c w_order[$];
  int rd_inflight[longint];
  int wr_holder[longint];
  bit rd_slot_busy[RdSlots];
  bit wr_slot_busy[WrSlots];
  int be_reads;
  int be_writes;
  int max_be_reads;
  int max_be_writes;

  // Lines counted against the limits, and addresses taken
  int rd_counted;
  int wr_counted;
  int max_rd_counted;
  int max_wr_counted;
  int ar_accepted;
  int aw_accepted;
  longint ar_order;
  longint last_r_order;
  int cross_id_overtakes;
  int max_latency;
  int latency_samples;
  int max_overlap;
  string phase;
  bit measure_window;
  longint first_address_cycle;
  longint last_response_cycle;

  // Finished lines offered but not taken, and takes counted in a window
  int done_stalls;
  int both_takes;
  bit count_takes;
  int take_count;
  int take_rmw_count;
  longint take_first;
  longint take_last;

  // Knobs
  int r_ready_pct;
  int b_ready_pct;
  int line_req_ready_pct;
  int addr_gap_pct;
  int w_gap_pct;
  int be_lat_min;
  int be_lat_max;
  int be_slow_pct;
  int be_slow_lat;
  int wbuf_lat_max;
  bit be_hold;
  bit toggle_control;
  bit want_running;
  bit want_locked;
  bit want_accept;
  bit want_drain;
  longint held_line;
  bit w_hold;
  int w_allow;
  bit drain_seen;
  longint drain_since;
  int drain_write_lines;
  bit measure_latency;
  int reset_request;
  bit first_cycle_access;

  // Drivers' current items
  burst_c ar_cur;
  burst_c aw_cur;
  w_beat_c w_cur;
  be_c done_cur;
  be_c ack_cur;
  be_c wbuf_cur;
  int reset_left;

  function automatic int pct(int p);
    return (($urandom % 100) < p) ? 1 : 0;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Memory contents on first touch
  function automatic line_t image_of(longint line);
    if (!image.exists(line)) begin
      line_t value;
      for (int i = 0; i < 16; i++) value[32*i+:32] = $urandom;
      image[line] = value;
    end
    return image[line];
  endfunction

  // Outcome of an address phase (interface rules)
  function automatic logic [1:0] expected_class(burst_c b, bit run, bit lock);
    bit malformed;
    malformed = (b.size > BusLog2) || (b.kind == 3);
    if (b.kind == KindWrap) begin
      malformed |= !(b.len == 1 || b.len == 3 || b.len == 7 || b.len == 15);
      malformed |= (b.addr % (longint'(1) << b.size)) != 0;
    end
    if ((b.addr >> RegionLog2) != 0) return RespDecerr;
    if (!run || lock || malformed) return RespSlverr;
    return RespOkay;
  endfunction

  // Beat addresses as the AXI specification gives them
  function automatic void beat_addresses(burst_c b);
    longint bytes;
    longint total;
    longint aligned;
    longint boundary;
    bytes = longint'(1) << b.size;
    total = bytes * (b.len + 1);
    aligned = (b.addr / bytes) * bytes;
    boundary = (b.addr / total) * total;
    b.beat_addr.delete();
    for (int n = 0; n <= b.len; n++) begin
      longint address;
      if (b.kind == KindFixed) begin
        address = b.addr;
      end else if (b.kind == KindWrap) begin
        address = b.addr + n * bytes;
        if (address >= boundary + total) address -= total;
      end else begin
        address = (n == 0) ? b.addr : aligned + n * bytes;
      end
      b.beat_addr.push_back(address);
    end
  endfunction

  // Line bytes a beat may carry (lanes of the transfer)
  function automatic line_mask_t beat_lanes(burst_c b, int n);
    longint address;
    longint bytes;
    longint lane_base;
    longint low;
    longint high;
    line_mask_t mask;
    address = b.beat_addr[n];
    bytes = longint'(1) << b.size;
    lane_base = (address / BusBytes) * BusBytes;
    low = address - lane_base;
    high = (address / bytes) * bytes + bytes - 1 - lane_base;
    mask = '0;
    for (longint i = low; i <= high; i++) mask[(lane_base%64)+i] = 1'b1;
    return mask;
  endfunction

  // One line request for each run of consecutive beats in one line
  function automatic void make_segments(burst_c b);
    b.segs.delete();
    b.beat_seg.delete();
    for (int n = 0; n <= b.len; n++) begin
      longint line;
      line = b.beat_addr[n] >> 6;
      if (n == 0 || line != (b.beat_addr[n-1] >> 6)) begin
        seg_c s;
        s = new;
        s.is_write = b.is_write;
        s.line = line;
        s.mask = '0;
        s.wdata = '0;
        s.parent = b;
        s.resp = RespOkay;
        b.segs.push_back(s);
      end
      b.beat_seg.push_back(b.segs.size() - 1);
      // Strobed lanes are written as they are, whatever the beat's size
      if (b.is_write) begin
        seg_c   s;
        longint lane_base;
        s = b.segs[b.segs.size()-1];
        lane_base = ((b.beat_addr[n] / BusBytes) * BusBytes) % 64;
        for (int i = 0; i < BusBytes; i++) begin
          if (b.beats[n].strb[i]) begin
            s.mask[lane_base+i] = 1'b1;
            s.wdata[8*(lane_base+i)+:8] = b.beats[n].data[8*i+:8];
          end
        end
      end
    end
  endfunction

  // Bursts from the sequencer
  function automatic burst_c new_burst(bit is_write, int id, longint addr, int len, int size,
                                       int kind);
    burst_c b;
    b = new;
    b.is_write = is_write;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.kind = kind;
    beat_addresses(b);
    return b;
  endfunction

  task automatic send_read(int id, longint addr, int len, int size, int kind);
    ar_pending.push_back(new_burst(0, id, addr, len, size, kind));
  endtask

  // strobe_mode 0: the beat's lanes, 1: some of them, 2: none, 3: any lanes of the bus
  task automatic send_write(int id, longint addr, int len, int size, int kind, int strobe_mode);
    burst_c b;
    b = new_burst(1, id, addr, len, size, kind);
    for (int n = 0; n <= len; n++) begin
      w_beat_c w;
      line_mask_t lanes;
      longint lane_base;
      w = new;
      for (int i = 0; i < DataWidth / 32; i++) w.data[32*i+:32] = $urandom;
      lanes = beat_lanes(b, n);
      lane_base = ((b.beat_addr[n] / BusBytes) * BusBytes) % 64;
      for (int i = 0; i < BusBytes; i++) begin
        bit lane;
        lane = lanes[lane_base+i];
        case (strobe_mode)
          0: w.strb[i] = lane;
          1: w.strb[i] = lane && pct(70);
          2: w.strb[i] = 1'b0;
          default: w.strb[i] = pct(50);
        endcase
      end
      w.last = (n == len);
      b.beats.push_back(w);
      w_pending.push_back(w);
    end
    aw_pending.push_back(b);
  endtask

  // Address handshake: the burst is decided and its line requests expected
  function automatic void accept_burst(burst_c b);
    b.cls   = expected_class(b, running, locked);
    b.order = ar_order++;
    if (b.is_write) aw_accepted++;
    else ar_accepted++;
    if (b.cls == RespOkay) begin
      make_segments(b);
      b.long_burst = b.is_write && (b.segs.size() > WrSlots);
      foreach (b.segs[i]) begin
        if (b.is_write) wr_line_q[b.segs[i].line].push_back(b.segs[i]);
        else rd_line_q[b.segs[i].line].push_back(b.segs[i]);
      end
    end
    if (b.is_write) wr_expect[b.id].push_back(b);
    else rd_expect[b.id].push_back(b);
  endfunction

  // A line counts from its line request, the nearest point to its split that the bench
  // sees, until the last R beat of its segment or the B of its burst. A line of a write
  // burst with more lines than the write limit stops counting when it finishes.
  function automatic void count_line(seg_c s);
    s.counted = 1;
    if (s.is_write) begin
      wr_counted++;
      if (wr_counted > max_wr_counted) max_wr_counted = wr_counted;
      check(wr_counted <= WrSlots, $sformatf(
            "%0d write lines counted against the limit of %0d", wr_counted, WrSlots));
    end else begin
      rd_counted++;
      if (rd_counted > max_rd_counted) max_rd_counted = rd_counted;
      check(rd_counted <= RdSlots, $sformatf(
            "%0d read lines counted against the limit of %0d", rd_counted, RdSlots));
    end
  endfunction

  function automatic void uncount_line(seg_c s);
    if (!s.counted) return;
    s.counted = 0;
    if (s.is_write) wr_counted--;
    else rd_counted--;
  endfunction

  // Back end: a line request arrives
  function automatic void back_end_accept(ime_pkg::line_req_t req);
    be_c e;
    longint line;
    int slot;
    line = longint'(req.line);
    slot = int'(req.slot);
    e = new;
    e.op = req.op;
    e.slot = slot;
    e.line = line;
    e.state = BeReady;
    e.refuse = error_line.exists(line) && (req.op != ime_pkg::LineWrite) && pct(50);
    e.ready_at = cycle + rand_range(be_lat_min, be_lat_max);
    if (pct(be_slow_pct)) e.ready_at += be_slow_lat;
    if (!rd_inflight.exists(line)) rd_inflight[line] = 0;
    if (!wr_holder.exists(line)) wr_holder[line] = 0;
    // Two cycles for the request queue, filled before the drain started
    if (req.op != ime_pkg::LineRead && drain && cycle > drain_since + 2) begin
      drain_write_lines++;
      check(0, $sformatf("write line %0h reaches the back end %0d cycles into a drain", line,
                         cycle - drain_since));
    end

    case (req.op)
      ime_pkg::LineRead: begin
        check(slot < RdSlots && !rd_slot_busy[slot], $sformatf("read slot %0d free", slot));
        if (slot < RdSlots) rd_slot_busy[slot] = 1;
        check(wr_holder[line] == 0, $sformatf("read of line %0h waits for the write", line));
        check(rd_line_q.exists(line) && rd_line_q[line].size() != 0, $sformatf(
              "read of line %0h expected", line));
        if (rd_line_q.exists(line) && rd_line_q[line].size() != 0) begin
          e.seg = rd_line_q[line].pop_front();
          e.seg.at_back_end = 1;
          count_line(e.seg);
        end
        rd_inflight[line]++;
        if (rd_inflight[line] > max_overlap) max_overlap = rd_inflight[line];
        be_reads++;
      end
      ime_pkg::LineRmwRead: begin
        check(slot < WrSlots && !wr_slot_busy[slot], $sformatf("write slot %0d free", slot));
        if (slot < WrSlots) wr_slot_busy[slot] = 1;
        check(wr_holder[line] == 0 && rd_inflight[line] == 0, $sformatf(
              "read-modify-write of line %0h waits for earlier requests", line));
        wr_holder[line] = slot + 1;
        check(wr_line_q.exists(line) && wr_line_q[line].size() != 0, $sformatf(
              "write of line %0h expected", line));
        if (wr_line_q.exists(line) && wr_line_q[line].size() != 0) begin
          e.seg = wr_line_q[line][0];
          check(e.seg.mask != '1, $sformatf("read-modify-write of line %0h only when partial", line
                ));
          check(!e.seg.at_back_end, "one read-modify-write read a segment");
          e.seg.at_back_end = 1;
          e.seg.slot = slot;
          count_line(e.seg);
        end
        be_writes++;
      end
      default: begin
        bit follows_rmw;
        follows_rmw = (wr_holder[line] == slot + 1) && wr_line_q.exists(line) && wr_line_q[line
            ].size() != 0 && wr_line_q[line][0].rmw_read_done && wr_line_q[line][0].slot == slot;
        if (!follows_rmw) begin
          check(slot < WrSlots && !wr_slot_busy[slot], $sformatf("write slot %0d free", slot));
          if (slot < WrSlots) wr_slot_busy[slot] = 1;
          check(wr_holder[line] == 0 && rd_inflight[line] == 0, $sformatf(
                "write of line %0h waits for earlier requests", line));
          be_writes++;
        end
        wr_holder[line] = slot + 1;
        check(wr_line_q.exists(line) && wr_line_q[line].size() != 0, $sformatf(
              "write of line %0h expected", line));
        if (wr_line_q.exists(line) && wr_line_q[line].size() != 0) begin
          e.seg = wr_line_q[line].pop_front();
          check(follows_rmw || e.seg.mask == '1, $sformatf(
                "partial write of line %0h is read first", line));
          e.seg.at_back_end = 1;
          if (!follows_rmw) count_line(e.seg);
        end
        e.state   = BeNeedData;
        e.wbuf_at = cycle + rand_range(0, wbuf_lat_max);
      end
    endcase
    if (be_reads > max_be_reads) max_be_reads = be_reads;
    if (be_writes > max_be_writes) max_be_writes = be_writes;
    be_list.push_back(e);
  endfunction

  // Back end: a line finishes
  function automatic void back_end_finish(be_c e, ime_pkg::line_done_t done);
    longint line;
    line = e.line;
    case (e.op)
      ime_pkg::LineRead: begin
        rd_inflight[line]--;
        rd_slot_busy[e.slot] = 0;
        be_reads--;
        if (e.seg != null) begin
          e.seg.done = 1;
          e.seg.resp = done.resp;
          e.seg.rdata = image_of(line);
          e.seg.done_cycle = cycle;
        end
      end
      ime_pkg::LineRmwRead: begin
        if (done.resp != RespOkay) begin
          wr_holder[line] = 0;
          wr_slot_busy[e.slot] = 0;
          be_writes--;
          if (e.seg != null) begin
            e.seg.done = 1;
            e.seg.resp = RespSlverr;
            void'(wr_line_q[line].pop_front());
            if (e.seg.parent.long_burst) uncount_line(e.seg);
          end
        end else if (e.seg != null) begin
          e.seg.rmw_read_done = 1;
        end
      end
      default: begin
        wr_holder[line] = 0;
        wr_slot_busy[e.slot] = 0;
        be_writes--;
        if (e.seg != null) begin
          line_t expected;
          line_t old;
          old = image_of(line);
          for (int i = 0; i < 64; i++) begin
            expected[8*i+:8] = e.seg.mask[i] ? e.seg.wdata[8*i+:8] : old[8*i+:8];
          end
          check(e.data == expected, $sformatf("merged data of line %0h", line));
          e.seg.done = 1;
          e.seg.resp = done.resp;
          if (e.seg.parent.long_burst) uncount_line(e.seg);
        end
        if (done.resp == RespOkay) image[line] = e.data;
      end
    endcase
  endfunction

  function automatic ime_pkg::line_done_t done_of(be_c e);
    ime_pkg::line_done_t done;
    done.op   = e.op;
    done.slot = ime_pkg::SlotWidth'(e.slot);
    done.resp = ime_pkg::AxiOkay;
    done.data = '0;
    if (error_line.exists(e.line) && e.op != ime_pkg::LineWrite) begin
      done.resp = ime_pkg::AxiSlverr;
      for (int i = 0; i < 16; i++) done.data[32*i+:32] = $urandom;
    end else if (error_line.exists(e.line)) begin
      done.resp = ime_pkg::AxiSlverr;
    end else if (e.op != ime_pkg::LineWrite) begin
      done.data = image_of(e.line);
    end
    return done;
  endfunction

  // R beat against the oldest read of its ID
  function automatic void check_r(logic [7:0] id, logic [DataWidth-1:0] data, logic [1:0] resp,
                                  logic last);
    burst_c b;
    int n;
    logic [1:0] want_resp;
    check(rd_expect[id].size() != 0, $sformatf("R for ID %0d expected", id));
    if (rd_expect[id].size() == 0) return;
    b = rd_expect[id][0];
    n = b.beats_seen;
    want_resp = b.cls;
    if (b.cls == RespOkay) begin
      seg_c s;
      s = b.segs[b.beat_seg[n]];
      check(s.done, $sformatf("R of ID %0d beat %0d after its line_done", id, n));
      want_resp = s.done ? s.resp : RespSlverr;
      // Every lane carries the bus-aligned part of the line
      if (want_resp == RespOkay) begin
        longint lane_base;
        lane_base = ((b.beat_addr[n] / BusBytes) * BusBytes) % 64;
        check(data === s.rdata[8*lane_base+:DataWidth], $sformatf(
              "R data of ID %0d beat %0d addr %0h", id, n, b.beat_addr[n]));
        if (n == 0) b.first_line_data = s.rdata;
      end
      if (measure_latency && s.done && (n == 0 || b.beat_seg[n] != b.beat_seg[n-1])) begin
        int latency;
        latency = int'(cycle - s.done_cycle);
        latency_samples++;
        if (latency > max_latency) max_latency = latency;
      end
    end
    check(resp == want_resp, $sformatf(
          "R resp of ID %0d beat %0d: %0d, want %0d", id, n, resp, want_resp));
    if (want_resp != RespOkay) begin
      check(data == {BusBytes{PoisonByte}}, $sformatf("R poison of ID %0d beat %0d", id, n));
    end
    check(last == (n == b.len), $sformatf("R last of ID %0d beat %0d", id, n));
    if (b.cls == RespOkay && (n == b.len || b.beat_seg[n+1] != b.beat_seg[n])) begin
      uncount_line(b.segs[b.beat_seg[n]]);
    end
    b.beats_seen++;
    if (b.beats_seen > b.len) begin
      void'(rd_expect[id].pop_front());
      if (b.order < last_r_order) cross_id_overtakes++;
      if (b.order > last_r_order) last_r_order = b.order;
    end
  endfunction

  // A write line that a drain answered without finishing it at the back end
  function automatic void drop_segment(seg_c s);
    if (s.rmw_read_done) begin
      wr_holder[s.line] = 0;
      wr_slot_busy[s.slot] = 0;
      be_writes--;
    end
    if (wr_line_q.exists(s.line)) begin
      foreach (wr_line_q[s.line][i]) begin
        if (wr_line_q[s.line][i] == s) begin
          wr_line_q[s.line].delete(i);
          break;
        end
      end
    end
    s.done = 1;
    s.resp = RespSlverr;
  endfunction

  // B against the oldest write of its ID
  function automatic void check_b(logic [7:0] id, logic [1:0] resp);
    burst_c b;
    logic [1:0] want_resp;
    bit all_done;
    check(wr_expect[id].size() != 0, $sformatf("B for ID %0d expected", id));
    if (wr_expect[id].size() == 0) return;
    b = wr_expect[id].pop_front();
    want_resp = b.cls;
    all_done = 1;
    if (b.cls == RespOkay) begin
      foreach (b.segs[i]) begin
        if (!b.segs[i].done && drain_seen &&
            (!b.segs[i].at_back_end || b.segs[i].rmw_read_done)) begin
          drop_segment(b.segs[i]);
        end
        if (!b.segs[i].done) all_done = 0;
        else if (b.segs[i].resp != RespOkay) want_resp = RespSlverr;
      end
    end
    foreach (b.segs[i]) uncount_line(b.segs[i]);
    check(all_done, $sformatf("B of ID %0d after every line_done", id));
    check(b.beats_seen == b.len + 1, $sformatf("B of ID %0d after its last W beat", id));
    check(resp == want_resp, $sformatf("B resp of ID %0d: %0d, want %0d", id, resp, want_resp));
  endfunction

  // Everything dropped by a reset
  function automatic void flush_model();
    ar_pending.delete();
    aw_pending.delete();
    w_pending.delete();
    for (int i = 0; i < 256; i++) begin
      rd_expect[i].delete();
      wr_expect[i].delete();
    end
    rd_line_q.delete();
    wr_line_q.delete();
    be_list.delete();
    w_order.delete();
    rd_inflight.delete();
    wr_holder.delete();
    for (int i = 0; i < RdSlots; i++) rd_slot_busy[i] = 0;
    for (int i = 0; i < WrSlots; i++) wr_slot_busy[i] = 0;
    be_reads = 0;
    be_writes = 0;
    rd_counted = 0;
    wr_counted = 0;
    ar_cur = null;
    aw_cur = null;
    w_cur = null;
    done_cur = null;
    ack_cur = null;
    wbuf_cur = null;
    last_r_order = ar_order;
  endfunction

  function automatic bit model_idle();
    if (ar_pending.size() != 0 || aw_pending.size() != 0 || w_pending.size() != 0) return 0;
    if (ar_cur != null || aw_cur != null || w_cur != null) return 0;
    if (be_list.size() != 0) return 0;
    for (int i = 0; i < 256; i++) begin
      if (rd_expect[i].size() != 0 || wr_expect[i].size() != 0) return 0;
    end
    return 1;
  endfunction

  // Cycle process: observe handshakes, update the model, drive the next cycle
  ime_pkg::line_done_t next_done;
  ime_pkg::line_ack_t  next_ack;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL %s build watchdog after %0d cycles in %s", ConfigName, cycle, phase);
      $display("  queued AR %0d AW %0d W %0d, back end %0d, model idle %0d", ar_pending.size(),
               aw_pending.size(), w_pending.size(), be_list.size(), model_idle());
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end

    if (!rst_n) begin
      // Nothing is taken in reset
      check(
          !host_rsp.ar_ready && !host_rsp.aw_ready && !host_rsp.w_ready &&
            !line_done_ready && !line_ack_ready && !wbuf_req_ready,
          "ready low in reset");
      check(!host_rsp.r_valid && !host_rsp.b_valid && !line_req_valid && !wbuf_rsp_valid,
            "valid low in reset");
      host_req <= '0;
      drain <= 1'b0;
      line_req_ready <= 1'b0;
      line_done_valid <= 1'b0;
      line_ack_valid <= 1'b0;
      wbuf_req_valid <= 1'b0;
      if (reset_left > 0) begin
        reset_left <= reset_left - 1;
      end else begin
        rst_n <= 1'b1;
        // An address in the first cycle after reset
        if (first_cycle_access && ar_pending.size() != 0) begin
          ar_cur = ar_pending.pop_front();
          host_req.ar_valid <= 1'b1;
          host_req.ar <= '{
              id: 8'(ar_cur.id),
              addr: ime_pkg::HostAddrWidth'(ar_cur.addr),
              len: 8'(ar_cur.len),
              size: 3'(ar_cur.size),
              burst: ime_pkg::axi_burst_e'(ar_cur.kind),
              default: '0
          };
        end
      end
    end else if (reset_request > 0) begin
      flush_model();
      rst_n <= 1'b0;
      reset_left <= reset_request;
      reset_request <= 0;
    end else begin
      // Completions first, a request of the same cycle cannot depend on them
      if (line_done_valid && line_done_ready) begin
        if (count_takes) begin
          take_count++;
          if (line_done.op == ime_pkg::LineRmwRead) take_rmw_count++;
          if (take_first < 0) take_first = cycle;
          take_last = cycle;
        end
        back_end_finish(done_cur, line_done);
        done_cur = null;
      end
      if (line_ack_valid && line_ack_ready) begin
        ime_pkg::line_done_t ack_as_done;
        ack_as_done = '{op: line_ack.op, slot: line_ack.slot, resp: line_ack.resp, data: '0};
        back_end_finish(ack_cur, ack_as_done);
        ack_cur = null;
      end
      if (line_done_valid && !line_done_ready) done_stalls++;
      if (line_ack_valid && !line_ack_ready) done_stalls++;
      if (line_done_valid && line_done_ready && line_ack_valid && line_ack_ready) both_takes++;
      if (line_req_valid && line_req_ready) back_end_accept(line_req);
      if (wbuf_rsp_valid) begin
        bit found;
        found = 0;
        foreach (be_list[i]) begin
          if (!found && be_list[i].state == BeDataAsked &&
              be_list[i].slot == int'(wbuf_rsp.slot)) begin
            be_list[i].data = wbuf_rsp.data;
            be_list[i].state = BeReady;
            be_list[i].ready_at = cycle + rand_range(be_lat_min, be_lat_max);
            found = 1;
          end
        end
        check(found, $sformatf("write buffer response for slot %0d requested", wbuf_rsp.slot));
      end
      if (wbuf_req_valid && wbuf_req_ready) begin
        wbuf_cur.state = BeDataAsked;
        wbuf_cur = null;
      end

      // Host handshakes
      if (measure_window && first_address_cycle < 0 &&
          ((host_req.ar_valid && host_rsp.ar_ready) || (host_req.aw_valid && host_rsp.aw_ready))) begin
        first_address_cycle = cycle;
      end
      if ((host_rsp.r_valid && host_req.r_ready) || (host_rsp.b_valid && host_req.b_ready)) begin
        last_response_cycle = cycle;
      end
      if (host_req.ar_valid && host_rsp.ar_ready) begin
        check(accept, "AR taken only while accept_i is high");
        accept_burst(ar_cur);
        ar_cur = null;
      end
      if (host_req.aw_valid && host_rsp.aw_ready) begin
        check(accept, "AW taken only while accept_i is high");
        accept_burst(aw_cur);
        w_order.push_back(aw_cur);
        aw_cur = null;
      end
      if (host_req.w_valid && host_rsp.w_ready) begin
        check(w_order.size() != 0, "W taken after its AW");
        if (w_order.size() != 0) begin
          w_order[0].beats_seen++;
          if (w_order[0].beats_seen > w_order[0].len) void'(w_order.pop_front());
        end
        w_cur = null;
      end
      if (host_rsp.r_valid && host_req.r_ready) begin
        check_r(host_rsp.r.id, host_rsp.r.data, host_rsp.r.resp, host_rsp.r.last);
      end
      if (host_rsp.b_valid && host_req.b_ready) begin
        check_b(host_rsp.b.id, host_rsp.b.resp);
      end

      // Next address phases
      if (ar_cur == null && ar_pending.size() != 0 && !pct(addr_gap_pct)) begin
        ar_cur = ar_pending.pop_front();
      end
      host_req.ar_valid <= (ar_cur != null);
      if (ar_cur != null) begin
        host_req.ar <= '{
            id: 8'(ar_cur.id),
            addr: ime_pkg::HostAddrWidth'(ar_cur.addr),
            len: 8'(ar_cur.len),
            size: 3'(ar_cur.size),
            burst: ime_pkg::axi_burst_e'(ar_cur.kind),
            default: '0
        };
      end
      if (aw_cur == null && aw_pending.size() != 0 && !pct(addr_gap_pct)) begin
        aw_cur = aw_pending.pop_front();
      end
      host_req.aw_valid <= (aw_cur != null);
      if (aw_cur != null) begin
        host_req.aw <= '{
            id: 8'(aw_cur.id),
            addr: ime_pkg::HostAddrWidth'(aw_cur.addr),
            len: 8'(aw_cur.len),
            size: 3'(aw_cur.size),
            burst: ime_pkg::axi_burst_e'(aw_cur.kind),
            default: '0
        };
      end
      if (w_cur == null && w_pending.size() != 0 && !pct(w_gap_pct) && (!w_hold || w_allow > 0))
      begin
        w_cur = w_pending.pop_front();
        if (w_hold) w_allow--;
      end
      host_req.w_valid <= (w_cur != null);
      if (w_cur != null) begin
        host_req.w <= '{data: w_cur.data, strb: w_cur.strb, last: w_cur.last, default: '0};
      end
      host_req.r_ready <= pct(r_ready_pct);
      host_req.b_ready <= pct(b_ready_pct);

      // Back end
      line_req_ready   <= pct(line_req_ready_pct);
      // Reads and partial writes' reads on line_done, writes and refusals on line_ack. A line
      // that fails goes either way, as a refused one does, but a failed partial write's read
      // never meets a write slot finish.
      if (done_cur == null && !be_hold) begin
        int ready[$];
        ready.delete();
        foreach (be_list[i]) begin
          if (be_list[i].state == BeReady && be_list[i].ready_at <= cycle &&
              be_list[i].op != ime_pkg::LineWrite && !be_list[i].refuse) begin
            ready.push_back(i);
          end
        end
        if (ready.size() != 0) begin
          int pick;
          pick = ready[$urandom%ready.size()];
          done_cur = be_list[pick];
          be_list.delete(pick);
          next_done = done_of(done_cur);
          line_done <= next_done;
        end
      end
      if (ack_cur == null && !be_hold) begin
        int ready[$];
        bit rmw_failed;
        rmw_failed = (done_cur != null && done_cur.op == ime_pkg::LineRmwRead &&
                      error_line.exists(done_cur.line));
        ready.delete();
        foreach (be_list[i]) begin
          if (be_list[i].state == BeReady && be_list[i].ready_at <= cycle &&
              (be_list[i].op == ime_pkg::LineWrite || be_list[i].refuse) &&
              !(be_list[i].op == ime_pkg::LineWrite && be_list[i].line == held_line) &&
              !(rmw_failed && be_list[i].op != ime_pkg::LineRead)) begin
            ready.push_back(i);
          end
        end
        if (ready.size() != 0) begin
          int pick;
          pick = ready[$urandom%ready.size()];
          ack_cur = be_list[pick];
          be_list.delete(pick);
          next_done = done_of(ack_cur);
          next_ack = '{op: next_done.op, slot: next_done.slot, resp: next_done.resp};
          line_ack <= next_ack;
        end
      end
      line_done_valid <= (done_cur != null);
      line_ack_valid <= (ack_cur != null);
      if (wbuf_cur == null) begin
        foreach (be_list[i]) begin
          if (wbuf_cur == null && be_list[i].state == BeNeedData && be_list[i].wbuf_at <= cycle)
            wbuf_cur = be_list[i];
        end
      end
      wbuf_req_valid <= (wbuf_cur != null);
      if (wbuf_cur != null) wbuf_req <= '{slot: ime_pkg::SlotWidth'(wbuf_cur.slot)};

      // Engine state
      if (toggle_control) begin
        if (pct(1)) want_running = !want_running;
        if (($urandom % 400) == 0) want_locked = !want_locked;
        if (pct(2)) want_accept = !want_accept;
      end
      running <= want_running;
      locked  <= want_locked;
      accept  <= want_accept;
      drain   <= want_drain;
      if (want_drain && !drain) begin
        drain_seen  = 1;
        drain_since = cycle + 1;
      end
    end
  end

  // Sequencer helpers
  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while (!model_idle() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(model_idle(), $sformatf("idle within %0d cycles", limit));
    repeat (4) @(negedge clk);
  endtask

  task automatic default_knobs();
    r_ready_pct = 100;
    b_ready_pct = 100;
    line_req_ready_pct = 100;
    addr_gap_pct = 0;
    w_gap_pct = 0;
    be_lat_min = 1;
    be_lat_max = 4;
    be_slow_pct = 0;
    be_slow_lat = 0;
    wbuf_lat_max = 2;
    be_hold = 0;
    toggle_control = 0;
    want_running = 1;
    want_locked = 0;
    want_accept = 1;
    want_drain = 0;
    held_line = -1;
    w_hold = 0;
    w_allow = 0;
    measure_latency = 0;
  endtask

  task automatic pulse_reset(int cycles, bit access_after);
    int open_bursts;
    @(negedge clk);
    open_bursts = 0;
    for (int i = 0; i < 256; i++) open_bursts += rd_expect[i].size() + wr_expect[i].size();
    check(open_bursts > 0 && be_list.size() > 0, $sformatf(
          "reset with traffic in flight (%0d bursts, %0d lines at the back end)",
          open_bursts,
          be_list.size()
          ));
    reset_request = cycles;
    while (rst_n) @(negedge clk);
    if (access_after) begin
      send_read(77, line_addr(5), 0, BusLog2, KindIncr);
      first_cycle_access = 1;
    end
    while (!rst_n) @(negedge clk);
    first_cycle_access = 0;
  endtask

  function automatic longint line_addr(longint line);
    return line << 6;
  endfunction

  function automatic bit back_end_has(ime_pkg::line_op_e op, longint line);
    foreach (be_list[i]) begin
      if (be_list[i].op == op && be_list[i].line == line) return 1;
    end
    return 0;
  endfunction

  task automatic wait_back_end(ime_pkg::line_op_e op, longint line);
    int waited;
    waited = 0;
    while (!back_end_has(
        op, line
    ) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    check(back_end_has(op, line), $sformatf("line %0h reached the back end", line));
  endtask

  // Random legal burst
  task automatic random_burst(bit is_write, int id, longint base_line, int lines, int decerr_pct);
    int kind;
    int size;
    int len;
    longint addr;
    int roll;
    roll = $urandom % 100;
    kind = (roll < 55) ? KindIncr : (roll < 80) ? KindWrap : KindFixed;
    size = rand_range(0, BusLog2);
    if (pct(40)) size = BusLog2;
    addr = line_addr(base_line + longint'($urandom % lines)) + longint'($urandom % 64);
    if (pct(decerr_pct)) addr = (longint'(1) << RegionLog2) + longint'($urandom % 4096) * 64;
    case (kind)
      KindWrap: begin
        len  = (1 << rand_range(1, 4)) - 1;
        addr = (addr >> size) << size;
      end
      KindFixed: len = rand_range(0, 7);
      default: begin
        longint bytes;
        longint room;
        bytes = longint'(1) << size;
        room  = (4096 - (((addr / bytes) * bytes) % 4096)) / bytes;
        len   = rand_range(0, pct(20) ? 31 : 7);
        if (len > room - 1) len = int'(room - 1);
        if (pct(50)) addr = (addr >> size) << size;
      end
    endcase
    if (is_write)
      send_write(id, addr, len, size, kind, pct(50) ? 0 : pct(80) ? 1 : pct(50) ? 2 : 3);
    else send_read(id, addr, len, size, kind);
  endtask

  // Tests
  task automatic test_latency();
    phase = "latency";
    default_knobs();
    be_lat_min = 1;
    be_lat_max = 1;
    measure_latency = 1;
    for (int i = 0; i < 16; i++) begin
      be_lat_max = 1 + i;
      send_read(i, line_addr(64 + i), (i < 8) ? 0 : 64 / BusBytes - 1, BusLog2, KindIncr);
      wait_idle(200);
    end
    measure_latency = 0;
    check(latency_samples > 0, "latency measured");
    check(max_latency <= LatencyBudget, $sformatf(
          "line_done to first R beat %0d cycles, budget %0d", max_latency, LatencyBudget));
    $display(
        "MEASURED %s build: line_done to first R beat %0d cycles (max of %0d samples, budget %0d)",
        ConfigName, max_latency, latency_samples, LatencyBudget);
  endtask

  // Full-line bursts on consecutive lines with a short back end. The port must carry at
  // least 90% of what its data bus allows (one line a cycle on 512 bits, a quarter on 128).
  task automatic measure_rate(bit is_write, int lines);
    real   rate;
    real   limit;
    string kind_name;
    measure_window = 1;
    first_address_cycle = -1;
    for (int i = 0; i < lines; i++) begin
      if (is_write) begin
        send_write(i % 4, line_addr(4096 + i), 64 / BusBytes - 1, BusLog2, KindIncr, 0);
      end else begin
        send_read(i % 4, line_addr(4096 + i), 64 / BusBytes - 1, BusLog2, KindIncr);
      end
    end
    wait_idle(20000);
    measure_window = 0;
    rate = real'(lines) / real'(last_response_cycle - first_address_cycle + 1);
    limit = real'(BusBytes) / 64.0;
    if (is_write) kind_name = "writes";
    else kind_name = "reads";
    $display("MEASURED %s build: %s %0d lines at %0.3f lines a cycle (bus limit %0.3f)",
             ConfigName, kind_name, lines, rate, limit);
    check(rate >= 0.9 * limit, $sformatf("%s at %0.3f lines a cycle", kind_name, rate));
  endtask

  task automatic test_throughput();
    phase = "throughput";
    default_knobs();
    be_lat_min   = 2;
    be_lat_max   = 6;
    wbuf_lat_max = 0;
    measure_rate(0, 512);
    measure_rate(1, 512);
  endtask

  task automatic test_collisions();
    longint line;
    phase = "collisions";
    default_knobs();

    // Read after write waits for the write's line_done
    line = 100;
    be_lat_min = 40;
    be_lat_max = 40;
    send_write(1, line_addr(line), 64 / BusBytes - 1, BusLog2, KindIncr, 0);
    wait_back_end(ime_pkg::LineWrite, line);
    send_read(2, line_addr(line), 64 / BusBytes - 1, BusLog2, KindIncr);
    wait_idle(1000);

    // Write after read waits for the read data
    line = 101;
    send_read(3, line_addr(line), 64 / BusBytes - 1, BusLog2, KindIncr);
    wait_back_end(ime_pkg::LineRead, line);
    send_write(4, line_addr(line), 64 / BusBytes - 1, BusLog2, KindIncr, 0);
    wait_idle(1000);

    // Reads overlap
    line = 102;
    max_overlap = 0;
    send_read(5, line_addr(line), 0, BusLog2, KindIncr);
    send_read(6, line_addr(line), 0, BusLog2, KindIncr);
    send_read(5, line_addr(line), 0, BusLog2, KindIncr);
    wait_idle(1000);
    check(max_overlap >= 2, $sformatf("reads of one line overlap (%0d at once)", max_overlap));

    // Write after write, same ID and different IDs
    line = 103;
    send_write(7, line_addr(line), 0, BusLog2, KindIncr, 0);
    send_write(7, line_addr(line), 0, BusLog2, KindIncr, 0);
    send_write(8, line_addr(line), 0, BusLog2, KindIncr, 1);
    wait_idle(1000);

    // A partial write holds its line through the read, merge and write
    line = 104;
    send_write(9, line_addr(line) + 8, 0, 2, KindIncr, 0);
    wait_back_end(ime_pkg::LineRmwRead, line);
    send_read(10, line_addr(line), 0, BusLog2, KindIncr);
    send_write(11, line_addr(line) + 16, 1, 2, KindIncr, 0);
    send_read(12, line_addr(line), 0, BusLog2, KindIncr);
    wait_idle(2000);

    // Collisions in random order on two hot lines
    be_lat_min = 1;
    be_lat_max = 30;
    for (int i = 0; i < 200; i++) random_burst(pct(50), rand_range(0, 3), 110, 2, 0);
    wait_idle(20000);
  endtask

  // Reads of partial writes on every write slot and some plain reads finish together. The
  // port takes one a cycle, whatever its op, while the merges follow a cycle behind.
  function automatic int back_end_waiting(ime_pkg::line_op_e op);
    int n;
    n = 0;
    foreach (be_list[i]) if (be_list[i].op == op) n++;
    if (done_cur != null && done_cur.op == op) n++;
    if (ack_cur != null && ack_cur.op == op) n++;
    return n;
  endfunction

  task automatic test_merge_stream();
    int reads;
    int waited;
    phase = "merge stream";
    default_knobs();
    reads   = 4;
    be_hold = 1;
    for (int i = 0; i < WrSlots; i++) begin
      send_write(i % 16, line_addr(700 + i) + 8, 0, 2, KindIncr, 0);
    end
    for (int i = 0; i < reads; i++) send_read(16 + i, line_addr(800 + i), 0, BusLog2, KindIncr);
    waited = 0;
    while ((back_end_waiting(ime_pkg::LineRmwRead) < WrSlots ||
            back_end_waiting(ime_pkg::LineRead) < reads) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 5000, $sformatf(
          "%0d partial writes' reads and %0d reads at the back end", WrSlots, reads));
    repeat (8) @(negedge clk);
    take_count = 0;
    take_rmw_count = 0;
    take_first = -1;
    take_last = -1;
    count_takes = 1;
    be_hold = 0;
    waited = 0;
    while ((back_end_waiting(ime_pkg::LineRmwRead) != 0 ||
            back_end_waiting(ime_pkg::LineRead) != 0) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    count_takes = 0;
    check(take_rmw_count == WrSlots, $sformatf(
          "%0d of %0d partial writes' reads taken", take_rmw_count, WrSlots));
    check(take_last - take_first + 1 == longint'(take_count), $sformatf(
          "%0d finished lines taken in %0d cycles", take_count, take_last - take_first + 1));
    $display("MEASURED %s build: %0d finished lines (%0d partial writes' reads) taken in %0d cycles",
             ConfigName, take_count, take_rmw_count, take_last - take_first + 1);
    wait_idle(5000);
  endtask

  task automatic test_burst_sweep();
    int lens[$];
    phase = "burst sweep";
    default_knobs();
    be_lat_min = 1;
    be_lat_max = 6;
    lens = '{0, 1, 2, 3, 7, 15, 31, 63};
    for (int kind = 0; kind < 3; kind++) begin
      for (int size = 0; size <= BusLog2; size++) begin
        foreach (lens[l]) begin
          for (int start = 0; start < 3; start++) begin
            longint addr;
            int len;
            longint bytes;
            bytes = longint'(1) << size;
            len   = lens[l];
            if (kind == KindWrap && !(len == 1 || len == 3 || len == 7 || len == 15)) continue;
            if (kind == KindFixed && len > 15) continue;
            addr = 4096 * longint'(4 + l + 8 * size);
            if (start == 1) addr += 40;
            if (start == 2) addr += 21;
            if (kind == KindWrap) addr = (addr / bytes) * bytes;
            if (kind == KindIncr && ((addr / bytes) * bytes) % 4096 + (len + 1) * bytes > 4096)
              continue;
            send_write(kind, addr, len, size, kind, (start == 0) ? 0 : (start == 1) ? 1 : 3);
            send_read(kind + 4, addr, len, size, kind);
          end
        end
        wait_idle(20000);
      end
    end
  endtask

  task automatic test_capacity();
    phase = "capacity";
    default_knobs();
    be_hold = 1;
    for (int i = 0; i < RdSlots + 4; i++)
      send_read(i % 16, line_addr(1000 + i), 0, BusLog2, KindIncr);
    for (int waited = 0; waited < 5000 && be_reads < RdSlots; waited++) @(negedge clk);
    repeat (50) @(negedge clk);
    check(be_reads == RdSlots, $sformatf("%0d read lines in flight, %0d slots", be_reads, RdSlots));
    be_hold = 0;
    wait_idle(20000);
    be_hold = 1;
    for (int i = 0; i < WrSlots + 4; i++) begin
      send_write(i % 16, line_addr(2000 + i), 64 / BusBytes - 1, BusLog2, KindIncr, 0);
    end
    for (int waited = 0; waited < 5000 && be_writes < WrSlots; waited++) @(negedge clk);
    repeat (50) @(negedge clk);
    check(be_writes == WrSlots, $sformatf("%0d write lines in flight, %0d slots", be_writes, WrSlots
          ));
    be_hold = 0;
    wait_idle(20000);
  endtask

  // Waits until the count of address handshakes has not moved for a while
  task automatic wait_addresses_settle();
    int last_ar;
    int last_aw;
    int quiet;
    quiet = 0;
    for (int waited = 0; waited < 20000 && quiet < 200; waited++) begin
      last_ar = ar_accepted;
      last_aw = aw_accepted;
      @(negedge clk);
      if (ar_accepted == last_ar && aw_accepted == last_aw) quiet++;
      else quiet = 0;
    end
  endtask

  // The host port limits: lines count from their split until the last R beat or the B of
  // their burst, and at most four bursts on each side are taken ahead of their lines
  task automatic test_limits();
    int first;
    int line_beats;
    burst_c first_held;
    burst_c whole;
    burst_c behind;
    burst_c long_one;
    phase = "limits";
    default_knobs();
    line_beats = 64 / BusBytes;

    // Reads with RREADY low
    r_ready_pct = 0;
    first = ar_accepted;
    for (int i = 0; i < RdSlots + 8; i++) send_read(i % 16, line_addr(3000 + i), 0, BusLog2, KindIncr);
    wait_addresses_settle();
    check(ar_accepted - first == RdSlots + 4, $sformatf(
          "%0d reads taken with RREADY low, want %0d", ar_accepted - first, RdSlots + 4));
    check(rd_counted == RdSlots && be_reads == 0, $sformatf(
          "%0d read lines finished and waiting for R, want %0d", rd_counted, RdSlots));
    check(ar_cur != null && host_req.ar_valid && !host_rsp.ar_ready, "ARREADY held low");
    r_ready_pct = 100;
    wait_idle(20000);

    // One-line writes with BREADY low
    b_ready_pct = 0;
    first = aw_accepted;
    for (int i = 0; i < WrSlots + 8; i++) begin
      send_write(i % 16, line_addr(3200 + i), line_beats - 1, BusLog2, KindIncr, 0);
    end
    wait_addresses_settle();
    check(aw_accepted - first == WrSlots + 4, $sformatf(
          "%0d writes taken with BREADY low, want %0d", aw_accepted - first, WrSlots + 4));
    check(wr_counted == WrSlots && be_writes == 0, $sformatf(
          "%0d write lines finished and waiting for B, want %0d", wr_counted, WrSlots));
    check(aw_cur != null && host_req.aw_valid && !host_rsp.aw_ready, "AWREADY held low");
    b_ready_pct = 100;
    wait_idle(20000);

    // A burst of as many lines as the limit, whose lines finish before its last W beat,
    // holds every slot until its B
    b_ready_pct = 0;
    w_hold = 1;
    w_allow = WrSlots * line_beats - 1;
    send_write(1, line_addr(4096 / 64 * 20), WrSlots * line_beats - 1, BusLog2, KindIncr, 0);
    whole = aw_pending[$];
    while (w_allow != 0 || w_cur != null) @(negedge clk);
    wait_idle_back_end(5000);
    check(whole.segs[WrSlots-2].done && !whole.segs[WrSlots-1].at_back_end,
          "lines of the burst finish before its last W beat");
    w_hold = 0;
    send_write(2, line_addr(3400), line_beats - 1, BusLog2, KindIncr, 0);
    behind = aw_pending[$];
    for (int waited = 0; waited < 2000 && !host_rsp.b_valid; waited++) @(negedge clk);
    repeat (200) @(negedge clk);
    check(host_rsp.b_valid && whole.segs[WrSlots-1].done, "the burst's B is offered");
    check(!behind.segs[0].at_back_end, "a later line waits for the burst's B");
    b_ready_pct = 100;
    wait_idle(20000);
    check(behind.segs[0].done, "the later line goes once the B is taken");

    // A burst with more lines than the limit finishes with BREADY low, while a one-line
    // burst ahead of it keeps its slot. An INCR burst has at most 4 KiB of lines, so the
    // large build has no such legal burst.
    if (WrSlots * 64 < 4096) begin
      b_ready_pct = 0;
      send_write(3, line_addr(3500), line_beats - 1, BusLog2, KindIncr, 0);
      first_held = aw_pending[$];
      send_write(4, line_addr(4096 / 64 * 21), (WrSlots + 1) * line_beats - 1, BusLog2, KindIncr,
                 0);
      long_one = aw_pending[$];
      for (int waited = 0; waited < 5000 && !(long_one.segs.size() != 0 &&
           long_one.segs[WrSlots].done); waited++) begin
        @(negedge clk);
      end
      check(long_one.long_burst && long_one.segs[WrSlots].done,
            "every line of a burst longer than the limit finishes with BREADY low");
      check(first_held.segs[0].done && first_held.segs[0].counted,
            "a one-line burst keeps its line counted until its B");
      b_ready_pct = 100;
      wait_idle(20000);
    end
  endtask

  // Waits until the back end has no line left
  task automatic wait_idle_back_end(int limit);
    for (int waited = 0; waited < limit && be_list.size() != 0; waited++) @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  task automatic test_errors();
    phase = "errors";
    default_knobs();

    // Outside the region
    send_read(1, longint'(1) << RegionLog2, 3, BusLog2, KindIncr);
    send_write(1, (longint'(1) << RegionLog2) + 4096, 3, BusLog2, KindIncr, 0);
    send_read(2, longint'(1) << 40, 0, 0, KindFixed);
    wait_idle(1000);

    // Not running, then locked
    @(negedge clk);
    want_running = 0;
    repeat (2) @(negedge clk);
    send_read(3, line_addr(300), 1, BusLog2, KindIncr);
    send_write(3, line_addr(301), 1, BusLog2, KindIncr, 0);
    wait_idle(1000);
    want_running = 1;
    want_locked  = 1;
    repeat (2) @(negedge clk);
    send_read(4, line_addr(302), 1, BusLog2, KindIncr);
    send_write(4, line_addr(303), 0, 2, KindIncr, 0);
    wait_idle(1000);
    want_locked = 0;
    repeat (2) @(negedge clk);

    // Malformed bursts
    send_read(5, line_addr(304), 2, 2, KindWrap);
    send_write(5, line_addr(305) + 2, 3, 2, KindWrap, 0);
    send_read(5, line_addr(306), 0, 3, 3);
    wait_idle(1000);

    // Failed lines from the back end
    error_line[310] = 1;
    error_line[312] = 1;
    error_line[314] = 1;
    send_read(6, line_addr(309), 3 * (64 / BusBytes) - 1, BusLog2, KindIncr);
    send_write(7, line_addr(312), 64 / BusBytes - 1, BusLog2, KindIncr, 0);
    send_write(7, line_addr(314) + 4, 0, 2, KindIncr, 0);
    send_read(7, line_addr(314), 0, BusLog2, KindIncr);
    wait_idle(2000);
    error_line.delete();
  endtask

  task automatic test_accept_hold();
    phase = "accept hold";
    default_knobs();
    w_gap_pct = 60;
    send_write(1, line_addr(400), 2 * (64 / BusBytes) - 1, BusLog2, KindIncr, 0);
    while (wr_expect[1].size() == 0) @(negedge clk);
    want_accept = 0;
    send_read(2, line_addr(401), 0, BusLog2, KindIncr);
    send_write(2, line_addr(402), 0, BusLog2, KindIncr, 0);
    repeat (100) @(negedge clk);
    check(ar_cur != null && aw_cur != null, "no address taken while accept_i is low");
    check(wr_expect[1].size() == 0, "W beats of an accepted burst still taken");
    want_accept = 1;
    w_gap_pct   = 0;
    wait_idle(2000);
  endtask

  // A LineWrite that the back end holds for a long time, as for a minor overflow waiting
  // for re-encryption, keeps its line. Later writes to that line fill the write queue, so
  // W beats stop for every line, and all of them go on once the line is answered.
  task automatic test_held_line();
    burst_c fixed;
    burst_c other_line;
    int line_beats;
    phase = "held line";
    default_knobs();
    line_beats = 64 / BusBytes;
    held_line = 600;
    send_write(1, line_addr(600) + 8, 0, 2, KindIncr, 0);
    wait_back_end(ime_pkg::LineWrite, 600);
    send_write(2, line_addr(600), line_beats - 1, BusLog2, KindIncr, 1);
    send_write(3, line_addr(600) + 24, 0, BusLog2, KindIncr, 0);
    send_write(4, line_addr(600) + 40, 5, 3, KindFixed, 1);
    fixed = aw_pending[$];
    send_write(5, line_addr(601), line_beats - 1, BusLog2, KindIncr, 0);
    other_line = aw_pending[$];
    repeat (300) @(negedge clk);
    check(fixed.beats_seen == fixed.len, $sformatf(
          "last W beat of the FIXED burst waits for the held line (%0d of %0d beats taken)",
          fixed.beats_seen, fixed.len + 1));
    check(other_line.beats_seen == 0 && !back_end_has(ime_pkg::LineWrite, 601),
          "a write to another line waits behind the full write queue");
    held_line = -1;
    wait_idle(5000);
    check(fixed.segs[0].done && fixed.segs[0].resp == RespOkay,
          "the FIXED burst finishes once the line is answered");
    check(other_line.segs[0].done && other_line.segs[0].resp == RespOkay,
          "the other line finishes once the line is answered");
  endtask

  // A drain stops write lines short of the back end. Lines already there finish, the ones
  // waiting for a hazard, for W data or for their LineWrite get SLVERR, and SLVERR from the
  // back end (as for a refused counter) ends a line without a LineWrite.
  task automatic test_drain();
    burst_c at_back_end;
    burst_c merged;
    burst_c behind_hazard;
    burst_c split_by_drain;
    burst_c late;
    burst_c refused_write;
    burst_c refused_rmw;
    burst_c read_behind;
    int line_beats;
    phase = "drain";
    default_knobs();
    line_beats = 64 / BusBytes;
    be_hold = 1;
    drain_write_lines = 0;

    send_write(1, line_addr(500), line_beats - 1, BusLog2, KindIncr, 0);
    at_back_end = aw_pending[$];
    wait_back_end(ime_pkg::LineWrite, 500);
    send_write(2, line_addr(501) + 8, 0, 2, KindIncr, 0);
    merged = aw_pending[$];
    wait_back_end(ime_pkg::LineRmwRead, 501);
    error_line[504] = 1;
    error_line[505] = 1;
    send_write(5, line_addr(504), line_beats - 1, BusLog2, KindIncr, 0);
    refused_write = aw_pending[$];
    send_write(6, line_addr(505) + 4, 0, 2, KindIncr, 0);
    refused_rmw = aw_pending[$];
    wait_back_end(ime_pkg::LineWrite, 504);
    wait_back_end(ime_pkg::LineRmwRead, 505);

    // The write queue holds this line and every later write behind it
    send_write(3, line_addr(500), line_beats - 1, BusLog2, KindIncr, 0);
    behind_hazard = aw_pending[$];
    send_read(4, line_addr(500), 0, BusLog2, KindIncr);
    read_behind = ar_pending[$];
    while (w_pending.size() != 0 || w_cur != null) @(negedge clk);

    // One line of a two-line burst gathered before the drain, one after
    w_hold  = 1;
    w_allow = line_beats;
    send_write(7, line_addr(502), 2 * line_beats - 1, BusLog2, KindIncr, 0);
    split_by_drain = aw_pending[$];
    send_write(8, line_addr(506), line_beats - 1, BusLog2, KindIncr, 0);
    late = aw_pending[$];
    while (aw_pending.size() != 0 || aw_cur != null || w_allow != 0 || w_cur != null) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    check(!behind_hazard.segs[0].at_back_end, "the second write of line 500 waits behind the first");

    want_accept = 0;
    want_drain  = 1;
    repeat (10) @(negedge clk);
    check(writes_open, "write bursts stay open in a drain while W data and B are owed");
    w_hold  = 0;
    be_hold = 0;
    wait_idle(5000);
    check(!writes_open, "no write burst open once every B is taken");

    check(at_back_end.segs[0].done && at_back_end.segs[0].resp == RespOkay,
          "a write at the back end finishes in a drain");
    check(!merged.segs[0].at_back_end || merged.segs[0].rmw_read_done,
          "read-modify-write read returns in a drain");
    check(merged.segs[0].resp == RespSlverr, "merged line without its LineWrite gets SLVERR");
    check(!behind_hazard.segs[0].at_back_end && behind_hazard.segs[0].resp == RespSlverr,
          "a write behind a hazard gets SLVERR without reaching the back end");
    check(read_behind.segs[0].done && read_behind.segs[0].resp == RespOkay,
          "a read behind a hazard is still served");
    check(refused_write.segs[0].resp == RespSlverr, "SLVERR from the back end ends a write");
    check(refused_rmw.segs[0].resp == RespSlverr && !refused_rmw.segs[0].rmw_read_done,
          "SLVERR from the back end ends a read-modify-write without a LineWrite");
    check(split_by_drain.segs[1].resp == RespSlverr && !split_by_drain.segs[1].at_back_end,
          "a line whose W data ends in a drain gets SLVERR");
    check(late.segs[0].resp == RespSlverr && !late.segs[0].at_back_end,
          "a burst with no W data before the drain gets SLVERR");
    check(drain_write_lines == 0, $sformatf("%0d write lines reached the back end in the drain",
                                            drain_write_lines));

    error_line.delete();
    want_drain  = 0;
    want_accept = 1;
    repeat (2) @(negedge clk);
    drain_seen = 0;
  endtask

  task automatic test_random(int bursts, bit with_reset);
    if (with_reset) phase = "random with reset";
    else phase = "random";
    default_knobs();
    r_ready_pct = 70;
    b_ready_pct = 70;
    line_req_ready_pct = 75;
    addr_gap_pct = 30;
    w_gap_pct = 20;
    be_lat_min = 1;
    be_lat_max = 25;
    be_slow_pct = 5;
    be_slow_lat = 150;
    wbuf_lat_max = 5;
    toggle_control = 1;
    error_line[20] = 1;
    error_line[45] = 1;
    for (int i = 0; i < bursts; i++) begin
      int id;
      id = pct(70) ? rand_range(0, 7) : rand_range(0, 255);
      random_burst(pct(50), id, pct(70) ? 0 : 64, pct(70) ? 64 : 16384 - 64, 3);
      if (with_reset && i == bursts / 2) begin
        // Lines at the back end when the reset hits
        toggle_control = 0;
        want_running = 1;
        want_locked = 0;
        want_accept = 1;
        for (int j = 0; j < 8; j++) send_read(j, line_addr(300 + j), 3, BusLog2, KindIncr);
        for (int waited = 0; waited < 5000 && be_list.size() < 2; waited++) @(negedge clk);
        pulse_reset(3, 1);
        toggle_control = 1;
      end
      if ((i % 64) == 63) begin
        while (ar_pending.size() > 32 || aw_pending.size() > 32) @(negedge clk);
      end
    end
    toggle_control = 0;
    @(negedge clk);
    want_running = 1;
    want_locked  = 0;
    want_accept  = 1;
    wait_idle(200000);
    error_line.delete();
  endtask

  initial begin
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    ar_order = 0;
    max_latency = 0;
    latency_samples = 0;
    cross_id_overtakes = 0;
    measure_window = 0;
    first_address_cycle = -1;
    last_response_cycle = 0;
    reset_request = 0;
    first_cycle_access = 0;
    reset_left = 4;
    drain_seen = 0;
    drain_since = 0;
    held_line = -1;
    drain_write_lines = 0;
    rd_counted = 0;
    wr_counted = 0;
    max_rd_counted = 0;
    max_wr_counted = 0;
    ar_accepted = 0;
    aw_accepted = 0;
    done_stalls = 0;
    both_takes = 0;
    count_takes = 0;
    ctl = '0;
    ctl.region_log2 = 6'(RegionLog2);
    default_knobs();

    phase = "power-on reset";

    // Power-on reset, asserted by an edge so the flops see it before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

    // An access in the first cycle after the power-on reset
    send_read(33, line_addr(7), 0, BusLog2, KindIncr);
    first_cycle_access = 1;
    while (!rst_n) @(negedge clk);
    wait_idle(200);

    test_latency();
    test_throughput();
    test_collisions();
    test_merge_stream();
    test_burst_sweep();
    test_capacity();
    test_limits();
    test_errors();
    test_accept_hold();
    test_held_line();
    test_drain();
    test_random(3000, 0);
    test_random(2000, 1);

    $display("%s build: read lines in flight max %0d, write lines max %0d, cross-ID overtakes %0d",
             ConfigName, max_be_reads, max_be_writes, cross_id_overtakes);
    $display("%s build: read lines counted max %0d, write lines counted max %0d", ConfigName,
             max_rd_counted, max_wr_counted);
    check(done_stalls == 0, $sformatf("finished lines held for %0d cycles", done_stalls));
    check(both_takes > 0, "a read-side line and a write or refusal taken in one cycle");
    $display("%s build: read-side line and write or refusal taken together in %0d cycles",
             ConfigName, both_takes);
    $display("%s build: %0d passed, %0d failed", ConfigName, passed, failed);
    passed_o = passed;
    failed_o = failed;
    done_o   = 1'b1;
  end

endmodule

// Both shipped builds in one simulation
module tb_ime_axi_slv;

  bit large_done;
  bit small_done;
  int large_passed;
  int large_failed;
  int small_passed;
  int small_failed;

  tb_axi_slv_bench #(
      .Cfg       (ime_pkg::CfgLarge),
      .host_req_t(ime_pkg::host512_req_t),
      .host_rsp_t(ime_pkg::host512_rsp_t),
      .ConfigName("large")
  ) u_large (
      .done_o  (large_done),
      .passed_o(large_passed),
      .failed_o(large_failed)
  );

  tb_axi_slv_bench #(
      .Cfg       (ime_pkg::CfgSmall),
      .host_req_t(ime_pkg::host128_req_t),
      .host_rsp_t(ime_pkg::host128_rsp_t),
      .ConfigName("small")
  ) u_small (
      .done_o  (small_done),
      .passed_o(small_passed),
      .failed_o(small_failed)
  );

  initial begin
    wait (large_done && small_done);
    $display("%0d passed, %0d failed", large_passed + small_passed, large_failed + small_failed);
    if (large_failed + small_failed != 0) $fatal(1, "ime_axi_slv test failed");
    $finish;
  end

endmodule
