// Per-ID order over a set of entries. Each entry pushed links behind the youngest live
// entry of its ID by keeping that entry's index, and head_o marks the oldest live entry of
// every ID. A pop compares the popped index with every stored predecessor at once, so the
// successor takes over without a search. The IDs are kept by the owner and read here
// through entry_id_i.

module ime_axi_slv_order #(
    parameter int unsigned Entries = 4,
    parameter int unsigned IdWidth = 8,
    localparam int unsigned IndexWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [   IdWidth-1:0] entry_id_i  [Entries],
    input  logic                  push_i,
    input  logic [   Entries-1:0] push_grant_i,
    input  logic [   IdWidth-1:0] push_id_i,
    input  logic                  pop_i,
    input  logic [   Entries-1:0] pop_grant_i,
    input  logic [IndexWidth-1:0] pop_entry_i,
    output logic [   Entries-1:0] head_o
);

  logic [   Entries-1:0] live_q;
  logic [   Entries-1:0] head_q;
  logic [   Entries-1:0] tail_q;
  logic [   Entries-1:0] behind_q;
  logic [IndexWidth-1:0] prev_q     [Entries];

  // Youngest live entry of the pushed ID, one-hot and as an index
  logic [   Entries-1:0] tail_match;
  logic [IndexWidth-1:0] tail_entry;
  logic [   Entries-1:0] popped;
  logic                  link;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      tail_match[e] = live_q[e] && tail_q[e] && (entry_id_i[e] == push_id_i);
    end
    for (int unsigned b = 0; b < IndexWidth; b++) begin
      logic [Entries-1:0] has_bit;
      for (int unsigned e = 0; e < Entries; e++) has_bit[e] = ((e >> b) & 1) != 0;
      tail_entry[b] = |(tail_match & has_bit);
    end
  end

  assign popped = pop_i ? pop_grant_i : '0;

  // A tail popped in the same cycle cannot hand over its head, so the new entry takes it
  // Entries whose predecessor is the popped one, for the check only
  logic [Entries-1:0] successor_match;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) successor_match[e] = (prev_q[e] == pop_entry_i);
  end

  assign link   = push_i && (tail_match != '0) && ((tail_match & popped) == '0);
  assign head_o = head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      behind_q <= '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        prev_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        // Pop the head, the entry behind it takes over
        if (popped[e]) begin
          live_q[e] <= 1'b0;
          head_q[e] <= 1'b0;
          tail_q[e] <= 1'b0;
        end
        if (pop_i && behind_q[e] && (prev_q[e] == pop_entry_i)) begin
          head_q[e]   <= 1'b1;
          behind_q[e] <= 1'b0;
        end

        // Push behind the youngest entry of the ID
        if (link && tail_match[e]) begin
          tail_q[e] <= 1'b0;
        end
        if (push_i && push_grant_i[e]) begin
          live_q[e]   <= 1'b1;
          tail_q[e]   <= 1'b1;
          head_q[e]   <= !link;
          behind_q[e] <= link;
          prev_q[e]   <= tail_entry;
        end
      end
    end
  end

`ifndef SYNTHESIS
  push_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> $onehot(
      push_grant_i
  ) && ((push_grant_i & live_q) == '0))
  else $error("push into a live entry");

  pop_head_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> $onehot(
      pop_grant_i
  ) && ((pop_grant_i & ~head_q) == '0) && pop_grant_i[pop_entry_i])
  else $error("pop of an entry that is not the head of its ID");

  one_successor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> $onehot0(
      behind_q & live_q & successor_match
  ))
  else $error("two entries behind one");

  one_tail_an_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(tail_match))
  else $error("two tails for one ID");

  head_is_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (head_q & ~live_q) == '0)
  else $error("head flag on a free entry");

  head_or_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((head_q | behind_q) == live_q) && ((head_q & behind_q) == '0))
  else $error("live entry neither head nor behind another, or both");

  tail_is_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (tail_q & ~live_q) == '0)
  else $error("tail flag on a free entry");
`endif

endmodule
