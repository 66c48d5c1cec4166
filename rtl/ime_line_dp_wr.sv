// Write side of the line data path
//
// Accepted writes wait for a staging entry in arrival order. An entry fetches the write
// data from the host slave and the five AES blocks at the same time, and both are xored
// into the entry as they land, so it holds the ciphertext once both are in whatever
// their order. Entries then go through the GHASH write port and out to memory in
// allocation order. The completion for the host waits for the memory B.

module ime_line_dp_wr #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    parameter type aes_req_t = ime_pkg::aes_req_t,
    parameter type aes_rsp_t = ime_pkg::aes_rsp_t,
    parameter type wbuf_req_t = ime_pkg::wbuf_req_t,
    parameter type wbuf_rsp_t = ime_pkg::wbuf_rsp_t,
    parameter type ghash_req_t = ime_pkg::ghash_req_t,
    parameter type ghash_rsp_t = ime_pkg::ghash_rsp_t,
    parameter type wr_req_t = ime_pkg::data_wr_req_t,
    parameter type wr_rsp_t = ime_pkg::data_wr_rsp_t,
    localparam int unsigned Slots = Cfg.wr_outstanding,
    localparam int unsigned SlotIdxWidth = $clog2(Slots),
    localparam int unsigned Pipes = Cfg.aes_pipes
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // New write line
    input  logic                            accept_valid_i,
    output logic                            accept_ready_o,
    input  logic         [SlotIdxWidth-1:0] accept_slot_i,
    input  ime_pkg::iv_t                    accept_iv_i,
    // Pads
    output logic                            pad_req_valid_o,
    input  logic                            pad_req_ready_i,
    output aes_req_t                        pad_req_o,
    input  logic         [       Pipes-1:0] pad_rsp_valid_i,
    input  aes_rsp_t     [       Pipes-1:0] pad_rsp_i,
    // Write data from the host slave
    output logic                            wbuf_req_valid_o,
    input  logic                            wbuf_req_ready_i,
    output wbuf_req_t                       wbuf_req_o,
    input  logic                            wbuf_rsp_valid_i,
    input  wbuf_rsp_t                       wbuf_rsp_i,
    // GHASH write port
    output logic                            ghash_req_valid_o,
    input  logic                            ghash_req_ready_i,
    output ghash_req_t                      ghash_req_o,
    input  logic                            ghash_rsp_valid_i,
    input  ghash_rsp_t                      ghash_rsp_i,
    // Memory
    output logic                            data_req_valid_o,
    input  logic                            data_req_ready_i,
    output wr_req_t                         data_req_o,
    input  logic                            data_rsp_valid_i,
    input  wr_rsp_t                         data_rsp_i,
    // Finished write
    output logic                            done_valid_o,
    input  logic                            done_ready_i,
    output logic         [SlotIdxWidth-1:0] done_slot_o,
    output logic                            done_error_o
);

  import ime_pkg::*;

  localparam int unsigned PadBlocks = 5;
  localparam int unsigned DataBlocks = 4;

  // Staging entries cover the AES latency of a write at the write target with room
  // to spare, more with more pipelines because the read stream is faster there
  localparam int unsigned Entries = (Pipes > 1) ? 8 : 4;
  localparam int unsigned EntryIdxWidth = $clog2(Entries);
  localparam int unsigned CountWidth = $clog2(Entries + 1);

  typedef logic [SlotIdxWidth-1:0] slot_t;
  typedef logic [EntryIdxWidth-1:0] entry_t;
  typedef logic [BlockWidth-1:0] block_t;

  typedef struct packed {
    entry_t entry;
    iv_t    iv;
  } pad_job_t;

  typedef struct packed {
    slot_t slot;
    logic  error;
  } done_t;

  // Writes waiting for an entry, their counters in RAM
  logic queue_valid;
  slot_t queue_slot;
  logic alloc_start;
  iv_t alloc_iv;

  logic [$clog2(Slots + 1)-1:0] unused_queue_count;

  ime_fifo #(
      .T    (slot_t),
      .Depth(Slots)
  ) u_write_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept_valid_i),
      .in_ready_o (accept_ready_o),
      .in_data_i  (accept_slot_i),
      .out_valid_o(queue_valid),
      .out_ready_i(alloc_start),
      .out_data_o (queue_slot),
      .count_o    (unused_queue_count)
  );

  ime_ram_1r1w #(
      .Depth(Slots),
      .Width(IvWidth)
  ) u_iv_ram (
      .clk_i  (clk_i),
      .we_i   (accept_valid_i && accept_ready_o),
      .waddr_i(accept_slot_i),
      .wdata_i(accept_iv_i),
      .re_i   (alloc_start),
      .raddr_i(queue_slot),
      .rdata_o(alloc_iv)
  );

  // Entry allocation, one every other cycle so the counter read never stalls
  logic                    alloc_q;
  slot_t                   alloc_slot_q;
  entry_t                  alloc_ptr_q;
  entry_t                  hash_ptr_q;
  entry_t                  free_ptr_q;
  logic   [CountWidth-1:0] used_q;
  logic                    pad_queue_ready;
  logic                    wbuf_queue_ready;
  logic                    entry_free;

  assign alloc_start = queue_valid && !alloc_q && (used_q != CountWidth'(Entries)) &&
      pad_queue_ready && wbuf_queue_ready;

  // Entry state
  logic   [     Entries-1:0] entry_valid_q;
  logic   [     Entries-1:0] entry_data_q;
  logic   [     Entries-1:0] entry_hashed_q;
  logic   [     Entries-1:0] entry_tagged_q;
  logic   [   PadBlocks-1:0] entry_pads_q   [Entries];
  slot_t                     entry_slot_q   [Entries];
  logic   [LineIdxWidth-1:0] entry_line_q   [Entries];
  block_t                    entry_block_q  [Entries] [DataBlocks];
  block_t                    entry_mask_q   [Entries];
  logic   [    TagWidth-1:0] entry_tag_q    [Entries];

  logic                      hash_go;
  logic                      write_go;

  assign hash_go    = ghash_req_valid_o && ghash_req_ready_i;
  assign write_go   = data_req_valid_o && data_req_ready_i;
  assign entry_free = write_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q      <= 1'b0;
      alloc_slot_q <= '0;
      alloc_ptr_q  <= '0;
      hash_ptr_q   <= '0;
      free_ptr_q   <= '0;
      used_q       <= '0;
    end else begin
      alloc_q <= alloc_start;
      if (alloc_start) alloc_slot_q <= queue_slot;
      if (alloc_q) alloc_ptr_q <= alloc_ptr_q + 1'b1;
      if (hash_go) hash_ptr_q <= hash_ptr_q + 1'b1;
      if (entry_free) free_ptr_q <= free_ptr_q + 1'b1;
      used_q <= used_q + CountWidth'(alloc_start) - CountWidth'(entry_free);
    end
  end

  // Pad and write-data requests of a new entry
  pad_job_t  pad_job_in;
  pad_job_t  pad_job;
  logic      pad_job_valid;
  wbuf_req_t wbuf_req_in;

  assign pad_job_in.entry = alloc_ptr_q;
  assign pad_job_in.iv    = alloc_iv;

  always_comb begin
    wbuf_req_in      = '0;
    wbuf_req_in.slot = SlotWidth'(alloc_slot_q);
  end

  logic [1:0] unused_pad_count;

  ime_fifo #(
      .T    (pad_job_t),
      .Depth(2)
  ) u_pad_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc_q),
      .in_ready_o (pad_queue_ready),
      .in_data_i  (pad_job_in),
      .out_valid_o(pad_job_valid),
      .out_ready_i(pad_req_ready_i),
      .out_data_o (pad_job),
      .count_o    (unused_pad_count)
  );

  assign pad_req_valid_o = pad_job_valid;

  always_comb begin
    pad_req_o      = '0;
    pad_req_o.kind = AesCtr5;
    pad_req_o.key  = KeyData;
    pad_req_o.tag  = AesTagWidth'(pad_job.entry);
    pad_req_o.msg  = CmacMsgWidth'(pad_job.iv);
  end

  logic [1:0] unused_wbuf_count;

  ime_fifo #(
      .T    (wbuf_req_t),
      .Depth(2)
  ) u_wbuf_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (alloc_q),
      .in_ready_o (wbuf_queue_ready),
      .in_data_i  (wbuf_req_in),
      .out_valid_o(wbuf_req_valid_o),
      .out_ready_i(wbuf_req_ready_i),
      .out_data_o (wbuf_req_o),
      .count_o    (unused_wbuf_count)
  );

  // Route returning pad blocks by counter index
  logic   [PadBlocks-1:0] pad_write;
  entry_t                 pad_entry [PadBlocks];
  block_t                 pad_block [PadBlocks];

  always_comb begin
    for (int unsigned i = 0; i < PadBlocks; i++) begin
      pad_write[i] = 1'b0;
      pad_entry[i] = '0;
      pad_block[i] = '0;
      for (int unsigned p = 0; p < Pipes; p++) begin
        if (pad_rsp_valid_i[p] && (32'(pad_rsp_i[p].index) == i)) begin
          pad_write[i] = 1'b1;
          pad_entry[i] = entry_t'(pad_rsp_i[p].tag);
          pad_block[i] = pad_rsp_i[p].block;
        end
      end
    end
  end

  // Write data finds its entry by slot
  logic   [Entries-1:0] wbuf_hit;
  block_t               wbuf_block[DataBlocks];

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      wbuf_hit[e] = wbuf_rsp_valid_i && entry_valid_q[e] && !entry_data_q[e] &&
          (entry_slot_q[e] == slot_t'(wbuf_rsp_i.slot));
    end
    for (int unsigned b = 0; b < DataBlocks; b++) begin
      wbuf_block[b] = line_block(wbuf_rsp_i.data, b);
    end
  end

  // Entry control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q  <= '0;
      entry_data_q   <= '0;
      entry_hashed_q <= '0;
      entry_tagged_q <= '0;
      for (int unsigned e = 0; e < Entries; e++) entry_pads_q[e] <= '0;
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        if (alloc_q && (alloc_ptr_q == entry_t'(e))) begin
          entry_valid_q[e]  <= 1'b1;
          entry_data_q[e]   <= 1'b0;
          entry_hashed_q[e] <= 1'b0;
          entry_tagged_q[e] <= 1'b0;
          entry_pads_q[e]   <= '0;
        end else begin
          if (wbuf_hit[e]) entry_data_q[e] <= 1'b1;
          for (int unsigned i = 0; i < PadBlocks; i++) begin
            if (pad_write[i] && (pad_entry[i] == entry_t'(e))) entry_pads_q[e][i] <= 1'b1;
          end
          if (hash_go && (hash_ptr_q == entry_t'(e))) entry_hashed_q[e] <= 1'b1;
          if (ghash_rsp_valid_i && (entry_t'(ghash_rsp_i.tag) == entry_t'(e))) begin
            entry_tagged_q[e] <= 1'b1;
          end
          if (write_go && (free_ptr_q == entry_t'(e))) entry_valid_q[e] <= 1'b0;
        end
      end
    end
  end

  // Entry data, pads and write data xor into the same blocks
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (alloc_q && (alloc_ptr_q == entry_t'(e))) begin
        entry_slot_q[e] <= alloc_slot_q;
        entry_line_q[e] <= alloc_iv.line;
        entry_mask_q[e] <= '0;
        for (int unsigned b = 0; b < DataBlocks; b++) entry_block_q[e][b] <= '0;
      end else begin
        if (pad_write[0] && (pad_entry[0] == entry_t'(e))) entry_mask_q[e] <= pad_block[0];
        for (int unsigned b = 0; b < DataBlocks; b++) begin
          logic pad_hit;
          pad_hit = pad_write[b+1] && (pad_entry[b+1] == entry_t'(e));
          if (pad_hit || wbuf_hit[e]) begin
            entry_block_q[e][b] <= entry_block_q[e][b] ^ (pad_hit ? pad_block[b+1] : '0) ^
                (wbuf_hit[e] ? wbuf_block[b] : '0);
          end
        end
      end
      if (ghash_rsp_valid_i && (entry_t'(ghash_rsp_i.tag) == entry_t'(e))) begin
        entry_tag_q[e] <= ghash_rsp_i.tag_value;
      end
    end
  end

  // Tag of the oldest unhashed entry
  logic hash_ready;

  assign hash_ready = entry_valid_q[hash_ptr_q] && !entry_hashed_q[hash_ptr_q] &&
      entry_data_q[hash_ptr_q] && (entry_pads_q[hash_ptr_q] == '1);
  assign ghash_req_valid_o = hash_ready;

  always_comb begin
    ghash_req_o      = '0;
    ghash_req_o.tag  = GhashTagWidth'(hash_ptr_q);
    ghash_req_o.mask = entry_mask_q[hash_ptr_q];
    for (int unsigned b = 0; b < DataBlocks; b++) begin
      ghash_req_o.cipher[b] = entry_block_q[hash_ptr_q][b];
    end
  end

  // Memory write of the oldest entry once its tag is back
  logic [DataBlocks-1:0][BlockWidth-1:0] write_blocks;

  always_comb begin
    for (int unsigned b = 0; b < DataBlocks; b++) write_blocks[b] = entry_block_q[free_ptr_q][b];
    data_req_o      = '0;
    data_req_o.tag  = MemTagWidth'(entry_slot_q[free_ptr_q]);
    data_req_o.line = entry_line_q[free_ptr_q];
    data_req_o.data = blocks_line(write_blocks);
    data_req_o.user = entry_tag_q[free_ptr_q];
  end

  assign data_req_valid_o = entry_valid_q[free_ptr_q] && entry_tagged_q[free_ptr_q];

  // Writes ask for no compare
  logic unused_match;

  assign unused_match = ghash_rsp_i.match;

  // Memory B, at most one per write slot waits here
  done_t done_in;
  done_t done_head;
  logic  done_space;

  assign done_in.slot  = slot_t'(data_rsp_i.tag);
  assign done_in.error = data_rsp_i.error;

  logic [$clog2(Slots + 1)-1:0] unused_done_count;

  ime_fifo #(
      .T    (done_t),
      .Depth(Slots)
  ) u_done_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (data_rsp_valid_i),
      .in_ready_o (done_space),
      .in_data_i  (done_in),
      .out_valid_o(done_valid_o),
      .out_ready_i(done_ready_i),
      .out_data_o (done_head),
      .count_o    (unused_done_count)
  );

  assign done_slot_o  = done_head.slot;
  assign done_error_o = done_head.error;

`ifndef SYNTHESIS
  logic [Slots-1:0] writing_q;
  logic             pad_repeat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q <= '0;
    end else begin
      if (write_go) writing_q[slot_t'(data_req_o.tag)] <= 1'b1;
      if (data_rsp_valid_i) writing_q[slot_t'(data_rsp_i.tag)] <= 1'b0;
    end
  end

  always_comb begin
    pad_repeat = 1'b0;
    for (int unsigned i = 0; i < PadBlocks; i++) begin
      if (pad_write[i] && (!entry_valid_q[pad_entry[i]] || entry_pads_q[pad_entry[i]][i])) begin
        pad_repeat = 1'b1;
      end
    end
  end

  pad_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pad_req_valid_o && !pad_req_ready_i |=> pad_req_valid_o && $stable(
      pad_req_o
  ))
  else $error("ime_line_dp_wr pad request changed while stalled");

  wbuf_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbuf_req_valid_o && !wbuf_req_ready_i |=>
                   wbuf_req_valid_o && $stable(
      wbuf_req_o
  ))
  else $error("ime_line_dp_wr write-data request changed while stalled");

  ghash_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_req_valid_o && !ghash_req_ready_i |=>
                   ghash_req_valid_o && $stable(
      ghash_req_o
  ))
  else $error("ime_line_dp_wr GHASH request changed while stalled");

  data_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_req_valid_o && !data_req_ready_i |=>
                   data_req_valid_o && $stable(
      data_req_o
  ))
  else $error("ime_line_dp_wr memory write changed while stalled");

  done_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_o && !done_ready_i |=>
                   done_valid_o && $stable(
      {done_slot_o, done_error_o}
  ))
  else $error("ime_line_dp_wr completion changed while stalled");

  pad_for_live_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pad_repeat)
  else $error("ime_line_dp_wr pad block for a free entry or received twice");

  wbuf_for_one_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbuf_rsp_valid_i |-> $onehot(wbuf_hit))
  else $error("ime_line_dp_wr write data matches no entry or several");

  ghash_for_hashed_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ghash_rsp_valid_i |-> entry_valid_q[entry_t'(ghash_rsp_i.tag)] &&
                   entry_hashed_q[entry_t'(ghash_rsp_i.tag)] &&
                   !entry_tagged_q[entry_t'(ghash_rsp_i.tag)])
  else $error("ime_line_dp_wr GHASH answer for an entry that did not ask");

  response_for_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_rsp_valid_i |-> writing_q[slot_t'(data_rsp_i.tag)])
  else $error("ime_line_dp_wr memory B for a slot without a write");

  done_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_rsp_valid_i |-> done_space)
  else $error("ime_line_dp_wr completion queue overflow");

  entries_power_of_two :
  assert property (@(posedge clk_i) (Entries & (Entries - 1)) == 0)
  else $error("ime_line_dp_wr entry pointers wrap only at a power of two");

  alloc_into_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_q |-> !entry_valid_q[alloc_ptr_q])
  else $error("ime_line_dp_wr entry allocated while in use");

  entries_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_q <= CountWidth'(Entries))
  else $error("ime_line_dp_wr entry count out of range");
`endif

endmodule
