// Write burst table. An entry follows one AW burst from its first W beat until the host
// takes its B. It counts the lines in flight and keeps the worst response, and it is
// complete once its last line is issued and every line has its line_done. A line that
// fails without a line request only marks the entry SLVERR. Complete entries are sent in
// per-ID order, and the B handshake names the entry so the write slots can be freed.

module ime_axi_slv_wresp #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    localparam int unsigned Bursts = Cfg.wr_outstanding,
    localparam int unsigned BurstWidth = $clog2(Bursts)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Allocation at the first W beat
    output logic                                          alloc_ready_o,
    output logic               [          BurstWidth-1:0] alloc_entry_o,
    input  logic                                          alloc_i,
    input  logic               [ime_pkg::HostIdWidth-1:0] alloc_id_i,
    input  ime_pkg::axi_resp_e                            alloc_resp_i,
    // Lines of the burst
    input  logic                                          add_i,
    input  logic               [          BurstWidth-1:0] add_entry_i,
    input  logic                                          fail_i,
    input  logic               [          BurstWidth-1:0] fail_entry_i,
    input  logic                                          close_i,
    input  logic               [          BurstWidth-1:0] close_entry_i,
    input  logic                                          done_i,
    input  logic               [          BurstWidth-1:0] done_entry_i,
    input  ime_pkg::axi_resp_e                            done_resp_i,
    // B channel
    output logic                                          b_valid_o,
    input  logic                                          b_ready_i,
    output logic               [ime_pkg::HostIdWidth-1:0] b_id_o,
    output ime_pkg::axi_resp_e                            b_resp_o,
    output logic                                          b_taken_o,
    output logic               [          BurstWidth-1:0] b_entry_o,
    // Some burst has not had its B taken
    output logic                                          open_o
);

  // Lines in flight are bounded by the write slots
  localparam int unsigned PendingWidth = $clog2(Cfg.wr_outstanding + 1);

  typedef struct packed {
    logic [BurstWidth-1:0]           entry;
    logic [ime_pkg::HostIdWidth-1:0] id;
    ime_pkg::axi_resp_e              resp;
  } b_beat_t;

  logic               [              Bursts-1:0] busy_q;
  logic               [              Bursts-1:0] closed_q;
  logic               [              Bursts-1:0] sent_q;
  logic               [        PendingWidth-1:0] pending_q  [Bursts];
  ime_pkg::axi_resp_e                            resp_q     [Bursts];
  logic               [ime_pkg::HostIdWidth-1:0] id_q       [Bursts];

  // Lowest free entry
  logic               [              Bursts-1:0] free_grant;

  ime_axi_slv_first #(
      .N(Bursts)
  ) u_free (
      .bits_i (~busy_q),
      .first_o(free_grant),
      .index_o(alloc_entry_o),
      .valid_o(alloc_ready_o)
  );


  // Per-ID order of B
  logic [Bursts-1:0] head;
  logic [Bursts-1:0] complete;
  logic [BurstWidth-1:0] pick_entry;
  logic pick_valid;
  logic [Bursts-1:0] pick_grant;
  logic [1:0] unused_out_count;
  logic pick_take;
  logic out_ready;
  b_beat_t out_beat;
  b_beat_t b_beat;

  ime_axi_slv_order #(
      .Entries(Bursts),
      .IdWidth(ime_pkg::HostIdWidth)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .entry_id_i  (id_q),
      .push_i      (alloc_i),
      .push_grant_i(free_grant),
      .push_id_i   (alloc_id_i),
      .pop_i       (pick_take),
      .pop_grant_i (pick_grant),
      .pop_entry_i (pick_entry),
      .head_o      (head)
  );

  always_comb begin
    for (int unsigned e = 0; e < Bursts; e++) begin
      complete[e] = busy_q[e] && closed_q[e] && !sent_q[e] && (pending_q[e] == '0);
    end
  end

  ime_rr_arb #(
      .N(Bursts)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (complete & head),
      .ack_i      (pick_take),
      .gnt_o      (pick_grant),
      .gnt_idx_o  (pick_entry),
      .valid_o    (pick_valid)
  );

  assign pick_take = pick_valid && out_ready;
  assign out_beat  = '{entry: pick_entry, id: id_q[pick_entry], resp: resp_q[pick_entry]};

  ime_fifo #(
      .T    (b_beat_t),
      .Depth(2)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pick_take),
      .in_ready_o (out_ready),
      .in_data_i  (out_beat),
      .out_valid_o(b_valid_o),
      .out_ready_i(b_ready_i),
      .out_data_o (b_beat),
      .count_o    (unused_out_count)
  );

  assign b_id_o    = b_beat.id;
  assign b_resp_o  = b_beat.resp;
  assign b_taken_o = b_valid_o && b_ready_i;
  assign b_entry_o = b_beat.entry;

  // An entry leaves the table when the host takes its B
  assign open_o    = (busy_q != '0);

  // Lines in flight
  logic [PendingWidth-1:0] pending_next[Bursts];

  always_comb begin
    for (int unsigned e = 0; e < Bursts; e++) begin
      pending_next[e] = (alloc_i && free_grant[e]) ? '0 : pending_q[e];
      if (add_i && (add_entry_i == BurstWidth'(e))) begin
        pending_next[e] = pending_next[e] + 1'b1;
      end
      if (done_i && (done_entry_i == BurstWidth'(e))) begin
        pending_next[e] = pending_next[e] - 1'b1;
      end
    end
  end

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      closed_q <= '0;
      sent_q   <= '0;
      for (int unsigned e = 0; e < Bursts; e++) begin
        pending_q[e] <= '0;
        resp_q[e]    <= ime_pkg::AxiOkay;
        id_q[e]      <= '0;
      end
    end else begin
      if (pick_take) begin
        sent_q[pick_entry] <= 1'b1;
      end
      if (b_taken_o) begin
        busy_q[b_beat.entry] <= 1'b0;
        sent_q[b_beat.entry] <= 1'b0;
      end
      for (int unsigned e = 0; e < Bursts; e++) begin
        pending_q[e] <= pending_next[e];
        if (alloc_i && free_grant[e]) begin
          busy_q[e]   <= 1'b1;
          closed_q[e] <= 1'b0;
          sent_q[e]   <= 1'b0;
          id_q[e]     <= alloc_id_i;
          resp_q[e]   <= alloc_resp_i;
        end
        if (close_i && (close_entry_i == BurstWidth'(e))) begin
          closed_q[e] <= 1'b1;
        end
        if (done_i && (done_entry_i == BurstWidth'(e)) && (done_resp_i != ime_pkg::AxiOkay)) begin
          resp_q[e] <= ime_pkg::AxiSlverr;
        end
        if (fail_i && (fail_entry_i == BurstWidth'(e))) begin
          resp_q[e] <= ime_pkg::AxiSlverr;
        end
      end
    end
  end

`ifndef SYNTHESIS
  alloc_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_ready_o)
  else $error("write burst allocated without a free entry");

  add_to_open_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   add_i |-> (busy_q[add_entry_i] && !closed_q[add_entry_i]) ||
                   (alloc_i && (alloc_entry_o == add_entry_i)))
  else $error("line added to a closed or free write burst");

  done_with_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_i |-> busy_q[done_entry_i] && (pending_q[done_entry_i] != '0))
  else $error("line_done for a write burst with no line in flight");

  free_grant_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $onehot0(free_grant) && ((free_grant & busy_q) == '0) &&
                   (alloc_ready_o == (free_grant != '0)))
  else $error("free burst entry pick not one-hot or busy");

  close_open_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   close_i |-> (busy_q[close_entry_i] && !closed_q[close_entry_i]) ||
                   (alloc_i && (alloc_entry_o == close_entry_i)))
  else $error("write burst closed twice or while free");

  fail_open_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fail_i |-> (busy_q[fail_entry_i] && !closed_q[fail_entry_i]) ||
                   (alloc_i && (alloc_entry_o == fail_entry_i)))
  else $error("line failed in a closed or free write burst");

  b_from_complete_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick_take |-> complete[pick_entry] && head[pick_entry])
  else $error("B sent for a burst that is not complete or not first of its ID");

  pending_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   add_i |-> 32'(pending_q[add_entry_i]) < Cfg.wr_outstanding)
  else $error("more lines in flight than write slots");

  b_of_sent_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_o |-> busy_q[b_beat.entry] && sent_q[b_beat.entry])
  else $error("B offered for an entry that is free or was never sent");

  sent_entries_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sent_q & ~busy_q) == '0)
  else $error("sent flag on a free write burst entry");

  b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_beat
  ))
  else $error("B changed while stalled");
`endif

endmodule
