// Write side of the host slave. W beats of the oldest AW burst are gathered per segment,
// and a finished segment takes a write slot, lands in the write buffer RAM with its
// strobes, and is queued for issue. A partial line is read first (LineRmwRead), the read
// data fills the unstrobed bytes when its line_done returns, and the slot then waits for
// its LineWrite. ime_line_dp reads the buffer through the wbuf port. A finished line keeps
// its slot until the host takes its burst's B, unless its burst has more lines than there
// are slots. In a drain a finished segment takes no slot and only marks its burst SLVERR.

module ime_axi_slv_wbuf
  import ime_axi_slv_pkg::*;
#(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    localparam int unsigned WrSlots = Cfg.wr_outstanding,
    localparam int unsigned WrSlotWidth = $clog2(WrSlots),
    localparam int unsigned DataWidth = Cfg.data_width
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          active_i,
    input  logic                                          drain_i,
    // Bursts from AW
    input  logic                                          burst_valid_i,
    output logic                                          burst_ready_o,
    input  burst_t                                        burst_i,
    // W channel
    input  logic                                          w_valid_i,
    output logic                                          w_ready_o,
    input  logic               [           DataWidth-1:0] w_data_i,
    input  logic               [         DataWidth/8-1:0] w_strb_i,
    input  logic                                          w_last_i,
    // Lines ready for issue
    output logic                                          line_valid_o,
    input  logic                                          line_ready_i,
    output write_line_t                                   line_o,
    // Merged lines waiting for their LineWrite
    output logic                                          merged_valid_o,
    output logic               [         WrSlotWidth-1:0] merged_slot_o,
    output logic               [             WrSlots-1:0] merged_grant_o,
    input  logic                                          merged_take_i,
    // Finish of a write slot
    input  logic                                          done_i,
    input  logic               [         WrSlotWidth-1:0] done_slot_i,
    input  ime_pkg::axi_resp_e                            done_resp_i,
    // A passing read-modify-write read taken from line_done
    input  logic                                          merge_valid_i,
    input  logic               [         WrSlotWidth-1:0] merge_slot_i,
    input  logic               [  ime_pkg::LineWidth-1:0] merge_data_i,
    // Buffer read port
    input  logic                                          wbuf_req_valid_i,
    output logic                                          wbuf_req_ready_o,
    input  ime_pkg::wbuf_req_t                            wbuf_req_i,
    output logic                                          wbuf_rsp_valid_o,
    output ime_pkg::wbuf_rsp_t                            wbuf_rsp_o,
    // B channel
    output logic                                          b_valid_o,
    input  logic                                          b_ready_i,
    output logic               [ime_pkg::HostIdWidth-1:0] b_id_o,
    output ime_pkg::axi_resp_e                            b_resp_o,
    // A burst taken from AW has not had its B taken
    output logic                                          open_o
);

  localparam int unsigned LineBytes = ime_pkg::LineBytes;
  localparam int unsigned LineWidth = ime_pkg::LineWidth;
  localparam int unsigned BusBytes = DataWidth / 8;
  localparam int unsigned BusLog2 = $clog2(BusBytes);
  localparam int unsigned BeatsPerLine = LineBytes / BusBytes;
  localparam int unsigned Bursts = Cfg.wr_outstanding;
  localparam int unsigned BurstWidth = $clog2(Bursts);
  localparam int unsigned EntryWidth = LineBytes + LineWidth;

  typedef struct packed {
    logic [LineBytes-1:0] strb;
    logic [LineWidth-1:0] data;
  } entry_t;

  // Burst table
  logic                                table_open;
  logic                                alloc_ready;
  logic               [BurstWidth-1:0] alloc_entry;
  logic                                alloc;
  logic                                add;
  logic                                drop;
  logic                                close;
  logic                                finish;
  logic               [BurstWidth-1:0] finish_entry;
  ime_pkg::axi_resp_e                  finish_resp;
  logic                                b_taken;
  logic               [BurstWidth-1:0] b_entry;

  // Segments of the burst whose W beats are taken
  logic                                segment_valid;
  logic                                segment_ready;
  segment_t                            segment;

  ime_axi_slv_split u_split (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .burst_valid_i  (burst_valid_i),
      .burst_ready_o  (burst_ready_o),
      .burst_i        (burst_i),
      .segment_valid_o(segment_valid),
      .segment_ready_i(segment_ready),
      .segment_o      (segment)
  );

  // A burst with more lines than slots is long, decided when the splitter takes it
  logic load;
  logic long_q;
  logic [Bursts-1:0] entry_long_q;

  assign load = burst_valid_i && burst_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_q <= 1'b0;
    end else if (load) begin
      long_q <= (burst_lines(
          burst_i.addr[OffsetWidth-1:0], burst_i.len, burst_i.size, burst_i.burst, burst_i.resp
      ) > LineCountWidth'(WrSlots));
    end
  end

  // Write slots
  logic [WrSlots-1:0] slot_busy_q;
  logic [WrSlots-1:0] slot_held_q;
  logic [BurstWidth-1:0] slot_burst_q[WrSlots];
  logic [WrSlots-1:0] merged_q;
  logic [WrSlotWidth-1:0] free_slot;
  logic free_valid;

  logic [WrSlots-1:0] unused_free_onehot;

  ime_axi_slv_first #(
      .N(WrSlots)
  ) u_free (
      .bits_i (~slot_busy_q),
      .first_o(unused_free_onehot),
      .index_o(free_slot),
      .valid_o(free_valid)
  );


  // Gathering
  logic [BeatCountWidth-1:0] beat_q;
  logic [OffsetWidth-1:0] offset_q;
  logic [BurstWidth-1:0] burst_entry_q;
  logic [LineWidth-1:0] gather_data_q;
  logic [LineBytes-1:0] gather_strb_q;

  logic [OffsetWidth-1:0] beat_offset;
  logic first_beat;
  logic final_beat;
  logic error_segment;
  logic [BurstWidth-1:0] burst_entry;
  logic [LineBytes-1:0] beat_strb;
  logic [LineWidth-1:0] beat_data;
  logic [LineBytes-1:0] line_strb;
  logic [LineWidth-1:0] line_data;
  logic take_beat;
  logic store_line;
  logic queue_ready;
  logic merge_write;

  assign beat_offset = (beat_q == '0) ? segment.offset : offset_q;
  assign first_beat = segment.first && (beat_q == '0);
  assign final_beat = ((beat_q + 1'b1) == segment.beats);
  assign error_segment = (segment.resp != ime_pkg::AxiOkay);
  assign burst_entry = first_beat ? alloc_entry : burst_entry_q;

  // Strobed lanes of the beat placed at their line bytes
  always_comb begin
    logic [BeatsPerLine-1:0] chunk_hit;
    for (int unsigned c = 0; c < BeatsPerLine; c++) begin
      chunk_hit[c] = (BeatsPerLine == 1) || (32'(beat_offset >> BusLog2) == c);
    end
    for (int unsigned i = 0; i < LineBytes; i++) begin
      beat_strb[i] = chunk_hit[i/BusBytes] && w_strb_i[i%BusBytes];
      beat_data[8*i+:8] = w_data_i[8*(i%BusBytes)+:8];
    end
    for (int unsigned i = 0; i < LineBytes; i++) begin
      line_data[8*i+:8] = beat_strb[i] ? beat_data[8*i+:8] : gather_data_q[8*i+:8];
    end
    line_strb = gather_strb_q | beat_strb;
  end

  // A beat that ends a segment needs a slot, the RAM write port and room in the queue
  assign store_line = final_beat && !error_segment && !drain_i;
  assign w_ready_o = active_i && segment_valid && (!first_beat || alloc_ready) &&
      (!store_line || (free_valid && !merge_write && queue_ready));
  assign take_beat = w_valid_i && w_ready_o;
  assign segment_ready = take_beat && final_beat;

  assign alloc = take_beat && first_beat;
  assign add = take_beat && store_line;
  assign drop = take_beat && final_beat && !error_segment && drain_i;
  assign close = take_beat && final_beat && segment.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q        <= '0;
      offset_q      <= '0;
      burst_entry_q <= '0;
      gather_data_q <= '0;
      gather_strb_q <= '0;
    end else if (take_beat) begin
      burst_entry_q <= burst_entry;
      if (final_beat) begin
        beat_q        <= '0;
        gather_strb_q <= '0;
      end else begin
        beat_q        <= beat_q + 1'b1;
        offset_q      <= next_offset(beat_offset, segment.size, segment.wrap);
        gather_data_q <= line_data;
        gather_strb_q <= line_strb;
      end
    end
  end

  // Issue queue
  write_line_t queue_in;
  logic [1:0] unused_queue_count;

  assign queue_in = '{
          slot: ime_pkg::SlotWidth'(free_slot),
          line: segment.line,
          partial: !(&line_strb)
      };

  ime_fifo #(
      .T    (write_line_t),
      .Depth(2)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (add),
      .in_ready_o (queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(line_valid_o),
      .out_ready_i(line_ready_i),
      .out_data_o (line_o),
      .count_o    (unused_queue_count)
  );

  // Merge of a read-modify-write. The RAM is read in the cycle the line is taken, and the
  // merged line is written in the next from a copy of the read data, so line_done never
  // waits for a merge. The copy is loaded every cycle and used only in a merge write.
  logic                     merge_read;
  logic   [WrSlotWidth-1:0] merge_slot_q;
  logic   [  LineWidth-1:0] merge_data_q;
  entry_t                   ram_rdata;
  entry_t                   merged;

  assign merge_read = merge_valid_i;
  assign finish = done_i;
  assign finish_entry = slot_burst_q[done_slot_i];
  assign finish_resp = (done_resp_i == ime_pkg::AxiOkay) ? ime_pkg::AxiOkay : ime_pkg::AxiSlverr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_write  <= 1'b0;
      merge_slot_q <= '0;
    end else begin
      merge_write <= merge_read;
      if (merge_read) merge_slot_q <= merge_slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    merge_data_q <= merge_data_i;
  end

  always_comb begin
    merged.strb = '1;
    for (int unsigned i = 0; i < LineBytes; i++) begin
      merged.data[8*i+:8] = ram_rdata.strb[i] ? ram_rdata.data[8*i+:8] : merge_data_q[8*i+:8];
    end
  end

  // Buffer read requests wait while a merge holds the read port
  logic                                        req_valid;
  ime_pkg::wbuf_req_t                          req;
  logic                                        req_ready;
  logic                                        req_take;
  logic                                        rsp_valid_q;
  logic               [                   1:0] unused_request_count;
  logic               [ime_pkg::SlotWidth-1:0] rsp_slot_q;

  ime_fifo #(
      .T    (ime_pkg::wbuf_req_t),
      .Depth(2)
  ) u_requests (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wbuf_req_valid_i && active_i),
      .in_ready_o (req_ready),
      .in_data_i  (wbuf_req_i),
      .out_valid_o(req_valid),
      .out_ready_i(!merge_read),
      .out_data_o (req),
      .count_o    (unused_request_count)
  );

  assign wbuf_req_ready_o = active_i && req_ready;
  assign req_take = req_valid && !merge_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_slot_q  <= '0;
    end else begin
      rsp_valid_q <= req_take;
      if (req_take) rsp_slot_q <= req.slot;
    end
  end

  assign wbuf_rsp_valid_o = rsp_valid_q;
  assign wbuf_rsp_o = '{slot: rsp_slot_q, data: ram_rdata.data};

  // Buffer RAM
  entry_t ram_wdata;

  assign ram_wdata = merge_write ? merged : '{strb: line_strb, data: line_data};

  ime_ram_1r1w #(
      .Depth(WrSlots),
      .Width(EntryWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (merge_write || add),
      .waddr_i(merge_write ? merge_slot_q : free_slot),
      .wdata_i(ram_wdata),
      .re_i   (merge_read || req_take),
      .raddr_i(merge_read ? merge_slot_i : WrSlotWidth'(req.slot)),
      .rdata_o(ram_rdata)
  );

  // A finished line of a long burst gives its slot back at once, because holding it until
  // the B would leave the burst waiting on its own lines
  logic hold_slot;
  logic [WrSlots-1:0] slot_release;

  assign hold_slot = !entry_long_q[finish_entry];

  always_comb begin
    for (int unsigned s = 0; s < WrSlots; s++) begin
      slot_release[s] = b_taken && slot_held_q[s] && (slot_burst_q[s] == b_entry);
    end
  end

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_held_q <= '0;
      merged_q    <= '0;
      entry_long_q <= '0;
      for (int unsigned s = 0; s < WrSlots; s++) slot_burst_q[s] <= '0;
    end else begin
      if (alloc) entry_long_q[alloc_entry] <= long_q;
      slot_busy_q <= slot_busy_q & ~slot_release;
      slot_held_q <= slot_held_q & ~slot_release;
      if (finish && hold_slot) slot_held_q[done_slot_i] <= 1'b1;
      if (finish && !hold_slot) slot_busy_q[done_slot_i] <= 1'b0;
      if (merge_write) merged_q[merge_slot_q] <= 1'b1;
      if (merged_take_i) merged_q[merged_slot_o] <= 1'b0;
      if (add) begin
        slot_busy_q[free_slot]  <= 1'b1;
        slot_burst_q[free_slot] <= burst_entry;
      end
    end
  end

  // Lowest merged slot
  ime_axi_slv_first #(
      .N(WrSlots)
  ) u_merged (
      .bits_i (merged_q),
      .first_o(merged_grant_o),
      .index_o(merged_slot_o),
      .valid_o(merged_valid_o)
  );


  ime_axi_slv_wresp #(
      .Cfg(Cfg)
  ) u_wresp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_ready_o(alloc_ready),
      .alloc_entry_o(alloc_entry),
      .alloc_i      (alloc),
      .alloc_id_i   (segment.id),
      .alloc_resp_i (segment.resp),
      .add_i        (add),
      .add_entry_i  (burst_entry),
      .fail_i       (drop),
      .fail_entry_i (burst_entry),
      .close_i      (close),
      .close_entry_i(burst_entry),
      .done_i       (finish),
      .done_entry_i (finish_entry),
      .done_resp_i  (finish_resp),
      .b_valid_o    (b_valid_o),
      .b_ready_i    (b_ready_i),
      .b_id_o       (b_id_o),
      .b_resp_o     (b_resp_o),
      .b_taken_o    (b_taken),
      .b_entry_o    (b_entry),
      .open_o       (table_open)
  );

  // The table entry is taken at the first W beat, while the segment is still offered
  assign open_o = segment_valid || table_open;

