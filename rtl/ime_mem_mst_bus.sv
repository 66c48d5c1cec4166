// Request channels of the memory master: AR, AW and W queues and the W beats

// The read issue stage hands over one line at a time. Its address is formed here from the
// line index or from the metadata level and index, and waits in a two-entry queue per
// channel. The write stage stays in place until its line has left as beats, with the tag on
// the first beat, and its address has gone into the AW queue.
module ime_mem_mst_bus
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter type mem_req_t = mem512_req_t,
    parameter type ar_stage_t = logic,
    parameter type w_stage_t = logic
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic      [MemAddrWidth-1:0] meta_base_i,
    // Read and write lines from the issue stages
    input  logic                         ar_valid_i,
    input  ar_stage_t                    ar_i,
    output logic                         ar_ready_o,
    input  logic                         w_valid_i,
    input  logic                         w_data_valid_i,
    input  w_stage_t                     w_i,
    input  logic      [   LineWidth-1:0] w_meta_data_i,
    output logic                         w_done_o,
    // Memory
    output mem_req_t                     mem_req_o,
    input  logic                         ar_ready_i,
    input  logic                         aw_ready_i,
    input  logic                         w_ready_i,
    input  logic                         r_ready_i,
    input  logic                         b_ready_i,
    output logic                         ar_busy_o,
    output logic                         w_busy_o
);

  localparam int unsigned DataWidth = Cfg.data_width;
  localparam int unsigned Beats = LineWidth / DataWidth;
  localparam int unsigned BeatWidth = (Beats > 1) ? $clog2(Beats) : 1;
  localparam logic [2:0] AxSize = 3'($clog2(DataWidth / 8));
  localparam logic [7:0] AxLen = 8'(Beats - 1);
  localparam logic [3:0] AxCache = 4'b0010;
  localparam logic [3:0] QosMetaRead = 4'd2;
  localparam logic [3:0] QosData = 4'd1;
  localparam logic [3:0] QosMetaWrite = 4'd0;
  localparam int unsigned IndexWidth = Cfg.region_log2_max - 12;

  // Level start offsets inside the metadata window
  typedef logic [MemAddrWidth-1:0] addr_t;

  function automatic addr_t level_offset(int unsigned level);
    addr_t offset;
    offset = '0;
    for (int unsigned j = 0; j < level; j++) begin
      offset = offset + (addr_t'(1) << (Cfg.region_log2_max - 12 - 3 * j + 6));
    end
    return offset;
  endfunction

  function automatic addr_t meta_address(addr_t base, logic [LevelWidth-1:0] level,
                                         logic [IndexWidth-1:0] index);
    addr_t offset;
    offset = '0;
    for (int unsigned k = 0; k <= Cfg.tree_levels; k++) begin
      if (32'(level) == k) offset = level_offset(k);
    end
    return base + (offset | (addr_t'(index) << 6));
  endfunction

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    addr_t                 addr;
    logic [3:0]            qos;
  } ax_entry_t;

  // ---------------------------------------------------------------------------------------
  // Read addresses
  // ---------------------------------------------------------------------------------------

  ax_entry_t       ar_fifo_in;
  logic            ar_fifo_out_valid;
  ax_entry_t       ar_fifo_out;
  logic      [1:0] unused_ar_count;

  always_comb begin
    ar_fifo_in.id = {ar_i.meta, ar_i.id};
    if (ar_i.meta) begin
      ar_fifo_in.addr = meta_address(meta_base_i, ar_i.level, ar_i.index);
      ar_fifo_in.qos  = QosMetaRead;
    end else begin
      ar_fifo_in.addr = addr_t'({ar_i.line, 6'b0});
      ar_fifo_in.qos  = QosData;
    end
  end

  ime_fifo #(
      .T    (ax_entry_t),
      .Depth(2)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_valid_i),
      .in_ready_o (ar_ready_o),
      .in_data_i  (ar_fifo_in),
      .out_valid_o(ar_fifo_out_valid),
      .out_ready_i(ar_ready_i),
      .out_data_o (ar_fifo_out),
      .count_o    (unused_ar_count)
  );

  // ---------------------------------------------------------------------------------------
  // Write addresses and lines
  // ---------------------------------------------------------------------------------------

  logic                      aw_fifo_in_ready;
  ax_entry_t                 aw_fifo_in;
  logic                      aw_fifo_out_valid;
  ax_entry_t                 aw_fifo_out;
  logic      [          1:0] unused_aw_count;
  logic                      aw_sent_q;
  logic                      aw_push;
  logic                      w_sent_q;
  logic                      w_valid;
  logic                      w_beat_take;
  logic      [BeatWidth-1:0] w_beat_q;
  logic                      w_last_beat;
  logic      [LineWidth-1:0] w_line;

  always_comb begin
    aw_fifo_in.id = {w_i.meta, w_i.id};
    if (w_i.meta) begin
      aw_fifo_in.addr = meta_address(meta_base_i, w_i.level, w_i.index);
      aw_fifo_in.qos  = QosMetaWrite;
    end else begin
      aw_fifo_in.addr = addr_t'({w_i.line, 6'b0});
      aw_fifo_in.qos  = QosData;
    end
  end

  assign aw_push = w_valid_i && !aw_sent_q && aw_fifo_in_ready;

  ime_fifo #(
      .T    (ax_entry_t),
      .Depth(2)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_push),
      .in_ready_o (aw_fifo_in_ready),
      .in_data_i  (aw_fifo_in),
      .out_valid_o(aw_fifo_out_valid),
      .out_ready_i(aw_ready_i),
      .out_data_o (aw_fifo_out),
      .count_o    (unused_aw_count)
  );

  // W beats of the stage line, which may run ahead of its address
  assign w_valid     = w_valid_i && w_data_valid_i && !w_sent_q;
  assign w_beat_take = w_valid && w_ready_i;
  assign w_last_beat = (w_beat_q == BeatWidth'(Beats - 1));
  assign w_line      = w_i.meta ? w_meta_data_i : w_i.data;
  assign w_done_o    = (aw_sent_q || aw_push) && (w_sent_q || (w_beat_take && w_last_beat));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q  <= '0;
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else begin
      if (w_beat_take) begin
        w_beat_q <= w_last_beat ? '0 : w_beat_q + 1'b1;
      end
      if (w_done_o) begin
        aw_sent_q <= 1'b0;
        w_sent_q  <= 1'b0;
      end else begin
        if (aw_push) aw_sent_q <= 1'b1;
        if (w_beat_take && w_last_beat) w_sent_q <= 1'b1;
      end
    end
  end

  assign ar_busy_o = ar_fifo_out_valid;
  assign w_busy_o  = aw_fifo_out_valid;

  // ---------------------------------------------------------------------------------------
  // AXI request channels
  // ---------------------------------------------------------------------------------------

  always_comb begin
    mem_req_o          = '0;
    mem_req_o.ar_valid = ar_fifo_out_valid;
    mem_req_o.ar.id    = ar_fifo_out.id;
    mem_req_o.ar.addr  = ar_fifo_out.addr;
    mem_req_o.ar.len   = AxLen;
    mem_req_o.ar.size  = AxSize;
    mem_req_o.ar.burst = AxiBurstIncr;
    mem_req_o.ar.cache = AxCache;
    mem_req_o.ar.qos   = ar_fifo_out.qos;
    mem_req_o.aw_valid = aw_fifo_out_valid;
    mem_req_o.aw.id    = aw_fifo_out.id;
    mem_req_o.aw.addr  = aw_fifo_out.addr;
    mem_req_o.aw.len   = AxLen;
    mem_req_o.aw.size  = AxSize;
    mem_req_o.aw.burst = AxiBurstIncr;
    mem_req_o.aw.cache = AxCache;
    mem_req_o.aw.qos   = aw_fifo_out.qos;
    mem_req_o.w_valid  = w_valid;
    mem_req_o.w.data   = w_line[32'(w_beat_q)*DataWidth+:DataWidth];
    mem_req_o.w.strb   = '1;
    mem_req_o.w.last   = w_last_beat;
    mem_req_o.w.user   = (w_beat_q == '0 && !w_i.meta) ? w_i.user : '0;
    mem_req_o.r_ready  = r_ready_i;
    mem_req_o.b_ready  = b_ready_i;
  end

`ifndef SYNTHESIS
  // Handshakes toward memory hold until taken
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_req_o.ar_valid && !ar_ready_i |=>
                   mem_req_o.ar_valid && $stable(
      mem_req_o.ar
  ))
  else $error("AR changed before it was taken");

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_req_o.aw_valid && !aw_ready_i |=>
                   mem_req_o.aw_valid && $stable(
      mem_req_o.aw
  ))
  else $error("AW changed before it was taken");

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_req_o.w_valid && !w_ready_i |=>
                   mem_req_o.w_valid && $stable(
      mem_req_o.w
  ))
  else $error("W changed before it was taken");

  w_beat_in_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(w_beat_q) < Beats)
  else $error("ime_mem_mst_bus W beat count past the end of a line");

  no_beat_without_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_valid_i |-> w_beat_q == '0 && !aw_sent_q && !w_sent_q)
  else $error("ime_mem_mst_bus W beats counted without a line");

  stage_held_until_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_i && !w_done_o |=> w_valid_i && $stable(
      w_i
  ))
  else $error("ime_mem_mst_bus write stage changed before its line left");

  bus_width_matches :
  assert property (@(posedge clk_i) $bits(mem_req_o.w.data) == DataWidth)
  else $error("mem_req_t data width differs from Cfg.data_width");
`endif

endmodule
