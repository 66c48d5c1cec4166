// Metadata write table of the memory master

// Writes from the port buffers pass one at a time through an intake register, and from there
// every write takes an entry and its data goes into a small RAM. A write to an address that
// is still queued replaces the queued one and answers it at once. A write behind one already
// on the bus waits for that one's B, so two writes to one address keep their order. Reads of
// an address in the intake register or the table are held off, and the intake register holds
// its write while a read of that address is in flight. The oldest ready entries go to the
// bus after data writes, or ahead of them once one has waited WriteBackAgeLimit.
module ime_mem_mst_wtab
  import ime_pkg::*;
#(
    parameter int unsigned NumMetaPorts = 4,
    parameter int unsigned Entries = 16,
    parameter int unsigned Reads = 8,
    parameter int unsigned WriteBackAgeLimit = 256,
    localparam int unsigned MetaPortWidth = (NumMetaPorts > 1) ? $clog2(NumMetaPorts) : 1,
    localparam int unsigned EntryIdxWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             active_i,
    // Heads of the port buffers
    input  logic      [ NumMetaPorts-1:0]                    meta_valid_i,
    input  meta_req_t [ NumMetaPorts-1:0]                    meta_req_i,
    output logic      [ NumMetaPorts-1:0]                    rd_blocked_o,
    // Write moved from a port buffer into the intake register
    output logic      [ NumMetaPorts-1:0]                    wr_pop_o,
    // Metadata reads in flight, from their grant until their line has returned
    input  logic      [        Reads-1:0]                    read_valid_i,
    input  logic      [        Reads-1:0][   LevelWidth-1:0] read_level_i,
    input  logic      [        Reads-1:0][BlockIdxWidth-1:0] read_index_i,
    // Issue to the write stage
    input  logic                                             stage_free_i,
    input  logic                                             data_ready_i,
    output logic                                             issue_o,
    output logic      [EntryIdxWidth-1:0]                    issue_entry_o,
    output logic      [   LevelWidth-1:0]                    issue_level_o,
    output logic      [BlockIdxWidth-1:0]                    issue_index_o,
    output logic      [    LineWidth-1:0]                    issue_data_o,
    // B of a metadata write
    input  logic                                             b_valid_i,
    input  logic      [EntryIdxWidth-1:0]                    b_entry_i,
    input  logic                                             b_error_i,
    output logic                                             b_room_o,
    input  logic                                             b_pop_i,
    // Answers to the ports
    output logic      [ NumMetaPorts-1:0]                    ack_valid_o,
    output logic      [ NumMetaPorts-1:0][  MemTagWidth-1:0] ack_tag_o,
    output logic      [ NumMetaPorts-1:0]                    ack_error_o,
    output logic      [ NumMetaPorts-1:0][BlockIdxWidth-1:0] ack_index_o,
    input  logic      [ NumMetaPorts-1:0]                    ack_pop_i,
    output logic                                             idle_o
);

  localparam int unsigned AgeWidth = $clog2(WriteBackAgeLimit + 1);
  localparam int unsigned AckDepth = 2;

  typedef struct packed {
    logic [MemTagWidth-1:0]   tag;
    logic [BlockIdxWidth-1:0] index;
    logic                     error;
  } ack_t;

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

  logic      [      Entries-1:0]                    entry_valid_q;
  logic      [      Entries-1:0]                    entry_issued_q;
  logic      [      Entries-1:0]                    entry_wait_q;
  logic      [      Entries-1:0][EntryIdxWidth-1:0] entry_pred_q;
  logic      [      Entries-1:0][   LevelWidth-1:0] entry_level_q;
  logic      [      Entries-1:0][BlockIdxWidth-1:0] entry_index_q;
  logic      [      Entries-1:0][MetaPortWidth-1:0] entry_port_q;
  logic      [      Entries-1:0][  MemTagWidth-1:0] entry_tag_q;
  logic      [      Entries-1:0][     AgeWidth-1:0] entry_age_q;

  logic                                             intake_valid_q;
  meta_req_t                                        intake_q;
  logic      [MetaPortWidth-1:0]                    intake_port_q;

  // Head of each port buffer against the intake register and the table
  logic      [ NumMetaPorts-1:0][      Entries-1:0] meta_match;
  logic      [ NumMetaPorts-1:0]                    intake_match;

  always_comb begin
    for (int p = 0; p < NumMetaPorts; p++) begin
      for (int e = 0; e < Entries; e++) begin
        meta_match[p][e] = entry_valid_q[e] && (entry_level_q[e] == meta_req_i[p].level) &&
                           (entry_index_q[e] == meta_req_i[p].index);
      end
      intake_match[p] = intake_valid_q && (intake_q.level == meta_req_i[p].level) &&
                        (intake_q.index == meta_req_i[p].index);
      rd_blocked_o[p] = (meta_match[p] != '0) || intake_match[p];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------------------

  logic      [ NumMetaPorts-1:0] meta_wr_req;
  logic      [ NumMetaPorts-1:0] meta_wr_gnt;
  logic      [MetaPortWidth-1:0] meta_wr_idx;
  logic                          meta_wr_any;
  logic                          intake_load;
  meta_req_t                     wr_in;
  logic      [MetaPortWidth-1:0] wr_in_port;
  logic                          unused_wr_in_write;
  logic      [      Entries-1:0] wr_in_match;
  logic      [      Entries-1:0] wr_in_queued;
  logic      [      Entries-1:0] wr_in_flight;
  logic                          wr_replace;
  logic      [EntryIdxWidth-1:0] wr_replace_idx;
  logic      [EntryIdxWidth-1:0] wr_flight_idx;
  logic                          wr_free_any;
  logic      [EntryIdxWidth-1:0] wr_free_idx;
  logic                          wr_take;
  logic                          wr_alloc;
  logic      [ NumMetaPorts-1:0] ack_in_ready;
  logic      [ NumMetaPorts-1:0] ack_push_b;
  logic                          replace_ack_ok;
  logic                          wr_read_open;
  logic                          w_take_meta;
  logic      [EntryIdxWidth-1:0] w_issue_entry;

  always_comb begin
    for (int p = 0; p < NumMetaPorts; p++) begin
      meta_wr_req[p] = meta_valid_i[p] && meta_req_i[p].write;
    end
  end

  ime_rr_arb #(
      .N(NumMetaPorts)
  ) u_meta_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (meta_wr_req),
      .ack_i    (intake_load),
      .gnt_o    (meta_wr_gnt),
      .gnt_idx_o(meta_wr_idx),
      .valid_o  (meta_wr_any)
  );

  // Intake register, refilled in the cycle its write goes into the table
  assign intake_load = active_i && meta_wr_any && (!intake_valid_q || wr_take);
  assign wr_pop_o    = intake_load ? meta_wr_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_valid_q <= 1'b0;
      intake_port_q  <= '0;
    end else if (intake_load) begin
      intake_valid_q <= 1'b1;
      intake_port_q  <= meta_wr_idx;
    end else if (wr_take) begin
      intake_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (intake_load) intake_q <= meta_req_i[meta_wr_idx];
  end

  assign wr_in              = intake_q;
  assign wr_in_port         = intake_port_q;
  assign unused_wr_in_write = wr_in.write;

  // An address has at most one queued and one issued entry, so both matches are one-hot
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      wr_in_match[e] = entry_valid_q[e] && (entry_level_q[e] == wr_in.level) &&
                       (entry_index_q[e] == wr_in.index);
      wr_in_queued[e] = wr_in_match[e] && !entry_issued_q[e];
      wr_in_flight[e] = wr_in_match[e] && entry_issued_q[e];
    end
    wr_replace_idx = entry_of(wr_in_queued);
    wr_flight_idx  = entry_of(wr_in_flight);
    wr_free_idx    = entry_of(lowest(~entry_valid_q));
    wr_free_any    = (entry_valid_q != '1);
  end

  // The intake write waits while a read of its address is in flight. Memory may order a read
  // and a write on different IDs either way, so only this keeps the read from returning the
  // new content. A read granted in the cycle the write is loaded shows up here one cycle later,
  // before the write can leave, and from then on reads of that address are held off.
  logic [Reads-1:0] read_hit;

  always_comb begin
    for (int r = 0; r < Reads; r++) begin
      read_hit[r] = read_valid_i[r] && (read_level_i[r] == wr_in.level) &&
                    (read_index_i[r] == wr_in.index);
    end
  end

  assign wr_read_open = (read_hit != '0);

  // A replaced write is answered at once, its data can no longer reach memory
  assign wr_replace = (wr_in_queued != '0);
  assign replace_ack_ok = ack_in_ready[entry_port_q[wr_replace_idx]] &&
                          !ack_push_b[entry_port_q[wr_replace_idx]];
  assign wr_take = active_i && intake_valid_q && !wr_read_open &&
                   (wr_replace ? replace_ack_ok : wr_free_any);
  assign wr_alloc = wr_take && !wr_replace;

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

  // A queued entry of the intake write's address is not issued, so the replace decision
  // never waits for the issue choice of the same cycle
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_ready[e] = entry_valid_q[e] && !entry_issued_q[e] && !entry_wait_q[e] &&
                       !(intake_valid_q && wr_in_match[e]);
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

  // Write data, written at intake and read at issue. The RAM output holds until the next
  // read, which waits for the write stage to move on.
  ime_ram_1r1w #(
      .Depth(Entries),
      .Width(LineWidth)
  ) u_meta_wdata (
      .clk_i  (clk_i),
      .we_i   (wr_take),
      .waddr_i(wr_replace ? wr_replace_idx : wr_free_idx),
      .wdata_i(wr_in.data),
      .re_i   (w_take_meta),
      .raddr_i(w_issue_entry),
      .rdata_o(issue_data_o)
  );

  // ---------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------

  // A metadata B waits while its port's answer queue is full
  assign b_room_o = ack_in_ready[entry_port_q[b_entry_i]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q  <= '0;
      entry_issued_q <= '0;
      entry_wait_q   <= '0;
      entry_pred_q   <= '0;
      entry_level_q  <= '0;
      entry_index_q  <= '0;
      entry_port_q   <= '0;
      entry_tag_q    <= '0;
      entry_age_q    <= '0;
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
      end

      if (b_pop_i) begin
        entry_valid_q[b_entry_i]  <= 1'b0;
        entry_issued_q[b_entry_i] <= 1'b0;
      end

      if (w_take_meta) begin
        entry_issued_q[w_issue_entry] <= 1'b1;
      end

      if (wr_take && wr_replace) begin
        entry_port_q[wr_replace_idx] <= wr_in_port;
        entry_tag_q[wr_replace_idx]  <= wr_in.tag;
      end

      if (wr_alloc) begin
        entry_valid_q[wr_free_idx] <= 1'b1;
        entry_issued_q[wr_free_idx] <= 1'b0;
        entry_level_q[wr_free_idx] <= wr_in.level;
        entry_index_q[wr_free_idx] <= wr_in.index;
        entry_port_q[wr_free_idx] <= wr_in_port;
        entry_tag_q[wr_free_idx] <= wr_in.tag;
        entry_age_q[wr_free_idx] <= '0;
        // Behind a write already on the bus, unless its B arrives now
        entry_wait_q[wr_free_idx]   <= (wr_in_flight != '0) &&
                                       !(b_pop_i && (b_entry_i == wr_flight_idx));
        entry_pred_q[wr_free_idx] <= wr_flight_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write answers
  // ---------------------------------------------------------------------------------------

  for (genvar p = 0; p < NumMetaPorts; p++) begin : g_ack
    ack_t                          ack_in;
    ack_t                          ack_out;
    logic [$clog2(AckDepth+1)-1:0] unused_ack_count;

    assign ack_push_b[p] = b_pop_i && (entry_port_q[b_entry_i] == MetaPortWidth'(p));

    always_comb begin
      if (ack_push_b[p]) begin
        ack_in.tag   = entry_tag_q[b_entry_i];
        ack_in.index = entry_index_q[b_entry_i];
        ack_in.error = b_error_i;
      end else begin
        ack_in.tag   = entry_tag_q[wr_replace_idx];
        ack_in.index = entry_index_q[wr_replace_idx];
        ack_in.error = 1'b0;
      end
    end

    ime_fifo #(
        .T    (ack_t),
        .Depth(AckDepth)
    ) u_ack_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i (ack_push_b[p] || (wr_take && wr_replace &&
                                       (entry_port_q[wr_replace_idx] == MetaPortWidth'(p)))),
        .in_ready_o(ack_in_ready[p]),
        .in_data_i(ack_in),
        .out_valid_o(ack_valid_o[p]),
        .out_ready_i(ack_pop_i[p]),
        .out_data_o(ack_out),
        .count_o(unused_ack_count)
    );

    assign ack_tag_o[p]   = ack_out.tag;
    assign ack_error_o[p] = ack_out.error;
    assign ack_index_o[p] = ack_out.index;
  end

  assign idle_o = !intake_valid_q && (entry_valid_q == '0);

`ifndef SYNTHESIS
  b_entry_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_i |-> entry_valid_q[b_entry_i] && entry_issued_q[b_entry_i])
  else $error("B for an ID not in use");

  b_pop_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_pop_i |-> b_valid_i && b_room_o)
  else $error("ime_mem_mst_wtab B taken while its answer queue was full");
  no_write_over_open_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_take |-> !wr_read_open)
  else $error("ime_mem_mst_wtab write taken while a read of its address is in flight");

  intake_held_until_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   intake_valid_q && !wr_take |=> intake_valid_q && $stable(
      intake_q
  ))
  else $error("ime_mem_mst_wtab intake write changed before it went into the table");

  alloc_into_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_alloc |-> !entry_valid_q[wr_free_idx])
  else $error("ime_mem_mst_wtab write allocated over a live entry");

  issue_ready_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_take_meta |-> entry_ready[w_issue_entry])
  else $error("ime_mem_mst_wtab entry issued while waiting or already issued");

  issued_entries_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (entry_issued_q & ~entry_valid_q) == '0 && (entry_wait_q & ~entry_valid_q) == '0)
  else $error("ime_mem_mst_wtab issued or waiting flag on a free entry");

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
