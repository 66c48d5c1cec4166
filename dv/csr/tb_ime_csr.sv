// Unit testbench of ime_csr

// The bench keeps its two modules in one file and updates its model with blocking
// assignments in clocked processes.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off BLKSEQ */

module tb_csr_bench #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    parameter logic [31:0] BuildValue = 32'h0011_2600,
    parameter string ConfigName = "large"
) (
    output bit done_o,
    output int passed_o,
    output int failed_o
);

  localparam int NumFaults = 3;
  localparam int WatchdogCycles = 200_000;
  localparam logic [5:0] RegionMax = 6'(Cfg.region_log2_max);

  // Register map
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00c;
  localparam logic [11:0] RegRegion = 12'h010;
  localparam logic [11:0] RegMetaBaseLo = 12'h014;
  localparam logic [11:0] RegMetaBaseHi = 12'h018;
  localparam logic [11:0] RegStopLoss = 12'h01c;
  localparam logic [11:0] RegIdleCycles = 12'h020;
  localparam logic [11:0] RegIrqStatus = 12'h024;
  localparam logic [11:0] RegIrqEnable = 12'h028;
  localparam logic [11:0] RegFaultInfo = 12'h030;
  localparam logic [11:0] RegFaultAddrLo = 12'h034;
  localparam logic [11:0] RegFaultAddrHi = 12'h038;
  localparam logic [11:0] RegRootLo = 12'h03c;
  localparam logic [11:0] RegRootHi = 12'h040;
  localparam logic [11:0] RegRecordSeq = 12'h044;
  localparam logic [11:0] RegGeneration = 12'h048;

  // STATUS and IRQ bits
  localparam logic [4:0] StLocked = 5'd7;
  localparam logic [4:0] StDrainDone = 5'd8;
  localparam logic [4:0] StConfigErr = 5'd10;
  localparam logic [4:0] StKeyRefused = 5'd11;
  localparam logic [4:0] StCmdRefused = 5'd12;
  localparam logic [4:0] IrqFault = 5'd0;
  localparam logic [4:0] IrqKeyRefused = 5'd1;
  localparam logic [4:0] IrqDrainDone = 5'd2;
  localparam logic [4:0] IrqCmdRefused = 5'd3;

  localparam logic [3:0] Stopped = 4'd0;
  localparam logic [3:0] Booting = 4'd1;
  localparam logic [3:0] Running = 4'd4;
  localparam logic [3:0] Draining = 4'd5;
  localparam logic [3:0] ShuttingDown = 4'd6;
  localparam logic [3:0] Halted = 4'd7;

  logic                     clk;
  logic                     rst_n;
  ime_pkg::apb_req_t        apb_req;
  ime_pkg::apb_rsp_t        apb_rsp;
  ime_pkg::key_req_t        key_req;
  logic                     key_ready;
  ime_pkg::key_req_t        aes_key;
  ime_pkg::ctl_t            ctl;
  logic                     start;
  logic                     format;
  logic                     shutdown;
  logic              [ 3:0] state;
  logic                     data_key_loaded;
  logic                     tree_key_loaded;
  logic                     keys_ready;
  logic                     lock_in;
  logic                     drain_done;
  logic                     need_format;
  logic                     config_err;
  logic                     cmd_refused;
  logic              [63:0] root;
  logic              [31:0] record_seq;
  logic              [15:0] generation;
  ime_pkg::fault_t          fault           [NumFaults];
  logic                     lock_out;
  logic                     irq;

  ime_csr #(
      .Cfg      (Cfg),
      .apb_req_t(ime_pkg::apb_req_t),
      .apb_rsp_t(ime_pkg::apb_rsp_t),
      .NumFaults(NumFaults)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .key_req_i        (key_req),
      .key_ready_o      (key_ready),
      .aes_key_o        (aes_key),
      .ctl_o            (ctl),
      .start_o          (start),
      .format_o         (format),
      .shutdown_o       (shutdown),
      .state_i          (state),
      .data_key_loaded_i(data_key_loaded),
      .tree_key_loaded_i(tree_key_loaded),
      .keys_ready_i     (keys_ready),
      .lock_i           (lock_in),
      .drain_done_i     (drain_done),
      .need_format_i    (need_format),
      .config_err_i     (config_err),
      .cmd_refused_i    (cmd_refused),
      .root_i           (root),
      .record_seq_i     (record_seq),
      .generation_i     (generation),
      .fault_i          (fault),
      .lock_o           (lock_out),
      .irq_o            (irq)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int passed;
  int failed;
  int cycle;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s [%0d] %s", ConfigName, cycle, what);
    end
  endfunction

  // Watchdog and pulse monitors
  int start_pulses;
  int format_pulses;
  int shutdown_pulses;
  int keys_forwarded;
  ime_pkg::key_sel_e last_sel;
  logic [255:0] last_key;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL %s watchdog after %0d cycles", ConfigName, cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      check(
          !apb_rsp.pready && !key_ready && !irq && !aes_key.valid && !(start || format || shutdown),
          "nothing taken or offered in reset");
    end
    if (start) start_pulses++;
    if (format) format_pulses++;
    if (shutdown) shutdown_pulses++;
    if (aes_key.valid) begin
      keys_forwarded++;
      last_sel = aes_key.sel;
      last_key = aes_key.key;
    end
  end

  // APB master, setup then access phase
  task automatic apb_access(logic [11:0] addr, bit write, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic slverr);
    @(negedge clk);
    apb_req.paddr = addr;
    apb_req.pwrite = write;
    apb_req.pwdata = wdata;
    apb_req.pstrb = write ? 4'hf : 4'h0;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(posedge clk);
    while (!apb_rsp.pready) @(posedge clk);
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused_rdata;
    logic slverr;
    apb_access(addr, 1'b1, data, unused_rdata, slverr);
    check(!slverr, $sformatf("write of 0x%03h without PSLVERR", addr));
  endtask

  task automatic expect_read(logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] rdata;
    logic slverr;
    apb_access(addr, 1'b0, '0, rdata, slverr);
    check(!slverr, $sformatf("read of %s without PSLVERR", what));
    check(rdata == want, $sformatf("%s reads 0x%08h, want 0x%08h", what, rdata, want));
  endtask

  task automatic expect_bits(logic [11:0] addr, logic [4:0] bit_index, logic want, string what);
    logic [31:0] rdata;
    logic slverr;
    apb_access(addr, 1'b0, '0, rdata, slverr);
    check(!slverr, $sformatf("read of %s without PSLVERR", what));
    check(rdata[bit_index] == want, $sformatf("%s is %0d, want %0d", what, rdata[bit_index], want));
  endtask

  task automatic set_inputs_idle();
    state = Stopped;
    data_key_loaded = 1'b0;
    tree_key_loaded = 1'b0;
    keys_ready = 1'b0;
    lock_in = 1'b0;
    drain_done = 1'b0;
    need_format = 1'b0;
    config_err = 1'b0;
    cmd_refused = 1'b0;
    root = 64'h0123_4567_89ab_cdef;
    record_seq = 32'h0000_0042;
    generation = 16'h0003;
    key_req = '0;
    for (int f = 0; f < NumFaults; f++) fault[f] = '0;
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic report_faults(ime_pkg::fault_t f0, ime_pkg::fault_t f1, ime_pkg::fault_t f2);
    @(negedge clk);
    fault[0] = f0;
    fault[1] = f1;
    fault[2] = f2;
    @(negedge clk);
    for (int f = 0; f < NumFaults; f++) fault[f] = '0;
  endtask

  function automatic ime_pkg::fault_t make_fault(ime_pkg::fault_kind_e kind, logic [3:0] level,
                                                 logic [39:0] index);
    ime_pkg::fault_t f;
    f.kind  = kind;
    f.level = level;
    f.index = index;
    return f;
  endfunction

  // Reset values, read-only registers and the unmapped space
  task automatic test_reset_values();
    logic [31:0] rdata;
    logic slverr;
    logic [11:0] unlisted[4];
    unlisted = '{12'h02c, 12'h04c, 12'h100, 12'hffc};
    expect_read(RegId, 32'h494d_4531, "ID");
    expect_read(RegBuild, BuildValue, "BUILD");
    expect_read(RegCtrl, 32'h0, "CTRL");
    expect_read(RegStatus, 32'h0, "STATUS");
    expect_read(RegRegion, 32'(RegionMax), "REGION");
    expect_read(RegMetaBaseLo, 32'h0, "META_BASE_LO");
    expect_read(RegMetaBaseHi, 32'h0, "META_BASE_HI");
    expect_read(RegStopLoss, 32'd4, "STOP_LOSS");
    expect_read(RegIdleCycles, 32'd1024, "IDLE_CYCLES");
    expect_read(RegIrqStatus, 32'h0, "IRQ_STATUS");
    expect_read(RegIrqEnable, 32'h0, "IRQ_ENABLE");
    expect_read(RegFaultInfo, 32'h0, "FAULT_INFO");
    expect_read(RegFaultAddrLo, 32'h0, "FAULT_ADDR_LO");
    expect_read(RegFaultAddrHi, 32'h0, "FAULT_ADDR_HI");
    expect_read(RegRootLo, 32'h89ab_cdef, "ROOT_LO");
    expect_read(RegRootHi, 32'h0123_4567, "ROOT_HI");
    expect_read(RegRecordSeq, 32'h42, "RECORD_SEQ");
    expect_read(RegGeneration, 32'h3, "GENERATION");
    check(
        ctl.region_log2 == RegionMax && ctl.meta_base == '0 && ctl.stop_loss == 4'd4 &&
          ctl.idle_cycles == 32'd1024,
        "ctl_o reset values");

    // Unlisted addresses
    foreach (unlisted[i]) begin
      logic [11:0] addr;
      addr = unlisted[i];
      apb_access(addr, 1'b0, '0, rdata, slverr);
      check(slverr && rdata == 0, $sformatf("read of 0x%03h answers PSLVERR and 0", addr));
      apb_access(addr, 1'b1, 32'hffff_ffff, rdata, slverr);
      check(slverr, $sformatf("write of 0x%03h answers PSLVERR", addr));
    end

    // Writes to read-only registers change nothing
    apb_write(RegId, 32'h0);
    apb_write(RegBuild, 32'h0);
    apb_write(RegStatus, 32'hffff_ffff);
    apb_write(RegFaultInfo, 32'hffff_ffff);
    apb_write(RegRootLo, 32'h0);
    expect_read(RegId, 32'h494d_4531, "ID after a write");
    expect_read(RegBuild, BuildValue, "BUILD after a write");
    expect_read(RegStatus, 32'h0, "STATUS after a write");
    expect_read(RegFaultInfo, 32'h0, "FAULT_INFO after a write");
    expect_read(RegRootLo, 32'h89ab_cdef, "ROOT_LO after a write");

    // The byte offset is ignored
    expect_read(RegId | 12'h3, 32'h494d_4531, "ID at byte offset 3");
  endtask

  task automatic test_registers();
    logic [3:0] other_states[3];
    other_states = '{Booting, Running, Halted};
    // REGION in range, out of range, and outside STOPPED
    apb_write(RegRegion, 32'd20);
    expect_read(RegRegion, 32'd20, "REGION written");
    check(ctl.region_log2 == 6'd20, "ctl_o.region_log2");
    apb_write(RegRegion, 32'd15);
    expect_read(RegRegion, 32'd20, "REGION below 16 ignored");
    apb_write(RegRegion, 32'(RegionMax) + 1);
    expect_read(RegRegion, 32'd20, "REGION above the build maximum ignored");
    apb_write(RegRegion, 32'(RegionMax));
    expect_read(RegRegion, 32'(RegionMax), "REGION at the build maximum");
    apb_write(RegRegion, 32'd16);
    expect_read(RegRegion, 32'd16, "REGION at 16");
    expect_bits(RegStatus, StCmdRefused, 1'b0, "CMD_REFUSED after legal writes");

    // META_BASE, low 12 bits read zero
    apb_write(RegMetaBaseLo, 32'hdead_bfff);
    apb_write(RegMetaBaseHi, 32'hffff_a5a5);
    expect_read(RegMetaBaseLo, 32'hdead_b000, "META_BASE_LO");
    expect_read(RegMetaBaseHi, 32'h0000_a5a5, "META_BASE_HI");
    check(ctl.meta_base == 48'ha5a5_dead_b000, "ctl_o.meta_base");

    // STOP_LOSS 1 to 8 only
    for (int n = 0; n < 16; n++) begin
      logic [31:0] want;
      apb_write(RegStopLoss, 32'd3);
      apb_write(RegStopLoss, 32'(n));
      want = (n >= 1 && n <= 8) ? 32'(n) : 32'd3;
      expect_read(RegStopLoss, want, $sformatf("STOP_LOSS after writing %0d", n));
      check(32'(ctl.stop_loss) == want, "ctl_o.stop_loss");
    end

    apb_write(RegIdleCycles, 32'hcafe_0001);
    expect_read(RegIdleCycles, 32'hcafe_0001, "IDLE_CYCLES");
    check(ctl.idle_cycles == 32'hcafe_0001, "ctl_o.idle_cycles");
    apb_write(RegIrqEnable, 32'hffff_fff5);
    expect_read(RegIrqEnable, 32'h5, "IRQ_ENABLE keeps its four bits");
    apb_write(RegIrqEnable, 32'h0);

    // STOPPED-only registers in another state
    foreach (other_states[i]) begin
      state = other_states[i];
      apb_write(RegRegion, 32'd18);
      apb_write(RegMetaBaseLo, 32'h1234_5000);
      apb_write(RegMetaBaseHi, 32'h0000_0001);
      apb_write(RegStopLoss, 32'd7);
      apb_write(RegIdleCycles, 32'd99);
    end
    state = Stopped;
    expect_read(RegRegion, 32'd16, "REGION write outside STOPPED ignored");
    expect_read(RegMetaBaseLo, 32'hdead_b000, "META_BASE_LO write outside STOPPED ignored");
    expect_read(RegMetaBaseHi, 32'h0000_a5a5, "META_BASE_HI write outside STOPPED ignored");
    expect_read(RegStopLoss, 32'd7, "STOP_LOSS written in any state");
    expect_read(RegIdleCycles, 32'd99, "IDLE_CYCLES written in any state");
    expect_bits(RegStatus, StCmdRefused, 1'b1, "CMD_REFUSED after a refused write");
    expect_bits(RegIrqStatus, IrqCmdRefused, 1'b1, "IRQ CMD_REFUSED after a refused write");
    apb_write(RegIrqStatus, 32'hf);
    expect_bits(RegStatus, StCmdRefused, 1'b1, "STATUS.CMD_REFUSED sticky after the clear");
  endtask

  // CTRL = START with its access phase the given number of cycles after the handshake of a
  // replacing data key. KEYS_READY falls a cycle after the handshake, as ime_aes drives it,
  // and stays low until the bench raises it again.
  task automatic start_near_key(int unsigned offset);
    for (int unsigned i = 0; i <= offset + 2 || i <= 2; i++) begin
      @(negedge clk);
      key_req = (i == 1) ? '{valid: 1'b1, sel: ime_pkg::KeyData, key: {8{32'h0f1e_2d3c}}} : '0;
      if (i == 2) keys_ready = 1'b0;
      if (i == offset) begin
        apb_req.paddr = RegCtrl;
        apb_req.pwrite = 1'b1;
        apb_req.pwdata = 32'h1;
        apb_req.pstrb = 4'hf;
        apb_req.psel = 1'b1;
        apb_req.penable = 1'b0;
      end
      if (i == offset + 1) apb_req.penable = 1'b1;
      if (i == offset + 2) begin
        apb_req.psel = 1'b0;
        apb_req.penable = 1'b0;
      end
    end
  endtask

  // A START is allowed only in STOPPED, not LOCKED, with KEYS_READY. One that is not allowed
  // sets CMD_REFUSED alone and leaves CONFIG_ERR as it was.
  task automatic test_start_keys();
    int starts;
    starts = start_pulses;
    keys_ready = 1'b0;
    apb_write(RegRegion, 32'd20);
    apb_write(RegMetaBaseLo, 32'h0000_1000);
    apb_write(RegMetaBaseHi, 32'h0);
    apb_write(RegCtrl, 32'h1);
    repeat (2) @(negedge clk);
    check(start_pulses == starts, "START refused without KEYS_READY");
    expect_bits(RegStatus, StCmdRefused, 1'b1, "CMD_REFUSED after START without KEYS_READY");
    expect_bits(RegStatus, StConfigErr, 1'b0, "START without KEYS_READY leaves CONFIG_ERR clear");

    keys_ready = 1'b1;
    apb_write(RegIrqStatus, 32'hf);
    apb_write(RegCtrl, 32'h1);
    repeat (2) @(negedge clk);
    check(start_pulses == starts, "START refused for META_BASE below the region");
    expect_bits(RegStatus, StConfigErr, 1'b1, "CONFIG_ERR after START with META_BASE below the region");
    expect_bits(RegIrqStatus, IrqCmdRefused, 1'b1, "IRQ CMD_REFUSED after the configuration check");

    apb_write(RegMetaBaseLo, 32'h0010_0000);
    for (int unsigned offset = 0; offset <= 4; offset++) begin
      apb_write(RegIrqStatus, 32'hf);
      start_near_key(offset);
      repeat (2) @(negedge clk);
      check(start_pulses == starts, $sformatf(
            "START %0d cycles after a replacing key refused", offset));
      expect_bits(RegIrqStatus, IrqCmdRefused, 1'b1, $sformatf(
                  "IRQ CMD_REFUSED for START %0d cycles after a replacing key", offset));
      expect_bits(RegStatus, StConfigErr, 1'b1, $sformatf(
                  "CONFIG_ERR kept by START %0d cycles after a replacing key", offset));
      keys_ready = 1'b1;
    end

    apb_write(RegCtrl, 32'h1);
    repeat (2) @(negedge clk);
    check(start_pulses == starts + 1, "START accepted with KEYS_READY and a good configuration");
    expect_bits(RegStatus, StConfigErr, 1'b0, "CONFIG_ERR cleared by the accepted START");
  endtask

  task automatic test_commands();
    int starts;
    int formats;
    int shutdowns;
    logic [3:0] locked_states[4];
    locked_states = '{Booting, Draining, ShuttingDown, Halted};

    // START with a bad configuration, then a good one
    keys_ready = 1'b1;
    apb_write(RegRegion, 32'd30);
    apb_write(RegMetaBaseLo, 32'h3fff_f000);
    apb_write(RegMetaBaseHi, 32'h0);
    starts = start_pulses;
    apb_write(RegCtrl, 32'h1);
    repeat (2) @(negedge clk);
    check(start_pulses == starts, "START refused when META_BASE is below the region");
    expect_bits(RegStatus, StConfigErr, 1'b1, "CONFIG_ERR after the refused START");
    expect_bits(RegStatus, StCmdRefused, 1'b1, "CMD_REFUSED after the refused START");
    apb_write(RegMetaBaseLo, 32'h4000_0000);
    apb_write(RegCtrl, 32'h1);
    repeat (2) @(negedge clk);
    check(start_pulses == starts + 1, "START accepted in STOPPED");
    expect_bits(RegStatus, StConfigErr, 1'b0, "CONFIG_ERR cleared by an accepted START");

    // Refusals reported by the engine
    apb_write(RegIrqStatus, 32'hf);
    @(negedge clk);
    config_err = 1'b1;
    @(negedge clk);
    config_err = 1'b0;
    expect_bits(RegStatus, StConfigErr, 1'b1, "CONFIG_ERR from the engine");
    expect_bits(RegIrqStatus, IrqCmdRefused, 1'b1, "IRQ CMD_REFUSED with the engine's CONFIG_ERR");
    apb_write(RegCtrl, 32'h1);
    expect_bits(RegStatus, StConfigErr, 1'b0, "CONFIG_ERR cleared by the next accepted START");
    apb_write(RegIrqStatus, 32'hf);
    @(negedge clk);
    cmd_refused = 1'b1;
    @(negedge clk);
    cmd_refused = 1'b0;
    expect_bits(RegIrqStatus, IrqCmdRefused, 1'b1, "IRQ CMD_REFUSED from the engine");
    starts = start_pulses;

    // START outside STOPPED
    state  = Running;
    apb_write(RegIrqStatus, 32'hf);
    apb_write(RegCtrl, 32'h1);
    repeat (2) @(negedge clk);
    check(start_pulses == starts, "START refused while RUNNING");
    expect_bits(RegIrqStatus, IrqCmdRefused, 1'b1, "IRQ CMD_REFUSED for START while RUNNING");

    // SHUTDOWN in RUNNING only
    shutdowns = shutdown_pulses;
    apb_write(RegCtrl, 32'h4);
    repeat (2) @(negedge clk);
    check(shutdown_pulses == shutdowns + 1, "SHUTDOWN accepted while RUNNING");
    state = Stopped;
    apb_write(RegIrqStatus, 32'hf);
    apb_write(RegCtrl, 32'h4);
    repeat (2) @(negedge clk);
    check(shutdown_pulses == shutdowns + 1, "SHUTDOWN refused while STOPPED");
    expect_bits(RegIrqStatus, IrqCmdRefused, 1'b1, "IRQ CMD_REFUSED for SHUTDOWN while STOPPED");

    // FORMAT: STOPPED with keys ready, or locked
    keys_ready = 1'b0;
    formats = format_pulses;
    apb_write(RegCtrl, 32'h2);
    repeat (2) @(negedge clk);
    check(format_pulses == formats, "FORMAT refused without KEYS_READY");
    keys_ready = 1'b1;
    apb_write(RegCtrl, 32'h2);
    repeat (2) @(negedge clk);
    check(format_pulses == formats + 1, "FORMAT accepted in STOPPED with KEYS_READY");
    state = Running;
    apb_write(RegCtrl, 32'h2);
    repeat (2) @(negedge clk);
    check(format_pulses == formats + 1, "FORMAT refused while RUNNING and not locked");
    lock_in = 1'b1;
    apb_write(RegCtrl, 32'h2);
    repeat (2) @(negedge clk);
    check(format_pulses == formats + 2, "FORMAT accepted while locked");
    expect_bits(RegStatus, StLocked, 1'b1, "LOCKED follows the engine's lock");
    lock_in = 1'b0;
    state   = Stopped;
    apb_write(RegMetaBaseLo, 32'h0);
    apb_write(RegCtrl, 32'h2);
    repeat (2) @(negedge clk);
    check(format_pulses == formats + 2, "FORMAT refused by the configuration check");
    expect_bits(RegStatus, StConfigErr, 1'b1, "CONFIG_ERR after the refused FORMAT");
    apb_write(RegMetaBaseLo, 32'h4000_0000);

    // Several commands in one write, each decided alone
    starts = start_pulses;
    formats = format_pulses;
    shutdowns = shutdown_pulses;
    apb_write(RegCtrl, 32'h7);
    repeat (2) @(negedge clk);
    check(
        start_pulses == starts + 1 && format_pulses == formats + 1 && shutdown_pulses == shutdowns,
        "START and FORMAT taken, SHUTDOWN refused");
    apb_write(RegCtrl, 32'h0);
    expect_read(RegCtrl, 32'h0, "CTRL reads 0");

    // Commands while locked
    lock_in = 1'b1;
    state = Stopped;
    starts = start_pulses;
    formats = format_pulses;
    apb_write(RegIrqStatus, 32'hf);
    apb_write(RegCtrl, 32'h1);
    repeat (2) @(negedge clk);
    check(start_pulses == starts, "START refused while LOCKED in STOPPED");
    expect_bits(RegIrqStatus, IrqCmdRefused, 1'b1, "IRQ CMD_REFUSED for START while LOCKED");
    expect_bits(RegStatus, StConfigErr, 1'b0, "START refused while LOCKED leaves CONFIG_ERR clear");
    apb_write(RegCtrl, 32'h2);
    repeat (2) @(negedge clk);
    check(format_pulses == formats + 1, "FORMAT accepted while LOCKED in STOPPED");

    state = Running;
    shutdowns = shutdown_pulses;
    apb_write(RegIrqStatus, 32'hf);
    apb_write(RegCtrl, 32'h4);
    repeat (2) @(negedge clk);
    check(shutdown_pulses == shutdowns, "SHUTDOWN refused while LOCKED in RUNNING");
    expect_bits(RegIrqStatus, IrqCmdRefused, 1'b1, "IRQ CMD_REFUSED for SHUTDOWN while LOCKED");

    foreach (locked_states[i]) begin
      state = locked_states[i];
      formats = format_pulses;
      apb_write(RegIrqStatus, 32'hf);
      apb_write(RegCtrl, 32'h2);
      repeat (2) @(negedge clk);
      check(format_pulses == formats, $sformatf("FORMAT refused while LOCKED in state %0d", state));
      expect_bits(RegIrqStatus, IrqCmdRefused, 1'b1, $sformatf(
                  "IRQ CMD_REFUSED for FORMAT while LOCKED in state %0d", state));
    end

    // A fault lock refuses the same way as the engine's lock
    lock_in = 1'b0;
    state = Stopped;
    keys_ready = 1'b1;
    formats = format_pulses;
    starts = start_pulses;
    report_faults(make_fault(ime_pkg::FaultNode, 4'd1, 40'd5), '0, '0);
    apb_write(RegCtrl, 32'h1);
    repeat (2) @(negedge clk);
    check(start_pulses == starts, "START refused after a locking fault");
    keys_ready = 1'b0;
    apb_write(RegCtrl, 32'h2);
    repeat (2) @(negedge clk);
    check(format_pulses == formats + 1, "FORMAT accepted after a locking fault without KEYS_READY");
    state = Halted;
    apb_write(RegCtrl, 32'h2);
    repeat (2) @(negedge clk);
    check(format_pulses == formats + 1, "FORMAT refused after a locking fault in HALTED");
    state = Stopped;
  endtask

  task automatic test_key_port();
    int forwarded;
    forwarded = keys_forwarded;
    @(negedge clk);
    check(key_ready, "key_ready_o high from the first edge after reset");
    @(negedge clk);
    key_req = '{valid: 1'b1, sel: ime_pkg::KeyTree, key: {8{32'h1357_9bdf}}};
    @(negedge clk);
    key_req = '0;
    @(negedge clk);
    check(
        keys_forwarded == forwarded + 1 && last_sel == ime_pkg::KeyTree &&
          last_key == {8{32'h1357_9bdf}},
        "key forwarded while STOPPED");
    expect_bits(RegStatus, StKeyRefused, 1'b0, "KEY_REFUSED clear after an accepted key");

    state = Running;
    @(negedge clk);
    key_req = '{valid: 1'b1, sel: ime_pkg::KeyData, key: {8{32'h2468_ace0}}};
    @(negedge clk);
    key_req = '0;
    @(negedge clk);
    check(keys_forwarded == forwarded + 1, "key dropped while RUNNING");
    expect_bits(RegStatus, StKeyRefused, 1'b1, "KEY_REFUSED after a refused key");
    expect_bits(RegIrqStatus, IrqKeyRefused, 1'b1, "IRQ KEY_REFUSED after a refused key");
    state = Stopped;

    // Loaded and ready flags are live
    data_key_loaded = 1'b1;
    expect_bits(RegStatus, 4, 1'b1, "DATA_KEY_LOADED");
    tree_key_loaded = 1'b1;
    expect_bits(RegStatus, 5, 1'b1, "TREE_KEY_LOADED");
    keys_ready = 1'b1;
    expect_bits(RegStatus, 6, 1'b1, "KEYS_READY");
    need_format = 1'b1;
    expect_bits(RegStatus, 9, 1'b1, "NEED_FORMAT");
    state = 4'd5;
    expect_read(RegStatus, 32'h0000_0a75, "STATUS fields");
    state = Stopped;
    data_key_loaded = 1'b0;
    tree_key_loaded = 1'b0;
    keys_ready = 1'b0;
    need_format = 1'b0;
  endtask

  task automatic test_faults();
    ime_pkg::fault_kind_e locking[6];
    locking = '{
        ime_pkg::FaultDataTag,
        ime_pkg::FaultCounter,
        ime_pkg::FaultNode,
        ime_pkg::FaultRoot,
        ime_pkg::FaultRecovery,
        ime_pkg::FaultOpenRecord
    };
    // The first report is kept, every report is counted
    report_faults(make_fault(ime_pkg::FaultMemError, 0, 40'h12_3456_789a), '0, '0);
    expect_read(RegFaultInfo, {16'd1, 8'd0, 4'd0, 4'd6}, "FAULT_INFO after a memory error");
    expect_read(RegFaultAddrLo, 32'h3456_789a, "FAULT_ADDR_LO");
    expect_read(RegFaultAddrHi, 32'h12, "FAULT_ADDR_HI");
    expect_bits(RegStatus, StLocked, 1'b0, "a memory error does not lock");
    check(!lock_out, "lock_o low after a memory error");
    expect_bits(RegIrqStatus, IrqFault, 1'b1, "IRQ FAULT after a memory error");

    report_faults('0, make_fault(ime_pkg::FaultNode, 3, 40'h77), make_fault(
                  ime_pkg::FaultDataTag, 0, 40'h88));
    expect_read(RegFaultInfo, {16'd3, 8'd0, 4'd0, 4'd6}, "first fault kept, count 3");
    expect_read(RegFaultAddrLo, 32'h3456_789a, "first fault address kept");
    expect_bits(RegStatus, StLocked, 1'b1, "a node fault locks");
    check(lock_out, "lock_o high after a node fault");

    // Lock and log stay until reset
    repeat (20) @(negedge clk);
    check(lock_out, "lock stays");
    apb_write(RegIrqStatus, 32'hf);
    expect_read(RegFaultInfo, {16'd3, 8'd0, 4'd0, 4'd6}, "log stays after the IRQ clear");
    do_reset(3);
    expect_read(RegFaultInfo, 32'h0, "log cleared by reset");
    check(!lock_out, "lock cleared by reset");

    // Two sources in one cycle, the lower one is logged
    report_faults('0, make_fault(ime_pkg::FaultCounter, 0, 40'h55), make_fault(
                  ime_pkg::FaultRoot, 8, 40'h0));
    expect_read(RegFaultInfo, {16'd2, 8'd0, 4'd0, 4'd2}, "simultaneous faults, lowest source");
    expect_read(RegFaultAddrLo, 32'h55, "simultaneous faults, address");

    // Every locking kind locks
    foreach (locking[i]) begin
      ime_pkg::fault_kind_e kind;
      kind = locking[i];
      do_reset(2);
      report_faults('0, '0, make_fault(kind, 1, 40'h9));
      @(negedge clk);
      check(lock_out, $sformatf("fault kind %0d locks", kind));
      expect_read(RegFaultInfo, {16'd1, 8'd0, 4'd1, 4'(kind)}, "kind and level logged");
    end

    // Saturation
    do_reset(2);
    @(negedge clk);
    for (int f = 0; f < NumFaults; f++) fault[f] = make_fault(ime_pkg::FaultMemError, 0, 40'(f));
    repeat (65535 / NumFaults + 3) @(negedge clk);
    for (int f = 0; f < NumFaults; f++) fault[f] = '0;
    expect_read(RegFaultInfo, {16'hffff, 8'd0, 4'd0, 4'd6}, "count saturates at 0xFFFF");
    report_faults(make_fault(ime_pkg::FaultMemError, 0, 1), '0, '0);
    expect_read(RegFaultInfo, {16'hffff, 8'd0, 4'd0, 4'd6}, "count stays at 0xFFFF");
    expect_read(RegFaultAddrLo, 32'h0, "first of the simultaneous reports kept");
  endtask

  task automatic test_interrupts();
    logic [31:0] rdata;
    logic slverr;
    do_reset(2);

    // Each event alone, enabled and disabled
    drain_done = 1'b1;
    @(negedge clk);
    expect_bits(RegStatus, StDrainDone, 1'b1, "STATUS.DRAIN_DONE follows the input");
    expect_read(RegIrqStatus, 32'h4, "IRQ DRAIN_DONE on the rising edge");
    check(!irq, "irq_o low while disabled");
    apb_write(RegIrqEnable, 32'h4);
    @(negedge clk);
    check(irq, "irq_o high once enabled");
    apb_write(RegIrqStatus, 32'h4);
    @(negedge clk);
    check(!irq, "irq_o low after the clear");
    expect_read(RegIrqStatus, 32'h0, "DRAIN_DONE cleared while the input stays high");
    drain_done = 1'b0;

    for (int b = 0; b < 4; b++) begin
      apb_write(RegIrqEnable, 32'(1 << b));
      apb_write(RegIrqStatus, 32'hf);
      case (5'(b))
        IrqFault: report_faults(make_fault(ime_pkg::FaultMemError, 0, 1), '0, '0);
        IrqKeyRefused: begin
          state = Running;
          @(negedge clk);
          key_req.valid = 1'b1;
          @(negedge clk);
          key_req.valid = 1'b0;
          state = Stopped;
        end
        IrqDrainDone: begin
          drain_done = 1'b1;
          @(negedge clk);
          drain_done = 1'b0;
        end
        default:  apb_write(RegCtrl, 32'h4);
      endcase
      @(negedge clk);
      check(irq, $sformatf("irq_o for IRQ bit %0d", b));
      apb_access(RegIrqStatus, 1'b0, '0, rdata, slverr);
      check(!slverr && rdata == 32'(1 << b), $sformatf("IRQ_STATUS has only bit %0d", b));
      apb_write(RegIrqStatus, 32'(~(1 << b)));
      @(negedge clk);
      check(irq, "writing 0 leaves the bit set");
      apb_write(RegIrqStatus, 32'(1 << b));
      @(negedge clk);
      check(!irq, "writing 1 clears the bit");
    end

    // A fault in the same cycle as the clear wins
    apb_write(RegIrqEnable, 32'h1);
    report_faults(make_fault(ime_pkg::FaultMemError, 0, 1), '0, '0);
    @(negedge clk);
    apb_req.paddr = RegIrqStatus;
    apb_req.pwrite = 1'b1;
    apb_req.pwdata = 32'h1;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    fault[1] = make_fault(ime_pkg::FaultMemError, 0, 2);
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    fault[1] = '0;
    expect_bits(RegIrqStatus, IrqFault, 1'b1, "event wins over the clear in one cycle");
    apb_write(RegIrqEnable, 32'h0);
  endtask

  // Reset during an access, then an access in the first cycle after reset
  task automatic test_reset_traffic();
    logic [31:0] rdata;
    logic slverr;
    apb_write(RegIdleCycles, 32'd7);
    apb_write(RegIrqEnable, 32'hf);
    @(negedge clk);
    apb_req.paddr = RegIdleCycles;
    apb_req.pwrite = 1'b1;
    apb_req.pwdata = 32'd55;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk);
    apb_req.penable = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!apb_rsp.pready, "PREADY low in reset with an access pending");
    apb_req.pwrite = 1'b0;
    apb_req.paddr = RegIdleCycles;
    apb_req.penable = 1'b0;
    rst_n = 1'b1;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(posedge clk);
    while (!apb_rsp.pready) @(posedge clk);
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    @(negedge clk);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    check(!slverr && rdata == 32'd1024,
          "access in the first cycle after reset reads the reset value");
    expect_read(RegIrqEnable, 32'h0, "IRQ_ENABLE reset in mid-traffic");
  endtask

  initial begin
    done_o = 1'b0;
    passed_o = 0;
    failed_o = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    start_pulses = 0;
    format_pulses = 0;
    shutdown_pulses = 0;
    keys_forwarded = 0;
    apb_req = '0;
    set_inputs_idle();
    rst_n = 1'b1;
    #1 rst_n = 1'b0;

    // Setup phase in the first cycle after reset, completed once PREADY rises
    repeat (3) @(negedge clk);
    apb_req.paddr = RegStopLoss;
    apb_req.psel = 1'b1;
    rst_n = 1'b1;
    @(negedge clk);
    apb_req.penable = 1'b1;
    @(posedge clk);
    while (!apb_rsp.pready) @(posedge clk);
    check(apb_rsp.prdata == 32'd4 && !apb_rsp.pslverr, "first access after reset");
    @(negedge clk);
    apb_req = '0;

    test_reset_values();
    test_registers();
    do_reset(2);
    test_start_keys();
    do_reset(2);
    test_commands();
    do_reset(2);
    test_key_port();
    do_reset(2);
    test_faults();
    test_interrupts();
    test_reset_traffic();

    $display("%s build: %0d passed, %0d failed", ConfigName, passed, failed);
    passed_o = passed;
    failed_o = failed;
    done_o   = 1'b1;
  end

endmodule

// Both shipped builds in one simulation
module tb_ime_csr;

  bit large_done;
  bit small_done;
  int large_passed;
  int large_failed;
  int small_passed;
  int small_failed;

  tb_csr_bench #(
      .Cfg       (ime_pkg::CfgLarge),
      .BuildValue(32'h0011_2600),
      .ConfigName("large")
  ) u_large (
      .done_o  (large_done),
      .passed_o(large_passed),
      .failed_o(large_failed)
  );

  tb_csr_bench #(
      .Cfg       (ime_pkg::CfgSmall),
      .BuildValue(32'h0004_5c80),
      .ConfigName("small")
  ) u_small (
      .done_o  (small_done),
      .passed_o(small_passed),
      .failed_o(small_failed)
  );

  initial begin
    wait (large_done && small_done);
    $display("%0d passed, %0d failed", large_passed + small_passed, large_failed + small_failed);
    if (large_failed + small_failed != 0) $fatal(1, "ime_csr test failed");
    $finish;
  end

endmodule
