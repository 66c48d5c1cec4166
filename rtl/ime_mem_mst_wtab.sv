// Metadata write table of the memory master

// A write enters the table from the head of the intake queue into the row that the intake
// set aside for it, where its line already is. A write to an address that is still queued
// replaces the queued one and answers it at once. A write behind one already on the bus waits
// for that one's B, and a write behind a read in flight waits for that read's line, so the
// order of one address holds without holding the queue. A read at the queue head is held off
// while its address is in the table. The oldest ready entries go to the bus after data
// writes, or ahead of them once one has waited WriteBackAgeLimit. A row that has its B, or
// whose write was replaced, stays taken until its answer has left. Answers leave one at a
// time through a single register, in cycles that carry no metadata read line, so a B is
// never held back for want of room.
module ime_mem_mst_wtab
  import ime_pkg::*;
#(
    parameter int unsigned NumMetaPorts = 4,
    parameter int unsigned Entries = 16,
    parameter int unsigned Reads = 8,
    parameter int unsigned WriteBackAgeLimit = 256,
    parameter int unsigned IndexWidth = BlockIdxWidth,
    parameter int unsigned AddressKeyWidth = 12,
    parameter type head_t = logic,
    localparam int unsigned MetaPortWidth = (NumMetaPorts > 1) ? $clog2(NumMetaPorts) : 1,
    localparam int unsigned EntryIdxWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned ReadIdxWidth = (Reads > 1) ? $clog2(Reads) : 1
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        active_i,
    // Rows for the intake, the lowest free one and whether one or two are free
    output logic                                        row_free_o,
    output logic                                        row_spare_o,
    output logic     [EntryIdxWidth-1:0]                row_o,
    input  logic                                        row_take_i,
    input  logic                                        row_we_i,
    input  logic     [EntryIdxWidth-1:0]                row_waddr_i,
    input  logic     [    LineWidth-1:0]                row_wdata_i,
    // Head of the intake queue
    input  logic                                        head_valid_i,
    input  head_t                                       head_i,
    output logic                                        head_blocked_o,
    output logic                                        head_take_o,
    // Metadata reads in flight, from their grant until their line has returned
    input  logic     [        Reads-1:0]                read_valid_i,
    input  logic     [        Reads-1:0][   AddressKeyWidth-1:0] read_key_i,
    input  logic     [     AddressKeyWidth-1:0]                head_key_i,
    input  logic                                        read_done_i,
    input  logic     [ ReadIdxWidth-1:0]                read_done_idx_i,
    // Issue to the write stage, the line follows from the RAM one cycle after the stage
    input  logic                                        stage_free_i,
    input  logic                                        data_ready_i,
    output logic                                        issue_o,
    output logic     [EntryIdxWidth-1:0]                issue_entry_o,
    output logic     [   LevelWidth-1:0]                issue_level_o,
    output logic     [   IndexWidth-1:0]                issue_index_o,
    output logic     [    LineWidth-1:0]                issue_data_o,
    output logic                                        issue_data_valid_o,
    // B of a metadata write
    input  logic                                        b_valid_i,
    input  logic     [EntryIdxWidth-1:0]                b_entry_i,
    input  logic                                        b_error_i,
    input  logic                                        b_pop_i,
    // Write answer, one-hot by port, and the metadata read line that goes ahead of it
    output logic     [ NumMetaPorts-1:0]                ack_port_o,
    output logic     [  MemTagWidth-1:0]                ack_tag_o,
    output logic                                        ack_error_o,
    output logic     [   IndexWidth-1:0]                ack_index_o,
    input  logic                                        line_out_i,
    output logic                                        idle_o
);

  localparam int unsigned AgeWidth = $clog2(WriteBackAgeLimit + 1);

  // Index of a one-hot entry vector, an OR tree per index bit
  function automatic logic [EntryIdxWidth-1:0] entry_of(logic [Entries-1:0] onehot);
    logic [EntryIdxWidth-1:0] index;
    logic [      Entries-1:0] mask;
    for (int b = 0; b < EntryIdxWidth; b++) begin
      for (int e = 0; e < Entries; e++) mask[e] = ((e >> b) & 1) != 0;
      index[b] = |(onehot & mask);
    end
    return index;
  endfunction

  // Lowest set bit alone, from a prefix OR in log depth
  function automatic logic [Entries-1:0] lowest(logic [Entries-1:0] vector);
    logic [Entries-1:0] below;
    below = vector;
    for (int shift = 1; shift < Entries; shift = shift * 2) below = below | (below << shift);
    return vector & ~(below << 1);
  endfunction

  // A row is used from the cycle its write is taken at a port, an entry is valid once that
  // write has entered the table
  logic [Entries-1:0]                    entry_used_q;
  logic [Entries-1:0]                    entry_valid_q;
  logic [Entries-1:0]                    entry_issued_q;
  logic [Entries-1:0]                    entry_wait_q;
  logic [Entries-1:0][EntryIdxWidth-1:0] entry_pred_q;
  logic [Entries-1:0]                    entry_read_wait_q;
  logic [Entries-1:0][ ReadIdxWidth-1:0] entry_read_q;
  logic [Entries-1:0][   LevelWidth-1:0] entry_level_q;
  logic [Entries-1:0][   IndexWidth-1:0] entry_index_q;
  logic [Entries-1:0][MetaPortWidth-1:0] entry_port_q;
  logic [Entries-1:0][  MemTagWidth-1:0] entry_tag_q;
  logic [Entries-1:0][     AgeWidth-1:0] entry_age_q;
  logic [Entries-1:0]                    entry_answer_q;
  logic [Entries-1:0]                    entry_error_q;

  // ---------------------------------------------------------------------------------------
  // Free rows
  // ---------------------------------------------------------------------------------------

  logic [Entries-1:0] row_free;
  logic [Entries-1:0] row_lowest;

  assign row_free    = ~entry_used_q;
  assign row_lowest  = lowest(row_free);
  assign row_free_o  = (row_free != '0);
  assign row_spare_o = ((row_free & ~row_lowest) != '0);
  assign row_o       = entry_of(row_lowest);

  // ---------------------------------------------------------------------------------------
  // Queue head against the table
  // ---------------------------------------------------------------------------------------

  logic                     head_write;
  logic [      Entries-1:0] head_match;
  logic [      Entries-1:0] head_queued;
  logic [      Entries-1:0] head_flight;
  logic                     head_replace;
  logic [EntryIdxWidth-1:0] head_replace_idx;
  logic [EntryIdxWidth-1:0] head_flight_idx;
  logic                     head_read_open;
  logic                     head_reads_two;
  logic [ ReadIdxWidth-1:0] head_read_idx;
  logic [        Reads-1:0] read_hit;
  logic                     ack_load;
  logic [EntryIdxWidth-1:0] ack_entry;
  logic                     w_take_meta;
  logic [EntryIdxWidth-1:0] w_issue_entry;

  assign head_write = head_valid_i && head_i.write;

  // An address has at most one queued and one issued entry, so both matches are one-hot
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      head_match[e] = entry_valid_q[e] && (entry_level_q[e] == head_i.level) &&
                      (entry_index_q[e] == head_i.index);
      head_queued[e] = head_match[e] && !entry_issued_q[e];
      head_flight[e] = head_match[e] && entry_issued_q[e];
    end
    head_replace_idx = entry_of(head_queued);
    head_flight_idx  = entry_of(head_flight);
  end

  assign head_blocked_o = (head_match != '0);

  // A write is not issued while a read of its address is in flight. Memory may order a read
  // and a write on different IDs either way, so only this keeps the read from returning the
  // new content. Reads are compared by a short key of their address, so a write may also
  // wait for a read of another address, which costs one read latency and nothing else. The
  // entry waits for the one read that matches, and with two, the head waits instead. A read
  // issued from the head in the cycle before shows up here already.
  always_comb begin
    for (int r = 0; r < Reads; r++) begin
      read_hit[r] = read_valid_i[r] && (read_key_i[r] == head_key_i);
    end
    head_read_idx = '0;
    for (int b = 0; b < ReadIdxWidth; b++) begin
      for (int r = 0; r < Reads; r++) begin
        if (((r >> b) & 1) != 0) head_read_idx[b] = head_read_idx[b] | read_hit[r];
      end
    end
  end

  assign head_read_open = (read_hit != '0);
  assign head_reads_two = ((read_hit & (read_hit - 1'b1)) != '0);

  // A replaced write is answered without a B, its data can no longer reach memory
  assign head_replace = (head_queued != '0);
  assign head_take_o  = active_i && head_write && !head_reads_two;

  // ---------------------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------------------

  logic [      Entries-1:0] entry_ready;
  logic [      Entries-1:0] entry_aged;
  logic                     aged_any;
  logic [EntryIdxWidth-1:0] aged_idx;
  logic [      Entries-1:0] entry_gnt;
  logic [EntryIdxWidth-1:0] entry_gnt_idx;
  logic [EntryIdxWidth-1:0] unused_entry_gnt_idx;
  logic                     entry_any;

  // A queued entry of the head write's address is not issued, so the replace decision never
  // waits for the issue choice of the same cycle
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_ready[e] = entry_valid_q[e] && !entry_issued_q[e] && !entry_wait_q[e] &&
                       !entry_read_wait_q[e] && !(head_write && head_match[e]);
      entry_aged[e] = entry_ready[e] && (entry_age_q[e] == AgeWidth'(WriteBackAgeLimit));
    end
  end

  assign aged_any = (entry_aged != '0);
  assign aged_idx = entry_of(lowest(entry_aged));

  ime_rr_arb #(
      .N(Entries)
  ) u_entry_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (entry_ready),
      .ack_i    (w_take_meta && !aged_any),
      .gnt_o    (entry_gnt),
      .gnt_idx_o(unused_entry_gnt_idx),
      .valid_o  (entry_any)
  );

  assign entry_gnt_idx = entry_of(entry_gnt);

  // An aged metadata write first, then data writes, then metadata writes
  assign w_take_meta   = active_i && stage_free_i && (aged_any || (entry_any && !data_ready_i));
  assign w_issue_entry = aged_any ? aged_idx : entry_gnt_idx;
  assign issue_o       = w_take_meta;
  assign issue_entry_o = w_issue_entry;
  assign issue_level_o = entry_level_q[w_issue_entry];
  assign issue_index_o = entry_index_q[w_issue_entry];

  // The read is registered first, so the RAM pins come straight from flops. Its output holds
  // until the next read, which waits for the write stage to move on.
  logic                     ram_re_q;
  logic [EntryIdxWidth-1:0] ram_raddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ram_re_q <= 1'b0;
    else ram_re_q <= w_take_meta;
  end

  always_ff @(posedge clk_i) begin
    if (w_take_meta) ram_raddr_q <= w_issue_entry;
  end

  assign issue_data_valid_o = !ram_re_q;

  ime_ram_1r1w #(
      .Depth(Entries),
      .Width(LineWidth)
  ) u_meta_wdata (
      .clk_i  (clk_i),
      .we_i   (row_we_i),
      .waddr_i(row_waddr_i),
      .wdata_i(row_wdata_i),
      .re_i   (ram_re_q),
      .raddr_i(ram_raddr_q),
      .rdata_o(issue_data_o)
  );

  // ---------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_used_q   <= '0;
      entry_valid_q  <= '0;
      entry_issued_q <= '0;
      entry_wait_q   <= '0;
      entry_pred_q   <= '0;
      entry_read_wait_q <= '0;
      entry_read_q   <= '0;
      entry_level_q  <= '0;
      entry_index_q  <= '0;
      entry_port_q   <= '0;
      entry_tag_q    <= '0;
      entry_age_q    <= '0;
      entry_answer_q <= '0;
      entry_error_q  <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (entry_valid_q[e] && !entry_issued_q[e] &&
            entry_age_q[e] != AgeWidth'(WriteBackAgeLimit)) begin
          entry_age_q[e] <= entry_age_q[e] + 1'b1;
        end
        // The B of the write ahead releases the one waiting on it
        if (b_pop_i && entry_wait_q[e] && (entry_pred_q[e] == b_entry_i)) begin
          entry_wait_q[e] <= 1'b0;
        end
        // And the line of the read ahead
        if (read_done_i && entry_read_wait_q[e] && (entry_read_q[e] == read_done_idx_i)) begin
          entry_read_wait_q[e] <= 1'b0;
        end
      end

      if (row_take_i) begin
        entry_used_q[row_o] <= 1'b1;
      end

      if (b_pop_i) begin
        entry_valid_q[b_entry_i]  <= 1'b0;
        entry_issued_q[b_entry_i] <= 1'b0;
        entry_answer_q[b_entry_i] <= 1'b1;
        entry_error_q[b_entry_i]  <= b_error_i;
      end

      // The row is free once its answer is in the register
      if (ack_load) begin
        entry_used_q[ack_entry]   <= 1'b0;
        entry_answer_q[ack_entry] <= 1'b0;
      end

      if (w_take_meta) begin
        entry_issued_q[w_issue_entry] <= 1'b1;
      end

      // The replaced entry leaves, and the new one keeps its age so that a write-back
      // rewritten again and again still reaches memory within the age limit
      if (head_take_o && head_replace) begin
        entry_valid_q[head_replace_idx] <= 1'b0;
        entry_answer_q[head_replace_idx] <= 1'b1;
        entry_error_q[head_replace_idx] <= 1'b0;
        entry_wait_q[head_replace_idx]  <= 1'b0;
        entry_read_wait_q[head_replace_idx] <= 1'b0;
      end

      if (head_take_o) begin
        entry_valid_q[head_i.row] <= 1'b1;
        entry_issued_q[head_i.row] <= 1'b0;
        entry_level_q[head_i.row] <= head_i.level;
        entry_index_q[head_i.row] <= head_i.index;
        entry_port_q[head_i.row] <= head_i.port;
        entry_tag_q[head_i.row] <= head_i.tag;
        entry_age_q[head_i.row] <= head_replace ? entry_age_q[head_replace_idx] : '0;
        // Behind a write already on the bus, unless its B arrives now
        entry_wait_q[head_i.row]    <= (head_flight != '0) &&
                                       !(b_pop_i && (b_entry_i == head_flight_idx));
        entry_pred_q[head_i.row] <= head_flight_idx;
        entry_read_wait_q[head_i.row] <= head_read_open &&
                                         !(read_done_i && (read_done_idx_i == head_read_idx));
        entry_read_q[head_i.row] <= head_read_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write answers
  // ---------------------------------------------------------------------------------------

  logic                    ack_valid_q;
  logic [NumMetaPorts-1:0] ack_port_q;
  logic [ MemTagWidth-1:0] ack_tag_q;
  logic                    ack_error_q;
  logic [  IndexWidth-1:0] ack_index_q;
  logic                    ack_pop;

  // A read line owns the answer bus in its cycle, so the answer waits one
  assign ack_pop   = ack_valid_q && !line_out_i;
  assign ack_load  = (entry_answer_q != '0) && (!ack_valid_q || ack_pop);
  assign ack_entry = entry_of(lowest(entry_answer_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      ack_port_q  <= '0;
      ack_tag_q   <= '0;
      ack_error_q <= 1'b0;
      ack_index_q <= '0;
    end else begin
      if (ack_load) begin
        ack_valid_q <= 1'b1;
        for (int p = 0; p < NumMetaPorts; p++) begin
          ack_port_q[p] <= (entry_port_q[ack_entry] == MetaPortWidth'(p));
        end
        ack_tag_q   <= entry_tag_q[ack_entry];
        ack_error_q <= entry_error_q[ack_entry];
        ack_index_q <= entry_index_q[ack_entry];
      end else if (ack_pop) begin
        ack_valid_q <= 1'b0;
      end
    end
  end

  assign ack_port_o  = ack_port_q & {NumMetaPorts{ack_pop}};
  assign ack_tag_o   = ack_tag_q;
  assign ack_error_o = ack_error_q;
  assign ack_index_o = ack_index_q;

  assign idle_o = (entry_used_q == '0) && !ram_re_q && !ack_valid_q;

`ifndef SYNTHESIS
  ack_port_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_valid_q |-> $onehot(ack_port_q))
  else $error("ime_mem_mst_wtab write answer for no port or for several");

  answers_on_used_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (entry_answer_q & ~entry_used_q) == '0 && (entry_answer_q & entry_valid_q) == '0)
  else $error("ime_mem_mst_wtab answer pending on a free or valid row");

  b_entry_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_i |-> entry_valid_q[b_entry_i] && entry_issued_q[b_entry_i])
  else $error("B for an ID not in use");

  b_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_pop_i |-> b_valid_i)
  else $error("ime_mem_mst_wtab B taken while none was offered");

  row_taken_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_take_i |-> !entry_used_q[row_o])
  else $error("ime_mem_mst_wtab row set aside twice");

  head_row_set_aside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_take_o |-> entry_used_q[head_i.row] && !entry_valid_q[head_i.row])
  else $error("ime_mem_mst_wtab write entered a row not set aside for it");

  issue_ready_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_take_meta |-> entry_ready[w_issue_entry])
  else $error("ime_mem_mst_wtab entry issued while waiting or already issued");

  flags_on_used_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (entry_valid_q & ~entry_used_q) == '0 &&
                   (entry_issued_q & ~entry_valid_q) == '0 &&
                   (entry_wait_q & ~entry_valid_q) == '0 &&
                   (entry_read_wait_q & ~entry_valid_q) == '0)
  else $error("ime_mem_mst_wtab valid, issued or waiting flag on a free row");

  no_row_write_after_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   row_we_i |-> entry_used_q[row_waddr_i] && !entry_issued_q[row_waddr_i])
  else $error("ime_mem_mst_wtab line written into a row that is free or on the bus");

  // At most one write per address on the bus and one queued behind it
  for (genvar e = 0; e < Entries; e++) begin : g_entry_check
    for (genvar f = e + 1; f < Entries; f++) begin : g_pair
      one_issued_per_address :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       entry_valid_q[e] && entry_valid_q[f] &&
                       entry_level_q[e] == entry_level_q[f] &&
                       entry_index_q[e] == entry_index_q[f] |->
                       !(entry_issued_q[e] && entry_issued_q[f]) &&
                       (entry_issued_q[e] || entry_issued_q[f]))
      else $error("two writes to one metadata address are outstanding or queued");
    end
  end
`endif

endmodule
