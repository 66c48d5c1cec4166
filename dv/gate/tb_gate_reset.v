// Reset of a synthesized netlist from unknown state, in Icarus with the cells' own models

`timescale 1ns / 1ps

module tb_gate_reset;
  localparam integer ResetCycles = 16;
  localparam integer CheckCycles = 64;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #1.0415 clk = ~clk;

  // Every input idles, with pf_warn_ni high, from time 0. Only the flops and RAMs start unknown.
  wire [`GATE_HOST_REQ_W-1:0] host_req = {`GATE_HOST_REQ_W{1'b0}};
  wire [`GATE_MEM_RSP_W-1:0]  mem_rsp = {`GATE_MEM_RSP_W{1'b0}};
  wire [`GATE_APB_REQ_W-1:0]  apb_req = {`GATE_APB_REQ_W{1'b0}};
  wire [`GATE_KEY_REQ_W-1:0]  key_req = {`GATE_KEY_REQ_W{1'b0}};
  wire [`GATE_NV_RSP_W-1:0]   nv_rsp = {`GATE_NV_RSP_W{1'b0}};
  wire [`GATE_HOST_RSP_W-1:0] host_rsp;
  wire [`GATE_MEM_REQ_W-1:0]  mem_req;
  wire [`GATE_APB_RSP_W-1:0]  apb_rsp;
  wire [`GATE_NV_REQ_W-1:0]   nv_req;
  wire key_ready;
  wire drain_done;
  wire irq;

  `GATE_TOP u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .host_req_i(host_req),
      .host_rsp_o(host_rsp),
      .mem_req_o(mem_req),
      .mem_rsp_i(mem_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .key_req_i(key_req),
      .key_ready_o(key_ready),
      .nv_req_o(nv_req),
      .nv_rsp_i(nv_rsp),
      .pf_warn_ni(1'b1),
      .drain_done_o(drain_done),
      .irq_o(irq)
  );

  // Handshake bits of the buses and the single-bit outputs. A masked vector with an unknown
  // bit reduces to x.
  wire [5:0] control = {
    ^(host_rsp & `GATE_HOST_RSP_CONTROL),
    ^(mem_req & `GATE_MEM_REQ_CONTROL),
    ^(apb_rsp & `GATE_APB_RSP_CONTROL),
    ^(nv_req & `GATE_NV_REQ_CONTROL),
    ^{key_ready, drain_done},
    irq
  };

  integer cycle;
  integer errors = 0;

  task check(input [8*16-1:0] phase);
    if (^control === 1'bx) begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display("gate-reset: %0s cycle %0d, unknown control output (host_rsp %b mem_req %b apb_rsp %b nv_req %b key_ready %b drain_done %b irq %b)",
                 phase, cycle, control[5], control[4], control[3], control[2], key_ready,
                 drain_done, irq);
      end
    end
  endtask

  // Two cycles before reset, at least one control output must be unknown, which shows that
  // the netlist really starts from x and that the check below can see it
  initial begin
    for (cycle = 0; cycle < 2; cycle = cycle + 1) @(negedge clk);
    if (^control !== 1'bx) begin
      $display("gate-reset: FAIL, every control output is known before reset, so the check sees no x");
      $fatal(1);
    end
    rst_n = 1'b0;
    for (cycle = 0; cycle < ResetCycles; cycle = cycle + 1) @(posedge clk);
    #0.1 check("in reset");
    rst_n = 1'b1;
    for (cycle = 0; cycle < CheckCycles; cycle = cycle + 1) begin
      @(negedge clk);
      check("after reset");
    end
    if (errors != 0) begin
      $display("gate-reset: FAIL, %0d checks saw an unknown control output", errors);
      $fatal(1);
    end
    $display("gate-reset: PASS, every control output known in reset and for %0d cycles after it",
             CheckCycles);
    $finish;
  end
endmodule
