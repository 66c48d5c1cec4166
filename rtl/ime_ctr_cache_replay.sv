// Replays of the counter cache waiting lists, and the rule that frees an MSHR

// A list replays once its block has been filled, the overflow list once no page waits for
// re-encryption, and every list at once under lock or in a drain, where its requests are
// refused. Under a lock from the verifier the block lists wait until its fault has been
// reported, because the refused request may be the one whose check failed and the fault
// log must show that fault before its SLVERR. Each
// MSHR counts its replays between their pop and the end of the pipeline, and it is freed
// only when its list is empty, none of its replays is still on the way and no request is
// about to join it.
module ime_ctr_cache_replay #(
    parameter int unsigned Mshrs = 16,
    parameter int unsigned ReplayDepth = 4,
    localparam int unsigned Lists = Mshrs + 1,
    localparam int unsigned ListIdxWidth = $clog2(Lists),
    localparam int unsigned MshrIdxWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      lock_i,
    input  logic                                      fault_pending_i,
    input  logic                                      overflow_pending_i,
    input  logic                                      drain_i,
    // Lists and MSHRs
    input  logic [       Lists-1:0]                   list_empty_i,
    input  logic [       Mshrs-1:0]                   mshr_valid_i,
    input  logic [       Mshrs-1:0]                   mshr_filled_i,
    output logic [       Mshrs-1:0]                   mshr_free_ok_o,
    // Pops, with room kept for each in the replay queue
    input  logic                                      replay_room_i,
    output logic                                      pop_o,
    output logic [ListIdxWidth-1:0]                   pop_list_o,
    // Requests of the second and third stages about to join an MSHR
    input  logic [             1:0]                   join_i,
    input  logic [             1:0][MshrIdxWidth-1:0] join_idx_i,
    // Appends of the third stage
    input  logic                                      append_i,
    input  logic [ListIdxWidth-1:0]                   append_list_i,
    // Replays leaving the third stage
    input  logic                                      done_i,
    input  logic [ListIdxWidth-1:0]                   done_list_i
);

  // Replays of one list on their way through the queue and the pipeline
  typedef logic [$clog2(ReplayDepth+8)-1:0] replay_count_t;

  logic [Lists-1:0] replayable;
  logic [Lists-1:0] unused_pop_gnt;
  logic pop_any;
  logic [ListIdxWidth-1:0] pop_idx;
  replay_count_t [Mshrs-1:0] replays_out_q;
  logic [Mshrs-1:0] replay_up;
  logic [Mshrs-1:0] replay_down;

  // An MSHR stays while requests wait on it, are replaying, or are about to join it
  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      mshr_free_ok_o[m] = list_empty_i[m] && (replays_out_q[m] == '0) &&
                          !(join_i[0] && join_idx_i[0] == MshrIdxWidth'(m)) &&
                          !(join_i[1] && join_idx_i[1] == MshrIdxWidth'(m)) &&
                          !(append_i && append_list_i == ListIdxWidth'(m));
    end
  end

  always_comb begin
    for (int l = 0; l < Lists; l++) begin
      if (l < Mshrs) begin
        replayable[l] = !list_empty_i[l] && mshr_valid_i[l] &&
                        (mshr_filled_i[l] || (lock_i && !fault_pending_i) || drain_i);
      end else begin
        replayable[l] = !list_empty_i[l] && (lock_i || drain_i || !overflow_pending_i);
      end
    end
  end

  ime_rr_arb #(
      .N(Lists)
  ) u_pop_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (replayable),
      .ack_i    (pop_o),
      .gnt_o    (unused_pop_gnt),
      .gnt_idx_o(pop_idx),
      .valid_o  (pop_any)
  );

  // The popped request lands in the replay queue two cycles later, with room kept for it
  assign pop_o      = pop_any && replay_room_i;
  assign pop_list_o = pop_idx;

  always_comb begin
    for (int m = 0; m < Mshrs; m++) begin
      replay_up[m]   = pop_o && (pop_list_o == ListIdxWidth'(m));
      replay_down[m] = done_i && (done_list_i == ListIdxWidth'(m));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replays_out_q <= '0;
    end else begin
      for (int m = 0; m < Mshrs; m++) begin
        if (replay_up[m] && !replay_down[m]) replays_out_q[m] <= replays_out_q[m] + 1'b1;
        else if (replay_down[m] && !replay_up[m]) replays_out_q[m] <= replays_out_q[m] - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  pop_of_replayable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_o |-> replayable[pop_list_o])
  else $error("pop of a list that may not replay");

  for (genvar m = 0; m < Mshrs; m++) begin : g_count_check
    replay_count_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     replay_down[m] && !replay_up[m] |-> replays_out_q[m] != '0)
    else $error("replay left the pipeline that was never popped");

    replay_count_no_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     replay_up[m] && !replay_down[m] |-> replays_out_q[m] != '1)
    else $error("replay count overflow");
  end
`endif

endmodule
