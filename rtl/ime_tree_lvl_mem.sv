// Node reads and write-backs of one tree level

// Reads leave in the order the level issued them. A write-back waits in a one-node register
// and goes out ahead of every read, so that no read of a node can overtake its write-back
// inside the level, and the memory master keeps the order from there on. The request
// register holds only the address, and a write's data is driven from the write-back
// register, which takes no other node until the memory master has taken the write.
module ime_tree_lvl_mem
  import ime_pkg::*;
#(
    parameter int unsigned Level = 1,
    parameter int unsigned Entries = 4,
    parameter int unsigned NodeWidth = 8,
    parameter type meta_req_t = ime_pkg::meta_req_t,
    parameter type meta_rsp_t = ime_pkg::meta_rsp_t,
    localparam int unsigned EntryIdxWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Read of a node into a buffer entry
    input  logic                           read_valid_i,
    input  logic       [EntryIdxWidth-1:0] read_entry_i,
    input  logic       [    NodeWidth-1:0] read_node_i,
    // Write-back of a node
    input  logic                           write_valid_i,
    input  logic       [    NodeWidth-1:0] write_node_i,
    input  tree_node_t                     write_data_i,
    output logic                           write_busy_o,
    // Memory master
    output logic                           meta_valid_o,
    output meta_req_t                      meta_req_o,
    input  logic                           meta_ready_i,
    input  logic                           meta_rsp_valid_i,
    input  meta_rsp_t                      meta_rsp_i,
    output logic                           busy_o,
    output logic                           fault_valid_o,
    output fault_t                         fault_o
);

  localparam int unsigned WriteSlots = 4;
  localparam int unsigned WriteSlotWidth = $clog2(WriteSlots);

  typedef struct packed {
    logic [EntryIdxWidth-1:0] entry;
    logic [NodeWidth-1:0]     node;
  } read_t;

  // Reads in issue order
  logic read_room;
  logic read_pending;
  read_t read_head;
  logic read_take;
  logic [$clog2(Entries+1)-1:0] unused_read_count;
  logic unused_rsp;

  // Read data goes straight to the level's buffer
  assign unused_rsp = ^meta_rsp_i.data;

  ime_fifo #(
      .T    (read_t),
      .Depth(Entries)
  ) u_read_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_valid_i),
      .in_ready_o (read_room),
      .in_data_i  ('{entry: read_entry_i, node: read_node_i}),
      .out_valid_o(read_pending),
      .out_ready_i(read_take),
      .out_data_o (read_head),
      .count_o    (unused_read_count)
  );

  // Write-back register and writes waiting for their B
  logic                            wb_valid_q;
  logic       [     NodeWidth-1:0] wb_node_q;
  tree_node_t                      wb_data_q;
  logic       [    WriteSlots-1:0] write_busy_q;
  logic       [     NodeWidth-1:0] write_node_q [WriteSlots];
  logic                            slot_free;
  logic       [WriteSlotWidth-1:0] slot;

  always_comb begin
    slot_free = 1'b0;
    slot      = '0;
    for (int s = WriteSlots - 1; s >= 0; s--) begin
      if (!write_busy_q[s]) begin
        slot_free = 1'b1;
        slot      = WriteSlotWidth'(s);
      end
    end
  end

  // Output register
  logic      out_valid_q;
  meta_req_t out_q;
  logic      out_free;
  logic      load_write;
  logic      load_read;

  assign out_free     = !out_valid_q || meta_ready_i;
  assign load_write   = out_free && wb_valid_q && slot_free;
  assign load_read    = out_free && !wb_valid_q && read_pending;
  assign read_take    = load_read;
  assign meta_valid_o = out_valid_q;
  assign write_busy_o = wb_valid_q || (out_valid_q && out_q.write);

  always_comb begin
    meta_req_o      = out_q;
    // A read carries zero data, so the whole request stays stable while it waits
    meta_req_o.data = out_q.write ? wb_data_q : '0;
  end
  assign busy_o = read_pending || wb_valid_q || out_valid_q || (write_busy_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_q        <= '0;
      wb_valid_q   <= 1'b0;
      wb_node_q    <= '0;
      write_busy_q <= '0;
    end else begin
      if (out_valid_q && meta_ready_i) out_valid_q <= 1'b0;

      if (load_write) begin
        out_valid_q        <= 1'b1;
        out_q              <= '0;
        out_q.write        <= 1'b1;
        out_q.tag          <= MemTagWidth'(slot);
        out_q.level        <= LevelWidth'(Level);
        out_q.index        <= BlockIdxWidth'(wb_node_q);
        write_busy_q[slot] <= 1'b1;
        wb_valid_q         <= 1'b0;
      end else if (load_read) begin
        out_valid_q <= 1'b1;
        out_q       <= '0;
        out_q.tag   <= MemTagWidth'(read_head.entry);
        out_q.level <= LevelWidth'(Level);
        out_q.index <= BlockIdxWidth'(read_head.node);
      end

      if (meta_rsp_valid_i && meta_rsp_i.write) begin
        write_busy_q[WriteSlotWidth'(meta_rsp_i.tag)] <= 1'b0;
      end

      if (write_valid_i) begin
        wb_valid_q <= 1'b1;
        wb_node_q  <= write_node_i;
      end
    end
  end

  // Node data and the node of each write in flight
  always_ff @(posedge clk_i) begin
    if (write_valid_i) wb_data_q <= write_data_i;
    if (load_write) write_node_q[slot] <= wb_node_q;
  end

  // A failed write-back loses a verified node, which locks the region like a failed check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      fault_valid_o <= meta_rsp_valid_i && meta_rsp_i.write && meta_rsp_i.error;
      fault_o <= '{
          kind: FaultNode,
          level: LevelWidth'(Level),
          index: LineIdxWidth'(write_node_q[WriteSlotWidth'(meta_rsp_i.tag)])
      };
    end
  end

`ifndef SYNTHESIS
  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meta_valid_o && !meta_ready_i |=> meta_valid_o && $stable(
      meta_req_o
  ))
  else $error("ime_tree_lvl_mem request changed while stalled");

  read_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_i |-> read_room)
  else $error("ime_tree_lvl_mem read queue overflow");

  write_register_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_i |-> !wb_valid_q)
  else $error("ime_tree_lvl_mem write-back register overwritten");

  write_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meta_rsp_valid_i && meta_rsp_i.write |->
                   write_busy_q[WriteSlotWidth'(meta_rsp_i.tag)])
  else $error("ime_tree_lvl_mem write response without a write");
`endif

endmodule
