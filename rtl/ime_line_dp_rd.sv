// Read side of the line data path
//
// A read asks ime_aes for its five blocks as soon as its counter is known and issues the
// memory read at the AES grant, so its pads normally wait in the line store for the data.
// GHASH takes the line's beats straight from the memory master and answers three cycles
// after the whole line is written to the store. A line whose pads are in is read from the
// store as it arrives, while no other line waits, and meets that answer in the check stage,
// which decrypts, applies the mask and compares. Any other line waits in arrival order for
// its pads and the store, and its answer is parked in a RAM for it. Checked lines leave in
// check order.

module ime_line_dp_rd #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    parameter type aes_req_t = ime_pkg::aes_req_t,
    parameter type aes_rsp_t = ime_pkg::aes_rsp_t,
    parameter type rd_req_t = ime_pkg::data_rd_req_t,
    parameter type rd_rsp_t = ime_pkg::data_rd_rsp_t,
    parameter type ghash_rsp_t = ime_pkg::ghash_rsp_t,
    localparam int unsigned Slots = Cfg.rd_outstanding + Cfg.wr_outstanding,
    localparam int unsigned SlotIdxWidth = $clog2(Slots),
    localparam int unsigned Pipes = Cfg.aes_pipes
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // New line, slot in the joint read and write numbering
    input  logic                                          accept_valid_i,
    output logic                                          accept_ready_o,
    input  logic                 [      SlotIdxWidth-1:0] accept_slot_i,
    input  ime_pkg::iv_t                                  accept_iv_i,
    // Pads
    output logic                                          pad_req_valid_o,
    input  logic                                          pad_req_ready_i,
    output aes_req_t                                      pad_req_o,
    input  logic                 [             Pipes-1:0] pad_rsp_valid_i,
    input  aes_rsp_t             [             Pipes-1:0] pad_rsp_i,
    // Memory
    output logic                                          data_req_valid_o,
    input  logic                                          data_req_ready_i,
    output rd_req_t                                       data_req_o,
    input  logic                                          data_rsp_valid_i,
    input  rd_rsp_t                                       data_rsp_i,
    // Unmasked tags of the lines read, from the GHASH read port
    input  logic                                          ghash_rsp_valid_i,
    input  ghash_rsp_t                                    ghash_rsp_i,
    // Checked line, plaintext is only meaningful when kind is FaultNone
    output logic                                          result_valid_o,
    input  logic                                          result_ready_i,
    output logic                 [      SlotIdxWidth-1:0] result_slot_o,
    output ime_pkg::fault_kind_e                          result_kind_o,
    output logic                 [ime_pkg::LineWidth-1:0] result_data_o
);

  import ime_pkg::*;

  localparam int unsigned PadBlocks = 5;
  localparam int unsigned DataBlocks = 4;

  // The plaintext queue holds every line from its store read to its result. A line a cycle
  // takes five entries on the way, and one spare lets the output give a cycle to a write.
  localparam int unsigned PlainNeeded = 6;

  // We make the queue at least nine lines deep, so that its plaintext array is over the
  // 4,096-bit macro threshold. Twelve small register-file macros take less area than
  // 2,048 to 4,096 flops with their write enables and read muxes.
  localparam int unsigned PlainMacroDepth = 4096 / LineWidth + 1;
  localparam int unsigned PlainDepth = (PlainNeeded > PlainMacroDepth) ? PlainNeeded :
      PlainMacroDepth;

  typedef logic [SlotIdxWidth-1:0] slot_t;
  typedef logic [BlockWidth-1:0] block_t;

  typedef struct packed {
    slot_t slot;
    iv_t   iv;
  } pad_job_t;

  typedef struct packed {
    slot_t slot;
    logic  error;
    logic  match;
  } plain_t;

  typedef logic [$clog2(PlainDepth)-1:0] plain_ptr_t;

  localparam plain_ptr_t LastPlainPtr = plain_ptr_t'(PlainDepth - 1);

  // Pad requests, the memory read follows the grant
  pad_job_t       pad_job_in;
  pad_job_t       pad_job;
  logic           pad_job_valid;
  logic           read_queue_ready;
  rd_req_t        read_req;
  logic           pad_grant;

  logic     [1:0] unused_pad_count;

  ime_fifo #(
      .T    (pad_job_t),
      .Depth(2)
  ) u_pad_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept_valid_i),
      .in_ready_o (accept_ready_o),
      .in_data_i  (pad_job_in),
      .out_valid_o(pad_job_valid),
      .out_ready_i(pad_grant),
      .out_data_o (pad_job),
      .count_o    (unused_pad_count)
  );

  assign pad_job_in.slot = accept_slot_i;
  assign pad_job_in.iv   = accept_iv_i;

  assign pad_req_valid_o = pad_job_valid && read_queue_ready;
  assign pad_grant       = pad_req_valid_o && pad_req_ready_i;

  always_comb begin
    pad_req_o      = '0;
    pad_req_o.kind = AesCtr5;
    pad_req_o.key  = KeyData;
    pad_req_o.tag  = AesTagWidth'(pad_job.slot);
    pad_req_o.msg  = CmacMsgWidth'(pad_job.iv);

    read_req       = '0;
    read_req.tag   = MemTagWidth'(pad_job.slot);
    read_req.line  = pad_job.iv.line;
  end

  logic [1:0] unused_read_count;

  ime_fifo #(
      .T    (rd_req_t),
      .Depth(2)
  ) u_read_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (pad_grant),
      .in_ready_o (read_queue_ready),
      .in_data_i  (read_req),
      .out_valid_o(data_req_valid_o),
      .out_ready_i(data_req_ready_i),
      .out_data_o (data_req_o),
      .count_o    (unused_read_count)
  );

  // Line store, one pad set a row
  logic   [     Pipes-1:0][             0:0] lane_set;
  logic   [     Pipes-1:0][SlotIdxWidth-1:0] lane_slot;
  logic   [     Pipes-1:0][             2:0] lane_index;
  logic   [     Pipes-1:0][  BlockWidth-1:0] lane_block;
  logic                                      pads_done;
  slot_t                                     pads_done_slot;
  logic                                      ram_read;
  slot_t                                     ram_read_slot;
  block_t [DataBlocks-1:0]                   cipher_stored;
  logic   [  TagWidth-1:0]                   user_stored;
  logic                                      error_stored;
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
      .Rows   (Slots),
      .PadSets(1),
      .Lanes  (Pipes)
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
      .line_valid_i  (data_rsp_valid_i),
      .line_row_i    (slot_t'(data_rsp_i.tag)),
      .line_data_i   (data_rsp_i.data),
      .line_user_i   (data_rsp_i.user),
      .line_error_i  (data_rsp_i.error),
      .read_i        (ram_read),
      .read_row_i    (ram_read_slot),
      .cipher_o      (cipher_stored),
      .user_o        (user_stored),
      .error_o       (error_stored),
      .pad_o         (pad_stored)
  );

  // Slots whose five pad blocks are all written
  logic [Slots-1:0] pads_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pads_in_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (accept_valid_i && accept_ready_o && (accept_slot_i == slot_t'(s))) begin
          pads_in_q[s] <= 1'b0;
        end else if (pads_done && (pads_done_slot == slot_t'(s))) begin
          pads_in_q[s] <= 1'b1;
        end
      end
    end
  end

  // Lines in the store that were not read as they arrived wait in arrival order for their
  // pads and the store. No line is passed by a line that arrived after it, so a line waits
  // only for its own pads and for lines that arrived before it.
  slot_t                        wait_slot;
  logic                         wait_valid;
  logic                         wait_ready;
  logic                         wait_space;
  logic                         wait_push;
  logic                         wait_pop;
  logic [$clog2(Slots + 1)-1:0] unused_wait_count;

  ime_fifo #(
      .T    (slot_t),
      .Depth(Slots)
  ) u_wait_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wait_push),
      .in_ready_o (wait_space),
      .in_data_i  (slot_t'(data_rsp_i.tag)),
      .out_valid_o(wait_valid),
      .out_ready_i(wait_pop),
      .out_data_o (wait_slot),
      .count_o    (unused_wait_count)
  );

  assign wait_ready = wait_valid && pads_in_q[wait_slot];

  // Store read. The read enable and row are flops, so we decide a read one cycle ahead. An
  // arriving line with its pads in takes the store when no line waits, so its check meets
  // its GHASH answer at a fixed distance, and otherwise it queues behind the waiting lines.
  // Lines are only read while the plaintext queue has room for them.
  localparam int unsigned FlightWidth = $clog2(PlainDepth + 1);

  logic                    read_q;
  logic                    read_fast_q;
  slot_t                   read_slot_q;
  logic                    read_room;
  logic  [FlightWidth-1:0] flight_q;
  logic                    arrival_ready;
  logic                    load_wait;
  logic                    load_arrival;
  logic                    result_take;

  assign ram_read      = read_q;
  assign ram_read_slot = read_slot_q;

  assign read_room     = (32'(flight_q) < PlainDepth);
  assign arrival_ready = data_rsp_valid_i && pads_in_q[slot_t'(data_rsp_i.tag)];
  assign load_arrival  = read_room && arrival_ready && !wait_valid;
  assign load_wait     = read_room && wait_ready;
  assign wait_push     = data_rsp_valid_i && !load_arrival;
  assign wait_pop      = load_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      read_fast_q <= 1'b0;
      read_slot_q <= '0;
      flight_q    <= '0;
    end else begin
      read_q      <= load_wait || load_arrival;
      read_fast_q <= load_arrival;
      if (load_wait || load_arrival) begin
        read_slot_q <= load_arrival ? slot_t'(data_rsp_i.tag) : wait_slot;
      end
      flight_q <= flight_q + FlightWidth'(load_wait || load_arrival) - FlightWidth'(result_take);
    end
  end

  // Check stage, one cycle a line on the store outputs
  logic  check_valid_q;
  logic  check_fast_q;
  slot_t check_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_fast_q  <= 1'b0;
      check_slot_q  <= '0;
    end else begin
      check_valid_q <= read_q;
      check_fast_q  <= read_q && read_fast_q;
      if (read_q) check_slot_q <= read_slot_q;
    end
  end

  logic [DataBlocks-1:0][BlockWidth-1:0] plain_blocks;
  logic [  TagWidth-1:0]                 check_expected;

  always_comb begin
    for (int unsigned b = 0; b < DataBlocks; b++) begin
      plain_blocks[b] = cipher_stored[b] ^ pad_stored[b+1];
    end
    check_expected = user_stored ^ mac_entry(pad_stored[0]);
  end

  // Compare stage. A line read on arrival meets its own answer here, and any other line
  // finds its answer in the RAM, read with the check stage's row. A waiting line can be read
  // from the cycle after it arrives, so its answer may still be in one of the two park
  // registers instead.
  logic                  compare_valid_q;
  logic                  compare_fast_q;
  slot_t                 compare_slot_q;
  logic                  compare_error_q;
  logic   [TagWidth-1:0] compare_expected_q;
  logic   [TagWidth-1:0] parked_tag;
  logic   [TagWidth-1:0] line_tag;
  logic                  park;
  logic                  park_q;
  slot_t                 park_slot_q;
  logic   [TagWidth-1:0] park_tag_q;
  logic                  park_old_q;
  slot_t                 park_old_slot_q;
  logic   [TagWidth-1:0] park_old_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      compare_fast_q  <= 1'b0;
      park_q          <= 1'b0;
      park_old_q      <= 1'b0;
    end else begin
      compare_valid_q <= check_valid_q;
      compare_fast_q  <= check_fast_q;
      park_q          <= park;
      park_old_q      <= park_q;
    end
  end

  // Loaded every cycle, the registered valids qualify them
  always_ff @(posedge clk_i) begin
    compare_slot_q     <= check_slot_q;
    compare_error_q    <= error_stored;
    compare_expected_q <= check_expected;
    park_slot_q        <= slot_t'(ghash_rsp_i.tag);
    park_tag_q         <= ghash_rsp_i.tag_value;
    park_old_slot_q    <= park_slot_q;
    park_old_tag_q     <= park_tag_q;
  end

  // Answers that meet no line are parked
  assign park = ghash_rsp_valid_i && !compare_fast_q;

  ime_ram_1r1w #(
      .Depth(Slots),
      .Width(TagWidth)
  ) u_parked_ram (
      .clk_i  (clk_i),
      .we_i   (park_q),
      .waddr_i(park_slot_q),
      .wdata_i(park_tag_q),
      .re_i   (check_valid_q),
      .raddr_i(check_slot_q),
      .rdata_o(parked_tag)
  );

  always_comb begin
    line_tag = parked_tag;
    if (park_old_q && (park_old_slot_q == compare_slot_q)) line_tag = park_old_tag_q;
    if (park_q && (park_slot_q == compare_slot_q)) line_tag = park_tag_q;
    if (compare_fast_q) line_tag = ghash_rsp_i.tag_value;
  end

  // Result register ahead of the queue, so that a line is queued in the cycle after its
  // plaintext is written and is never offered before the RAM can return it
  logic   result_push_q;
  plain_t result_q;
  plain_t plain_head;
  logic   plain_valid;
  logic   plain_space;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_push_q <= 1'b0;
    end else begin
      result_push_q <= compare_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    result_q.slot  <= compare_slot_q;
    result_q.error <= compare_error_q;
    result_q.match <= (line_tag == compare_expected_q);
  end

  logic [$clog2(PlainDepth + 1)-1:0] unused_plain_count;

  ime_fifo #(
      .T    (plain_t),
      .Depth(PlainDepth)
  ) u_plain_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (result_push_q),
      .in_ready_o (plain_space),
      .in_data_i  (result_q),
      .out_valid_o(plain_valid),
      .out_ready_i(result_take),
      .out_data_o (plain_head),
      .count_o    (unused_plain_count)
  );

  // Plaintext in RAM beside the queue, written from registers in the cycle after the check
  // stage. The head is read again every cycle and the next entry on a pop, so the output
  // follows the head two cycles after the check stage.
  plain_ptr_t                 plain_write_ptr_q;
  plain_ptr_t                 plain_read_ptr_q;
  plain_ptr_t                 plain_read_ptr_next;
  plain_ptr_t                 plain_read_addr;
  logic       [LineWidth-1:0] plain_data;
  logic                       plain_write_q;
  plain_ptr_t                 plain_waddr_q;
  logic       [LineWidth-1:0] plain_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plain_write_ptr_q <= '0;
      plain_read_ptr_q  <= '0;
    end else begin
      if (check_valid_q) begin
        plain_write_ptr_q <= (plain_write_ptr_q == LastPlainPtr) ? '0 : plain_write_ptr_q + 1'b1;
      end
      if (result_take) plain_read_ptr_q <= plain_read_ptr_next;
    end
  end

  assign plain_read_ptr_next = (plain_read_ptr_q == LastPlainPtr) ? '0 : plain_read_ptr_q + 1'b1;
  assign plain_read_addr = result_take ? plain_read_ptr_next : plain_read_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plain_write_q <= 1'b0;
    end else begin
      plain_write_q <= check_valid_q;
    end
  end

  // Loaded every cycle, the registered enable picks the line
  always_ff @(posedge clk_i) begin
    plain_waddr_q <= plain_write_ptr_q;
    plain_line_q  <= blocks_line(plain_blocks);
  end

  ime_ram_1r1w #(
      .Depth(PlainDepth),
      .Width(LineWidth)
  ) u_plain_ram (
      .clk_i  (clk_i),
      .we_i   (plain_write_q),
      .waddr_i(plain_waddr_q),
      .wdata_i(plain_line_q),
      .re_i   (1'b1),
      .raddr_i(plain_read_addr),
      .rdata_o(plain_data)
  );

  assign result_valid_o = plain_valid;
  assign result_take    = result_valid_o && result_ready_i;
  assign result_slot_o  = plain_head.slot;
  assign result_data_o  = plain_data;
  assign result_kind_o  = plain_head.error ? FaultMemError :
      plain_head.match ? FaultNone : FaultDataTag;

  // Read answers carry no match, the compare is ours
  logic unused_match;

  assign unused_match = ghash_rsp_i.match;

`ifndef SYNTHESIS
  logic [Slots-1:0] reading_q;

  // Memory reads outstanding per slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= '0;
    end else begin
      if (data_req_valid_o && data_req_ready_i) reading_q[slot_t'(data_req_o.tag)] <= 1'b1;
      if (data_rsp_valid_i) reading_q[slot_t'(data_rsp_i.tag)] <= 1'b0;
    end
  end

  slots_fit_tags :
  assert property (@(posedge clk_i) Slots <= (1 << MemTagWidth) && Slots <= (1 << GhashTagWidth))
  else $error("ime_line_dp_rd slot numbers do not fit the tags");

  pad_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pad_req_valid_o && !pad_req_ready_i |=> pad_req_valid_o && $stable(
      pad_req_o
  ))
  else $error("ime_line_dp_rd pad request changed while stalled");

  data_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_req_valid_o && !data_req_ready_i |=>
                   data_req_valid_o && $stable(
      data_req_o
  ))
  else $error("ime_line_dp_rd data read changed while stalled");

  result_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_o && !result_ready_i |=>
                   result_valid_o && $stable(
      {result_slot_o, result_kind_o, result_data_o}
  ))
  else $error("ime_line_dp_rd result changed while stalled");

  data_only_when_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_rsp_valid_i |-> reading_q[slot_t'(data_rsp_i.tag)])
  else $error("ime_line_dp_rd data for a slot without a read");

  pad_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pads_done |-> !pads_in_q[pads_done_slot])
  else $error("ime_line_dp_rd pad job finished twice");

  wait_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_push |-> wait_space)
  else $error("ime_line_dp_rd wait queue overflow");

  // The line store has a line's data before GHASH answers for it
  answer_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_rsp_valid_i |-> !reading_q[slot_t'(ghash_rsp_i.tag)])
  else $error("ime_line_dp_rd GHASH answer for a line still in memory");

  // A waiting line is compared only after its answer, which comes three cycles after the line
  logic [Slots-1:0] answered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= '0;
    end else begin
      if (accept_valid_i && accept_ready_o) answered_q[accept_slot_i] <= 1'b0;
      if (ghash_rsp_valid_i) answered_q[slot_t'(ghash_rsp_i.tag)] <= 1'b1;
    end
  end

  waiting_line_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   compare_valid_q && !compare_fast_q |-> answered_q[compare_slot_q])
  else $error("ime_line_dp_rd waiting line compared before its GHASH answer");

  fast_meets_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   compare_valid_q && compare_fast_q |->
                   ghash_rsp_valid_i && slot_t'(ghash_rsp_i.tag) == compare_slot_q)
  else $error("ime_line_dp_rd line read on arrival missed its GHASH answer");

  logic plain_written_q;
  plain_ptr_t plain_written_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plain_written_q <= 1'b0;
      plain_written_ptr_q <= '0;
    end else begin
      plain_written_q <= plain_write_q;
      plain_written_ptr_q <= plain_waddr_q;
    end
  end

  plain_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_o |-> !(plain_written_q && plain_written_ptr_q == plain_read_ptr_q))
  else $error("ime_line_dp_rd plaintext taken in the cycle after its write");

  plain_read_not_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_o |-> !(plain_write_q && plain_waddr_q == plain_read_ptr_q))
  else $error("ime_line_dp_rd plaintext taken in the cycle of its write");

  plain_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_push_q |-> plain_space)
  else $error("ime_line_dp_rd plaintext queue overflow");

  check_stage_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_valid_q |-> pads_in_q[check_slot_q])
  else $error("ime_line_dp_rd line checked before its pads");
`endif

endmodule
