// Read side of the line data path
//
// A read asks ime_aes for its five blocks as soon as its counter is known and issues the
// memory read at the AES grant, so its pads normally wait in RAM for the data. Every line
// is written to RAM as it arrives. A line with its pads ready takes the read register
// when it is free, and any other line waits with its slot in a queue. The line in the
// read register is read from RAM into the check stage, which decrypts, hands the
// ciphertext to the GHASH read port and keeps the plaintext until the answer is back, in
// request order.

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

  // Route returning pad blocks by counter index
  logic   [PadBlocks-1:0] pad_write;
  slot_t                  pad_slot  [PadBlocks];
  block_t                 pad_block [PadBlocks];

  always_comb begin
    for (int unsigned i = 0; i < PadBlocks; i++) begin
      pad_write[i] = 1'b0;
      pad_slot[i]  = '0;
      pad_block[i] = '0;
      for (int unsigned p = 0; p < Pipes; p++) begin
        if (pad_rsp_valid_i[p] && (32'(pad_rsp_i[p].index) == i)) begin
          pad_write[i] = 1'b1;
          pad_slot[i]  = slot_t'(pad_rsp_i[p].tag);
          pad_block[i] = pad_rsp_i[p].block;
        end
      end
    end
  end

  // Blocks received per slot
  logic [PadBlocks-1:0] pad_seen_q[Slots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Slots; s++) pad_seen_q[s] <= '0;
    end else begin
      for (int unsigned s = 0; s < Slots; s++) begin
        if (accept_valid_i && accept_ready_o && (accept_slot_i == slot_t'(s))) begin
          pad_seen_q[s] <= '0;
        end else begin
          for (int unsigned i = 0; i < PadBlocks; i++) begin
            if (pad_write[i] && (pad_slot[i] == slot_t'(s))) pad_seen_q[s][i] <= 1'b1;
          end
        end
      end
    end
  end

  // Pad and ciphertext storage
  logic                  ram_read;
  slot_t                 ram_read_slot;
  block_t                pad_stored    [ PadBlocks];
  block_t                cipher_stored [DataBlocks];
  logic   [TagWidth-1:0] user_stored;
  logic                  error_stored;

  for (genvar i = 0; i < PadBlocks; i++) begin : g_pad_ram
    ime_ram_1r1w #(
        .Depth(Slots),
        .Width(BlockWidth)
    ) u_pad_ram (
        .clk_i  (clk_i),
        .we_i   (pad_write[i]),
        .waddr_i(pad_slot[i]),
        .wdata_i(pad_block[i]),
        .re_i   (ram_read),
        .raddr_i(ram_read_slot),
        .rdata_o(pad_stored[i])
    );
  end

  // Block 0 also keeps the user bits and the error flag of the line
  logic [BlockWidth+TagWidth:0] cipher_head_stored;

  ime_ram_1r1w #(
      .Depth(Slots),
      .Width(BlockWidth + TagWidth + 1)
  ) u_cipher_ram_head (
      .clk_i  (clk_i),
      .we_i   (data_rsp_valid_i),
      .waddr_i(slot_t'(data_rsp_i.tag)),
      .wdata_i({data_rsp_i.error, data_rsp_i.user, line_block(data_rsp_i.data, 0)}),
      .re_i   (ram_read),
      .raddr_i(ram_read_slot),
      .rdata_o(cipher_head_stored)
  );

  assign {error_stored, user_stored, cipher_stored[0]} = cipher_head_stored;

  for (genvar b = 1; b < DataBlocks; b++) begin : g_cipher_ram
    ime_ram_1r1w #(
        .Depth(Slots),
        .Width(BlockWidth)
    ) u_cipher_ram (
        .clk_i  (clk_i),
        .we_i   (data_rsp_valid_i),
        .waddr_i(slot_t'(data_rsp_i.tag)),
        .wdata_i(line_block(data_rsp_i.data, b)),
        .re_i   (ram_read),
        .raddr_i(ram_read_slot),
        .rdata_o(cipher_stored[b])
    );
  end

  // Lines waiting for the check stage or for their pads
  logic wait_valid;
  logic wait_space;
  slot_t wait_slot;
  logic wait_push;
  logic wait_pop;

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

  // Read register. We take the line into a flop before reading the RAMs, because its tag
  // comes through a decode in ime_mem_mst and its pad check too late for the macro setup
  // time. The queue goes first, and an arriving line with its pads in may bypass it.
  logic  next_valid_q;
  slot_t next_slot_q;
  logic  next_free;
  logic  check_valid_q;
  slot_t check_slot_q;
  logic  check_advance;
  logic  check_free;
  logic  wait_ready;
  logic  arrival_ready;
  logic  load_wait;
  logic  load_arrival;

  assign check_free = !check_valid_q || check_advance;
  assign ram_read = next_valid_q && check_free;
  assign ram_read_slot = next_slot_q;
  assign next_free = !next_valid_q || check_free;

  assign wait_ready = wait_valid && (pad_seen_q[wait_slot] == '1);
  assign arrival_ready = data_rsp_valid_i && (pad_seen_q[slot_t'(data_rsp_i.tag)] == '1);
  assign load_wait = next_free && wait_ready;
  assign load_arrival = next_free && !wait_ready && arrival_ready;
  assign wait_push = data_rsp_valid_i && !load_arrival;
  assign wait_pop = load_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_slot_q  <= '0;
    end else if (next_free) begin
      next_valid_q <= load_wait || load_arrival;
      next_slot_q  <= load_wait ? wait_slot : slot_t'(data_rsp_i.tag);
    end
  end

  // Check stage, which holds the RAM outputs of its line by reading nothing else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_slot_q  <= '0;
    end else if (check_free) begin
      check_valid_q <= next_valid_q;
      check_slot_q  <= next_slot_q;
    end
  end

  // Decrypt and request the tag check
  block_t                                  cipher       [DataBlocks];
  logic   [DataBlocks-1:0][BlockWidth-1:0] plain_blocks;
  logic   [  TagWidth-1:0]                 line_user;
  logic                                    line_error;
  logic                                    plain_ready;
  plain_t                                  plain_in;
  plain_t                                  plain_head;
  logic                                    plain_valid;
  logic                                    result_take;

  always_comb begin
    for (int unsigned b = 0; b < DataBlocks; b++) begin
      cipher[b]       = cipher_stored[b];
      plain_blocks[b] = cipher[b] ^ pad_stored[b+1];
    end
    line_user            = user_stored;
    line_error           = error_stored;

    ghash_req_o          = '0;
    ghash_req_o.tag      = GhashTagWidth'(check_slot_q);
    ghash_req_o.mask     = pad_stored[0];
    ghash_req_o.check    = 1'b1;
    ghash_req_o.expected = line_user;
    for (int unsigned b = 0; b < DataBlocks; b++) ghash_req_o.cipher[b] = cipher[b];

    plain_in.slot  = check_slot_q;
    plain_in.error = line_error;
  end

  assign ghash_req_valid_o = check_valid_q && plain_ready;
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
      .in_ready_o (plain_ready),
      .in_data_i  (plain_in),
      .out_valid_o(plain_valid),
      .out_ready_i(result_take),
      .out_data_o (plain_head),
      .count_o    (unused_plain_count)
  );

  // Plaintext in RAM beside the queue. The head is read again every cycle and the next
  // entry on a pop, so the output follows the head one cycle after a write. A GHASH answer
  // takes at least three cycles, so the head is never taken before its data is read.
  plain_ptr_t                 plain_write_ptr_q;
  plain_ptr_t                 plain_read_ptr_q;
  plain_ptr_t                 plain_read_ptr_next;
  plain_ptr_t                 plain_read_addr;
  logic       [LineWidth-1:0] plain_data;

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

  ime_ram_1r1w #(
      .Depth(PlainDepth),
      .Width(LineWidth)
  ) u_plain_ram (
      .clk_i  (clk_i),
      .we_i   (check_advance),
      .waddr_i(plain_write_ptr_q),
      .wdata_i(blocks_line(plain_blocks)),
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

  logic pad_index_clash;

  // Blocks of one cycle on one port have distinct counter indices
  always_comb begin
    pad_index_clash = 1'b0;
    for (int unsigned p = 0; p < Pipes; p++) begin
      for (int unsigned q = p + 1; q < Pipes; q++) begin
        if (pad_rsp_valid_i[p] && pad_rsp_valid_i[q] && (pad_rsp_i[p].index == pad_rsp_i[q].index))
          pad_index_clash = 1'b1;
      end
    end
  end

  pad_index_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pad_index_clash)
  else $error("ime_line_dp_rd two pad blocks with one index in a cycle");

  pad_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pad_rsp_valid_i != '0) |-> (pad_write != '0))
  else $error("ime_line_dp_rd pad block index out of range");

  logic pad_repeat;

  always_comb begin
    pad_repeat = 1'b0;
    for (int unsigned i = 0; i < PadBlocks; i++) begin
      if (pad_write[i] && pad_seen_q[pad_slot[i]][i]) pad_repeat = 1'b1;
    end
  end

  pad_block_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pad_repeat)
  else $error("ime_line_dp_rd pad block received twice");

  wait_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_push |-> wait_space)
  else $error("ime_line_dp_rd wait queue overflow");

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
      plain_written_q <= check_advance;
      plain_written_ptr_q <= plain_write_ptr_q;
    end
  end

  plain_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   result_valid_o |-> !(plain_written_q && plain_written_ptr_q == plain_read_ptr_q))
  else $error("ime_line_dp_rd plaintext taken in the cycle after its write");

  check_stage_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check_valid_q |-> (pad_seen_q[check_slot_q] == '1))
  else $error("ime_line_dp_rd line checked before its pads");
`endif

endmodule
