// ime_line_dp unit testbench with the real ime_ghash and behavioral neighbours

module tb_ime_line_dp;
  import ime_pkg::*;

`ifdef IME_TB_SMALL
  localparam ime_cfg_t Cfg = CfgSmall;
  localparam string BuildName = "small";
`else
  localparam ime_cfg_t Cfg = CfgLarge;
  localparam string BuildName = "large";
`endif

  localparam int unsigned Pipes = Cfg.aes_pipes;
  localparam int unsigned RdSlots = Cfg.rd_outstanding;
  localparam int unsigned WrSlots = Cfg.wr_outstanding;
  localparam int unsigned Slots = RdSlots + WrSlots;
  localparam int unsigned BusBeats = LineWidth / Cfg.data_width;
  localparam int unsigned Vectors = 256;
  localparam int unsigned LatencyBudget = 10;
  localparam bit IsSmall = (Cfg.ghash_mults == 1);
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned StallCycles = 4000;

  // Tamper kinds
  localparam int TamperNone = 0;
  localparam int TamperData = 1;
  localparam int TamperUser = 2;
  localparam int TamperError = 3;

  // Vectors
  logic [ LineIdxWidth-1:0] vec_line   [Vectors];
  logic [   MajorWidth-1:0] vec_major  [Vectors];
  logic [MaxMinorWidth-1:0] vec_minor  [Vectors];
  logic [    LineWidth-1:0] vec_plain  [Vectors];
  logic [    LineWidth-1:0] vec_cipher [Vectors];
  logic [   BlockWidth-1:0] vec_pad    [      5]                 [Vectors];
  logic [     TagWidth-1:0] vec_user   [Vectors];
  logic [      IvWidth-1:0] vec_iv     [Vectors];
  logic [   BlockWidth-1:0] vec_h      [      1];
  int                       iv_vector  [logic     [IvWidth-1:0]];

  `include "ime_bench_checks.svh"

  // Watchdog
  int last_progress = 0;
  int live_count = 0;

  always @(posedge clk) begin
    if (cycle > WatchdogCycles || (live_count > 0 && cycle - last_progress > StallCycles)) begin
      $display("FAIL watchdog at cycle %0d with %0d lines live", cycle, live_count);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // DUT and the real GHASH array
  logic                     line_ctr_valid;
  logic                     line_ctr_ready;
  line_ctr_t                line_ctr;
  logic                     rd_pad_req_valid;
  logic                     rd_pad_req_ready;
  aes_req_t                 rd_pad_req;
  logic         [Pipes-1:0] rd_pad_rsp_valid;
  aes_rsp_t     [Pipes-1:0] rd_pad_rsp;
  logic                     wr_pad_req_valid;
  logic                     wr_pad_req_ready;
  aes_req_t                 wr_pad_req;
  logic         [Pipes-1:0] wr_pad_rsp_valid;
  aes_rsp_t     [Pipes-1:0] wr_pad_rsp;
  logic                     data_rd_req_valid;
  logic                     data_rd_req_ready;
  data_rd_req_t             data_rd_req;
  logic                     data_rd_rsp_valid;
  data_rd_rsp_t             data_rd_rsp;
  logic                     data_wr_req_valid;
  logic                     data_wr_req_ready;
  data_wr_req_t             data_wr_req;
  logic                     data_wr_rsp_valid;
  data_wr_rsp_t             data_wr_rsp;
  logic                     wbuf_req_valid;
  logic                     wbuf_req_ready;
  wbuf_req_t                wbuf_req;
  logic                     wbuf_rsp_valid;
  wbuf_rsp_t                wbuf_rsp;
  logic                     line_done_valid;
  logic                     line_done_ready;
  line_done_t               line_done;
  logic                     line_ack_valid;
  logic                     line_ack_ready;
  line_ack_t                line_ack;
  fault_t                   fault;
  logic                     data_rd_beat_valid;
  data_rd_beat_t            data_rd_beat;
  logic                     ghash_rd_rsp_valid;
  ghash_rsp_t               ghash_rd_rsp;
  logic                     ghash_wr_req_valid;
  logic                     ghash_wr_req_ready;
  ghash_req_t               ghash_wr_req;
  logic                     ghash_wr_rsp_valid;
  ghash_rsp_t               ghash_wr_rsp;
  logic                     h_valid;
  logic                     powers_ready;
  logic                     unused_rec_ready;
  logic                     unused_rec_valid;
  ghash_rsp_t               unused_rec_rsp;

  ime_line_dp #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .line_ctr_valid_i    (line_ctr_valid),
      .line_ctr_ready_o    (line_ctr_ready),
      .line_ctr_i          (line_ctr),
      .moved_valid_i       (1'b0),
      .moved_page_i        ('0),
      .moved_major_i       ('0),
      .moved_i             ('0),
      .rd_pad_req_valid_o  (rd_pad_req_valid),
      .rd_pad_req_ready_i  (rd_pad_req_ready),
      .rd_pad_req_o        (rd_pad_req),
      .rd_pad_rsp_valid_i  (rd_pad_rsp_valid),
      .rd_pad_rsp_i        (rd_pad_rsp),
      .wr_pad_req_valid_o  (wr_pad_req_valid),
      .wr_pad_req_ready_i  (wr_pad_req_ready),
      .wr_pad_req_o        (wr_pad_req),
      .wr_pad_rsp_valid_i  (wr_pad_rsp_valid),
      .wr_pad_rsp_i        (wr_pad_rsp),
      .data_rd_req_valid_o (data_rd_req_valid),
      .data_rd_req_ready_i (data_rd_req_ready),
      .data_rd_req_o       (data_rd_req),
      .data_rd_rsp_valid_i (data_rd_rsp_valid),
      .data_rd_rsp_i       (data_rd_rsp),
      .data_wr_req_valid_o (data_wr_req_valid),
      .data_wr_req_ready_i (data_wr_req_ready),
      .data_wr_req_o       (data_wr_req),
      .data_wr_rsp_valid_i (data_wr_rsp_valid),
      .data_wr_rsp_i       (data_wr_rsp),
      .wbuf_req_valid_o    (wbuf_req_valid),
      .wbuf_req_ready_i    (wbuf_req_ready),
      .wbuf_req_o          (wbuf_req),
      .wbuf_rsp_valid_i    (wbuf_rsp_valid),
      .wbuf_rsp_i          (wbuf_rsp),
      .ghash_rd_rsp_valid_i(ghash_rd_rsp_valid),
      .ghash_rd_rsp_i      (ghash_rd_rsp),
      .ghash_wr_req_valid_o(ghash_wr_req_valid),
      .ghash_wr_req_ready_i(ghash_wr_req_ready),
      .ghash_wr_req_o      (ghash_wr_req),
      .ghash_wr_rsp_valid_i(ghash_wr_rsp_valid),
      .ghash_wr_rsp_i      (ghash_wr_rsp),
      .line_done_valid_o   (line_done_valid),
      .line_done_ready_i   (line_done_ready),
      .line_done_o         (line_done),
      .line_ack_valid_o    (line_ack_valid),
      .line_ack_ready_i    (line_ack_ready),
      .line_ack_o          (line_ack),
      .fault_o             (fault)
  );

  ime_ghash #(
      .Cfg(Cfg)
  ) u_ghash (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .h_valid_i      (h_valid),
      .h_i            (vec_h[0]),
      .powers_ready_o (powers_ready),
      .rd_beat_valid_i(data_rd_beat_valid),
      .rd_beat_i      (data_rd_beat),
      .rd_rsp_valid_o (ghash_rd_rsp_valid),
      .rd_rsp_o       (ghash_rd_rsp),
      .wr_req_valid_i (ghash_wr_req_valid),
      .wr_req_ready_o (ghash_wr_req_ready),
      .wr_req_i       (ghash_wr_req),
      .wr_rsp_valid_o (ghash_wr_rsp_valid),
      .wr_rsp_o       (ghash_wr_rsp),
      .rec_req_valid_i(1'b0),
      .rec_req_ready_o(unused_rec_ready),
      .rec_req_i      ('0),
      .rec_rsp_valid_o(unused_rec_valid),
      .rec_rsp_o      (unused_rec_rsp)
  );

  // Knobs, set per phase
  int grant_percent = 100;
  int mem_ready_percent = 100;
  int wbuf_ready_percent = 100;
  int done_ready_percent = 100;
  int ctr_idle_percent = 0;
  int aes_latency_min = 16;
  int aes_latency_max = 16;
  int mem_latency_min = 100;
  int mem_latency_max = 100;
  int wbuf_latency_max = 1;
  bit mem_paced = 1'b1;
  bit mem_hold_reads = 1'b0;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Live lines by joint slot, read slots first
  typedef struct {
    bit       live;
    line_op_e op;
    int       vector;
    bit       refused;
    int       tamper;
    int       arrive;
    bit       seen;
  } txn_t;

  txn_t txn[Slots];
  int free_rd[$];
  int free_wr[$];

  typedef struct {
    fault_kind_e kind;
    logic [LineIdxWidth-1:0] line;
  } fault_exp_t;

  fault_exp_t faults_expected   [$];
  line_ctr_t  ctr_queue         [$];
  int         done_count = 0;
  int         max_latency = 0;
  int         latency_sum = 0;
  int         latency_count = 0;

  function automatic int joint_slot(line_op_e op, int slot);
    return (op == LineRead) ? slot : RdSlots + slot;
  endfunction

  function automatic void reset_slots();
    free_rd.delete();
    free_wr.delete();
    for (int s = 0; s < RdSlots; s++) free_rd.push_back(s);
    for (int s = 0; s < WrSlots; s++) free_wr.push_back(s);
    for (int s = 0; s < Slots; s++) txn[s].live = 1'b0;
    faults_expected.delete();
    ctr_queue.delete();
    live_count = 0;
  endfunction

  // New line for the counter input, returns 0 when its slot space is full
  function automatic bit issue(line_op_e op, bit refused, int tamper);
    int slot;
    int joint;
    int v;
    line_ctr_t ctr;
    if (op == LineRead) begin
      if (free_rd.size() == 0) return 1'b0;
      slot = free_rd[$urandom_range(free_rd.size()-1)];
      foreach (free_rd[i])
      if (free_rd[i] == slot) begin
        free_rd.delete(i);
        break;
      end
    end else begin
      if (free_wr.size() == 0) return 1'b0;
      slot = free_wr[$urandom_range(free_wr.size()-1)];
      foreach (free_wr[i])
      if (free_wr[i] == slot) begin
        free_wr.delete(i);
        break;
      end
    end
    v = $urandom_range(Vectors - 1);
    joint = joint_slot(op, slot);
    txn[joint].live = 1'b1;
    txn[joint].op = op;
    txn[joint].vector = v;
    txn[joint].refused = refused;
    txn[joint].tamper = refused ? TamperNone : tamper;
    txn[joint].arrive = -1;
    txn[joint].seen = 1'b0;
    live_count++;
    if (!refused && tamper != TamperNone) begin
      fault_exp_t f;
      f.kind = (tamper == TamperError) ? FaultMemError : FaultDataTag;
      f.line = vec_line[v];
      faults_expected.push_back(f);
    end
    ctr = '0;
    ctr.op = op;
    ctr.slot = SlotWidth'(slot);
    ctr.line = vec_line[v];
    ctr.major = vec_major[v];
    ctr.minor = vec_minor[v];
    ctr.refused = refused;
    ctr_queue.push_back(ctr);
    return 1'b1;
  endfunction

  // Counter input driver, also presents its head while in reset when asked to
  bit drive_in_reset = 1'b0;
  int ctr_accepted = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_ctr_valid <= drive_in_reset && (ctr_queue.size() > 0);
      if (ctr_queue.size() > 0) line_ctr <= ctr_queue[0];
    end else begin
      logic taken;
      taken = line_ctr_valid && line_ctr_ready;
      if (taken) begin
        void'(ctr_queue.pop_front());
        ctr_accepted++;
      end
      if (!line_ctr_valid || taken) begin
        if (ctr_queue.size() > 0 && !chance(ctr_idle_percent)) begin
          line_ctr_valid <= 1'b1;
          line_ctr <= ctr_queue[0];
        end else begin
          line_ctr_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n && line_ctr_valid && line_ctr_ready) check(1'b0, "counter input ready in reset");
  end

  // AES stand-in, both pad ports
  typedef struct {
    logic [AesTagWidth-1:0] tag;
    int vector;
    int next;
    int due;
  } aes_job_t;

  aes_job_t aes_jobs            [2][$];
  int       aes_jobs_total = 0;

  // Both ports share Pipes block slots a cycle, a grant waits for a free one
  int       issue_slot_next = 0;

  function automatic logic [BlockWidth-1:0] pad_block(int v, int index);
    return vec_pad[index][v];
  endfunction

  task automatic aes_port(int port, logic req_valid, logic req_ready, aes_req_t req,
                          output logic [Pipes-1:0] rsp_valid, output aes_rsp_t [Pipes-1:0] rsp);
    logic [4:0] used;
    int count;
    if (req_valid && req_ready) begin
      aes_job_t job;
      logic [IvWidth-1:0] iv;
      iv = req.msg[IvWidth-1:0];
      check(req.kind == AesCtr5 && req.key == KeyData && req.msg[CmacMsgWidth-1:IvWidth] == '0,
            "pad request is Ctr5 under the data key");
      if (!iv_vector.exists(iv)) begin
        check(1'b0, $sformatf("pad request for unknown IV %h", iv));
      end else begin
        int start;
        start = (issue_slot_next > (cycle + 1) * Pipes) ? issue_slot_next : (cycle + 1) * Pipes;
        issue_slot_next = start + 5;
        job.tag = req.tag;
        job.vector = iv_vector[iv];
        job.next = 0;
        job.due = start / Pipes + $urandom_range(aes_latency_max, aes_latency_min);
        aes_jobs[port].push_back(job);
        aes_jobs_total++;
      end
    end
    rsp_valid = '0;
    rsp = '0;
    used = '0;
    count = 0;
    for (int j = 0; j < aes_jobs[port].size() && count < Pipes; j++) begin
      while (aes_jobs[port][j].due <= cycle && aes_jobs[port][j].next < 5 && count < Pipes &&
             !used[aes_jobs[port][j].next]) begin
        rsp_valid[count] = 1'b1;
        rsp[count].kind = AesCtr5;
        rsp[count].tag = aes_jobs[port][j].tag;
        rsp[count].index = 3'(aes_jobs[port][j].next);
        rsp[count].block = pad_block(aes_jobs[port][j].vector, aes_jobs[port][j].next);
        used[aes_jobs[port][j].next] = 1'b1;
        aes_jobs[port][j].next++;
        count++;
      end
    end
    for (int j = aes_jobs[port].size() - 1; j >= 0; j--) begin
      if (aes_jobs[port][j].next == 5) aes_jobs[port].delete(j);
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pad_req_ready <= 1'b0;
      wr_pad_req_ready <= 1'b0;
      rd_pad_rsp_valid <= '0;
      wr_pad_rsp_valid <= '0;
      aes_jobs[0].delete();
      aes_jobs[1].delete();
      issue_slot_next = 0;
    end else begin
      logic [Pipes-1:0] valid_next;
      aes_rsp_t [Pipes-1:0] rsp_next;
      aes_port(0, rd_pad_req_valid, rd_pad_req_ready, rd_pad_req, valid_next, rsp_next);
      rd_pad_rsp_valid <= valid_next;
      rd_pad_rsp <= rsp_next;
      aes_port(1, wr_pad_req_valid, wr_pad_req_ready, wr_pad_req, valid_next, rsp_next);
      wr_pad_rsp_valid <= valid_next;
      wr_pad_rsp <= rsp_next;
      rd_pad_req_ready <= chance(grant_percent) && issue_slot_next < (cycle + 3) * Pipes;
      wr_pad_req_ready <= chance(grant_percent) && issue_slot_next < (cycle + 3) * Pipes;
    end
  end

  // Memory stand-in, reads out of order with tamper hooks, writes checked
  typedef struct {
    logic [MemTagWidth-1:0] tag;
    int due;
    bit error;
  } mem_job_t;

  // A read line in the middle of its beats
  typedef struct {
    data_rd_rsp_t rsp;
    int           sent;
  } mem_open_t;

  mem_job_t  mem_reads            [$];
  mem_job_t  mem_writes           [$];
  mem_open_t mem_open             [$];
  bit        line_answer_due = 1'b0;
  data_rd_rsp_t line_answer;
  int       reads_issued = 0;
  int       writes_issued = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_rd_req_ready <= 1'b0;
      data_wr_req_ready <= 1'b0;
      data_rd_rsp_valid <= 1'b0;
      data_rd_beat_valid <= 1'b0;
      data_wr_rsp_valid <= 1'b0;
      mem_reads.delete();
      mem_writes.delete();
      mem_open.delete();
      line_answer_due = 1'b0;
    end else begin
      // Read requests
      if (data_rd_req_valid && data_rd_req_ready) begin
        mem_job_t job;
        int joint;
        joint = int'(data_rd_req.tag);
        check(
            joint < Slots && txn[joint].live && txn[joint].op != LineWrite &&
              !txn[joint].refused && data_rd_req.line == vec_line[txn[joint].vector],
            $sformatf("data read for slot %0d line %h", joint, data_rd_req.line));
        job.tag   = data_rd_req.tag;
        job.due   = cycle + $urandom_range(mem_latency_max, mem_latency_min);
        job.error = 1'b0;
        mem_reads.push_back(job);
        reads_issued++;
      end

      // Read data as the memory master hands it on: each R beat goes to GHASH, and the
      // whole line follows a cycle after its last beat. One line is open at a time when
      // paced, otherwise up to four whose beats interleave.
      data_rd_rsp_valid <= 1'b0;
      data_rd_beat_valid <= 1'b0;
      if (line_answer_due) begin
        data_rd_rsp_valid <= 1'b1;
        data_rd_rsp <= line_answer;
        txn[int'(line_answer.tag)].arrive = cycle + 1;
        line_answer_due = 1'b0;
      end
      if (!mem_hold_reads && mem_open.size() < (mem_paced ? 1 : 4)) begin
        int pick;
        int ready_count;
        pick = -1;
        ready_count = 0;
        foreach (mem_reads[i]) begin
          if (mem_reads[i].due <= cycle) begin
            ready_count++;
            if ($urandom_range(ready_count - 1) == 0) pick = i;
          end
        end
        if (pick >= 0) begin
          int joint;
          int v;
          int flip;
          data_rd_rsp_t rsp;
          joint = int'(mem_reads[pick].tag);
          v = txn[joint].vector;
          rsp.tag = mem_reads[pick].tag;
          rsp.data = vec_cipher[v];
          rsp.user = vec_user[v];
          rsp.error = 1'b0;
          flip = $urandom_range(LineWidth - 1);
          case (txn[joint].tamper)
            TamperData: rsp.data[flip] = !rsp.data[flip];
            TamperUser: rsp.user[flip%TagWidth] = !rsp.user[flip%TagWidth];
            TamperError: begin
              rsp.error = 1'b1;
              rsp.data  = {16{$urandom}};
            end
            default: ;
          endcase
          mem_open.push_back('{rsp: rsp, sent: 0});
          mem_reads.delete(pick);
        end
      end
      if (mem_open.size() > 0) begin
        int pick;
        int sent;
        pick = mem_paced ? 0 : $urandom_range(mem_open.size() - 1);
        sent = mem_open[pick].sent;
        data_rd_beat_valid <= 1'b1;
        data_rd_beat <= '0;
        data_rd_beat.tag <= mem_open[pick].rsp.tag;
        data_rd_beat.beat <= 2'(sent);
        data_rd_beat.last <= (sent == BusBeats - 1);
        data_rd_beat.data <= LineWidth'(mem_open[pick].rsp.data[sent*Cfg.data_width+:Cfg.data_width]);
        if (sent == BusBeats - 1) begin
          line_answer = mem_open[pick].rsp;
          line_answer_due = 1'b1;
          mem_open.delete(pick);
        end else begin
          mem_open[pick].sent++;
        end
      end

      // Write requests, checked against the reference ciphertext and tag
      if (data_wr_req_valid && data_wr_req_ready) begin
        mem_job_t job;
        int joint;
        int v;
        joint = RdSlots + int'(data_wr_req.tag);
        v = txn[joint].vector;
        check(
            int'(data_wr_req.tag) < WrSlots && txn[joint].live &&
              txn[joint].op == LineWrite && !txn[joint].refused,
            $sformatf("memory write for write slot %0d", data_wr_req.tag));
        check(
            data_wr_req.line == vec_line[v] && data_wr_req.data == vec_cipher[v] &&
              data_wr_req.user == vec_user[v],
            $sformatf(
            "memory write slot %0d: line %h user %h, want %h %h",
            data_wr_req.tag,
            data_wr_req.line,
            data_wr_req.user,
            vec_line[v],
            vec_user[v]
            ));
        job.tag   = data_wr_req.tag;
        job.due   = cycle + $urandom_range(mem_latency_max, mem_latency_min);
        job.error = (txn[joint].tamper == TamperError);
        mem_writes.push_back(job);
        writes_issued++;
      end

      data_wr_rsp_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (mem_writes[i]) begin
          if (pick < 0 && mem_writes[i].due <= cycle) pick = i;
        end
        if (pick >= 0) begin
          data_wr_rsp_valid <= 1'b1;
          data_wr_rsp.tag   <= mem_writes[pick].tag;
          data_wr_rsp.error <= mem_writes[pick].error;
          mem_writes.delete(pick);
        end
      end

      data_rd_req_ready <= chance(mem_ready_percent);
      data_wr_req_ready <= chance(mem_ready_percent);
    end
  end

  // Host write buffer stand-in
  typedef struct {
    logic [SlotWidth-1:0] slot;
    int due;
  } wbuf_job_t;

  wbuf_job_t wbuf_jobs[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_req_ready <= 1'b0;
      wbuf_rsp_valid <= 1'b0;
      wbuf_jobs.delete();
    end else begin
      if (wbuf_req_valid && wbuf_req_ready) begin
        wbuf_job_t job;
        int joint;
        joint = RdSlots + int'(wbuf_req.slot);
        check(int'(wbuf_req.slot) < WrSlots && txn[joint].live && txn[joint].op == LineWrite,
              $sformatf("write data request for slot %0d", wbuf_req.slot));
        job.slot = wbuf_req.slot;
        job.due  = cycle + $urandom_range(wbuf_latency_max, 1) - 1;
        wbuf_jobs.push_back(job);
      end
      wbuf_rsp_valid <= 1'b0;
      begin
        int pick;
        int ready_count;
        pick = -1;
        ready_count = 0;
        foreach (wbuf_jobs[i]) begin
          if (wbuf_jobs[i].due <= cycle) begin
            ready_count++;
            if ($urandom_range(ready_count - 1) == 0) pick = i;
          end
        end
        if (pick >= 0) begin
          wbuf_rsp_valid <= 1'b1;
          wbuf_rsp.slot  <= wbuf_jobs[pick].slot;
          wbuf_rsp.data  <= vec_plain[txn[RdSlots+int'(wbuf_jobs[pick].slot)].vector];
          wbuf_jobs.delete(pick);
        end
      end
      wbuf_req_ready <= chance(wbuf_ready_percent);
    end
  end

  // Completions and faults
  function automatic void note_offer(line_op_e op, logic [SlotWidth-1:0] slot);
    int joint;
    joint = joint_slot(op, int'(slot));
    if (joint < Slots && txn[joint].live && !txn[joint].seen) begin
      txn[joint].seen = 1'b1;
      if (txn[joint].arrive >= 0 && !txn[joint].refused) begin
        int latency;
        latency = cycle - txn[joint].arrive;
        if (latency > max_latency) max_latency = latency;
        latency_sum += latency;
        latency_count++;
      end
    end
  endfunction

  // Read-side lines that were not refused come on line_done, everything else on line_ack
  function automatic void take_done(line_op_e op, logic [SlotWidth-1:0] slot, axi_resp_e resp,
                                    logic [LineWidth-1:0] data, bit read_port);
    int joint;
    joint = joint_slot(op, int'(slot));
    if (joint >= Slots || !txn[joint].live) begin
      check(1'b0, $sformatf("completion for a slot that is not live: op %0d slot %0d", op, slot));
    end else begin
      txn_t t;
      axi_resp_e want;
      t = txn[joint];
      want = (t.refused || t.tamper != TamperNone) ? AxiSlverr : AxiOkay;
      check(op == t.op && resp == want, $sformatf(
            "completion op %0d slot %0d: resp %0d, want %0d", op, slot, resp, want));
      check(read_port == (t.op != LineWrite && !t.refused), $sformatf(
            "completion op %0d slot %0d on the wrong port", op, slot));
      if (read_port) begin
        check(data == ((want == AxiOkay) ? vec_plain[t.vector] : PoisonLine), $sformatf(
              "read data of op %0d slot %0d (resp %0d)", op, slot, want));
      end
      txn[joint].live = 1'b0;
      if (t.op == LineRead) free_rd.push_back(int'(slot));
      else free_wr.push_back(int'(slot));
      live_count--;
      done_count++;
      last_progress = cycle;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_done_ready <= 1'b0;
      line_ack_ready  <= 1'b0;
    end else begin
      if (line_done_valid) note_offer(line_done.op, line_done.slot);
      if (line_ack_valid) note_offer(line_ack.op, line_ack.slot);
      if (line_done_valid && line_done_ready) begin
        take_done(line_done.op, line_done.slot, line_done.resp, line_done.data, 1'b1);
      end
      if (line_ack_valid && line_ack_ready) begin
        take_done(line_ack.op, line_ack.slot, line_ack.resp, '0, 1'b0);
      end
      if (fault.kind != FaultNone) begin
        int found;
        found = -1;
        foreach (faults_expected[i]) begin
          if (found < 0 && faults_expected[i].kind == fault.kind &&
              faults_expected[i].line == fault.index) begin
            found = i;
          end
        end
        check(found >= 0 && fault.level == '0, $sformatf(
              "fault kind %0d line %h", fault.kind, fault.index));
        if (found >= 0) faults_expected.delete(found);
      end
      line_done_ready <= chance(done_ready_percent);
      line_ack_ready  <= chance(done_ready_percent);
    end
  end

  // Corner cases reached, read from inside the DUT for the report only
  typedef enum int {
    CovFastLoad,
    CovQueuedLoad,
    CovDataBeforePads,
    CovReadHeld,
    CovAnswerWaits,
    CovParkedEarly,
    CovBothOutputs,
    CovClash,
    CovReadPastWaiting,
    CovWriteDataLast,
    CovWritePadsLast,
    CovStagingFull,
    CovPortSkid,
    CovMemWriteStall,
    CovDoneStall,
    CovPoints
  } cov_e;

  int cov[CovPoints];

  // Read-side lines that the output could take and did not, outside a clash of failed lines
  int reads_held;
  string cov_name[CovPoints] = '{
      "fast check load",
      "queued check load",
      "data before pads",
      "read held for plaintext room",
      "GHASH answer parked",
      "waiting line meets its answer in a park register",
      "read-side line and write or refusal loaded together",
      "failed lines clash at the outputs",
      "read-side line loaded while a write or refusal waits",
      "write data after pads",
      "write pads after data",
      "staging full",
      "write store output held in the skid stage",
      "memory write stall",
      "completion stall"
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_rd.load_arrival) cov[CovFastLoad]++;
      if (u_dut.u_rd.load_wait) cov[CovQueuedLoad]++;
      if (data_rd_rsp_valid && !u_dut.u_rd.arrival_ready) cov[CovDataBeforePads]++;
      if ((u_dut.u_rd.wait_ready || u_dut.u_rd.arrival_ready) && !u_dut.u_rd.read_room) begin
        cov[CovReadHeld]++;
      end
      if (u_dut.u_rd.park) cov[CovAnswerWaits]++;
      if (u_dut.u_rd.compare_valid_q && !u_dut.u_rd.compare_fast_q &&
          ((u_dut.u_rd.park_q && u_dut.u_rd.park_slot_q == u_dut.u_rd.compare_slot_q) ||
           (u_dut.u_rd.park_old_q && u_dut.u_rd.park_old_slot_q == u_dut.u_rd.compare_slot_q))) begin
        cov[CovParkedEarly]++;
      end
      if (u_dut.rd_take && u_dut.ack_take) cov[CovBothOutputs]++;
      if (u_dut.clash) cov[CovClash]++;
      if (u_dut.rd_result_valid && u_dut.rd_load && !u_dut.rd_take && !u_dut.clash) reads_held++;
      if (u_dut.rd_take && u_dut.ack_pending && !u_dut.ack_take) cov[CovReadPastWaiting]++;
      // The oldest line waits for its write data, for its pads, or for room after its tag
      begin
        logic head;
        logic pads_in;
        logic data_in;
        head    = u_dut.u_wr.order_valid;
        pads_in = u_dut.u_wr.pads_in_q[u_dut.u_wr.order_slot];
        data_in = u_dut.u_wr.data_in_q[u_dut.u_wr.order_slot];
        if (head && pads_in && !data_in) cov[CovWriteDataLast]++;
        if (head && data_in && !pads_in) cov[CovWritePadsLast]++;
        if (head && pads_in && data_in && !u_dut.u_wr.write_space) cov[CovStagingFull]++;
      end
      if (u_dut.u_wr.skid_load) cov[CovPortSkid]++;
      if (data_wr_req_valid && !data_wr_req_ready) cov[CovMemWriteStall]++;
      if ((line_done_valid && !line_done_ready) || (line_ack_valid && !line_ack_ready)) begin
        cov[CovDoneStall]++;
      end
    end
  end

  // The memory read leaves one cycle after the pad grant when memory is ready
  int grant_cycle[Slots];
  bit read_seen[Slots];
  int grant_to_read_max = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_pad_req_valid && rd_pad_req_ready) begin
        grant_cycle[int'(rd_pad_req.tag)] = cycle;
        read_seen[int'(rd_pad_req.tag)]   = 1'b0;
      end
      if (data_rd_req_valid && !read_seen[int'(data_rd_req.tag)]) begin
        int delay;
        read_seen[int'(data_rd_req.tag)] = 1'b1;
        delay = cycle - grant_cycle[int'(data_rd_req.tag)];
        if (delay > grant_to_read_max) grant_to_read_max = delay;
      end
    end
  end

  // Sequences
  task automatic load_h();
    @(posedge clk);
    h_valid <= 1'b1;
    @(posedge clk);
    h_valid <= 1'b0;
    @(posedge clk);
    while (!powers_ready) @(posedge clk);
  endtask

  task automatic wait_idle(string what);
    int start;
    start = cycle;
    last_progress = cycle;
    while (live_count > 0 || ctr_queue.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    check(faults_expected.size() == 0, $sformatf(
          "%s: %0d expected faults not reported", what, faults_expected.size()));
    faults_expected.delete();
  endtask

  task automatic set_quiet();
    grant_percent = 100;
    mem_ready_percent = 100;
    wbuf_ready_percent = 100;
    done_ready_percent = 100;
    ctr_idle_percent = 0;
    aes_latency_min = 16;
    aes_latency_max = 16;
    mem_latency_min = 100;
    mem_latency_max = 100;
    wbuf_latency_max = 1;
    mem_paced = 1'b1;
  endtask

  task automatic set_noisy();
    grant_percent = 60;
    mem_ready_percent = 70;
    wbuf_ready_percent = 60;
    done_ready_percent = 60;
    ctr_idle_percent = 30;
    aes_latency_min = 8;
    aes_latency_max = 40;
    mem_latency_min = 2;
    mem_latency_max = 120;
    wbuf_latency_max = 50;
    mem_paced = 1'b0;
  endtask

  task automatic reset_latency();
    max_latency   = 0;
    latency_sum   = 0;
    latency_count = 0;
  endtask

  // One line of every kind and every failure on its own
  task automatic test_directed();
    int done_before;
    line_op_e ops[3] = '{LineRead, LineWrite, LineRmwRead};
    set_quiet();
    foreach (ops[i]) begin
      done_before = done_count;
      void'(issue(ops[i], 1'b0, TamperNone));
      wait_idle("directed");
      check(done_count == done_before + 1, $sformatf("op %0d round trip", ops[i]));
      void'(issue(ops[i], 1'b1, TamperNone));
      wait_idle("refused");
      check(done_count == done_before + 2, $sformatf("op %0d refused", ops[i]));
    end
    foreach (ops[i]) begin
      if (ops[i] != LineWrite) begin
        void'(issue(ops[i], 1'b0, TamperUser));
        wait_idle("tampered tag");
        void'(issue(ops[i], 1'b0, TamperData));
        wait_idle("flipped data bit");
      end
      void'(issue(ops[i], 1'b0, TamperError));
      wait_idle("memory error");
    end
  endtask

  // Reads alone at the bus rate, the budget holds on every line
  task automatic test_latency(int count);
    int start;
    int first_done;
    set_quiet();
    reset_latency();
    grant_to_read_max = 0;
    start = done_count;
    for (int i = 0; i < count; i++) begin
      while (!issue(LineRead, 1'b0, TamperNone)) @(posedge clk);
      if (ctr_queue.size() > 2) @(posedge clk);
    end
    first_done = cycle;
    wait_idle("latency");
    $display(
        "MEASURED %s: read data to line_done, %0d lines, max %0d, mean %0.2f cycles (budget %0d)",
        BuildName, latency_count, max_latency, real'(latency_sum) / real'(latency_count),
        LatencyBudget);
    check(latency_count == count, "every read latency measured");
    check(grant_to_read_max == 1, $sformatf(
          "memory read %0d cycles after its pad grant", grant_to_read_max));
    check(max_latency <= LatencyBudget, $sformatf(
          "read latency %0d above the budget of %0d", max_latency, LatencyBudget));
  endtask

  // Reads beside writes at the bus rate, the budget still holds
  task automatic test_mixed_latency(int count);
    set_quiet();
    reset_latency();
    for (int i = 0; i < count; i++) begin
      line_op_e op;
      op = chance(30) ? LineWrite : LineRead;
      while (ctr_queue.size() > 2 || !issue(op, 1'b0, TamperNone)) @(posedge clk);
    end
    wait_idle("mixed latency");
    $display(
        "MEASURED %s: read data to line_done beside writes, %0d reads, max %0d, mean %0.2f cycles",
        BuildName, latency_count, max_latency, real'(latency_sum) / real'(latency_count));
    check(max_latency <= LatencyBudget, $sformatf(
          "read latency beside writes %0d above the budget of %0d", max_latency, LatencyBudget));
  endtask

  // Two reads released together, whose beats interleave on the small build, so that their
  // lines land a cycle or two apart
  task automatic test_close_pair(int pairs);
    set_quiet();
    mem_paced = 1'b0;
    reset_latency();
    for (int i = 0; i < pairs; i++) begin
      mem_hold_reads = 1'b1;
      for (int j = 0; j < 2; j++) begin
        while (!issue(LineRead, 1'b0, TamperNone)) @(posedge clk);
      end
      repeat (200) @(posedge clk);
      mem_hold_reads = 1'b0;
      wait_idle("close pair");
    end
    $display(
        "MEASURED %s: two reads released together, %0d lines, max %0d, mean %0.2f cycles (budget %0d)",
        BuildName, latency_count, max_latency, real'(latency_sum) / real'(latency_count),
        LatencyBudget);
    check(latency_count == 2 * pairs, "every close pair latency measured");
    check(max_latency <= LatencyBudget, $sformatf(
          "close pair read latency %0d above the budget of %0d", max_latency, LatencyBudget));
  endtask

  // Sequential reads with every slot in use, lines per cycle at the output
  task automatic test_read_rate(int count);
    int start_cycle;
    int start_done;
    set_quiet();
    for (int i = 0; i < count; i++) begin
      while (ctr_queue.size() > 4 || !issue(LineRead, 1'b0, TamperNone)) @(posedge clk);
      if (i == count / 4) begin
        start_done  = done_count;
        start_cycle = cycle;
      end
    end
    $display("MEASURED %s: steady sequential reads, %0d lines in %0d cycles, %0.3f lines a cycle",
             BuildName, done_count - start_done, cycle - start_cycle,
             real'(done_count - start_done) / real'(cycle - start_cycle));
    wait_idle("read rate");
  endtask

  // Back-to-back full-line writes with a short memory, so the staging sets the rate. Then a
  // slow memory write port, which backs the staging up.
  task automatic test_write_rate(int count);
    int start_cycle;
    int start_done;
    set_quiet();
    mem_latency_min = 4;
    mem_latency_max = 4;
    for (int i = 0; i < count; i++) begin
      while (ctr_queue.size() > 4 || !issue(LineWrite, 1'b0, TamperNone)) @(posedge clk);
      if (i == count / 4) begin
        start_done  = done_count;
        start_cycle = cycle;
      end
    end
    $display("MEASURED %s: steady full-line writes, %0d lines in %0d cycles, %0.3f lines a cycle",
             BuildName, done_count - start_done, cycle - start_cycle,
             real'(done_count - start_done) / real'(cycle - start_cycle));
    wait_idle("write rate");
    mem_ready_percent = 5;
    for (int i = 0; i < count / 4; i++) begin
      while (ctr_queue.size() > 4 || !issue(LineWrite, 1'b0, TamperNone)) @(posedge clk);
    end
    wait_idle("slow memory writes");
    set_quiet();
  endtask

  // Everything at once with backpressure everywhere
  task automatic test_random(int count, bit with_faults);
    set_noisy();
    reset_latency();
    $display("random traffic from cycle %0d", cycle);
    for (int i = 0; i < count; i++) begin
      line_op_e op;
      int pick;
      int tamper;
      bit refused;
      pick = $urandom_range(9);
      op = (pick < 5) ? LineRead : (pick < 8) ? LineWrite : LineRmwRead;
      refused = with_faults && chance(5);
      tamper = TamperNone;
      if (with_faults && chance(8)) begin
        tamper = (op == LineWrite) ? TamperError : $urandom_range(TamperError, TamperData);
      end
      while (ctr_queue.size() > 4 || !issue(op, refused, tamper)) @(posedge clk);
    end
    wait_idle("random");
    $display("MEASURED %s: random traffic with backpressure, read latency max %0d mean %0.2f",
             BuildName, max_latency, real'(latency_sum) / real'(latency_count));
  endtask

  // Reset with lines in flight, then a line presented through the first cycle after it
  task automatic test_reset();
    int done_before;
    set_noisy();
    for (int i = 0; i < 40; i++) begin
      void'(issue((i % 3 == 0) ? LineWrite : LineRead, 1'b0, TamperNone));
    end
    repeat (150) @(posedge clk);
    check(ctr_accepted > 0 && live_count > 0, "traffic in flight done_before reset");
    #0.3 rst_n = 1'b0;
    reset_slots();
    set_quiet();
    drive_in_reset = 1'b1;
    void'(issue(LineRead, 1'b0, TamperNone));
    repeat (3) @(posedge clk);
    check(
        line_ctr_valid && !line_ctr_ready && !line_done_valid && !line_ack_valid &&
          !data_rd_req_valid &&
          !data_wr_req_valid && !wbuf_req_valid && !rd_pad_req_valid && !wr_pad_req_valid &&
          fault.kind == FaultNone,
        "ports quiet in reset");
    done_before = done_count;
    @(negedge clk);
    rst_n = 1'b1;
    drive_in_reset = 1'b0;
    load_h();
    wait_idle("line after reset");
    check(done_count == done_before + 1, "line from the first cycle after reset finished");
  endtask

  string vec_dir;

  initial begin
    logic [BlockWidth-1:0] pads[5][Vectors];
    string pad_names[5] = '{"mask", "pad1", "pad2", "pad3", "pad4"};
    if (!$value$plusargs("vectors=%s", vec_dir)) vec_dir = "build/line_dp/vectors";
    $readmemh({vec_dir, "/gcm_line.hex"}, vec_line);
    $readmemh({vec_dir, "/gcm_major.hex"}, vec_major);
    $readmemh({vec_dir, "/gcm_minor.hex"}, vec_minor);
    $readmemh({vec_dir, "/gcm_plaintext.hex"}, vec_plain);
    $readmemh({vec_dir, "/gcm_ciphertext.hex"}, vec_cipher);
    $readmemh({vec_dir, "/gcm_user.hex"}, vec_user);
    $readmemh({vec_dir, "/gcm_iv.hex"}, vec_iv);
    $readmemh({vec_dir, "/pow_h.hex"}, vec_h);
    for (int i = 0; i < 5; i++) begin
      logic [BlockWidth-1:0] column[Vectors];
      $readmemh({vec_dir, "/gcm_", pad_names[i], ".hex"}, column);
      for (int v = 0; v < Vectors; v++) vec_pad[i][v] = column[v];
    end
    if ($isunknown(
            vec_user[Vectors-1]
        ) || $isunknown(
            vec_pad[4][Vectors-1]
        ) || $isunknown(
            vec_h[0]
        )) begin
      $display("FAIL vectors missing in %s", vec_dir);
      $fatal(1, "vectors");
    end
    for (int v = 0; v < Vectors; v++) begin
      if (iv_vector.exists(vec_iv[v])) $fatal(1, "vector IVs repeat");
      iv_vector[vec_iv[v]] = v;
    end

    h_valid = 1'b0;
    reset_slots();
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    load_h();

    test_directed();
    test_latency(IsSmall ? 200 : 400);
    test_mixed_latency(IsSmall ? 300 : 800);
    test_close_pair(20);
    test_read_rate(IsSmall ? 300 : 1500);
    test_write_rate(IsSmall ? 200 : 400);
    test_random(IsSmall ? 800 : 2000, 1'b0);
    test_random(IsSmall ? 800 : 2000, 1'b1);
    test_reset();
    test_random(300, 1'b1);

    check(reads_held == 0, $sformatf("read-side lines held at the output for %0d cycles",
                                     reads_held));
    check(aes_jobs_total > 0 && reads_issued > 0 && writes_issued > 0,
          "traffic reached the stand-ins");
    // Reads leave one GHASH array at most every four cycles, too slowly to fill the
    // plaintext queue
    for (int c = 0; c < CovPoints; c++) begin
      $display("COVER %s: %s %0d", BuildName, cov_name[c], cov[c]);
      if (!(IsSmall && c == CovReadHeld)) begin
        check(cov[c] > 0, $sformatf("corner case not reached: %s", cov_name[c]));
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ime_line_dp tests failed");
    $finish;
  end

endmodule
