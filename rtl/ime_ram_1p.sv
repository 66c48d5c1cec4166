// Single-port RAM wrapper with a behavioral model

module ime_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Behavioral array, mapped to a macro in synthesis above 4,096 bits
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      rdata_o <= mem_q[addr_i];
    end
  end

`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth))
  else $error("ime_ram_1p address out of range");
`endif

endmodule
