// Simulation model of an ASAP7 single-port fakeram macro

// The PDK gives no behaviour for these macros, so this model fixes the one the RAM wrapper
// expects: a read returns the word one cycle after ce_in with we_in low, and rd_out holds
// its value through writes and idle cycles.
module ime_sim_fakeram #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    Width-1:0] wd_in,
    output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

  // Icarus, used for the netlist's reset check, takes no concurrent assertions
`ifndef __ICARUS__
  enable_known :
  assert property (@(posedge clk) !$isunknown(ce_in))
  else $error("fakeram chip enable unknown");

  access_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("fakeram access with unknown control");
`endif

endmodule
