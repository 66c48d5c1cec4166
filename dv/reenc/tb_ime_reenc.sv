// ime_reenc unit testbench with behavioral AES, GHASH, memory and line locks

package tb_reenc_crypto_pkg;
  import ime_tb_base_pkg::*;
  `include "ime_tb_crypto.svh"
endpackage

module tb_ime_reenc;
  import ime_pkg::*;
  import ime_tb_base_pkg::Cfg;
  import ime_tb_base_pkg::BuildName;
  import ime_tb_base_pkg::line_t;
  import ime_tb_base_pkg::tag_t;
  import tb_reenc_crypto_pkg::*;

  localparam int unsigned Pipes = Cfg.aes_pipes;
  localparam int unsigned Lines = LinesPerPage;
  localparam int unsigned AesLatency = 15;
  localparam int unsigned GhashLatency = 4 + 4 / Cfg.ghash_mults;
  localparam int unsigned WatchdogCycles = 40_000;
  localparam int unsigned SchedWindow = 256;
  // Low bits of the major that count re-encryptions
  localparam int unsigned CountBits = MajorWidth - GenerationWidth;
  // A page's share of the drain bound, which holds while the AES grants re-encryption at
  // least one cycle in four and memory answers within 128 cycles
`ifdef IME_TB_SMALL
  localparam int unsigned AllowanceCycles = 1536;
