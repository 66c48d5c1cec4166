// Properties of the metadata path from the counter cache to the root, bound into ime_top and
// proved by fv_meta_path

// One watched UPD chain, a free constant in a proof and the next one level 0 sends in
// simulation. Once no chain is live at level 0, the root must have taken an UPD chain at least
// as new as the watched one, because a chain that merged at a level ends there and a newer
// chain carries its entry on. After the drain starts, the path must go quiet within Bound
// cycles. Neither is required once the region has locked.
module ime_path_props
  import ime_pkg::*;
#(
    parameter int unsigned Bound = 4096,
    localparam int unsigned BoundWidth = $clog2(Bound + 2)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                lock_i,
    input logic                drain_i,
    input logic                low_valid_i,
    input logic                low_ready_i,
    input chain_op_e           low_op_i,
    input logic [SeqWidth-1:0] low_seq_i,
    input logic                root_valid_i,
    input logic                root_ready_i,
    input chain_op_e           root_op_i,
    input logic [SeqWidth-1:0] root_seq_i,
    input logic                live_i
);

  typedef logic [SeqWidth-1:0] seq_t;

  logic low_upd;
  logic root_upd;

  assign low_upd  = low_valid_i && low_ready_i && low_op_i == ChainUpd;
  assign root_upd = root_valid_i && root_ready_i && root_op_i == ChainUpd;

  seq_t watch;
  logic armed;
  logic sent;
  logic reached;
  logic locked;

`ifdef FORMAL
  always_ff @(posedge clk_i) watch <= watch;
  assign armed = 1'b1;
`else
  logic armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch   <= '0;
      armed_q <= 1'b0;
    end else if (!armed_q && low_upd) begin
      watch   <= low_seq_i;
      armed_q <= 1'b1;
    end else if (armed_q && reached) begin
      armed_q <= 1'b0;
    end
  end

  assign armed = armed_q;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent    <= 1'b0;
      reached <= 1'b0;
      locked  <= 1'b0;
    end else begin
      // In simulation the chain that arms the watch is the watched one
      if ((armed && low_upd && low_seq_i == watch) || (!armed && low_upd)) sent <= 1'b1;
      if (armed && sent && root_upd && seq_le(watch, root_seq_i)) reached <= 1'b1;
      if (lock_i) locked <= 1'b1;
`ifndef FORMAL
      if (armed && reached) begin
        sent    <= 1'b0;
        reached <= 1'b0;
      end
`endif
    end
  end

  // Cycles since the drain started while a chain is still live
  logic [BoundWidth-1:0] drain_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_cycles <= '0;
    end else if (drain_i && live_i && drain_cycles <= BoundWidth'(Bound)) begin
      drain_cycles <= drain_cycles + 1'b1;
    end
  end

  logic reach_ok;
  logic drain_ok;

  assign reach_ok = !(armed && sent && !live_i && !locked && !lock_i) || reached;
  assign drain_ok = locked || lock_i || drain_cycles <= BoundWidth'(Bound);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      write_reaches_root : assert (reach_ok);
      drain_within_bound : assert (drain_ok);
      reached_root : cover (reached && !live_i);
      drain_quiet : cover (drain_i && !live_i && drain_cycles != '0);
    end
  end
`else
  write_reaches_root :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reach_ok)
  else $error("ime_path_props UPD chain %0d ended before a chain as new reached the root", watch);

  drain_within_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_ok)
  else $error("ime_path_props chains still live %0d cycles into the drain", Bound);
`endif

endmodule
