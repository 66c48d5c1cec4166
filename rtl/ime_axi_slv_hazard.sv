// Same-line hazard table. One entry a read slot and one a write slot holds the line of
// a request from its issue to its line_done, and a write slot keeps its line through the
// read, merge and write of a read-modify-write. Both stream heads are compared with every
// entry in parallel. A read conflicts with a live write, and a write with any live entry.
// Lines that re-encryption holds conflict with both heads. Re-encryption takes a line once
// no live entry needs it, where a write that waits in the counter cache for its increment
// does not count, because it has neither read nor written the line. Entries are compared
// by a tag of the low line bits, so lines that share a tag wait for each other as if they
// were one line.

module ime_axi_slv_hazard #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    localparam int unsigned RdSlots = Cfg.rd_outstanding,
    localparam int unsigned WrSlots = Cfg.wr_outstanding,
    localparam int unsigned RdSlotWidth = $clog2(RdSlots),
    localparam int unsigned WrSlotWidth = $clog2(WrSlots)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Stream heads
    input  logic [   ime_pkg::LineIdxWidth-1:0] rd_line_i,
    output logic                                rd_conflict_o,
    input  logic [   ime_pkg::LineIdxWidth-1:0] wr_line_i,
    output logic                                wr_conflict_o,
    // Issue and line_done
    input  logic                                rd_set_i,
    input  logic [             RdSlotWidth-1:0] rd_set_slot_i,
    input  logic                                rd_clear_i,
    input  logic [             RdSlotWidth-1:0] rd_clear_slot_i,
    input  logic                                rd_refused_clear_i,
    input  logic [             RdSlotWidth-1:0] rd_refused_clear_slot_i,
    input  logic                                wr_set_i,
    input  logic [             WrSlotWidth-1:0] wr_set_slot_i,
    input  logic                                wr_clear_i,
    input  logic [             WrSlotWidth-1:0] wr_clear_slot_i,
    // Writes between their line request and their counter answer
    input  logic                                wr_wait_set_i,
    input  logic [             WrSlotWidth-1:0] wr_wait_set_slot_i,
    input  logic                                wr_wait_clear_i,
    input  logic [             WrSlotWidth-1:0] wr_wait_clear_slot_i,
    // Re-encryption, its held lines and the line it asks for
    input  logic                                reenc_page_valid_i,
    input  logic [  ime_pkg::BlockIdxWidth-1:0] reenc_page_i,
    input  logic [   ime_pkg::LinesPerPage-1:0] reenc_held_i,
    input  logic [ime_pkg::PageOffsetWidth-1:0] reenc_lock_line_i,
    output logic                                reenc_lock_free_o,
    // Line held by each write slot
    output logic [   ime_pkg::LineIdxWidth-1:0] wr_slot_line_o      [WrSlots]
);

  // Lines at or above the largest region never get here, so the top bits are not kept
  localparam int unsigned KeptWidth = Cfg.region_log2_max - $clog2(ime_pkg::LineBytes);
  localparam int unsigned OffsetWidth = ime_pkg::PageOffsetWidth;
  localparam int unsigned PageWidth = KeptWidth - OffsetWidth;

  // A read entry keeps only the tag. Two lines share a tag when they lie a multiple of
  // 256 KiB apart, which only makes the later of them wait.
  localparam int unsigned TagWidth = 12;

  logic [RdSlots-1:0] rd_live_q;
  logic [WrSlots-1:0] wr_live_q;
  logic [TagWidth-1:0] rd_tag_q[RdSlots];
  logic [KeptWidth-1:0] wr_line_q[WrSlots];
  logic [TagWidth-1:0] rd_head_tag;
  logic [TagWidth-1:0] wr_head_tag;
  logic [TagWidth-1:0] reenc_tag;

  logic [RdSlots-1:0] rd_hit_wr_head;
  logic [WrSlots-1:0] wr_hit_rd_head;
  logic [WrSlots-1:0] wr_hit_wr_head;
  logic [WrSlots-1:0] wr_wait_q;
  logic [RdSlots-1:0] rd_hit_reenc;
  logic [WrSlots-1:0] wr_hit_reenc;
  logic rd_head_held;
  logic wr_head_held;

  function automatic logic reenc_holds(logic [KeptWidth-1:0] line, logic page_valid,
                                       logic [PageWidth-1:0] page,
                                       logic [ime_pkg::LinesPerPage-1:0] held);
    return page_valid && (line[KeptWidth-1:OffsetWidth] == page) && held[line[OffsetWidth-1:0]];
  endfunction

  assign rd_head_tag = rd_line_i[TagWidth-1:0];
  assign wr_head_tag = wr_line_i[TagWidth-1:0];

  // Parallel compare
  always_comb begin
    for (int unsigned s = 0; s < RdSlots; s++) begin
      rd_hit_wr_head[s] = rd_live_q[s] && (rd_tag_q[s] == wr_head_tag);
    end
    for (int unsigned s = 0; s < WrSlots; s++) begin
      wr_hit_rd_head[s] = wr_live_q[s] && (wr_line_q[s][TagWidth-1:0] == rd_head_tag);
      wr_hit_wr_head[s] = wr_live_q[s] && (wr_line_q[s][TagWidth-1:0] == wr_head_tag);
      wr_slot_line_o[s] = ime_pkg::LineIdxWidth'(wr_line_q[s]);
    end
  end

  // Re-encryption
  assign reenc_tag = TagWidth'({reenc_page_i[PageWidth-1:0], reenc_lock_line_i});
  assign rd_head_held = reenc_holds(
      rd_line_i[KeptWidth-1:0], reenc_page_valid_i, reenc_page_i[PageWidth-1:0], reenc_held_i
  );
  assign wr_head_held = reenc_holds(
      wr_line_i[KeptWidth-1:0], reenc_page_valid_i, reenc_page_i[PageWidth-1:0], reenc_held_i
  );

  always_comb begin
    for (int unsigned s = 0; s < RdSlots; s++) begin
      rd_hit_reenc[s] = rd_live_q[s] && (rd_tag_q[s] == reenc_tag);
    end
    for (int unsigned s = 0; s < WrSlots; s++) begin
      wr_hit_reenc[s] = wr_live_q[s] && !wr_wait_q[s] && (wr_line_q[s][TagWidth-1:0] == reenc_tag);
    end
  end

  assign reenc_lock_free_o = (rd_hit_reenc == '0) && (wr_hit_reenc == '0);

  assign rd_conflict_o = (wr_hit_rd_head != '0) || rd_head_held;
  assign wr_conflict_o = (wr_hit_wr_head != '0) || (rd_hit_wr_head != '0) || wr_head_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_wait_q <= '0;
    end else begin
      if (wr_wait_clear_i) wr_wait_q[wr_wait_clear_slot_i] <= 1'b0;
      if (wr_wait_set_i) wr_wait_q[wr_wait_set_slot_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_live_q <= '0;
      wr_live_q <= '0;
    end else begin
      if (rd_clear_i) rd_live_q[rd_clear_slot_i] <= 1'b0;
      if (rd_refused_clear_i) rd_live_q[rd_refused_clear_slot_i] <= 1'b0;
      if (rd_set_i) rd_live_q[rd_set_slot_i] <= 1'b1;
      if (wr_clear_i) wr_live_q[wr_clear_slot_i] <= 1'b0;
      if (wr_set_i) wr_live_q[wr_set_slot_i] <= 1'b1;
    end
  end

  // Line and tag storage, only read while live
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < RdSlots; s++) rd_tag_q[s] <= '0;
      for (int unsigned s = 0; s < WrSlots; s++) wr_line_q[s] <= '0;
    end else begin
      if (rd_set_i) rd_tag_q[rd_set_slot_i] <= rd_head_tag;
      if (wr_set_i) wr_line_q[wr_set_slot_i] <= wr_line_i[KeptWidth-1:0];
    end
  end

`ifndef SYNTHESIS
  // A tag is held by at most one write slot, and never by a write and a read at once
  logic line_shared;

  always_comb begin
    line_shared = 1'b0;
    for (int unsigned w = 0; w < WrSlots; w++) begin
      for (int unsigned other = w + 1; other < WrSlots; other++) begin
        line_shared |= wr_live_q[w] && wr_live_q[other] &&
            (wr_line_q[w][TagWidth-1:0] == wr_line_q[other][TagWidth-1:0]);
      end
      for (int unsigned r = 0; r < RdSlots; r++) begin
        line_shared |= wr_live_q[w] && rd_live_q[r] && (wr_line_q[w][TagWidth-1:0] == rd_tag_q[r]);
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
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rd_clear_i |-> rd_live_q[rd_clear_slot_i]) and
                   (rd_refused_clear_i |-> rd_live_q[rd_refused_clear_slot_i]))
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

  wait_only_while_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_wait_set_i |-> wr_live_q[wr_wait_set_slot_i])
  else $error("write waits for its increment without a live slot");

  wait_ends_before_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_clear_i |-> !wr_wait_q[wr_clear_slot_i] ||
                   (wr_wait_clear_i && wr_wait_clear_slot_i == wr_clear_slot_i))
  else $error("write slot released while it waits for its increment");

  page_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reenc_page_valid_i |-> (reenc_page_i >> PageWidth) == '0)
  else $error("re-encrypted page beyond the largest region");

  wr_line_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_set_i |-> (wr_line_i >> KeptWidth) == '0)
  else $error("write line beyond the largest region");
`endif

endmodule
