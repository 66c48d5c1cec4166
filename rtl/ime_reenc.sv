// Page re-encryption under the next major

// The counter cache hands over a page whose minor would pass its largest value. We hold its
// 64 lines against new host requests, take each line's lock as soon as no earlier request
// needs it, and ask for the line's old and new pads, with the memory read following the old
// pads' grant. Lines and pads wait in the line store. A line whose data and pads are in is
// read from the store once for its old tag check, once more for its new tag and a third
// time for its write, and its B marks it moved and releases its lock. The page goes back to
// the counter cache once all 64 lines have moved. A lock does not stop a page in progress,
// because its moved lines are covered by no block until the page is committed. Every line
// that fails its check is read once more, and only a second failure of the same line gives
// the page up, as does a failed counter-block or node check, after which nothing is
// committed any more.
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
    // Region locked, a counter-block or node check failed, and no new page during a drain
    input  logic                                             lock_i,
    input  logic                                             meta_fail_i,
    input  logic                                             stop_i,
    // Hand-off from the counter cache, whose block stays as handed over until the page is done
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
    output logic                                             gave_up_o,
    output logic                                             busy_o,
    output fault_t                                           fault_o
);

  import ime_pkg::*;

  localparam int unsigned PadBlocks = 5;
  localparam int unsigned DataBlocks = 4;
  localparam int unsigned LineCountWidth = $clog2(Lines + 1);
  // Lines between their check and their write, whose new tags wait in the tag RAM
  localparam int unsigned TaggedDepth = (Pipes > 1) ? 4 : 2;
  localparam int unsigned TaggedCountWidth = $clog2(TaggedDepth + 1);
  // The low bits of a major count re-encryptions, the bits above hold the format generation
  localparam int unsigned CountBits = MajorWidth - GenerationWidth;

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [BlockWidth-1:0] block_t;
  typedef logic [LineCountWidth-1:0] line_count_t;
  typedef logic [Lines-1:0] lines_t;

  typedef enum logic [1:0] {
    StateIdle,
    StateActive,
    StateDone
  } state_e;

  typedef struct packed {
    offset_t                  line;
    logic [MaxMinorWidth-1:0] minor;
  } issue_t;

  function automatic lines_t line_bit(logic valid, offset_t line);
    return valid ? (lines_t'(1) << line) : '0;
  endfunction

  // Page state
  state_e                state_q;
  logic [BlockIdxWidth-1:0] page_q;
  logic [MajorWidth-1:0] old_major_q;
  logic                  moved_valid_q;
  lines_t                moved_q;
  lines_t                want_q;
  offset_t               scan_q;
  logic                  failed_q;
  logic                  ok_q;
  line_count_t           started_q;
  line_count_t           finished_q;
  logic                  abort;
  logic                  start;
  logic                  start_bad;
  logic [MajorWidth-1:0] new_major;

  assign new_major = old_major_q + 1'b1;
  assign abort = failed_q || meta_fail_i;
  assign start = start_valid_i && start_ready_o;
  assign start_bad = (start_ctr_i.major[CountBits-1:0] == '1);

  // ---------------------------------------------------------------------------------------
  // Line locks
  // ---------------------------------------------------------------------------------------

  logic lock_grant;
  logic issue_space;

  assign lock_valid_o = (state_q == StateActive) && !abort && want_q[scan_q] && issue_space;
  assign lock_line_o  = scan_q;
  assign lock_grant   = lock_valid_o && lock_free_i;

  offset_t scan_next;

  ime_reenc_scan #(
      .Lines(Lines)
  ) u_scan (
      .want_i(want_q),
      .scan_i(scan_q),
      .next_o(scan_next)
  );

  // ---------------------------------------------------------------------------------------
  // Pads and reads
  // ---------------------------------------------------------------------------------------

  // A granted line waits here with its old minor, read from the held block
  issue_t issue_in;
  issue_t issue_head;
  logic   issue_valid;
  logic   issue_second_q;
  logic   issue_pop;
  logic   read_space;
  logic   aes_grant;
  logic   aes_hold_q;
  iv_t    issue_iv;

  logic [1:0] unused_issue_count;

  assign issue_in.line  = scan_q;
  assign issue_in.minor = start_ctr_i.minor[scan_q];

  // Lines granted before an abort are dropped with the page
  ime_fifo #(
      .T    (issue_t),
      .Depth(2)
  ) u_issue_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (state_q == StateDone),
      .in_valid_i (lock_grant),
      .in_ready_o (issue_space),
      .in_data_i  (issue_in),
      .out_valid_o(issue_valid),
      .out_ready_i(issue_pop),
      .out_data_o (issue_head),
      .count_o    (unused_issue_count)
  );

  // A line that failed its check is read again, and its pads are still in the store
  logic          retry_waiting;
  offset_t       retry_line;
  offset_t       fail_line;
  logic          retry_push;
  logic          read_first;
  logic          fail_report;
  logic    [1:0] given_up;

  // Old pads first, with the memory read following their grant, then the new pads. A line
  // whose old pads were granted always gets its new pads, so an abort never strands it, and
  // a request already offered stays offered. A waiting re-read holds back the next old pads.
  assign aes_req_valid_o = issue_valid && (issue_second_q || aes_hold_q ||
                                           (!abort && read_space && !retry_waiting));
  assign aes_grant = aes_req_valid_o && aes_req_ready_i;
  assign issue_pop = aes_grant && issue_second_q;

  always_comb begin
    issue_iv.line  = {page_q, issue_head.line};
    issue_iv.major = issue_second_q ? new_major : old_major_q;
    issue_iv.minor = issue_second_q ? '0 : issue_head.minor;
    aes_req_o      = '0;
    aes_req_o.kind = AesCtr5;
    aes_req_o.key  = KeyData;
    aes_req_o.tag  = AesTagWidth'({issue_second_q, issue_head.line});
    aes_req_o.msg  = CmacMsgWidth'(issue_iv);
  end

  offset_t read_line;
  logic    read_push;

  logic [1:0] unused_read_count;

  assign read_first = aes_grant && !issue_second_q;
  assign retry_push = retry_waiting && read_space && !(aes_req_valid_o && !issue_second_q);
  assign read_push  = read_first || retry_push;

  ime_fifo #(
      .T    (offset_t),
      .Depth(2)
  ) u_read_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_push),
      .in_ready_o (read_space),
      .in_data_i  (retry_push ? retry_line : issue_head.line),
      .out_valid_o(rd_req_valid_o),
      .out_ready_i(rd_req_ready_i),
      .out_data_o (read_line),
      .count_o    (unused_read_count)
  );

  always_comb begin
    rd_req_o      = '0;
    rd_req_o.tag  = MemTagWidth'(read_line);
    rd_req_o.line = {page_q, read_line};
  end

  // ---------------------------------------------------------------------------------------
  // Line store, pad set 0 under the old counter and set 1 under the new
  // ---------------------------------------------------------------------------------------

  logic [ Pipes-1:0][          0:0] lane_set;
  logic [ Pipes-1:0][OffsetWidth-1:0] lane_line;
  logic [ Pipes-1:0][          2:0] lane_index;
  logic [ Pipes-1:0][ BlockWidth-1:0] lane_block;
  logic [       1:0]                pads_done;
  logic [       1:0][OffsetWidth-1:0] pads_done_line;
  logic                             ram_read_q;
  offset_t                          ram_line_q;
  logic                             ram_write_q;
  block_t [DataBlocks-1:0]          cipher_stored;
  logic [TagWidth-1:0]              user_stored;
  logic                             error_stored;
  block_t [1:0][PadBlocks-1:0]      pad_stored;

  always_comb begin
    for (int p = 0; p < Pipes; p++) begin
      lane_set[p]   = aes_rsp_i[p].tag[OffsetWidth];
      lane_line[p]  = offset_t'(aes_rsp_i[p].tag);
      lane_index[p] = aes_rsp_i[p].index;
      lane_block[p] = aes_rsp_i[p].block;
    end
  end

  ime_line_store #(
      .Rows   (Lines),
      .PadSets(2),
      .Lanes  (Pipes)
  ) u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pad_valid_i   (aes_rsp_valid_i),
      .pad_set_i     (lane_set),
      .pad_row_i     (lane_line),
      .pad_index_i   (lane_index),
      .pad_block_i   (lane_block),
      .pad_done_o    (pads_done),
      .pad_done_row_o(pads_done_line),
      .line_valid_i  (rd_rsp_valid_i),
      .line_row_i    (offset_t'(rd_rsp_i.tag)),
      .line_data_i   (rd_rsp_i.data),
      .line_user_i   (rd_rsp_i.user),
      .line_error_i  (rd_rsp_i.error),
      .read_i        (ram_read_q),
      .read_row_i    (ram_line_q),
      .cipher_o      (cipher_stored),
      .user_o        (user_stored),
      .error_o       (error_stored),
      .pad_o         (pad_stored)
  );

  // A line is ready once its data and both pad jobs are in. The pads stay marked until the
  // page is done, so a line read again is ready with its data.
  lines_t data_in_q;
  lines_t old_pads_q;
  lines_t new_pads_q;
  lines_t ready;
  logic   ready_any;
  offset_t ready_line;
  logic   check_take;

  lines_t page_clear;

  assign page_clear = {Lines{state_q == StateDone}};
  assign ready = data_in_q & old_pads_q & new_pads_q;
  assign ready_any = (ready != '0);

  always_comb begin
    ready_line = '0;
    for (int j = Lines - 1; j >= 0; j--) begin
      if (ready[j]) ready_line = offset_t'(j);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_in_q  <= '0;
      old_pads_q <= '0;
      new_pads_q <= '0;
    end else begin
      data_in_q  <= (data_in_q | line_bit(rd_rsp_valid_i, offset_t'(rd_rsp_i.tag))) &
                    ~line_bit(check_take, ready_line);
      old_pads_q <= (old_pads_q | line_bit(pads_done[0], pads_done_line[0])) & ~page_clear;
      new_pads_q <= (new_pads_q | line_bit(pads_done[1], pads_done_line[1])) & ~page_clear;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Store reads: the old check, the new tag, the write
  // ---------------------------------------------------------------------------------------

  // The store is read from registers into an empty output stage, because the GHASH and
  // write readies arrive too late for the macro pins. The output holds until the next read.
  // A line goes through the output stage twice, first as phase 0 (old ciphertext, old tag
  // mask, checked against the stored tag) and phase 1 (new ciphertext and tag mask), later
  // as a write.
  logic    out_valid_q;
  logic    out_write_q;
  logic    out_phase_q;
  offset_t out_line_q;
  logic    out_leave;
  logic    out_fail;
  logic    out_drop;
  logic    ghash_hold_q;
  logic    write_hold_q;
  logic    ghash_grant;
  logic    write_grant;
  logic    port_free;
  logic    write_take;
  logic    write_drop;
  logic    check_drop;

  // Lines with their new tag, waiting for their write
  offset_t tagged_head;
  logic [TagWidth-1:0] tag_stored;
  logic    tagged_push;
  logic    tagged_pop;
  logic    tagged_valid;
  logic    tagged_space;
  logic    tagged_busy;
  logic    [TaggedCountWidth-1:0] checking_q;
  logic    [TaggedCountWidth-1:0] unused_tagged_count;
  logic    [1:0] checks_ended;

  assign port_free   = !ram_read_q && (!out_valid_q || out_leave);
  assign tagged_busy = (ram_read_q && ram_write_q) || (out_valid_q && out_write_q);
  assign write_take  = !abort && port_free && tagged_valid && !tagged_busy;
  assign check_take  = ready_any && (abort || (port_free && !write_take &&
                                               checking_q != TaggedCountWidth'(TaggedDepth)));
  assign check_drop  = check_take && abort;
  assign write_drop  = abort && tagged_valid && !tagged_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_read_q  <= 1'b0;
      ram_write_q <= 1'b0;
      ram_line_q  <= '0;
    end else begin
      ram_read_q  <= write_take || (check_take && !abort);
      ram_write_q <= write_take;
      ram_line_q  <= write_take ? tagged_head : ready_line;
    end
  end

  // Output stage
  logic [DataBlocks-1:0][BlockWidth-1:0] new_blocks;

  always_comb begin
    for (int unsigned b = 0; b < DataBlocks; b++) begin
      new_blocks[b] = cipher_stored[b] ^ pad_stored[0][b+1] ^ pad_stored[1][b+1];
    end
  end

  assign out_fail = out_valid_q && !out_write_q && !out_phase_q && error_stored;
  assign out_drop = out_valid_q && abort && !out_fail &&
                    (out_write_q ? !write_hold_q : (!out_phase_q && !ghash_hold_q));

  assign ghash_req_valid_o = out_valid_q && !out_write_q && !out_fail &&
                             (out_phase_q || !out_drop);
  assign ghash_grant = ghash_req_valid_o && ghash_req_ready_i;

  always_comb begin
    ghash_req_o     = '0;
    ghash_req_o.tag = GhashTagWidth'({out_phase_q, out_line_q});
    ghash_req_o.check    = !out_phase_q;
    ghash_req_o.expected = user_stored;
    if (out_phase_q) begin
      ghash_req_o.mask   = pad_stored[1][0];
      ghash_req_o.cipher = new_blocks;
    end else begin
      ghash_req_o.mask   = pad_stored[0][0];
      ghash_req_o.cipher = cipher_stored;
    end
  end

  assign wr_req_valid_o = out_valid_q && out_write_q && !out_drop;
  assign write_grant = wr_req_valid_o && wr_req_ready_i;

  always_comb begin
    wr_req_o      = '0;
    wr_req_o.tag  = MemTagWidth'(out_line_q);
    wr_req_o.line = {page_q, out_line_q};
    wr_req_o.data = blocks_line(new_blocks);
    wr_req_o.user = tag_stored;
  end

  assign out_leave = out_fail || out_drop || write_grant || (ghash_grant && out_phase_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_write_q  <= 1'b0;
      out_phase_q  <= 1'b0;
      out_line_q   <= '0;
      ghash_hold_q <= 1'b0;
      write_hold_q <= 1'b0;
    end else begin
      if (ram_read_q) begin
        out_valid_q <= 1'b1;
        out_write_q <= ram_write_q;
        out_phase_q <= 1'b0;
        out_line_q  <= ram_line_q;
      end else if (out_leave) begin
        out_valid_q <= 1'b0;
      end else if (ghash_grant) begin
        out_phase_q <= 1'b1;
      end
      ghash_hold_q <= ghash_req_valid_o && !ghash_req_ready_i;
      write_hold_q <= wr_req_valid_o && !wr_req_ready_i;
    end
  end

  // GHASH answers come back in request order, the old check first
  logic answer_second_q;
  logic old_match_q;
  logic answer_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_second_q <= 1'b0;
      old_match_q     <= 1'b0;
    end else if (ghash_rsp_valid_i) begin
      answer_second_q <= !answer_second_q;
      if (!answer_second_q) old_match_q <= ghash_rsp_i.match;
    end
  end

  assign tagged_push   = ghash_rsp_valid_i && answer_second_q && old_match_q;
  assign answer_fail   = ghash_rsp_valid_i && answer_second_q && !old_match_q;
  assign tagged_pop    = write_grant || write_drop || (out_drop && out_write_q);

  // New tags by line, read with the line for its write
  ime_ram_1r1w #(
      .Depth(Lines),
      .Width(TagWidth)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .we_i   (tagged_push),
      .waddr_i(offset_t'(ghash_rsp_i.tag)),
      .wdata_i(ghash_rsp_i.tag_value),
      .re_i   (ram_read_q),
      .raddr_i(ram_line_q),
      .rdata_o(tag_stored)
  );

  ime_fifo #(
      .T    (offset_t),
      .Depth(TaggedDepth)
  ) u_tagged_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (tagged_push),
      .in_ready_o (tagged_space),
      .in_data_i  (offset_t'(ghash_rsp_i.tag)),
      .out_valid_o(tagged_valid),
      .out_ready_i(tagged_pop),
      .out_data_o (tagged_head),
      .count_o    (unused_tagged_count)
  );

  // Lines from their check to their write, which bounds the tagged queue
  assign checks_ended = 2'(tagged_pop) + 2'(answer_fail) +
                        2'(out_valid_q && !out_write_q && !out_phase_q && (out_fail || out_drop));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checking_q <= '0;
    end else begin
      checking_q <= checking_q + TaggedCountWidth'(check_take && !abort) -
                    TaggedCountWidth'(checks_ended);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Page progress
  // ---------------------------------------------------------------------------------------

  logic        page_finished;
  logic        abort_finished;
  line_count_t finished_add;

  ime_reenc_retry #(
      .Lines(Lines)
  ) u_retry (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .abort_i       (abort),
      .out_fail_i    (out_fail),
      .out_line_i    (out_line_q),
      .answer_fail_i (answer_fail),
      .answer_line_i (offset_t'(ghash_rsp_i.tag)),
      .report_o      (fail_report),
      .waiting_o     (retry_waiting),
      .waiting_line_o(retry_line),
      .push_i        (retry_push),
      .given_up_o    (given_up)
  );

  // A failed check ends its line only when its re-read is refused, a cycle later
  assign finished_add   = line_count_t'(wr_rsp_valid_i) + line_count_t'(check_drop) +
                          line_count_t'(write_drop) + line_count_t'(out_drop && !out_write_q) +
                          line_count_t'(out_drop && out_write_q) + line_count_t'(given_up);
  assign page_finished  = (finished_q == line_count_t'(Lines));
  assign abort_finished = abort && (finished_q == started_q) && !issue_second_q && !aes_hold_q;
  assign fail_line      = out_fail ? out_line_q : offset_t'(ghash_rsp_i.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StateIdle;
      page_q         <= '0;
      old_major_q    <= '0;
      moved_valid_q  <= 1'b0;
      moved_q        <= '0;
      want_q         <= '0;
      scan_q         <= '0;
      failed_q       <= 1'b0;
      ok_q           <= 1'b0;
      started_q      <= '0;
      finished_q     <= '0;
      issue_second_q <= 1'b0;
      aes_hold_q     <= 1'b0;
    end else begin
      aes_hold_q <= aes_req_valid_o && !aes_req_ready_i;
      unique case (state_q)
        // A page handed over under lock is given up at once, its waiting writes are refused
        StateIdle: begin
          if (start) begin
            page_q        <= start_block_i;
            old_major_q   <= start_ctr_i.major;
            moved_valid_q <= 1'b1;
            moved_q       <= '0;
            want_q        <= '1;
            scan_q        <= '0;
            failed_q      <= 1'b0;
            ok_q          <= 1'b0;
            started_q     <= '0;
            finished_q    <= '0;
            state_q       <= (start_bad || lock_i) ? StateDone : StateActive;
          end
        end
        StateActive: begin
          scan_q     <= scan_next;
          finished_q <= finished_q + finished_add;
          want_q     <= want_q & ~line_bit(lock_grant, scan_q);
          moved_q    <= moved_q | line_bit(wr_rsp_valid_i, offset_t'(wr_rsp_i.tag));
          if (read_first) started_q <= started_q + 1'b1;
          if (aes_grant) issue_second_q <= !issue_second_q;
          if (given_up != '0) failed_q <= 1'b1;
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

  // A given-up page leaves moved lines under (major+1, 0) that no block covers. Any later
  // record would let a restored copy of the old page pass recovery and hand those IVs out
  // again, so the flag bars every record until reset.
  logic gave_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gave_up_q <= 1'b0;
    end else if (given_up != '0) begin
      gave_up_q <= 1'b1;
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
  assign gave_up_o     = gave_up_q;
  assign busy_o        = (state_q != StateIdle);

  // ---------------------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------------------

  // A failed check or a counter at its end locks, a write error does not. Only the first
  // failed line of a page is reported, the index names the page or one of its lines.
  fault_kind_e fault_kind_q;
  logic        fault_page_q;
  offset_t     fault_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_kind_q <= FaultNone;
      fault_page_q <= 1'b0;
      fault_line_q <= '0;
    end else begin
      fault_kind_q <= FaultNone;
      fault_page_q <= 1'b0;
      if (start && start_bad) begin
        fault_kind_q <= FaultCounter;
        fault_page_q <= 1'b1;
      end else if (fail_report) begin
        fault_kind_q <= FaultDataTag;
        fault_line_q <= fail_line;
      end else if (wr_rsp_valid_i && wr_rsp_i.error) begin
        fault_kind_q <= FaultMemError;
        fault_line_q <= offset_t'(wr_rsp_i.tag);
      end
    end
  end

  always_comb begin
    fault_o       = '0;
    fault_o.kind  = fault_kind_q;
    fault_o.index = fault_page_q ? LineIdxWidth'(page_q) : {page_q, fault_line_q};
  end

  // The write and the data only carry their line, the pad sets have no further use for the
  // header of a GHASH answer
  logic unused_rsp;
  assign unused_rsp = ^{wr_rsp_i.tag[MemTagWidth-1:OffsetWidth],
                        rd_rsp_i.tag[MemTagWidth-1:OffsetWidth],
                        ghash_rsp_i.tag[GhashTagWidth-1:OffsetWidth], start_ctr_i.zero,
                        tagged_space};

`ifndef SYNTHESIS
  logic [Lines-1:0] reading_q;
  logic [Lines-1:0] writing_q;

  // Memory requests outstanding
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

  // The old minors are read from the counter cache's block while lines are issued
  minors_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (state_q == StateActive) |-> $stable(start_ctr_i.minor))
  else $error("ime_reenc handed-over minors changed before the page was done");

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

  scan_finds_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (want_q != '0) |-> want_q[scan_next])
  else $error("ime_reenc lock scan moved to a line it does not want");

  // A pad job ends with its last counter block, so no block of it may follow
  for (genvar p = 0; p < Pipes; p++) begin : g_pad_order
    pads_end_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     aes_rsp_valid_i[p] |-> !(lane_set[p][0] ? new_pads_q[lane_line[p]] :
                                                               old_pads_q[lane_line[p]]))
    else $error("ime_reenc pad block after the last one of its job");
  end

  arrivals_clear_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start |-> (data_in_q | old_pads_q | new_pads_q) == '0)
  else $error("ime_reenc page started with a line still in the store");

  tagged_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tagged_push |-> tagged_space)
  else $error("ime_reenc tagged queue overflow");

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

  write_names_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o |-> tagged_valid && tagged_head == out_line_q)
  else $error("ime_reenc write without its tag");

  waiting_empty_when_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> !retry_waiting)
  else $error("ime_reenc page done with a re-read still waiting");

  gave_up_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gave_up_o |=> gave_up_o)
  else $error("ime_reenc given-up flag cleared before reset");

  no_write_after_failure :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_req_valid_o && !write_hold_q |-> !failed_q)
  else $error("ime_reenc line written after a failed check");
`endif

endmodule