`else
  localparam int unsigned AllowanceCycles = 1024;
`endif
  localparam int unsigned AllowanceAesPercent = 25;
  localparam int unsigned AllowanceLatency = 128;

  `include "ime_bench_checks.svh"

  // DUT ports
  logic                               lock;
  logic                               meta_fail;
  logic                               stop;
  logic                               start_valid;
  logic                               start_ready;
  logic         [  BlockIdxWidth-1:0] start_block;
  ctr_block_t                         start_ctr;
  logic                               page_valid;
  logic         [  BlockIdxWidth-1:0] page;
  logic         [          Lines-1:0] held;
  logic                               lock_valid;
  logic         [PageOffsetWidth-1:0] lock_line;
  logic                               lock_free;
  logic                               moved_valid;
  logic         [  BlockIdxWidth-1:0] moved_page;
  logic         [     MajorWidth-1:0] moved_major;
  logic         [          Lines-1:0] moved;
  logic                               aes_req_valid;
  logic                               aes_req_ready;
  aes_req_t                           aes_req;
  logic         [          Pipes-1:0] aes_rsp_valid;
  aes_rsp_t     [          Pipes-1:0] aes_rsp;
  logic                               rd_req_valid;
  logic                               rd_req_ready;
  data_rd_req_t                       rd_req;
  logic                               rd_rsp_valid;
  data_rd_rsp_t                       rd_rsp;
  logic                               wr_req_valid;
  logic                               wr_req_ready;
  data_wr_req_t                       wr_req;
  logic                               wr_rsp_valid;
  data_wr_rsp_t                       wr_rsp;
  logic                               ghash_req_valid;
  logic                               ghash_req_ready;
  ghash_req_t                         ghash_req;
  logic                               ghash_rsp_valid;
  ghash_rsp_t                         ghash_rsp;
  logic                               done_valid;
  logic                               done_ready;
  logic         [  BlockIdxWidth-1:0] done_block;
  logic         [     MajorWidth-1:0] done_major;
  logic                               done_ok;
  logic                               gave_up;
  logic                               busy;
  fault_t                             fault;

  ime_reenc #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .lock_i           (lock),
      .meta_fail_i      (meta_fail),
      .stop_i           (stop),
      .start_valid_i    (start_valid),
      .start_ready_o    (start_ready),
      .start_block_i    (start_block),
      .start_ctr_i      (start_ctr),
      .page_valid_o     (page_valid),
      .page_o           (page),
      .held_o           (held),
      .lock_valid_o     (lock_valid),
      .lock_line_o      (lock_line),
      .lock_free_i      (lock_free),
      .moved_valid_o    (moved_valid),
      .moved_page_o     (moved_page),
      .moved_major_o    (moved_major),
      .moved_o          (moved),
      .aes_req_valid_o  (aes_req_valid),
      .aes_req_ready_i  (aes_req_ready),
      .aes_req_o        (aes_req),
      .aes_rsp_valid_i  (aes_rsp_valid),
      .aes_rsp_i        (aes_rsp),
      .rd_req_valid_o   (rd_req_valid),
      .rd_req_ready_i   (rd_req_ready),
      .rd_req_o         (rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_i         (rd_rsp),
      .wr_req_valid_o   (wr_req_valid),
      .wr_req_ready_i   (wr_req_ready),
      .wr_req_o         (wr_req),
      .wr_rsp_valid_i   (wr_rsp_valid),
      .wr_rsp_i         (wr_rsp),
      .ghash_req_valid_o(ghash_req_valid),
      .ghash_req_ready_i(ghash_req_ready),
      .ghash_req_o      (ghash_req),
      .ghash_rsp_valid_i(ghash_rsp_valid),
      .ghash_rsp_i      (ghash_rsp),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_block_o     (done_block),
      .done_major_o     (done_major),
      .done_ok_o        (done_ok),
      .gave_up_o        (gave_up),
      .busy_o           (busy),
      .fault_o          (fault)
  );

  // Knobs of the current phase
  int aes_percent = 100;
  int rd_percent = 100;
  int wr_percent = 100;
  int ghash_percent = 100;
  int lock_percent = 100;
  int done_percent = 100;
  int mem_latency_min = 100;
  int mem_latency_max = 100;
  int ghash_extra = 0;

  // Page image and the reference crypto
  ime_tb_crypto crypto;
  line_t plain[Lines];
  line_t mem_data[Lines];
  tag_t mem_user[Lines];
  bit mem_read_error[Lines];
  bit mem_write_error[Lines];
  // Faults of one read only, as on the bus, while memory keeps the good line
  bit bus_flip_once[Lines];
  bit bus_error_once[Lines];
  // Faults placed on the line of the page's n-th read, by read number, and the lines they hit
  typedef enum {
    OnReadFlip,
    OnReadError,
    OnReadBad
  } on_read_e;
  on_read_e on_read[int];
  int on_read_line[int];
  int reads_of[Lines];
  int writes_to[Lines];
  int lock_grants[Lines];
  bit busy_line[Lines];
  logic [BlockIdxWidth-1:0] cur_page;
  ctr_block_t cur_ctr;
  int aes_jobs = 0;
  int mem_reads = 0;
  int mem_writes = 0;
  int ghash_jobs = 0;
  logic [IvWidth-1:0] ivs_used[$];

  // Line locks: a busy line stands for an earlier host request that still needs it
  logic lock_roll;

  assign lock_free = !busy_line[lock_line] && lock_roll;

  always @(posedge clk) begin
    lock_roll <= ($urandom_range(99) < lock_percent);
    if (lock_valid && lock_free) begin
      lock_grants[lock_line]++;
      if (!held[lock_line]) check(1'b0, $sformatf("lock asked for line %0d not held", lock_line));
    end
  end

  // AES: Ctr5 blocks leave one pipeline on consecutive cycles after a fixed latency
  typedef struct {
    bit       valid;
    aes_rsp_t rsp;
  } sched_t;

  sched_t aes_sched[SchedWindow][Pipes];

  always @(posedge clk) begin
    aes_req_ready <= ($urandom_range(99) < aes_percent);
    for (int p = 0; p < Pipes; p++) begin
      aes_rsp_valid[p] <= aes_sched[cycle%SchedWindow][p].valid;
      aes_rsp[p] <= aes_sched[cycle%SchedWindow][p].rsp;
      aes_sched[cycle%SchedWindow][p].valid = 1'b0;
    end
    if (rst_n && aes_req_valid && aes_req_ready) begin
      iv_t iv;
      int  pipe;
      iv = iv_t'(aes_req.msg[IvWidth-1:0]);
      check(aes_req.kind == AesCtr5 && aes_req.key == KeyData,
            "pad request is Ctr5 under the data key");
      ivs_used.push_back(iv);
      aes_jobs++;
      pipe = -1;
      for (int p = 0; p < Pipes && pipe < 0; p++) begin
        bit free_pipe;
        free_pipe = 1'b1;
        for (int i = 0; i < 5; i++) begin
          if (aes_sched[(cycle+AesLatency+i)%SchedWindow][p].valid) free_pipe = 1'b0;
        end
        if (free_pipe) pipe = p;
      end
      if (pipe < 0) begin
        check(1'b0, "AES model has no free pipeline, ready must have been low");
      end else begin
        for (int i = 0; i < 5; i++) begin
          aes_rsp_t rsp;
          rsp.kind = AesCtr5;
          rsp.tag = aes_req.tag;
          rsp.index = 3'(i);
          rsp.block = crypto.data_aes.encrypt(ime_tb_crypto::counter_block(iv, i + 1));
          aes_sched[(cycle+AesLatency+i)%SchedWindow][pipe] = '{valid: 1'b1, rsp: rsp};
        end
      end
    end
    // One job a cycle, and only while a pipeline is free for the five cycles it would take
    begin
      bit any_free;
      any_free = 1'b0;
      for (int p = 0; p < Pipes; p++) begin
        bit free_pipe;
        free_pipe = 1'b1;
        for (int i = 0; i < 5; i++) begin
          if (aes_sched[(cycle+1+AesLatency+i)%SchedWindow][p].valid) free_pipe = 1'b0;
        end
        if (free_pipe) any_free = 1'b1;
      end
      if (!any_free) aes_req_ready <= 1'b0;
    end
  end

  // GHASH answers in request order
  typedef struct {
    int         due;
    ghash_rsp_t rsp;
  } ghash_job_t;

  ghash_job_t ghash_queue[$];

  always @(posedge clk) begin
    ghash_req_ready <= ($urandom_range(99) < ghash_percent);
    ghash_rsp_valid <= 1'b0;
    if (ghash_queue.size() != 0 && ghash_queue[0].due <= cycle) begin
      ghash_rsp_valid <= 1'b1;
      ghash_rsp <= ghash_queue[0].rsp;
      void'(ghash_queue.pop_front());
    end
    if (rst_n && ghash_req_valid && ghash_req_ready) begin
      ghash_job_t job;
      logic [127:0] full;
      full = crypto.ghash(ghash_req.cipher) ^ ghash_req.mask;
      job.due = cycle + int'(GhashLatency) + ghash_extra;
      job.rsp.tag = ghash_req.tag;
      job.rsp.tag_value = mac_entry(full);
      job.rsp.match = ghash_req.check && (mac_entry(full) == ghash_req.expected);
      ghash_queue.push_back(job);
      ghash_jobs++;
    end
  end

  // Memory, reads answered out of order, writes take effect at their handshake
  typedef struct {
    int         due;
    logic [7:0] tag;
    int         line;
  } mem_job_t;

  mem_job_t read_jobs [$];
  mem_job_t write_jobs[$];

  function automatic int pick_due(ref mem_job_t jobs[$]);
    int best = -1;
    for (int i = 0; i < jobs.size(); i++) begin
      if (jobs[i].due <= cycle && (best < 0 || jobs[i].due < jobs[best].due)) best = i;
    end
    return best;
  endfunction

  always @(posedge clk) begin
    int r;
    int w;
    rd_req_ready <= ($urandom_range(99) < rd_percent);
    wr_req_ready <= ($urandom_range(99) < wr_percent);
    rd_rsp_valid <= 1'b0;
    wr_rsp_valid <= 1'b0;
    r = pick_due(read_jobs);
    if (r >= 0) begin
      int j;
      j = read_jobs[r].line;
      rd_rsp_valid <= 1'b1;
      rd_rsp.tag   <= read_jobs[r].tag;
      rd_rsp.data  <= mem_data[j];
      rd_rsp.user  <= mem_user[j] ^ tag_t'(bus_flip_once[j]);
      rd_rsp.error <= mem_read_error[j] || bus_error_once[j];
      bus_flip_once[j]  = 1'b0;
      bus_error_once[j] = 1'b0;
      read_jobs.delete(r);
    end
    w = pick_due(write_jobs);
    if (w >= 0) begin
      wr_rsp_valid <= 1'b1;
      wr_rsp.tag   <= write_jobs[w].tag;
      wr_rsp.error <= mem_write_error[write_jobs[w].line];
      write_jobs.delete(w);
    end
    if (rst_n && rd_req_valid && rd_req_ready) begin
      check(rd_req.line[LineIdxWidth-1:6] == cur_page, "read inside the page");
      read_jobs.push_back('{due: cycle + $urandom_range(mem_latency_max, mem_latency_min),
                          tag: rd_req.tag, line: int'(rd_req.line[5:0])});
      if (on_read.exists(mem_reads)) begin
        int j;
        j = int'(rd_req.line[5:0]);
        on_read_line[mem_reads] = j;
        case (on_read[mem_reads])
          OnReadFlip:  bus_flip_once[j] = 1'b1;
          OnReadError: bus_error_once[j] = 1'b1;
          default:     mem_user[j][5] = !mem_user[j][5];
        endcase
      end
      reads_of[int'(rd_req.line[5:0])]++;
      mem_reads++;
    end
    if (rst_n && wr_req_valid && wr_req_ready) begin
      int j;
      j = int'(wr_req.line[5:0]);
      check(wr_req.line[LineIdxWidth-1:6] == cur_page, "write inside the page");
      check(lock_grants[j] == 1, $sformatf(
            "line %0d written with %0d lock grants", j, lock_grants[j]));
      mem_data[j] = wr_req.data;
      mem_user[j] = wr_req.user;
      writes_to[j]++;
      write_jobs.push_back('{due: cycle + $urandom_range(mem_latency_max, mem_latency_min),
                           tag: wr_req.tag, line: j});
      mem_writes++;
    end
  end

  // A line no longer held must read back under the counter its moved bit names
  logic [Lines-1:0] held_seen;

  function automatic void check_line(int j, string when);
    iv_t   iv;
    line_t got;
    tag_t  user;
    iv.line = {cur_page, 6'(j)};
    if (moved[j]) begin
      iv.major = cur_ctr.major + 1'b1;
      iv.minor = '0;
    end else begin
      iv.major = cur_ctr.major;
      iv.minor = cur_ctr.minor[j];
    end
    crypto.decrypt_line(mem_data[j], iv, got, user);
    check(got == plain[j] && user == mem_user[j], $sformatf(
          "%s: line %0d reads back under its %s counter", when, j, moved[j] ? "new" : "old"));
  endfunction

  always @(posedge clk) begin
    if (rst_n && page_valid) begin
      if (page != cur_page) check(1'b0, "page output names the page");
      for (int j = 0; j < Lines; j++) begin
        if (held_seen[j] && !held[j]) check_line(j, "released");
        if (moved[j] && held[j]) check(1'b0, $sformatf("line %0d moved and still held", j));
      end
    end
    held_seen <= held;
  end

  // Lines whose tag check failed at a GHASH answer and whose re-read has not gone to memory
  bit reread_due[Lines];
  int rereads_due_max;

  always @(posedge clk) begin
    int due;
    if (rst_n && ghash_rsp_valid && !ghash_rsp.tag[PageOffsetWidth] && !ghash_rsp.match) begin
      reread_due[int'(ghash_rsp.tag[PageOffsetWidth-1:0])] = 1'b1;
    end
    if (rst_n && rd_req_valid && rd_req_ready) reread_due[int'(rd_req.line[5:0])] = 1'b0;
    due = 0;
    for (int j = 0; j < Lines; j++) due += int'(reread_due[j]);
    if (due > rereads_due_max) rereads_due_max = due;
  end

  // A line failing at the output stage with an error flag and another at its GHASH answer,
  // both in one cycle
  int fails_together;

  always @(posedge clk) begin
    if (rst_n && u_dut.out_fail && u_dut.answer_fail) fails_together++;
  end

  // Faults
  fault_t faults[$];

  always @(posedge clk) begin
    if (rst_n && fault.kind != FaultNone) faults.push_back(fault);
  end

  // Page set-up, major with room unless told otherwise
  task automatic build_page(logic [BlockIdxWidth-1:0] block, logic [MajorWidth-1:0] major);
    int top;
    cur_page = block;
    cur_ctr = '0;
    cur_ctr.major = major;
    top = $urandom_range(Lines - 1);
    for (int j = 0; j < Lines; j++) begin
      iv_t iv;
      cur_ctr.minor[j] = 7'($urandom_range((1 << Cfg.minor_width) - 1));
      if (j == top) cur_ctr.minor[j] = 7'((1 << Cfg.minor_width) - 1);
      plain[j] = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      iv = '{line: {block, 6'(j)}, major: major, minor: cur_ctr.minor[j]};
      crypto.encrypt_line(plain[j], iv, mem_data[j], mem_user[j]);
      mem_read_error[j] = 1'b0;
      mem_write_error[j] = 1'b0;
      bus_flip_once[j] = 1'b0;
      bus_error_once[j] = 1'b0;
      reads_of[j] = 0;
      writes_to[j] = 0;
      reread_due[j] = 1'b0;
      lock_grants[j] = 0;
    end
    faults.delete();
    ivs_used.delete();
    on_read.delete();
    on_read_line.delete();
    rereads_due_max = 0;
    fails_together  = 0;
  endtask

  function automatic logic [MajorWidth-1:0] random_major();
    logic [MajorWidth-1:0] major;
    major = {16'($urandom_range(1, 200)), 33'({$urandom, $urandom})};
    if (major[CountBits-1:0] == '1) major[0] = 1'b0;
    return major;
  endfunction

  task automatic hand_off(output int start_cycle);
    @(negedge clk);
    start_valid = 1'b1;
    start_block = cur_page;
    start_ctr   = cur_ctr;
    do @(posedge clk); while (!start_ready);
    start_cycle = cycle;
    @(negedge clk);
    start_valid = 1'b0;
  endtask

  task automatic wait_done(output int done_cycle, output bit ok);
    int limit = cycle + WatchdogCycles;
    while (!(done_valid && done_ready) && cycle < limit) @(posedge clk);
    done_cycle = cycle;
    ok = done_ok;
    check(cycle < limit, "page finishes before the watchdog");
    check(done_block == cur_page, "completion names the page");
    check(done_major == cur_ctr.major + 1'b1, "completion carries major+1");
    @(negedge clk);
  endtask

  always @(posedge clk) done_ready <= ($urandom_range(99) < done_percent);

  // Every line moved exactly once, under (major+1, 0), with its plaintext
  task automatic check_moved_page(string name);
    check(moved == '1, {name, ": every line moved"});
    for (int j = 0; j < Lines; j++) begin
      check(writes_to[j] == 1, $sformatf("%s: line %0d written once", name, j));
      check_line(j, name);
    end
    check(aes_jobs == 2 * Lines, $sformatf("%s: %0d pad jobs for 64 lines", name, aes_jobs));
    check(mem_reads == Lines && mem_writes == Lines, {name, ": one read and one write a line"});
    check(ghash_jobs == 2 * Lines, {name, ": two GHASH passes a line"});
    check(faults.size() == 0, {name, ": no fault"});
    check(held == '0 && !page_valid, {name, ": no line held after completion"});
  endtask

  function automatic void clear_counts();
    aes_jobs   = 0;
    mem_reads  = 0;
    mem_writes = 0;
    ghash_jobs = 0;
  endfunction

  function automatic void set_knobs(int aes, int rd, int wr, int gh, int lk, int lat_min,
                                    int lat_max);
    aes_percent = aes;
    rd_percent = rd;
    wr_percent = wr;
    ghash_percent = gh;
    lock_percent = lk;
    mem_latency_min = lat_min;
    mem_latency_max = lat_max;
  endfunction

  // Every page is timed from its hand-off to its completion. Rounds inside the allowance's
  // conditions must meet it, the others are only reported.
  function automatic void check_allowance(string name, int cycles);
    if (aes_percent >= AllowanceAesPercent && mem_latency_max <= AllowanceLatency) begin
      check(cycles <= AllowanceCycles, $sformatf(
            "%s: %0d cycles, over the drain allowance of %0d", name, cycles, AllowanceCycles));
    end else begin
      $display("NOTE %s %s: %0d cycles with AES %0d %% and memory up to %0d cycles, outside %s",
               BuildName, name, cycles, aes_percent, mem_latency_max,
               "the allowance's conditions and not checked");
    end
  endfunction

  // A page with every neighbour at full rate and a 100-cycle memory, timed
  task automatic test_full_rate();
    int t0, t1;
    bit ok;
    set_knobs(100, 100, 100, 100, 100, 100, 100);
    done_percent = 100;
    build_page(34'h1_2345, random_major());
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    check(ok, "full rate: page committed");
    check_moved_page("full rate");
    check_allowance("full rate", t1 - t0);
    $display("MEASURED %s re-encryption at full rate, 100-cycle memory: %0d cycles", BuildName,
             t1 - t0);
  endtask

  // Backpressure everywhere, memory latency up to 128 cycles, busy lines released late. The
  // last round holds the AES at the drain's share of one grant in four.
  task automatic test_backpressure(int seed_round);
    int t0, t1;
    bit ok;
    set_knobs(seed_round < 3 ? 30 + seed_round * 10 : AllowanceAesPercent, 60, 50, 70, 40, 20, 128);
    done_percent = 30;
    build_page(34'(seed_round * 977 + 5), random_major());
    clear_counts();
    for (int j = 0; j < Lines; j++) busy_line[j] = ($urandom_range(3) == 0);
    fork
      begin
        repeat (300) @(posedge clk);
        for (int j = 0; j < Lines; j++) begin
          busy_line[j] = 1'b0;
          repeat ($urandom_range(4)) @(posedge clk);
        end
      end
    join_none
    hand_off(t0);
    wait_done(t1, ok);
    check(ok, "backpressure: page committed");
    check_moved_page($sformatf("backpressure %0d", seed_round));
    check_allowance($sformatf("backpressure %0d", seed_round), t1 - t0);
    $display("MEASURED %s re-encryption with backpressure round %0d: %0d cycles", BuildName,
             seed_round, t1 - t0);
  endtask

  // The AES share the drain allows, one job in four cycles, and 128-cycle memory
  task automatic test_drain_share();
    int t0, t1;
    bit ok;
    set_knobs(25, 100, 100, 100, 100, 128, 128);
    done_percent = 100;
    build_page(34'h3_0003, random_major());
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    check(ok, "drain share: page committed");
    check_moved_page("drain share");
    check_allowance("drain share", t1 - t0);
    $display(
        "MEASURED %s re-encryption with a quarter of the AES grants, 128-cycle memory: %0d cycles",
        BuildName, t1 - t0);
  endtask

  // Below the drain's AES share and with memory slower than the bound assumes, reported only
  task automatic test_outside_share();
    int t0, t1;
    bit ok;
    set_knobs(12, 100, 100, 100, 100, 100, 160);
    done_percent = 100;
    build_page(34'h3_1313, random_major());
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    check(ok, "outside share: page committed");
    check_moved_page("outside share");
    check_allowance("outside share", t1 - t0);
  endtask

  // A line whose tag fails: fault, no write of it, nothing committed
  task automatic test_tag_fault(bit read_error);
    int t0, t1;
    int bad;
    bit ok;
    string name;
    name = read_error ? "read error" : "tag fault";
    set_knobs(80, 80, 80, 80, 90, 40, 110);
    done_percent = 100;
    build_page(34'h4_0000 + 34'(read_error), random_major());
    bad = $urandom_range(Lines - 1);
    if (read_error) mem_read_error[bad] = 1'b1;
    else begin
      int bit_index;
      bit_index = $urandom_range(63);
      mem_user[bad][bit_index] = !mem_user[bad][bit_index];
    end
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    check_given_up(name, ok, bad, bad);
  endtask

  // A page given up at its bad line, with the first failed line reported
  task automatic check_given_up(string name, bit ok, int bad, int first);
    check(!ok, {name, ": page not committed"});
    check(gave_up, {name, ": give-up flag raised"});
    check(writes_to[bad] == 0, {name, ": failing line not written"});
    check(reads_of[bad] == 2, $sformatf(
          "%s: bad line read %0d times, once more after its failure", name, reads_of[bad]));
    check(
        faults.size() == 1 && faults[0].kind == FaultDataTag &&
          faults[0].index == {cur_page, 6'(first)},
        {name, ": one data-tag fault naming the first failed line"});
    check(held == '0 && !page_valid, {name, ": locks released"});
    check(read_jobs.size() == 0 && write_jobs.size() == 0, {name, ": nothing left in memory"});
    for (int j = 0; j < Lines; j++) begin
      if (j != bad) check_line(j, name);
    end
  endtask

  // A major whose count bits are all set would carry into the generation
  task automatic test_counter_end();
    int t0, t1;
    bit ok;
    logic [MajorWidth-1:0] major;
    set_knobs(100, 100, 100, 100, 100, 100, 100);
    major = random_major();
    major[CountBits-1:0] = '1;
    build_page(34'h5_0505, major);
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    repeat (4) @(posedge clk);
    check(!ok, "counter end: not committed");
    check(aes_jobs == 0 && mem_reads == 0 && mem_writes == 0 && lock_grants.sum() == 0,
          "counter end: no lock, pad, read or write");
    check(
        faults.size() == 1 && faults[0].kind == FaultCounter &&
          faults[0].index == LineIdxWidth'(cur_page),
        "counter end: one counter fault naming the block");
    check(t1 - t0 < 8, "counter end: refused at once");
  endtask

  // A page handed over under lock is given up with nothing read or written
  task automatic test_lock_at_hand_off();
    int t0, t1;
    bit ok;
    set_knobs(100, 100, 100, 100, 100, 100, 100);
    done_percent = 100;
    build_page(34'h6_0006, random_major());
    clear_counts();
    @(negedge clk);
    lock = 1'b1;
    hand_off(t0);
    wait_done(t1, ok);
    repeat (4) @(posedge clk);
    check(!ok, "lock at hand-off: not committed");
    check(aes_jobs == 0 && mem_reads == 0 && mem_writes == 0 && lock_grants.sum() == 0,
          "lock at hand-off: no lock, pad, read or write");
    check(faults.size() == 0, "lock at hand-off: no fault of its own");
    check(t1 - t0 < 8, "lock at hand-off: given up at once");
    @(negedge clk);
    lock = 1'b0;
  endtask

  // The region locks from elsewhere at a point of the page. The page goes on, moves every
  // line once under (major+1, 0) and is committed, so recovery finds one major for the page.
  // Points: 0 before any write, 1 with writes in flight, 2 at the last move write, 3 once the
  // page waits for its completion to be taken.
  task automatic test_lock_point(int point);
    int t0, t1;
    bit ok;
    string name;
    name = $sformatf("lock at point %0d", point);
    set_knobs(60, 80, 80, 80, 80, 60, 120);
    done_percent = (point == 3) ? 0 : 100;
    build_page(34'h6_0060 + 34'(point), random_major());
    clear_counts();
    hand_off(t0);
    case (point)
      0: repeat (2) @(posedge clk);
      1: while (!(mem_writes >= 20 && write_jobs.size() != 0)) @(posedge clk);
      2: while (mem_writes < Lines) @(posedge clk);
      default: while (!done_valid) @(posedge clk);
    endcase
    @(negedge clk);
    lock = 1'b1;
    if (point == 0) check(mem_writes == 0, {name, ": no write before the lock"});
    if (point == 3) begin
      repeat (20) @(posedge clk);
      check(done_valid && done_ok, {name, ": completion kept under lock"});
      done_percent = 100;
    end
    wait_done(t1, ok);
    check(ok, {name, ": page committed"});
    check_moved_page(name);
    check(read_jobs.size() == 0 && write_jobs.size() == 0, {name, ": nothing left in memory"});
    check_ivs(name);
    @(negedge clk);
    lock = 1'b0;
  endtask

  // A line whose read fails once on the bus, by a flipped tag bit or an error response, is
  // read again and moved. The lock that the fault raises does not stop the page.
  task automatic test_bus_fault(bit read_error);
    int t0, t1;
    int bad;
    bit ok;
    string name;
    name = read_error ? "bus error" : "bus flip";
    // The error hits the last line at the drain's AES share, the worst case for the allowance
    if (read_error) set_knobs(AllowanceAesPercent, 100, 100, 100, 100, 128, 128);
    else set_knobs(100, 100, 100, 100, 100, 100, 128);
    done_percent = 100;
    build_page(34'h6_1000 + 34'(read_error), random_major());
    bad = (read_error ? Lines - 1 : $urandom_range(Lines - 1));
    if (read_error) bus_error_once[bad] = 1'b1;
    else bus_flip_once[bad] = 1'b1;
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    check(ok, {name, ": page committed"});
    check(
        faults.size() == 1 && faults[0].kind == FaultDataTag &&
          faults[0].index == {cur_page, 6'(bad)},
        {name, ": one data-tag fault naming the line"});
    faults.delete();
    // The failed read and, for a tag that failed its check, its two GHASH passes
    mem_reads--;
    if (!read_error) ghash_jobs -= 2;
    check(reads_of[bad] == 2, {name, ": failing line read once more"});
    check_moved_page(name);
    check_allowance(name, t1 - t0);
    check_ivs(name);
    $display("MEASURED %s re-encryption with a %s on line %0d read once more: %0d cycles",
             BuildName, name, bad, t1 - t0);
  endtask

  // Lines whose reads fail once on the bus each get their own re-read, and the page is
  // committed. Only the first failed check is reported.
  task automatic check_rereads(string name, int bad[$], int flips, bit ok);
    int first_bad;
    check(ok, {name, ": page committed"});
    first_bad = -1;
    foreach (bad[i]) begin
      check(
          reads_of[bad[i]] == 2, $sformatf(
          "%s: line %0d read %0d times, once more after its failure", name, bad[i], reads_of[bad[i]]
          ));
      if (faults.size() != 0 && faults[0].index == {cur_page, 6'(bad[i])}) first_bad = bad[i];
    end
    check(faults.size() == 1 && faults[0].kind == FaultDataTag && first_bad >= 0, {
          name, ": one data-tag fault naming one of the failed lines"});
    faults.delete();
    mem_reads -= bad.size();
    ghash_jobs -= 2 * flips;
    check_moved_page(name);
    check_ivs(name);
  endtask

  // One bus event over two consecutive lines, by flipped tag bits or error responses
  task automatic test_bus_fault_pair(bit read_error);
    int t0, t1;
    int bad[$];
    bit ok;
    string name;
    name = read_error ? "bus errors on two lines" : "bus flips on two lines";
    set_knobs(100, 100, 100, 100, 100, 80, 120);
    done_percent = 100;
    build_page(34'h6_1100 + 34'(read_error), random_major());
    bad[0] = $urandom_range(8, 55);
    bad[1] = bad[0] + 1;
    foreach (bad[i]) begin
      if (read_error) bus_error_once[bad[i]] = 1'b1;
      else bus_flip_once[bad[i]] = 1'b1;
    end
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    check_rereads(name, bad, read_error ? 0 : 2, ok);
    check_allowance(name, t1 - t0);
    $display("MEASURED %s re-encryption with %s: %0d cycles", BuildName, name, t1 - t0);
  endtask

  // Every line of the page fails once at the drain's AES share, timed against the allowance
  task automatic test_bus_fault_every_line(bit read_error);
    int t0, t1;
    int bad[$];
    bit ok;
    string name;
    name = read_error ? "bus errors on every line" : "bus flips on every line";
    set_knobs(AllowanceAesPercent, 100, 100, 100, 100, 128, 128);
    done_percent = 100;
    build_page(34'h6_1400 + 34'(read_error), random_major());
    for (int j = 0; j < Lines; j++) begin
      if (read_error) bus_error_once[j] = 1'b1;
      else bus_flip_once[j] = 1'b1;
      bad.push_back(j);
    end
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    check_rereads(name, bad, read_error ? 0 : Lines, ok);
    check_allowance(name, t1 - t0);
    $display("MEASURED %s re-encryption with %s: %0d cycles", BuildName, name, t1 - t0);
  endtask

  // An error-flagged read fails at the output stage in the cycle that another line's tag
  // fails at its GHASH answer. The distance between the two lines' reads and the GHASH delay
  // are stepped until that cycle is seen, and every page must be committed.
  task automatic test_two_fails_one_cycle();
    int t0, t1;
    int bad[$];
    int runs;
    bit ok;
    string name;
    runs = 0;
    for (int extra = 0; extra < 16 && fails_together == 0; extra++) begin
      for (int gap = 1; gap <= 4 && fails_together == 0; gap++) begin
        name =
            $sformatf("tag and error failures %0d reads apart, GHASH %0d cycles later", gap, extra);
        set_knobs(100, 100, 100, 100, 100, 100, 100);
        ghash_extra  = extra;
        done_percent = 100;
        build_page(34'h6_1200 + 34'(runs), random_major());
        on_read[10] = OnReadFlip;
        on_read[10+gap] = OnReadError;
        clear_counts();
        hand_off(t0);
        wait_done(t1, ok);
        bad.delete();
        bad.push_back(on_read_line[10]);
        bad.push_back(on_read_line[10+gap]);
        check_rereads(name, bad, 1, ok);
        runs++;
      end
    end
    ghash_extra = 0;
    check(fails_together != 0, $sformatf("two failures in one cycle reached in %0d pages", runs));
    $display("NOTE %s two failures in one cycle reached after %0d pages", BuildName, runs);
  endtask

  // A line that memory holds bad fails its re-read as well and gives the page up, also after
  // the first line read took its own re-read
  task automatic test_bad_after_bus_fault();
    int t0, t1;
    int flip, bad;
    bit ok;
    string name;
    name = "bad line after a bus fault";
    set_knobs(100, 100, 100, 100, 100, 100, 100);
    done_percent = 100;
    build_page(34'h4_1000, random_major());
    on_read[0]  = OnReadFlip;
    on_read[20] = OnReadBad;
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    flip = on_read_line[0];
    bad  = on_read_line[20];
    check(reads_of[flip] == 2, $sformatf(
          "%s: line of the bus fault read %0d times", name, reads_of[flip]));
    check_given_up(name, ok, bad, flip);
  endtask

  // Distinct random lines of the page, each flipped on its first read only
  task automatic flip_random_lines(int count, ref int lines[$]);
    while (lines.size() < count) begin
      int j;
      j = $urandom_range(Lines - 1);
      if (!bus_flip_once[j]) begin
        bus_flip_once[j] = 1'b1;
        lines.push_back(j);
      end
    end
  endtask

  // Many lines fail once while the read port stalls, so their re-reads wait together
  task automatic test_rereads_stalled();
    int t0, t1;
    int bad[$];
    int want;
    bit ok;
    string name;
    name = "many bus flips with the read port stalled";
    // Memory answers after every first read has gone out, on the small build too
    set_knobs(100, 100, 100, 100, 100, 800, 900);
    done_percent = 100;
    build_page(34'h6_1300, random_major());
    want = 16;
    flip_random_lines(want, bad);
    bad.sort();
    clear_counts();
    fork
      begin
        while (faults.size() == 0) @(posedge clk);
        rd_percent = 0;
        repeat (1500) @(posedge clk);
        rd_percent = 100;
      end
    join_none
    hand_off(t0);
    wait_done(t1, ok);
    check_rereads(name, bad, want, ok);
    check(rereads_due_max >= want / 2, $sformatf(
          "%s: %0d re-reads waited at once", name, rereads_due_max));
    $display("NOTE %s %s: %0d cycles, at most %0d failed lines waited for their re-read at once",
             BuildName, name, t1 - t0, rereads_due_max);
  endtask

  // A failed counter-block or node check in mid-page: nothing is committed any more, so the
  // page stops at once and only a write already offered follows
  task automatic test_meta_fail_midway();
    int t0, t1;
    int writes_at_fail;
    bit ok;
    set_knobs(60, 80, 80, 80, 80, 60, 120);
    done_percent = 100;
    build_page(34'h6_3000, random_major());
    clear_counts();
    hand_off(t0);
    repeat (150) @(posedge clk);
    @(negedge clk);
    lock = 1'b1;
    meta_fail = 1'b1;
    writes_at_fail = mem_writes;
    wait_done(t1, ok);
    check(!ok, "meta fail: page not committed");
    check(read_jobs.size() == 0 && write_jobs.size() == 0, "meta fail: nothing left in memory");
    check(faults.size() == 0, "meta fail: no fault of its own");
    check(mem_writes <= writes_at_fail + 1, "meta fail: at most the write already offered follows");
    for (int j = 0; j < Lines; j++) if (writes_to[j] == 1 || moved[j]) check_line(j, "meta fail");
    @(negedge clk);
    lock = 1'b0;
    meta_fail = 1'b0;
  endtask

  // Reset in mid-page clears the page, its locks and its moved lines
  task automatic test_reset_midway();
    int t0;
    set_knobs(60, 80, 80, 80, 80, 60, 120);
    done_percent = 100;
    build_page(34'h6_2000, random_major());
    clear_counts();
    hand_off(t0);
    repeat (150) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(!busy && held == '0 && !moved_valid && !done_valid && !lock_valid, $sformatf(
          "reset: no page, lock or moved line (%0d %h %0d %0d %0d)",
          busy,
          held,
          moved_valid,
          done_valid,
          lock_valid
          ));
    read_jobs.delete();
    write_jobs.delete();
    ghash_queue.delete();
    for (int c = 0; c < SchedWindow; c++) begin
      for (int p = 0; p < Pipes; p++) aes_sched[c][p].valid = 1'b0;
    end
    repeat (2) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // A write error is reported without stopping the page
  task automatic test_write_error();
    int t0, t1;
    int bad;
    bit ok;
    set_knobs(100, 100, 100, 100, 100, 50, 100);
    build_page(34'h7_0707, random_major());
    bad = $urandom_range(Lines - 1);
    mem_write_error[bad] = 1'b1;
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    check(ok, "write error: page committed");
    check_allowance("write error", t1 - t0);
    check(
        faults.size() == 1 && faults[0].kind == FaultMemError &&
          faults[0].index == {cur_page, 6'(bad)},
        "write error: one memory-error report");
  endtask

  // No new page while stopped, two pages back to back after
  task automatic test_stop_then_two();
    int t0, t1;
    bit ok;
    set_knobs(90, 90, 90, 90, 90, 30, 100);
    done_percent = 50;
    stop = 1'b1;
    build_page(34'h8_0000, random_major());
    @(negedge clk);
    start_valid = 1'b1;
    start_block = cur_page;
    start_ctr   = cur_ctr;
    repeat (20) begin
      @(posedge clk);
      check(!start_ready && !busy, "stop: no page taken");
    end
    @(negedge clk);
    start_valid = 1'b0;
    stop = 1'b0;
    for (int k = 0; k < 2; k++) begin
      build_page(34'h8_0000 + 34'(k), random_major());
      clear_counts();
      hand_off(t0);
      wait_done(t1, ok);
      check(ok, $sformatf("back to back %0d: committed", k));
      check_moved_page($sformatf("back to back %0d", k));
      check_allowance($sformatf("back to back %0d", k), t1 - t0);
      check(moved_valid && moved_page == cur_page && moved_major == cur_ctr.major,
            "moved bitmap kept after completion");
    end
  endtask

  // The give-up flag stays clear for lines that pass their re-read, rises with a given-up
  // page, holds across the next page and clears only at reset
  task automatic test_give_up_flag();
    int t0, t1;
    int bad[$];
    bit ok;
    string name;
    check(!gave_up, "give-up flag: clear after reset and pages without a give-up");

    name = "give-up flag, lines that pass their re-read";
    set_knobs(100, 100, 100, 100, 100, 100, 120);
    done_percent = 100;
    build_page(34'h9_0000, random_major());
    flip_random_lines(3, bad);
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    check_rereads(name, bad, bad.size(), ok);
    check(!gave_up, {name, ": flag clear"});

    name = "give-up flag, bad line";
    build_page(34'h9_0001, random_major());
    on_read[12] = OnReadBad;
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    check_given_up(name, ok, on_read_line[12], on_read_line[12]);

    name = "give-up flag, next page";
    build_page(34'h9_0002, random_major());
    clear_counts();
    hand_off(t0);
    wait_done(t1, ok);
    check(ok, {name, ": committed"});
    check_moved_page(name);
    check(gave_up, {name, ": flag held"});

    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(!gave_up, "give-up flag: cleared by reset");
    repeat (2) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // No IV under the data key is used for two different (line, counter) contents
  function automatic void check_ivs(string name);
    int seen[logic [IvWidth-1:0]];
    foreach (ivs_used[i]) seen[ivs_used[i]]++;
    foreach (seen[iv]) check(seen[iv] == 1, $sformatf("%s: IV %h asked once", name, iv));
  endfunction

  initial begin
    logic [255:0] data_key;
    logic [255:0] tree_key;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    data_key = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    tree_key = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    crypto = new(data_key, tree_key);
    lock = 1'b0;
    meta_fail = 1'b0;
    stop = 1'b0;
    start_valid = 1'b0;
    start_block = '0;
    start_ctr = '0;
    for (int j = 0; j < Lines; j++) busy_line[j] = 1'b0;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    test_full_rate();
    check_ivs("full rate");
    for (int k = 0; k < 4; k++) begin
      test_backpressure(k);
      check_ivs($sformatf("backpressure %0d", k));
    end
    test_drain_share();
    test_outside_share();
    check_ivs("outside share");
    test_tag_fault(1'b0);
    test_tag_fault(1'b1);
    test_counter_end();
    test_lock_at_hand_off();
    for (int point = 0; point < 4; point++) test_lock_point(point);
    test_bus_fault(1'b0);
    test_bus_fault(1'b1);
    test_bus_fault_pair(1'b0);
    test_bus_fault_pair(1'b1);
    test_bus_fault_every_line(1'b0);
    test_bus_fault_every_line(1'b1);
    test_two_fails_one_cycle();
    test_bad_after_bus_fault();
    test_rereads_stalled();
    test_meta_fail_midway();
    test_reset_midway();
    test_write_error();
    test_stop_then_two();
    test_give_up_flag();

    $display("%s: %0d passed, %0d failed", BuildName, passed, failed);
    if (failed != 0) $fatal(1, "ime_reenc tests failed");
    $finish;
  end

  initial begin
    #(2 * 400_000);
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
