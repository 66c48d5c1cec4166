// Data row coherence of the counter cache pipeline, bound into ime_ctr_cache_pipe

// The entry admits an operation only while no older one in the stages changes its set. One
// watched data row: a free constant in a proof. Its shadow takes every write decided for
// it. A write hit in the fourth stage on that row must see the shadow, so it raises the
// newest minor and no increment is lost to a stale read.
module ime_ctr_cache_pipe_props
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgSmall,
    parameter int unsigned LineAddrWidth = 1,
    parameter int unsigned SetIdxWidth = 1,
    parameter int unsigned Stages = 4
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      take_i,
    input logic [  SetIdxWidth-1:0]                  take_set_i,
    input logic [       Stages-1:0]                  busy_valid_i,
    input logic [       Stages-1:0][SetIdxWidth-1:0] busy_set_i,
    input logic                                      write_hit_i,
    input logic [LineAddrWidth-1:0]                  hit_row_i,
    input logic [    LineWidth-1:0]                  data_rdata_i,
    input logic                                      data_we_i,
    input logic [LineAddrWidth-1:0]                  data_waddr_i,
    input logic [    LineWidth-1:0]                  data_wdata_i
);

  logic [LineAddrWidth-1:0] watch_row;
  logic                     known;
  logic [    LineWidth-1:0] shadow;

`ifdef FORMAL
  // A register without reset or initial value that keeps its value is a free constant
  always_ff @(posedge clk_i) watch_row <= watch_row;
`else
  assign watch_row = '0;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known  <= 1'b0;
      shadow <= '0;
    end else if (data_we_i && data_waddr_i == watch_row) begin
      known  <= 1'b1;
      shadow <= data_wdata_i;
    end
  end

  // The entry admits an operation only while no older one changes its set
  logic admit_ok;

  always_comb begin
    admit_ok = 1'b1;
    for (int i = 0; i < Stages; i++) begin
      if (take_i && busy_valid_i[i] && busy_set_i[i] == take_set_i) admit_ok = 1'b0;
    end
  end

  ctr_block_t shadow_block;
  logic       read_ok;

  assign shadow_block = ctr_block_t'(shadow);

  assign read_ok = !(write_hit_i && hit_row_i == watch_row && known) || data_rdata_i == shadow;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      admitted_set_clear : assert (admit_ok);
      write_reads_newest : assert (read_ok);
      second_write_reached :
      cover (write_hit_i && hit_row_i == watch_row && known && shadow_block.minor[0] != '0);
    end
  end
`else
  admitted_set_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> admit_ok)
  else
    $error("ime_ctr_cache_pipe_props operation admitted into set %0d while it changes", take_set_i);

  write_reads_newest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_hit_i |-> read_ok)
  else $error("ime_ctr_cache_pipe_props write hit on row %0d read a stale block", watch_row);
`endif

endmodule
