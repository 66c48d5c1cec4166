// Register, key and record-port models

// APB4 register addresses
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

localparam logic [31:0] CtrlStart = 32'h1;
localparam logic [31:0] CtrlFormat = 32'h2;
localparam logic [31:0] CtrlShutdown = 32'h4;

typedef enum logic [3:0] {
  StateStopped = 4'd0,
  StateBooting = 4'd1,
  StateFormatting = 4'd2,
  StateRecovering = 4'd3,
  StateRunning = 4'd4,
  StateDraining = 4'd5,
  StateShuttingDown = 4'd6,
  StateHalted = 4'd7
} engine_state_e;

// STATUS fields
localparam int unsigned StatusDataKey = 4;
localparam int unsigned StatusTreeKey = 5;
localparam int unsigned StatusKeysReady = 6;
localparam int unsigned StatusLocked = 7;
localparam int unsigned StatusDrainDone = 8;
localparam int unsigned StatusNeedFormat = 9;
localparam int unsigned StatusConfigErr = 10;
localparam int unsigned StatusKeyRefused = 11;
localparam int unsigned StatusCmdRefused = 12;

// IRQ_STATUS and IRQ_ENABLE bits
localparam logic [31:0] IrqFault = 32'h1;
localparam logic [31:0] IrqKeyRefused = 32'h2;
localparam logic [31:0] IrqDrainDone = 32'h4;
localparam logic [31:0] IrqCmdRefused = 32'h8;

localparam int unsigned ApbTimeout = 64;

function automatic string state_name(engine_state_e state);
  case (state)
    StateStopped: return "STOPPED";
    StateBooting: return "BOOTING";
    StateFormatting: return "FORMATTING";
    StateRecovering: return "RECOVERING";
    StateRunning: return "RUNNING";
    StateDraining: return "DRAINING";
    StateShuttingDown: return "SHUTTING_DOWN";
    default: return "HALTED";
  endcase
endfunction

