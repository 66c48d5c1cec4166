// Page re-encryption under the next major

// The counter cache hands over a page whose minor would pass its largest value. We lock its
// 64 lines against new host requests, then take each line's own lock as soon as no earlier
// request needs the line, and stream the lines through the old and new pads, two GHASH
// passes and the memory write. A line is marked moved when its write has its B, which
// releases its lock, and the page goes back to the counter cache once all 64 have moved.
module ime_reenc #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    parameter type aes_req_t = ime_pkg::aes_req_t,
    parameter type aes_rsp_t = ime_pkg::aes_rsp_t,
    parameter type rd_req_t = ime_pkg::data_rd_req_t,
    parameter type rd_rsp_t = ime_pkg::data_rd_rsp_t,
    parameter type wr_req_t = ime_pkg::data_wr_req_t,
    parameter type wr_rsp_t = ime_pkg::data_wr_rsp_t,
    parameter type ghash_req_t = ime_pkg::ghash_req_t,
    parameter type ghash_rsp_t = ime_pkg::ghash_rsp_t,
    parameter type fault_t = ime_pkg::fault_t,
    localparam int unsigned Pipes = Cfg.aes_pipes,
    localparam int unsigned Lines = ime_pkg::LinesPerPage,
    localparam int unsigned OffsetWidth = ime_pkg::PageOffsetWidth
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // Region locked, and no new page during a drain
    input  logic                                             lock_i,
    input  logic                                             stop_i,
    // Hand-off from the counter cache
    input  logic                                             start_valid_i,
    output logic                                             start_ready_o,
    input  logic                [ime_pkg::BlockIdxWidth-1:0] start_block_i,
    input  ime_pkg::ctr_block_t                              start_ctr_i,
    // Line locks, held_o names the lines no host request may enter
    output logic                                             page_valid_o,
    output logic                [ime_pkg::BlockIdxWidth-1:0] page_o,
    output logic                [                 Lines-1:0] held_o,
    output logic                                             lock_valid_o,
    output logic                [           OffsetWidth-1:0] lock_line_o,
    input  logic                                             lock_free_i,
    // Lines stored under the new counter, kept until the next page starts
    output logic                                             moved_valid_o,
    output logic                [ime_pkg::BlockIdxWidth-1:0] moved_page_o,
    output logic                [   ime_pkg::MajorWidth-1:0] moved_major_o,
    output logic                [                 Lines-1:0] moved_o,
    // AES
    output logic                                             aes_req_valid_o,
    input  logic                                             aes_req_ready_i,
    output aes_req_t                                         aes_req_o,
    input  logic                [                 Pipes-1:0] aes_rsp_valid_i,
    input  aes_rsp_t            [                 Pipes-1:0] aes_rsp_i,
    // Memory
    output logic                                             rd_req_valid_o,
    input  logic                                             rd_req_ready_i,
    output rd_req_t                                          rd_req_o,
    input  logic                                             rd_rsp_valid_i,
    input  rd_rsp_t                                          rd_rsp_i,
    output logic                                             wr_req_valid_o,
    input  logic                                             wr_req_ready_i,
    output wr_req_t                                          wr_req_o,
    input  logic                                             wr_rsp_valid_i,
    input  wr_rsp_t                                          wr_rsp_i,
    // GHASH
    output logic                                             ghash_req_valid_o,
    input  logic                                             ghash_req_ready_i,
    output ghash_req_t                                       ghash_req_o,
    input  logic                                             ghash_rsp_valid_i,
    input  ghash_rsp_t                                       ghash_rsp_i,
    // Page finished, ok is clear when nothing may be committed
    output logic                                             done_valid_o,
    input  logic                                             done_ready_i,
    output logic                [ime_pkg::BlockIdxWidth-1:0] done_block_o,
    output logic                [   ime_pkg::MajorWidth-1:0] done_major_o,
    output logic                                             done_ok_o,
    output logic                                             busy_o,
    output fault_t                                           fault_o
);

  import ime_pkg::*;

  localparam int unsigned PadBlocks = 5;
  localparam int unsigned DataBlocks = 4;
  localparam int unsigned PadsPerLine = 2 * PadBlocks;
  localparam int unsigned PadCountWidth = $clog2(PadsPerLine + 1);
  localparam int unsigned LineCountWidth = $clog2(Lines + 1);
  localparam int unsigned ResultDepth = 4;
  // The low bits of a major count re-encryptions, the bits above hold the format generation
  localparam int unsigned CountBits = MajorWidth - GenerationWidth;

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [LineCountWidth-1:0] line_count_t;

  typedef enum logic [1:0] {
    StateIdle,
    StateActive,
    StateDone
  } state_e;

  typedef struct packed {
    offset_t              line;
    logic                 error;
    logic [LineWidth-1:0] cipher;
  } result_t;

  typedef struct packed {
    logic                match;
    logic [TagWidth-1:0] tag;
  } verdict_t;

  // Page state
  state_e state_q;
  logic [BlockIdxWidth-1:0] page_q;
  logic [MajorWidth-1:0] old_major_q;
  logic [Lines-1:0][MaxMinorWidth-1:0] old_minor_q;
  logic moved_valid_q;
  logic [Lines-1:0] moved_q;
  logic [Lines-1:0] want_q;
  offset_t scan_q;
  logic failed_q;
  logic ok_q;
  line_count_t started_q;
  line_count_t finished_q;
  logic abort;
  logic start;
  logic start_bad;
  logic [MajorWidth-1:0] new_major;

  assign new_major = old_major_q + 1'b1;
  assign abort = failed_q || lock_i;
  assign start = start_valid_i && start_ready_o;
  assign start_bad = (start_ctr_i.major[CountBits-1:0] == '1);

  // Line locks
  logic lock_grant;
  logic issue_space;

  assign lock_valid_o = (state_q == StateActive) && !abort && want_q[scan_q] && issue_space;
  assign lock_line_o  = scan_q;
  assign lock_grant   = lock_valid_o && lock_free_i;

  // The scan steps to the next line still wanted above it, or else to the lowest one. A line
  // that an earlier request still needs is then asked again within a few cycles rather than
  // a page later, which kept the last locks of a page hundreds of cycles late. The search
  // goes by groups of eight lines, which halves its logic.
  localparam int unsigned GroupLines = 8;
  localparam int unsigned Groups = Lines / GroupLines;
  localparam int unsigned GroupSlotWidth = $clog2(GroupLines);
  localparam int unsigned GroupWidth = $clog2(Groups);

  typedef logic [GroupLines-1:0] group_want_t;
  typedef logic [GroupSlotWidth-1:0] group_slot_t;
  typedef logic [GroupWidth-1:0] group_t;

  function automatic group_slot_t lowest_slot(group_want_t lines);
    group_slot_t slot;
    slot = '0;
    for (int s = GroupLines - 1; s >= 0; s--) begin
      if (lines[s]) slot = group_slot_t'(s);
    end
    return slot;
  endfunction

  logic        [Groups-1:0] group_wanted;
  logic        [Groups-1:0] groups_above;
  logic        [Groups-1:0] groups_next;
  group_want_t              scan_group_want;
  group_want_t              scan_group_above;
  group_t                   scan_group;
  group_t                   next_group;
  offset_t                  scan_next;

  always_comb begin
    for (int g = 0; g < Groups; g++) group_wanted[g] = |want_q[g*GroupLines+:GroupLines];
  end

  assign scan_group = scan_q[OffsetWidth-1:GroupSlotWidth];
  assign scan_group_want = want_q[scan_group*GroupLines+:GroupLines];
  assign scan_group_above = scan_group_want &
                            ({{(GroupLines - 1) {1'b1}}, 1'b0} << scan_q[GroupSlotWidth-1:0]);
  assign groups_above = group_wanted & ({{(Groups - 1) {1'b1}}, 1'b0} << scan_group);
  assign groups_next = (groups_above != '0) ? groups_above : group_wanted;

  always_comb begin
    next_group = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (groups_next[g]) next_group = group_t'(g);
    end
    if (scan_group_above != '0) begin
      scan_next = {scan_group, lowest_slot(scan_group_above)};
    end else begin
      scan_next = {next_group, lowest_slot(want_q[next_group*GroupLines+:GroupLines])};
    end
  end

  // Lines waiting for their pads
  offset_t issue_line;
  logic issue_valid;
  logic issue_second_q;
  logic issue_pop;
  logic issue_flush;
  logic read_space;
  logic aes_grant;
  iv_t issue_iv;

  logic [1:0] unused_issue_count;

  ime_fifo #(
      .T    (offset_t),
      .Depth(2)
  ) u_issue_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (issue_flush),
      .in_valid_i (lock_grant),
      .in_ready_o (issue_space),
      .in_data_i  (scan_q),
      .out_valid_o(issue_valid),
      .out_ready_i(issue_pop),
      .out_data_o (issue_line),
      .count_o    (unused_issue_count)
  );

  // Old pads first, with the memory read following their grant, then the new pads. A line
  // whose old pads were granted always gets its new pads, so an abort never strands it, and
  // a request already offered stays offered.
  logic aes_hold_q;

  assign issue_flush = (state_q == StateDone);
  assign aes_req_valid_o = issue_valid && (issue_second_q || aes_hold_q || (!abort && read_space));
  assign aes_grant = aes_req_valid_o && aes_req_ready_i;
  assign issue_pop = aes_grant && issue_second_q;

  always_comb begin
    issue_iv.line  = {page_q, issue_line};
    issue_iv.major = issue_second_q ? new_major : old_major_q;
    issue_iv.minor = issue_second_q ? '0 : old_minor_q[issue_line];
    aes_req_o      = '0;
    aes_req_o.kind = AesCtr5;
    aes_req_o.key  = KeyData;
    aes_req_o.tag  = AesTagWidth'({issue_second_q, issue_line});
    aes_req_o.msg  = CmacMsgWidth'(issue_iv);
  end

  rd_req_t read_req;
  logic    read_push;

  assign read_push = aes_grant && !issue_second_q;

  always_comb begin
    read_req      = '0;
    read_req.tag  = MemTagWidth'(issue_line);
    read_req.line = issue_iv.line;
  end

  logic [1:0] unused_read_count;

  ime_fifo #(
      .T    (rd_req_t),
      .Depth(2)
  ) u_read_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_push),
      .in_ready_o (read_space),
      .in_data_i  (read_req),
      .out_valid_o(rd_req_valid_o),
      .out_ready_i(rd_req_ready_i),
      .out_data_o (rd_req_o),
      .count_o    (unused_read_count)
  );

  // Pad blocks, RAM n*5+i holds block i of the old (n = 0) or new (n = 1) counter
  logic    [PadsPerLine-1:0]                    pad_write;
  offset_t                                      pad_line    [PadsPerLine];
  block_t                                       pad_block   [PadsPerLine];
  logic    [      Lines-1:0][PadCountWidth-1:0] pad_count_q;

  always_comb begin
    for (int unsigned r = 0; r < PadsPerLine; r++) begin
      pad_write[r] = 1'b0;
      pad_line[r]  = '0;
      pad_block[r] = '0;
      for (int unsigned p = 0; p < Pipes; p++) begin
        if (aes_rsp_valid_i[p] &&
            (32'(aes_rsp_i[p].tag[OffsetWidth]) * PadBlocks + 32'(aes_rsp_i[p].index) == r)) begin
          pad_write[r] = 1'b1;
          pad_line[r]  = offset_t'(aes_rsp_i[p].tag);
          pad_block[r] = aes_rsp_i[p].block;
        end
      end
    end
  end

  // Blocks received per line
  logic [Lines-1:0][PadCountWidth-1:0] pad_arrived;

  always_comb begin
    for (int unsigned j = 0; j < Lines; j++) begin
      pad_arrived[j] = '0;
      for (int unsigned p = 0; p < Pipes; p++) begin
        if (aes_rsp_valid_i[p] && (offset_t'(aes_rsp_i[p].tag) == offset_t'(j))) begin
          pad_arrived[j] = pad_arrived[j] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_count_q <= '0;
    end else if (start) begin
      pad_count_q <= '0;
    end else begin
      for (int unsigned j = 0; j < Lines; j++) pad_count_q[j] <= pad_count_q[j] + pad_arrived[j];
    end
  end

  // Pad and ciphertext storage
  logic                   ram_read;
  offset_t                ram_line;
  block_t                 pad_stored   [PadsPerLine];
  block_t                 cipher_stored[ DataBlocks];
  logic    [TagWidth-1:0] user_stored;
  logic                   error_stored;

  for (genvar r = 0; r < PadsPerLine; r++) begin : g_pad_ram
    ime_ram_1r1w #(
        .Depth(Lines),
        .Width(BlockWidth)
    ) u_pad_ram (
        .clk_i  (clk_i),
        .we_i   (pad_write[r]),
        .waddr_i(pad_line[r]),
        .wdata_i(pad_block[r]),
        .re_i   (ram_read),
        .raddr_i(ram_line),
        .rdata_o(pad_stored[r])
    );
  end

  // Block 0 also keeps the user bits and the error flag of the line
  logic [BlockWidth+TagWidth:0] cipher_head_stored;

  ime_ram_1r1w #(
      .Depth(Lines),
      .Width(BlockWidth + TagWidth + 1)
  ) u_cipher_ram_head (
      .clk_i  (clk_i),
      .we_i   (rd_rsp_valid_i),
      .waddr_i(offset_t'(rd_rsp_i.tag)),
      .wdata_i({rd_rsp_i.error, rd_rsp_i.user, line_block(rd_rsp_i.data, 0)}),
      .re_i   (ram_read),
      .raddr_i(ram_line),
      .rdata_o(cipher_head_stored)
  );

  assign {error_stored, user_stored, cipher_stored[0]} = cipher_head_stored;

  for (genvar b = 1; b < DataBlocks; b++) begin : g_cipher_ram
    ime_ram_1r1w #(
        .Depth(Lines),
        .Width(BlockWidth)
    ) u_cipher_ram (
        .clk_i  (clk_i),
        .we_i   (rd_rsp_valid_i),
        .waddr_i(offset_t'(rd_rsp_i.tag)),
        .wdata_i(line_block(rd_rsp_i.data, b)),
        .re_i   (ram_read),
        .raddr_i(ram_line),
        .rdata_o(cipher_stored[b])
    );
  end

  // Lines whose data has arrived, in arrival order
  offset_t wait_line;
  logic    wait_valid;
  logic    wait_space;
  logic    wait_pop;

  logic [$clog2(Lines + 1)-1:0] unused_wait_count;

  ime_fifo #(
      .T    (offset_t),
      .Depth(Lines)
  ) u_wait_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rd_rsp_valid_i),
      .in_ready_o (wait_space),
      .in_data_i  (offset_t'(rd_rsp_i.tag)),
      .out_valid_o(wait_valid),
      .out_ready_i(wait_pop),
      .out_data_o (wait_line),
      .count_o    (unused_wait_count)
  );

  // Read register. The RAMs are read from a flop address and only into an empty check
  // stage, because the GHASH ready comes through the port shared with recovery too late for
  // the macro setup time. This costs a cycle a line, which the AES share hides.
  logic    next_valid_q;
  offset_t next_line_q;
  logic    next_free;

  // Check stage, which sends the old ciphertext and then the new one to GHASH
  logic    check_valid_q;
  logic    check_phase_q;
  offset_t check_line_q;
  logic    check_advance;
  logic    result_space;
  logic    ghash_grant;

  assign ram_read  = next_valid_q && !check_valid_q;
  assign ram_line  = next_line_q;
  assign next_free = !next_valid_q || !check_valid_q;
  assign wait_pop  = next_free && wait_valid &&
                     (pad_count_q[wait_line] == PadCountWidth'(PadsPerLine));

  assign ghash_req_valid_o = check_valid_q && (check_phase_q || result_space);
  assign ghash_grant = ghash_req_valid_o && ghash_req_ready_i;
  assign check_advance = ghash_grant && check_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q  <= 1'b0;
      next_line_q   <= '0;
      check_valid_q <= 1'b0;
      check_phase_q <= 1'b0;
      check_line_q  <= '0;
    end else begin
      if (next_free) begin
        next_valid_q <= wait_pop;
        next_line_q  <= wait_line;
      end
      if (ram_read) begin
        check_valid_q <= 1'b1;
        check_line_q  <= next_line_q;
      end else if (check_advance) begin
        check_valid_q <= 1'b0;
      end
      if (ghash_grant) check_phase_q <= !check_phase_q;
    end
  end

  logic    [DataBlocks-1:0][BlockWidth-1:0] new_blocks;
  result_t                                  result_in;

  always_comb begin
    for (int unsigned b = 0; b < DataBlocks; b++) begin
      new_blocks[b] = cipher_stored[b] ^ pad_stored[b+1] ^ pad_stored[PadBlocks+b+1];
    end
    ghash_req_o     = '0;
    ghash_req_o.tag = GhashTagWidth'({check_phase_q, check_line_q});
    if (check_phase_q) begin
      ghash_req_o.mask   = pad_stored[PadBlocks];
      ghash_req_o.cipher = new_blocks;
    end else begin
      ghash_req_o.mask     = pad_stored[0];
      ghash_req_o.check    = 1'b1;
      ghash_req_o.expected = user_stored;
      for (int unsigned b = 0; b < DataBlocks; b++) ghash_req_o.cipher[b] = cipher_stored[b];
    end
    result_in.line   = check_line_q;
    result_in.error  = error_stored;
    result_in.cipher = blocks_line(new_blocks);
  end

  // New ciphertext until both GHASH answers are back
  result_t result_head;
  logic    result_valid;
  logic    pair_pop;

  logic [$clog2(ResultDepth + 1)-1:0] unused_result_count;

  ime_fifo #(
      .T    (result_t),
      .Depth(ResultDepth)
  ) u_result_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (check_advance),
      .in_ready_o (result_space),
      .in_data_i  (result_in),
      .out_valid_o(result_valid),
      .out_ready_i(pair_pop),
      .out_data_o (result_head),
      .count_o    (unused_result_count)
  );

  // Answers come back in request order, the old check first
  logic     answer_second_q;
  logic     old_match_q;
  logic     verdict_push;
  logic     verdict_space;
  logic     verdict_valid;
  verdict_t verdict_in;
  verdict_t verdict_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_second_q <= 1'b0;
      old_match_q     <= 1'b0;
    end else if (ghash_rsp_valid_i) begin
      answer_second_q <= !answer_second_q;
      if (!answer_second_q) old_match_q <= ghash_rsp_i.match;
    end
  end

  assign verdict_push = ghash_rsp_valid_i && answer_second_q;
  assign verdict_in.match = old_match_q;
  assign verdict_in.tag = ghash_rsp_i.tag_value;

  logic [$clog2(ResultDepth + 1)-1:0] unused_verdict_count;

  ime_fifo #(
      .T    (verdict_t),
      .Depth(ResultDepth)
  ) u_verdict_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (verdict_push),
      .in_ready_o (verdict_space),
      .in_data_i  (verdict_in),
      .out_valid_o(verdict_valid),
      .out_ready_i(pair_pop),
      .out_data_o (verdict_head),
      .count_o    (unused_verdict_count)
  );

  // Write of a line that passed, a failed line stops the page. A write already offered
  // stays offered through a lock to keep the handshake.
  logic pair_valid;
  logic pair_pass;
  logic pair_fail;
  logic pair_drop;
  logic write_hold_q;

  assign pair_valid = result_valid && verdict_valid;
  assign pair_pass = !result_head.error && verdict_head.match;
  assign pair_fail = pair_valid && !pair_pass;
  assign pair_drop = pair_valid && pair_pass && abort && !write_hold_q;
  assign wr_req_valid_o = pair_valid && pair_pass && (!abort || write_hold_q);
  assign pair_pop = pair_fail || pair_drop || (wr_req_valid_o && wr_req_ready_i);

  always_comb begin
    wr_req_o      = '0;
    wr_req_o.tag  = MemTagWidth'(result_head.line);
    wr_req_o.line = {page_q, result_head.line};
    wr_req_o.data = result_head.cipher;
    wr_req_o.user = verdict_head.tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_hold_q <= 1'b0;
      aes_hold_q   <= 1'b0;
    end else begin
      write_hold_q <= wr_req_valid_o && !wr_req_ready_i;
      aes_hold_q   <= aes_req_valid_o && !aes_req_ready_i;
    end
  end

  // Page progress
  logic        page_finished;
  logic        abort_finished;
  line_count_t finished_add;

  assign finished_add   = line_count_t'(wr_rsp_valid_i) + line_count_t'(pair_fail || pair_drop);
  assign page_finished  = (finished_q == line_count_t'(Lines));
  assign abort_finished = abort && (finished_q == started_q) && !issue_second_q && !aes_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StateIdle;
      page_q         <= '0;
      old_major_q    <= '0;
      old_minor_q    <= '0;
      moved_valid_q  <= 1'b0;
      moved_q        <= '0;
      want_q         <= '0;
      scan_q         <= '0;
      failed_q       <= 1'b0;
      ok_q           <= 1'b0;
      started_q      <= '0;
      finished_q     <= '0;
      issue_second_q <= 1'b0;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (start) begin
            page_q        <= start_block_i;
            old_major_q   <= start_ctr_i.major;
            old_minor_q   <= start_ctr_i.minor;
            moved_valid_q <= 1'b1;
            moved_q       <= '0;
            want_q        <= '1;
            scan_q        <= '0;
            failed_q      <= 1'b0;
            ok_q          <= 1'b0;
            started_q     <= '0;
            finished_q    <= '0;
            state_q       <= start_bad ? StateDone : StateActive;
          end
        end
        StateActive: begin
          scan_q     <= scan_next;
          finished_q <= finished_q + finished_add;
          if (lock_grant) want_q[scan_q] <= 1'b0;
          if (read_push) started_q <= started_q + 1'b1;
          if (aes_grant) issue_second_q <= !issue_second_q;
          if (wr_rsp_valid_i) moved_q[offset_t'(wr_rsp_i.tag)] <= 1'b1;
          if (pair_fail) failed_q <= 1'b1;
          if (page_finished && !failed_q) begin
            ok_q    <= 1'b1;
            state_q <= StateDone;
          end else if (abort_finished) begin
            state_q <= StateDone;
          end
        end
        StateDone: begin
          if (done_ready_i) state_q <= StateIdle;
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  assign start_ready_o = (state_q == StateIdle) && !stop_i;
  assign page_valid_o  = (state_q == StateActive);
  assign page_o        = page_q;
  assign held_o        = (state_q == StateActive) ? ~moved_q : '0;
  assign moved_valid_o = moved_valid_q;
  assign moved_page_o  = page_q;
  assign moved_major_o = old_major_q;
  assign moved_o       = moved_q;
  assign done_valid_o  = (state_q == StateDone);
  assign done_block_o  = page_q;
  assign done_major_o  = new_major;
  assign done_ok_o     = ok_q;
  assign busy_o        = (state_q != StateIdle);

  // Faults, a failed check or a counter at its end locks, a write error does not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_o <= '0;
    end else begin
      fault_o <= '0;
      if (start && start_bad) begin
        fault_o.kind  <= FaultCounter;
        fault_o.index <= LineIdxWidth'(start_block_i);
      end else if (pair_fail) begin
        fault_o.kind  <= FaultDataTag;
        fault_o.index <= {page_q, result_head.line};
      end else if (wr_rsp_valid_i && wr_rsp_i.error) begin
        fault_o.kind  <= FaultMemError;
        fault_o.index <= {page_q, offset_t'(wr_rsp_i.tag)};
      end
    end
  end

  // The write and the data only carry their line
  logic unused_rsp;
  assign unused_rsp = ^{wr_rsp_i.tag[MemTagWidth-1:OffsetWidth],
                        rd_rsp_i.tag[MemTagWidth-1:OffsetWidth],
                        ghash_rsp_i.tag, start_ctr_i.zero};

`ifndef SYNTHESIS
  logic [Lines-1:0] reading_q;
  logic [Lines-1:0] writing_q;

  // Memory requests and GHASH lines outstanding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= '0;
      writing_q <= '0;
    end else begin
      if (rd_req_valid_o && rd_req_ready_i) reading_q[offset_t'(rd_req_o.tag)] <= 1'b1;
      if (rd_rsp_valid_i) reading_q[offset_t'(rd_rsp_i.tag)] <= 1'b0;
      if (wr_req_valid_o && wr_req_ready_i) writing_q[offset_t'(wr_req_o.tag)] <= 1'b1;
      if (wr_rsp_valid_i) writing_q[offset_t'(wr_rsp_i.tag)] <= 1'b0;
    end
  end

  start_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_valid_i && !start_ready_o && !stop_i |=> start_valid_i)
  else $error("ime_reenc hand-off dropped before it was taken");

  aes_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   aes_req_valid_o && !aes_req_ready_i |=>
                   aes_req_valid_o && $stable(
      aes_req_o
  ))
  else $error("ime_reenc pad request changed while stalled");

  rd_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ))
  else $error("ime_reenc read changed while stalled");

  wr_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ))
  else $error("ime_reenc write changed while stalled");

  ghash_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_req_valid_o && !ghash_req_ready_i |=> ghash_req_valid_o && $stable(
      ghash_req_o
  ))
  else $error("ime_reenc GHASH request changed while stalled");

  done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && !done_ready_i |=> done_valid_o && $stable(
      {done_block_o, done_major_o, done_ok_o}
  ))
  else $error("ime_reenc completion changed before it was taken");

  data_only_when_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_rsp_valid_i |-> reading_q[offset_t'(rd_rsp_i.tag)])
  else $error("ime_reenc data for a line without a read");

  b_only_when_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_rsp_valid_i |-> writing_q[offset_t'(wr_rsp_i.tag)])
  else $error("ime_reenc write response for a line without a write");

  logic pad_repeat;

  always_comb begin
    pad_repeat = 1'b0;
    for (int unsigned p = 0; p < Pipes; p++) begin
      for (int unsigned q = p + 1; q < Pipes; q++) begin
        if (aes_rsp_valid_i[p] && aes_rsp_valid_i[q] &&
            (aes_rsp_i[p].tag[OffsetWidth] == aes_rsp_i[q].tag[OffsetWidth]) &&
            (aes_rsp_i[p].index == aes_rsp_i[q].index))
          pad_repeat = 1'b1;
      end
    end
  end

  scan_finds_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (want_q != '0) |-> want_q[scan_next])
  else $error("ime_reenc lock scan moved to a line it does not want");

  pad_index_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pad_repeat)
  else $error("ime_reenc two pad blocks for one RAM in a cycle");

  pad_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (aes_rsp_valid_i != '0) |-> (pad_write != '0))
  else $error("ime_reenc pad block index out of range");

  wait_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_rsp_valid_i |-> wait_space)
  else $error("ime_reenc wait queue overflow");

  verdict_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_push |-> verdict_space)
  else $error("ime_reenc verdict queue overflow");

  answer_has_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_rsp_valid_i && answer_second_q |-> result_valid || check_advance)
  else $error("ime_reenc GHASH answer without a line");

  answers_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_rsp_valid_i |-> ghash_rsp_i.tag[OffsetWidth] == answer_second_q)
  else $error("ime_reenc GHASH answers out of order");

  finished_within_started :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finished_q <= started_q)
  else $error("ime_reenc more lines finished than started");

  moved_only_when_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o |-> !want_q[offset_t'(wr_req_o.tag)])
  else $error("ime_reenc line written without its lock");

  no_write_after_failure :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o && !write_hold_q |-> !failed_q)
  else $error("ime_reenc line written after a failed check");
`endif

endmodule
