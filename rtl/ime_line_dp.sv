// Counter-mode line data path
//
// Lines arrive with their counter from the counter cache and go to the read side (reads
// and the read half of a read-modify-write) or to the write side. A read of a line that
// re-encryption has already moved takes (major+1, 0) in place of the counter it was given.
// Both sides number their per-slot state jointly, read slots first and write slots after
// them. Read-side lines leave through one registered output to the host slave, one a
// cycle, and finished writes and refused lines through another, so reads do not wait for
// writes or refusals unless two failed lines meet.

module ime_line_dp #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    parameter type line_ctr_t = ime_pkg::line_ctr_t,
    parameter type line_done_t = ime_pkg::line_done_t,
    parameter type line_ack_t = ime_pkg::line_ack_t,
    parameter type aes_req_t = ime_pkg::aes_req_t,
    parameter type aes_rsp_t = ime_pkg::aes_rsp_t,
    parameter type rd_req_t = ime_pkg::data_rd_req_t,
    parameter type rd_rsp_t = ime_pkg::data_rd_rsp_t,
    parameter type wr_req_t = ime_pkg::data_wr_req_t,
    parameter type wr_rsp_t = ime_pkg::data_wr_rsp_t,
    parameter type wbuf_req_t = ime_pkg::wbuf_req_t,
    parameter type wbuf_rsp_t = ime_pkg::wbuf_rsp_t,
    parameter type ghash_req_t = ime_pkg::ghash_req_t,
    parameter type ghash_rsp_t = ime_pkg::ghash_rsp_t,
    parameter type fault_t = ime_pkg::fault_t,
    localparam int unsigned Pipes = Cfg.aes_pipes
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Counters from the counter cache
    input  logic                                    line_ctr_valid_i,
    output logic                                    line_ctr_ready_o,
    input  line_ctr_t                               line_ctr_i,
    // Lines of the page under re-encryption that are stored under the next major
    input  logic                                    moved_valid_i,
    input  logic       [ime_pkg::BlockIdxWidth-1:0] moved_page_i,
    input  logic       [   ime_pkg::MajorWidth-1:0] moved_major_i,
    input  logic       [ ime_pkg::LinesPerPage-1:0] moved_i,
    // Read pads from ime_aes
    output logic                                    rd_pad_req_valid_o,
    input  logic                                    rd_pad_req_ready_i,
    output aes_req_t                                rd_pad_req_o,
    input  logic       [                 Pipes-1:0] rd_pad_rsp_valid_i,
    input  aes_rsp_t   [                 Pipes-1:0] rd_pad_rsp_i,
    // Write pads from ime_aes
    output logic                                    wr_pad_req_valid_o,
    input  logic                                    wr_pad_req_ready_i,
    output aes_req_t                                wr_pad_req_o,
    input  logic       [                 Pipes-1:0] wr_pad_rsp_valid_i,
    input  aes_rsp_t   [                 Pipes-1:0] wr_pad_rsp_i,
    // Data lines to and from ime_mem_mst
    output logic                                    data_rd_req_valid_o,
    input  logic                                    data_rd_req_ready_i,
    output rd_req_t                                 data_rd_req_o,
    input  logic                                    data_rd_rsp_valid_i,
    input  rd_rsp_t                                 data_rd_rsp_i,
    output logic                                    data_wr_req_valid_o,
    input  logic                                    data_wr_req_ready_i,
    output wr_req_t                                 data_wr_req_o,
    input  logic                                    data_wr_rsp_valid_i,
    input  wr_rsp_t                                 data_wr_rsp_i,
    // Write data from ime_axi_slv
    output logic                                    wbuf_req_valid_o,
    input  logic                                    wbuf_req_ready_i,
    output wbuf_req_t                               wbuf_req_o,
    input  logic                                    wbuf_rsp_valid_i,
    input  wbuf_rsp_t                               wbuf_rsp_i,
    // GHASH read answers and write port
    input  logic                                    ghash_rd_rsp_valid_i,
    input  ghash_rsp_t                              ghash_rd_rsp_i,
    output logic                                    ghash_wr_req_valid_o,
    input  logic                                    ghash_wr_req_ready_i,
    output ghash_req_t                              ghash_wr_req_o,
    input  logic                                    ghash_wr_rsp_valid_i,
    input  ghash_rsp_t                              ghash_wr_rsp_i,
    // Read-side lines to ime_axi_slv
    output logic                                    line_done_valid_o,
    input  logic                                    line_done_ready_i,
    output line_done_t                              line_done_o,
    // Finished writes and refused lines to ime_axi_slv
    output logic                                    line_ack_valid_o,
    input  logic                                    line_ack_ready_i,
    output line_ack_t                               line_ack_o,
    // Data faults, FaultNone when there is none
    output fault_t                                  fault_o
);

  import ime_pkg::*;

  localparam int unsigned RdSlots = Cfg.rd_outstanding;
  localparam int unsigned WrSlots = Cfg.wr_outstanding;
  localparam int unsigned Slots = RdSlots + WrSlots;
  localparam int unsigned SlotIdxWidth = $clog2(Slots);
  localparam int unsigned WrSlotIdxWidth = $clog2(WrSlots);

  // Lines at or above the largest region never get here, so the top bits are not kept
  localparam int unsigned KeptWidth = Cfg.region_log2_max - $clog2(LineBytes);

  typedef logic [SlotIdxWidth-1:0] slot_t;
  typedef logic [WrSlotIdxWidth-1:0] wr_slot_t;

  typedef struct packed {
    line_op_e             op;
    logic [SlotWidth-1:0] slot;
  } refused_t;

  // Dispatch, nothing is taken before the first cycle after reset
  logic      running_q;
  logic      ctr_valid;
  line_ctr_t ctr;
  iv_t       ctr_iv;
  slot_t     ctr_slot;
  logic      ctr_write;
  logic      rd_accept_ready;
  logic      wr_accept_ready;
  logic      refused_ready;
  logic      ctr_accept;
  logic      ctr_moved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign ctr_valid = line_ctr_valid_i && running_q;
  assign ctr = line_ctr_i;
  assign ctr_write = (ctr.op == LineWrite);
  assign ctr_slot = (ctr.op == LineRead) ? slot_t'(ctr.slot) : slot_t'(RdSlots) + slot_t'(ctr.slot);
  // The counter cache answers from the old block until the page is committed, so only an
  // answer that still carries the old major is moved
  assign ctr_moved = moved_valid_i && !ctr_write && (ctr.major == moved_major_i) &&
                     (ctr.line[LineIdxWidth-1:PageOffsetWidth] == moved_page_i) &&
                     moved_i[ctr.line[PageOffsetWidth-1:0]];

  always_comb begin
    ctr_iv = '{line: ctr.line, major: ctr.major, minor: ctr.minor};
    if (ctr_moved) begin
      ctr_iv.major = moved_major_i + 1'b1;
      ctr_iv.minor = '0;
    end
  end
  assign ctr_accept = line_ctr_valid_i && line_ctr_ready_o;

  assign line_ctr_ready_o = running_q && (ctr.refused ? refused_ready :
      ctr_write ? wr_accept_ready : rd_accept_ready);

  // Read side
  logic                        rd_result_valid;
  logic                        rd_result_ready;
  slot_t                       rd_result_slot;
  fault_kind_e                 rd_result_kind;
  logic        [LineWidth-1:0] rd_result_data;

  ime_line_dp_rd #(
      .Cfg        (Cfg),
      .aes_req_t  (aes_req_t),
      .aes_rsp_t  (aes_rsp_t),
      .rd_req_t   (rd_req_t),
      .rd_rsp_t   (rd_rsp_t),
      .ghash_rsp_t(ghash_rsp_t)
  ) u_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .accept_valid_i   (ctr_valid && !ctr.refused && !ctr_write),
      .accept_ready_o   (rd_accept_ready),
      .accept_slot_i    (ctr_slot),
      .accept_iv_i      (ctr_iv),
      .pad_req_valid_o  (rd_pad_req_valid_o),
      .pad_req_ready_i  (rd_pad_req_ready_i),
      .pad_req_o        (rd_pad_req_o),
      .pad_rsp_valid_i  (rd_pad_rsp_valid_i),
      .pad_rsp_i        (rd_pad_rsp_i),
      .data_req_valid_o (data_rd_req_valid_o),
      .data_req_ready_i (data_rd_req_ready_i),
      .data_req_o       (data_rd_req_o),
      .data_rsp_valid_i (data_rd_rsp_valid_i),
      .data_rsp_i       (data_rd_rsp_i),
      .ghash_rsp_valid_i(ghash_rd_rsp_valid_i),
      .ghash_rsp_i      (ghash_rd_rsp_i),
      .result_valid_o   (rd_result_valid),
      .result_ready_i   (rd_result_ready),
      .result_slot_o    (rd_result_slot),
      .result_kind_o    (rd_result_kind),
      .result_data_o    (rd_result_data)
  );

  // Write side
  logic     wr_done_valid;
  logic     wr_done_ready;
  wr_slot_t wr_done_slot;
  logic     wr_done_error;

  ime_line_dp_wr_rows #(
      .Cfg        (Cfg),
      .aes_req_t  (aes_req_t),
      .aes_rsp_t  (aes_rsp_t),
      .wbuf_req_t (wbuf_req_t),
      .wbuf_rsp_t (wbuf_rsp_t),
      .ghash_req_t(ghash_req_t),
      .ghash_rsp_t(ghash_rsp_t),
      .wr_req_t   (wr_req_t),
      .wr_rsp_t   (wr_rsp_t)
  ) u_wr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .accept_valid_i   (ctr_valid && !ctr.refused && ctr_write),
      .accept_ready_o   (wr_accept_ready),
      .accept_slot_i    (wr_slot_t'(ctr.slot)),
      .accept_iv_i      (ctr_iv),
      .pad_req_valid_o  (wr_pad_req_valid_o),
      .pad_req_ready_i  (wr_pad_req_ready_i),
      .pad_req_o        (wr_pad_req_o),
      .pad_rsp_valid_i  (wr_pad_rsp_valid_i),
      .pad_rsp_i        (wr_pad_rsp_i),
      .wbuf_req_valid_o (wbuf_req_valid_o),
      .wbuf_req_ready_i (wbuf_req_ready_i),
      .wbuf_req_o       (wbuf_req_o),
      .wbuf_rsp_valid_i (wbuf_rsp_valid_i),
      .wbuf_rsp_i       (wbuf_rsp_i),
      .ghash_req_valid_o(ghash_wr_req_valid_o),
      .ghash_req_ready_i(ghash_wr_req_ready_i),
      .ghash_req_o      (ghash_wr_req_o),
      .ghash_rsp_valid_i(ghash_wr_rsp_valid_i),
      .ghash_rsp_i      (ghash_wr_rsp_i),
      .data_req_valid_o (data_wr_req_valid_o),
      .data_req_ready_i (data_wr_req_ready_i),
      .data_req_o       (data_wr_req_o),
      .data_rsp_valid_i (data_wr_rsp_valid_i),
      .data_rsp_i       (data_wr_rsp_i),
      .done_valid_o     (wr_done_valid),
      .done_ready_i     (wr_done_ready),
      .done_slot_o      (wr_done_slot),
      .done_error_o     (wr_done_error)
  );

  // Refused lines skip both sides
  refused_t refused_in;
  refused_t refused_head;
  logic     refused_valid;
  logic     refused_take;

  assign refused_in.op   = ctr.op;
  assign refused_in.slot = ctr.slot;

  logic [1:0] unused_refused_count;

  ime_fifo #(
      .T    (refused_t),
      .Depth(2)
  ) u_refused_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ctr_valid && ctr.refused),
      .in_ready_o (refused_ready),
      .in_data_i  (refused_in),
      .out_valid_o(refused_valid),
      .out_ready_i(refused_take),
      .out_data_o (refused_head),
      .count_o    (unused_refused_count)
  );

  // Read-side output, one line a cycle
  logic       rd_load;
  logic       rd_take;
  logic       rd_fault;
  logic       rd_rmw;
  logic       read_yield;
  logic       done_valid_q;
  line_done_t done_q;
  line_done_t done_next;

  assign rd_load         = !done_valid_q || line_done_ready_i;
  assign rd_fault        = (rd_result_kind != FaultNone);
  assign rd_rmw          = (32'(rd_result_slot) >= RdSlots);
  assign rd_take         = rd_load && rd_result_valid && !read_yield;
  assign rd_result_ready = rd_take;

  // A line that failed its check carries the poison pattern, so each data bit is one
  // gate ahead of its flop
  always_comb begin
    done_next      = '0;
    done_next.op   = rd_rmw ? LineRmwRead : LineRead;
    done_next.slot = rd_rmw ? SlotWidth'(rd_result_slot - slot_t'(RdSlots)) :
        SlotWidth'(rd_result_slot);
    done_next.resp = rd_fault ? AxiSlverr : AxiOkay;
    done_next.data = rd_fault ? PoisonLine : rd_result_data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else if (rd_load) begin
      done_valid_q <= rd_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take) done_q <= done_next;
  end

  assign line_done_valid_o = done_valid_q;
  assign line_done_o       = done_q;

  // Write and refusal output
  logic            ack_load;
  logic      [1:0] ack_req;
  logic      [1:0] ack_gnt;
  logic            ack_pending;
  logic            ack_take;
  logic            ack_write;
  logic            ack_fault;
  logic            ack_finishes_write;
  logic            unused_ack_idx;
  logic            clash;
  logic            yielded_q;
  logic            ack_valid_q;
  line_ack_t       ack_q;
  line_ack_t       ack_next;

  assign ack_load = !ack_valid_q || line_ack_ready_i;
  assign ack_req  = {refused_valid, wr_done_valid};

  ime_rr_arb #(
      .N(2)
  ) u_ack_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ack_req),
      .ack_i    (ack_take),
      .gnt_o    (ack_gnt),
      .gnt_idx_o(unused_ack_idx),
      .valid_o  (ack_pending)
  );

  assign ack_write          = ack_gnt[0];
  assign ack_fault          = ack_write && wr_done_error;
  assign ack_finishes_write = ack_write || (refused_head.op != LineRead);

  // The host slave takes both outputs every cycle but only one fault and one write slot
  // finish a cycle. A failed read-side line and a failed write, or a failed
  // read-modify-write read and any finish of a write slot, therefore never load together.
  // The write side gives way first and the read side in the next cycle, so neither waits
  // more than one cycle for the other.
  assign clash = rd_load && ack_load && rd_result_valid && ack_pending && rd_fault &&
      (ack_fault || (rd_rmw && ack_finishes_write));
  assign read_yield = clash && yielded_q;
  assign ack_take = ack_load && ack_pending && !(clash && !yielded_q);
  assign wr_done_ready = ack_take && ack_write;
  assign refused_take = ack_take && ack_gnt[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      yielded_q <= 1'b0;
    end else begin
      yielded_q <= clash && !yielded_q;
    end
  end

  always_comb begin
    if (ack_write) begin
      ack_next.op   = LineWrite;
      ack_next.slot = SlotWidth'(wr_done_slot);
      ack_next.resp = wr_done_error ? AxiSlverr : AxiOkay;
    end else begin
      ack_next.op   = refused_head.op;
      ack_next.slot = refused_head.slot;
      ack_next.resp = AxiSlverr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
    end else if (ack_load) begin
      ack_valid_q <= ack_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ack_take) ack_q <= ack_next;
  end

  assign line_ack_valid_o = ack_valid_q;
  assign line_ack_o       = ack_q;

  // A fault is reported once, in the cycle after its line is first offered. The index RAM
  // is read from registered enable and slot, so the kind waits a cycle for it.
  logic                        fault_load;
  logic                        fault_read_q;
  slot_t                       fault_slot_q;
  fault_kind_e                 fault_kind_q;
  fault_kind_e                 fault_out_q;
  logic        [KeptWidth-1:0] fault_line;

  assign fault_load = (rd_take && rd_fault) || (ack_take && ack_fault);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_read_q <= 1'b0;
      fault_slot_q <= '0;
      fault_kind_q <= FaultNone;
      fault_out_q  <= FaultNone;
    end else begin
      fault_read_q <= fault_load;
      if (fault_load) begin
        fault_slot_q <= (rd_take && rd_fault) ? rd_result_slot :
            slot_t'(RdSlots) + slot_t'(wr_done_slot);
      end
      if (!fault_load) begin
        fault_kind_q <= FaultNone;
      end else if (rd_take && rd_fault) begin
        fault_kind_q <= rd_result_kind;
      end else begin
        fault_kind_q <= FaultMemError;
      end
      fault_out_q <= fault_kind_q;
    end
  end

  // Line index of every accepted line, written a cycle late from registers. A line is
  // offered long after its counter arrives, so the read never meets the write.
  logic                  line_write_q;
  slot_t                 line_slot_q;
  logic  [KeptWidth-1:0] line_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_write_q <= 1'b0;
    end else begin
      line_write_q <= ctr_accept && !ctr.refused;
    end
  end

  always_ff @(posedge clk_i) begin
    line_slot_q  <= ctr_slot;
    line_index_q <= ctr.line[KeptWidth-1:0];
  end

  ime_ram_1r1w #(
      .Depth(Slots),
      .Width(KeptWidth)
  ) u_line_ram (
      .clk_i  (clk_i),
      .we_i   (line_write_q),
      .waddr_i(line_slot_q),
      .wdata_i(line_index_q),
      .re_i   (fault_read_q),
      .raddr_i(fault_slot_q),
      .rdata_o(fault_line)
  );

  always_comb begin
    fault_o       = '0;
    fault_o.kind  = fault_out_q;
    fault_o.level = '0;
    fault_o.index = LineIdxWidth'(fault_line);
  end

