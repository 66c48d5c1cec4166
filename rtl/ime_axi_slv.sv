// Host AXI4 slave. Every burst is decided at its address handshake (served, DECERR
// outside the region, SLVERR while not running, locked or malformed) and cut into
// per-line segments. Read and write segments go to ime_ctr_cache as line requests, one a
// cycle, once the hazard table shows no conflicting request on their line, and a stream
// whose head waits holds the segments behind it. Responses return in order per ID through
// the read reorder buffer and the write burst table. Once a drain starts, no further write
// line goes to the counter cache, and each line that has not gone yet is answered SLVERR.

module ime_axi_slv
  import ime_axi_slv_pkg::*;
#(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    parameter type host_req_t = ime_pkg::host512_req_t,
    parameter type host_rsp_t = ime_pkg::host512_rsp_t
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Host port
    input  host_req_t                                          host_req_i,
    output host_rsp_t                                          host_rsp_o,
    // Engine state
    input  ime_pkg::ctl_t                                      ctl_i,
    input  logic                                               running_i,
    input  logic                                               lock_i,
    input  logic                                               accept_i,
    input  logic                                               drain_i,
    output logic                                               writes_open_o,
    // Line requests to ime_ctr_cache
    output logic                                               line_req_valid_o,
    input  logic                                               line_req_ready_i,
    output ime_pkg::line_req_t                                 line_req_o,
    // Read-side lines from ime_line_dp
    input  logic                                               line_done_valid_i,
    output logic                                               line_done_ready_o,
    input  ime_pkg::line_done_t                                line_done_i,
    // Finished writes and refused lines from ime_line_dp
    input  logic                                               line_ack_valid_i,
    output logic                                               line_ack_ready_o,
    input  ime_pkg::line_ack_t                                 line_ack_i,
    // Write buffer reads from ime_line_dp
    input  logic                                               wbuf_req_valid_i,
    output logic                                               wbuf_req_ready_o,
    input  ime_pkg::wbuf_req_t                                 wbuf_req_i,
    output logic                                               wbuf_rsp_valid_o,
    output ime_pkg::wbuf_rsp_t                                 wbuf_rsp_o,
    // Write answers of the counter cache
    input  logic                                               write_answer_valid_i,
    input  logic                [      ime_pkg::SlotWidth-1:0] write_answer_slot_i,
    // Line locks of re-encryption
    input  logic                                               reenc_page_valid_i,
    input  logic                [  ime_pkg::BlockIdxWidth-1:0] reenc_page_i,
    input  logic                [   ime_pkg::LinesPerPage-1:0] reenc_held_i,
    input  logic                [ime_pkg::PageOffsetWidth-1:0] reenc_lock_line_i,
    output logic                                               reenc_lock_free_o
);

  localparam int unsigned DataWidth = Cfg.data_width;
  localparam int unsigned BusSizeLog2 = $clog2(DataWidth / 8);
  localparam int unsigned RdSlotWidth = $clog2(Cfg.rd_outstanding);
  localparam int unsigned WrSlotWidth = $clog2(Cfg.wr_outstanding);
  localparam int unsigned RdCountWidth = $clog2(Cfg.rd_outstanding + 1);

  // Bursts accepted ahead of their lines on each side, one of them in the splitter
  localparam int unsigned BurstsAhead = 4;

  // Ready rises on the first clock edge after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Address bits at or above the region size, shared by AR and AW
  logic [ime_pkg::HostAddrWidth-1:0] outside_mask;

  always_comb begin
    for (int unsigned b = 0; b < ime_pkg::HostAddrWidth; b++) begin
      outside_mask[b] = (b >= 32'(ctl_i.region_log2));
    end
  end

  // Outcome of an address phase
  function automatic ime_pkg::axi_resp_e decide(
      logic [ime_pkg::HostAddrWidth-1:0] addr, logic [7:0] len, logic [2:0] size, logic [1:0] burst,
      logic [ime_pkg::HostAddrWidth-1:0] region_outside, logic engine_running,
      logic engine_locked);
    logic outside;
    logic malformed;
    outside   = ((addr & region_outside) != '0);
    malformed = (32'(size) > BusSizeLog2) || (burst == 2'b11);
    if (burst == ime_pkg::AxiBurstWrap) begin
      malformed |= !(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15);
      malformed |= ((addr[5:0] & ~(6'h3f << size)) != '0);
    end
    if (outside) begin
      return ime_pkg::AxiDecerr;
    end else if (!engine_running || engine_locked || malformed) begin
      return ime_pkg::AxiSlverr;
    end
    return ime_pkg::AxiOkay;
  endfunction

  // Address intake
  burst_t ar_burst;
  burst_t aw_burst;
  logic ar_space;
  logic aw_space;
  logic ar_push;
  logic aw_push;

  ime_pkg::axi_resp_e ar_resp;
  ime_pkg::axi_resp_e aw_resp;

  assign ar_resp = decide(
      host_req_i.ar.addr,
      host_req_i.ar.len,
      host_req_i.ar.size,
      host_req_i.ar.burst,
      outside_mask,
      running_i,
      lock_i
  );
  assign aw_resp = decide(
      host_req_i.aw.addr,
      host_req_i.aw.len,
      host_req_i.aw.size,
      host_req_i.aw.burst,
      outside_mask,
      running_i,
      lock_i
  );

  assign ar_burst = '{
          id: host_req_i.ar.id,
          addr: host_req_i.ar.addr,
          len: host_req_i.ar.len,
          size: host_req_i.ar.size,
          burst: host_req_i.ar.burst,
          resp: ar_resp
      };

  assign aw_burst = '{
          id: host_req_i.aw.id,
          addr: host_req_i.aw.addr,
          len: host_req_i.aw.len,
          size: host_req_i.aw.size,
          burst: host_req_i.aw.burst,
          resp: aw_resp
      };

  assign host_rsp_o.ar_ready = active_q && accept_i && ar_space;
  assign host_rsp_o.aw_ready = active_q && accept_i && aw_space;
  assign ar_push = host_req_i.ar_valid && host_rsp_o.ar_ready;
  assign aw_push = host_req_i.aw_valid && host_rsp_o.aw_ready;

  logic [$clog2(BurstsAhead)-1:0] unused_ar_count;
  logic [$clog2(BurstsAhead)-1:0] unused_aw_count;
  logic ar_valid;
  logic ar_ready;
  burst_t ar_head;
  logic aw_valid;
  logic aw_ready;
  burst_t aw_head;

  ime_fifo #(
      .T    (burst_t),
      .Depth(BurstsAhead - 1)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_push),
      .in_ready_o (ar_space),
      .in_data_i  (ar_burst),
      .out_valid_o(ar_valid),
      .out_ready_i(ar_ready),
      .out_data_o (ar_head),
      .count_o    (unused_ar_count)
  );

  ime_fifo #(
      .T    (burst_t),
      .Depth(BurstsAhead - 1)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_push),
      .in_ready_o (aw_space),
      .in_data_i  (aw_burst),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_ready),
      .out_data_o (aw_head),
      .count_o    (unused_aw_count)
  );

  // Read segments, queued so the issue decision does not reach back into the splitter
  logic           split_valid;
  logic           split_ready;
  logic           queue_ready;
  segment_t       split_segment;
  logic           rd_valid;
  logic           rd_ready;
  segment_t       rd_segment;
  logic     [1:0] unused_rd_count;

  ime_axi_slv_split u_rd_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .burst_valid_i  (ar_valid),
      .burst_ready_o  (ar_ready),
      .burst_i        (ar_head),
      .segment_valid_o(split_valid),
      .segment_ready_i(split_ready),
      .segment_o      (split_segment)
  );

  // A read line counts against the limit from its split until the host takes its last R
  // beat, so a segment is split off only while the count is below the limit
  logic [RdCountWidth-1:0] rd_lines_q;
  logic                    rd_room;
  logic                    rd_split;
  logic                    rd_release;

  assign rd_room     = (rd_lines_q != RdCountWidth'(Cfg.rd_outstanding));
  assign split_ready = queue_ready && rd_room;
  assign rd_split    = split_valid && split_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_lines_q <= '0;
    end else begin
      rd_lines_q <= rd_lines_q + RdCountWidth'(rd_split) - RdCountWidth'(rd_release);
    end
  end

  ime_fifo #(
      .T    (segment_t),
      .Depth(2)
  ) u_rd_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (split_valid && rd_room),
      .in_ready_o (queue_ready),
      .in_data_i  (split_segment),
      .out_valid_o(rd_valid),
      .out_ready_i(rd_ready),
      .out_data_o (rd_segment),
      .count_o    (unused_rd_count)
  );

  // Routing of finished lines, both ports taken every cycle. The line data path never
  // offers a failed read-modify-write read beside a write slot finish, so the write
  // buffer and the write hazards see one finish a cycle.
  logic                   line_done;
  logic                   line_ack;
  logic                   rd_done;
  logic                   rd_refused;
  logic                   rmw_failed;
  logic                   ack_finish;
  logic                   wr_release;
  logic                   merge_taken;
  logic [WrSlotWidth-1:0] release_slot;

  assign line_done_ready_o = active_q;
  assign line_ack_ready_o = active_q;
  assign line_done = line_done_valid_i && line_done_ready_o;
  assign line_ack = line_ack_valid_i && line_ack_ready_o;
  assign merge_taken = line_done && (line_done_i.op == ime_pkg::LineRmwRead) &&
      (line_done_i.resp == ime_pkg::AxiOkay);
  assign rmw_failed = line_done && (line_done_i.op == ime_pkg::LineRmwRead) &&
      (line_done_i.resp != ime_pkg::AxiOkay);
  assign rd_done = line_done && (line_done_i.op == ime_pkg::LineRead);
  assign rd_refused = line_ack && (line_ack_i.op == ime_pkg::LineRead);
  assign ack_finish = line_ack && (line_ack_i.op != ime_pkg::LineRead);
  assign wr_release = rmw_failed || ack_finish;
  assign release_slot = rmw_failed ? WrSlotWidth'(line_done_i.slot) :
      WrSlotWidth'(line_ack_i.slot);

  // Read reorder buffer and R
  logic                   rd_free_valid;
  logic [RdSlotWidth-1:0] rd_free_slot;
  logic                   rd_alloc;

  ime_axi_slv_rob #(
      .Cfg(Cfg)
  ) u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_valid_o   (rd_free_valid),
      .free_slot_o    (rd_free_slot),
      .alloc_i        (rd_alloc),
      .alloc_segment_i(rd_segment),
      .done_i         (rd_done),
      .done_slot_i    (RdSlotWidth'(line_done_i.slot)),
      .done_resp_i    (line_done_i.resp),
      .done_data_i    (line_done_i.data),
      .refused_i      (rd_refused),
      .refused_slot_i (RdSlotWidth'(line_ack_i.slot)),
      .r_valid_o      (host_rsp_o.r_valid),
      .r_ready_i      (host_req_i.r_ready),
      .r_id_o         (host_rsp_o.r.id),
      .r_data_o       (host_rsp_o.r.data),
      .r_resp_o       (host_rsp_o.r.resp),
      .r_last_o       (host_rsp_o.r.last),
      .release_o      (rd_release)
  );

  assign host_rsp_o.r.user = '0;

  // Write buffer, W and B
  logic                                        wr_valid;
  logic                                        wr_ready;
  write_line_t                                 wr_line;
  logic                                        merged_valid;
  logic               [       WrSlotWidth-1:0] merged_slot;
  logic               [Cfg.wr_outstanding-1:0] merged_grant;
  logic                                        merged_take;
  logic                                        wbuf_open;

  // In a drain the line at the head of the write queue, then a merged read-modify-write,
  // is finished with SLVERR in a cycle without another write slot finish
  logic                                        drop_queued;
  logic                                        drop_merged;
  logic                                        slot_done;
  logic               [       WrSlotWidth-1:0] slot_done_slot;
  ime_pkg::axi_resp_e                          slot_done_resp;

  assign drop_queued = drain_i && wr_valid && !wr_release;
  assign drop_merged = drain_i && merged_valid && !wr_release && !drop_queued;
  assign slot_done   = wr_release || drop_queued || drop_merged;

  always_comb begin
    slot_done_slot = release_slot;
    slot_done_resp = rmw_failed ? line_done_i.resp : line_ack_i.resp;
    if (!wr_release) begin
      slot_done_slot = drop_queued ? WrSlotWidth'(wr_line.slot) : merged_slot;
      slot_done_resp = ime_pkg::AxiSlverr;
    end
  end

  ime_axi_slv_wbuf #(
      .Cfg(Cfg)
  ) u_wbuf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_q),
      .drain_i         (drain_i),
      .burst_valid_i   (aw_valid),
      .burst_ready_o   (aw_ready),
      .burst_i         (aw_head),
      .w_valid_i       (host_req_i.w_valid),
      .w_ready_o       (host_rsp_o.w_ready),
      .w_data_i        (host_req_i.w.data),
      .w_strb_i        (host_req_i.w.strb),
      .w_last_i        (host_req_i.w.last),
      .line_valid_o    (wr_valid),
      .line_ready_i    (wr_ready),
      .line_o          (wr_line),
      .merged_valid_o  (merged_valid),
      .merged_slot_o   (merged_slot),
      .merged_grant_o  (merged_grant),
      .merged_take_i   (merged_take),
      .done_i          (slot_done),
      .done_slot_i     (slot_done_slot),
      .done_resp_i     (slot_done_resp),
      .merge_valid_i   (merge_taken),
      .merge_slot_i    (WrSlotWidth'(line_done_i.slot)),
      .merge_data_i    (line_done_i.data),
      .wbuf_req_valid_i(wbuf_req_valid_i),
      .wbuf_req_ready_o(wbuf_req_ready_o),
      .wbuf_req_i      (wbuf_req_i),
      .wbuf_rsp_valid_o(wbuf_rsp_valid_o),
      .wbuf_rsp_o      (wbuf_rsp_o),
      .b_valid_o       (host_rsp_o.b_valid),
      .b_ready_i       (host_req_i.b_ready),
      .b_id_o          (host_rsp_o.b.id),
      .b_resp_o        (host_rsp_o.b.resp),
      .open_o          (wbuf_open)
  );

  // A drain ends only once every accepted write burst has had its B taken
  assign writes_open_o = aw_valid || wbuf_open;

  // Same-line hazards
  logic                             rd_conflict;
  logic                             wr_conflict;
  logic [ime_pkg::LineIdxWidth-1:0] wr_slot_line[Cfg.wr_outstanding];
  logic                             rd_issue;
  logic                             wr_issue;

  ime_axi_slv_hazard #(
      .Cfg(Cfg)
  ) u_hazard (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rd_line_i(rd_segment.line),
      .rd_conflict_o(rd_conflict),
      .wr_line_i(wr_line.line),
      .wr_conflict_o(wr_conflict),
      .rd_set_i(rd_issue),
      .rd_set_slot_i(rd_free_slot),
      .rd_clear_i(rd_done),
      .rd_clear_slot_i(RdSlotWidth'(line_done_i.slot)),
      .rd_refused_clear_i(rd_refused),
      .rd_refused_clear_slot_i(RdSlotWidth'(line_ack_i.slot)),
      .wr_set_i(wr_issue),
      .wr_set_slot_i(WrSlotWidth'(wr_line.slot)),
      .wr_clear_i(wr_release || drop_merged),
      .wr_clear_slot_i(wr_release ? release_slot : merged_slot),
      .wr_wait_set_i(line_req_valid_o && line_req_ready_i && (line_req_o.op == ime_pkg::LineWrite)),
      .wr_wait_set_slot_i(WrSlotWidth'(line_req_o.slot)),
      .wr_wait_clear_i(write_answer_valid_i),
      .wr_wait_clear_slot_i(WrSlotWidth'(write_answer_slot_i)),
      .reenc_page_valid_i(reenc_page_valid_i),
      .reenc_page_i(reenc_page_i),
      .reenc_held_i(reenc_held_i),
      .reenc_lock_line_i(reenc_lock_line_i),
      .reenc_lock_free_o(reenc_lock_free_o),
      .wr_slot_line_o(wr_slot_line)
  );

  // Answers name a write slot, so the top bits of the slot are zero
  logic unused_answer_slot;
  assign unused_answer_slot = ^write_answer_slot_i[ime_pkg::SlotWidth-1:WrSlotWidth];

  // Line of the merged slot, one OR tree a bit of its one-hot pick
  wire [ime_pkg::LineIdxWidth-1:0] merged_line;

  for (genvar b = 0; b < ime_pkg::LineIdxWidth; b++) begin : g_merged_line
    logic [Cfg.wr_outstanding-1:0] column;
    for (genvar s = 0; s < Cfg.wr_outstanding; s++) begin : g_slot
      assign column[s] = wr_slot_line[s][b];
    end
    assign merged_line[b] = |(merged_grant & column);
  end

  // Issue, one line request a cycle
  localparam int unsigned SourceMerged = 0;
  localparam int unsigned SourceWrite = 1;
  localparam int unsigned SourceRead = 2;
  localparam int unsigned Sources = 3;

  logic               [Sources-1:0] eligible;
  logic               [Sources-1:0] grant;
  logic                             grant_valid;
  logic                             out_space;
  logic                             issue;
  logic                             rd_error;
  ime_pkg::line_req_t               request;
  logic               [        1:0] unused_grant_index;
  logic               [        1:0] unused_line_req_count;
  logic                             unused_ctl;

  assign unused_ctl = ^{ctl_i.meta_base, ctl_i.stop_loss, ctl_i.idle_cycles};

  assign rd_error = (rd_segment.resp != ime_pkg::AxiOkay);

  assign eligible[SourceMerged] = merged_valid && !drain_i;
  assign eligible[SourceWrite] = wr_valid && !wr_conflict && !drain_i;
  assign eligible[SourceRead] = rd_valid && !rd_error && rd_free_valid && !rd_conflict;

  ime_rr_arb #(
      .N(Sources)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .ack_i    (issue),
      .gnt_o    (grant),
      .gnt_idx_o(unused_grant_index),
      .valid_o  (grant_valid)
  );

  assign issue = grant_valid && out_space;
  assign rd_issue = issue && grant[SourceRead];
  assign wr_issue = issue && grant[SourceWrite];
  assign merged_take = (issue && grant[SourceMerged]) || drop_merged;
  assign wr_ready = wr_issue || drop_queued;

  // Error segments need a slot for ordering but no line request
  assign rd_alloc = rd_issue || (rd_valid && rd_error && rd_free_valid);
  assign rd_ready = rd_alloc;

  always_comb begin
    if (grant[SourceMerged]) begin
      request = '{
          op: ime_pkg::LineWrite,
          slot: ime_pkg::SlotWidth'(merged_slot),
          line: merged_line
      };
    end else if (grant[SourceWrite]) begin
      request = '{
          op: wr_line.partial ? ime_pkg::LineRmwRead : ime_pkg::LineWrite,
          slot: wr_line.slot,
          line: wr_line.line
      };
    end else begin
      request = '{
          op: ime_pkg::LineRead,
          slot: ime_pkg::SlotWidth'(rd_free_slot),
          line: rd_segment.line
      };
    end
  end

  ime_fifo #(
      .T    (ime_pkg::line_req_t),
      .Depth(2)
  ) u_line_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (issue),
      .in_ready_o (out_space),
      .in_data_i  (request),
      .out_valid_o(line_req_valid_o),
      .out_ready_i(line_req_ready_i),
      .out_data_o (line_req_o),
      .count_o    (unused_line_req_count)
  );

