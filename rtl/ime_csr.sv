// APB4 register block, key port and fault log. Every access completes in its access
// phase. Commands and STOPPED-only writes are checked against the engine state here, and
// a refused one only sets CMD_REFUSED. Keys pass to ime_aes only while STOPPED. The fault
// log keeps the first report after reset, counts all of them, and raises the lock for
// every kind except FaultMemError.

module ime_csr #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    parameter type apb_req_t = ime_pkg::apb_req_t,
    parameter type apb_rsp_t = ime_pkg::apb_rsp_t,
    parameter int unsigned NumFaults = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // APB4
    input  apb_req_t                 apb_req_i,
    output apb_rsp_t                 apb_rsp_o,
    // Key port and its path to ime_aes
    input  ime_pkg::key_req_t        key_req_i,
    output logic                     key_ready_o,
    output ime_pkg::key_req_t        aes_key_o,
    // Control
    output ime_pkg::ctl_t            ctl_o,
    output logic                     start_o,
    output logic                     format_o,
    output logic                     shutdown_o,
    // Engine status
    input  logic              [ 3:0] state_i,
    input  logic                     data_key_loaded_i,
    input  logic                     tree_key_loaded_i,
    input  logic                     keys_ready_i,
    input  logic                     lock_i,
    input  logic                     drain_done_i,
    input  logic                     need_format_i,
    input  logic              [63:0] root_i,
    input  logic              [31:0] record_seq_i,
    input  logic              [15:0] generation_i,
    // Refusals decided by the engine, one-cycle pulses
    input  logic                     config_err_i,
    input  logic                     cmd_refused_i,
    // Faults and their effects
    input  ime_pkg::fault_t          fault_i          [NumFaults],
    output logic                     lock_o,
    output logic                     irq_o
);

  // Engine states as STATUS.STATE shows them
  localparam logic [3:0] StateStopped = 4'd0;
  localparam logic [3:0] StateRunning = 4'd4;

  // Register word addresses
  localparam int unsigned AddrWidth = ime_pkg::ApbAddrWidth - 2;
  localparam logic [AddrWidth-1:0] AddrId = AddrWidth'(12'h000 >> 2);
  localparam logic [AddrWidth-1:0] AddrBuild = AddrWidth'(12'h004 >> 2);
  localparam logic [AddrWidth-1:0] AddrCtrl = AddrWidth'(12'h008 >> 2);
  localparam logic [AddrWidth-1:0] AddrStatus = AddrWidth'(12'h00c >> 2);
  localparam logic [AddrWidth-1:0] AddrRegion = AddrWidth'(12'h010 >> 2);
  localparam logic [AddrWidth-1:0] AddrMetaBaseLo = AddrWidth'(12'h014 >> 2);
  localparam logic [AddrWidth-1:0] AddrMetaBaseHi = AddrWidth'(12'h018 >> 2);
  localparam logic [AddrWidth-1:0] AddrStopLoss = AddrWidth'(12'h01c >> 2);
  localparam logic [AddrWidth-1:0] AddrIdleCycles = AddrWidth'(12'h020 >> 2);
  localparam logic [AddrWidth-1:0] AddrIrqStatus = AddrWidth'(12'h024 >> 2);
  localparam logic [AddrWidth-1:0] AddrIrqEnable = AddrWidth'(12'h028 >> 2);
  localparam logic [AddrWidth-1:0] AddrFaultInfo = AddrWidth'(12'h030 >> 2);
  localparam logic [AddrWidth-1:0] AddrFaultAddrLo = AddrWidth'(12'h034 >> 2);
  localparam logic [AddrWidth-1:0] AddrFaultAddrHi = AddrWidth'(12'h038 >> 2);
  localparam logic [AddrWidth-1:0] AddrRootLo = AddrWidth'(12'h03c >> 2);
  localparam logic [AddrWidth-1:0] AddrRootHi = AddrWidth'(12'h040 >> 2);
  localparam logic [AddrWidth-1:0] AddrRecordSeq = AddrWidth'(12'h044 >> 2);
  localparam logic [AddrWidth-1:0] AddrGeneration = AddrWidth'(12'h048 >> 2);

  localparam logic [31:0] IdValue = 32'h494d_4531;
  localparam logic [31:0] BuildValue = {
    10'd0, 4'(Cfg.ghash_mults), 4'(Cfg.aes_pipes), 4'(Cfg.tree_levels), 10'(Cfg.data_width)
  };

  // Interrupt bits
  localparam int unsigned IrqFault = 0;
  localparam int unsigned IrqKeyRefused = 1;
  localparam int unsigned IrqDrainDone = 2;
  localparam int unsigned IrqCmdRefused = 3;
  localparam int unsigned IrqBits = 4;

  localparam int unsigned MetaBaseWidth = ime_pkg::MemAddrWidth - 12;
  localparam int unsigned CountWidth = 16;
  localparam logic [5:0] RegionMin = 6'd16;
  localparam logic [5:0] RegionMax = 6'(Cfg.region_log2_max);
  localparam logic [3:0] StopLossReset = 4'd4;
  localparam logic [31:0] IdleCyclesReset = 32'd1024;

  // Ports accept nothing until the first clock edge after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Registers
  logic                 [                      5:0] region_q;
  logic                 [        MetaBaseWidth-1:0] meta_base_q;
  logic                 [                      3:0] stop_loss_q;
  logic                 [                     31:0] idle_cycles_q;
  logic                 [              IrqBits-1:0] irq_status_q;
  logic                 [              IrqBits-1:0] irq_enable_q;
  logic                                             config_err_q;
  logic                                             key_refused_q;
  logic                                             cmd_refused_q;
  logic                                             drain_done_q;
  logic                                             start_q;
  logic                                             format_q;
  logic                                             shutdown_q;

  // Fault log
  logic                                             fault_seen_q;
  ime_pkg::fault_kind_e                             fault_kind_q;
  logic                 [  ime_pkg::LevelWidth-1:0] fault_level_q;
  logic                 [ime_pkg::LineIdxWidth-1:0] fault_index_q;
  logic                 [           CountWidth-1:0] fault_count_q;
  logic                                             fault_lock_q;

  // APB access phase
  logic                                             access;
  logic                                             write;
  logic                 [            AddrWidth-1:0] word;
  logic                 [                     31:0] wdata;

  assign access = apb_req_i.psel && apb_req_i.penable && active_q;
  assign write  = access && apb_req_i.pwrite;
  assign word   = apb_req_i.paddr[ime_pkg::ApbAddrWidth-1:2];
  assign wdata  = apb_req_i.pwdata;

  // Byte strobes, protection and the byte offset are ignored, every write is whole
  logic unused_apb;

  assign unused_apb = ^{apb_req_i.pstrb, apb_req_i.pprot, apb_req_i.paddr[1:0]};

  // Status
  logic        stopped;
  logic        running;
  logic        locked;
  logic [31:0] status;

  assign stopped = (state_i == StateStopped);
  assign running = (state_i == StateRunning);
  assign locked = fault_lock_q || lock_i;

  // Key port. The key flags of ime_aes fall a cycle after the handshake, so KEYS_READY is
  // taken low here already in the handshake cycle, for STATUS and for the commands alike.
  logic key_take;
  logic key_refused;
  logic keys_ready;

  assign key_ready_o = active_q;
  assign key_take = key_req_i.valid && key_ready_o;
  assign key_refused = key_take && !stopped;
  assign aes_key_o = '{valid: key_take && stopped, sel: key_req_i.sel, key: key_req_i.key};
  assign keys_ready = keys_ready_i && !aes_key_o.valid;

  assign status = {
    19'd0,
    cmd_refused_q,
    key_refused_q,
    config_err_q,
    need_format_i,
    drain_done_i,
    locked,
    keys_ready,
    tree_key_loaded_i,
    data_key_loaded_i,
    state_i
  };

  // Read data and decode
  logic [31:0] rdata;
  logic        mapped;

  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    case (word)
      AddrId:          rdata = IdValue;
      AddrBuild:       rdata = BuildValue;
      AddrCtrl:        rdata = '0;
      AddrStatus:      rdata = status;
      AddrRegion:      rdata = 32'(region_q);
      AddrMetaBaseLo:  rdata = {meta_base_q[19:0], 12'd0};
      AddrMetaBaseHi:  rdata = 32'(meta_base_q[MetaBaseWidth-1:20]);
      AddrStopLoss:    rdata = 32'(stop_loss_q);
      AddrIdleCycles:  rdata = idle_cycles_q;
      AddrIrqStatus:   rdata = 32'(irq_status_q);
      AddrIrqEnable:   rdata = 32'(irq_enable_q);
      AddrFaultInfo:   rdata = {fault_count_q, 8'd0, fault_level_q, fault_kind_q};
      AddrFaultAddrLo: rdata = fault_index_q[31:0];
      AddrFaultAddrHi: rdata = 32'(fault_index_q[ime_pkg::LineIdxWidth-1:32]);
      AddrRootLo:      rdata = root_i[31:0];
      AddrRootHi:      rdata = root_i[63:32];
      AddrRecordSeq:   rdata = record_seq_i;
      AddrGeneration:  rdata = 32'(generation_i);
      default: begin
        rdata  = '0;
        mapped = 1'b0;
      end
    endcase
  end

  assign apb_rsp_o = '{
          pready: active_q,
          prdata: access && !apb_req_i.pwrite ? rdata : '0,
          pslverr: access && !mapped
      };

  // Commands and STOPPED-only writes. Each command is judged here alone, and the engine
  // acts on every one passed on, so CONFIG_ERR and CMD_REFUSED follow this judgement.
  logic [2:0] command;
  logic       config_ok;
  logic       start_ok;
  logic       format_ok;
  logic       shutdown_ok;
  logic       config_refused;
  logic       write_refused;
  logic       cmd_refused;
  logic       stopped_write;

  assign command = (write && (word == AddrCtrl)) ? wdata[2:0] : 3'b000;
  assign config_ok = ({meta_base_q, 12'd0} >> region_q) != '0;
  assign start_ok = stopped && !locked && keys_ready;
  assign format_ok = (stopped && keys_ready) || (locked && (stopped || running));
  assign shutdown_ok = running && !locked;
  assign config_refused = (command[0] && start_ok && !config_ok) ||
      (command[1] && format_ok && !config_ok);
  assign stopped_write = write &&
      ((word == AddrRegion) || (word == AddrMetaBaseLo) || (word == AddrMetaBaseHi));
  assign write_refused = stopped_write && !stopped;
  assign cmd_refused = (command[0] && !(start_ok && config_ok)) ||
      (command[1] && !(format_ok && config_ok)) || (command[2] && !shutdown_ok) ||
      write_refused || config_err_i || cmd_refused_i;

  // Faults this cycle, the lowest source first
  logic [NumFaults-1:0] fault_valid;
  logic [NumFaults-1:0] fault_locks;
  logic [$clog2(NumFaults+1)-1:0] fault_reports;
  ime_pkg::fault_t first_fault;
  logic [CountWidth:0] count_sum;

  always_comb begin
    fault_reports = '0;
    first_fault   = '0;
    for (int f = int'(NumFaults) - 1; f >= 0; f--) begin
      fault_valid[f] = (fault_i[f].kind != ime_pkg::FaultNone);
      fault_locks[f] = fault_valid[f] && (fault_i[f].kind != ime_pkg::FaultMemError);
      if (fault_valid[f]) first_fault = fault_i[f];
    end
    for (int unsigned f = 0; f < NumFaults; f++) begin
      fault_reports = fault_reports + fault_valid[f];
    end
  end

  assign count_sum = {1'b0, fault_count_q} + (CountWidth + 1)'(fault_reports);

  // Interrupt events win over a clear in the same cycle
  logic [IrqBits-1:0] irq_events;
  logic [IrqBits-1:0] irq_clear;

  assign irq_events[IrqFault] = (fault_valid != '0);
  assign irq_events[IrqKeyRefused] = key_refused;
  assign irq_events[IrqDrainDone] = drain_done_i && !drain_done_q;
  assign irq_events[IrqCmdRefused] = cmd_refused;
  assign irq_clear = (write && (word == AddrIrqStatus)) ? wdata[IrqBits-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_q      <= RegionMax;
      meta_base_q   <= '0;
      stop_loss_q   <= StopLossReset;
      idle_cycles_q <= IdleCyclesReset;
      irq_status_q  <= '0;
      irq_enable_q  <= '0;
      config_err_q  <= 1'b0;
      key_refused_q <= 1'b0;
      cmd_refused_q <= 1'b0;
      drain_done_q  <= 1'b0;
      start_q       <= 1'b0;
      format_q      <= 1'b0;
      shutdown_q    <= 1'b0;
    end else begin
      // Register writes
      if (write && stopped) begin
        if (word == AddrRegion && wdata[5:0] >= RegionMin && wdata[5:0] <= RegionMax) begin
          region_q <= wdata[5:0];
        end
        if (word == AddrMetaBaseLo) meta_base_q[19:0] <= wdata[31:12];
        if (word == AddrMetaBaseHi) meta_base_q[MetaBaseWidth-1:20] <= wdata[15:0];
      end
      if (write && word == AddrStopLoss && wdata[3:0] >= 4'd1 && wdata[3:0] <= 4'd8) begin
        stop_loss_q <= wdata[3:0];
      end
      if (write && word == AddrIdleCycles) idle_cycles_q <= wdata;
      if (write && word == AddrIrqEnable) irq_enable_q <= wdata[IrqBits-1:0];
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;

      // Commands
      start_q    <= command[0] && start_ok && config_ok;
      format_q   <= command[1] && format_ok && config_ok;
      shutdown_q <= command[2] && shutdown_ok;
      if (config_refused || config_err_i) begin
        config_err_q <= 1'b1;
      end else if (command[0] && start_ok) begin
        config_err_q <= 1'b0;
      end

      // Sticky status
      if (cmd_refused) cmd_refused_q <= 1'b1;
      if (key_refused) key_refused_q <= 1'b1;
      drain_done_q <= drain_done_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_seen_q  <= 1'b0;
      fault_kind_q  <= ime_pkg::FaultNone;
      fault_level_q <= '0;
      fault_index_q <= '0;
      fault_count_q <= '0;
      fault_lock_q  <= 1'b0;
    end else begin
      if (!fault_seen_q && fault_valid != '0) begin
        fault_seen_q  <= 1'b1;
        fault_kind_q  <= first_fault.kind;
        fault_level_q <= first_fault.level;
        fault_index_q <= first_fault.index;
      end
      fault_count_q <= count_sum[CountWidth] ? '1 : count_sum[CountWidth-1:0];
      if (fault_locks != '0) fault_lock_q <= 1'b1;
    end
  end

  assign ctl_o = '{
          region_log2: region_q,
          meta_base: {meta_base_q, 12'd0},
          stop_loss: stop_loss_q,
          idle_cycles: idle_cycles_q
      };

  assign start_o = start_q;
  assign format_o = format_q;
  assign shutdown_o = shutdown_q;
  assign lock_o = locked;
  assign irq_o = (irq_status_q & irq_enable_q) != '0;

`ifndef SYNTHESIS
  command_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (start_o || format_o || shutdown_o) |=> !(start_o || format_o || shutdown_o))
  else $error("command pulse longer than a cycle");

  key_only_when_stopped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aes_key_o.valid |-> stopped)
  else $error("key forwarded outside STOPPED");

  fault_lock_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_lock_q |=> fault_lock_q)
  else $error("fault lock cleared without reset");

  first_fault_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_seen_q |=> $stable(
      fault_kind_q
  ) && $stable(
      fault_level_q
  ) && $stable(
      fault_index_q
  ))
  else $error("first fault overwritten");

  count_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_count_q == '1 |=> fault_count_q == '1)
  else $error("fault count wrapped");

  region_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   region_q >= RegionMin && region_q <= RegionMax)
  else $error("REGION out of range");

  stop_loss_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stop_loss_q >= 4'd1 && stop_loss_q <= 4'd8)
  else $error("STOP_LOSS out of range");

  // ime_mode boots on the pulse without a check of its own
  start_with_keys :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_o |-> keys_ready_i)
  else $error("START passed on while KEYS_READY is low");

  start_when_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   command[0] && !(start_ok && config_ok) |=> !start_o)
  else $error("START passed on while refused");

  format_when_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   command[1] && !(format_ok && config_ok) |=> !format_o)
  else $error("FORMAT passed on while refused");

  shutdown_when_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) command[2] && !shutdown_ok |=> !shutdown_o)
  else $error("SHUTDOWN passed on while refused");

  command_only_from_ctrl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(write && (word == AddrCtrl)) |=> !(start_o || format_o || shutdown_o))
  else $error("command pulse without a CTRL write");

  cmd_refused_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_refused_q |=> cmd_refused_q)
  else $error("CMD_REFUSED cleared without reset");

  key_refused_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_refused_q |=> key_refused_q)
  else $error("KEY_REFUSED cleared without reset");

  stopped_registers_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !stopped |=> $stable(region_q) && $stable(meta_base_q))
  else $error("REGION or META_BASE changed outside STOPPED");

  apb_error_only_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> access && !mapped)
  else $error("PSLVERR outside an access to an unmapped address");

  ready_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !active_q |-> !apb_rsp_o.pready && !key_ready_o && !aes_key_o.valid)
  else $error("APB or key port ready in the first cycle of reset release");

  apb_enable_with_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel)
  else $error("PENABLE without PSEL");

  apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable &&
                   $stable(
      {apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata}
  ))
  else $error("APB setup phase not followed by its access phase");

  apb_access_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
                   apb_req_i.psel && apb_req_i.penable && $stable(
      {apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata}
  ))
  else $error("APB access phase changed before PREADY");

  key_forwarded_only_on_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aes_key_o.valid |-> key_take)
  else $error("key forwarded without a transfer");
`endif

endmodule
