// Entry of the counter cache pipeline: replays, the write gate, the level-1 probe, admission

// Replays and new writes wait in separate queues, so a new write that waits for a free MSHR
// never holds up the replays that free one. A write is admitted once the record is OPEN, its
// probe of level 1 has been answered and its credits are free. Each queue head keeps its own
// probe answer, because an answer on chip pins the node at level 1 and only the chain of
// that write gives the pin back. Reads from the host slave go straight to the pipeline. The
// commit of a re-encrypted page needs the same credits as a write, and it is taken in a
// drain and under lock too, because the page's lines are in memory under its new major. An
// operation waits while an older one that changes its set is still in the pipeline, and a
// write or commit waits while its set has a queued UPD hash job, because that job reads the
// row later.
module ime_ctr_cache_issue
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    parameter int unsigned ListIdxWidth = 3,
    parameter int unsigned ReplayDepth = 4,
    parameter int unsigned GateDepth = 4,
    parameter int unsigned Sets = 64,
    parameter int unsigned SetIdxWidth = 6,
    parameter int unsigned Busy = 4,
    parameter int unsigned Jobs = 6
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           init_i,
    input  logic                                           lock_i,
    input  logic                                           drain_i,
    output logic                                           inc_pending_o,
    // Line requests from the host slave
    input  logic                                           req_valid_i,
    input  line_req_t                                      req_i,
    output logic                                           req_ready_o,
    // Replays popped from the waiting lists, two cycles after the pop
    input  logic                                           replay_valid_i,
    input  wait_req_t                                      replay_req_i,
    input  logic      [ ListIdxWidth-1:0]                  replay_list_i,
    output logic                                           replay_room_o,
    // Probe of level 1
    output logic                                           probe_valid_o,
    output logic      [BlockIdxWidth-1:0]                  probe_node_o,
    input  logic                                           probe_ready_i,
    input  logic                                           probe_rsp_valid_i,
    input  logic                                           probe_on_chip_i,
    // Room downstream
    input  logic                                           room_req_i,
    input  logic                                           room_meta_i,
    input  logic                                           room_mshr_i,
    input  logic                                           room_write_i,
    input  logic                                           room_miss_i,
    // Other operations that compete for the pipeline
    input  logic                                           fill_valid_i,
    input  logic                                           commit_valid_i,
    input  logic                                           sweep_want_i,
    input  logic                                           sweep_turn_i,
    // Sets that older operations and queued hash jobs still use
    input  logic      [         Busy-1:0]                  busy_valid_i,
    input  logic      [         Busy-1:0][SetIdxWidth-1:0] busy_set_i,
    input  logic      [         Jobs-1:0]                  job_valid_i,
    input  logic      [         Jobs-1:0][SetIdxWidth-1:0] job_set_i,
    input  logic      [  SetIdxWidth-1:0]                  fill_set_i,
    input  logic      [  SetIdxWidth-1:0]                  commit_set_i,
    input  logic      [  SetIdxWidth-1:0]                  sweep_set_i,
    input  logic                                           fill_room_i,
    input  logic                                           bubble_i,
    // Admission
    output logic                                           take_fill_o,
    output logic                                           take_commit_o,
    output logic                                           take_sweep_o,
    output logic                                           take_request_o,
    output line_req_t                                      take_req_o,
    output logic                                           take_replay_o,
    output logic      [ ListIdxWidth-1:0]                  take_list_o,
    output logic                                           take_credit_o,
    output logic                                           take_miss_credit_o,
    output logic                                           take_pin_o,
    output logic                                           idle_o
);

  localparam logic ProbeReplay = 1'b0;
  localparam logic ProbeGate = 1'b1;

  typedef struct packed {
    wait_req_t               req;
    logic [ListIdxWidth-1:0] list;
  } replay_entry_t;

  function automatic logic [BlockIdxWidth-1:0] node_of(logic [LineIdxWidth-1:0] line);
    return BlockIdxWidth'(line >> (PageOffsetWidth + 3));
  endfunction

  function automatic logic [SetIdxWidth-1:0] set_of_line(logic [LineIdxWidth-1:0] line);
    return (Sets > 1) ? SetIdxWidth'(line >> PageOffsetWidth) : '0;
  endfunction

  // Free of older operations that change the set
  function automatic logic set_clear(logic [SetIdxWidth-1:0] set);
    logic clear;
    clear = 1'b1;
    for (int i = 0; i < Busy; i++) begin
      if (busy_valid_i[i] && busy_set_i[i] == set) clear = 1'b0;
    end
    return clear;
  endfunction

  // Also free of queued UPD jobs, for an operation that changes a row
  function automatic logic row_clear(logic [SetIdxWidth-1:0] set);
    logic clear;
    clear = set_clear(set);
    for (int i = 0; i < Jobs; i++) begin
      if (job_valid_i[i] && job_set_i[i] == set) clear = 1'b0;
    end
    return clear;
  endfunction

  logic                                      input_read;
  replay_entry_t                             replay_in;
  logic                                      replay_in_ready;
  logic                                      rq_valid;
  replay_entry_t                             rq_head;
  logic          [$clog2(ReplayDepth+1)-1:0] rq_count;
  logic                                      rq_write;
  logic                                      gate_in_ready;
  logic                                      gate_valid;
  line_req_t                                 gate_head;
  logic          [  $clog2(GateDepth+1)-1:0] unused_gate_count;
  logic                                      probe_offer_q;
  logic                                      probe_sent_q;
  logic                                      probe_owner_q;
  logic                                      probe_stale_q;
  logic          [        BlockIdxWidth-1:0] probe_node_q;
  logic                                      probe_busy;
  logic                                      probe_owner;
  logic                                      probe_now;
  logic                                      rq_need;
  logic                                      gt_need;
  logic                                      rq_done_q;
  logic                                      rq_on_chip_q;
  logic                                      gt_done_q;
  logic                                      gt_on_chip_q;
  logic                                      rq_answer;
  logic                                      gt_answer;
  logic                                      rq_done;
  logic                                      rq_on_chip;
  logic                                      gt_done;
  logic                                      gt_on_chip;
  logic                                      closed;
  logic                                      replay_ok;
  logic                                      gate_ok;
  logic                                      take_replay;
  logic                                      take_gate;
  logic                                      take_read;
  logic                                      open_turn;
  logic                                      fill_go;
  logic                                      fill_waits;
  logic                                      replay_clear;
  logic                                      gate_clear;

  assign input_read = (req_i.op != LineWrite);

  // Replays
  assign replay_in.req = replay_req_i;
  assign replay_in.list = replay_list_i;

  ime_fifo #(
      .T    (replay_entry_t),
      .Depth(ReplayDepth)
  ) u_replay (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (replay_valid_i),
      .in_ready_o (replay_in_ready),
      .in_data_i  (replay_in),
      .out_valid_o(rq_valid),
      .out_ready_i(take_replay),
      .out_data_o (rq_head),
      .count_o    (rq_count)
  );

  // A pop lands two cycles later, so room is kept for it and the one before
  assign replay_room_o = (32'(rq_count) + 3 <= ReplayDepth);

  // New writes
  assign req_ready_o   = !init_i && (input_read ? take_read : gate_in_ready);

  ime_fifo #(
      .T    (line_req_t),
      .Depth(GateDepth)
  ) u_gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (!init_i && req_valid_i && !input_read),
      .in_ready_o (gate_in_ready),
      .in_data_i  (req_i),
      .out_valid_o(gate_valid),
      .out_ready_i(take_gate),
      .out_data_o (gate_head),
      .count_o    (unused_gate_count)
  );

  assign rq_write = rq_valid && (rq_head.req.req.op == LineWrite);

  // No probe is started under lock or in a drain, where writes are refused
  assign closed = lock_i || drain_i;

  // One probe at a time, for a replayed write first, the answer may come in the same cycle
  assign rq_need = rq_write && !rq_head.req.pin && !rq_done_q;
  assign gt_need = gate_valid && !gt_done_q;
  assign probe_busy = probe_offer_q || probe_sent_q;
  assign probe_owner = probe_busy ? probe_owner_q : (rq_need ? ProbeReplay : ProbeGate);
  assign probe_valid_o = probe_offer_q || (!probe_busy && !closed && (rq_need || gt_need));
  assign probe_node_o = probe_offer_q ? probe_node_q : (probe_owner == ProbeReplay) ? node_of(
      rq_head.req.req.line
  ) : node_of(
      gate_head.line
  );
  assign probe_now = probe_rsp_valid_i && (probe_sent_q || (probe_valid_o && probe_ready_i));

  // An answer for a head that has left meanwhile is dropped
  assign rq_answer = probe_now && !probe_stale_q && (probe_owner == ProbeReplay);
  assign gt_answer = probe_now && !probe_stale_q && (probe_owner == ProbeGate);
  assign rq_done = rq_head.req.pin || rq_done_q || rq_answer;
  assign rq_on_chip = rq_head.req.pin || (rq_done_q ? rq_on_chip_q : probe_on_chip_i);
  assign gt_done = gt_done_q || gt_answer;
  assign gt_on_chip = gt_done_q ? gt_on_chip_q : probe_on_chip_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_offer_q <= 1'b0;
      probe_sent_q  <= 1'b0;
      probe_owner_q <= ProbeReplay;
      probe_stale_q <= 1'b0;
      probe_node_q  <= '0;
    end else begin
      // An offered probe keeps its owner and node until it is taken
      if (probe_valid_o && !probe_busy) begin
        probe_owner_q <= probe_owner;
        probe_node_q  <= probe_node_o;
      end
      probe_offer_q <= probe_valid_o && !probe_ready_i;
      if (probe_valid_o && probe_ready_i) probe_sent_q <= 1'b1;
      if (probe_now) probe_sent_q <= 1'b0;
      if (probe_now) begin
        probe_stale_q <= 1'b0;
      end else if ((probe_valid_o || probe_sent_q) &&
                   ((take_replay && probe_owner == ProbeReplay) ||
                    (take_gate && probe_owner == ProbeGate))) begin
        probe_stale_q <= 1'b1;
      end
    end
  end

  // Answers kept by each queue head until it is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_done_q    <= 1'b0;
      rq_on_chip_q <= 1'b0;
      gt_done_q    <= 1'b0;
      gt_on_chip_q <= 1'b0;
    end else begin
      if (take_replay) begin
        rq_done_q    <= 1'b0;
        rq_on_chip_q <= 1'b0;
      end else if (rq_answer) begin
        rq_done_q    <= 1'b1;
        rq_on_chip_q <= probe_on_chip_i;
      end
      if (take_gate) begin
        gt_done_q    <= 1'b0;
        gt_on_chip_q <= 1'b0;
      end else if (gt_answer) begin
        gt_done_q    <= 1'b1;
        gt_on_chip_q <= probe_on_chip_i;
      end
    end
  end

  assign inc_pending_o = (rq_write || gate_valid || commit_valid_i) && !lock_i;

  // A write needs the OPEN record, an answered probe and its credits. Under lock or in a
  // drain it goes on at once and is refused.
  assign replay_ok = room_req_i &&
                     (!rq_write || closed || (rq_done && room_write_i &&
                                              (rq_on_chip || room_miss_i)));
  assign gate_ok   = room_req_i && room_mshr_i &&
                     (closed || (gt_done && room_write_i && (gt_on_chip || room_miss_i)));

  // Replays first, then fills, commits, new writes, reads and sweeps, a sweep gets every
  // other turn. A fill that finds no way retries, and its set stays busy meanwhile, so the
  // replays that free the protected ways go ahead of it. A fill that waits for the
  // write-back register holds back every operation that may queue a write, so the queued
  // writes drain. A bubble leaves the data store's read port to the side readers.
  assign open_turn = !init_i && !bubble_i;
  assign fill_go = fill_valid_i && room_meta_i && fill_room_i && set_clear(fill_set_i);
  assign fill_waits = fill_valid_i && !fill_go;
  assign replay_clear = rq_write ? row_clear(
      set_of_line(rq_head.req.req.line)
  ) : set_clear(
      set_of_line(rq_head.req.req.line)
  );
  assign gate_clear = row_clear(set_of_line(gate_head.line));

  assign take_replay = open_turn && rq_valid && replay_ok && replay_clear &&
                       !(fill_waits && rq_write);
  assign take_fill_o = open_turn && !take_replay && fill_go;
  assign take_commit_o = open_turn && !take_replay && !take_fill_o && !fill_waits &&
                         commit_valid_i && room_req_i && room_write_i && room_miss_i &&
                         row_clear(
      commit_set_i
  );
  assign take_gate = open_turn && !take_fill_o && !take_commit_o && !take_replay && gate_valid &&
                     gate_ok && gate_clear && !fill_waits;
  assign take_read    = open_turn && !take_fill_o && !take_commit_o && !take_replay && !take_gate &&
                        req_valid_i && input_read && room_req_i && room_mshr_i &&
                        set_clear(
      set_of_line(req_i.line)
  ) && !(sweep_want_i && sweep_turn_i);
  assign take_sweep_o = open_turn && sweep_want_i && room_meta_i && !take_fill_o &&
                        !take_commit_o && !take_replay && !take_gate && !take_read &&
                        !fill_waits && set_clear(
      sweep_set_i
  );

  assign take_request_o = take_replay || take_gate || take_read;
  assign take_replay_o = take_replay;
  assign take_list_o = rq_head.list;
  // A commit always counts as a level-1 miss, because it has no probe of its own
  assign take_credit_o = (!closed && ((take_replay && rq_write) || take_gate)) || take_commit_o;
  assign take_pin_o = (take_replay && rq_write && rq_done && rq_on_chip) ||
                      (take_gate && gt_done && gt_on_chip);
  assign take_miss_credit_o = take_credit_o && !take_pin_o;

  always_comb begin
    if (take_replay) take_req_o = rq_head.req.req;
    else if (take_gate) take_req_o = gate_head;
    else take_req_o = req_i;
  end

  assign idle_o = !rq_valid && !gate_valid;

