// Fault log properties of ime_csr, seen at its ports, bound into the unit and top-level
// benches and proved by fv_faults_latched

module ime_csr_props
  import ime_pkg::*;
#(
    parameter int unsigned NumFaults = 4
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    psel_i,
    input logic                    penable_i,
    input logic                    pwrite_i,
    input logic [ApbAddrWidth-3:0] word_i,
    input logic                    pwdata_fault_i,
    input logic                    pready_o,
    input logic [ApbDataWidth-1:0] prdata_o,
    input fault_t                  fault_i   [NumFaults],
    input logic                    lock_o
);

  localparam logic [ApbAddrWidth-3:0] WordIrqStatus = 10'h024 >> 2;
  localparam logic [ApbAddrWidth-3:0] WordFaultInfo = 10'h030 >> 2;
  localparam logic [ApbAddrWidth-3:0] WordFaultAddrLo = 10'h034 >> 2;
  localparam logic [ApbAddrWidth-3:0] WordFaultAddrHi = 10'h038 >> 2;
  localparam int unsigned CountWidth = 16;

  // Reports of this cycle, the lowest source first
  logic                            report;
  logic                            report_locks;
  fault_t                          first_report;
  logic [$clog2(NumFaults+1)-1:0] reports;

  always_comb begin
    report       = 1'b0;
    report_locks = 1'b0;
    first_report = '0;
    reports      = '0;
    for (int f = int'(NumFaults) - 1; f >= 0; f--) begin
      if (fault_i[f].kind != FaultNone) begin
        report       = 1'b1;
        first_report = fault_i[f];
        reports      = reports + 1'b1;
        if (fault_i[f].kind != FaultMemError) report_locks = 1'b1;
      end
    end
  end

  // APB accesses in their access phase
  logic                    access;
  logic                    read;
  logic                    irq_clear;

  assign access = psel_i && penable_i && pready_o;
  assign read = access && !pwrite_i;
  assign irq_clear = access && pwrite_i && word_i == WordIrqStatus && pwdata_fault_i;

  // What the log must show
  logic                  locked_by_fault;
  logic                  first_seen;
  fault_t                first;
  logic [CountWidth-1:0] count;
  logic                  irq_fault;
  logic [CountWidth:0]   count_sum;

  assign count_sum = {1'b0, count} + (CountWidth + 1)'(reports);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_by_fault <= 1'b0;
      first_seen      <= 1'b0;
      first           <= '0;
      count           <= '0;
      irq_fault       <= 1'b0;
    end else begin
      if (report_locks) locked_by_fault <= 1'b1;
      if (report && !first_seen) begin
        first_seen <= 1'b1;
        first      <= first_report;
      end
      count <= count_sum[CountWidth] ? '1 : count_sum[CountWidth-1:0];
      if (report) begin
        irq_fault <= 1'b1;
      end else if (irq_clear) begin
        irq_fault <= 1'b0;
      end
    end
  end

  logic info_ok;
  logic address_ok;
  logic irq_ok;

  assign info_ok = !(read && word_i == WordFaultInfo) ||
                   (prdata_o == {count, 8'd0, first.level, first.kind});
  assign address_ok = (!(read && word_i == WordFaultAddrLo) ||
                       prdata_o == first.index[31:0]) &&
                      (!(read && word_i == WordFaultAddrHi) ||
                       prdata_o == 32'(first.index[LineIdxWidth-1:32]));
  assign irq_ok = !(read && word_i == WordIrqStatus) || (prdata_o[0] == irq_fault);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      lock_latched : assert (!locked_by_fault || lock_o);
      first_fault_kept : assert (info_ok && address_ok);
      fault_irq_kept : assert (irq_ok);
      log_read_reached : cover (read && word_i == WordFaultInfo && first_seen && count > 1);
    end
  end
`else
  lock_latched :
  assert property (@(posedge clk_i) disable iff (!rst_ni) report_locks |=> lock_o && locked_by_fault)
  else $error("ime_csr_props locking fault without LOCKED");

  lock_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) locked_by_fault |-> lock_o)
  else $error("ime_csr_props LOCKED cleared without reset");

  first_fault_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read && (word_i inside {WordFaultInfo, WordFaultAddrLo, WordFaultAddrHi}) |->
                   info_ok && address_ok)
  else $error("ime_csr_props fault log does not show the first fault and the count");

  fault_irq_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read && word_i == WordIrqStatus |-> irq_ok)
  else $error("ime_csr_props IRQ_STATUS.FAULT lost or raised without a fault");
`endif

endmodule
