// Write side of the line data path for a build with one AES pipeline
//
// Every accepted write asks for its five AES blocks and its write data at once, and both
// land in a line store row of its slot, the plaintext where a read keeps its ciphertext.
// Lines then go out in arrival order through the store's one read port, twice each: the
// first read feeds the GHASH write port, and the second, once the tag is back, the memory
// write. Both take the ciphertext from the store outputs through one xor with the pads, so
// the line is never held in flops.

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
  localparam int unsigned KeptWidth = Cfg.region_log2_max - $clog2(LineBytes);

  // Lines between their GHASH request and their memory write. Two keep the array busy
  // while the first waits for its tag.
  localparam int unsigned WriteDepth = 2;

  typedef logic [SlotIdxWidth-1:0] slot_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [Slots-1:0] slots_t;

  typedef struct packed {
    slot_t slot;
    iv_t   iv;
  } pad_job_t;

  typedef struct packed {
    slot_t slot;
    logic  error;
  } done_t;

  typedef enum logic [1:0] {
    PortIdle,
    PortHash,
    PortWrite
  } port_e;

  // Pad requests, write-data requests and the build order all follow arrival order
  pad_job_t pad_job_in;
  pad_job_t pad_job;
  logic     pad_job_valid;
  logic     pad_queue_ready;
  logic     data_queue_ready;
  logic     order_ready;
  logic     order_valid;
  slot_t    order_slot;
  logic     hash_go;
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
      .out_ready_i(hash_go),
      .out_data_o (order_slot),
      .count_o    (unused_order_count)
  );

  // Line index of every slot, for the memory write. Lines at or above the largest region
  // never get here, so the top bits are not kept.
  logic [KeptWidth-1:0] slot_line_q[Slots];

  always_ff @(posedge clk_i) begin
    if (accept) slot_line_q[accept_slot_i] <= accept_iv_i.line[KeptWidth-1:0];
  end

  // Line store, the write data in place of a line from memory
  logic   [0:0][            0:0] lane_set;
  logic   [0:0][SlotIdxWidth-1:0] lane_slot;
  logic   [0:0][             2:0] lane_index;
  logic   [0:0][  BlockWidth-1:0] lane_block;
  logic                           pads_done;
  slot_t                          pads_done_slot;
  logic                           read_q;
  slot_t                          read_slot_q;
  block_t [DataBlocks-1:0]        plain_stored;
  logic   [  TagWidth-1:0]        unused_user;
  logic                           unused_error;
  block_t [ PadBlocks-1:0]        pad_stored;

  assign lane_set[0]   = '0;
  assign lane_slot[0]  = slot_t'(pad_rsp_i[0].tag);
  assign lane_index[0] = pad_rsp_i[0].index;
  assign lane_block[0] = pad_rsp_i[0].block;

  ime_line_store #(
      .Rows   (Slots),
      .PadSets(1),
      .Lanes  (1)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pad_valid_i   (pad_rsp_valid_i[0]),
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

  // Ciphertext of the row on the store outputs
  logic [DataBlocks-1:0][BlockWidth-1:0] cipher;

  always_comb begin
    for (int unsigned b = 0; b < DataBlocks; b++) cipher[b] = plain_stored[b] ^ pad_stored[b+1];
  end

  // Store port. A row is read from registered enable and slot, and its outputs then hold
  // the GHASH request or the memory write until it is taken, with no other read between.
  // A write whose tag is in goes first, so lines leave as soon as they can.
  port_e  port_q;
  logic   port_free;
  logic   hash_ready;
  logic   write_ready;
  logic   hash_issue;
  logic   write_issue;
  logic   write_go;
  logic   write_valid;
  logic   write_space;
  slot_t  write_slot;
  logic   tag_valid;
  logic   tag_space;

  logic [TagWidth-1:0] tag_head;

  // The port is free again in the cycle its request is taken, but not for the queue head
  // that leaves in that cycle
  assign port_free   = !read_q && ((port_q == PortIdle) || hash_go || write_go);
  assign write_ready = write_valid && tag_valid && !write_go;
  assign hash_ready  = order_valid && pads_in_q[order_slot] && data_in_q[order_slot] &&
                       write_space && !hash_go;
  assign write_issue = port_free && write_ready;
  assign hash_issue  = port_free && !write_ready && hash_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      read_slot_q <= '0;
      port_q      <= PortIdle;
    end else begin
      read_q <= write_issue || hash_issue;
      if (write_issue) begin
        read_slot_q <= write_slot;
        port_q      <= PortWrite;
      end else if (hash_issue) begin
        read_slot_q <= order_slot;
        port_q      <= PortHash;
      end else if (hash_go || write_go) begin
        port_q <= PortIdle;
      end
    end
  end

  // Tag request
  assign ghash_req_valid_o = (port_q == PortHash) && !read_q;
  assign hash_go           = ghash_req_valid_o && ghash_req_ready_i;

  always_comb begin
    ghash_req_o      = '0;
    ghash_req_o.tag  = GhashTagWidth'(read_slot_q);
    ghash_req_o.mask = pad_stored[0];
    for (int unsigned b = 0; b < DataBlocks; b++) ghash_req_o.cipher[b] = cipher[b];
  end

  // Lines with a tag request wait in request order, GHASH answers in that order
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
      .in_data_i  (read_slot_q),
      .out_valid_o(write_valid),
      .out_ready_i(write_go),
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
      .out_ready_i(write_go),
      .out_data_o (tag_head),
      .count_o    (unused_tag_count)
  );

  // Memory write, the queue heads hold until it is taken
  assign data_req_valid_o = (port_q == PortWrite) && !read_q;
  assign write_go         = data_req_valid_o && data_req_ready_i;

  always_comb begin
    data_req_o      = '0;
    data_req_o.tag  = MemTagWidth'(read_slot_q);
    data_req_o.line = LineIdxWidth'(slot_line_q[read_slot_q]);
    data_req_o.data = blocks_line(cipher);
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
  slots_t writing_q;
  slot_t  answer_slot_q [WriteDepth];
  logic   [1:0] hashing_q;
  logic   answer_ptr_q;
  logic   request_ptr_q;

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
        answer_slot_q[request_ptr_q] <= read_slot_q;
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

  pad_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pad_rsp_valid_i[0] |-> 32'(pad_rsp_i[0].index) < PadBlocks)
  else $error("ime_line_dp_wr_rows pad block index out of range");

  pad_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pads_done |-> !pads_in_q[pads_done_slot])
  else $error("ime_line_dp_wr_rows pad job finished twice");

  data_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbuf_rsp_valid_i |-> !data_in_q[slot_t'(wbuf_rsp_i.slot)])
  else $error("ime_line_dp_wr_rows write data received twice");

  read_complete_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_q |-> pads_in_q[read_slot_q] && data_in_q[read_slot_q])
  else $error("ime_line_dp_wr_rows store row read before it is complete");

  ghash_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_rsp_valid_i |-> hashing_q != '0 &&
                   slot_t'(ghash_rsp_i.tag) == answer_slot_q[answer_ptr_q])
  else $error("ime_line_dp_wr_rows GHASH answer out of order");

  tag_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ghash_rsp_valid_i |-> tag_space)
  else $error("ime_line_dp_wr_rows tag queue overflow");

  tag_matches_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_valid |-> write_valid)
  else $error("ime_line_dp_wr_rows tag without its line");

  write_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_req_valid_o |-> write_valid && read_slot_q == write_slot)
  else $error("ime_line_dp_wr_rows memory write out of order");

  response_for_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_rsp_valid_i |-> writing_q[slot_t'(data_rsp_i.tag)])
  else $error("ime_line_dp_wr_rows memory B for a slot without a write");

  done_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_rsp_valid_i |-> done_space)
  else $error("ime_line_dp_wr_rows completion queue overflow");
`endif

endmodule
