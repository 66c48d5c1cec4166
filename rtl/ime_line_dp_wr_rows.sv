// Write side of the line data path for a build with one AES pipeline
//
// Every accepted write asks for its five AES blocks at once, and the blocks land as rows of
// one pad RAM indexed by write slot, which one pipeline can fill at its rate of one block a
// cycle. Lines are then built one at a time in arrival order: the five rows are read out
// over five cycles and xored with the write data from the host slave in a single line
// register, which goes to the GHASH write port. The built line is copied into a line RAM
// row of its slot, and it is read back from there for the memory write once its tag is in.

module ime_line_dp_wr_rows #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgSmall,
    parameter type aes_req_t = ime_pkg::aes_req_t,
    parameter type aes_rsp_t = ime_pkg::aes_rsp_t,
    parameter type wbuf_req_t = ime_pkg::wbuf_req_t,
    parameter type wbuf_rsp_t = ime_pkg::wbuf_rsp_t,
    parameter type ghash_req_t = ime_pkg::ghash_req_t,
    parameter type ghash_rsp_t = ime_pkg::ghash_rsp_t,
    parameter type wr_req_t = ime_pkg::data_wr_req_t,
    parameter type wr_rsp_t = ime_pkg::data_wr_rsp_t,
    localparam int unsigned Slots = Cfg.wr_outstanding,
    localparam int unsigned SlotIdxWidth = $clog2(Slots),
    localparam int unsigned Pipes = Cfg.aes_pipes
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // New write line
    input  logic                            accept_valid_i,
    output logic                            accept_ready_o,
    input  logic         [SlotIdxWidth-1:0] accept_slot_i,
    input  ime_pkg::iv_t                    accept_iv_i,
    // Pads
    output logic                            pad_req_valid_o,
    input  logic                            pad_req_ready_i,
    output aes_req_t                        pad_req_o,
    input  logic         [       Pipes-1:0] pad_rsp_valid_i,
    input  aes_rsp_t     [       Pipes-1:0] pad_rsp_i,
    // Write data from the host slave
    output logic                            wbuf_req_valid_o,
    input  logic                            wbuf_req_ready_i,
    output wbuf_req_t                       wbuf_req_o,
    input  logic                            wbuf_rsp_valid_i,
    input  wbuf_rsp_t                       wbuf_rsp_i,
    // GHASH write port
    output logic                            ghash_req_valid_o,
    input  logic                            ghash_req_ready_i,
    output ghash_req_t                      ghash_req_o,
    input  logic                            ghash_rsp_valid_i,
    input  ghash_rsp_t                      ghash_rsp_i,
    // Memory
    output logic                            data_req_valid_o,
    input  logic                            data_req_ready_i,
    output wr_req_t                         data_req_o,
    input  logic                            data_rsp_valid_i,
    input  wr_rsp_t                         data_rsp_i,
    // Finished write
    output logic                            done_valid_o,
    input  logic                            done_ready_i,
    output logic         [SlotIdxWidth-1:0] done_slot_o,
    output logic                            done_error_o
);

  import ime_pkg::*;

  localparam int unsigned PadBlocks = 5;
  localparam int unsigned DataBlocks = 4;
  localparam int unsigned RowWidth = $clog2(PadBlocks);
  localparam int unsigned PadRows = Slots << RowWidth;
  localparam int unsigned KeptWidth = Cfg.region_log2_max - $clog2(LineBytes);

  // Lines between their GHASH request and their memory write. Two keep the array busy
  // while the first waits for its tag.
  localparam int unsigned WriteDepth = 2;

  typedef logic [SlotIdxWidth-1:0] slot_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [BlockWidth-1:0] block_t;

  typedef struct packed {
    slot_t slot;
    iv_t   iv;
  } pad_job_t;

  typedef struct packed {
    logic [KeptWidth-1:0]                  line;
    logic [DataBlocks-1:0][BlockWidth-1:0] cipher;
  } write_t;

  typedef struct packed {
    slot_t slot;
    logic  error;
  } done_t;

  // Pad requests go out in arrival order, and the order queue keeps it for the build
  pad_job_t pad_job_in;
  pad_job_t pad_job;
  logic     pad_job_valid;
  logic     pad_queue_ready;
  logic     order_ready;
  logic     order_valid;
  slot_t    order_slot;
  logic     build_start;
  logic     accept;

  assign accept_ready_o  = pad_queue_ready && order_ready;
  assign accept          = accept_valid_i && accept_ready_o;
  assign pad_job_in.slot = accept_slot_i;
  assign pad_job_in.iv   = accept_iv_i;

  logic [1:0] unused_pad_count;

  ime_fifo #(
      .T    (pad_job_t),
      .Depth(2)
  ) u_pad_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept_valid_i && order_ready),
      .in_ready_o (pad_queue_ready),
      .in_data_i  (pad_job_in),
      .out_valid_o(pad_job_valid),
      .out_ready_i(pad_req_ready_i),
      .out_data_o (pad_job),
      .count_o    (unused_pad_count)
  );

  assign pad_req_valid_o = pad_job_valid;

  always_comb begin
    pad_req_o      = '0;
    pad_req_o.kind = AesCtr5;
    pad_req_o.key  = KeyData;
    pad_req_o.tag  = AesTagWidth'(pad_job.slot);
    pad_req_o.msg  = CmacMsgWidth'(pad_job.iv);
  end

  logic [$clog2(Slots + 1)-1:0] unused_order_count;

  ime_fifo #(
      .T    (slot_t),
      .Depth(Slots)
  ) u_order_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept_valid_i && pad_queue_ready),
      .in_ready_o (order_ready),
      .in_data_i  (accept_slot_i),
      .out_valid_o(order_valid),
      .out_ready_i(build_start),
      .out_data_o (order_slot),
      .count_o    (unused_order_count)
  );

  // Line index of every slot, for the memory write. Lines at or above the largest region
  // never get here, so the top bits are not kept.
  logic [KeptWidth-1:0] slot_line_q[Slots];

  always_ff @(posedge clk_i) begin
    if (accept) slot_line_q[accept_slot_i] <= accept_iv_i.line[KeptWidth-1:0];
  end

  // Pad rows, one block a cycle from the single pipeline
  logic                  pad_write;
  slot_t                 pad_slot;
  row_t                  pad_row;
  logic  [PadBlocks-1:0] pad_seen_q[Slots];

  assign pad_write = pad_rsp_valid_i[0] && (32'(pad_rsp_i[0].index) < PadBlocks);
  assign pad_slot  = slot_t'(pad_rsp_i[0].tag);
  assign pad_row   = row_t'(pad_rsp_i[0].index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Slots; s++) pad_seen_q[s] <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (accept && (accept_slot_i == slot_t'(s))) begin
          pad_seen_q[s] <= '0;
        end else if (pad_write && (pad_slot == slot_t'(s))) begin
          pad_seen_q[s][pad_row] <= 1'b1;
        end
      end
    end
  end

  // Lines are built in arrival order once all five rows of the oldest are in. The build first
  // loads the write data into the line register, then reads the pad rows from registered
  // slot and row and xors each into its block. The mask row is read last and stays on the
  // RAM output for the GHASH request, because nothing reads the RAM until the next build.
  logic                   build_q;
  slot_t                  build_slot_q;
  logic   [KeptWidth-1:0] build_line_q;
  logic                   reading_q;
  row_t                   read_row_q;
  logic                   row_read;
  logic                   row_loaded_q;
  row_t                   loaded_row_q;
  block_t                 row_data;

  logic   [PadBlocks-1:0] rows_in_q;
  logic                   wbuf_pending_q;
  logic                   data_in_q;
  logic                   build_done;
  logic                   write_space;
  logic                   hash_go;

  assign build_start = order_valid && (!build_q || hash_go) && (pad_seen_q[order_slot] == '1);
  assign row_read    = reading_q;
  assign build_done  = build_q && (rows_in_q == '1) && data_in_q;

  ime_ram_1r1w #(
      .Depth(PadRows),
      .Width(BlockWidth)
  ) u_pad_ram (
      .clk_i  (clk_i),
      .we_i   (pad_rsp_valid_i[0]),
      .waddr_i({pad_slot, pad_row}),
      .wdata_i(pad_rsp_i[0].block),
      .re_i   (row_read),
      .raddr_i({build_slot_q, read_row_q}),
      .rdata_o(row_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_q        <= 1'b0;
      build_slot_q   <= '0;
      reading_q      <= 1'b0;
      read_row_q     <= '0;
      row_loaded_q   <= 1'b0;
      loaded_row_q   <= '0;
      rows_in_q      <= '0;
      wbuf_pending_q <= 1'b0;
      data_in_q      <= 1'b0;
    end else begin
      row_loaded_q <= row_read;
      loaded_row_q <= read_row_q;
      if (build_start) begin
        build_q        <= 1'b1;
        build_slot_q   <= order_slot;
        rows_in_q      <= '0;
        wbuf_pending_q <= 1'b1;
        data_in_q      <= 1'b0;
      end else begin
        if (wbuf_rsp_valid_i) begin
          reading_q  <= 1'b1;
          read_row_q <= row_t'(1);
        end else if (reading_q) begin
          reading_q  <= (read_row_q != '0);
          read_row_q <= (read_row_q == row_t'(PadBlocks - 1)) ? '0 : read_row_q + 1'b1;
        end
        if (row_loaded_q) rows_in_q[loaded_row_q] <= 1'b1;
        if (wbuf_req_ready_i) wbuf_pending_q <= 1'b0;
        if (wbuf_rsp_valid_i) data_in_q <= 1'b1;
        if (hash_go) build_q <= 1'b0;
      end
    end
  end

  // Line register, write data first and then a pad row a cycle
  block_t build_cipher_q[DataBlocks];

  always_ff @(posedge clk_i) begin
    if (build_start) build_line_q <= slot_line_q[order_slot];
    for (int unsigned b = 0; b < DataBlocks; b++) begin
      if (wbuf_rsp_valid_i) begin
        build_cipher_q[b] <= line_block(wbuf_rsp_i.data, b);
      end else if (row_loaded_q && (loaded_row_q == row_t'(b + 1))) begin
        build_cipher_q[b] <= build_cipher_q[b] ^ row_data;
      end
    end
  end

  assign wbuf_req_valid_o = wbuf_pending_q;

  always_comb begin
    wbuf_req_o      = '0;
    wbuf_req_o.slot = SlotWidth'(build_slot_q);
  end

  // Tag request of the built line
  assign ghash_req_valid_o = build_done && write_space;
  assign hash_go           = ghash_req_valid_o && ghash_req_ready_i;

  always_comb begin
    ghash_req_o      = '0;
    ghash_req_o.tag  = GhashTagWidth'(build_slot_q);
    ghash_req_o.mask = row_data;
    for (int unsigned b = 0; b < DataBlocks; b++) ghash_req_o.cipher[b] = build_cipher_q[b];
  end

  // The line register is copied into its slot's row in every cycle of the build, so the row
  // holds the whole line from the cycle its hash is requested. Lines then wait by slot in
  // request order, and GHASH answers in that order.
  write_t write_in;
  write_t write_stored;
  slot_t  write_slot;
  logic   write_valid;
  logic   tag_valid;
  logic   tag_space;
  logic   write_issue;

  logic [TagWidth-1:0] tag_head;

  always_comb begin
    write_in.line = build_line_q;
    for (int unsigned b = 0; b < DataBlocks; b++) write_in.cipher[b] = build_cipher_q[b];
  end

  // Read from a registered slot into an empty output, so every pin of the RAM comes from a flop
  logic                read_q;
  slot_t               read_slot_q;
  logic                out_valid_q;
  logic [TagWidth-1:0] out_tag_q;
  logic                write_go;

  ime_ram_1r1w #(
      .Depth(Slots),
      .Width($bits(write_t))
  ) u_line_ram (
      .clk_i  (clk_i),
      .we_i   (build_q),
      .waddr_i(build_slot_q),
      .wdata_i(write_in),
      .re_i   (read_q),
      .raddr_i(read_slot_q),
      .rdata_o(write_stored)
  );

  logic [$clog2(WriteDepth + 1)-1:0] unused_write_count;
  logic [$clog2(WriteDepth + 1)-1:0] unused_tag_count;

  ime_fifo #(
      .T    (slot_t),
      .Depth(WriteDepth)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (hash_go),
      .in_ready_o (write_space),
      .in_data_i  (build_slot_q),
      .out_valid_o(write_valid),
      .out_ready_i(write_issue),
      .out_data_o (write_slot),
      .count_o    (unused_write_count)
  );

  ime_fifo #(
      .T    (logic [TagWidth-1:0]),
      .Depth(WriteDepth)
  ) u_tag_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ghash_rsp_valid_i),
      .in_ready_o (tag_space),
      .in_data_i  (ghash_rsp_i.tag_value),
      .out_valid_o(tag_valid),
      .out_ready_i(write_issue),
      .out_data_o (tag_head),
      .count_o    (unused_tag_count)
  );

  assign write_issue = write_valid && tag_valid && !read_q && !out_valid_q;
  assign write_go    = data_req_valid_o && data_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      read_q <= write_issue;
      if (read_q) begin
        out_valid_q <= 1'b1;
      end else if (write_go) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Slot and tag hold from the issue until the memory takes the write
  always_ff @(posedge clk_i) begin
    if (write_issue) begin
      read_slot_q <= write_slot;
      out_tag_q   <= tag_head;
    end
  end

  assign data_req_valid_o = out_valid_q;

  always_comb begin
    data_req_o      = '0;
    data_req_o.tag  = MemTagWidth'(read_slot_q);
    data_req_o.line = LineIdxWidth'(write_stored.line);
    data_req_o.data = blocks_line(write_stored.cipher);
    data_req_o.user = out_tag_q;
  end

  // Writes ask for no compare, and the answer tag only feeds the order check
  logic                     unused_match;
  logic [GhashTagWidth-1:0] unused_answer_tag;

  assign unused_match      = ghash_rsp_i.match;
  assign unused_answer_tag = ghash_rsp_i.tag;

  // Memory B, at most one per write slot waits here
  done_t done_in;
  done_t done_head;
  logic  done_space;

  assign done_in.slot  = slot_t'(data_rsp_i.tag);
  assign done_in.error = data_rsp_i.error;

  logic [$clog2(Slots + 1)-1:0] unused_done_count;

  ime_fifo #(
      .T    (done_t),
      .Depth(Slots)
  ) u_done_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (data_rsp_valid_i),
      .in_ready_o (done_space),
      .in_data_i  (done_in),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_head),
      .count_o    (unused_done_count)
  );

  assign done_slot_o  = done_head.slot;
  assign done_error_o = done_head.error;

`ifndef SYNTHESIS
  logic  [Slots-1:0] writing_q;
  slot_t             answer_slot_q [WriteDepth];
  logic  [      1:0] hashing_q;
  logic              answer_ptr_q;
  logic              request_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q     <= '0;
      hashing_q     <= '0;
      answer_ptr_q  <= 1'b0;
      request_ptr_q <= 1'b0;
    end else begin
      if (write_go) writing_q[slot_t'(data_req_o.tag)] <= 1'b1;
      if (data_rsp_valid_i) writing_q[slot_t'(data_rsp_i.tag)] <= 1'b0;
      if (hash_go) begin
        answer_slot_q[request_ptr_q] <= build_slot_q;
        request_ptr_q <= !request_ptr_q;
      end
      if (ghash_rsp_valid_i) answer_ptr_q <= !answer_ptr_q;
      hashing_q <= hashing_q + 2'(hash_go) - 2'(ghash_rsp_valid_i);
    end
  end

  one_pipeline :
  assert property (@(posedge clk_i) Pipes == 1 && WriteDepth == 2)
  else $error("ime_line_dp_wr_rows takes one pad block a cycle and pairs two answers");

  pad_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pad_req_valid_o && !pad_req_ready_i |=> pad_req_valid_o && $stable(
      pad_req_o
  ))
  else $error("ime_line_dp_wr_rows pad request changed while stalled");

  wbuf_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbuf_req_valid_o && !wbuf_req_ready_i |=>
                   wbuf_req_valid_o && $stable(
      wbuf_req_o
  ))
  else $error("ime_line_dp_wr_rows write-data request changed while stalled");

  ghash_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_req_valid_o && !ghash_req_ready_i |=>
                   ghash_req_valid_o && $stable(
      ghash_req_o
  ))
  else $error("ime_line_dp_wr_rows GHASH request changed while stalled");

  data_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_req_valid_o && !data_req_ready_i |=>
                   data_req_valid_o && $stable(
      data_req_o
  ))
  else $error("ime_line_dp_wr_rows memory write changed while stalled");

  done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && !done_ready_i |=>
                   done_valid_o && $stable(
      {done_slot_o, done_error_o}
  ))
  else $error("ime_line_dp_wr_rows completion changed while stalled");

  pad_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pad_rsp_valid_i[0] |-> pad_write && !pad_seen_q[pad_slot][pad_row])
  else $error("ime_line_dp_wr_rows pad block out of range or received twice");

  pad_not_while_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pad_write && build_q |-> pad_slot != build_slot_q)
  else $error("ime_line_dp_wr_rows pad block for the line being built");

  wbuf_for_build :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbuf_rsp_valid_i |-> build_q && !wbuf_pending_q && !data_in_q &&
                   slot_t'(wbuf_rsp_i.slot) == build_slot_q)
  else $error("ime_line_dp_wr_rows write data that the build did not ask for");

  ghash_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_rsp_valid_i |-> hashing_q != '0 &&
                   slot_t'(ghash_rsp_i.tag) == answer_slot_q[answer_ptr_q])
  else $error("ime_line_dp_wr_rows GHASH answer out of order");

  tag_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ghash_rsp_valid_i |-> tag_space)
  else $error("ime_line_dp_wr_rows tag queue overflow");

  read_not_built :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_q |-> !(build_q && build_slot_q == read_slot_q))
  else $error("ime_line_dp_wr_rows line RAM row read while it is built");

  tag_matches_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_valid |-> write_valid)
  else $error("ime_line_dp_wr_rows tag without its line");

  response_for_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_rsp_valid_i |-> writing_q[slot_t'(data_rsp_i.tag)])
  else $error("ime_line_dp_wr_rows memory B for a slot without a write");

  done_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_rsp_valid_i |-> done_space)
  else $error("ime_line_dp_wr_rows completion queue overflow");
`endif

endmodule
