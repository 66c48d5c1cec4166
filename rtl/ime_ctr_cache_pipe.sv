// Pipeline of the counter cache, from the admitted operation to its answer

// The entry's choice becomes an operation that passes four stages: tag read, compare and
// way choice, data read, and the update. Here too are the reservations that the entry checks,
// the sets that older operations still change, the stores, the queue of counter answers and
// the metadata requests.
module ime_ctr_cache_pipe
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter type op_t = logic,
    parameter type way_state_t = logic,
    parameter type desc_t = logic,
    parameter int unsigned Stages = 4,
    parameter int unsigned OutDepth = 6,
    parameter int unsigned MetaDepth = 6,
    parameter int unsigned HashDepth = 6,
    parameter int unsigned PersistCountWidth = 3,
    localparam int unsigned Sets = Cfg.ctr_lines / Cfg.ctr_ways,
    localparam int unsigned Ways = Cfg.ctr_ways,
    localparam int unsigned Mshrs = Cfg.ctr_mshrs,
    localparam int unsigned SetIdxWidth = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int unsigned WayIdxWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned LineAddrWidth = $clog2(Cfg.ctr_lines),
    localparam int unsigned MshrIdxWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned ListIdxWidth = $clog2(Mshrs + 1),
    localparam int unsigned CreditWidth = $clog2(Cfg.upd_credits + 1)
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  lock_i,
    input  logic                                                  drain_i,
    input  logic                                                  writes_open_i,
    output logic                                                  init_o,
    // Admitted operation
    input  logic                                                  take_fill_i,
    input  logic                                                  take_commit_i,
    input  logic                                                  take_request_i,
    input  logic                                                  take_sweep_i,
    input  line_req_t                                             take_req_i,
    input  logic                                                  take_replay_i,
    input  logic       [       ListIdxWidth-1:0]                  take_list_i,
    input  logic                                                  take_credit_i,
    input  logic                                                  take_miss_credit_i,
    input  logic                                                  take_pin_i,
    input  logic       [       MshrIdxWidth-1:0]                  fill_idx_i,
    input  logic       [      BlockIdxWidth-1:0]                  fill_block_i,
    input  logic       [      BlockIdxWidth-1:0]                  commit_block_i,
    input  logic       [        SetIdxWidth-1:0]                  sweep_set_i,
    input  logic       [        WayIdxWidth-1:0]                  sweep_way_i,
    // Room for the admitted operation
    input  logic       [$clog2(HashDepth+1)-1:0]                  hash_count_i,
    input  logic       [        CreditWidth-1:0]                  upd_used_i,
    input  logic       [        CreditWidth-1:0]                  miss_used_i,
    input  logic       [    $clog2(Mshrs+1)-1:0]                  mshr_free_count_i,
    input  logic                                                  chain_room_i,
    output logic                                                  room_req_o,
    output logic                                                  room_meta_o,
    output logic                                                  room_hash_o,
    output logic                                                  room_upd_o,
    output logic                                                  room_miss_o,
    output logic                                                  room_write_o,
    output logic                                                  room_mshr_o,
    output logic       [        CreditWidth-1:0]                  inflight_credit_o,
    // Operations in the stages
    output logic       [             Stages-1:0]                  stage_valid_o,
    output op_t        [             Stages-1:0]                  stage_op_o,
    output logic       [             Stages-1:0]                  busy_valid_o,
    output logic       [             Stages-1:0][SetIdxWidth-1:0] busy_set_o,
    output action_e                                               s2_act_o,
    output action_e                                               s3_act_o,
    output action_e                                               s4_act_o,
    // Second-stage lookup inputs
    input  logic       [               Ways-1:0]                  pin_ways_i,
    input  logic       [               Ways-1:0]                  protect_ways_i,
    input  logic                                                  mshr_hit_i,
    input  logic       [       MshrIdxWidth-1:0]                  mshr_hit_idx_i,
    input  logic       [       MshrIdxWidth-1:0]                  mshr_alloc_idx_i,
    input  logic       [                    3:0]                  n_i,
    // Hash loader's reads of the stores, and fetched blocks
    input  logic                                                  hash_want_i,
    input  logic       [      LineAddrWidth-1:0]                  hash_row_i,
    output logic                                                  hash_grant_o,
    output logic                                                  side_starved_o,
    output logic       [          LineWidth-1:0]                  data_rdata_o,
    input  logic                                                  fetch_we_i,
    input  logic       [       MshrIdxWidth-1:0]                  fetch_waddr_i,
    input  logic       [          LineWidth-1:0]                  fetch_wdata_i,
    input  logic                                                  veri_want_i,
    input  logic       [       MshrIdxWidth-1:0]                  veri_idx_i,
    output logic                                                  veri_grant_o,
    output logic       [          LineWidth-1:0]                  fetch_rdata_o,
    // Fourth-stage results
    output logic                                                  increment_o,
    output logic                                                  fill_done_o,
    output logic                                                  fill_retry_o,
    output logic       [      LineAddrWidth-1:0]                  row_o,
    output logic                                                  chain_start_o,
    output chain_op_e                                             chain_start_op_o,
    output logic                                                  wait_append_o,
    output logic       [       ListIdxWidth-1:0]                  wait_append_list_o,
    // Metadata requests
    output logic                                                  fill_room_o,
    output logic                                                  sweep_in_flight_o,
    output logic                                                  meta_valid_o,
    output meta_req_t                                             meta_req_o,
    input  logic                                                  meta_ready_i,
    output logic                                                  meta_idle_o,
    // Counter answers
    output logic                                                  ctr_valid_o,
    output line_ctr_t                                             ctr_o,
    input  logic                                                  ctr_ready_i,
    output logic                                                  write_answer_valid_o,
    output logic       [          SlotWidth-1:0]                  write_answer_slot_o,
    // Page overflow and commit
    output logic                                                  ovf_offer_o,
    output logic                                                  overflow_valid_o,
    output logic       [      BlockIdxWidth-1:0]                  overflow_block_o,
    output logic       [         MajorWidth-1:0]                  overflow_major_o,
    output ctr_block_t                                            overflow_ctr_o,
    input  logic                                                  overflow_ready_i,
    input  logic                                                  reenc_done_valid_i,
    output logic                                                  reenc_done_ready_o,
    input  logic                                                  reenc_done_ok_i,
    output logic                                                  commit_valid_o,
    output logic       [      BlockIdxWidth-1:0]                  commit_block_o,
    output logic                                                  hold_valid_o
);

  // These take whole indices and use part of them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BlockIdxWidth-1:0] block_of(logic [LineIdxWidth-1:0] line);
    return line[LineIdxWidth-1:PageOffsetWidth];
  endfunction

  function automatic logic [SetIdxWidth-1:0] set_of(logic [BlockIdxWidth-1:0] block);
    return (Sets > 1) ? SetIdxWidth'(block) : '0;
  endfunction

  // An operation that may change its set's tags or data
  function automatic logic changes_set(op_t op);
    return (op.kind inside {OpFill, OpSweep, OpCommit}) ||
           (op.kind == OpRequest && op.req.op == LineWrite);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LineAddrWidth-1:0] line_addr(logic [SetIdxWidth-1:0] set,
                                                         logic [WayIdxWidth-1:0] way);
    return LineAddrWidth'(32'(set) * Ways + 32'(way));
  endfunction

  logic                                                    s0_take;
  op_t                                                     s0_op;
  logic                                                    s1_valid_q;
  op_t                                                     s1_q;
  logic                                                    s2_valid_q;
  op_t                                                     s2_q;
  logic                                                    s3_valid_q;
  op_t                                                     s3_q;
  action_e                                                 s3_act_q;
  way_state_t                                              s3_state_q;
  logic                                                    s4_valid_q;
  op_t                                                     s4_q;
  action_e                                                 s4_act_q;
  way_state_t                                              s4_state_q;
  action_e                                                 s2_act;
  logic       [        WayIdxWidth-1:0]                    s2_way;
  way_state_t                                              s2_state;
  logic       [                    2:0]                    inflight_any;
  logic       [                    2:0]                    inflight_req;
  logic       [                    2:0]                    inflight_credit;
  logic       [                    2:0]                    inflight_miss;
  logic       [                    2:0]                    inflight_new;
  logic                                                    room_out;
  way_state_t [               Ways-1:0]                    tag_rdata;
  logic       [               Ways-1:0]                    tag_we;
  logic       [        SetIdxWidth-1:0]                    tag_waddr;
  way_state_t                                              tag_wdata;
  logic                                                    pipe_read;
  logic                                                    pipe_fetch_read;
  logic                                                    data_we;
  logic       [      LineAddrWidth-1:0]                    data_waddr;
  logic       [          LineWidth-1:0]                    data_wdata;
  logic                                                    out_push;
  line_ctr_t                                               out_in;
  logic                                                    out_in_ready;
  logic       [ $clog2(OutDepth+1)-1:0]                    out_count;
  logic       [ $clog2(OutDepth+1)-1:0]                    old_answers_q;
  logic       [      BlockIdxWidth-1:0]                    hold_block;
  logic       [                    1:0]                    side_want;
  logic       [                    1:0][LineAddrWidth-1:0] side_row;
  logic       [                    1:0]                    side_grant;
  logic                                                    desc_push;
  desc_t                                                   desc;
  logic       [$clog2(MetaDepth+1)-1:0]                    meta_count;
  logic                                                    victim;
  logic       [      BlockIdxWidth-1:0]                    victim_block;
  logic                                                    victim_room;
  logic                                                    fill_new;
  logic                                                    meta_room;
  logic                                                    fill_busy;

  // Admitted operation
  assign s0_take = take_fill_i || take_commit_i || take_request_i || take_sweep_i;

  always_comb begin
    s0_op = '0;
    if (take_fill_i) begin
      s0_op.kind     = OpFill;
      s0_op.req.line = {fill_block_i, PageOffsetWidth'(0)};
      s0_op.mshr     = fill_idx_i;
      s0_op.set      = set_of(fill_block_i);
    end else if (take_commit_i) begin
      s0_op.kind        = OpCommit;
      s0_op.req.op      = LineRead;
      s0_op.req.line    = {commit_block_i, PageOffsetWidth'(0)};
      s0_op.credit      = 1'b1;
      s0_op.miss_credit = 1'b1;
      s0_op.set         = set_of(commit_block_i);
    end else if (take_request_i) begin
      s0_op.kind        = OpRequest;
      s0_op.req         = take_req_i;
      s0_op.replay      = take_replay_i;
      s0_op.list        = take_list_i;
      s0_op.credit      = take_credit_i;
      s0_op.miss_credit = take_miss_credit_i;
      s0_op.pin         = take_pin_i;
      s0_op.set         = set_of(block_of(take_req_i.line));
    end else if (take_sweep_i) begin
      s0_op.kind = OpSweep;
      s0_op.set  = sweep_set_i;
      s0_op.way  = sweep_way_i;
    end
  end

  // Reservations and the sets still being changed
  assign stage_valid_o = {s4_valid_q, s3_valid_q, s2_valid_q, s1_valid_q};
  assign stage_op_o    = {s4_q, s3_q, s2_q, s1_q};

  always_comb begin
    inflight_any    = '0;
    inflight_req    = '0;
    inflight_credit = '0;
    inflight_miss   = '0;
    for (int i = 0; i < Stages; i++) begin
      inflight_any    = inflight_any + 3'(stage_valid_o[i]);
      inflight_req    = inflight_req + 3'(stage_valid_o[i] && stage_op_o[i].kind == OpRequest);
      inflight_credit = inflight_credit + 3'(stage_valid_o[i] && stage_op_o[i].credit);
      inflight_miss   = inflight_miss + 3'(stage_valid_o[i] && stage_op_o[i].miss_credit);
      busy_valid_o[i] = stage_valid_o[i] && changes_set(stage_op_o[i]);
      busy_set_o[i]   = stage_op_o[i].set;
    end
  end

  // New requests of the first two stages may still allocate an MSHR
  always_comb begin
    inflight_new = '0;
    for (int i = 0; i < 2; i++) begin
      inflight_new = inflight_new + 3'(stage_valid_o[i] && stage_op_o[i].kind == OpRequest &&
                                       !stage_op_o[i].replay);
    end
  end

  assign room_out = (32'(out_count) + 32'(inflight_req) + 1 <= OutDepth);
  assign room_meta_o = (32'(meta_count) + 32'(inflight_any) + 1 <= MetaDepth);
  assign room_hash_o = (32'(hash_count_i) + 32'(inflight_credit) + 1 <= HashDepth);
  assign room_upd_o = (32'(upd_used_i) + 32'(inflight_credit) + 1 <= Cfg.upd_credits);
  assign room_miss_o = (32'(miss_used_i) + 32'(inflight_miss) + 1 <= Cfg.miss_credits);
  assign room_req_o = room_out && room_meta_o && chain_room_i;
  assign room_write_o = writes_open_i && room_hash_o && room_upd_o;
  assign room_mshr_o = (32'(mshr_free_count_i) > 32'(inflight_new));
  assign inflight_credit_o = CreditWidth'(inflight_credit);

  // Second stage
  ime_ctr_cache_lookup #(
      .Cfg        (Cfg),
      .op_t       (op_t),
      .way_state_t(way_state_t)
  ) u_lookup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lock_i        (lock_i),
      .drain_i       (drain_i),
      .valid_i       (s2_valid_q),
      .op_i          (s2_q),
      .tags_i        (tag_rdata),
      .pin_ways_i    (pin_ways_i),
      .protect_ways_i(protect_ways_i),
      .hold_valid_i  (hold_valid_o),
      .hold_block_i  (hold_block),
      .mshr_hit_i    (mshr_hit_i),
      .mshr_hit_idx_i(mshr_hit_idx_i),
      .act_o         (s2_act),
      .way_o         (s2_way),
      .way_state_o   (s2_state)
  );

  assign pipe_read       = (s2_act == ActHit) || (s2_act == ActFill);
  assign pipe_fetch_read = (s2_act == ActFill);
  assign s2_act_o        = s2_act;
  assign s3_act_o        = s3_act_q;
  assign s4_act_o        = s4_act_q;

  // Stage registers. Operations move on every cycle, and every user qualifies them by the
  // stage's valid, so only the valids and the decisions are reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s3_act_q   <= ActNone;
      s4_valid_q <= 1'b0;
      s4_act_q   <= ActNone;
    end else begin
      s1_valid_q <= s0_take;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      s3_act_q   <= s2_act;
      s4_valid_q <= s3_valid_q;
      s4_act_q   <= s3_act_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q       <= s0_op;
    s2_q       <= s1_q;
    s3_q       <= s2_q;
    s3_q.way   <= s2_way;
    s3_state_q <= s2_state;
    if (s2_act == ActAppend) s3_q.mshr <= mshr_hit_idx_i;
    if (s2_act == ActAllocate) s3_q.mshr <= mshr_alloc_idx_i;
    s4_q       <= s3_q;
    s4_state_q <= s3_state_q;
  end

  ime_ctr_cache_store #(
      .Cfg        (Cfg),
      .way_state_t(way_state_t)
  ) u_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tag_re_i         (s0_take),
      .tag_raddr_i      (s0_op.set),
      .tag_rdata_o      (tag_rdata),
      .tag_we_i         (tag_we),
      .tag_waddr_i      (tag_waddr),
      .tag_wdata_i      (tag_wdata),
      .pipe_read_i      (pipe_read),
      .pipe_row_i       (line_addr(s2_q.set, s2_way)),
      .side_want_i      (side_want),
      .side_row_i       (side_row),
      .side_grant_o     (side_grant),
      .side_starved_o   (side_starved_o),
      .data_rdata_o     (data_rdata_o),
      .data_we_i        (data_we),
      .data_waddr_i     (data_waddr),
      .data_wdata_i     (data_wdata),
      .fetch_we_i       (fetch_we_i),
      .fetch_waddr_i    (fetch_waddr_i),
      .fetch_wdata_i    (fetch_wdata_i),
      .pipe_fetch_read_i(pipe_fetch_read),
      .pipe_fetch_idx_i (s2_q.mshr),
      .veri_want_i      (veri_want_i),
      .veri_idx_i       (veri_idx_i),
      .veri_grant_o     (veri_grant_o),
      .fetch_rdata_o    (fetch_rdata_o)
  );

  // Fourth stage
  ime_ctr_cache_update #(
      .Cfg              (Cfg),
      .op_t             (op_t),
      .way_state_t      (way_state_t),
      .desc_t           (desc_t),
      .PersistCountWidth(PersistCountWidth)
  ) u_update (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_o            (init_o),
      .drain_i           (drain_i),
      .valid_i           (s4_valid_q),
      .op_i              (s4_q),
      .act_i             (s4_act_q),
      .way_state_i       (s4_state_q),
      .data_rdata_i      (data_rdata_o),
      .fetch_rdata_i     (fetch_rdata_o),
      .n_i               (n_i),
      .tag_we_o          (tag_we),
      .tag_waddr_o       (tag_waddr),
      .tag_wdata_o       (tag_wdata),
      .data_we_o         (data_we),
      .data_waddr_o      (data_waddr),
      .data_wdata_o      (data_wdata),
      .out_push_o        (out_push),
      .out_o             (out_in),
      .desc_push_o       (desc_push),
      .desc_o            (desc),
      .victim_o          (victim),
      .victim_block_o    (victim_block),
      .victim_room_i     (victim_room),
      .fill_done_o       (fill_done_o),
      .fill_retry_o      (fill_retry_o),
      .increment_o       (increment_o),
      .row_o             (row_o),
      .chain_start_o     (chain_start_o),
      .chain_start_op_o  (chain_start_op_o),
      .wait_append_o     (wait_append_o),
      .wait_append_list_o(wait_append_list_o),
      .overflow_valid_o  (ovf_offer_o),
      .overflow_block_o  (overflow_block_o),
      .overflow_major_o  (overflow_major_o),
      .overflow_ctr_o    (overflow_ctr_o),
      .overflow_ready_i  (overflow_ready_i && old_answers_q == 0),
      .reenc_done_valid_i(reenc_done_valid_i),
      .reenc_done_ready_o(reenc_done_ready_o),
      .reenc_done_ok_i   (reenc_done_ok_i),
      .commit_valid_o    (commit_valid_o),
      .commit_block_o    (commit_block_o),
      .commit_take_i     (take_commit_i),
      .hold_valid_o      (hold_valid_o),
      .hold_block_o      (hold_block)
  );

  // Metadata requests. No descriptor is loaded while a fill is admitted or on its way to the
  // fourth stage. Fills enter at least two cycles apart, so the victim of the one before can
  // have left the request register when the next one reaches the fourth stage.
  assign side_want[0] = hash_want_i;
  assign side_row[0]  = hash_row_i;
  assign hash_grant_o = side_grant[0];

  always_comb begin
    fill_busy         = 1'b0;
    sweep_in_flight_o = 1'b0;
    for (int i = 0; i < Stages; i++) begin
      if (stage_valid_o[i] && stage_op_o[i].kind == OpFill) fill_busy = 1'b1;
      if (stage_valid_o[i] && stage_op_o[i].kind == OpSweep) sweep_in_flight_o = 1'b1;
    end
  end

  assign fill_new    = s1_valid_q && (s1_q.kind == OpFill);
  assign fill_room_o = meta_room && !fill_new;

  ime_ctr_cache_meta #(
      .desc_t       (desc_t),
      .Depth        (MetaDepth),
      .LineAddrWidth(LineAddrWidth)
  ) u_meta (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (desc_push),
      .desc_i        (desc),
      .count_o       (meta_count),
      .victim_i      (victim),
      .victim_block_i(victim_block),
      .victim_room_o (victim_room),
      .freeze_i      (fill_busy || take_fill_i),
      .fill_room_o   (meta_room),
      .data_want_o   (side_want[1]),
      .data_row_o    (side_row[1]),
      .data_grant_i  (side_grant[1]),
      .data_rdata_i  (data_rdata_o),
      .meta_valid_o  (meta_valid_o),
      .meta_req_o    (meta_req_o),
      .meta_ready_i  (meta_ready_i),
      .idle_o        (meta_idle_o)
  );

  // Answers taken from a page's block before its commit name the old major, and the line
  // data path maps them by the page's moved bitmap. The next page is handed over only once
  // those answers have left, because its hand-off replaces the bitmap.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_answers_q <= '0;
    end else if (s4_valid_q && s4_act_q == ActHit && s4_q.kind == OpCommit) begin
      old_answers_q <= out_count - $bits(out_count)'(ctr_valid_o && ctr_ready_i);
    end else if (old_answers_q != '0 && ctr_valid_o && ctr_ready_i) begin
      old_answers_q <= old_answers_q - 1'b1;
    end
  end

  assign overflow_valid_o = ovf_offer_o && (old_answers_q == '0);

  assign write_answer_valid_o = out_push && (out_in.op == LineWrite);
  assign write_answer_slot_o = out_in.slot;

  ime_fifo #(
      .T    (line_ctr_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(ctr_valid_o),
      .out_ready_i(ctr_ready_i),
      .out_data_o (ctr_o),
      .count_o    (out_count)
  );

`ifndef SYNTHESIS
  // Reservations keep every queue from overflowing
  out_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_in_ready)
  else $error("counter answer queue overflow");

  counter_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctr_valid_o && !ctr_ready_i |=> ctr_valid_o && $stable(
      ctr_o
  ))
  else $error("counter answer changed before it was taken");

  // No operation overtakes an older one that changes its set
  for (genvar i = 0; i < Stages; i++) begin : g_order_check
    one_changer_a_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     s0_take |-> !(busy_valid_o[i] && busy_set_o[i] == s0_op.set))
    else $error("operation admitted behind an unfinished change of its set");
  end

  fill_read_of_own_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pipe_fetch_read |-> s2_valid_q && s2_q.kind == OpFill)
  else $error("fetch store read by a stage that holds no fill");
`endif

endmodule
