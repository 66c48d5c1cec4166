// AES-256 key schedule and the round-key registers of both keys

// One iterative schedule of four S-boxes serves both keys. A loaded key waits until no block
// under the old key of its role is queued or in a pipeline, then writes one round key a cycle
// into the registers of its role, which feed the pipeline stages. A key of the other role that
// arrives meanwhile is held and expanded next. Each expansion ends with one pipeline pass of
// the zero block, and E_k(0) (H for the data key, L for CMAC) is kept beside the round keys.
module ime_aes_keyexp #(
    localparam int unsigned Rounds = 14,
    localparam int unsigned NumKeys = 2,
    localparam int unsigned BlockWidth = ime_pkg::BlockWidth,
    localparam int unsigned KeyWidth = ime_pkg::KeyWidth,
    localparam int unsigned StepWidth = 4
) (
    input  logic                                                               clk_i,
    input  logic                                                               rst_ni,
    input  logic                                                               load_i,
    input  ime_pkg::key_sel_e                                                  load_sel_i,
    input  logic              [  KeyWidth-1:0]                                 key_i,
    input  logic              [   NumKeys-1:0]                                 quiet_i,
    output logic                                                               zero_req_o,
    output ime_pkg::key_sel_e                                                  zero_key_o,
    input  logic                                                               zero_ack_i,
    input  logic                                                               zero_done_i,
    input  ime_pkg::key_sel_e                                                  zero_done_key_i,
    input  logic              [BlockWidth-1:0]                                 zero_block_i,
    output logic              [   NumKeys-1:0]                                 loaded_o,
    output logic              [   NumKeys-1:0][      Rounds:0][BlockWidth-1:0] round_keys_o,
    output logic              [   NumKeys-1:0][BlockWidth-1:0]                 zero_enc_o,
    output logic              [   NumKeys-1:0]                                 zero_enc_valid_o
);

  typedef enum logic [2:0] {
    KeyIdle,
    KeyWait,
    KeyExpand,
    KeyZero,
    KeyZeroWait
  } key_state_e;

  key_state_e state_q;
  key_state_e state_d;
  ime_pkg::key_sel_e active_q;
  ime_pkg::key_sel_e active_d;
  logic [StepWidth-1:0] step_q;
  logic [StepWidth-1:0] step_d;
  logic [NumKeys-1:0] loaded_q;
  logic [NumKeys-1:0] loaded_d;
  logic held_q;
  logic held_d;
  ime_pkg::key_sel_e held_sel_q;
  logic [KeyWidth-1:0] held_key_q;
  logic [KeyWidth-1:0] roll_q;
  logic [KeyWidth-1:0] roll_d;
  logic [NumKeys-1:0][Rounds:0][BlockWidth-1:0] round_keys_q;
  logic [NumKeys-1:0][BlockWidth-1:0] zero_enc_q;
  logic [NumKeys-1:0] zero_enc_valid_q;
  logic [NumKeys-1:0] shift_q;
  logic [NumKeys-1:0] round_key_clk;

  logic hold_load;
  logic capture_zero;
  logic finished;
  logic [BlockWidth-1:0] older;
  logic [BlockWidth-1:0] newer;
  logic [31:0] last_word;
  logic [31:0] sub_in;
  logic [31:0] sub_out;
  logic [StepWidth-1:0] target;
  logic [7:0] rcon;
  logic [31:0] temp;
  logic [3:0][31:0] next_words;

  // Round key step+2 from round keys step and step+1, which the roll register holds
  assign older = roll_q[KeyWidth-1-:BlockWidth];
  assign newer = roll_q[BlockWidth-1:0];
  assign last_word = newer[31:0];
  assign target = step_q + StepWidth'(2);
  assign sub_in = target[0] ? last_word : {last_word[23:0], last_word[31:24]};

  ime_aes_sbox #(
      .Bytes(4)
  ) u_sbox (
      .data_i(sub_in),
      .data_o(sub_out)
  );

  // Even round keys 2 to 14 take Rcon 01 to 40
  assign rcon = 8'h01 << (target[StepWidth-1:1] - 3'd1);
  assign temp = target[0] ? sub_out : (sub_out ^ {rcon, 24'h0});

  always_comb begin
    next_words[3] = older[127:96] ^ temp;
    next_words[2] = older[95:64] ^ next_words[3];
    next_words[1] = older[63:32] ^ next_words[2];
    next_words[0] = older[31:0] ^ next_words[1];
  end

  assign capture_zero = (state_q == KeyZeroWait) && zero_done_i && (zero_done_key_i == active_q)
                        && !(load_i && load_sel_i == active_q);
  assign finished = capture_zero;

  always_comb begin
    state_d  = state_q;
    active_d = active_q;
    step_d   = step_q;
    roll_d   = roll_q;
    loaded_d = loaded_q;
    held_d   = held_q;

    unique case (state_q)
      KeyWait: begin
        if (quiet_i[active_q]) begin
          state_d = KeyExpand;
          step_d  = '0;
        end
      end
      KeyExpand: begin
        step_d = step_q + 1'b1;
        roll_d = {newer, next_words};
        if (step_q == StepWidth'(Rounds)) state_d = KeyZero;
      end
      KeyZero: begin
        if (zero_ack_i) state_d = KeyZeroWait;
      end
      KeyZeroWait: begin
        if (finished) begin
          loaded_d[active_q] = 1'b1;
          state_d = KeyIdle;
          if (held_q) begin
            state_d  = KeyWait;
            active_d = held_sel_q;
            roll_d   = held_key_q;
            held_d   = 1'b0;
          end
        end
      end
      default: ;
    endcase

    // A load of the role in the schedule restarts it, a load of the other role is held
    hold_load = load_i && (state_d != KeyIdle) && (load_sel_i != active_d);
    if (load_i) begin
      loaded_d[load_sel_i] = 1'b0;
      if (hold_load) begin
        held_d = 1'b1;
      end else begin
        state_d  = KeyWait;
        active_d = load_sel_i;
        roll_d   = key_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= KeyIdle;
      active_q <= ime_pkg::KeyData;
      step_q <= '0;
      loaded_q <= '0;
      held_q <= 1'b0;
      held_sel_q <= ime_pkg::KeyData;
      zero_enc_valid_q <= '0;
      shift_q <= '0;
    end else begin
      state_q  <= state_d;
      active_q <= active_d;
      step_q   <= step_d;
      loaded_q <= loaded_d;
      held_q   <= held_d;
      if (hold_load) held_sel_q <= load_sel_i;
      for (int k = 0; k < NumKeys; k++) begin
        zero_enc_valid_q[k] <= capture_zero && (active_q == ime_pkg::key_sel_e'(k));
        shift_q[k] <= (state_d == KeyExpand) && (active_d == ime_pkg::key_sel_e'(k));
      end
    end
  end

  // Key material and round keys are data, loaded_o qualifies them
  always_ff @(posedge clk_i) begin
    roll_q <= roll_d;
    if (hold_load) held_key_q <= key_i;
    for (int k = 0; k < NumKeys; k++) begin
      if (capture_zero && active_q == ime_pkg::key_sel_e'(k)) zero_enc_q[k] <= zero_block_i;
    end
  end

  // The round keys of the role being expanded shift down one register a cycle and enter at
  // round 14, so after 15 steps round key r sits in register r. Each register loads from its
  // neighbour, on a clock gated by the role's shift flop, and holds with no multiplexer.
  for (genvar k = 0; k < NumKeys; k++) begin : g_round_keys
    ime_clk_gate u_gate (
        .clk_i        (clk_i),
        .enable_i     (shift_q[k]),
        .test_enable_i(1'b0),
        .clk_o        (round_key_clk[k])
    );

    logic [Rounds:0][BlockWidth-1:0] keys_q;

    always_ff @(posedge round_key_clk[k]) begin
      keys_q <= {older, keys_q[Rounds:1]};
    end

    assign round_keys_q[k] = keys_q;
  end

  assign zero_req_o = (state_q == KeyZero);
  assign zero_key_o = active_q;
  assign loaded_o = loaded_q;
  assign round_keys_o = round_keys_q;
  assign zero_enc_o = zero_enc_q;
  assign zero_enc_valid_o = zero_enc_valid_q;

`ifndef SYNTHESIS
  shift_selects_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      shift_q == ({NumKeys{state_q == KeyExpand}} & (NumKeys'(1) << active_q)))
  else $error("ime_aes_keyexp round-key shift select out of step with the schedule");

  expand_only_when_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == KeyExpand) |-> quiet_i[active_q])
  else $error("ime_aes_keyexp round keys rewritten while blocks under this key are live");

  expanding_key_not_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q != KeyIdle) |-> !loaded_q[active_q])
  else $error("ime_aes_keyexp key reported loaded while it is expanded");

  held_key_is_other_role :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_q |-> (state_q != KeyIdle) && (held_sel_q != active_q) && !loaded_q[held_sel_q])
  else $error("ime_aes_keyexp held key of the role being expanded");

  zero_ack_only_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) zero_ack_i |-> zero_req_o)
  else $error("ime_aes_keyexp zero block accepted without a request");

  step_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == KeyExpand) |-> (step_q <= StepWidth'(Rounds)))
  else $error("ime_aes_keyexp expansion step out of range");
`endif

endmodule
