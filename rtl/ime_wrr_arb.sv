// Weighted round-robin arbiter, requester i keeps the grant for up to Weight[i] acks

module ime_wrr_arb #(
    parameter int unsigned N = 2,
    parameter int unsigned Weight[N] = '{default: 1},
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned CreditWidth = 8
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                ack_i,
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o,
    output logic                valid_o
);

  logic [          N-1:0] held_q;
  logic [CreditWidth-1:0] used_q;
  logic [          N-1:0] rr_gnt;
  logic [   IdxWidth-1:0] rr_idx;
  logic                   rr_ack;
  logic                   keep;
  logic                   weight_spent;
  logic                   rr_valid;

  // The holder keeps the grant while it requests and has weight left
  assign keep = ((held_q & req_i) != '0);

  assign gnt_o = keep ? held_q : rr_gnt;
  assign valid_o = (req_i != '0);

  always_comb begin
    gnt_idx_o    = rr_idx;
    weight_spent = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o    = IdxWidth'(i);
        weight_spent = (32'(used_q) + 1 >= Weight[i]);
      end
    end
  end

  // The round-robin pointer moves only when a holder gives up the grant
  assign rr_ack = ack_i && valid_o && weight_spent;

  ime_rr_arb #(
      .N(N)
  ) u_rr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (keep ? held_q : req_i),
      .ack_i    (rr_ack),
      .gnt_o    (rr_gnt),
      .gnt_idx_o(rr_idx),
      .valid_o  (rr_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      used_q <= '0;
    end else if (ack_i && valid_o) begin
      if (weight_spent) begin
        held_q <= '0;
        used_q <= '0;
      end else begin
        held_q <= gnt_o;
        used_q <= used_q + 1'b1;
      end
    end else if (!keep) begin
      held_q <= '0;
      used_q <= '0;
    end
  end

`ifndef SYNTHESIS
  inner_valid_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rr_valid == valid_o)
  else $error("ime_wrr_arb inner arbiter out of step");

  grant_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("ime_wrr_arb grant not one-hot");

  grant_only_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("ime_wrr_arb grant without request");
`endif

endmodule
