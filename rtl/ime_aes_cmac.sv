// CMAC sequencer, slot store and chaining of the five passes

// A hash job takes a slot in the bank of one pipeline when it is granted, and the four child
// blocks go into that bank in the next cycle, from a register. Every pass re-enters the same pipeline in the cycle after it
// leaves, ahead of any new block, so the chaining value never needs storing and a job ends
// exactly five pipeline trips after its first pass. The message block for the next pass is
// read one stage before the pass leaves.
module ime_aes_cmac #(
    parameter int unsigned Pipes = 4,
    parameter int unsigned SlotsPerPipe = 8,
    parameter type ctx_t = logic,
    localparam int unsigned BlockWidth = ime_pkg::BlockWidth,
    localparam int unsigned ChildBlocks = 4,
    localparam int unsigned ChildWidth = ChildBlocks * BlockWidth,
    localparam int unsigned PipeIdxWidth = (Pipes > 1) ? $clog2(Pipes) : 1,
    localparam int unsigned SlotIdxWidth = (SlotsPerPipe > 1) ? $clog2(SlotsPerPipe) : 1
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    output logic                                                 free_o,
    output logic                                                 spare_o,
    output logic              [PipeIdxWidth-1:0]                 alloc_pipe_o,
    output logic              [SlotIdxWidth-1:0]                 alloc_slot_o,
    input  logic                                                 alloc_i,
    input  logic              [  ChildWidth-1:0]                 alloc_child_i,
    input  logic              [       Pipes-1:0]                 ahead_valid_i,
    input  ctx_t                                                 ahead_ctx_i    [Pipes],
    input  logic              [       Pipes-1:0]                 out_valid_i,
    input  ime_pkg::key_sel_e                                    out_key_i      [Pipes],
    input  logic              [       Pipes-1:0][BlockWidth-1:0] out_block_i,
    input  ctx_t                                                 out_ctx_i      [Pipes],
    input  logic              [             1:0][BlockWidth-1:0] subkey_i,
    output logic              [       Pipes-1:0]                 reentry_valid_o,
    output logic              [       Pipes-1:0][BlockWidth-1:0] reentry_block_o,
    output ctx_t                                                 reentry_ctx_o  [Pipes]
);

  localparam logic [2:0] LastPass = 3'd4;
  localparam int unsigned Slots = Pipes * SlotsPerPipe;
  localparam int unsigned CountWidth = $clog2(Slots + 1);

  logic [Pipes-1:0][SlotsPerPipe-1:0] busy_q;
  logic [Pipes-1:0][SlotsPerPipe-1:0] alloc_mask;
  logic [Pipes-1:0][SlotsPerPipe-1:0] free_mask;
  logic [Pipes-1:0] bank_free;
  logic [Pipes-1:0] bank_gnt;
  logic bank_valid;
  logic [Pipes-1:0] read_en;
  logic [Pipes-1:0][ChildWidth-1:0] read_data;
  logic [Pipes-1:0] leaving;
  logic [ChildWidth-1:0] child_blocks;
  logic [Pipes-1:0] write_q;
  logic [SlotIdxWidth-1:0] write_slot_q;
  logic [ChildWidth-1:0] write_data_q;
  logic [CountWidth-1:0] busy_count_q;
  logic [CountWidth-1:0] freed;

  // Child in block order, block k at bits [128k +: 128]
  for (genvar k = 0; k < ChildBlocks; k++) begin : g_child
    assign child_blocks[BlockWidth*k+:BlockWidth] = ime_pkg::line_block(alloc_child_i, k);
  end

  // Bank choice rotates over pipelines with a free slot, lowest free slot within it
  always_comb begin
    for (int p = 0; p < Pipes; p++) begin
      bank_free[p] = (busy_q[p] != '1);
    end
  end

  if (Pipes > 1) begin : g_bank_arb
    ime_rr_arb #(
        .N(Pipes)
    ) u_bank_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (bank_free),
        .ack_i    (alloc_i),
        .gnt_o    (bank_gnt),
        .gnt_idx_o(alloc_pipe_o),
        .valid_o  (bank_valid)
    );
  end else begin : g_one_bank
    assign bank_gnt = bank_free;
    assign alloc_pipe_o = '0;
    assign bank_valid = bank_free[0];
  end

  assign free_o = bank_valid;

  always_comb begin
    alloc_slot_o = '0;
    for (int s = SlotsPerPipe - 1; s >= 0; s--) begin
      if (!busy_q[alloc_pipe_o][s]) alloc_slot_o = SlotIdxWidth'(s);
    end
  end

  // Store writes leave from flops, the first pass reads its slot at least 14 cycles later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= alloc_i ? bank_gnt : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    write_slot_q <= alloc_slot_o;
    write_data_q <= child_blocks;
  end

  // Slot store, one bank per pipeline
  for (genvar p = 0; p < Pipes; p++) begin : g_bank
    assign read_en[p] = ahead_valid_i[p] && !ahead_ctx_i[p].internal
                        && (ahead_ctx_i[p].kind == ime_pkg::AesCmac)
                        && (ahead_ctx_i[p].index != LastPass);

    ime_ram_1r1w #(
        .Depth(SlotsPerPipe),
        .Width(ChildWidth)
    ) u_store (
        .clk_i  (clk_i),
        .we_i   (write_q[p]),
        .waddr_i(write_slot_q),
        .wdata_i(write_data_q),
        .re_i   (read_en[p]),
        .raddr_i(ahead_ctx_i[p].slot),
        .rdata_o(read_data[p])
    );

    // Next pass, with K1 folded into the last message block
    assign leaving[p] = out_valid_i[p] && !out_ctx_i[p].internal
                        && (out_ctx_i[p].kind == ime_pkg::AesCmac);
    assign reentry_valid_o[p] = leaving[p] && (out_ctx_i[p].index != LastPass);

    always_comb begin
      reentry_block_o[p] = out_block_i[p]
          ^ read_data[p][BlockWidth*out_ctx_i[p].index[1:0]+:BlockWidth];
      if (out_ctx_i[p].index == LastPass - 3'd1) begin
        reentry_block_o[p] = reentry_block_o[p] ^ subkey_i[out_key_i[p]];
      end
      reentry_ctx_o[p] = out_ctx_i[p];
      reentry_ctx_o[p].index = out_ctx_i[p].index + 3'd1;
    end
  end

  // Slot bookkeeping
  always_comb begin
    alloc_mask = '0;
    free_mask  = '0;
    for (int p = 0; p < Pipes; p++) begin
      if (alloc_i && bank_gnt[p]) alloc_mask[p][alloc_slot_o] = 1'b1;
      if (leaving[p] && out_ctx_i[p].index == LastPass) free_mask[p][out_ctx_i[p].slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q | alloc_mask) & ~free_mask;
    end
  end

  // Two slots or more free, for a choice made beside a CMAC grant that is still out
  always_comb begin
    freed = '0;
    for (int p = 0; p < Pipes; p++) begin
      freed = freed + CountWidth'(leaving[p] && out_ctx_i[p].index == LastPass);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_count_q <= '0;
    end else begin
      busy_count_q <= busy_count_q + CountWidth'(alloc_i) - freed;
    end
  end

  assign spare_o = (32'(busy_count_q) + 2 <= Slots);

`ifndef SYNTHESIS
  busy_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(busy_count_q) == $countones(busy_q))
  else $error("ime_aes_cmac busy slot count out of step");

  alloc_only_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i |-> (free_o && !busy_q[alloc_pipe_o][alloc_slot_o]))
  else $error("ime_aes_cmac slot allocated twice");

  free_only_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_mask & ~busy_q) == '0)
  else $error("ime_aes_cmac slot freed while not in use");

  for (genvar p = 0; p < Pipes; p++) begin : g_check
    pass_has_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        leaving[p] |-> busy_q[p][out_ctx_i[p].slot])
    else $error("ime_aes_cmac pass left a pipeline without a live slot");

    pass_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        leaving[p] |-> (out_ctx_i[p].index <= LastPass))
    else $error("ime_aes_cmac pass number out of range");
  end
`endif

endmodule
