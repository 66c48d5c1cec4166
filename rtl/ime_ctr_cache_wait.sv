// Waiting line requests of the counter cache, one linked list per MSHR and one for overflow

// Requests that find their counter block missing, or their page overflowing, wait here in
// arrival order. Every list is a linked list through one shared request RAM, so each list
// can hold every entry. Free entries come from a counter until each has been used once and
// from a ring of returned entries after that, so no search over the entries is needed. The
// RAM pins are registered, so a pop presents its request two cycles later.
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
    output logic                         full_o,
    output logic                         idle_o
);

  localparam logic [EntryIdxWidth-1:0] LastEntry = EntryIdxWidth'(Entries - 1);

  logic      [      Entries-1:0][EntryIdxWidth-1:0] next_q;
  logic      [        Lists-1:0][EntryIdxWidth-1:0] head_q;
  logic      [        Lists-1:0][EntryIdxWidth-1:0] tail_q;
  logic      [        Lists-1:0][   CountWidth-1:0] count_q;
  logic      [EntryIdxWidth-1:0]                    alloc_idx;
  logic      [EntryIdxWidth-1:0]                    pop_idx;
  logic                                             pop_last;

  // Free entries
  logic      [   CountWidth-1:0]                    fresh_q;
  logic                                             fresh_left;
  logic      [EntryIdxWidth-1:0]                    ring_q       [Entries];
  logic      [EntryIdxWidth-1:0]                    ring_head_q;
  logic      [EntryIdxWidth-1:0]                    ring_tail_q;
  logic      [   CountWidth-1:0]                    ring_count_q;

  // RAM pins
  logic                                             write_q;
  logic      [EntryIdxWidth-1:0]                    write_idx_q;
  wait_req_t                                        write_req_q;
  logic                                             read_q;
  logic      [EntryIdxWidth-1:0]                    read_idx_q;
  logic      [ ListIdxWidth-1:0]                    read_list_q;

  assign fresh_left = (fresh_q != CountWidth'(Entries));
  assign alloc_idx  = fresh_left ? EntryIdxWidth'(fresh_q) : ring_q[ring_head_q];
  assign full_o     = !fresh_left && (ring_count_q == '0);
  assign pop_idx    = head_q[pop_list_i];
  assign pop_last   = (count_q[pop_list_i] == CountWidth'(1));

  always_comb begin
    for (int l = 0; l < Lists; l++) begin
      empty_o[l] = (count_q[l] == '0);
    end
  end

  // Returned entries. A ring slot is read only after it has been written.
  always_ff @(posedge clk_i) begin
    if (pop_i) ring_q[ring_tail_q] <= pop_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q      <= '0;
      ring_head_q  <= '0;
      ring_tail_q  <= '0;
      ring_count_q <= '0;
    end else begin
      if (append_i && fresh_left) fresh_q <= fresh_q + 1'b1;
      if (append_i && !fresh_left) begin
        ring_head_q <= (ring_head_q == LastEntry) ? '0 : ring_head_q + 1'b1;
      end
      if (pop_i) begin
        ring_tail_q <= (ring_tail_q == LastEntry) ? '0 : ring_tail_q + 1'b1;
      end
      ring_count_q <= ring_count_q + CountWidth'(pop_i) - CountWidth'(append_i && !fresh_left);
    end
  end

  // Request RAM, with its pins registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      read_q  <= 1'b0;
    end else begin
      write_q <= append_i;
      read_q  <= pop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    write_idx_q <= alloc_idx;
    write_req_q <= append_req_i;
    read_idx_q  <= pop_idx;
    read_list_q <= pop_list_i;
    if (read_q) replay_list_o <= read_list_q;
  end

  ime_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(wait_req_t))
  ) u_requests (
      .clk_i  (clk_i),
      .we_i   (write_q),
      .waddr_i(write_idx_q),
      .wdata_i(write_req_q),
      .re_i   (read_q),
      .raddr_i(read_idx_q),
      .rdata_o(replay_req_o)
  );

  // Links, each written by the append after its entry and read only by the pop that follows
  always_ff @(posedge clk_i) begin
    if (append_i && !empty_o[append_list_i] &&
        !(pop_i && pop_list_i == append_list_i && pop_last)) begin
      next_q[tail_q[append_list_i]] <= alloc_idx;
    end
  end

  // Lists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      replay_valid_o <= 1'b0;
    end else begin
      replay_valid_o <= read_q;

      // Pop the head, its entry returns to the ring at once
      if (pop_i) begin
        head_q[pop_list_i]  <= next_q[pop_idx];
        count_q[pop_list_i] <= count_q[pop_list_i] - 1'b1;
      end

      // Append at the tail, the list may be emptied by a pop in the same cycle
      if (append_i) begin
        tail_q[append_list_i] <= alloc_idx;
        if (empty_o[append_list_i] || (pop_i && pop_list_i == append_list_i && pop_last)) begin
          head_q[append_list_i] <= alloc_idx;
        end
        if (pop_i && pop_list_i == append_list_i) begin
          count_q[append_list_i] <= count_q[append_list_i];
        end else begin
          count_q[append_list_i] <= count_q[append_list_i] + 1'b1;
        end
      end
    end
  end

  assign idle_o = !read_q && !replay_valid_o;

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

  // Every entry is unused, in the ring or in one list
  int unsigned waiting;

  always_comb begin
    waiting = 0;
    for (int l = 0; l < Lists; l++) waiting += 32'(count_q[l]);
  end

  entries_accounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(ring_count_q) + (Entries - 32'(fresh_q)) + waiting == Entries)
  else $error("waiting entries lost or duplicated");
`endif

endmodule
