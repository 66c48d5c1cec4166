// Unit bench for ime_root: record choice, commits, and the root buffer

// Bench code: processes use blocking assignments and loose integer widths on purpose, and
// some unit outputs are left open or unread
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off PINCONNECTEMPTY */

`timescale 1ns / 1ps

module tb_ime_root;
  import ime_pkg::*;

`ifdef SMALL
  localparam ime_cfg_t Cfg = CfgSmall;
`else
  localparam ime_cfg_t Cfg = CfgLarge;
`endif

  localparam int unsigned Entries = Cfg.spec_entries;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned IdleCycles = 40;
  localparam logic [5:0] Region = 6'd30;

  typedef logic [EntryWidth-1:0] entry_t;

  logic         clk;
  logic         rst_n;
  ctl_t         ctl;
  logic         start;
  logic         boot_done;
  logic         boot_need_format;
  logic         boot_config_err;
  logic         boot_run;
  logic         boot_recover;
  logic         boot_open_fault;
  root_record_t record;
  logic         slots_read;
  logic         chain_valid;
  chain_msg_t   chain;
  logic         chain_ready;
  logic         expect_valid;
  expect_rec_t  expect_rec;
  logic         expect_ready;
  logic         end_valid;
  end_rec_t     end_rec;
  logic         end_ready;
  logic         release_valid;
  release_t     release_rec;
  entry_t       root;
  logic         root_load;
  entry_t       root_value;
  logic         running;
  logic         lock;
  logic         meta_fail;
  logic         inc_pending;
  logic         writes_open;
  logic         quiet;
  logic [3:0]   stop_loss_bound;
  logic         commit_valid;
  rec_state_e   commit_state;
  logic         commit_ready;
  nv_req_t      nv_req;
  nv_rsp_t      nv_rsp;
  logic [GenerationWidth-1:0] generation;
  logic [31:0]  record_seq;
  logic         busy;
  logic         fault_valid;
  fault_t       fault;

  ime_root #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ctl_i             (ctl),
      .start_i           (start),
      .read_slots_i      (1'b0),
      .boot_done_o       (boot_done),
      .boot_need_format_o(boot_need_format),
      .boot_config_err_o (boot_config_err),
      .boot_run_o        (boot_run),
      .boot_recover_o    (boot_recover),
      .boot_open_fault_o (boot_open_fault),
      .record_o          (record),
      .slots_read_o      (slots_read),
      .chain_valid_i     (chain_valid),
      .chain_i           (chain),
      .chain_ready_o     (chain_ready),
      .expect_valid_o    (expect_valid),
      .expect_o          (expect_rec),
      .expect_ready_i    (expect_ready),
      .end_valid_o       (end_valid),
      .end_o             (end_rec),
      .end_ready_i       (end_ready),
      .release_valid_i   (release_valid),
      .release_i         (release_rec),
      .root_o            (root),
      .root_load_i       (root_load),
      .root_value_i      (root_value),
      .running_i         (running),
      .lock_i            (lock),
      .meta_fail_i       (meta_fail),
      .inc_pending_i     (inc_pending),
      .writes_open_o     (writes_open),
      .quiet_i           (quiet),
      .stop_loss_bound_i (stop_loss_bound),
      .commit_valid_i    (commit_valid),
      .commit_state_i    (commit_state),
      .commit_ready_o    (commit_ready),
      .nv_req_o          (nv_req),
      .nv_rsp_i          (nv_rsp),
      .generation_o      (generation),
      .record_seq_o      (record_seq),
      .busy_o            (busy),
      .fault_valid_o     (fault_valid),
      .fault_o           (fault)
  );

  `include "ime_bench_tests.svh"

  task automatic finish_test(string name, int unsigned errors_before);
    count_test(name, errors - errors_before);
  endtask

  // ---------------------------------------------------------------------------------------
  // Non-volatile record port: two slots, a write is atomic when taken, one read at a time
  // ---------------------------------------------------------------------------------------

  logic [RecordWidth-1:0] slot_q[2];
  int unsigned            nv_ready_pct;
  int unsigned            nv_writes;
  logic                   last_write_slot;
  root_record_t           last_write;
  int                     read_due;
  logic                   read_slot;

  always @(negedge clk) nv_rsp.ready = ($urandom % 100) < nv_ready_pct;

  always @(posedge clk) begin
    nv_rsp.rvalid <= 1'b0;
    if (read_due > 0) begin
      read_due--;
      if (read_due == 0) begin
        nv_rsp.rvalid <= 1'b1;
        nv_rsp.rdata  <= slot_q[read_slot];
      end
    end
    if (rst_n && nv_req.valid && nv_rsp.ready) begin
      if (nv_req.write) begin
        slot_q[nv_req.slot] = nv_req.data;
        nv_writes++;
        last_write_slot = nv_req.slot;
        last_write = root_record_t'(nv_req.data);
      end else begin
        if (read_due > 0) fail("second record read while one is outstanding");
        read_due  = 1 + $urandom % 4;
        read_slot = nv_req.slot;
      end
    end
  end

  function automatic root_record_t make_record(rec_state_e state, logic [31:0] seq,
                                                logic [31:0] magic, logic [5:0] region);
    root_record_t rec;
    rec             = '0;
    rec.magic       = magic;
    rec.seq         = seq;
    rec.root        = {$urandom, $urandom};
    rec.state       = state;
    rec.generation  = GenerationWidth'($urandom);
    rec.region_log2 = 8'(region);
    rec.stop_loss   = 8'(1 + $urandom % 8);
    return rec;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reference for the boot choice, from the record port rules
  // ---------------------------------------------------------------------------------------

  typedef enum int {
    ExpNeedFormat,
    ExpConfigErr,
    ExpRun,
    ExpRecover,
    ExpOpenFault
  } expected_e;

  function automatic bit spec_valid(root_record_t rec);
    return rec.magic == 32'h494D_4531 &&
           (rec.state == 8'h01 || rec.state == 8'h02 || rec.state == 8'h03 || rec.state == 8'h04);
  endfunction

  // The difference modulo 2^32 lies in 1 to 2^31-1, slot 0 wins a tie
  function automatic bit spec_newer(logic [31:0] a, logic [31:0] b);
    logic [31:0] d;
    d = a - b;
    return d >= 1 && d <= 32'h7FFF_FFFF;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    start = 1'b0;
    commit_valid = 1'b0;
    chain_valid = 1'b0;
    release_valid = 1'b0;
    root_load = 1'b0;
    running = 1'b0;
    lock = 1'b0;
    meta_fail = 1'b0;
    inc_pending = 1'b0;
    quiet = 1'b0;
    read_due = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic boot(output int unsigned cycles);
    cycles = 0;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!boot_done && cycles < 200) begin
      @(negedge clk);
      cycles++;
    end
  endtask

  task automatic commit(rec_state_e state);
    int unsigned n;
    commit_valid = 1'b1;
    commit_state = state;
    n = 0;
    do begin
      @(posedge clk);
      n++;
    end while (!commit_ready && n < 400);
    @(negedge clk);
    commit_valid = 1'b0;
    if (n >= 400) fail("commit request never taken");
  endtask

  // Every pair of slot contents, newest of each kind, seq order and wrap, region match
  task automatic test_record_choice();
    int unsigned e0;
    root_record_t kinds[7];
    logic [31:0]  seqs[4][2];
    e0 = errors;
    seqs[0] = '{32'd5, 32'd6};
    seqs[1] = '{32'd9, 32'd8};
    seqs[2] = '{32'd7, 32'd7};
    seqs[3] = '{32'h0000_0002, 32'hFFFF_FFFE};
    for (int k0 = 0; k0 < 7; k0++) begin
      for (int k1 = 0; k1 < 7; k1++) begin
        for (int s = 0; s < 4; s++) begin
          for (int r = 0; r < 2; r++) begin
            root_record_t rec[2];
            int           kind[2];
            bit           v[2];
            int           pick;
            expected_e    want;
            int unsigned  cycles;
            kind[0] = k0;
            kind[1] = k1;
            for (int i = 0; i < 2; i++) begin
              case (kind[i])
                0: rec[i] = make_record(RecClean, seqs[s][i], 32'h1234_5678, Region);
                1: rec[i] = make_record(rec_state_e'(8'h00), seqs[s][i], RecordMagic, Region);
                2: rec[i] = make_record(RecClean, seqs[s][i], RecordMagic, (r == 0) ? Region : Region + 1);
                3: rec[i] = make_record(RecClosed, seqs[s][i], RecordMagic, (r == 0) ? Region : Region - 1);
                4: rec[i] = make_record(RecOpen, seqs[s][i], RecordMagic, Region);
                5: rec[i] = make_record(RecFormatting, seqs[s][i], RecordMagic, Region);
                default: rec[i] = make_record(rec_state_e'(8'h07), seqs[s][i], RecordMagic, Region);
              endcase
              v[i] = spec_valid(rec[i]);
              slot_q[i] = rec[i];
            end
            if (!v[0] && !v[1]) pick = -1;
            else if (v[0] && v[1]) pick = spec_newer(rec[1].seq, rec[0].seq) ? 1 : 0;
            else pick = v[1] ? 1 : 0;
            if (pick < 0 || rec[pick].state == RecFormatting) want = ExpNeedFormat;
            else if (rec[pick].state == RecOpen) want = ExpOpenFault;
            else if (rec[pick].region_log2 != 8'(Region)) want = ExpConfigErr;
            else if (rec[pick].state == RecClean) want = ExpRun;
            else want = ExpRecover;

            reset_dut();
            nv_ready_pct = 50;
            boot(cycles);
            if (!boot_done) begin
              fail($sformatf("no boot outcome for kinds %0d/%0d", k0, k1));
              continue;
            end
            if (boot_need_format != (want == ExpNeedFormat) ||
                boot_config_err != (want == ExpConfigErr) || boot_run != (want == ExpRun) ||
                boot_recover != (want == ExpRecover) || boot_open_fault != (want == ExpOpenFault)) begin
              fail($sformatf("kinds %0d/%0d seqs %0d: outcome %b%b%b%b%b, expected %s", k0, k1, s,
                             boot_need_format, boot_config_err, boot_run, boot_recover,
                             boot_open_fault, want.name()));
            end
            if ((want == ExpOpenFault) != (fault_valid && fault.kind == FaultOpenRecord)) begin
              fail("FaultOpenRecord raised without an OPEN record or missing with one");
            end
            @(negedge clk);
            if (pick >= 0 && (record != rec[pick] || record_seq != rec[pick].seq ||
                              generation != rec[pick].generation)) begin
              fail($sformatf("kinds %0d/%0d: newest record not reported", k0, k1));
            end
            if ((want == ExpRun || want == ExpRecover) && root != rec[pick].root) begin
              fail("root register not loaded from the record");
            end
            // The next commit goes to the other slot with the next seq
            ctl.region_log2 = Region;
            commit(RecClosed);
            if (last_write_slot != ((pick < 0) ? 1'b0 : !pick[0]) ||
                last_write.seq != ((pick < 0) ? 32'd1 : rec[pick].seq + 1) ||
                last_write.magic != RecordMagic || last_write.state != RecClosed) begin
              fail($sformatf("kinds %0d/%0d: commit to slot %0d seq %0d", k0, k1,
                             last_write_slot, last_write.seq));
            end
          end
        end
      end
    end
    finish_test("record_choice_every_slot_combination", e0);
  endtask

  // After a clean boot the first increment waits for a durable OPEN record
  task automatic test_open_before_write();
    int unsigned e0;
    int unsigned writes0;
    int unsigned cycles;
    root_record_t clean;
    e0 = errors;
    clean = make_record(RecClean, 32'd40, RecordMagic, Region);
    slot_q[0] = clean;
    slot_q[1] = make_record(RecClosed, 32'd39, RecordMagic, Region);
    reset_dut();
    nv_ready_pct = 100;
    boot(cycles);
    if (!boot_run) fail("clean record did not boot to run");
    running = 1'b1;
    quiet = 1'b1;
    repeat (3 * IdleCycles) @(negedge clk);
    if (nv_writes != 0 && last_write.seq > 40) fail("clean boot committed without an increment");
    nv_ready_pct = 0;
    writes0 = nv_writes;
    inc_pending = 1'b1;
    quiet = 1'b0;
    repeat (30) @(negedge clk);
    if (writes_open) fail("writes open before the OPEN record is durable");
    nv_ready_pct = 100;
    while (!writes_open) @(negedge clk);
    if (nv_writes != writes0 + 1 || last_write.state != RecOpen || last_write.seq != 41 ||
        last_write_slot != 1'b1) begin
      fail("OPEN record not committed to the other slot with the next seq");
    end
    inc_pending = 1'b0;

    // Quiet again: CLOSED, then an increment during a slow CLOSED commit waits for both
    quiet = 1'b1;
    nv_ready_pct = 0;
    repeat (IdleCycles + 5) @(negedge clk);
    if (writes_open) fail("writes stay open while a CLOSED commit is in progress");
    inc_pending = 1'b1;
    quiet = 1'b0;
    repeat (10) @(negedge clk);
    nv_ready_pct = 100;
    while (!writes_open) @(negedge clk);
    if (last_write.state != RecOpen || slot_q[0][127:120] != RecClosed ||
        slot_q[1][127:120] != RecOpen) begin
      fail("an increment during a CLOSED commit did not wait for CLOSED and then OPEN");
    end
    inc_pending = 1'b0;
    running = 1'b0;
    finish_test("open_record_before_first_increment", e0);
  endtask

  // CLOSED after IDLE_CYCLES of quiet, only when OPEN or the root changed
  task automatic test_idle_commit();
    int unsigned e0;
    int unsigned writes0;
    int unsigned cycles;
    e0 = errors;
    slot_q[0] = make_record(RecOpen, 32'd3, 32'h0, Region);
    slot_q[1] = make_record(RecClean, 32'd12, RecordMagic, Region);
    reset_dut();
    nv_ready_pct = 100;
    boot(cycles);
    running = 1'b1;
    stop_loss_bound = 4'd6;

    // Root changes through a trusted update, then stays quiet for less than the idle time
    chain_valid = 1'b1;
    chain = '{op: ChainUpd, spec: 1'b0, child_fetched: 1'b0, seq: '0, index: '0, entry: 64'hABCD};
    @(negedge clk);
    chain_valid = 1'b0;
    writes0 = nv_writes;
    quiet = 1'b1;
    repeat (IdleCycles - 10) @(negedge clk);
    quiet = 1'b0;
    @(negedge clk);
    quiet = 1'b1;
    repeat (IdleCycles - 5) @(negedge clk);
    if (nv_writes != writes0) fail("idle commit before the idle time");
    repeat (20) @(negedge clk);
    if (nv_writes != writes0 + 1 || last_write.state != RecClosed || last_write.root != 64'hABCD ||
        last_write.stop_loss != 8'd6 || last_write.seq != 13) begin
      fail("idle commit missing or wrong after a root change");
    end
    repeat (3 * IdleCycles) @(negedge clk);
    if (nv_writes != writes0 + 1) fail("idle commit repeated with nothing changed");

    // A failed metadata check withholds it, a lock without one does not
    chain_valid = 1'b1;
    chain.entry = 64'h1234;
    @(negedge clk);
    chain_valid = 1'b0;
    lock = 1'b1;
    meta_fail = 1'b1;
    repeat (3 * IdleCycles) @(negedge clk);
    if (nv_writes != writes0 + 1) fail("commit despite a failed metadata check");
    meta_fail = 1'b0;
    repeat (3 * IdleCycles) @(negedge clk);
    if (nv_writes != writes0 + 2 || last_write.root != 64'h1234) fail("lock without failure did not commit");
    running = 1'b0;
    lock = 1'b0;
    finish_test("idle_commit", e0);
  endtask

  // Under lock the CLOSED record waits for the buffered root and the live work, not for the
  // idle time, which is set to its largest useful value here
  task automatic test_lock_commit();
    int unsigned e0;
    int unsigned writes0;
    int unsigned cycles;
    int unsigned wait_cycles;
    e0 = errors;
    slot_q[0] = make_record(RecClosed, 32'd20, RecordMagic, Region);
    slot_q[1] = make_record(RecClosed, 32'd19, RecordMagic, Region);
    reset_dut();
    ctl.idle_cycles = 32'h7FFF_FFFF;
    nv_ready_pct = 100;
    boot(cycles);
    running = 1'b1;

    // OPEN for a write, whose chain waits in the root buffer for its release
    inc_pending = 1'b1;
    while (!writes_open) @(negedge clk);
    inc_pending = 1'b0;
    chain_valid = 1'b1;
    chain = '{op: ChainUpd, spec: 1'b1, child_fetched: 1'b0, seq: 10'd5, index: '0,
              entry: 64'h5151};
    @(negedge clk);
    chain_valid = 1'b0;
    writes0 = nv_writes;
    lock = 1'b1;
    repeat (50) @(negedge clk);
    if (nv_writes != writes0) fail("lock commit with the live work not ended");
    quiet = 1'b1;
    repeat (50) @(negedge clk);
    if (nv_writes != writes0) fail("lock commit with a chain still buffered");

    // The release ends the last chain, and the record follows within a few cycles
    release_valid = 1'b1;
    release_rec = '{seq: 10'd5, early: 1'b0};
    @(negedge clk);
    release_valid = 1'b0;
    wait_cycles = 0;
    while (nv_writes == writes0 && wait_cycles < 20) begin
      @(negedge clk);
      wait_cycles++;
    end
    if (nv_writes != writes0 + 1 || last_write.state != RecClosed || last_write.root != 64'h5151 ||
        last_write.seq != 22) begin
      fail("lock commit missing or wrong after the last chain ended");
    end
    repeat (100) @(negedge clk);
    if (nv_writes != writes0 + 1) fail("lock commit repeated with nothing changed");
    running = 1'b0;
    lock = 1'b0;
    quiet = 1'b0;

    // After a failed metadata check nothing is committed, even once everything is quiet
    slot_q[0] = make_record(RecClosed, 32'd30, RecordMagic, Region);
    slot_q[1] = make_record(RecClosed, 32'd29, RecordMagic, Region);
    reset_dut();
    nv_ready_pct = 100;
    boot(cycles);
    running = 1'b1;
    inc_pending = 1'b1;
    while (!writes_open) @(negedge clk);
    inc_pending = 1'b0;
    chain_valid = 1'b1;
    chain = '{op: ChainUpd, spec: 1'b0, child_fetched: 1'b0, seq: '0, index: '0, entry: 64'h7777};
    @(negedge clk);
    chain_valid = 1'b0;
    writes0 = nv_writes;
    lock = 1'b1;
    meta_fail = 1'b1;
    quiet = 1'b1;
    repeat (200) @(negedge clk);
    if (nv_writes != writes0) fail("lock commit despite a failed metadata check");
    running = 1'b0;
    lock = 1'b0;
    meta_fail = 1'b0;
    quiet = 1'b0;
    ctl.idle_cycles = IdleCycles;
    finish_test("lock_commit_without_idle_time", e0);
  endtask

  // Reads are not inputs here. Idle time counts only while quiet_i is high and nothing is
  // buffered or arriving, and a VERI chain at the root is live work that restarts it.
  task automatic test_idle_restart();
    int unsigned e0;
    int unsigned writes0;
    int unsigned cycles;
    int unsigned gap;
    e0 = errors;
    slot_q[0] = make_record(RecClosed, 32'd60, RecordMagic, Region);
    slot_q[1] = '0;
    reset_dut();
    nv_ready_pct = 100;
    boot(cycles);
    running = 1'b1;
    inc_pending = 1'b1;
    while (!writes_open) @(negedge clk);
    inc_pending = 1'b0;
    writes0 = nv_writes;
    quiet = 1'b1;

    // A VERI chain every IdleCycles/2 holds the commit back, however long it goes on
    for (int i = 0; i < 8; i++) begin
      repeat (IdleCycles / 2) @(negedge clk);
      chain_valid = 1'b1;
      chain = '{op: ChainVeri, spec: 1'b0, child_fetched: 1'b1, seq: 10'(100 + i), index: '0,
                entry: '0};
      @(negedge clk);
      chain_valid = 1'b0;
    end
    if (nv_writes != writes0) fail("idle commit while VERI chains kept arriving");

    // Then the commit comes IdleCycles after the last one
    gap = 0;
    while (nv_writes == writes0 && gap < 4 * IdleCycles) begin
      @(negedge clk);
      gap++;
    end
    if (nv_writes != writes0 + 1 || last_write.state != RecClosed) fail("no idle commit after the chains");
    if (gap < IdleCycles || gap > IdleCycles + 8) begin
      fail($sformatf("idle commit %0d cycles after the last chain, expected about %0d", gap,
                     IdleCycles));
    end
    running = 1'b0;
    quiet = 1'b0;
    finish_test("idle_time_restarts_on_live_work", e0);
  endtask

  // Commits asked for by other units, a format first reads the slots and takes a new generation
  task automatic test_requested_commits();
    int unsigned e0;
    root_record_t r0;
    e0 = errors;
    r0 = make_record(RecClosed, 32'd100, RecordMagic, Region);
    r0.generation = 16'd7;
    slot_q[0] = r0;
    slot_q[1] = make_record(RecClosed, 32'd99, RecordMagic, Region);
    reset_dut();
    nv_ready_pct = 40;
    commit(RecFormatting);
    if (!slots_read) fail("format commit did not read the slots first");
    if (last_write.state != RecFormatting || last_write.generation != 16'd8 ||
        last_write.seq != 101 || last_write_slot != 1'b1) begin
      fail("formatting record wrong");
    end
    root_value = 64'hFEED_F00D;
    root_load = 1'b1;
    @(negedge clk);
    root_load = 1'b0;
    commit(RecClosed);
    if (last_write.state != RecClosed || last_write.generation != 16'd8 ||
        last_write.root != 64'hFEED_F00D || last_write.seq != 102 || last_write_slot != 1'b0) begin
      fail("closed record after format wrong");
    end
    commit(RecClean);
    if (last_write.state != RecClean || last_write.seq != 103) fail("clean record wrong");
    finish_test("requested_commits_and_format_generation", e0);
  endtask

  // ---------------------------------------------------------------------------------------
  // Root buffer against a queue model
  // ---------------------------------------------------------------------------------------

  typedef struct {
    logic [SeqWidth-1:0] seq;
    entry_t              root;
  } model_entry_t;

  task automatic test_root_buffer();
    int unsigned    e0;
    int unsigned    cycles;
    model_entry_t   model[$];
    entry_t         model_root;
    logic [SeqWidth-1:0] seq;
    expect_rec_t    want_expect[$];
    end_rec_t       want_end[$];
    int unsigned    full_seen;
    e0 = errors;
    slot_q[0] = make_record(RecClean, 32'd1, RecordMagic, Region);
    slot_q[1] = '0;
    reset_dut();
    nv_ready_pct = 100;
    boot(cycles);
    model_root = slot_q[0][191:128];
    seq = 10'd1000;
    full_seen = 0;
    fork
      // One loop drives chains and releases, so the model sees them in the unit's order:
      // a chain taken in a cycle meets the buffer before that cycle's release
      begin
        bit pending;
        pending = 1'b0;
        for (int i = 0; i < 3000; i++) begin
          bit took;
          if (!pending && i < 2400 && ($urandom % 3) != 0) begin
            bit upd;
            upd         = ($urandom % 3) != 0;
            chain_valid = 1'b1;
            chain       = '{op: upd ? ChainUpd : ChainVeri, spec: ($urandom % 3) != 0,
                            child_fetched: !upd || ($urandom % 2), seq: seq, index: '0,
                            entry: {$urandom, $urandom}};
            pending     = 1'b1;
          end
          release_valid = 1'b0;
          if (model.size() > 0 && ($urandom % 4) == 0) begin
            int n;
            n = $urandom % model.size();
            release_valid = 1'b1;
            release_rec   = '{seq: model[n].seq + (($urandom % 2) ? 1'b1 : 1'b0), early: 1'b0};
            if (!seq_le(release_rec.seq, seq - 1'b1)) release_rec.seq = seq - 1'b1;
          end else if (($urandom % 8) == 0) begin
            // An early release fills a counter MSHR only and pops nothing here
            release_valid = 1'b1;
            release_rec   = '{seq: seq - 1'b1, early: 1'b1};
          end
          @(posedge clk);
          took = chain_valid && chain_ready;
          if (chain_valid && !chain_ready && model.size() == Entries) full_seen++;
          if (took) begin
            if (chain.child_fetched) begin
              want_expect.push_back('{seq: chain.seq, level: LevelWidth'(Cfg.tree_levels),
                                      entry: (model.size() > 0) ? model[$].root : model_root});
            end
            want_end.push_back('{seq: chain.seq, level: LevelWidth'(Cfg.tree_levels + 1),
                                 trusted: chain.op == ChainVeri && model.size() == 0});
            if (chain.op == ChainUpd) begin
              if (!chain.spec && model.size() == 0) model_root = chain.entry;
              else model.push_back('{chain.seq, chain.entry});
            end
            seq++;
          end
          if (release_valid && !release_rec.early) begin
            while (model.size() > 0 && seq_le(model[0].seq, release_rec.seq)) begin
              model_root = model[0].root;
              void'(model.pop_front());
            end
          end
          @(negedge clk);
          if (took) begin
            chain_valid = 1'b0;
            pending     = 1'b0;
          end
          if (root != model_root) fail($sformatf("root %h, expected %h", root, model_root));
        end
        chain_valid   = 1'b0;
        release_valid = 1'b0;
      end
      // Records toward the verifier
      begin
        for (int i = 0; i < 3200; i++) begin
          @(negedge clk);
          expect_ready = ($urandom % 100) < 60;
          end_ready    = ($urandom % 100) < 60;
          @(posedge clk);
          if (expect_valid && expect_ready) begin
            if (want_expect.size() == 0 || expect_rec != want_expect[0]) begin
              fail($sformatf("expect record seq %0d entry %h unexpected", expect_rec.seq,
                             expect_rec.entry));
            end
            if (want_expect.size() > 0) void'(want_expect.pop_front());
          end
          if (end_valid && end_ready) begin
            if (want_end.size() == 0 || end_rec != want_end[0]) begin
              fail($sformatf("end record seq %0d trusted %0b unexpected", end_rec.seq,
                             end_rec.trusted));
            end
            if (want_end.size() > 0) void'(want_end.pop_front());
          end
        end
        expect_ready = 1'b1;
        end_ready    = 1'b1;
      end
    join
    // Drain what is left
    while (model.size() > 0) begin
      release_valid = 1'b1;
      release_rec   = '{seq: seq - 1'b1, early: 1'b0};
      @(posedge clk);
      while (model.size() > 0) begin
        model_root = model[0].root;
        void'(model.pop_front());
      end
      @(negedge clk);
      release_valid = 1'b0;
    end
    @(negedge clk);
    if (root != model_root || busy) fail("root buffer did not drain to the newest root");
    if (want_expect.size() != 0 || want_end.size() != 0) fail("records missing");
    if (full_seen == 0) fail("root buffer never filled");
    finish_test("root_buffer_pops_and_expected_entries", e0);
  endtask

  // Reset while a commit waits for the port, then a start in the first cycle after reset
  task automatic test_reset();
    int unsigned e0;
    int unsigned cycles;
    e0 = errors;
    slot_q[0] = make_record(RecClosed, 32'd50, RecordMagic, Region);
    slot_q[1] = make_record(RecOpen, 32'd49, RecordMagic, Region);
    reset_dut();
    nv_ready_pct = 0;
    commit_valid = 1'b1;
    commit_state = RecClosed;
    repeat (20) @(negedge clk);
    nv_ready_pct = 100;
    rst_n = 1'b0;
    commit_valid = 1'b0;
    read_due = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    cycles = 0;
    while (!boot_done && cycles < 200) begin
      @(negedge clk);
      cycles++;
    end
    if (!boot_recover || record.seq != 50) fail("boot after reset did not recover from seq 50");
    finish_test("reset_and_start_in_first_cycle", e0);
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    nv_writes = 0;
    nv_ready_pct = 100;
    read_due = 0;
    ctl = '0;
    ctl.region_log2 = Region;
    ctl.idle_cycles = IdleCycles;
    ctl.stop_loss = 4'd4;
    stop_loss_bound = 4'd4;
    start = 1'b0;
    chain = '0;
    chain_valid = 1'b0;
    release_rec = '0;
    release_valid = 1'b0;
    expect_ready = 1'b1;
    end_ready = 1'b1;
    root_value = '0;
    commit_state = RecClosed;
    nv_rsp = '0;

    test_record_choice();
    test_open_before_write();
    test_idle_commit();
    test_lock_commit();
    test_idle_restart();
    test_requested_commits();
    test_root_buffer();
    test_reset();

    end_bench("ime_root");
  end

endmodule

/* verilator lint_on PINCONNECTEMPTY */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on BLKSEQ */
