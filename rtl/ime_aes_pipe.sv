// Round-pipelined AES-256 encryption, one block accepted every cycle

// Stage 0 adds round key 0 and stages 1 to 14 each run one round, so a block leaves 15 cycles
// after it enters. Every stage picks its round key by the key select that travels with the
// block, and the context travels alongside untouched.
module ime_aes_pipe #(
    parameter type ctx_t = logic,
    localparam int unsigned Rounds = 14,
    localparam int unsigned NumKeys = 2,
    localparam int unsigned BlockWidth = ime_pkg::BlockWidth
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         in_valid_i,
    input  ime_pkg::key_sel_e                                            in_key_i,
    input  logic              [BlockWidth-1:0]                           in_block_i,
    input  ctx_t                                                         in_ctx_i,
    input  logic              [   NumKeys-1:0][Rounds:0][BlockWidth-1:0] round_keys_i,
    output logic                                                         out_valid_o,
    output ime_pkg::key_sel_e                                            out_key_o,
    output logic              [BlockWidth-1:0]                           out_block_o,
    output ctx_t                                                         out_ctx_o,
    output logic                                                         ahead_valid_o,
    output ctx_t                                                         ahead_ctx_o,
    output logic              [   NumKeys-1:0]                           key_busy_o
);

  logic              [Rounds:0]                 valid_q;
  ime_pkg::key_sel_e                            key_q      [Rounds+1];
  ctx_t                                         ctx_q      [Rounds+1];
  logic              [Rounds:0][   NumKeys-1:0] key_pick_q;
  logic              [Rounds:0][BlockWidth-1:0] round_key;
  logic              [Rounds:0][BlockWidth-1:0] state_q;
  logic              [Rounds:0][BlockWidth-1:0] state_d;

  // Initial AddRoundKey
  assign state_d[0] = in_block_i ^ round_key[0];

  // Each stage picks its round key with a one-hot key select kept beside the key select, so
  // the pick is one AND-OR a bit
  for (genvar r = 1; r <= Rounds; r++) begin : g_round
    always_comb begin
      round_key[r] = '0;
      for (int k = 0; k < NumKeys; k++) begin
        round_key[r] |= {BlockWidth{key_pick_q[r-1][k]}} & round_keys_i[k][r];
      end
    end

    ime_aes_round #(
        .Last(r == Rounds)
    ) u_round (
        .state_i    (state_q[r-1]),
        .round_key_i(round_key[r]),
        .state_o    (state_d[r])
    );
  end

  assign round_key[0] = round_keys_i[in_key_i][0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Rounds-1:0], in_valid_i};
    end
  end

  // Data and context shift without enables, valid_q qualifies them
  always_ff @(posedge clk_i) begin
    state_q <= state_d;
    key_q[0] <= in_key_i;
    key_pick_q[0] <= NumKeys'(1) << in_key_i;
    ctx_q[0] <= in_ctx_i;
    for (int r = 1; r <= Rounds; r++) begin
      key_q[r] <= key_q[r-1];
      key_pick_q[r] <= key_pick_q[r-1];
      ctx_q[r] <= ctx_q[r-1];
    end
  end

  assign out_valid_o   = valid_q[Rounds];
  assign out_key_o     = key_q[Rounds];
  assign out_block_o   = state_q[Rounds];
  assign out_ctx_o     = ctx_q[Rounds];
  assign ahead_valid_o = valid_q[Rounds-1];
  assign ahead_ctx_o   = ctx_q[Rounds-1];

  always_comb begin
    key_busy_o = '0;
    for (int r = 0; r <= Rounds; r++) begin
      if (valid_q[r]) key_busy_o[key_q[r]] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  output_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(out_valid_o))
  else $error("ime_aes_pipe output valid unknown");

  input_key_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(in_key_i))
  else $error("ime_aes_pipe block entered with an unknown key select");
`endif

endmodule