`ifndef SYNTHESIS
  logic  [Slots-1:0] live_q;
  slot_t             done_slot_joint;
  slot_t             ack_slot_joint;

  assign done_slot_joint = (done_q.op == LineRead) ? slot_t'(done_q.slot) :
      slot_t'(RdSlots) + slot_t'(done_q.slot);
  assign ack_slot_joint = (ack_q.op == LineRead) ? slot_t'(ack_q.slot) :
      slot_t'(RdSlots) + slot_t'(ack_q.slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      if (ctr_accept) live_q[ctr_slot] <= 1'b1;
      if (line_done_valid_o && line_done_ready_i) live_q[done_slot_joint] <= 1'b0;
      if (line_ack_valid_o && line_ack_ready_i) live_q[ack_slot_joint] <= 1'b0;
    end
  end

  line_ctr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_ctr_valid_i && !line_ctr_ready_o |=>
                   line_ctr_valid_i && $stable(
      line_ctr_i
  ))
  else $error("ime_line_dp counter input changed while stalled");

  line_done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_done_valid_o && !line_done_ready_i |=>
                   line_done_valid_o && $stable(
      line_done_o
  ))
  else $error("ime_line_dp completion changed while stalled");

  line_ack_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_ack_valid_o && !line_ack_ready_i |=>
                   line_ack_valid_o && $stable(
      line_ack_o
  ))
  else $error("ime_line_dp write or refusal changed while stalled");

  no_clash_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(rd_take && rd_fault && ack_take && (ack_fault || (rd_rmw && ack_finishes_write))))
  else $error("ime_line_dp two failed lines or two write slot finishes loaded together");

  op_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_ctr_valid_i |-> ctr.op inside {LineRead, LineWrite, LineRmwRead})
  else $error("ime_line_dp unknown line op");

  slot_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_ctr_valid_i |-> 32'(ctr.slot) < ((ctr.op == LineRead) ? RdSlots : WrSlots))
  else $error("ime_line_dp slot out of range");

  line_in_region :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_ctr_valid_i && !ctr.refused |-> (ctr.line >> KeptWidth) == '0)
  else $error("ime_line_dp line beyond the largest region");

  line_written_before_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fault_read_q && line_write_q |-> line_slot_q != fault_slot_q)
  else $error("ime_line_dp fault line read in the cycle its index is written");

  slot_not_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctr_accept |-> !live_q[ctr_slot])
  else $error("ime_line_dp slot reused while live");

  done_for_live_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_done_valid_o |-> live_q[done_slot_joint])
  else $error("ime_line_dp completion for a slot that is not live");

  ack_for_live_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_ack_valid_o |-> live_q[ack_slot_joint] &&
                   !(line_done_valid_o && done_slot_joint == ack_slot_joint))
  else $error("ime_line_dp write or refusal for a slot that is not live");
`endif

endmodule
