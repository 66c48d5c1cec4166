// Line lock scan of page re-encryption

// The scan steps to the next line still wanted above it, or else to the lowest one. A line
// that an earlier request still needs is then asked again within a few cycles rather than
// a page later, which kept the last locks of a page hundreds of cycles late. The search
// goes by groups of eight lines, which halves its logic.
module ime_reenc_scan #(
    parameter int unsigned Lines = ime_pkg::LinesPerPage,
    localparam int unsigned OffsetWidth = $clog2(Lines)
) (
    input  logic [      Lines-1:0] want_i,
    input  logic [OffsetWidth-1:0] scan_i,
    output logic [OffsetWidth-1:0] next_o
);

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

  always_comb begin
    for (int g = 0; g < Groups; g++) group_wanted[g] = |want_i[g*GroupLines+:GroupLines];
  end

  assign scan_group = scan_i[OffsetWidth-1:GroupSlotWidth];
  assign scan_group_want = want_i[scan_group*GroupLines+:GroupLines];
  assign scan_group_above = scan_group_want &
                            ({{(GroupLines - 1) {1'b1}}, 1'b0} << scan_i[GroupSlotWidth-1:0]);
  assign groups_above = group_wanted & ({{(Groups - 1) {1'b1}}, 1'b0} << scan_group);
  assign groups_next = (groups_above != '0) ? groups_above : group_wanted;

  always_comb begin
    next_group = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (groups_next[g]) next_group = group_t'(g);
    end
    if (scan_group_above != '0) begin
      next_o = {scan_group, lowest_slot(scan_group_above)};
    end else begin
      next_o = {next_group, lowest_slot(want_i[next_group*GroupLines+:GroupLines])};
    end
  end

endmodule
