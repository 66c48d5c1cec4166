// Waiting line requests of the counter cache, one linked list per MSHR and one for overflow

// Requests that find their counter block missing, or their page overflowing, wait here in
// arrival order. Every list is a linked list through one shared request RAM, so each list
// can hold every entry. A pop reads the head and presents the request one cycle later.
module ime_ctr_cache_wait
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    parameter int unsigned Entries = 40,
    parameter int unsigned Lists = 5,
    localparam int unsigned EntryIdxWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned ListIdxWidth = (Lists > 1) ? $clog2(Lists) : 1,
    localparam int unsigned CountWidth = $clog2(Entries + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         append_i,
    input  logic      [ListIdxWidth-1:0] append_list_i,
    input  wait_req_t                    append_req_i,
    input  logic                         pop_i,
    input  logic      [ListIdxWidth-1:0] pop_list_i,
    output logic                         replay_valid_o,
    output logic      [ListIdxWidth-1:0] replay_list_o,
    output wait_req_t                    replay_req_o,
    output logic      [       Lists-1:0] empty_o,
    output logic                         full_o
);

  logic [      Entries-1:0]                    free_q;
  logic [      Entries-1:0][EntryIdxWidth-1:0] next_q;
  logic [        Lists-1:0][EntryIdxWidth-1:0] head_q;
  logic [        Lists-1:0][EntryIdxWidth-1:0] tail_q;
  logic [        Lists-1:0][   CountWidth-1:0] count_q;
  logic [EntryIdxWidth-1:0]                    alloc_idx;
  logic [EntryIdxWidth-1:0]                    pop_idx;
  logic                                        pop_last;

  // Lowest free entry
  always_comb begin
    alloc_idx = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (free_q[i]) alloc_idx = EntryIdxWidth'(i);
    end
  end

  assign full_o   = (free_q == '0);
  assign pop_idx  = head_q[pop_list_i];
  assign pop_last = (count_q[pop_list_i] == CountWidth'(1));

  always_comb begin
    for (int l = 0; l < Lists; l++) begin
      empty_o[l] = (count_q[l] == '0);
    end
  end

  ime_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(wait_req_t))
  ) u_requests (
      .clk_i  (clk_i),
      .we_i   (append_i),
      .waddr_i(alloc_idx),
      .wdata_i(append_req_i),
      .re_i   (pop_i),
      .raddr_i(pop_idx),
      .rdata_o(replay_req_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q         <= '1;
      next_q         <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      replay_valid_o <= 1'b0;
      replay_list_o  <= '0;
    end else begin
      replay_valid_o <= pop_i;
      if (pop_i) begin
        replay_list_o <= pop_list_i;
      end

      // Pop the head, its entry is free again at once
      if (pop_i) begin
        head_q[pop_list_i]  <= next_q[pop_idx];
        free_q[pop_idx]     <= 1'b1;
        count_q[pop_list_i] <= count_q[pop_list_i] - 1'b1;
      end

      // Append at the tail, the list may be emptied by a pop in the same cycle
      if (append_i) begin
        free_q[alloc_idx]     <= 1'b0;
        tail_q[append_list_i] <= alloc_idx;
        if (empty_o[append_list_i] || (pop_i && pop_list_i == append_list_i && pop_last)) begin
          head_q[append_list_i] <= alloc_idx;
        end else begin
          next_q[tail_q[append_list_i]] <= alloc_idx;
        end
        if (pop_i && pop_list_i == append_list_i) begin
          count_q[append_list_i] <= count_q[append_list_i];
        end else begin
          count_q[append_list_i] <= count_q[append_list_i] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  no_append_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) append_i |-> !full_o)
  else $error("waiting request list overflow");

  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !empty_o[pop_list_i])
  else $error("pop of an empty waiting list");

  append_list_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) append_i |-> 32'(append_list_i) < Lists)
  else $error("waiting list index out of range");

  pop_list_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> 32'(pop_list_i) < Lists)
  else $error("waiting list index out of range");

  popped_entry_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> !free_q[pop_idx])
  else $error("pop of a free entry");
`endif

endmodule
