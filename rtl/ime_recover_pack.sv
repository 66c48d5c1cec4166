// Packs the recovered minors of each counter block into its 64-bit entries

// Minors arrive in line order, up to one a lane in a cycle. Minor i takes bits 7i to 7i+6 of
// the block, so an entry fills after nine or ten minors, and the minor that crosses into the
// next entry is split between the two. Each full entry is handed on with the block slot it
// belongs to, and the seventh entry of a block, which ends exactly with minor 63, is marked
// last. The major and zero bits of the block are left as stored.
module ime_recover_pack
  import ime_pkg::*;
#(
    parameter int unsigned Lanes = 1,
    parameter int unsigned BlockSlots = 2,
    localparam int unsigned BlockSlotWidth = $clog2(BlockSlots)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,
    input  logic [     Lanes-1:0]                      minor_valid_i,
    input  logic [     Lanes-1:0][MaxMinorWidth-1:0]   minor_i,
    output logic                                       entry_valid_o,
    output logic [BlockSlotWidth-1:0]                  entry_slot_o,
    output logic [               2:0]                  entry_index_o,
    output logic                                       entry_last_o,
    output logic [    EntryWidth-1:0]                  entry_o,
    input  logic                                       entry_taken_i
);

  localparam int unsigned PosWidth = $clog2(EntryWidth);

  typedef logic [PosWidth-1:0] pos_t;

  logic [EntryWidth-1:0]     acc_q;
  pos_t                      pos_q;
  logic [2:0]                index_q;
  logic [BlockSlotWidth-1:0] slot_q;
  logic [EntryWidth-1:0]     acc_d;
  pos_t                      pos_d;
  logic [2:0]                index_d;
  logic [BlockSlotWidth-1:0] slot_d;
  logic                      emit;
  logic [EntryWidth-1:0]     emit_entry;
  logic [2:0]                emit_index;
  logic [BlockSlotWidth-1:0] emit_slot;
  logic                      emit_last;

  // Minors of one cycle in lane order, each ORed in at its bit position
  logic [EntryWidth+MaxMinorWidth-1:0] placed;

  always_comb begin
    placed     = '0;
    acc_d      = acc_q;
    pos_d      = pos_q;
    index_d    = index_q;
    slot_d     = slot_q;
    emit       = 1'b0;
    emit_entry = '0;
    emit_index = '0;
    emit_slot  = '0;
    emit_last  = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      if (minor_valid_i[l]) begin
        placed = (EntryWidth + MaxMinorWidth)'(minor_i[l]) << pos_d;
        acc_d  = acc_d | placed[EntryWidth-1:0];
        if (32'(pos_d) + MaxMinorWidth >= EntryWidth) begin
          emit       = 1'b1;
          emit_entry = acc_d;
          emit_index = index_d;
          emit_slot  = slot_d;
          emit_last  = (index_d == 3'd6);
          acc_d      = EntryWidth'(placed[EntryWidth+:MaxMinorWidth]);
          if (index_d == 3'd6) begin
            index_d = '0;
            slot_d  = (32'(slot_d) == BlockSlots - 1) ? '0 : slot_d + 1'b1;
          end else begin
            index_d = index_d + 1'b1;
          end
        end
        pos_d = pos_d + pos_t'(MaxMinorWidth);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q         <= '0;
      pos_q         <= '0;
      index_q       <= '0;
      slot_q        <= '0;
      entry_valid_o <= 1'b0;
      entry_slot_o  <= '0;
      entry_index_o <= '0;
      entry_last_o  <= 1'b0;
      entry_o       <= '0;
    end else if (start_i) begin
      acc_q         <= '0;
      pos_q         <= '0;
      index_q       <= '0;
      slot_q        <= '0;
      entry_valid_o <= 1'b0;
    end else begin
      acc_q   <= acc_d;
      pos_q   <= pos_d;
      index_q <= index_d;
      slot_q  <= slot_d;
      if (emit) begin
        entry_valid_o <= 1'b1;
        entry_slot_o  <= emit_slot;
        entry_index_o <= emit_index;
        entry_last_o  <= emit_last;
        entry_o       <= emit_entry;
      end else if (entry_taken_i) begin
        entry_valid_o <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // An entry needs nine minors, and the node store takes it within two cycles
  entry_taken_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   emit |-> !entry_valid_o || entry_taken_i)
  else $error("ime_recover_pack entry ready before the last one was written");
`endif

endmodule
