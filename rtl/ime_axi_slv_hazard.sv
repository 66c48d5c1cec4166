// Same-line hazard table. One entry a read slot and one a write slot holds the line of
// a request from its issue to its line_done, and a write slot keeps its line through the
// read, merge and write of a read-modify-write. Both stream heads are compared with every
// entry in parallel. A read conflicts with a live write, and a write with any live entry.

module ime_axi_slv_hazard #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    localparam int unsigned RdSlots = Cfg.rd_outstanding,
    localparam int unsigned WrSlots = Cfg.wr_outstanding,
    localparam int unsigned RdSlotWidth = $clog2(RdSlots),
    localparam int unsigned WrSlotWidth = $clog2(WrSlots)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Stream heads
    input  logic [ime_pkg::LineIdxWidth-1:0] rd_line_i,
    output logic                             rd_conflict_o,
    input  logic [ime_pkg::LineIdxWidth-1:0] wr_line_i,
    output logic                             wr_conflict_o,
    // Issue and line_done
    input  logic                             rd_set_i,
    input  logic [          RdSlotWidth-1:0] rd_set_slot_i,
    input  logic                             rd_clear_i,
    input  logic [          RdSlotWidth-1:0] rd_clear_slot_i,
    input  logic                             wr_set_i,
    input  logic [          WrSlotWidth-1:0] wr_set_slot_i,
    input  logic                             wr_clear_i,
    input  logic [          WrSlotWidth-1:0] wr_clear_slot_i,
    // Line held by each write slot
    output logic [ime_pkg::LineIdxWidth-1:0] wr_slot_line_o [WrSlots]
);

  // Lines at or above the largest region never get here, so the top bits are not kept
  localparam int unsigned KeptWidth = Cfg.region_log2_max - $clog2(ime_pkg::LineBytes);

  logic [RdSlots-1:0] rd_live_q;
  logic [WrSlots-1:0] wr_live_q;
  logic [KeptWidth-1:0] rd_line_q[RdSlots];
  logic [KeptWidth-1:0] wr_line_q[WrSlots];

  logic [RdSlots-1:0] rd_hit_wr_head;
  logic [WrSlots-1:0] wr_hit_rd_head;
  logic [WrSlots-1:0] wr_hit_wr_head;

  // Parallel compare
  always_comb begin
    for (int unsigned s = 0; s < RdSlots; s++) begin
      rd_hit_wr_head[s] = rd_live_q[s] && (rd_line_q[s] == wr_line_i[KeptWidth-1:0]);
    end
    for (int unsigned s = 0; s < WrSlots; s++) begin
      wr_hit_rd_head[s] = wr_live_q[s] && (wr_line_q[s] == rd_line_i[KeptWidth-1:0]);
      wr_hit_wr_head[s] = wr_live_q[s] && (wr_line_q[s] == wr_line_i[KeptWidth-1:0]);
      wr_slot_line_o[s] = ime_pkg::LineIdxWidth'(wr_line_q[s]);
    end
  end

  assign rd_conflict_o = (wr_hit_rd_head != '0);
  assign wr_conflict_o = (wr_hit_wr_head != '0) || (rd_hit_wr_head != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_live_q <= '0;
      wr_live_q <= '0;
    end else begin
      if (rd_clear_i) rd_live_q[rd_clear_slot_i] <= 1'b0;
      if (rd_set_i) rd_live_q[rd_set_slot_i] <= 1'b1;
      if (wr_clear_i) wr_live_q[wr_clear_slot_i] <= 1'b0;
      if (wr_set_i) wr_live_q[wr_set_slot_i] <= 1'b1;
    end
  end

  // Line storage, only read while live
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < RdSlots; s++) rd_line_q[s] <= '0;
      for (int unsigned s = 0; s < WrSlots; s++) wr_line_q[s] <= '0;
    end else begin
      if (rd_set_i) rd_line_q[rd_set_slot_i] <= rd_line_i[KeptWidth-1:0];
      if (wr_set_i) wr_line_q[wr_set_slot_i] <= wr_line_i[KeptWidth-1:0];
    end
  end

`ifndef SYNTHESIS
  // A line is held by at most one write slot, and never by a write and a read at once
  logic line_shared;

  always_comb begin
    line_shared = 1'b0;
    for (int unsigned w = 0; w < WrSlots; w++) begin
      for (int unsigned other = w + 1; other < WrSlots; other++) begin
        line_shared |= wr_live_q[w] && wr_live_q[other] && (wr_line_q[w] == wr_line_q[other]);
      end
      for (int unsigned r = 0; r < RdSlots; r++) begin
        line_shared |= wr_live_q[w] && rd_live_q[r] && (wr_line_q[w] == rd_line_q[r]);
      end
    end
  end

  line_held_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_shared)
  else $error("a write shares its line with another live request");

  rd_set_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_set_i |-> !rd_live_q[rd_set_slot_i])
  else $error("read slot entered twice");

  wr_set_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_set_i |-> !wr_live_q[wr_set_slot_i])
  else $error("write slot entered twice");

  rd_clear_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_clear_i |-> rd_live_q[rd_clear_slot_i])
  else $error("read slot left without entering");

  wr_clear_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_clear_i |-> wr_live_q[wr_clear_slot_i])
  else $error("write slot left without entering");

  rd_set_no_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_set_i |-> !rd_conflict_o)
  else $error("read entered over a live write of its line");

  wr_set_no_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_set_i |-> !wr_conflict_o)
  else $error("write entered over a live request of its line");

  rd_line_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_set_i |-> (rd_line_i >> KeptWidth) == '0)
  else $error("read line beyond the largest region");

  wr_line_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_set_i |-> (wr_line_i >> KeptWidth) == '0)
  else $error("write line beyond the largest region");
`endif

endmodule
