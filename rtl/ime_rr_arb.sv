// Round-robin arbiter, combinational grant in logarithmic depth, pointer moves past an
// accepted grant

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

  // Bit i set when any bit below i is set. A prefix OR rather than an add, because the
  // flow maps the add as a ripple through every requester.
  function automatic logic [2*N-1:0] below(logic [2*N-1:0] bits);
    logic [2*N-1:0] prefix;
    prefix = bits << 1;
    for (int unsigned distance = 1; distance < 2 * N; distance = distance * 2) begin
      prefix = prefix | (prefix << distance);
    end
    return prefix;
  endfunction

  // The masked requests sit below the plain ones, so one lowest-bit search covers both
  logic [  N-1:0] mask_q;
  logic [2*N-1:0] both;
  logic [2*N-1:0] under;
  logic [2*N-1:0] first;
  logic [  N-1:0] above_grant;

  assign both    = {req_i, req_i & mask_q};
  assign under   = below(both);
  assign first   = both & ~under;
  assign gnt_o   = first[N-1:0] | first[2*N-1:N];
  assign valid_o = (req_i != '0);

  // The same prefix marks the requesters above the winner, in the half it came from
  assign above_grant = under[N] ? under[N-1:0] : under[2*N-1:N];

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
      mask_q <= above_grant;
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