class ime_tb_apb;
  virtual ime_tb_if vif;
  bit dead;

  function new(virtual ime_tb_if vif_in);
    vif = vif_in;
    vif.apb_req = '0;
  endfunction

  // Setup and access phase; the engine answers in its access phase without wait states
  task access (bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
               output bit slverr, output bit ok, input logic [3:0] strobe = 4'hf,
               input logic [2:0] protection = 3'b000);
    int unsigned waited = 0;
    // After one unanswered access the test fails at once instead of timing out again
    if (dead) begin
      ok = 1'b0;
      rdata = '0;
      slverr = 1'b0;
      return;
    end
    @(negedge vif.clk);
    vif.apb_req = '0;
    vif.apb_req.psel = 1'b1;
    vif.apb_req.pwrite = write;
    vif.apb_req.paddr = addr;
    vif.apb_req.pwdata = wdata;
    vif.apb_req.pstrb = strobe;
    vif.apb_req.pprot = protection;
    @(negedge vif.clk);
    vif.apb_req.penable = 1'b1;
    #1;
    while (!vif.apb_rsp.pready && waited < ApbTimeout) begin
      @(negedge vif.clk);
      #1;
      waited++;
    end
    ok = vif.apb_rsp.pready;
    rdata = vif.apb_rsp.prdata;
    slverr = vif.apb_rsp.pslverr;
    if (!ok) begin
      tb_error($sformatf("APB access to %h not answered in %0d cycles", addr, ApbTimeout));
      dead = 1'b1;
    end else if (waited != 0)
      tb_error($sformatf("APB access to %h took %0d wait states", addr, waited));
    @(negedge vif.clk);
    vif.apb_req = '0;
  endtask

  task write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit slverr;
    bit ok;
    access (1'b1, addr, data, rdata, slverr, ok);
    if (ok && slverr) tb_error($sformatf("APB write to %h answered PSLVERR", addr));
  endtask

  task read(logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    bit ok;
    access (1'b0, addr, '0, data, slverr, ok);
    if (ok && slverr) tb_error($sformatf("APB read of %h answered PSLVERR", addr));
  endtask
endclass

class ime_tb_key_source;
  virtual ime_tb_if vif;

  function new(virtual ime_tb_if vif_in);
    vif = vif_in;
    vif.key_req = '0;
  endfunction

  // Offer a key until the port takes it, or give up after the timeout
  task load(ime_pkg::key_sel_e sel, logic [255:0] key, int unsigned timeout, output bit taken);
    int unsigned waited = 0;
    @(negedge vif.clk);
    vif.key_req.valid = 1'b1;
    vif.key_req.sel   = sel;
    vif.key_req.key   = key;
    #1;
    while (!(vif.rst_n && vif.key_ready) && waited < timeout) begin
      @(negedge vif.clk);
      #1;
      waited++;
    end
    taken = vif.rst_n && vif.key_ready;
    @(negedge vif.clk);
    vif.key_req = '0;
  endtask
endclass

// Record port: two atomic slots, a random ready, reads answered a few cycles later
class ime_tb_nv;
  virtual ime_tb_if vif;
  ime_tb_nv_store store;
  ime_tb_rand rng;
  int unsigned stall;
  int unsigned expect_region;
  bit read_busy;
  bit read_slot;
  int unsigned read_wait;
  longint unsigned reads;
  longint unsigned writes;

  function new(virtual ime_tb_if vif_in, ime_tb_rand rng_in);
    vif = vif_in;
    rng = rng_in;
  endfunction

  function void reset();
    read_busy = 1'b0;
  endfunction

  task run();
    ime_pkg::nv_rsp_t rsp = '0;
    int unsigned stalled = 0;
    vif.nv_rsp = '0;
    forever begin
      @(negedge vif.clk);
      rsp.rvalid = 1'b0;
      if (!vif.rst_n) begin
        rsp = '0;
        read_busy = 1'b0;
      end else begin
        // Stalls stay under the 16 cycles the drain bound allows
        rsp.ready = stalled >= 8 || !rng.chance(stall);
        stalled   = rsp.ready ? 0 : stalled + 1;
        if (read_busy) begin
          if (read_wait == 0) begin
            rsp.rvalid = 1'b1;
            rsp.rdata  = store.slot[read_slot];
            read_busy  = 1'b0;
          end else begin
            read_wait--;
          end
        end
      end
      vif.nv_rsp = rsp;
      #1;
      if (vif.rst_n && vif.nv_req.valid && rsp.ready) take(vif.nv_req);
    end
  endtask

  function void take(ime_pkg::nv_req_t req);
    ime_pkg::root_record_t record;
    if (!req.write) begin
      if (read_busy) tb_error("record read issued while another is outstanding");
      read_busy = 1'b1;
      read_slot = req.slot;
      read_wait = int'(rng.range(0, 4));
      reads++;
      return;
    end
    record = ime_pkg::root_record_t'(req.data);
    check_commit(req.slot, record);
    ime_tb_cover::hit($sformatf("record_commit_%s", rec_state_name(record.state)));
    store.write(req.slot, req.data);
    writes++;
    tb_debug($sformatf(
             "record commit slot %0d: %s", req.slot, describe(ime_pkg::root_record_t'(req.data))));
  endfunction

  static function string describe(ime_pkg::root_record_t record);
    return $sformatf(
        "seq %0d state %s root %h generation %0d region %0d N %0d",
        record.seq,
        rec_state_name(
            record.state
        ),
        record.root,
        record.generation,
        record.region_log2,
        record.stop_loss
    );
  endfunction

  // Slot, sequence and fields of a commit as the record rules give them
  function void check_commit(bit slot, ime_pkg::root_record_t record);
    ime_pkg::root_record_t newest;
    bit have = store.newest(newest);
    bit expected_slot = 1'b0;
    logic [31:0] expected_seq = 32'd1;
    if (have) begin
      expected_seq  = newest.seq + 1;
      expected_slot = !store.newest_slot();
    end
    if (record.magic != ime_pkg::RecordMagic) tb_error("record commit without the magic value");
    if (record.seq != expected_seq) begin
      tb_error($sformatf("record commit seq %0d, expected %0d", record.seq, expected_seq));
    end
    if (slot != expected_slot) begin
      tb_error($sformatf("record commit to slot %0d, expected slot %0d", slot, expected_slot));
    end
    if (!(record.state inside {ime_pkg::RecClean, ime_pkg::RecClosed, ime_pkg::RecOpen,
                               ime_pkg::RecFormatting})) begin
      tb_error($sformatf("record commit with state %h", record.state));
    end
    if (record.stop_loss < 1 || record.stop_loss > 8) begin
      tb_error($sformatf("record commit with stop-loss %0d", record.stop_loss));
    end
    if (expect_region != 0 && record.region_log2 != 8'(expect_region)) begin
      tb_error(
          $sformatf(
          "record commit for region_log2 %0d, configured %0d", record.region_log2, expect_region));
    end
    if (record.zero != '0) tb_error("record commit with nonzero reserved bits");
  endfunction
endclass
