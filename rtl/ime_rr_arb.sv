// Round-robin arbiter, combinational grant, pointer moves past an accepted grant

module ime_rr_arb #(
    parameter int unsigned N = 2,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [       N-1:0] req_i,
    input  logic                ack_i,
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o,
    output logic                valid_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & mask_q;

  // Lowest set bit, masked requests first
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt  = req_i & (~req_i + 1'b1);
  assign gnt_o      = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign valid_o    = (req_i != '0);

  // The grant is one-hot, so each index bit is an OR of the grants that have it set
  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned b = 0; b < IdxWidth; b++) begin
      for (int unsigned i = 0; i < N; i++) begin
        if (((i >> b) & 1) != 0) gnt_idx_o[b] = gnt_idx_o[b] | gnt_o[i];
      end
    end
  end

  // Requesters above the granted one go first next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (ack_i && valid_o) begin
      mask_q <= ~(gnt_o | (gnt_o - 1'b1));
    end
  end

`ifndef SYNTHESIS
  grant_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("ime_rr_arb grant not one-hot");

  grant_only_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("ime_rr_arb grant without request");

  grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0))
  else $error("ime_rr_arb request without grant");
`endif

endmodule
