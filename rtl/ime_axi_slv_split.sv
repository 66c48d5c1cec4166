// Cuts one AXI burst a time into per-line segments, one segment a cycle. INCR and large
// WRAP bursts give one segment for each run of beats in one line, so a WRAP burst that
// starts inside a line visits that line twice. A FIXED burst, a WRAP burst of at most a
// line and a burst answered with an error are one segment each.

module ime_axi_slv_split
  import ime_axi_slv_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     burst_valid_i,
    output logic     burst_ready_o,
    input  burst_t   burst_i,
    output logic     segment_valid_o,
    input  logic     segment_ready_i,
    output segment_t segment_o
);

  localparam int unsigned LineLog2 = $clog2(ime_pkg::LineBytes);
  localparam int unsigned PageLines = 64;
  localparam int unsigned PageLineWidth = $clog2(PageLines);
  localparam int unsigned ContainerWidth = 4;

  // Beats of a segment starting at offset: up to the line end, or all that remain
  function automatic logic [BeatCountWidth-1:0] segment_beats(
      logic [OffsetWidth-1:0] offset, logic [SizeWidth-1:0] size,
      logic [BeatCountWidth-1:0] remaining, logic whole);
    logic [OffsetWidth-1:0] aligned;
    logic [  OffsetWidth:0] to_line_end;
    aligned = offset & ({OffsetWidth{1'b1}} << size);
    to_line_end = ((OffsetWidth + 1)'(ime_pkg::LineBytes) - {1'b0, aligned}) >> size;
    if (whole || (BeatCountWidth'(to_line_end) >= remaining)) begin
      return remaining;
    end
    return BeatCountWidth'(to_line_end);
  endfunction

  // Burst being cut, and the segment at its current position
  logic                                            active_q;
  logic                [ ime_pkg::HostIdWidth-1:0] id_q;
  logic                [ime_pkg::LineIdxWidth-1:0] line_q;
  logic                [          OffsetWidth-1:0] offset_q;
  logic                [            SizeWidth-1:0] size_q;
  ime_pkg::axi_burst_e                             kind_q;
  logic                [       BeatCountWidth-1:0] remaining_q;
  logic                [       BeatCountWidth-1:0] beats_q;
  logic                                            last_q;
  logic                [          OffsetWidth-1:0] wrap_q;
  logic                [       ContainerWidth-1:0] container_q;
  logic                                            first_q;
  ime_pkg::axi_resp_e                              resp_q;

  logic                                            advance;
  logic                                            load;

  assign segment_valid_o = active_q;
  assign segment_o = '{
          id: id_q,
          line: line_q,
          offset: offset_q,
          size: size_q,
          wrap: wrap_q,
          beats: beats_q,
          first: first_q,
          last: last_q,
          resp: resp_q
      };

  assign advance = active_q && segment_ready_i;
  assign burst_ready_o = !active_q || (advance && last_q);
  assign load = burst_valid_i && burst_ready_o;

  // INCR stays inside its 4 KiB page and a large WRAP inside its container
  logic [ime_pkg::LineIdxWidth-1:0] next_line;
  logic [       BeatCountWidth-1:0] next_remaining;
  logic [       BeatCountWidth-1:0] next_beats;

  always_comb begin
    next_line = line_q;
    if (kind_q == ime_pkg::AxiBurstWrap) begin
      next_line[ContainerWidth-1:0] = (line_q[ContainerWidth-1:0] & ~container_q) |
          ((line_q[ContainerWidth-1:0] + 1'b1) & container_q);
    end else begin
      next_line[PageLineWidth-1:0] = line_q[PageLineWidth-1:0] + 1'b1;
    end
  end

  assign next_remaining = remaining_q - beats_q;
  assign next_beats = segment_beats('0, size_q, next_remaining, 1'b0);

  // Burst shape at load
  logic [               2:0] len_log2;
  logic [               3:0] container_log2;
  logic                      small_wrap;
  logic                      whole;
  logic [BeatCountWidth-1:0] load_beats;
  logic [BeatCountWidth-1:0] load_remaining;

  always_comb begin
    if (burst_i.len[3]) begin
      len_log2 = 3'd4;
    end else if (burst_i.len[2]) begin
      len_log2 = 3'd3;
    end else if (burst_i.len[1]) begin
      len_log2 = 3'd2;
    end else begin
      len_log2 = 3'd1;
    end
  end

  assign container_log2 = 4'(burst_i.size) + 4'(len_log2);
  assign small_wrap = (burst_i.burst == ime_pkg::AxiBurstWrap) && (container_log2 <= 4'(LineLog2));
  assign whole = (burst_i.resp != ime_pkg::AxiOkay) || small_wrap ||
      (burst_i.burst == ime_pkg::AxiBurstFixed);
  assign load_remaining = BeatCountWidth'(burst_i.len) + 1'b1;
  assign load_beats = segment_beats(
      burst_i.addr[OffsetWidth-1:0], burst_i.size, load_remaining, whole
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      id_q        <= '0;
      line_q      <= '0;
      offset_q    <= '0;
      size_q      <= '0;
      kind_q      <= ime_pkg::AxiBurstIncr;
      remaining_q <= '0;
      beats_q     <= '0;
      last_q      <= 1'b0;
      wrap_q      <= '0;
      container_q <= '0;
      first_q     <= 1'b0;
      resp_q      <= ime_pkg::AxiOkay;
    end else if (load) begin
      active_q    <= 1'b1;
      id_q        <= burst_i.id;
      line_q      <= burst_i.addr[LineLog2+:ime_pkg::LineIdxWidth];
      offset_q    <= burst_i.addr[OffsetWidth-1:0];
      size_q      <= burst_i.size;
      kind_q      <= burst_i.burst;
      remaining_q <= load_remaining;
      beats_q     <= load_beats;
      last_q      <= (load_beats == load_remaining);
      first_q     <= 1'b1;
      resp_q      <= burst_i.resp;
      if (burst_i.burst == ime_pkg::AxiBurstFixed) begin
        wrap_q <= '0;
      end else if (small_wrap) begin
        wrap_q <= OffsetWidth'((7'(1) << container_log2) - 1'b1);
      end else begin
        wrap_q <= '1;
      end
      if (small_wrap || (burst_i.burst != ime_pkg::AxiBurstWrap)) begin
        container_q <= '0;
      end else begin
        container_q <= ContainerWidth'((5'(1) << (container_log2 - 4'(LineLog2))) - 1'b1);
      end
    end else if (advance) begin
      if (last_q) begin
        active_q <= 1'b0;
      end
      remaining_q <= next_remaining;
      beats_q     <= next_beats;
      last_q      <= (next_beats == next_remaining);
      first_q     <= 1'b0;
      offset_q    <= '0;
      line_q      <= next_line;
    end
  end

`ifndef SYNTHESIS
  segment_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   segment_valid_o && !segment_ready_i |=> segment_valid_o && $stable(
      segment_o
  ))
  else $error("segment changed while stalled");

  beats_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   segment_valid_o |-> (beats_q != '0) && (beats_q <= remaining_q))
  else $error("segment beat count out of range");

  burst_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   burst_valid_i && !burst_ready_o |=> burst_valid_i && $stable(
      burst_i
  ))
  else $error("burst changed while waiting for the splitter");

  legal_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   segment_valid_o && (resp_q == ime_pkg::AxiOkay) |-> 32'(size_q) <= LineLog2)
  else $error("beat wider than a line");
`endif

endmodule
