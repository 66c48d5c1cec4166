// Chain sequence numbers, in-order emission to level 1, credits and pinned lines

// Every chain the counter cache starts takes the next sequence number and a slot indexed by
// that number. Messages leave for level 1 strictly in sequence order, an UPD only once its
// hash has returned. A slot stays live until the chain's end record, which also hands back
// the chain's credits. A cached line with an UPD that has not yet left is pinned, and an UPD
// whose probe found its level-1 node on chip gives that level-1 pin back with its message.
module ime_ctr_cache_chain
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter int unsigned Slots = 128,
    parameter int unsigned NumEnds = Cfg.tree_levels + 1,
    // Chains that operations already in the cache pipeline may start
    parameter int unsigned Ahead = 5,
    localparam int unsigned Sets = Cfg.ctr_lines / Cfg.ctr_ways,
    localparam int unsigned Ways = Cfg.ctr_ways,
    localparam int unsigned SetIdxWidth = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int unsigned WayIdxWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned SlotIdxWidth = $clog2(Slots),
    localparam int unsigned CreditWidth = $clog2(Cfg.upd_credits + 1),
    localparam int unsigned PinCountWidth = $clog2(Cfg.upd_credits + 1),
    localparam int unsigned EndCountWidth = $clog2(NumEnds + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Chain start
    input  logic                           start_i,
    input  chain_op_e                      start_op_i,
    input  logic       [BlockIdxWidth-1:0] start_block_i,
    input  logic                           start_miss_i,
    input  logic                           start_pin_i,
    input  logic       [  SetIdxWidth-1:0] start_set_i,
    input  logic       [  WayIdxWidth-1:0] start_way_i,
    output logic       [     SeqWidth-1:0] next_seq_o,
    output logic                           room_o,
    // UPD hashes
    input  logic                           hash_valid_i,
    input  logic       [ SlotIdxWidth-1:0] hash_slot_i,
    input  logic       [   EntryWidth-1:0] hash_entry_i,
    // Messages to level 1
    output logic                           chain_valid_o,
    output chain_msg_t                     chain_o,
    output logic       [PinCountWidth-1:0] chain_pins_o,
    input  logic                           chain_ready_i,
    // Chain ends, and releases of the verifier
    input  logic       [      NumEnds-1:0] end_valid_i,
    input  end_rec_t   [      NumEnds-1:0] end_i,
    input  logic                           release_valid_i,
    input  release_t                       release_i,
    // Credits in use
    output logic       [  CreditWidth-1:0] upd_used_o,
    output logic       [  CreditWidth-1:0] miss_used_o,
    // Ends of UPD chains this cycle, and of those that hold a miss credit
    output logic       [EndCountWidth-1:0] upd_ends_o,
    output logic       [EndCountWidth-1:0] miss_ends_o,
    // Pinned ways of one set
    input  logic       [  SetIdxWidth-1:0] pin_set_i,
    output logic       [         Ways-1:0] pin_ways_o,
    output logic                           live_o,
    output logic                           idle_o
);

  localparam int unsigned Pins = Cfg.upd_credits;
  localparam int unsigned PinIdxWidth = (Pins > 1) ? $clog2(Pins) : 1;

  if (Slots > (1 << (SeqWidth - 1)) || (1 << SlotIdxWidth) != Slots) begin : g_slot_check
    $error("ime_ctr_cache_chain needs a power-of-two slot count within half the seq space");
  end

  // The slot is the low part of the sequence number
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotIdxWidth-1:0] slot_of(logic [SeqWidth-1:0] seq);
    return seq[SlotIdxWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot state
  logic      [        Slots-1:0]                    live_q;
  logic      [        Slots-1:0]                    unreleased_q;
  logic      [        Slots-1:0]                    upd_q;
  logic      [        Slots-1:0]                    miss_q;
  logic      [        Slots-1:0]                    l1_pin_q;
  logic      [        Slots-1:0]                    ready_q;
  logic      [        Slots-1:0][  PinIdxWidth-1:0] pin_idx_q;
  logic      [     SeqWidth-1:0]                    next_seq_q;
  logic      [     SeqWidth-1:0]                    emit_seq_q;
  logic      [ SlotIdxWidth-1:0]                    start_slot;
  logic      [ SlotIdxWidth-1:0]                    emit_slot;

  // Output message
  logic                                             out_valid_q;
  chain_op_e                                        out_op_q;
  logic      [     SeqWidth-1:0]                    out_seq_q;
  logic      [  PinIdxWidth-1:0]                    out_pin_q;
  logic                                             out_l1_pin_q;
  logic      [BlockIdxWidth-1:0]                    out_block;
  logic      [   EntryWidth-1:0]                    out_hash;
  logic                                             emit;
  logic                                             sent;

  // Pins
  logic      [         Pins-1:0]                    pin_valid_q;
  logic      [         Pins-1:0][  SetIdxWidth-1:0] pin_set_q;
  logic      [         Pins-1:0][  WayIdxWidth-1:0] pin_way_q;
  logic      [         Pins-1:0][PinCountWidth-1:0] pin_count_q;
  logic                                             pin_add;
  logic      [         Pins-1:0]                    pin_inc;
  logic      [         Pins-1:0]                    pin_dec;
  logic                                             pin_match;
  logic      [  PinIdxWidth-1:0]                    pin_match_idx;
  logic      [  PinIdxWidth-1:0]                    pin_free_idx;
  logic      [  PinIdxWidth-1:0]                    pin_add_idx;

  // Credits
  logic      [  CreditWidth-1:0]                    upd_used_q;
  logic      [  CreditWidth-1:0]                    miss_used_q;
  logic      [EndCountWidth-1:0]                    upd_returns;
  logic      [EndCountWidth-1:0]                    miss_returns;

  assign start_slot = slot_of(next_seq_q);
  assign emit_slot  = slot_of(emit_seq_q);
  assign next_seq_o = next_seq_q;

  // One slot for each operation that can be in the cache pipeline, and one for the next. A
  // chain that ends at a merge or fold level gives its credits back but waits in ime_pverify
  // until every older chain has passed, so a slot is held until its chain is released, which
  // keeps new chains inside the verifier's window of the same size. A live slot is always
  // unreleased.
  always_comb begin
    room_o = 1'b1;
    for (int i = 0; i < Ahead; i++) begin
      if (unreleased_q[slot_of(next_seq_q+SeqWidth'(i))]) room_o = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreleased_q <= '0;
    end else begin
      if (release_valid_i && !release_i.early) unreleased_q[slot_of(release_i.seq)] <= 1'b0;
      if (start_i) unreleased_q[start_slot] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Emission in sequence order
  // ---------------------------------------------------------------------------------------

  assign sent = out_valid_q && chain_ready_i;
  assign emit = (emit_seq_q != next_seq_q) && ready_q[emit_slot] && (!out_valid_q || sent);

  ime_ram_1r1w #(
      .Depth(Slots),
      .Width(BlockIdxWidth)
  ) u_block (
      .clk_i  (clk_i),
      .we_i   (start_i),
      .waddr_i(start_slot),
      .wdata_i(start_block_i),
      .re_i   (emit),
      .raddr_i(emit_slot),
      .rdata_o(out_block)
  );

  ime_ram_1r1w #(
      .Depth(Slots),
      .Width(EntryWidth)
  ) u_hash (
      .clk_i  (clk_i),
      .we_i   (hash_valid_i),
      .waddr_i(hash_slot_i),
      .wdata_i(hash_entry_i),
      .re_i   (emit),
      .raddr_i(emit_slot),
      .rdata_o(out_hash)
  );

  // A VERI carries the fetched child, an UPD the new entry
  always_comb begin
    chain_valid_o         = out_valid_q;
    chain_o.op            = out_op_q;
    chain_o.spec          = 1'b0;
    chain_o.child_fetched = (out_op_q == ChainVeri);
    chain_o.seq           = out_seq_q;
    chain_o.index         = out_block;
    chain_o.entry         = (out_op_q == ChainUpd) ? out_hash : '0;
    chain_pins_o          = PinCountWidth'(out_l1_pin_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_op_q     <= ChainVeri;
      out_l1_pin_q <= 1'b0;
      emit_seq_q   <= '0;
    end else begin
      if (emit) begin
        out_valid_q  <= 1'b1;
        out_op_q     <= upd_q[emit_slot] ? ChainUpd : ChainVeri;
        out_l1_pin_q <= upd_q[emit_slot] && l1_pin_q[emit_slot];
        emit_seq_q   <= emit_seq_q + 1'b1;
      end else if (sent) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_seq_q <= emit_seq_q;
      out_pin_q <= pin_idx_q[emit_slot];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Slots, starts and ends
  // ---------------------------------------------------------------------------------------

  always_comb begin
    upd_returns  = '0;
    miss_returns = '0;
    for (int i = 0; i < NumEnds; i++) begin
      if (end_valid_i[i] && upd_q[slot_of(end_i[i].seq)]) begin
        upd_returns = upd_returns + 1'b1;
      end
      if (end_valid_i[i] && miss_q[slot_of(end_i[i].seq)]) begin
        miss_returns = miss_returns + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= '0;
      upd_q       <= '0;
      miss_q      <= '0;
      l1_pin_q    <= '0;
      ready_q     <= '0;
      next_seq_q  <= '0;
      upd_used_q  <= '0;
      miss_used_q <= '0;
    end else begin
      for (int i = 0; i < NumEnds; i++) begin
        if (end_valid_i[i]) begin
          live_q[slot_of(end_i[i].seq)] <= 1'b0;
        end
      end
      if (hash_valid_i) begin
        ready_q[hash_slot_i] <= 1'b1;
      end
      if (start_i) begin
        live_q[start_slot]   <= 1'b1;
        upd_q[start_slot]    <= (start_op_i == ChainUpd);
        miss_q[start_slot]   <= (start_op_i == ChainUpd) && start_miss_i;
        l1_pin_q[start_slot] <= (start_op_i == ChainUpd) && start_pin_i;
        ready_q[start_slot]  <= (start_op_i == ChainVeri);
        next_seq_q           <= next_seq_q + 1'b1;
      end
      upd_used_q  <= upd_used_q + CreditWidth'(start_i && start_op_i == ChainUpd) -
                     CreditWidth'(upd_returns);
      miss_used_q <= miss_used_q + CreditWidth'(start_i && start_op_i == ChainUpd && start_miss_i) -
                     CreditWidth'(miss_returns);
    end
  end

  // Pin entry of each slot, read only for a started UPD
  always_ff @(posedge clk_i) begin
    if (start_i) pin_idx_q[start_slot] <= pin_add_idx;
  end

  assign upd_used_o  = upd_used_q;
  assign miss_used_o = miss_used_q;
  assign upd_ends_o  = upd_returns;
  assign miss_ends_o = miss_returns;
  assign live_o      = (live_q != '0);
  assign idle_o      = !live_o && !out_valid_q;

  // ---------------------------------------------------------------------------------------
  // Pinned lines, one entry per line with UPD chains not yet sent
  // ---------------------------------------------------------------------------------------

  assign pin_add     = start_i && (start_op_i == ChainUpd);

  always_comb begin
    pin_match     = 1'b0;
    pin_match_idx = '0;
    pin_free_idx  = '0;
    for (int p = Pins - 1; p >= 0; p--) begin
      if (pin_valid_q[p] && pin_set_q[p] == start_set_i && pin_way_q[p] == start_way_i) begin
        pin_match     = 1'b1;
        pin_match_idx = PinIdxWidth'(p);
      end
      if (!pin_valid_q[p]) pin_free_idx = PinIdxWidth'(p);
    end
    pin_add_idx = pin_match ? pin_match_idx : pin_free_idx;
  end

  // A start adds to its line's entry, a sent UPD takes one away
  always_comb begin
    for (int p = 0; p < Pins; p++) begin
      pin_inc[p] = pin_add && (pin_add_idx == PinIdxWidth'(p));
      pin_dec[p] = sent && (out_op_q == ChainUpd) && (out_pin_q == PinIdxWidth'(p));
    end
  end

  always_comb begin
    pin_ways_o = '0;
    for (int p = 0; p < Pins; p++) begin
      if (pin_valid_q[p] && pin_set_q[p] == pin_set_i) pin_ways_o[pin_way_q[p]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q <= '0;
      pin_set_q   <= '0;
      pin_way_q   <= '0;
      pin_count_q <= '0;
    end else begin
      for (int p = 0; p < Pins; p++) begin
        if (pin_inc[p] && !pin_valid_q[p]) begin
          pin_valid_q[p] <= 1'b1;
          pin_set_q[p]   <= start_set_i;
          pin_way_q[p]   <= start_way_i;
          pin_count_q[p] <= PinCountWidth'(1);
        end else if (pin_inc[p] != pin_dec[p]) begin
          pin_count_q[p] <= pin_inc[p] ? pin_count_q[p] + 1'b1 : pin_count_q[p] - 1'b1;
          if (pin_dec[p] && pin_count_q[p] == PinCountWidth'(1)) pin_valid_q[p] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  start_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !live_q[start_slot])
  else $error("chain started on a live slot");

  live_is_unreleased :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (live_q & ~unreleased_q) == '0)
  else $error("ime_ctr_cache_chain live slot already released");

  hash_for_live_upd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hash_valid_i |-> live_q[hash_slot_i] && upd_q[hash_slot_i] && !ready_q[hash_slot_i])
  else $error("UPD hash for a slot that does not wait for one");

  for (genvar i = 0; i < NumEnds; i++) begin : g_end_check
    end_of_live_chain :
    assert property (@(posedge clk_i) disable iff (!rst_ni) end_valid_i[i] |-> live_q[slot_of(
        end_i[i].seq
    )] && (end_i[i].seq - emit_seq_q) >= (next_seq_q - emit_seq_q))
    else $error("end record for a chain that is not live or not yet sent");
  end

  credits_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(upd_used_q) <= Cfg.upd_credits && 32'(miss_used_q) <= Cfg.miss_credits &&
                   miss_used_q <= upd_used_q)
  else $error("credit count out of range");

  pin_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pin_add |-> pin_match || (pin_valid_q != '1))
  else $error("no pin entry free");

  pins_with_upd :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chain_valid_o && chain_pins_o != '0 |-> chain_o.op == ChainUpd &&
                                                         chain_pins_o == PinCountWidth'(1))
  else $error("level-1 pin given back by a chain other than one UPD");

  pins_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chain_valid_o && !chain_ready_i |=> $stable(
      chain_pins_o
  ))
  else $error("level-1 pins changed before the chain message was taken");

  message_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chain_valid_o && !chain_ready_i |=> chain_valid_o && $stable(
      chain_o
  ))
  else $error("chain message changed before it was taken");
`endif

endmodule
