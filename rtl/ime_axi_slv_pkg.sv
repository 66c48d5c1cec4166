// Burst and segment formats inside the host slave

package ime_axi_slv_pkg;

  localparam int unsigned OffsetWidth = 6;
  localparam int unsigned SizeWidth = 3;
  localparam int unsigned BeatCountWidth = 9;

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

endpackage
