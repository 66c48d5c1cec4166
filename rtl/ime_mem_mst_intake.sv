// Metadata intake of the memory master: port grants, the queue of taken requests and the write data stage

// Every metadata ready is a register, and at most one port is ready in a cycle. A port whose
// request was refused in the last cycle still holds it, so it is granted for the next cycle,
// and the last port granted stays ready while no other port waits, so a lone port streams one
// request a cycle. Ports that wait with a read are granted ahead of ports that wait with a
// write, until a write has waited WriteAgeLimit cycles. A taken request goes into a short
// queue with its write table row, and a write's line is registered once and written into
// that row in the next cycle.
module ime_mem_mst_intake
  import ime_pkg::*;
#(
    parameter int unsigned NumMetaPorts = 4,
    parameter int unsigned Entries = 16,
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned WriteAgeLimit = 64,
    parameter int unsigned IndexWidth = BlockIdxWidth,
    parameter type head_t = logic,
    localparam int unsigned MetaPortWidth = (NumMetaPorts > 1) ? $clog2(NumMetaPorts) : 1,
    localparam int unsigned EntryIdxWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned CountWidth = $clog2(QueueDepth + 1),
    localparam int unsigned AgeWidth = $clog2(WriteAgeLimit + 1)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    active_i,
    // Metadata ports
    input  logic      [ NumMetaPorts-1:0]           meta_valid_i,
    input  meta_req_t [ NumMetaPorts-1:0]           meta_req_i,
    output logic      [ NumMetaPorts-1:0]           meta_ready_o,
    // Free write table rows, the lowest one goes to the next write taken
    input  logic                                    row_free_i,
    input  logic                                    row_spare_i,
    input  logic      [EntryIdxWidth-1:0]           row_i,
    output logic                                    row_take_o,
    // Write data into the row
    output logic                                    row_we_o,
    output logic      [EntryIdxWidth-1:0]           row_waddr_o,
    output logic      [    LineWidth-1:0]           row_wdata_o,
    // Taken requests in order
    output logic                                    head_valid_o,
    output head_t                                   head_o,
    input  logic                                    head_pop_i,
    output logic                                    idle_o
);

  logic      [NumMetaPorts-1:0] ready_q;
  logic      [NumMetaPorts-1:0] last_q;
  logic      [NumMetaPorts-1:0] waiting_q;
  logic      [NumMetaPorts-1:0] waiting_write_q;
  logic      [NumMetaPorts-1:0] take;
  logic                         taking;
  logic                         may_take;
  meta_req_t                    taken;
  logic      [MetaPortWidth-1:0] taken_port;
  logic      [  CountWidth-1:0] queue_count;
  logic                         queue_in_ready;
  logic                         queue_room;
  logic                         row_room;
  logic      [NumMetaPorts-1:0] candidate;
  logic      [NumMetaPorts-1:0] read_candidate;
  logic      [NumMetaPorts-1:0] write_candidate;
  logic      [NumMetaPorts-1:0] request;
  logic      [    AgeWidth-1:0] write_age_q;
  logic                         write_overdue;
  logic      [NumMetaPorts-1:0] grant;
  logic      [MetaPortWidth-1:0] unused_grant_idx;
  logic                         grant_any;
  logic      [NumMetaPorts-1:0] ready_d;
  head_t                        queue_in;

  assign meta_ready_o = ready_q;
  assign take         = meta_valid_i & ready_q;
  assign taking       = (take != '0);
  assign may_take     = (ready_q != '0);

  // ---------------------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------------------

  // A request refused this cycle is held, so the next cycle knows it is there and its kind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q       <= '0;
      waiting_write_q <= '0;
    end else begin
      waiting_q <= active_i ? (meta_valid_i & ~ready_q) : '0;
      for (int p = 0; p < NumMetaPorts; p++) begin
        waiting_write_q[p] <= meta_req_i[p].write;
      end
    end
  end

  // Room for a request taken next cycle beside one that may be taken now. The queue may not
  // pop in between and a write takes a row, so both counts assume the worst.
  assign queue_room = (32'(queue_count) + 32'(may_take)) < QueueDepth;
  assign row_room   = may_take ? row_spare_i : row_free_i;

  always_comb begin
    for (int p = 0; p < NumMetaPorts; p++) begin
      candidate[p] = waiting_q[p] && !ready_q[p] && queue_room &&
                     (!waiting_write_q[p] || row_room);
    end
  end

  // Reads first, so chains waiting on a fetch are not held up by write-backs, above all during
  // a drain. A write that waited too long takes the next grant.
  assign read_candidate  = candidate & ~waiting_write_q;
  assign write_candidate = candidate & waiting_write_q;
  assign write_overdue   = (write_age_q == AgeWidth'(WriteAgeLimit));
  assign request         = ((read_candidate != '0) && !(write_overdue && (write_candidate != '0))) ?
                           read_candidate : write_candidate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_age_q <= '0;
    end else if (write_candidate == '0 || (grant_any && (grant & waiting_write_q) != '0)) begin
      write_age_q <= '0;
    end else if (!write_overdue) begin
      write_age_q <= write_age_q + 1'b1;
    end
  end

  ime_rr_arb #(
      .N(NumMetaPorts)
  ) u_grant_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (request),
      .ack_i    (active_i),
      .gnt_o    (grant),
      .gnt_idx_o(unused_grant_idx),
      .valid_o  (grant_any)
  );

  // A waiting port first, otherwise the last port granted stays open
  always_comb begin
    ready_d = '0;
    if (active_i) begin
      if (grant_any) ready_d = grant;
      else if (queue_room && row_room) ready_d = last_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      last_q  <= '0;
    end else begin
      ready_q <= ready_d;
      if (grant_any && active_i) last_q <= grant;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Taken requests
  // ---------------------------------------------------------------------------------------

  // The ready register is one-hot, so the request is an AND-OR of the ports
  always_comb begin
    taken      = '0;
    taken_port = '0;
    for (int p = 0; p < NumMetaPorts; p++) begin
      taken = taken | (meta_req_i[p] & {$bits(meta_req_t){ready_q[p]}});
      if (ready_q[p]) taken_port = taken_port | MetaPortWidth'(p);
    end
  end

  assign row_take_o     = taking && taken.write;

  assign queue_in.write = taken.write;
  assign queue_in.port  = taken_port;
  assign queue_in.tag   = taken.tag;
  assign queue_in.level = taken.level;
  assign queue_in.index = IndexWidth'(taken.index);
  assign queue_in.row   = row_i;

  ime_fifo #(
      .T    (head_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (taking),
      .in_ready_o (queue_in_ready),
      .in_data_i  (queue_in),
      .out_valid_o(head_valid_o),
      .out_ready_i(head_pop_i),
      .out_data_o (head_o),
      .count_o    (queue_count)
  );

  // Write data stage, the only register of a metadata line in the master. It loads whenever
  // a port is ready, so its enable does not wait for the port's valid.
  logic                     row_we_q;
  logic [EntryIdxWidth-1:0] row_waddr_q;
  logic [    LineWidth-1:0] row_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) row_we_q <= 1'b0;
    else row_we_q <= row_take_o;
  end

  always_ff @(posedge clk_i) begin
    if (may_take) begin
      row_waddr_q <= row_i;
      row_wdata_q <= taken.data;
    end
  end

  assign row_we_o    = row_we_q;
  assign row_waddr_o = row_waddr_q;
  assign row_wdata_o = row_wdata_q;

  assign idle_o      = !head_valid_o && !row_we_q;

`ifndef SYNTHESIS
  ready_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ready_q))
  else $error("ime_mem_mst_intake more than one metadata port ready");

  queue_never_full_on_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taking |-> queue_in_ready)
  else $error("ime_mem_mst_intake request taken with its queue full");

  row_free_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_take_o |-> row_free_i)
  else $error("ime_mem_mst_intake write taken with no free row");

  reads_granted_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_any && (grant & waiting_write_q) != '0 |->
                   read_candidate == '0 || write_overdue)
  else $error("ime_mem_mst_intake write granted while a read waited");

  write_age_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_overdue && write_candidate != '0 |-> (grant & waiting_write_q) != '0)
  else $error("ime_mem_mst_intake write past its age limit not granted");

  no_ready_while_inactive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active_i |-> ready_q == '0)
  else $error("ime_mem_mst_intake metadata port ready out of reset");

  // The owners hold a refused request, which lets a grant rely on what it saw
  for (genvar p = 0; p < NumMetaPorts; p++) begin : g_hold
    waiting_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     waiting_q[p] |-> meta_valid_i[p] && meta_req_i[p].write == waiting_write_q[p])
    else $error("ime_mem_mst_intake refused metadata request withdrawn or changed");
  end
`endif

endmodule