`ifndef SYNTHESIS
  done_on_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_i |-> slot_busy_q[done_slot_i] && !slot_held_q[done_slot_i])
  else $error("line_done for a free or finished write slot");

  held_slots_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_held_q & ~slot_busy_q) == '0)
  else $error("finished flag on a free write slot");

  held_slot_not_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slot_held_q & merged_q) == '0)
  else $error("finished write slot still waiting for its LineWrite");

  one_ram_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(merge_write && add))
  else $error("two writes to the write buffer in one cycle");

  merged_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merged_take_i |-> merged_valid_o)
  else $error("LineWrite issued for a slot that is not merged");

  wbuf_req_for_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wbuf_req_valid_i && wbuf_req_ready_o |->
                   slot_busy_q[WrSlotWidth'(wbuf_req_i.slot)] &&
                   (32'(wbuf_req_i.slot) < WrSlots))
  else $error("write buffer read of a free slot");

  w_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_beat |-> (w_last_i == (final_beat && segment.last)))
  else $error("WLAST differs from the burst length");

  w_ready_needs_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_ready_o |-> active_i)
  else $error("W taken while inactive");

  merged_pick_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $onehot0(merged_grant_o) && ((merged_grant_o & ~merged_q) == '0) &&
                   (merged_valid_o == (merged_q != '0)) &&
                   (merged_grant_o[merged_slot_o] || !merged_valid_o))
  else $error("merged slot pick not one-hot or not merged");

  add_to_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   add |-> free_valid && !slot_busy_q[free_slot])
  else $error("write line stored without a free slot");

  merged_slots_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (merged_q & ~slot_busy_q) == '0)
  else $error("merged flag on a free write slot");

  merge_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   merge_read |-> !merged_q[merge_slot_i] && slot_busy_q[merge_slot_i] &&
                   !(merge_write && (merge_slot_q == merge_slot_i)))
  else $error("second read-modify-write read for one slot");

  no_store_in_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_i |-> !add)
  else $error("write line stored in a drain");

  merge_not_finished :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   merge_read |-> !(done_i && (done_slot_i == merge_slot_i)))
  else $error("read-modify-write read merged and finished in one cycle");

  line_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_valid_o && !line_ready_i |=> line_valid_o && $stable(
      line_o
  ))
  else $error("queued write line changed while stalled");
`endif

endmodule
