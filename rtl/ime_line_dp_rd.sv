// Read side of the line data path
//
// A read asks ime_aes for its five blocks as soon as its counter is known and issues the
// memory read at the AES grant, so its pads normally wait in the line store for the data.
// Every line is written to the store as it arrives. A line with its pads in is read from
// the store into the check stage as the line before it leaves, and any other line waits
// with its slot marked. The check stage decrypts, hands the ciphertext to the GHASH read
// port and keeps the plaintext until the answer is back, in request order.

module ime_line_dp_rd #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    parameter type aes_req_t = ime_pkg::aes_req_t,
    parameter type aes_rsp_t = ime_pkg::aes_rsp_t,
    parameter type rd_req_t = ime_pkg::data_rd_req_t,
    parameter type rd_rsp_t = ime_pkg::data_rd_rsp_t,
    parameter type ghash_req_t = ime_pkg::ghash_req_t,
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
    // GHASH read port
    output logic                                          ghash_req_valid_o,
    input  logic                                          ghash_req_ready_i,
    output ghash_req_t                                    ghash_req_o,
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
  localparam int unsigned Beats = 4 / Cfg.ghash_mults;

  // GHASH answers 3 + Beats cycles after the request. The plaintext queue holds every
  // line between its request and its result, so it also bounds the lines in the array.
  // One spare entry lets the output give a cycle to a write without stalling reads.
  localparam int unsigned PlainNeeded = (Beats + 5) / Beats + 2;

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
  } plain_t;

  typedef logic [$clog2(PlainDepth)-1:0] plain_ptr_t;

  localparam plain_ptr_t LastPlainPtr = plain_ptr_t'(PlainDepth - 1);

  typedef struct packed {
    slot_t slot;
    logic  match;
  } check_t;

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

  // Lines in the store waiting for the check stage or for their pads, taken round robin.
  // The lowest request is found through a log-depth prefix OR, because an increment over
  // every slot of the large build would not fit a cycle.
  localparam int unsigned PrefixSteps = $clog2(Slots);

  typedef logic [Slots-1:0] slots_t;

  function automatic slots_t above(slots_t request);
    slots_t result;
    result = request << 1;
    for (int unsigned k = 0; k < PrefixSteps; k++) result = result | (result << (1 << k));
    return result;
  endfunction

  function automatic slots_t lowest(slots_t request);
    return request & ~above(request);
  endfunction

  slots_t waiting_q;
  slots_t wait_request;
  slots_t wait_above_q;
  slots_t wait_masked;
  slots_t wait_gnt;
  logic   wait_ready;
  slot_t  wait_slot;
  logic   wait_push;
  logic   wait_pop;

  assign wait_request = waiting_q & pads_in_q;
  assign wait_masked  = wait_request & wait_above_q;
  assign wait_gnt     = (wait_masked != '0) ? lowest(wait_masked) : lowest(wait_request);
  assign wait_ready   = (wait_request != '0);

  always_comb begin
    wait_slot = '0;
    for (int unsigned b = 0; b < SlotIdxWidth; b++) begin
      for (int unsigned i = 0; i < Slots; i++) begin
        if (((i >> b) & 1) != 0) wait_slot[b] = wait_slot[b] | wait_gnt[i];
      end
    end
  end

  // Slots above the one taken go first next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_above_q <= '0;
    end else if (wait_pop) begin
      wait_above_q <= above(wait_gnt);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (wait_push && (slot_t'(data_rsp_i.tag) == slot_t'(s))) begin
          waiting_q[s] <= 1'b1;
        end else if (wait_pop && wait_gnt[s]) begin
          waiting_q[s] <= 1'b0;
        end
      end
    end
  end

  // Store read. The read enable and row are flops, so we decide a read one cycle ahead. The
  // GHASH read port wins every beat and takes a line in exactly Beats cycles, so we know
  // when the line in the check stage will leave, and the next read lands as it does. Lines
  // are only read while the plaintext queue has room for them, so that queue never stalls
  // the check stage. Waiting lines go first, and an arriving line with its pads in may
  // bypass them.
  localparam int unsigned AgeWidth = (Beats > 1) ? $clog2(Beats) : 1;
  localparam int unsigned FlightWidth = $clog2(PlainDepth + 1);

  typedef logic [AgeWidth-1:0] age_t;

  logic                    read_q;
  slot_t                   read_slot_q;
  logic                    check_valid_q;
  slot_t                   check_slot_q;
  age_t                    check_age_q;
  logic                    check_leave_q;
  logic                    check_advance;
  logic                    check_next_valid;
  age_t                    check_next_age;
  logic                    read_room;
  logic  [FlightWidth-1:0] flight_q;
  logic                    arrival_ready;
  logic                    read_next;
  logic                    load_wait;
  logic                    load_arrival;
  logic                    result_take;

  assign ram_read         = read_q;
  assign ram_read_slot    = read_slot_q;

  // Line in the check stage in the next cycle, and whether it leaves in that cycle
  assign check_next_valid = read_q || (check_valid_q && !check_leave_q);
  assign check_next_age   = read_q ? '0 : check_age_q + 1'b1;
  assign read_room        = !check_next_valid || (32'(check_next_age) == Beats - 1);
  assign read_next        = read_room && (32'(flight_q) < PlainDepth);

  assign arrival_ready    = data_rsp_valid_i && pads_in_q[slot_t'(data_rsp_i.tag)];
  assign load_wait        = read_next && wait_ready;
  assign load_arrival     = read_next && !wait_ready && arrival_ready;
  assign wait_push        = data_rsp_valid_i && !load_arrival;
  assign wait_pop         = load_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      read_slot_q   <= '0;
      check_valid_q <= 1'b0;
      check_slot_q  <= '0;
      check_age_q   <= '0;
      check_leave_q <= 1'b0;
      flight_q      <= '0;
    end else begin
      read_q <= load_wait || load_arrival;
      if (load_wait || load_arrival) begin
        read_slot_q <= load_wait ? wait_slot : slot_t'(data_rsp_i.tag);
      end
      check_valid_q <= check_next_valid;
      check_age_q   <= check_next_age;
      check_leave_q <= check_next_valid && (32'(check_next_age) == Beats - 1);
      if (read_q) check_slot_q <= read_slot_q;
      flight_q <= flight_q + FlightWidth'(load_wait || load_arrival) - FlightWidth'(result_take);
    end
  end

  // Decrypt and request the tag check
  logic   [DataBlocks-1:0][BlockWidth-1:0] plain_blocks;
  logic   [  TagWidth-1:0]                 line_user;
  logic                                    line_error;
  logic                                    plain_space;
  plain_t                                  plain_in;
  plain_t                                  plain_head;
  logic                                    plain_valid;

  always_comb begin
    for (int unsigned b = 0; b < DataBlocks; b++) begin
      plain_blocks[b] = cipher_stored[b] ^ pad_stored[b+1];
    end
    line_user            = user_stored;
    line_error           = error_stored;

    ghash_req_o          = '0;
    ghash_req_o.tag      = GhashTagWidth'(check_slot_q);
    ghash_req_o.mask     = pad_stored[0];
    ghash_req_o.check    = 1'b1;
    ghash_req_o.expected = line_user;
    for (int unsigned b = 0; b < DataBlocks; b++) ghash_req_o.cipher[b] = cipher_stored[b];

    plain_in.slot  = check_slot_q;
    plain_in.error = line_error;
  end

  assign ghash_req_valid_o = check_valid_q;
  assign check_advance     = ghash_req_valid_o && ghash_req_ready_i;

  logic [$clog2(PlainDepth + 1)-1:0] unused_plain_count;

  ime_fifo #(
      .T    (plain_t),
      .Depth(PlainDepth)
  ) u_plain_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (check_advance),
      .in_ready_o (plain_space),
      .in_data_i  (plain_in),
      .out_valid_o(plain_valid),
      .out_ready_i(result_take),
      .out_data_o (plain_head),
      .count_o    (unused_plain_count)
  );

  // Plaintext in RAM beside the queue, written from registers in the cycle after the line
  // leaves the check stage. The head is read again every cycle and the next entry on a pop,
  // so the output follows the head two cycles after the line leaves. A GHASH answer takes
  // at least four cycles, so the head is never taken before its data is read.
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
      if (check_advance) begin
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
      plain_write_q <= check_leave_q;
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

  // GHASH answers that find the result stage busy wait here
  check_t check_now;
  check_t check_head;
  logic   check_queued;
  logic   check_space;
  logic   check_push;

  assign check_now = '{slot: slot_t'(ghash_rsp_i.tag), match: ghash_rsp_i.match};

  logic [$clog2(PlainDepth + 1)-1:0] unused_check_count;

  ime_fifo #(
      .T    (check_t),
      .Depth(PlainDepth)
  ) u_check_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (check_push),
      .in_ready_o (check_space),
      .in_data_i  (check_now),
      .out_valid_o(check_queued),
      .out_ready_i(result_take && check_queued),
      .out_data_o (check_head),
      .count_o    (unused_check_count)
  );

  logic result_match;

  assign result_valid_o = plain_valid && (check_queued || ghash_rsp_valid_i);
  assign result_take = result_valid_o && result_ready_i;
  assign check_push = ghash_rsp_valid_i && (check_queued || !result_take);
  assign result_match = check_queued ? check_head.match : ghash_rsp_i.match;
  assign result_slot_o = plain_head.slot;
  assign result_data_o = plain_data;
  assign result_kind_o = plain_head.error ? FaultMemError : result_match ? FaultNone : FaultDataTag;

  // The answer tag only feeds the order check, the tag value is for writes
  logic [TagWidth-1:0] unused_tag_value;

  assign unused_tag_value = ghash_rsp_i.tag_value;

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

  ghash_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_req_valid_o && !ghash_req_ready_i |=>
                   ghash_req_valid_o && $stable(
      ghash_req_o
  ))
  else $error("ime_line_dp_rd GHASH request changed while stalled");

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

  wait_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wait_push |-> !waiting_q[slot_t'(data_rsp_i.tag)])
  else $error("ime_line_dp_rd line waits twice");

  check_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_push |-> check_space)
  else $error("ime_line_dp_rd check queue overflow");

  check_has_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ghash_rsp_valid_i |-> plain_valid)
  else $error("ime_line_dp_rd GHASH answer without a line");

  check_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_o |-> (check_queued ? check_head.slot : check_now.slot) ==
                   plain_head.slot)
  else $error("ime_line_dp_rd GHASH answers out of order");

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

  check_leaves_as_told :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_advance == check_leave_q)
  else $error("ime_line_dp_rd GHASH took a line out of its beat");

  plain_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_advance |-> plain_space)
  else $error("ime_line_dp_rd plaintext queue overflow");

  check_stage_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_valid_q |-> pads_in_q[check_slot_q])
  else $error("ime_line_dp_rd line checked before its pads");
`endif

endmodule
