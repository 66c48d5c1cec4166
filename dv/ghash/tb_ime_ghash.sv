// ime_ghash unit testbench, expected tags from the crypto reference

module tb_ime_ghash;
  import ime_pkg::*;

`ifdef IME_TB_SMALL
  localparam ime_cfg_t Cfg = CfgSmall;
  localparam string BuildName = "small";
`else
  localparam ime_cfg_t Cfg = CfgLarge;
  localparam string BuildName = "large";
`endif

  localparam int unsigned Beats = 4 / Cfg.ghash_mults;
  localparam int unsigned Latency = 3 + Beats;
  // A read line is answered this many cycles after its last beat
  localparam int unsigned ReadLatency = 4;
  localparam int unsigned ReadSlots = Cfg.rd_outstanding + Cfg.wr_outstanding;
  localparam int unsigned BeatBits = LineWidth / Beats;
  localparam int unsigned Keys = 2;
  localparam int unsigned Lines = 64;
  localparam int unsigned Ports = 3;
  localparam int unsigned Powers = 6;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned PortRead = 0;
  localparam int unsigned PortWrite = 1;
  localparam int unsigned PortRecover = 2;
  localparam string PortName[Ports] = '{"read", "write", "recover"};

  // Vectors per key
  logic [LineWidth-1:0] vec_cipher[Keys*Lines];
  logic [3:0][BlockWidth-1:0] vec_blocks[Keys*Lines];
  logic [BlockWidth-1:0] vec_mask[Keys*Lines];
  logic [TagWidth-1:0] vec_user[Keys*Lines];
  logic [BlockWidth-1:0] vec_power[Keys][Powers];

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // Clock, reset, watchdog
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #1 clk = ~clk;

  // Reset falls at the start so every stand-in leaves time zero in reset
  initial #0.1 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // DUT
  logic                        h_valid;
  logic       [BlockWidth-1:0] h;
  logic                        powers_ready;
  logic       [     Ports-1:0] req_valid;
  logic       [     Ports-1:0] req_ready;
  ghash_req_t                  req          [Ports];
  logic       [     Ports-1:0] rsp_valid;
  ghash_rsp_t                  rsp          [Ports];
  logic                        beat_valid;
  data_rd_beat_t               beat;

  ime_ghash #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .h_valid_i      (h_valid),
      .h_i            (h),
      .powers_ready_o (powers_ready),
      .rd_beat_valid_i(beat_valid),
      .rd_beat_i      (beat),
      .rd_rsp_valid_o (rsp_valid[PortRead]),
      .rd_rsp_o       (rsp[PortRead]),
      .wr_req_valid_i (req_valid[PortWrite]),
      .wr_req_ready_o (req_ready[PortWrite]),
      .wr_req_i       (req[PortWrite]),
      .wr_rsp_valid_o (rsp_valid[PortWrite]),
      .wr_rsp_o       (rsp[PortWrite]),
      .rec_req_valid_i(req_valid[PortRecover]),
      .rec_req_ready_o(req_ready[PortRecover]),
      .rec_req_i      (req[PortRecover]),
      .rec_rsp_valid_o(rsp_valid[PortRecover]),
      .rec_rsp_o      (rsp[PortRecover])
  );

  // Jobs and expected answers
  // A job names its vector, the request is built when it is presented
  typedef struct {
    int vector;
    int port;
    bit tamper;
    int flip;
    int gap;
  } job_t;

  typedef struct {
    ghash_req_t req;
    logic [TagWidth-1:0] tag_value;
    logic match;
    int start;
  } pending_t;

  // A read line sends its beats on its slot, and with interleaving several are open at once
  typedef struct {
    job_t job;
    int   slot;
    int   sent;
  } open_t;

  job_t                         jobs          [Ports] [$];
  pending_t                     expect_q      [Ports] [$];
  int                           accepted      [Ports];
  int                           answered      [Ports];
  int                           last_accept   [Ports];
  int                           max_latency   [Ports];
  int                           min_latency   [Ports];
  int                           valid_since   [Ports];
  int                           key_now = 0;
  logic     [GhashTagWidth-1:0] next_tag = '0;

  function automatic job_t make_job(int key, int index, int port, bit tamper, int gap);
    job_t job;
    job.vector = key * Lines + index;
    job.port = port;
    job.tamper = tamper;
    job.flip = $urandom_range(63);
    job.gap = gap;
    return job;
  endfunction

  function automatic ghash_req_t job_req(job_t job, logic [GhashTagWidth-1:0] tag);
    ghash_req_t value;
    value = '0;
    value.tag = tag;
    value.cipher = vec_blocks[job.vector];
    value.mask = vec_mask[job.vector];
    value.check = (job.port == PortRead) || job.tamper;
    value.expected = vec_user[job.vector] ^ (job.tamper ? (64'h1 << job.flip) : 64'h0);
    return value;
  endfunction

  // Read beats. A new line opens after its gap while fewer than max_open are open, and each
  // cycle one open line, the oldest or a random one, sends its next beat.
  open_t open_q[$];
  int    max_open = 1;
  bit    interleave = 1'b0;
  int    read_idle = 0;
  int    next_slot = 0;

  function automatic bit slot_open(int slot);
    foreach (open_q[i]) if (open_q[i].slot == slot) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    beat_valid <= 1'b0;
    beat       <= '0;
    if (!rst_n) begin
      open_q.delete();
      read_idle <= 0;
    end else begin
      int pick;
      if (jobs[PortRead].size() > 0 && open_q.size() < max_open &&
          read_idle >= jobs[PortRead][0].gap) begin
        open_t line;
        while (slot_open(next_slot)) next_slot = (next_slot + 1) % ReadSlots;
        line.job  = jobs[PortRead].pop_front();
        line.slot = next_slot;
        line.sent = 0;
        next_slot = (next_slot + 1) % ReadSlots;
        open_q.push_back(line);
      end
      if (open_q.size() > 0) begin
        pick = interleave ? $urandom_range(open_q.size() - 1) : 0;
        beat_valid <= 1'b1;
        beat.tag  <= MemTagWidth'(open_q[pick].slot);
        beat.beat <= 2'(open_q[pick].sent);
        beat.last <= (open_q[pick].sent == Beats - 1);
        beat.data <= LineWidth'(vec_cipher[open_q[pick].job.vector][open_q[pick].sent*BeatBits+:BeatBits]);
        if (open_q[pick].sent == Beats - 1) begin
          pending_t entry;
          entry.req = '0;
          entry.req.tag = GhashTagWidth'(open_q[pick].slot);
          // The read port answers the unmasked tag, which the read side compares with the
          // user bits and the mask
          entry.tag_value = vec_user[open_q[pick].job.vector] ^ mac_entry(vec_mask[open_q[pick].job.vector]);
          entry.match = 1'b1;
          entry.start = cycle + 1;
          expect_q[PortRead].push_back(entry);
          accepted[PortRead]++;
          last_accept[PortRead] = cycle + 1;
          open_q.delete(pick);
        end else begin
          open_q[pick].sent++;
        end
        read_idle <= 0;
      end else begin
        read_idle <= read_idle + 1;
      end
    end
  end

  // Write and recovery drivers hold a request until it is taken. A job waits its gap in idle
  // cycles first.
  bit drive_in_reset = 1'b0;
  int idle_cycles[Ports];

  assign req_valid[PortRead] = 1'b0;
  assign req_ready[PortRead] = 1'b0;
  assign req[PortRead] = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = PortWrite; p < Ports; p++) begin
        idle_cycles[p] <= 0;
        req_valid[p]   <= drive_in_reset && (jobs[p].size() > 0);
        if (jobs[p].size() > 0) begin
          req[p] <= job_req(jobs[p][0], next_tag);
          valid_since[p] <= cycle + 1;
        end
      end
    end else begin
      for (int p = PortWrite; p < Ports; p++) begin
        logic taken;
        int   idle;
        taken = req_valid[p] && req_ready[p];
        idle  = idle_cycles[p];
        if (taken) begin
          pending_t entry;
          entry.req = req[p];
          entry.tag_value = vec_user[jobs[p][0].vector];
          entry.match = !jobs[p][0].tamper;
          entry.start = valid_since[p];
          expect_q[p].push_back(entry);
          void'(jobs[p].pop_front());
          accepted[p]++;
          last_accept[p] = cycle;
          idle = 0;
        end
        if (!req_valid[p] || taken) begin
          if (jobs[p].size() > 0 && idle >= jobs[p][0].gap) begin
            req_valid[p] <= 1'b1;
            req[p] <= job_req(jobs[p][0], next_tag);
            next_tag = next_tag + 1'b1;
            valid_since[p] <= cycle + 1;
            idle_cycles[p] <= 0;
          end else begin
            req_valid[p]   <= 1'b0;
            idle_cycles[p] <= idle + 1;
          end
        end
      end
    end
  end

  // Answers in request order per port
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < Ports; p++) begin
        if (rsp_valid[p]) begin
          if (expect_q[p].size() == 0) begin
            check(1'b0, $sformatf("%s answer without a request", PortName[p]));
          end else begin
            pending_t entry;
            int latency;
            entry   = expect_q[p].pop_front();
            latency = cycle - entry.start;
            if (latency > max_latency[p]) max_latency[p] = latency;
            if (latency < min_latency[p]) min_latency[p] = latency;
            check(
                rsp[p].tag == entry.req.tag && rsp[p].tag_value == entry.tag_value &&
                  (p == PortRead || rsp[p].match == entry.match),
                $sformatf(
                "%s tag %0h: got value %h match %0b, want %h %0b",
                PortName[p],
                entry.req.tag,
                rsp[p].tag_value,
                rsp[p].match,
                entry.tag_value,
                entry.match
                ));
            answered[p]++;
          end
        end
      end
    end
  end

  // Port rules checked every cycle
  int rule_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (beat_valid && (req_ready[PortWrite] || req_ready[PortRecover])) rule_errors++;
      if (req_valid[PortWrite] && req_ready[PortRecover]) rule_errors++;
      if ($countones(rsp_valid) > 1) rule_errors++;
      if (!powers_ready && (req_ready != '0 || beat_valid)) rule_errors++;
    end else if (req_ready != '0 || rsp_valid != '0 || powers_ready) begin
      rule_errors++;
    end
  end

  // Sequences
  task automatic load_key(int key);
    int start;
    @(posedge clk);
    h_valid <= 1'b1;
    h <= vec_power[key][0];
    @(posedge clk);
    h_valid <= 1'b0;
    start = cycle;
    @(posedge clk);
    check(!powers_ready, "powers withdrawn after a new H");
    while (!powers_ready) @(posedge clk);
    $display("MEASURED %s: powers ready %0d cycles after H", BuildName, cycle - start);
    for (int k = 0; k < 5; k++) begin
      check(u_dut.power_q[k] == vec_power[key][k], $sformatf("key %0d power H^%0d", key, k + 1));
    end
    check(u_dut.length_hash_q == vec_power[key][5], $sformatf("key %0d L*H", key));
    key_now = key;
  endtask

  task automatic clear_stats();
    for (int p = 0; p < Ports; p++) begin
      max_latency[p] = 0;
      min_latency[p] = 1 << 30;
      accepted[p] = 0;
      answered[p] = 0;
    end
  endtask

  task automatic drain(int limit);
    int start;
    start = cycle;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (jobs[0].size() == 0 && jobs[1].size() == 0 && jobs[2].size() == 0 &&
          open_q.size() == 0 && req_valid == '0 && expect_q[0].size() == 0 && expect_q[1].size() == 0 &&
          expect_q[2].size() == 0) begin
        return;
      end
    end
    check(1'b0, "traffic did not drain");
  endtask

  // One line at a time on every port, latency must be exactly Latency, or ReadLatency from
  // a read line's last beat
  task automatic test_single();
    clear_stats();
    max_open = 1;
    interleave = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      int want;
      want = (p == PortRead) ? ReadLatency : Latency;
      for (int i = 0; i < 8; i++) begin
        jobs[p].push_back(make_job(key_now, i + 8 * p, p, (i % 3) == 2, 0));
        drain(200);
        repeat (2) @(posedge clk);
      end
      check(answered[p] == 8, $sformatf("%s single lines answered", PortName[p]));
      check(min_latency[p] == want && max_latency[p] == want, $sformatf(
            "%s latency %0d..%0d, want %0d", PortName[p], min_latency[p], max_latency[p], want));
    end
  endtask

  // Read lines whose beats interleave, each answered ReadLatency after its last beat
  task automatic test_interleaved();
    clear_stats();
    max_open = 4;
    interleave = 1'b1;
    for (int i = 0; i < Lines; i++) jobs[PortRead].push_back(make_job(key_now, i, PortRead, 1'b0, 0));
    drain(Lines * Beats + 100);
    check(answered[PortRead] == Lines, "interleaved reads answered");
    check(min_latency[PortRead] == ReadLatency && max_latency[PortRead] == ReadLatency, $sformatf(
          "interleaved read latency %0d..%0d, want %0d", min_latency[PortRead],
          max_latency[PortRead], ReadLatency));
    max_open = 1;
    interleave = 1'b0;
  endtask

  // Back to back on one port, one line every Beats cycles
  task automatic test_back_to_back(int port);
    int first;
    clear_stats();
    for (int i = 0; i < Lines; i++) jobs[port].push_back(make_job(key_now, i, port, 1'b0, 0));
    first = cycle;
    drain(Lines * Beats + 100);
    check(answered[port] == Lines, $sformatf("%s back to back answered", PortName[port]));
    check(max_latency[port] <= ((port == PortRead) ? ReadLatency : Latency + (Lines - 1) * Beats), $sformatf(
          "%s back to back latency %0d", PortName[port], max_latency[port]));
    $display("MEASURED %s: %s port back to back, %0d lines accepted in %0d cycles", BuildName,
             PortName[port], Lines, last_accept[port] - first);
    check(last_accept[port] - first <= Lines * Beats + 1, $sformatf(
          "%s port throughput, %0d lines in %0d cycles",
          PortName[port],
          Lines,
          last_accept[port] - first
          ));
  endtask

  // Reads keep their latency while writes and recoveries wait
  task automatic test_priority();
    clear_stats();
    for (int i = 0; i < 16; i++) begin
      jobs[PortWrite].push_back(make_job(key_now, i, PortWrite, 1'b0, 0));
      jobs[PortRecover].push_back(make_job(key_now, i + 16, PortRecover, 1'b0, 0));
    end
    repeat (1) @(posedge clk);
    for (int i = 0; i < 16; i++)
      jobs[PortRead].push_back(make_job(key_now, i + 32, PortRead, 1'b0, Beats + 2));
    drain(2000);
    check(max_latency[PortRead] == ReadLatency, $sformatf(
          "read latency beside writes %0d, want %0d", max_latency[PortRead], ReadLatency));
    check(answered[PortWrite] == 16 && answered[PortRecover] == 16,
          "writes and recoveries finish beside reads");
    $display("MEASURED %s: read latency beside writes and recoveries %0d cycles", BuildName,
             max_latency[PortRead]);
  endtask

  // Random traffic on all ports
  task automatic test_random(int count);
    clear_stats();
    max_open = 3;
    interleave = 1'b1;
    for (int i = 0; i < count; i++) begin
      int p;
      p = $urandom_range(Ports - 1);
      jobs[p].push_back(make_job(
                        key_now,
                        $urandom_range(
                            Lines - 1
                        ),
                        p,
                        $urandom_range(
                            5
                        ) == 0,
                        $urandom_range(
                            3
                        ) == 0 ? $urandom_range(
                            6) : 0
                        ));
    end
    drain(count * Beats * 4 + 200);
    check(answered[0] + answered[1] + answered[2] == count, "random traffic answered");
    check(max_latency[PortRead] <= ReadLatency, $sformatf(
          "random read latency %0d, want %0d", max_latency[PortRead], ReadLatency));
    max_open = 1;
    interleave = 1'b0;
  endtask

  // Reset with lines in flight, then a request in the first cycle after reset
  task automatic test_reset();
    int waited;
    clear_stats();
    for (int i = 0; i < 24; i++) begin
      jobs[i%Ports].push_back(make_job(key_now, i, i % Ports, 1'b0, 0));
    end
    repeat (Beats + 2) @(posedge clk);
    check(accepted[0] + accepted[1] + accepted[2] > 0, "traffic before reset");
    #0.5 rst_n = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      jobs[p].delete();
      expect_q[p].delete();
    end
    repeat (3) @(posedge clk);
    check(req_ready == '0 && rsp_valid == '0 && !powers_ready, "outputs quiet in reset");
    clear_stats();
    // The request is presented in reset and stays through the first cycle after it. Read
    // beats are never refused, so only a write can wait for the powers.
    jobs[PortWrite].push_back(make_job(key_now, 5, PortWrite, 1'b0, 0));
    drive_in_reset = 1'b1;
    repeat (2) @(posedge clk);
    check(req_valid[PortWrite] && !req_ready[PortWrite], "request held off in reset");
    @(negedge clk);
    rst_n = 1'b1;
    drive_in_reset = 1'b0;
    waited = 0;
    while (!(req_valid[PortWrite] && req_ready[PortWrite]) && waited < 8) begin
      @(posedge clk);
      waited++;
    end
    check(accepted[PortWrite] == 0, "no line accepted before the powers after reset");
    check(req_valid[PortWrite], "request presented in the first cycle after reset");
    load_key(key_now);
    drain(200);
    check(answered[PortWrite] == 1, "request from the first cycle after reset answered");
  endtask

  string vec_dir;

  initial begin
    if (!$value$plusargs("vectors=%s", vec_dir)) vec_dir = "build/ghash/vectors";
    for (int k = 0; k < Keys; k++) begin
      $readmemh($sformatf("%s/k%0d_gcm_ciphertext.hex", vec_dir, k), vec_cipher, k * Lines,
                k * Lines + Lines - 1);
      $readmemh($sformatf("%s/k%0d_gcm_mask.hex", vec_dir, k), vec_mask, k * Lines,
                k * Lines + Lines - 1);
      $readmemh($sformatf("%s/k%0d_gcm_user.hex", vec_dir, k), vec_user, k * Lines,
                k * Lines + Lines - 1);
      begin
        logic [BlockWidth-1:0] one[1];
        string names[Powers] = '{"h", "h2", "h3", "h4", "h5", "lh"};
        for (int i = 0; i < Powers; i++) begin
          $readmemh($sformatf("%s/k%0d_pow_%s.hex", vec_dir, k, names[i]), one);
          vec_power[k][i] = one[0];
        end
      end
    end
    for (int v = 0; v < Keys * Lines; v++) begin
      for (int b = 0; b < 4; b++) vec_blocks[v][b] = line_block(vec_cipher[v], b);
    end
    if ($isunknown(vec_user[Keys*Lines-1]) || $isunknown(vec_power[Keys-1][Powers-1])) begin
      $display("FAIL vectors missing in %s", vec_dir);
      $fatal(1, "vectors");
    end

    h_valid = 1'b0;
    h = '0;
    clear_stats();
    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;

    load_key(0);
    test_single();
    for (int p = 0; p < Ports; p++) test_back_to_back(p);
    test_interleaved();
    test_priority();
    test_random(600);
    load_key(1);
    test_single();
    test_random(600);
    test_reset();
    test_random(300);

    check(rule_errors == 0, $sformatf("port rules broken %0d times", rule_errors));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ime_ghash tests failed");
    $finish;
  end

endmodule
