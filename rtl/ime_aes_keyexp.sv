// AES-256 key expansion and stored round keys for one key

// A loaded key waits until no block under the old key is queued or in a pipeline, then
// expands one round key a cycle into the store. It then asks for one pipeline pass of the
// zero block, and E_k(0) (H for the data key, L for CMAC) is kept next to the round keys.
// The key counts as loaded only after that pass returns.
module ime_aes_keyexp #(
    localparam int unsigned Rounds = 14,
    localparam int unsigned BlockWidth = ime_pkg::BlockWidth,
    localparam int unsigned KeyWidth = ime_pkg::KeyWidth,
    localparam int unsigned StepWidth = 4
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  load_i,
    input  logic [  KeyWidth-1:0]                 key_i,
    input  logic                                  quiet_i,
    output logic                                  zero_req_o,
    input  logic                                  zero_ack_i,
    input  logic                                  zero_done_i,
    input  logic [BlockWidth-1:0]                 zero_block_i,
    output logic                                  loaded_o,
    output logic [      Rounds:0][BlockWidth-1:0] round_keys_o,
    output logic [BlockWidth-1:0]                 zero_enc_o,
    output logic                                  zero_enc_valid_o
);

  typedef enum logic [2:0] {
    KeyEmpty,
    KeyWait,
    KeyExpand,
    KeyZero,
    KeyZeroWait,
    KeyReady
  } key_state_e;

  key_state_e state_q;
  key_state_e state_d;
  logic [StepWidth-1:0] step_q;
  logic [StepWidth-1:0] step_d;
  logic [KeyWidth-1:0] roll_q;
  logic [KeyWidth-1:0] roll_d;
  logic [Rounds:0][BlockWidth-1:0] round_keys_q;
  logic [BlockWidth-1:0] zero_enc_q;
  logic zero_enc_valid_q;

  logic [BlockWidth-1:0] older;
  logic [BlockWidth-1:0] newer;
  logic [31:0] last_word;
  logic [31:0] sub_in;
  logic [31:0] sub_out;
  logic [7:0] rcon;
  logic [31:0] temp;
  logic [3:0][31:0] next_words;
  logic capture_zero;

  // Next round key from the two before it
  assign older = roll_q[KeyWidth-1-:BlockWidth];
  assign newer = roll_q[BlockWidth-1:0];
  assign last_word = newer[31:0];
  assign sub_in = step_q[0] ? last_word : {last_word[23:0], last_word[31:24]};

  ime_aes_sbox #(
      .Bytes(4)
  ) u_sbox (
      .data_i(sub_in),
      .data_o(sub_out)
  );

  // Round keys 2, 4, ..., 14 take Rcon 01, 02, ..., 40
  assign rcon = 8'h01 << (step_q[StepWidth-1:1] - 3'd1);
  assign temp = step_q[0] ? sub_out : (sub_out ^ {rcon, 24'h0});

  always_comb begin
    next_words[3] = older[127:96] ^ temp;
    next_words[2] = older[95:64] ^ next_words[3];
    next_words[1] = older[63:32] ^ next_words[2];
    next_words[0] = older[31:0] ^ next_words[1];
  end

  // Lifecycle
  always_comb begin
    state_d = state_q;
    step_d  = step_q;
    roll_d  = roll_q;
    unique case (state_q)
      KeyWait: begin
        if (quiet_i) begin
          state_d = KeyExpand;
          step_d  = StepWidth'(1);
        end
      end
      KeyExpand: begin
        step_d = step_q + 1'b1;
        if (step_q != StepWidth'(1)) begin
          roll_d = {newer, next_words};
        end
        if (step_q == StepWidth'(Rounds)) begin
          state_d = KeyZero;
        end
      end
      KeyZero: begin
        if (zero_ack_i) state_d = KeyZeroWait;
      end
      KeyZeroWait: begin
        if (zero_done_i) state_d = KeyReady;
      end
      default: ;
    endcase
    if (load_i) begin
      state_d = KeyWait;
      roll_d  = key_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= KeyEmpty;
      step_q <= '0;
      zero_enc_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      step_q <= step_d;
      zero_enc_valid_q <= capture_zero;
    end
  end

  assign capture_zero = (state_q == KeyZeroWait) && zero_done_i && !load_i;

  // Key material and round keys are data, loaded_o qualifies them
  always_ff @(posedge clk_i) begin
    roll_q <= roll_d;
    if (state_q == KeyExpand) begin
      if (step_q == StepWidth'(1)) begin
        round_keys_q[0] <= older;
        round_keys_q[1] <= newer;
      end else begin
        round_keys_q[step_q] <= next_words;
      end
    end
    if (capture_zero) begin
      zero_enc_q <= zero_block_i;
    end
  end

  assign zero_req_o = (state_q == KeyZero);
  assign loaded_o = (state_q == KeyReady);
  assign round_keys_o = round_keys_q;
  assign zero_enc_o = zero_enc_q;
  assign zero_enc_valid_o = zero_enc_valid_q;

`ifndef SYNTHESIS
  expand_only_when_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (state_q == KeyExpand) |-> quiet_i)
  else $error("ime_aes_keyexp round keys rewritten while blocks under this key are live");

  zero_ack_only_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) zero_ack_i |-> zero_req_o)
  else $error("ime_aes_keyexp zero block accepted without a request");

  step_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == KeyExpand) |-> (step_q >= StepWidth'(1) && step_q <= StepWidth'(Rounds)))
  else $error("ime_aes_keyexp expansion step out of range");
`endif

endmodule
