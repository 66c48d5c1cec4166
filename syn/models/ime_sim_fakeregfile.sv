// Simulation model of an ASAP7 one-read one-write fakeregfile macro

// The PDK gives no behaviour for these macros, so this model fixes the one the RAM wrapper
// expects: a read returns the word one cycle after ren_in, a read of the word being written
// on the same edge returns the old word, and rdata_out holds when ren_in is low.
module ime_sim_fakeregfile #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 wclk,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    Width-1:0] wdata_in,
    input  logic [    Width-1:0] wmask_in,
    input  logic                 rclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    Width-1:0] rdata_out
);

  logic [Width-1:0] mem_q[Depth];

  // Masked write, a set mask bit writes that data bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

  // Icarus, used for the netlist's reset check, takes no concurrent assertions
`ifndef __ICARUS__
  enable_known :
  assert property (@(posedge wclk) !$isunknown({wen_in, ren_in}))
  else $error("fakeregfile enable unknown");

  write_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown({waddr_in, wmask_in}))
  else $error("fakeregfile write with unknown address or mask");

  read_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("fakeregfile read with unknown address");
`endif

endmodule