`ifndef SYNTHESIS
  initial begin
    assert ($bits(host_req_i.w.data) == DataWidth)
    else $fatal(1, "host data width differs from Cfg.data_width");
    assert (ime_pkg::LineBytes % (DataWidth / 8) == 0)
    else $fatal(1, "a line must be a whole number of beats");
  end

  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   host_req_i.ar_valid && !host_rsp_o.ar_ready |=> host_req_i.ar_valid)
  else $error("host dropped ARVALID before ARREADY");

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   host_req_i.aw_valid && !host_rsp_o.aw_ready |=> host_req_i.aw_valid)
  else $error("host dropped AWVALID before AWREADY");

  line_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_req_valid_o && !line_req_ready_i |=> line_req_valid_o && $stable(
      line_req_o
  ))
  else $error("line request changed while stalled");

  no_accept_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !accept_i |-> !host_rsp_o.ar_ready && !host_rsp_o.aw_ready)
  else $error("address accepted while accept_i is low");

  line_done_slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_done |-> (line_done_i.op == ime_pkg::LineRead) ?
                   (32'(line_done_i.slot) < Cfg.rd_outstanding) :
                   (32'(line_done_i.slot) < Cfg.wr_outstanding))
  else $error("line_done slot out of range");

  line_ack_slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_ack |-> (line_ack_i.op == ime_pkg::LineRead) ?
                   (32'(line_ack_i.slot) < Cfg.rd_outstanding) :
                   (32'(line_ack_i.slot) < Cfg.wr_outstanding))
  else $error("line_ack slot out of range");

  read_side_only_on_line_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_done_valid_i |-> line_done_i.op != ime_pkg::LineWrite)
  else $error("write completion on the read-side port");

  one_write_finish_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rmw_failed && ack_finish))
  else $error("failed read-modify-write read and write slot finish in one cycle");

  two_read_finishes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_done && rd_refused |-> line_done_i.slot != line_ack_i.slot)
  else $error("one read slot finished on both ports");

  one_line_request_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant & {Sources{issue}}))
  else $error("two line requests in one cycle");

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   host_req_i.w_valid && !host_rsp_o.w_ready |=> host_req_i.w_valid)
  else $error("host dropped WVALID before WREADY");

  wbuf_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbuf_req_valid_i && !wbuf_req_ready_o |=> wbuf_req_valid_i && $stable(
      wbuf_req_i
  ))
  else $error("write buffer request changed while stalled");

  no_write_line_in_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && drain_i |-> grant[SourceRead])
  else $error("write line handed to the counter cache in a drain");

  one_slot_finish_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {wr_release, drop_queued, drop_merged}
  ))
  else $error("two write slots finished in one cycle");

  write_port_idle_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !writes_open_o |-> !host_rsp_o.w_ready && !host_rsp_o.b_valid)
  else $error("W or B offered with no write burst open");

  read_count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(rd_lines_q) <= Cfg.rd_outstanding) && !(rd_release && (rd_lines_q == '0)))
  else $error("read line count out of range");

  queued_read_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid |-> rd_free_valid)
  else $error("read segment split off with no read slot left");

  read_slot_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_alloc |-> rd_free_valid && !(rd_issue && rd_error))
  else $error("read slot taken without a free one, or an error segment issued");
`endif

endmodule
