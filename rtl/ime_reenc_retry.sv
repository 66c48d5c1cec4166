// Re-reads of lines that failed their check during page re-encryption

// Every line of a page may be read once more after a failed check, so that a bit flipped on
// the bus does not cost the page. A failure is decided a cycle after it is seen, which keeps
// the lookup of the re-read set off the GHASH answer's path. A line not yet re-read joins the
// waiting set, whose lowest line goes to the read queue first. A second failure of a line, or
// any failure once the page aborts, gives the line up.
module ime_reenc_retry #(
    parameter int unsigned Lines = ime_pkg::LinesPerPage,
    localparam int unsigned OffsetWidth = $clog2(Lines)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic                   abort_i,
    // Failed checks, at the output stage and at the GHASH answer, in one cycle
    input  logic                   out_fail_i,
    input  logic [OffsetWidth-1:0] out_line_i,
    input  logic                   answer_fail_i,
    input  logic [OffsetWidth-1:0] answer_line_i,
    // First failed check of the page, to be reported
    output logic                   report_o,
    // Lowest waiting re-read, taken by the read queue
    output logic                   waiting_o,
    output logic [OffsetWidth-1:0] waiting_line_o,
    input  logic                   push_i,
    // Failed checks decided without a re-read, which end their line
    output logic [            1:0] given_up_o
);

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [Lines-1:0] lines_t;

  function automatic lines_t line_bit(logic valid, offset_t line);
    return valid ? (lines_t'(1) << line) : '0;
  endfunction

  // Failures of the last cycle
  logic    out_fail_q;
  offset_t out_line_q;
  logic    answer_fail_q;
  offset_t answer_line_q;
  logic    reported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_fail_q    <= 1'b0;
      out_line_q    <= '0;
      answer_fail_q <= 1'b0;
      answer_line_q <= '0;
      reported_q    <= 1'b0;
    end else begin
      out_fail_q    <= out_fail_i;
      answer_fail_q <= answer_fail_i;
      if (out_fail_i) out_line_q <= out_line_i;
      if (answer_fail_i) answer_line_q <= answer_line_i;
      if (start_i) reported_q <= 1'b0;
      else if (out_fail_i || answer_fail_i) reported_q <= 1'b1;
    end
  end

  assign report_o = (out_fail_i || answer_fail_i) && !reported_q;

  // Take decisions
  lines_t waiting_q;
  lines_t reread_q;
  logic   out_take;
  logic   answer_take;

  assign out_take    = out_fail_q && !reread_q[out_line_q] && !abort_i;
  assign answer_take = answer_fail_q && !reread_q[answer_line_q] && !abort_i;
  assign given_up_o  = 2'(out_fail_q && !out_take) + 2'(answer_fail_q && !answer_take);

  // Lowest waiting line
  always_comb begin
    waiting_line_o = '0;
    for (int j = Lines - 1; j >= 0; j--) begin
      if (waiting_q[j]) waiting_line_o = offset_t'(j);
    end
  end

  assign waiting_o = (waiting_q != '0);

  // Waiting and re-read sets
  lines_t taken;

  assign taken = line_bit(out_take, out_line_q) | line_bit(answer_take, answer_line_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      reread_q  <= '0;
    end else if (start_i) begin
      waiting_q <= '0;
      reread_q  <= '0;
    end else begin
      waiting_q <= (waiting_q & ~line_bit(push_i, waiting_line_o)) | taken;
      reread_q  <= reread_q | taken;
    end
  end

`ifndef SYNTHESIS
  lines_t failed_now;
  lines_t failed_seen_q;
  lines_t pushed_seen_q;

  assign failed_now = line_bit(out_fail_i, out_line_i) | line_bit(answer_fail_i, answer_line_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_seen_q <= '0;
      pushed_seen_q <= '0;
    end else if (start_i) begin
      failed_seen_q <= '0;
      pushed_seen_q <= '0;
    end else begin
      failed_seen_q <= failed_seen_q | failed_now;
      pushed_seen_q <= pushed_seen_q | line_bit(push_i, waiting_line_o);
    end
  end

  two_fails_two_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_fail_i && answer_fail_i |-> out_line_i != answer_line_i)
  else $error("ime_reenc_retry one line failed twice in a cycle");

  push_only_when_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> waiting_o)
  else $error("ime_reenc_retry re-read pushed with none waiting");

  push_only_after_failure :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> failed_seen_q[waiting_line_o])
  else $error("ime_reenc_retry re-read pushed for a line that did not fail");

  reread_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !pushed_seen_q[waiting_line_o])
  else $error("ime_reenc_retry line re-read twice in a page");

  waiting_within_reread :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting_q & ~reread_q) == '0)
  else $error("ime_reenc_retry waiting line not marked as re-read");

  no_failure_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   start_i |-> !out_fail_q && !answer_fail_q && waiting_q == '0)
  else $error("ime_reenc_retry page started with a failure undecided");
`endif

endmodule
