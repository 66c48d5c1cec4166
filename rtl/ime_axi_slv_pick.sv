// Round-robin pick over many requesters in logarithmic depth. The lowest request at or
// above the pointer wins, else the lowest one. The lowest set bit is found with a
// Kogge-Stone prefix OR instead of an add, because the add ripples through every
// requester once mapped (about 140 gate levels at 128 requesters).

module ime_axi_slv_pick #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [         N-1:0] req_i,
    input  logic                  ack_i,
    output logic [         N-1:0] gnt_o,
    output logic [IndexWidth-1:0] gnt_index_o,
    output logic                  valid_o
);

  // Bit i set when any bit below i is set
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

  assign both = {req_i, req_i & mask_q};
  assign under = below(both);
  assign first = both & ~under;
  assign gnt_o = first[N-1:0] | first[2*N-1:N];
  assign valid_o = (req_i != '0);

  // The same prefix marks the requesters above the winner, in the half it came from
  assign above_grant = under[N] ? under[N-1:0] : under[2*N-1:N];

  // Index of the one-hot grant, one OR tree a bit
  always_comb begin
    for (int unsigned b = 0; b < IndexWidth; b++) begin
      logic [N-1:0] has_bit;
      for (int unsigned i = 0; i < N; i++) has_bit[i] = ((i >> b) & 1) != 0;
      gnt_index_o[b] = |(gnt_o & has_bit);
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
  else $error("pick grant not one-hot");

  ack_with_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |-> valid_o)
  else $error("pick acknowledged without a grant");

  grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((gnt_o & ~req_i) == '0) && (valid_o == (gnt_o != '0)))
  else $error("pick grant without request, or request without grant");
`endif

endmodule
