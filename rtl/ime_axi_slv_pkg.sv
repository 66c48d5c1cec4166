// Burst and segment formats inside the host slave

package ime_axi_slv_pkg;

  localparam int unsigned OffsetWidth = 6;
  localparam int unsigned SizeWidth = 3;
  localparam int unsigned BeatCountWidth = 9;
  localparam int unsigned LineCountWidth = 9;
  localparam int unsigned SpanWidth = OffsetWidth + BeatCountWidth;

  // An accepted address phase with its outcome decided at the handshake
  typedef struct packed {
    logic [ime_pkg::HostIdWidth-1:0]   id;
    logic [ime_pkg::HostAddrWidth-1:0] addr;
    logic [7:0]                        len;
    logic [SizeWidth-1:0]              size;
    ime_pkg::axi_burst_e               burst;
    ime_pkg::axi_resp_e                resp;
  } burst_t;

  // The beats of one burst that fall in one line, or a whole burst answered with an error.
  // wrap masks the offset bits that advance from beat to beat.
  typedef struct packed {
    logic [ime_pkg::HostIdWidth-1:0]  id;
    logic [ime_pkg::LineIdxWidth-1:0] line;
    logic [OffsetWidth-1:0]           offset;
    logic [SizeWidth-1:0]             size;
    logic [OffsetWidth-1:0]           wrap;
    logic [BeatCountWidth-1:0]        beats;
    logic                             first;
    logic                             last;
    ime_pkg::axi_resp_e               resp;
  } segment_t;

  // A write segment whose data sits in the write buffer
  typedef struct packed {
    logic [ime_pkg::SlotWidth-1:0]    slot;
    logic [ime_pkg::LineIdxWidth-1:0] line;
    logic                             partial;
  } write_line_t;

  // Line offset of the beat after one at offset
  function automatic logic [OffsetWidth-1:0] next_offset(
      logic [OffsetWidth-1:0] offset, logic [SizeWidth-1:0] size, logic [OffsetWidth-1:0] wrap);
    logic [OffsetWidth-1:0] step;
    step = (offset & ({OffsetWidth{1'b1}} << size)) + (OffsetWidth'(1) << size);
    return (offset & ~wrap) | (step & wrap);
  endfunction

  // Line requests that the splitter cuts from a burst. An INCR burst touches every line
  // between its aligned start and its last byte, and a WRAP burst wider than a line visits its
  // first line twice when it starts inside it.
  function automatic logic [LineCountWidth-1:0] burst_lines(
      logic [OffsetWidth-1:0] offset, logic [7:0] len, logic [SizeWidth-1:0] size,
      ime_pkg::axi_burst_e kind, ime_pkg::axi_resp_e resp);
    logic [OffsetWidth-1:0] aligned;
    logic [  SpanWidth-1:0] span;
    logic [            2:0] len_log2;
    logic [            3:0] container_log2;

    if (len[3]) begin
      len_log2 = 3'd4;
    end else if (len[2]) begin
      len_log2 = 3'd3;
    end else if (len[1]) begin
      len_log2 = 3'd2;
    end else begin
      len_log2 = 3'd1;
    end
    container_log2 = 4'(size) + 4'(len_log2);

    aligned = offset & ({OffsetWidth{1'b1}} << size);
    span = SpanWidth'(aligned) + ((SpanWidth'(len) + 1'b1) << size) +
        SpanWidth'(ime_pkg::LineBytes - 1);

    if (resp != ime_pkg::AxiOkay) begin
      return '0;
    end else if (kind == ime_pkg::AxiBurstFixed) begin
      return LineCountWidth'(1);
    end else if (kind == ime_pkg::AxiBurstWrap) begin
      if (container_log2 <= 4'(OffsetWidth)) begin
        return LineCountWidth'(1);
      end
      return (LineCountWidth'(1) << (container_log2 - 4'(OffsetWidth))) +
          LineCountWidth'(offset != '0);
    end
    return LineCountWidth'(span >> OffsetWidth);
  endfunction

endpackage
