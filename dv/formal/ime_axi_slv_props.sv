// Write increment properties of ime_axi_slv seen at its ports, bound into the unit and
// top-level benches

// One watched line: a free constant in a proof, and the line of the first write burst after
// reset in simulation. Each burst answered OKAY at its address handshake owes the watched
// line one LineWrite request for every segment that the burst cuts on it, and no request may
// come without one owed. A partial line whose read for the merge fails is refused and owes
// nothing more. Until a drain has started, every owed request must have gone by the time no
// write burst is open. AXI4 does not allow an INCR burst across a 4 KiB boundary, and the
// checker stops at the first one accepted, because the interface specification leaves open
// which lines such a burst writes. The checker also asserts what the counter cache proof assumes
// of its host: a held request stays as it is, a slot is in range and has one request at a
// time, and at most as many writes wait as there are write slots.
module ime_axi_slv_props
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgSmall,
    localparam int unsigned WrSlots = Cfg.wr_outstanding,
    localparam int unsigned RdSlots = Cfg.rd_outstanding,
    localparam int unsigned WrIndexWidth = $clog2(WrSlots),
    localparam int unsigned RdIndexWidth = $clog2(RdSlots)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         aw_valid_i,
    input logic                         aw_ready_o,
    input logic     [HostAddrWidth-1:0] aw_addr_i,
    input logic     [              7:0] aw_len_i,
    input logic     [              2:0] aw_size_i,
    input logic     [              1:0] aw_burst_i,
    input logic     [              5:0] region_log2_i,
    input logic                         running_i,
    input logic                         lock_i,
    input logic                         drain_i,
    input logic                         writes_open_o,
    input logic                         line_req_valid_o,
    input logic                         line_req_ready_i,
    input line_req_t                    line_req_o,
    input logic                         line_done_valid_i,
    input logic                         line_done_ready_o,
    input line_op_e                     line_done_op_i,
    input logic     [    SlotWidth-1:0] line_done_slot_i,
    input logic                         line_done_okay_i,
    input logic                         line_ack_valid_i,
    input logic                         line_ack_ready_o,
    input line_op_e                     line_ack_op_i,
    input logic     [    SlotWidth-1:0] line_ack_slot_i
);

  localparam int unsigned BusSizeLog2 = $clog2(Cfg.data_width / 8);
  localparam int unsigned LineLog2 = $clog2(LineBytes);

  typedef logic [LineIdxWidth-1:0] line_t;

  // Outcome of an address phase, as the interface specification gives it
  function automatic logic burst_okay(logic [HostAddrWidth-1:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic [5:0] region,
                                      logic engine_running, logic engine_locked);
    logic outside;
    logic malformed;
    outside = 1'b0;
    for (int unsigned b = 0; b < HostAddrWidth; b++) begin
      if (b >= 32'(region) && addr[b]) outside = 1'b1;
    end
    malformed = (32'(size) > BusSizeLog2) || (burst == 2'b11);
    if (burst == AxiBurstWrap) begin
      malformed |= !(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15);
      malformed |= ((addr[5:0] & ~(6'h3f << size)) != '0);
    end
    return !outside && engine_running && !engine_locked && !malformed;
  endfunction

  // Segments that a burst cuts on one line. A wrapping burst longer than a line that starts
  // inside a line visits that line twice.
  function automatic logic [1:0] segments_on(logic [HostAddrWidth-1:0] addr, logic [7:0] len,
                                             logic [2:0] size, logic [1:0] burst, line_t line);
    logic [HostAddrWidth-1:0] bytes;
    logic [HostAddrWidth-1:0] aligned;
    logic [HostAddrWidth-1:0] base;
    line_t                    start;
    line_t                    first;
    line_t                    last;
    bytes   = HostAddrWidth'({len} + 9'd1) << size;
    aligned = addr & ~((HostAddrWidth'(1) << size) - 1'b1);
    start   = addr[LineLog2+:LineIdxWidth];
    if (burst == AxiBurstFixed || (burst == AxiBurstWrap && bytes <= HostAddrWidth'(LineBytes))) begin
      return {1'b0, start == line};
    end
    if (burst == AxiBurstWrap) begin
      base  = addr & ~(bytes - 1'b1);
      first = base[LineLog2+:LineIdxWidth];
      last  = LineIdxWidth'((base + bytes - 1'b1) >> LineLog2);
      return 2'(line >= first && line <= last) +
             2'(start == line && addr[LineLog2-1:0] != '0);
    end
    first = start;
    last  = LineIdxWidth'((aligned + bytes - 1'b1) >> LineLog2);
    return {1'b0, line >= first && line <= last};
  endfunction

  line_t watch;
  logic  watch_set;
  logic  aw_take;
  logic  aw_okay;
  logic  aw_crossing;
  logic  crossed;

  assign aw_crossing = aw_burst_i == AxiBurstIncr &&
      ((HostAddrWidth'(aw_addr_i[11:0]) + (HostAddrWidth'({aw_len_i} + 9'd1) << aw_size_i) -
        HostAddrWidth'(1'b1)) >> 12) != '0;

  assign aw_take = aw_valid_i && aw_ready_o;
  assign aw_okay = burst_okay(aw_addr_i, aw_len_i, aw_size_i, aw_burst_i, region_log2_i,
                              running_i, lock_i);

`ifdef FORMAL
  // A register without reset or initial value that keeps its value is a free constant
  always_ff @(posedge clk_i) watch <= watch;
  assign watch_set = 1'b1;
`else
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch     <= '0;
      watch_set <= 1'b0;
    end else if (!watch_set && aw_take && aw_okay) begin
      watch     <= aw_addr_i[LineLog2+:LineIdxWidth];
      watch_set <= 1'b1;
    end
  end
`endif

  // Requests owed to the watched line
  logic [1:0] segments;
  logic       write_out;
  logic [4:0] owed;
  logic       drain_seen;
  logic       open_q;
  logic       written;

  always_comb begin
    segments = '0;
    if (aw_take && aw_okay) begin
      segments = segments_on(aw_addr_i, aw_len_i, aw_size_i, aw_burst_i,
                             watch_set ? watch : aw_addr_i[LineLog2+:LineIdxWidth]);
    end
  end

  assign write_out = watch_set && line_req_valid_o && line_req_ready_i &&
                     line_req_o.op == LineWrite && line_req_o.line == watch;

  // Partial lines of the watched line whose merge read is out, by write slot
  logic [WrSlots-1:0] merge_watched;
  logic               refused;
  logic               refused_ack;
  logic               done_merge;
  logic               ack_merge;

  // A partial line's read comes back on line_done, or on line_ack when it is refused
  assign done_merge = line_done_valid_i && line_done_ready_o && line_done_op_i == LineRmwRead;
  assign ack_merge = line_ack_valid_i && line_ack_ready_o && line_ack_op_i == LineRmwRead;
  assign refused = done_merge && !line_done_okay_i &&
                   merge_watched[line_done_slot_i[WrIndexWidth-1:0]];
  assign refused_ack = ack_merge && merge_watched[line_ack_slot_i[WrIndexWidth-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_watched <= '0;
    end else begin
      if (done_merge) merge_watched[line_done_slot_i[WrIndexWidth-1:0]] <= 1'b0;
      if (ack_merge) merge_watched[line_ack_slot_i[WrIndexWidth-1:0]] <= 1'b0;
      if (watch_set && line_req_valid_o && line_req_ready_i && line_req_o.op == LineRmwRead &&
          line_req_o.line == watch) begin
        merge_watched[line_req_o.slot[WrIndexWidth-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed       <= '0;
      crossed    <= 1'b0;
      drain_seen <= 1'b0;
      open_q     <= 1'b0;
      written    <= 1'b0;
    end else begin
      owed       <= owed + 5'(segments) - 5'(write_out) - 5'(refused) - 5'(refused_ack);
      drain_seen <= drain_seen || drain_i;
      crossed    <= crossed || (aw_take && aw_okay && aw_crossing);
      open_q     <= writes_open_o;
      written    <= written || write_out;
    end
  end

  // Held request and slots in use
  logic                     held_q;
  line_req_t                held_req_q;
  logic [WrSlots-1:0]       write_slot_busy;
  logic [RdSlots-1:0]       read_slot_busy;
  logic                     req_take;
  logic                     done_take;
  logic                     ack_take;
  logic                     req_write_slot;

  assign req_take = line_req_valid_o && line_req_ready_i;
  assign done_take = line_done_valid_i && line_done_ready_o;
  assign ack_take = line_ack_valid_i && line_ack_ready_o;
  assign req_write_slot = line_req_o.op != LineRead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q          <= 1'b0;
      held_req_q      <= '0;
      write_slot_busy <= '0;
      read_slot_busy  <= '0;
    end else begin
      held_q     <= line_req_valid_o && !line_req_ready_i;
      held_req_q <= line_req_o;
      for (int unsigned s = 0; s < WrSlots; s++) begin
        if (done_take && line_done_op_i != LineRead && line_done_slot_i == SlotWidth'(s)) begin
          write_slot_busy[s] <= 1'b0;
        end
        if (ack_take && line_ack_op_i != LineRead && line_ack_slot_i == SlotWidth'(s)) begin
          write_slot_busy[s] <= 1'b0;
        end
        if (req_take && req_write_slot && line_req_o.slot == SlotWidth'(s)) begin
          write_slot_busy[s] <= 1'b1;
        end
      end
      for (int unsigned s = 0; s < RdSlots; s++) begin
        if (done_take && line_done_op_i == LineRead && line_done_slot_i == SlotWidth'(s)) begin
          read_slot_busy[s] <= 1'b0;
        end
        if (ack_take && line_ack_op_i == LineRead && line_ack_slot_i == SlotWidth'(s)) begin
          read_slot_busy[s] <= 1'b0;
        end
        if (req_take && !req_write_slot && line_req_o.slot == SlotWidth'(s)) begin
          read_slot_busy[s] <= 1'b1;
        end
      end
    end
  end

  logic request_ok;
  logic issued_ok;
  logic held_ok;
  logic slot_ok;

  assign request_ok = !write_out || owed != '0 || crossed;
  assign issued_ok = writes_open_o || drain_seen || drain_i || owed == '0 || !watch_set ||
                     crossed;
  assign held_ok = !held_q || (line_req_valid_o && line_req_o == held_req_q);
  assign slot_ok = !req_take || line_req_o.op != line_op_e'(2'd3) &&
                   (req_write_slot ?
                    32'(line_req_o.slot) < WrSlots && !write_slot_busy[line_req_o.slot[WrIndexWidth-1:0]] :
                    32'(line_req_o.slot) < RdSlots && !read_slot_busy[line_req_o.slot[RdIndexWidth-1:0]]);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      write_request_owed : assert (request_ok);
      owed_writes_issued : assert (issued_ok);
      line_request_held : assert (held_ok);
      line_request_slot : assert (slot_ok);
      write_request_reached : cover (write_out);
      burst_closed_reached : cover (written && !writes_open_o && open_q &&
                                    !drain_seen);
    end
  end
`else
  write_request_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_out |-> request_ok)
  else $error("ime_axi_slv_props LineWrite for line %h without an accepted write", watch);

  owed_writes_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !writes_open_o && !drain_i |->
                   issued_ok)
  else $error("ime_axi_slv_props no write open but line %h still owed %0d LineWrite", watch,
              owed);

  line_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> held_ok)
  else $error("ime_axi_slv_props line request changed while held");

  line_request_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take |-> slot_ok)
  else $error("ime_axi_slv_props line request slot %0d out of range or busy", line_req_o.slot);

  write_request_reached :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_out);

  burst_closed_reached :
  cover property (@(posedge clk_i) disable iff (!rst_ni) written && !writes_open_o && open_q &&
                  !drain_seen);
`endif

endmodule
