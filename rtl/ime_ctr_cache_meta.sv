// Metadata requests of the counter cache

// Fetches, persists and sweep write-backs wait as small descriptors in arrival order. The one
// request register takes a fetch at once and a write two cycles after its row read is granted,
// so block data is read from the data store as the request leaves. A dirty victim of a fill
// goes into the register straight from the fourth stage. A fill is let in only while the
// register is empty and no write waits, the descriptors wait until every fill has passed, and
// a fill whose victim finds the register still taken by the victim before it is retried.
module ime_ctr_cache_meta
  import ime_pkg::*;
#(
    parameter type desc_t = logic,
    parameter int unsigned Depth = 6,
    parameter int unsigned LineAddrWidth = 11,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Descriptors from the fourth stage
    input  logic                          push_i,
    input  desc_t                         desc_i,
    output logic      [   CountWidth-1:0] count_o,
    // Victim of a fill, with its row read in this cycle
    input  logic                          victim_i,
    input  logic      [BlockIdxWidth-1:0] victim_block_i,
    output logic                          victim_room_o,
    // No load while a fill is on its way
    input  logic                          freeze_i,
    output logic                          fill_room_o,
    // Data store read
    output logic                          data_want_o,
    output logic      [LineAddrWidth-1:0] data_row_o,
    input  logic                          data_grant_i,
    input  logic      [    LineWidth-1:0] data_rdata_i,
    // Metadata port
    output logic                          meta_valid_o,
    output meta_req_t                     meta_req_o,
    input  logic                          meta_ready_i,
    output logic                          idle_o
);

  desc_t                     head;
  logic                      head_valid;
  logic                      head_pop;
  logic                      in_ready;
  logic                      out_free;
  logic                      take_fetch;
  logic  [              1:0] load_stage_q;
  logic  [BlockIdxWidth-1:0] load_block_q;
  logic  [   CountWidth-1:0] writes_q;

  ime_fifo #(
      .T    (desc_t),
      .Depth(Depth)
  ) u_desc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (in_ready),
      .in_data_i  (desc_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (count_o)
  );

  // Writes queued or being read, a fill waits for them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_q <= '0;
    end else begin
      writes_q <= writes_q + CountWidth'(push_i && desc_i.write) - CountWidth'(data_grant_i);
    end
  end

  // The register may be taken in the cycle a load starts, because nothing else loads it
  // until that load lands
  assign out_free    = (!meta_valid_o || meta_ready_i) && (load_stage_q == '0) && !freeze_i;
  assign take_fetch  = out_free && head_valid && !head.write;
  assign data_want_o = out_free && head_valid && head.write;
  assign data_row_o  = head.row;
  assign head_pop    = take_fetch || data_grant_i;
  assign fill_room_o = !meta_valid_o && (load_stage_q == '0) && (writes_q == '0);
  assign victim_room_o = !meta_valid_o && (load_stage_q == '0);

  // The data store answers two cycles after the grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_stage_q <= '0;
    end else begin
      load_stage_q <= {load_stage_q[0], data_grant_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_grant_i) load_block_q <= head.index;
  end

  // Request register. The tag only tells write answers apart in traces, the answer names the
  // block in its data. A fetch leaves the data as it was, the memory master ignores it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_o <= 1'b0;
    end else if (victim_i || load_stage_q[1] || take_fetch) begin
      meta_valid_o <= 1'b1;
    end else if (meta_ready_i) begin
      meta_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (victim_i || load_stage_q[1]) begin
      meta_req_o.write <= 1'b1;
      meta_req_o.level <= '0;
      meta_req_o.index <= victim_i ? victim_block_i : load_block_q;
      meta_req_o.tag   <= MemTagWidth'(victim_i ? victim_block_i : load_block_q);
      meta_req_o.data  <= data_rdata_i;
    end else if (take_fetch) begin
      meta_req_o.write <= 1'b0;
      meta_req_o.level <= '0;
      meta_req_o.index <= head.index;
      meta_req_o.tag   <= head.tag;
    end
  end

  assign idle_o = !head_valid && !meta_valid_o && (load_stage_q == '0);

`ifndef SYNTHESIS
  never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> in_ready)
  else $error("metadata descriptor queue overflow");

  victim_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   victim_i |-> !meta_valid_o && load_stage_q == '0)
  else $error("victim write-back found the request register busy");

  grant_when_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_grant_i |-> data_want_o)
  else $error("data store read granted without a request");

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meta_valid_o && !meta_ready_i |=> meta_valid_o && $stable(
      meta_req_o
  ))
  else $error("metadata request changed before it was taken");
`endif

endmodule