`ifndef SYNTHESIS
  replay_lands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid_i |-> replay_in_ready)
  else $error("replayed request found its queue full");

  probe_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   probe_valid_o && !probe_ready_i |=> probe_valid_o && $stable(
      probe_node_o
  ))
  else $error("probe changed before it was taken");

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("line request changed before it was taken");

  answer_needs_probe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   probe_rsp_valid_i |-> probe_sent_q || (probe_valid_o && probe_ready_i))
  else $error("probe answer without a probe");

  one_probe_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_sent_q |-> !probe_valid_o)
  else $error("second probe before the first was answered");

  one_admission :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {take_fill_o, take_commit_o, take_replay, take_gate, take_read, take_sweep_o}
  ))
  else $error("more than one operation admitted in a cycle");

  // A credited write has its answered probe, and only a write holds a pin
  credit_after_probe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_credit_o && !take_commit_o |-> (take_replay ? rq_done : gt_done))
  else $error("write admitted with a credit before its probe was answered");

  pin_only_for_writes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_pin_o |-> take_gate || (take_replay && rq_write))
  else $error("level-1 pin given to a read");

  no_credit_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   closed |-> !take_credit_o || take_commit_o)
  else $error("credit taken under lock or in a drain");

  no_request_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_i |-> !req_ready_o)
  else $error("line request taken before the tag sets were cleared");
`endif

endmodule
