// ime_axi_slv at the formal size with the host port free but for handshake stability, and
// the counter cache and line data path replaced by free inputs that answer only what is
// outstanding: one write answer for each LineWrite, and one finished line for each request
// of a slot, a write's only after its answer. Reads and partial lines' reads finish on
// line_done, writes and refusals on line_ack, and the two never carry a failed partial line's
// read and a write slot finish together. A finished line is held until it is taken, and no
// INCR burst crosses a 4 KiB boundary.

module fv_axi_slv_once
  import ime_pkg::*;
#(
    localparam ime_cfg_t Cfg = CfgFormal,
    localparam int unsigned WrSlots = Cfg.wr_outstanding,
    localparam int unsigned RdSlots = Cfg.rd_outstanding
) (
    input logic                     clk_i,
    input logic                     aw_valid_i,
    input logic [HostAddrWidth-1:0] aw_addr_i,
    input logic [              7:0] aw_len_i,
    input logic [              2:0] aw_size_i,
    input logic [              1:0] aw_burst_i,
    input logic                     w_valid_i,
    input logic [             15:0] w_strb_i,
    input logic                     w_last_i,
    input logic                     b_ready_i,
    input logic                     ar_valid_i,
    input logic [HostAddrWidth-1:0] ar_addr_i,
    input logic [              7:0] ar_len_i,
    input logic [              2:0] ar_size_i,
    input logic [              1:0] ar_burst_i,
    input logic                     r_ready_i,
    input logic [              5:0] region_log2_i,
    input logic                     running_i,
    input logic                     lock_i,
    input logic                     accept_i,
    input logic                     drain_i,
    input logic                     line_req_ready_i,
    input logic                     line_done_valid_i,
    input line_op_e                 line_done_op_i,
    input logic                     line_done_slot_i,
    input logic                     line_done_okay_i,
    input logic                     line_ack_valid_i,
    input line_op_e                 line_ack_op_i,
    input logic                     line_ack_slot_i,
    input logic                     line_ack_okay_i,
    input logic                     wbuf_req_valid_i,
    input logic                     wbuf_req_slot_i,
    input logic                     write_answer_valid_i,
    input logic                     write_answer_slot_i
);

  logic rst_ni;

  ime_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  // Host port, data is zero because no property reads it
  host128_req_t host_req;
  host128_rsp_t host_rsp;

  always_comb begin
    host_req          = '0;
    host_req.aw_valid = aw_valid_i;
    host_req.aw.addr  = aw_addr_i;
    host_req.aw.len   = aw_len_i;
    host_req.aw.size  = aw_size_i;
    host_req.aw.burst = axi_burst_e'(aw_burst_i);
    host_req.w_valid  = w_valid_i;
    host_req.w.strb   = w_strb_i;
    host_req.w.last   = w_last_i;
    host_req.b_ready  = b_ready_i;
    host_req.ar_valid = ar_valid_i;
    host_req.ar.addr  = ar_addr_i;
    host_req.ar.len   = ar_len_i;
    host_req.ar.size  = ar_size_i;
    host_req.ar.burst = axi_burst_e'(ar_burst_i);
    host_req.r_ready  = r_ready_i;
  end

  ctl_t ctl;

  always_comb begin
    ctl             = '0;
    ctl.region_log2 = region_log2_i;
  end

  logic       writes_open;
  logic       line_req_valid;
  line_req_t  line_req;
  logic       line_done_ready;
  line_done_t line_done;
  logic       line_ack_ready;
  line_ack_t  line_ack;
  logic       wbuf_req_ready;
  logic       wbuf_rsp_valid;
  wbuf_rsp_t  wbuf_rsp;
  wbuf_req_t  wbuf_req;
  logic       reenc_lock_free;

  always_comb begin
    line_done      = '0;
    line_done.op   = line_done_op_i;
    line_done.slot = SlotWidth'(line_done_slot_i);
    line_done.resp = line_done_okay_i ? AxiOkay : AxiSlverr;
    line_ack.op    = line_ack_op_i;
    line_ack.slot  = SlotWidth'(line_ack_slot_i);
    line_ack.resp  = line_ack_okay_i ? AxiOkay : AxiSlverr;
    wbuf_req       = '{slot: SlotWidth'(wbuf_req_slot_i)};
  end

  ime_axi_slv #(
      .Cfg       (Cfg),
      .host_req_t(host128_req_t),
      .host_rsp_t(host128_rsp_t)
  ) u_slv (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .host_req_i          (host_req),
      .host_rsp_o          (host_rsp),
      .ctl_i               (ctl),
      .running_i           (running_i),
      .lock_i              (lock_i),
      .accept_i            (accept_i),
      .drain_i             (drain_i),
      .writes_open_o       (writes_open),
      .line_req_valid_o    (line_req_valid),
      .line_req_ready_i    (line_req_ready_i),
      .line_req_o          (line_req),
      .line_done_valid_i   (line_done_valid_i),
      .line_done_ready_o   (line_done_ready),
      .line_done_i         (line_done),
      .line_ack_valid_i    (line_ack_valid_i),
      .line_ack_ready_o    (line_ack_ready),
      .line_ack_i          (line_ack),
      .wbuf_req_valid_i    (wbuf_req_valid_i),
      .wbuf_req_ready_o    (wbuf_req_ready),
      .wbuf_req_i          (wbuf_req),
      .wbuf_rsp_valid_o    (wbuf_rsp_valid),
      .wbuf_rsp_o          (wbuf_rsp),
      .write_answer_valid_i(write_answer_valid_i),
      .write_answer_slot_i (SlotWidth'(write_answer_slot_i)),
      .reenc_page_valid_i  (1'b0),
      .reenc_page_i        ('0),
      .reenc_held_i        ('0),
      .reenc_lock_line_i   ('0),
      .reenc_lock_free_o   (reenc_lock_free)
  );

  // Requests outstanding at the counter cache and the line data path, by slot
  logic [WrSlots-1:0] rmw_open;
  logic [WrSlots-1:0] write_open;
  logic [WrSlots-1:0] answered;
  logic [RdSlots-1:0] read_open;
  logic               req_take;
  logic               done_take;
  logic               ack_take;

  assign req_take  = line_req_valid && line_req_ready_i;
  assign done_take = line_done_valid_i && line_done_ready;
  assign ack_take  = line_ack_valid_i && line_ack_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_open   <= '0;
      write_open <= '0;
      answered   <= '0;
      read_open  <= '0;
    end else begin
      if (write_answer_valid_i) begin
        write_open[write_answer_slot_i] <= 1'b0;
        answered[write_answer_slot_i]   <= 1'b1;
      end
      if (done_take) begin
        case (line_done_op_i)
          LineRead:    read_open[line_done_slot_i] <= 1'b0;
          LineRmwRead: rmw_open[line_done_slot_i] <= 1'b0;
          default:     answered[line_done_slot_i] <= 1'b0;
        endcase
      end
      if (ack_take) begin
        case (line_ack_op_i)
          LineRead:    read_open[line_ack_slot_i] <= 1'b0;
          LineRmwRead: rmw_open[line_ack_slot_i] <= 1'b0;
          default:     answered[line_ack_slot_i] <= 1'b0;
        endcase
      end
      if (req_take) begin
        case (line_req.op)
          LineRead:    read_open[line_req.slot[0]] <= 1'b1;
          LineRmwRead: rmw_open[line_req.slot[0]] <= 1'b1;
          default:     write_open[line_req.slot[0]] <= 1'b1;
        endcase
      end
    end
  end

  // Held address and data phases, settings that hold once set
  logic              aw_held;
  logic              ar_held;
  logic              w_held;
  logic              done_held;
  line_done_t        done_q;
  logic              ack_held;
  line_ack_t         ack_q;
  logic              wbuf_held;
  logic              wbuf_slot_q;
  host128_req_t      host_req_q;
  logic        [5:0] region_q;
  logic              drain_q;
  logic              started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held    <= 1'b0;
      ar_held    <= 1'b0;
      w_held     <= 1'b0;
      done_held  <= 1'b0;
      done_q     <= '0;
      ack_held   <= 1'b0;
      ack_q      <= '0;
      wbuf_held  <= 1'b0;
      wbuf_slot_q <= 1'b0;
      host_req_q <= '0;
      region_q   <= '0;
      drain_q    <= 1'b0;
      started_q  <= 1'b0;
    end else begin
      aw_held    <= aw_valid_i && !host_rsp.aw_ready;
      ar_held    <= ar_valid_i && !host_rsp.ar_ready;
      w_held     <= w_valid_i && !host_rsp.w_ready;
      done_held  <= line_done_valid_i && !line_done_ready;
      done_q     <= line_done;
      ack_held   <= line_ack_valid_i && !line_ack_ready;
      ack_q      <= line_ack;
      wbuf_held  <= wbuf_req_valid_i && !wbuf_req_ready;
      wbuf_slot_q <= wbuf_req_slot_i;
      host_req_q <= host_req;
      region_q   <= region_log2_i;
      drain_q    <= drain_i;
      started_q  <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!aw_held || (aw_valid_i && host_req.aw == host_req_q.aw));
      assume (!ar_held || (ar_valid_i && host_req.ar == host_req_q.ar));
      assume (!w_held || (w_valid_i && host_req.w == host_req_q.w));
      assume (!done_held || (line_done_valid_i && line_done == done_q));
      assume (!ack_held || (line_ack_valid_i && line_ack == ack_q));
      assume (!wbuf_held || (wbuf_req_valid_i && wbuf_req_slot_i == wbuf_slot_q));
      assume (!aw_valid_i || aw_burst_i != AxiBurstIncr ||
              ((HostAddrWidth'(aw_addr_i[11:0]) +
                (HostAddrWidth'({aw_len_i} + 9'd1) << aw_size_i) - HostAddrWidth'(1'b1)) >> 12) ==
              '0);
      assume (region_log2_i <= 6'(Cfg.region_log2_max));
      assume (!started_q || region_log2_i == region_q);
      assume (!drain_q || drain_i);
      assume (!write_answer_valid_i || write_open[write_answer_slot_i]);
      assume (!write_answer_valid_i || !req_take || line_req.op != LineWrite ||
              line_req.slot[0] != write_answer_slot_i);
      assume (!line_done_valid_i ||
              (line_done_op_i == LineRead && read_open[line_done_slot_i]) ||
              (line_done_op_i == LineRmwRead && rmw_open[line_done_slot_i]));
      assume (!line_ack_valid_i ||
              (line_ack_op_i == LineRead && read_open[line_ack_slot_i] && !line_ack_okay_i) ||
              (line_ack_op_i == LineRmwRead && rmw_open[line_ack_slot_i] && !line_ack_okay_i) ||
              (line_ack_op_i == LineWrite && answered[line_ack_slot_i]));
      assume (!line_done_valid_i || !line_ack_valid_i ||
              ((line_done_op_i == LineRead) != (line_ack_op_i == LineRead)) ||
              line_done_slot_i != line_ack_slot_i);
      assume (!line_done_valid_i || !line_ack_valid_i || line_done_op_i != LineRmwRead ||
              line_done_okay_i || line_ack_op_i == LineRead);
    end
  end

endmodule
