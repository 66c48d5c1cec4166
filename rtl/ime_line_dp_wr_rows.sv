// Write side of the line data path
//
// Every accepted write asks for its five AES blocks and its write data at once, and both
// land in a line store row of its slot, the plaintext where a read keeps its ciphertext.
// Lines then go out in arrival order through the store's one read port, twice each: the
// first read feeds the GHASH write port, and the second, once the tag is back, the memory
// write. Both take the ciphertext from the store outputs through one xor with the pads, and
// one skid stage lets the port read every cycle, so at most one line is held in flops.

module ime_line_dp_wr_rows #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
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
  localparam int unsigned KeptWidth = Cfg.region_log2_max - $clog2(LineBytes);

  // Lines between their GHASH read and their memory write. Two keep one GHASH beat busy
  // while the first waits for its tag, four cover the tag latency at a line every other cycle.
  localparam int unsigned WriteDepth = (Pipes > 1) ? 4 : 2;

  // Store reads in flight, one in the store outputs and one in the skid stage
  localparam int unsigned PortDepth = 2;
  localparam int unsigned TagDepth = WriteDepth + PortDepth;

  typedef logic [SlotIdxWidth-1:0] slot_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [Slots-1:0] slots_t;
  typedef logic [DataBlocks-1:0][BlockWidth-1:0] cipher_t;

  typedef struct packed {
    slot_t slot;
    iv_t   iv;
  } pad_job_t;

  typedef struct packed {
    slot_t slot;
    logic  error;
  } done_t;

  // Pad requests, write-data requests and the build order all follow arrival order
  pad_job_t pad_job_in;
  pad_job_t pad_job;
  logic     pad_job_valid;
  logic     pad_queue_ready;
  logic     data_queue_ready;
  logic     order_ready;
  logic     order_valid;
  slot_t    order_slot;
  logic     hash_issue;
  logic     accept;

  assign accept_ready_o  = pad_queue_ready && data_queue_ready && order_ready;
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
      .in_valid_i (accept),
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

  slot_t data_slot;

  logic [$clog2(Slots + 1)-1:0] unused_data_count;

  ime_fifo #(
      .T    (slot_t),
      .Depth(Slots)
  ) u_data_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept),
      .in_ready_o (data_queue_ready),
      .in_data_i  (accept_slot_i),
      .out_valid_o(wbuf_req_valid_o),
      .out_ready_i(wbuf_req_ready_i),
      .out_data_o (data_slot),
      .count_o    (unused_data_count)
  );

  always_comb begin
    wbuf_req_o      = '0;
    wbuf_req_o.slot = SlotWidth'(data_slot);
  end

  logic [$clog2(Slots + 1)-1:0] unused_order_count;

  ime_fifo #(
      .T    (slot_t),
      .Depth(Slots)
  ) u_order_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept),
      .in_ready_o (order_ready),
      .in_data_i  (accept_slot_i),
      .out_valid_o(order_valid),
      .out_ready_i(hash_issue),
      .out_data_o (order_slot),
      .count_o    (unused_order_count)
  );

  // Line index of every slot, for the memory write, written a cycle late from registers.
  // Lines at or above the largest region never get here, so the top bits are not kept.
  logic                  line_write_q;
  slot_t                 line_slot_q;
  logic  [KeptWidth-1:0] line_index_q;
  logic  [KeptWidth-1:0] line_stored;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_write_q <= 1'b0;
    end else begin
      line_write_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    line_slot_q  <= accept_slot_i;
    line_index_q <= accept_iv_i.line[KeptWidth-1:0];
  end

  // Line store, the write data in place of a line from memory
  logic   [     Pipes-1:0][             0:0] lane_set;
  logic   [     Pipes-1:0][SlotIdxWidth-1:0] lane_slot;
  logic   [     Pipes-1:0][             2:0] lane_index;
  logic   [     Pipes-1:0][  BlockWidth-1:0] lane_block;
  logic                                      pads_done;
  slot_t                                     pads_done_slot;
  logic                                      read_q;
  slot_t                                     read_slot_q;
  block_t [DataBlocks-1:0]                   plain_stored;
  logic   [  TagWidth-1:0]                   unused_user;
  logic                                      unused_error;
  block_t [ PadBlocks-1:0]                   pad_stored;

  always_comb begin
    for (int unsigned p = 0; p < Pipes; p++) begin
      lane_set[p]   = '0;
      lane_slot[p]  = slot_t'(pad_rsp_i[p].tag);
      lane_index[p] = pad_rsp_i[p].index;
      lane_block[p] = pad_rsp_i[p].block;
    end
  end

  ime_line_store #(
      .Rows     (Slots),
      .PadSets  (1),
      .Lanes    (Pipes),
      .LineStage(1'b1)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pad_valid_i   (pad_rsp_valid_i),
      .pad_set_i     (lane_set),
      .pad_row_i     (lane_slot),
      .pad_index_i   (lane_index),
      .pad_block_i   (lane_block),
      .pad_done_o    (pads_done),
      .pad_done_row_o(pads_done_slot),
      .line_valid_i  (wbuf_rsp_valid_i),
      .line_row_i    (slot_t'(wbuf_rsp_i.slot)),
      .line_data_i   (wbuf_rsp_i.data),
      .line_user_i   ('0),
      .line_error_i  (1'b0),
      .read_i        (read_q),
      .read_row_i    (read_slot_q),
      .cipher_o      (plain_stored),
      .user_o        (unused_user),
      .error_o       (unused_error),
      .pad_o         (pad_stored)
  );

  // Slots whose pads and write data are in
  slots_t pads_in_q;
  slots_t data_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pads_in_q <= '0;
      data_in_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (accept && (accept_slot_i == slot_t'(s))) begin
          pads_in_q[s] <= 1'b0;
          data_in_q[s] <= 1'b0;
        end else begin
          if (pads_done && (pads_done_slot == slot_t'(s))) pads_in_q[s] <= 1'b1;
          if (wbuf_rsp_valid_i && (slot_t'(wbuf_rsp_i.slot) == slot_t'(s))) data_in_q[s] <= 1'b1;
        end
      end
    end
  end

  ime_ram_1r1w #(
      .Depth(Slots),
      .Width(KeptWidth)
  ) u_line_ram (
      .clk_i  (clk_i),
      .we_i   (line_write_q),
      .waddr_i(line_slot_q),
      .wdata_i(line_index_q),
      .re_i   (read_q),
      .raddr_i(read_slot_q),
      .rdata_o(line_stored)
  );

  // Ciphertext of the row on the store outputs
  cipher_t cipher;

  always_comb begin
    for (int unsigned b = 0; b < DataBlocks; b++) cipher[b] = plain_stored[b] ^ pad_stored[b+1];
  end

  // Store port. Enable and row are registered, and a row read lands on the store outputs in
  // the next cycle and holds there until the next read. A read that would replace an output
  // nobody took first moves it to the skid stage, so two reads may be in flight and the port
  // reads every cycle while the requests are taken. Lines are read in order, the oldest at
  // the head, and a memory write whose tag is in goes before the next GHASH read.
  logic                                read_write_q;
  logic                                out_valid_q;
  logic                                out_write_q;
  slot_t                               out_slot_q;
  logic                                skid_valid_q;
  logic                                skid_write_q;
  slot_t                               skid_slot_q;

  cipher_t                             skid_cipher_q;
  block_t                              skid_mask_q;
  logic    [            KeptWidth-1:0] skid_line_q;

  logic                                head_valid;
  logic                                head_write;
  slot_t                               head_slot;
  cipher_t                             head_cipher;
  block_t                              head_mask;
  logic    [            KeptWidth-1:0] head_line;

  logic                                hash_go;
  logic                                write_go;
  logic                                head_taken;
  logic                                port_room;
  logic                                hash_ready;
  logic                                write_ready;
  logic                                write_issue;
  logic                                skid_load;

  logic                                write_valid;
  logic                                write_space;
  slot_t                               write_slot;
  logic                                tag_valid;
  logic                                tag_space;

  logic    [             TagWidth-1:0] tag_head;
  logic    [ $clog2(TagDepth + 1)-1:0] tag_count;
  logic    [$clog2(PortDepth + 1)-1:0] writes_out_q;

  assign head_valid  = skid_valid_q || out_valid_q;
  assign head_write  = skid_valid_q ? skid_write_q : out_write_q;
  assign head_slot   = skid_valid_q ? skid_slot_q : out_slot_q;
  assign head_cipher = skid_valid_q ? skid_cipher_q : cipher;
  assign head_mask   = skid_valid_q ? skid_mask_q : pad_stored[0];
  assign head_line   = skid_valid_q ? skid_line_q : line_stored;
  assign head_taken  = hash_go || write_go;

  // One more read fits when at most one line is left in flight after this cycle
  assign port_room   = (32'(read_q) + 32'(out_valid_q) + 32'(skid_valid_q) - 32'(head_taken)) <= 1;

  // A line's tag is in once every older line still in the port has its tag too
  assign write_ready = write_valid && (32'(tag_count) > 32'(writes_out_q));
  assign hash_ready  = order_valid && pads_in_q[order_slot] && data_in_q[order_slot] && write_space;
  assign write_issue = port_room && write_ready;
  assign hash_issue  = port_room && !write_ready && hash_ready;
  assign skid_load   = read_q && out_valid_q && (skid_valid_q ? head_taken : !head_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= 1'b0;
      read_slot_q  <= '0;
      read_write_q <= 1'b0;
      out_valid_q  <= 1'b0;
      out_write_q  <= 1'b0;
      out_slot_q   <= '0;
      skid_valid_q <= 1'b0;
      skid_write_q <= 1'b0;
      skid_slot_q  <= '0;
      writes_out_q <= '0;
    end else begin
      read_q <= write_issue || hash_issue;
      if (write_issue || hash_issue) begin
        read_slot_q  <= write_issue ? write_slot : order_slot;
        read_write_q <= write_issue;
      end

      if (read_q) begin
        out_valid_q <= 1'b1;
        out_write_q <= read_write_q;
        out_slot_q  <= read_slot_q;
      end else if (!skid_valid_q && head_taken) begin
        out_valid_q <= 1'b0;
      end

      if (skid_load) begin
        skid_write_q <= out_write_q;
        skid_slot_q  <= out_slot_q;
      end
      skid_valid_q <= skid_load || (skid_valid_q && !head_taken);

      writes_out_q <= writes_out_q + ($clog2(
          PortDepth + 1
      ))'(write_issue) - ($clog2(
          PortDepth + 1
      ))'(write_go);
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_load) begin
      skid_cipher_q <= cipher;
      skid_mask_q   <= pad_stored[0];
      skid_line_q   <= line_stored;
    end
  end

  // Tag request
  assign ghash_req_valid_o = head_valid && !head_write;
  assign hash_go           = ghash_req_valid_o && ghash_req_ready_i;

  always_comb begin
    ghash_req_o      = '0;
    ghash_req_o.tag  = GhashTagWidth'(head_slot);
    ghash_req_o.mask = head_mask;
    for (int unsigned b = 0; b < DataBlocks; b++) ghash_req_o.cipher[b] = head_cipher[b];
  end

  // Lines wait here from their GHASH read to their memory write read. GHASH answers in
  // request order, and a tag leaves with its memory write.
  logic [$clog2(WriteDepth + 1)-1:0] unused_write_count;

  ime_fifo #(
      .T    (slot_t),
      .Depth(WriteDepth)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (hash_issue),
      .in_ready_o (write_space),
      .in_data_i  (order_slot),
      .out_valid_o(write_valid),
      .out_ready_i(write_issue),
      .out_data_o (write_slot),
      .count_o    (unused_write_count)
  );

  ime_fifo #(
      .T    (logic [TagWidth-1:0]),
      .Depth(TagDepth)
  ) u_tag_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ghash_rsp_valid_i),
      .in_ready_o (tag_space),
      .in_data_i  (ghash_rsp_i.tag_value),
      .out_valid_o(tag_valid),
      .out_ready_i(write_go),
      .out_data_o (tag_head),
      .count_o    (tag_count)
  );

  // Memory write
  assign data_req_valid_o = head_valid && head_write;
  assign write_go         = data_req_valid_o && data_req_ready_i;

  always_comb begin
    data_req_o      = '0;
    data_req_o.tag  = MemTagWidth'(head_slot);
    data_req_o.line = LineIdxWidth'(head_line);
    data_req_o.data = blocks_line(head_cipher);
    data_req_o.user = tag_head;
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
  localparam int unsigned AnswerDepth = 8;

  typedef logic [$clog2(AnswerDepth)-1:0] answer_ptr_t;

  slots_t                                    writing_q;
  slot_t                                     answer_slot_q [AnswerDepth];
  answer_ptr_t                               answer_ptr_q;
  answer_ptr_t                               request_ptr_q;
  logic        [$clog2(AnswerDepth + 1)-1:0] hashing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q     <= '0;
      hashing_q     <= '0;
      answer_ptr_q  <= '0;
      request_ptr_q <= '0;
    end else begin
      if (write_go) writing_q[slot_t'(data_req_o.tag)] <= 1'b1;
      if (data_rsp_valid_i) writing_q[slot_t'(data_rsp_i.tag)] <= 1'b0;
      if (hash_go) begin
        answer_slot_q[request_ptr_q] <= head_slot;
        request_ptr_q <= request_ptr_q + 1'b1;
      end
      if (ghash_rsp_valid_i) answer_ptr_q <= answer_ptr_q + 1'b1;
      hashing_q <= hashing_q + ($clog2(
          AnswerDepth + 1
      ))'(hash_go) - ($clog2(
          AnswerDepth + 1
      ))'(ghash_rsp_valid_i);
    end
  end

  depths_fit :
  assert property (@(posedge clk_i) TagDepth <= AnswerDepth)
  else $error("ime_line_dp_wr_rows order check shallower than the tag queue");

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

  pad_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pad_rsp_valid_i[0] |-> 32'(pad_rsp_i[0].index) < PadBlocks)
  else $error("ime_line_dp_wr_rows pad block index out of range");

  pad_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pads_done |-> !pads_in_q[pads_done_slot])
  else $error("ime_line_dp_wr_rows pad job finished twice");

  data_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbuf_rsp_valid_i |-> !data_in_q[slot_t'(wbuf_rsp_i.slot)])
  else $error("ime_line_dp_wr_rows write data received twice");

  read_complete_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_q |-> pads_in_q[read_slot_q] && data_in_q[read_slot_q])
  else $error("ime_line_dp_wr_rows store row read before it is complete");

  port_two_deep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   skid_valid_q && !head_taken |-> !(read_q && out_valid_q))
  else $error("ime_line_dp_wr_rows store output lost behind a full skid stage");

  writes_in_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(writes_out_q) <= PortDepth && 32'(writes_out_q) <= 32'(tag_count))
  else $error("ime_line_dp_wr_rows memory write read without its tag");

  ghash_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_rsp_valid_i |-> hashing_q != '0 &&
                   slot_t'(ghash_rsp_i.tag) == answer_slot_q[answer_ptr_q])
  else $error("ime_line_dp_wr_rows GHASH answer out of order");

  tag_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ghash_rsp_valid_i |-> tag_space)
  else $error("ime_line_dp_wr_rows tag queue overflow");

  write_has_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_req_valid_o |-> tag_valid)
  else $error("ime_line_dp_wr_rows memory write without its tag");

  response_for_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_rsp_valid_i |-> writing_q[slot_t'(data_rsp_i.tag)])
  else $error("ime_line_dp_wr_rows memory B for a slot without a write");

  done_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_rsp_valid_i |-> done_space)
  else $error("ime_line_dp_wr_rows completion queue overflow");
`endif

endmodule
