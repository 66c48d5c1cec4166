// GHASH array for line tags
//
// A line tag is C1*H^5 + C2*H^4 + C3*H^3 + C4*H^2 + L*H xored with the mask E(J1), and
// we compute the powers of H and L*H once per key on our own multipliers. Read lines come
// as memory R beats, each multiplied by its own powers in the cycle it arrives, and the
// read side applies the mask and compares. With four multipliers a line is one beat, with
// one it takes four. A read beat wins the multipliers, so writes and recovery take the
// cycles without one, and a read line's partial tag waits in a RAM row of its slot.

module ime_ghash #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    parameter type req_t = ime_pkg::ghash_req_t,
    parameter type rsp_t = ime_pkg::ghash_rsp_t,
    parameter type beat_t = ime_pkg::data_rd_beat_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // H from the AES unit after a data-key load
    input  logic                           h_valid_i,
    input  logic [ime_pkg::BlockWidth-1:0] h_i,
    output logic                           powers_ready_o,
    // Read beats, never refused, and the unmasked tag of each read line
    input  logic                           rd_beat_valid_i,
    input  beat_t                          rd_beat_i,
    output logic                           rd_rsp_valid_o,
    output rsp_t                           rd_rsp_o,
    // Write port
    input  logic                           wr_req_valid_i,
    output logic                           wr_req_ready_o,
    input  req_t                           wr_req_i,
    output logic                           wr_rsp_valid_o,
    output rsp_t                           wr_rsp_o,
    // Recovery port, lowest priority
    input  logic                           rec_req_valid_i,
    output logic                           rec_req_ready_o,
    input  req_t                           rec_req_i,
    output logic                           rec_rsp_valid_o,
    output rsp_t                           rec_rsp_o
);

  import ime_pkg::*;

  localparam int unsigned Mults = Cfg.ghash_mults;
  localparam int unsigned LineBlocks = 4;
  localparam int unsigned Beats = LineBlocks / Mults;
  localparam int unsigned BeatWidth = (Beats > 1) ? $clog2(Beats) : 1;
  localparam int unsigned Ports = 3;
  localparam int unsigned MulStages = 3;
  localparam int unsigned Powers = 5;
  localparam int unsigned PowerSteps = Powers;
  localparam int unsigned StepWidth = $clog2(PowerSteps);
  localparam logic [StepWidth-1:0] LastStep = StepWidth'(PowerSteps - 1);
  localparam int unsigned ReadSlots = Cfg.rd_outstanding + Cfg.wr_outstanding;
  localparam int unsigned ReadSlotWidth = $clog2(ReadSlots);

  // GCM length block for no AAD and 512 bits of ciphertext
  localparam logic [BlockWidth-1:0] LengthBlock = 128'h0000_0000_0000_0000_0000_0000_0000_0200;

  typedef enum logic [1:0] {
    PortRead    = 2'd0,
    PortWrite   = 2'd1,
    PortRecover = 2'd2
  } port_e;

  typedef logic [BeatWidth-1:0] beat_index_t;

  // Everything a line multiply carries besides its operands
  typedef struct packed {
    port_e                    port;
    logic                     first;
    logic                     last;
    logic [GhashTagWidth-1:0] tag;
    logic [BlockWidth-1:0]    mask;
    logic                     check;
    logic [TagWidth-1:0]      expected;
  } side_t;

  logic [Ports-1:0] req_valid;
  req_t             req       [Ports];

  // The read port's request slot is unused, its blocks come from the beat
  assign req_valid = {rec_req_valid_i, wr_req_valid_i, rd_beat_valid_i};
  assign req[PortRead] = '0;
  assign req[PortWrite] = wr_req_i;
  assign req[PortRecover] = rec_req_i;

  // Powers of H and L*H
  logic [BlockWidth-1:0] power_q         [Powers];
  logic [BlockWidth-1:0] length_hash_q;
  logic                  powers_ready_q;
  logic                  step_busy_q;
  logic                  step_issue_q;
  logic [ StepWidth-1:0] step_q;
  logic                  step_issue;
  logic [BlockWidth-1:0] step_operand;
  logic [ StepWidth-1:0] step_next;
  logic [PowerSteps-1:0] step_load_q;
  logic [    Powers-1:0] power_clk;
  logic                  length_hash_clk;

  assign step_issue     = step_busy_q && step_issue_q;
  assign step_operand   = (step_q == LastStep) ? LengthBlock : power_q[step_q];
  assign powers_ready_o = powers_ready_q;

  // Port grant, one port a cycle
  logic  [Ports-1:0] grant;
  beat_index_t       beat_q     [Ports];
  logic  [Ports-1:0] last_beat;
  port_e             grant_port;
  logic              line_issue;

  always_comb begin
    grant = '0;
    if (powers_ready_q) begin
      if (req_valid[PortRead]) begin
        grant[PortRead] = 1'b1;
      end else if (req_valid[PortWrite]) begin
        grant[PortWrite] = 1'b1;
      end else if (req_valid[PortRecover]) begin
        grant[PortRecover] = 1'b1;
      end
    end
    for (int unsigned p = 0; p < Ports; p++) begin
      last_beat[p] = (32'(beat_q[p]) == Beats - 1);
    end
    last_beat[PortRead] = rd_beat_i.last;
  end

  assign line_issue = (grant != '0);
  assign grant_port = grant[PortRead] ? PortRead : grant[PortWrite] ? PortWrite : PortRecover;

  assign wr_req_ready_o = grant[PortWrite] && last_beat[PortWrite];
  assign rec_req_ready_o = grant[PortRecover] && last_beat[PortRecover];

  // The read port's beat index comes with the beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < Ports; p++) beat_q[p] <= '0;
    end else begin
      for (int unsigned p = 32'(PortWrite); p < Ports; p++) begin
        if (grant[p]) begin
          beat_q[p] <= last_beat[p] ? '0 : beat_q[p] + 1'b1;
        end
      end
    end
  end

  // Operands, block beat*Mults+m goes to multiplier m against H^(5-block)
  logic  [     Mults-1:0]            mul_valid;
  logic  [BlockWidth-1:0]            mul_a         [Mults];
  logic  [BlockWidth-1:0]            mul_b         [Mults];
  logic  [     Mults-1:0]            mul_out_valid;
  logic  [BlockWidth-1:0]            mul_product   [Mults];
  beat_index_t                       granted_beat;
  beat_index_t                       read_beat;
  logic  [     Beats-1:0]            beat_pick;
  logic  [     Ports-1:0][Beats-1:0] block_pick;

  assign read_beat    = beat_index_t'(rd_beat_i.beat);
  assign granted_beat = grant[PortRead] ? read_beat : beat_q[grant_port];

  // Operands are an AND-OR over the one-hot grant and beat, and the power step never meets a
  // line in the same cycle
  always_comb begin
    beat_pick = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      for (int unsigned b = 0; b < Beats; b++) begin
        block_pick[p][b] = grant[p] && (32'((p == 32'(PortRead)) ? read_beat : beat_q[p]) == b);
        beat_pick[b] |= block_pick[p][b];
      end
    end
    for (int unsigned m = 0; m < Mults; m++) begin
      mul_valid[m] = line_issue;
      mul_a[m] = {BlockWidth{grant[PortRead]}} & line_block(rd_beat_i.data, m);
      mul_b[m] = '0;
      for (int unsigned b = 0; b < Beats; b++) begin
        for (int unsigned p = 32'(PortWrite); p < Ports; p++) begin
          mul_a[m] |= {BlockWidth{block_pick[p][b]}} & req[p].cipher[b*Mults+m];
        end
        mul_b[m] |= {BlockWidth{beat_pick[b]}} & power_q[Powers-1-(b*Mults+m)];
      end
    end
    mul_valid[0] = line_issue || step_issue;
    mul_a[0] |= {BlockWidth{step_issue}} & step_operand;
    mul_b[0] |= {BlockWidth{step_issue}} & power_q[0];
  end

  for (genvar m = 0; m < Mults; m++) begin : g_mul
    ime_ghash_mul u_mul (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (mul_valid[m]),
        .a_i        (mul_a[m]),
        .b_i        (mul_b[m]),
        .out_valid_o(mul_out_valid[m]),
        .product_o  (mul_product[m])
    );
  end

  // Side pipeline in step with the multipliers
  side_t                 issue_side;
  side_t                 side_q       [MulStages];
  logic  [MulStages-1:0] side_line_q;
  logic  [MulStages-1:0] side_power_q;

  always_comb begin
    issue_side.port     = grant_port;
    issue_side.first    = (granted_beat == '0);
    issue_side.last     = last_beat[grant_port];
    issue_side.tag      = {GhashTagWidth{grant[PortRead]}} & GhashTagWidth'(rd_beat_i.tag);
    issue_side.mask     = '0;
    issue_side.check    = 1'b0;
    issue_side.expected = '0;
    for (int unsigned p = 32'(PortWrite); p < Ports; p++) begin
      issue_side.tag |= {GhashTagWidth{grant[p]}} & req[p].tag;
      issue_side.mask |= {BlockWidth{grant[p]}} & req[p].mask;
      issue_side.check |= grant[p] & req[p].check;
      issue_side.expected |= {TagWidth{grant[p]}} & req[p].expected;
    end
  end

  // A new H drops power steps still in the multiplier
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_line_q  <= '0;
      side_power_q <= '0;
    end else begin
      side_line_q  <= {side_line_q[MulStages-2:0], line_issue};
      side_power_q <= {side_power_q[MulStages-2:0], step_issue} & {MulStages{!h_valid_i}};
    end
  end

  // Side data shifts without enables, side_line_q qualifies it
  always_ff @(posedge clk_i) begin
    side_q[0] <= issue_side;
    for (int unsigned s = 1; s < MulStages; s++) begin
      side_q[s] <= side_q[s-1];
    end
  end

  logic                   out_line;
  logic                   out_power;
  side_t                  out_side;
  logic  [BlockWidth-1:0] product_sum;

  assign out_side  = side_q[MulStages-1];
  assign out_line  = side_line_q[MulStages-1];
  assign out_power = side_power_q[MulStages-1];

  always_comb begin
    product_sum = '0;
    for (int unsigned m = 0; m < Mults; m++) product_sum ^= mul_product[m];
  end

  // Power sequence: H^2..H^5 as H^(k+1)*H, then L*H
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      powers_ready_q <= 1'b0;
      step_busy_q    <= 1'b0;
      step_issue_q   <= 1'b0;
      step_q         <= '0;
    end else if (h_valid_i) begin
      powers_ready_q <= 1'b0;
      step_busy_q    <= 1'b1;
      step_issue_q   <= 1'b1;
      step_q         <= '0;
    end else begin
      if (step_issue) begin
        step_issue_q <= 1'b0;
      end
      if (out_power) begin
        if (step_q == LastStep) begin
          step_busy_q    <= 1'b0;
          powers_ready_q <= 1'b1;
        end else begin
          step_issue_q <= 1'b1;
        end
        step_q <= step_q + 1'b1;
      end
    end
  end

  // Power registers on gated clocks. H loads on h_valid_i, which comes from a flop in the AES
  // unit. Step s writes its product into H^(s+2), or into L*H at the last step, on an enable
  // flop set the cycle before the product arrives.
  assign step_next = h_valid_i ? '0 : out_power ? step_q + 1'b1 : step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_load_q <= '0;
    end else begin
      for (int unsigned s = 0; s < PowerSteps; s++) begin
        step_load_q[s] <= side_power_q[MulStages-2] && !h_valid_i && (step_next == StepWidth'(s));
      end
    end
  end

  for (genvar p = 0; p < Powers; p++) begin : g_power
    logic [BlockWidth-1:0] value_q;

    if (p == 0) begin : g_h
      ime_clk_gate u_gate (
          .clk_i        (clk_i),
          .enable_i     (h_valid_i),
          .test_enable_i(1'b0),
          .clk_o        (power_clk[p])
      );

      always_ff @(posedge power_clk[p]) value_q <= h_i;
    end else begin : g_product
      ime_clk_gate u_gate (
          .clk_i        (clk_i),
          .enable_i     (step_load_q[p-1]),
          .test_enable_i(1'b0),
          .clk_o        (power_clk[p])
      );

      always_ff @(posedge power_clk[p]) value_q <= mul_product[0];
    end

    assign power_q[p] = value_q;
  end

  ime_clk_gate u_length_gate (
      .clk_i        (clk_i),
      .enable_i     (step_load_q[LastStep]),
      .test_enable_i(1'b0),
      .clk_o        (length_hash_clk)
  );

  always_ff @(posedge length_hash_clk) length_hash_q <= mul_product[0];

  // Sum, mask, truncate and compare. Only the first 64 bits of the tag are kept, so every
  // sum is taken over the top half of the blocks.
  localparam int unsigned HalfWidth = TagWidth;

  // The low half of a block is never used
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [HalfWidth-1:0] top_half(logic [BlockWidth-1:0] block);
    return block[BlockWidth-1-:HalfWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [HalfWidth-1:0] partial_sum;
  logic [HalfWidth-1:0] line_sum;
  logic [HalfWidth-1:0] full_tag;
  logic [ TagWidth-1:0] line_tag;

  assign line_sum = partial_sum ^ top_half(product_sum);

  if (Beats > 1) begin : g_accumulate
    logic [HalfWidth-1:0] acc_q[Ports];
    logic [HalfWidth-1:0] read_partial;

    // Partial tag of each read slot, read a stage ahead from the slot in the side pipeline.
    // A row written in the last two cycles is not yet in the RAM data, so the two writes
    // are forwarded.
    logic                     slot_we_q;
    logic [ReadSlotWidth-1:0] slot_waddr_q;
    logic [    HalfWidth-1:0] slot_wdata_q;
    logic                     slot_we_old_q;
    logic [ReadSlotWidth-1:0] slot_waddr_old_q;
    logic [    HalfWidth-1:0] slot_wdata_old_q;
    logic [    HalfWidth-1:0] slot_rdata;
    logic [ReadSlotWidth-1:0] out_slot;
    logic                     read_more;
    logic                     slot_re_q;
    logic [ReadSlotWidth-1:0] slot_raddr_q;

    assign out_slot  = ReadSlotWidth'(out_side.tag);
    assign read_more = out_line && (out_side.port == PortRead) && !out_side.last;

    ime_ram_1r1w #(
        .Depth(ReadSlots),
        .Width(HalfWidth)
    ) u_read_partial (
        .clk_i  (clk_i),
        .we_i   (slot_we_q),
        .waddr_i(slot_waddr_q),
        .wdata_i(slot_wdata_q),
        .re_i   (slot_re_q),
        .raddr_i(slot_raddr_q),
        .rdata_o(slot_rdata)
    );

    always_comb begin
      read_partial = slot_rdata;
      if (slot_we_old_q && (slot_waddr_old_q == out_slot)) read_partial = slot_wdata_old_q;
      if (slot_we_q && (slot_waddr_q == out_slot)) read_partial = slot_wdata_q;
    end

    assign partial_sum = out_side.first ? '0 :
        (out_side.port == PortRead) ? read_partial : acc_q[out_side.port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_re_q     <= 1'b0;
        slot_raddr_q  <= '0;
        slot_we_q     <= 1'b0;
        slot_we_old_q <= 1'b0;
      end else begin
        slot_re_q     <= side_line_q[MulStages-3] && (side_q[MulStages-3].port == PortRead);
        slot_raddr_q  <= ReadSlotWidth'(side_q[MulStages-3].tag);
        slot_we_q     <= read_more;
        slot_we_old_q <= slot_we_q;
      end
    end

    // Loaded every cycle, the registered enables pick the row
    always_ff @(posedge clk_i) begin
      slot_waddr_q     <= out_slot;
      slot_wdata_q     <= line_sum;
      slot_waddr_old_q <= slot_waddr_q;
      slot_wdata_old_q <= slot_wdata_q;
    end

    always_ff @(posedge clk_i) begin
      if (out_line && !out_side.last && (out_side.port != PortRead)) begin
        acc_q[out_side.port] <= line_sum;
      end
    end

`ifndef SYNTHESIS
    read_slot_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rd_beat_valid_i |-> 32'(rd_beat_i.tag) < ReadSlots)
    else $error("ime_ghash read beat for a slot beyond the read side's");
`endif
  end else begin : g_single_beat
    logic unused_first;

    // Every line is one beat, so there is no partial sum
    assign unused_first = out_side.first;
    assign partial_sum  = '0;
  end

  assign full_tag = line_sum ^ top_half(length_hash_q) ^ top_half(out_side.mask);
  assign line_tag = mac_entry({full_tag, {(BlockWidth - HalfWidth) {1'b0}}});

  logic  rsp_valid_q;
  port_e rsp_port_q;
  rsp_t  rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_port_q  <= PortRead;
    end else begin
      rsp_valid_q <= out_line && out_side.last;
      rsp_port_q  <= out_side.port;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_line && out_side.last) begin
      rsp_q.tag       <= out_side.tag;
      rsp_q.tag_value <= line_tag;
      rsp_q.match     <= !out_side.check || (line_tag == out_side.expected);
    end
  end

  assign rd_rsp_valid_o  = rsp_valid_q && (rsp_port_q == PortRead);
  assign wr_rsp_valid_o  = rsp_valid_q && (rsp_port_q == PortWrite);
  assign rec_rsp_valid_o = rsp_valid_q && (rsp_port_q == PortRecover);
  assign rd_rsp_o        = rsp_q;
  assign wr_rsp_o        = rsp_q;
  assign rec_rsp_o       = rsp_q;

`ifndef SYNTHESIS
  logic line_in_flight;

  always_comb begin
    line_in_flight = rsp_valid_q;
    line_in_flight |= (side_line_q != '0);
    for (int unsigned p = 0; p < Ports; p++) line_in_flight |= (beat_q[p] != '0);
  end

  mults_divide_line :
  assert property (@(posedge clk_i) (Mults == 1 || Mults == 2 || Mults == 4))
  else $error("ime_ghash needs 1, 2 or 4 multipliers");

  // A read beat is never refused, so it must not come before the powers are ready
  read_beat_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_beat_valid_i |-> powers_ready_q)
  else $error("ime_ghash read beat before the powers of H are ready");

  read_beat_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_beat_valid_i |-> rd_beat_i.last == (32'(rd_beat_i.beat) == Beats - 1))
  else $error("ime_ghash read beat count does not match the multipliers");

  wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_i && !wr_req_ready_o |=> wr_req_valid_i && $stable(
      wr_req_i
  ))
  else $error("ime_ghash write request changed while stalled");

  rec_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_req_valid_i && !rec_req_ready_o |=> rec_req_valid_i && $stable(
      rec_req_i
  ))
  else $error("ime_ghash recovery request changed while stalled");

  key_change_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) h_valid_i |-> !line_in_flight)
  else $error("ime_ghash H changed with a line in flight");

  no_line_before_powers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_issue |-> !step_busy_q)
  else $error("ime_ghash line issued during the power sequence");

  one_issue_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(line_issue && step_issue))
  else $error("ime_ghash line and power step issued together");

  products_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_line |-> (mul_out_valid == '1))
  else $error("ime_ghash side pipeline out of step with the multipliers");

  powers_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_power |-> mul_out_valid[0])
  else $error("ime_ghash power step out of step with multiplier 0");

  // The enable flops stand for the product's arrival, except that a new H may drop it
  power_loads_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (step_load_q != '0) |-> (h_valid_i || (out_power && step_load_q == (PowerSteps'(1) << step_q))))
  else $error("ime_ghash power enable flops out of step with the power sequence");

  grant_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant))
  else $error("ime_ghash grant not one-hot");
`endif

endmodule
