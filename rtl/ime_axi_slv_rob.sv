// Read reorder buffer. A read slot holds one segment from its issue until the host has
// taken its last beat. line_done writes the line into the RAM and marks the slot done, a
// refused line marks it done with SLVERR in the same or any other cycle, and segments leave
// in per-ID order, one beat a cycle, from the head of every ID that has its data. A segment
// answered with an error is done at once and sends poison.

module ime_axi_slv_rob
  import ime_axi_slv_pkg::*;
#(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    localparam int unsigned RdSlots = Cfg.rd_outstanding,
    localparam int unsigned RdSlotWidth = $clog2(RdSlots),
    localparam int unsigned DataWidth = Cfg.data_width
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // Slot allocation
    output logic                                          free_valid_o,
    output logic               [         RdSlotWidth-1:0] free_slot_o,
    input  logic                                          alloc_i,
    input  segment_t                                      alloc_segment_i,
    // Line data from line_done
    input  logic                                          done_i,
    input  logic               [         RdSlotWidth-1:0] done_slot_i,
    input  ime_pkg::axi_resp_e                            done_resp_i,
    input  logic               [  ime_pkg::LineWidth-1:0] done_data_i,
    // Refused line, answered SLVERR with poison and no data written
    input  logic                                          refused_i,
    input  logic               [         RdSlotWidth-1:0] refused_slot_i,
    // R channel
    output logic                                          r_valid_o,
    input  logic                                          r_ready_i,
    output logic               [ime_pkg::HostIdWidth-1:0] r_id_o,
    output logic               [           DataWidth-1:0] r_data_o,
    output ime_pkg::axi_resp_e                            r_resp_o,
    output logic                                          r_last_o,
    // The host took the last beat of a segment
    output logic                                          release_o
);

  localparam int unsigned BusBytes = DataWidth / 8;
  localparam int unsigned BusLog2 = $clog2(BusBytes);
  localparam int unsigned BeatsPerLine = ime_pkg::LineBytes / BusBytes;
  localparam int unsigned ChunkWidth = (BeatsPerLine > 1) ? $clog2(BeatsPerLine) : 1;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);

  // Read data of a refused or failed line, every byte
  localparam logic [7:0] PoisonByte = 8'hde;

  typedef struct packed {
    logic [RdSlotWidth-1:0]          slot;
    logic                            final_beat;
    logic [ime_pkg::HostIdWidth-1:0] id;
    logic [DataWidth-1:0]            data;
    ime_pkg::axi_resp_e              resp;
    logic                            last;
  } beat_t;

  // Slot state
  logic               [             RdSlots-1:0] busy_q;
  logic               [             RdSlots-1:0] done_q;
  ime_pkg::axi_resp_e                            resp_q     [RdSlots];
  logic               [ime_pkg::HostIdWidth-1:0] id_q       [RdSlots];
  logic               [         OffsetWidth-1:0] offset_q   [RdSlots];
  logic               [           SizeWidth-1:0] size_q     [RdSlots];
  logic               [         OffsetWidth-1:0] wrap_q     [RdSlots];
  logic               [      BeatCountWidth-1:0] beats_q    [RdSlots];
  logic               [             RdSlots-1:0] last_q;

  // Lowest free slot
  logic               [             RdSlots-1:0] free_grant;

  ime_axi_slv_first #(
      .N(RdSlots)
  ) u_free (
      .bits_i (~busy_q),
      .first_o(free_grant),
      .index_o(free_slot_o),
      .valid_o(free_valid_o)
  );


  // Per-ID order
  logic [    RdSlots-1:0] head;
  logic                   pick_take;
  logic [    RdSlots-1:0] pick_req;
  logic                   pick_valid;
  logic [RdSlotWidth-1:0] pick_slot;
  logic [    RdSlots-1:0] pick_grant;

  ime_axi_slv_order #(
      .Entries(RdSlots),
      .IdWidth(ime_pkg::HostIdWidth)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .entry_id_i  (id_q),
      .push_i      (alloc_i),
      .push_grant_i(free_grant),
      .push_id_i   (alloc_segment_i.id),
      .pop_i       (pick_take),
      .pop_grant_i (pick_grant),
      .pop_entry_i (pick_slot),
      .head_o      (head)
  );

  logic unused_segment_fields;

  assign pick_req = busy_q & done_q & head;
  assign unused_segment_fields = ^{alloc_segment_i.line, alloc_segment_i.first};

  ime_rr_arb #(
      .N(RdSlots)
  ) u_pick (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (pick_req),
      .ack_i      (pick_take),
      .gnt_o      (pick_grant),
      .gnt_idx_o  (pick_slot),
      .valid_o    (pick_valid)
  );

  // A segment on its way out, beats counts those still to send
  typedef struct packed {
    logic [RdSlotWidth-1:0]          slot;
    logic [ime_pkg::HostIdWidth-1:0] id;
    logic [OffsetWidth-1:0]          offset;
    logic [SizeWidth-1:0]            size;
    logic [OffsetWidth-1:0]          wrap;
    logic [BeatCountWidth-1:0]       beats;
    logic                            last;
    ime_pkg::axi_resp_e              resp;
  } out_segment_t;

  // The picked segment waits one cycle in held_q, so the pick ends in a register. The
  // segment whose beats are being sent sits in gen_q with the offset of its last beat.
  out_segment_t                                  picked;
  out_segment_t                                  held_q;
  logic                                          held_valid_q;
  logic                                          held_take;
  out_segment_t                                  gen_q;
  out_segment_t                                  gen_next;
  logic                                          gen_valid_q;

  // Beat chosen this cycle
  logic                                          credit;
  logic                                          issue;
  out_segment_t                                  beat;
  logic                                          beat_final;
  logic               [       OutCountWidth-1:0] out_count;

  // Output stage
  logic                                          stage_valid_q;
  logic               [         RdSlotWidth-1:0] stage_slot_q;
  logic                                          stage_final_q;
  logic               [ime_pkg::HostIdWidth-1:0] stage_id_q;
  logic               [          ChunkWidth-1:0] stage_chunk_q;
  ime_pkg::axi_resp_e                            stage_resp_q;
  logic                                          stage_last_q;
  beat_t                                         r_beat;

  // Descriptor of the picked slot, one OR tree a bit of the one-hot grant
  out_segment_t                                  slot_segment  [RdSlots];

  always_comb begin
    for (int unsigned s = 0; s < RdSlots; s++) begin
      slot_segment[s] = '{
          slot: RdSlotWidth'(s),
          id: id_q[s],
          offset: offset_q[s],
          size: size_q[s],
          wrap: wrap_q[s],
          beats: beats_q[s],
          last: last_q[s],
          resp: resp_q[s]
      };
    end
  end

  wire [$bits(out_segment_t)-1:0] picked_bits;

  for (genvar b = 0; b < $bits(out_segment_t); b++) begin : g_picked
    logic [RdSlots-1:0] column;
    for (genvar s = 0; s < RdSlots; s++) begin : g_slot
      assign column[s] = slot_segment[s][b];
    end
    assign picked_bits[b] = |(pick_grant & column);
  end

  assign picked = picked_bits;

  always_comb begin
    if (gen_valid_q) begin
      beat = gen_q;
      beat.offset = next_offset(gen_q.offset, gen_q.size, gen_q.wrap);
    end else begin
      beat = held_q;
    end
  end

  // Room for the beat in the RAM stage and the output FIFO
  assign credit = (32'(out_count) + 32'(stage_valid_q)) < OutDepth;
  assign issue = credit && (gen_valid_q || held_valid_q);
  assign held_take = issue && !gen_valid_q;
  assign pick_take = pick_valid && (!held_valid_q || held_take);
  assign beat_final = (beat.beats == BeatCountWidth'(1));

  always_comb begin
    gen_next = beat;
    gen_next.beats = beat.beats - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_q       <= '0;
      gen_valid_q  <= 1'b0;
      gen_q        <= '0;
    end else begin
      if (pick_take) begin
        held_valid_q <= 1'b1;
        held_q       <= picked;
      end else if (held_take) begin
        held_valid_q <= 1'b0;
      end
      if (issue) begin
        gen_valid_q <= !beat_final;
        gen_q       <= gen_next;
      end
    end
  end

  // A slot is given back only once the host has taken the segment's last beat, so beats
  // waiting in the output stage and FIFO still count against the read limit
  logic release_slot;

  // Slot bookkeeping
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      done_q <= '0;
      last_q <= '0;
      for (int unsigned s = 0; s < RdSlots; s++) begin
        resp_q[s]   <= ime_pkg::AxiOkay;
        id_q[s]     <= '0;
        offset_q[s] <= '0;
        size_q[s]   <= '0;
        wrap_q[s]   <= '0;
        beats_q[s]  <= '0;
      end
    end else begin
      if (issue && beat_final) begin
        done_q[beat.slot] <= 1'b0;
      end
      if (release_slot) begin
        busy_q[r_beat.slot] <= 1'b0;
      end
      if (done_i) begin
        done_q[done_slot_i] <= 1'b1;
        resp_q[done_slot_i] <= done_resp_i;
      end
      if (refused_i) begin
        done_q[refused_slot_i] <= 1'b1;
        resp_q[refused_slot_i] <= ime_pkg::AxiSlverr;
      end
      for (int unsigned s = 0; s < RdSlots; s++) begin
        if (alloc_i && free_grant[s]) begin
          busy_q[s]   <= 1'b1;
          done_q[s]   <= (alloc_segment_i.resp != ime_pkg::AxiOkay);
          resp_q[s]   <= alloc_segment_i.resp;
          id_q[s]     <= alloc_segment_i.id;
          offset_q[s] <= alloc_segment_i.offset;
          size_q[s]   <= alloc_segment_i.size;
          wrap_q[s]   <= alloc_segment_i.wrap;
          beats_q[s]  <= alloc_segment_i.beats;
          last_q[s]   <= alloc_segment_i.last;
        end
      end
    end
  end

  // Line RAM
  logic [ime_pkg::LineWidth-1:0] line_data;

  ime_ram_1r1w #(
      .Depth(RdSlots),
      .Width(ime_pkg::LineWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (done_i),
      .waddr_i(done_slot_i),
      .wdata_i(done_data_i),
      .re_i   (issue && (beat.resp == ime_pkg::AxiOkay)),
      .raddr_i(beat.slot),
      .rdata_o(line_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_slot_q  <= '0;
      stage_final_q <= 1'b0;
      stage_id_q    <= '0;
      stage_chunk_q <= '0;
      stage_resp_q  <= ime_pkg::AxiOkay;
      stage_last_q  <= 1'b0;
    end else begin
      stage_valid_q <= issue;
      if (issue) begin
        stage_slot_q  <= beat.slot;
        stage_final_q <= beat_final;
        stage_id_q    <= beat.id;
        stage_chunk_q <= (BeatsPerLine > 1) ? ChunkWidth'(beat.offset >> BusLog2) : '0;
        stage_resp_q  <= beat.resp;
        stage_last_q  <= beat.last && beat_final;
      end
    end
  end

  // Beat data, poison for errors
  beat_t out_beat;
  logic  out_ready;

  always_comb begin
    out_beat.slot       = stage_slot_q;
    out_beat.final_beat = stage_final_q;
    out_beat.id         = stage_id_q;
    out_beat.resp       = stage_resp_q;
    out_beat.last       = stage_last_q;
    if (stage_resp_q == ime_pkg::AxiOkay) begin
      out_beat.data = line_data[32'(stage_chunk_q)*DataWidth+:DataWidth];
    end else begin
      out_beat.data = {BusBytes{PoisonByte}};
    end
  end

  ime_fifo #(
      .T    (beat_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (stage_valid_q),
      .in_ready_o (out_ready),
      .in_data_i  (out_beat),
      .out_valid_o(r_valid_o),
      .out_ready_i(r_ready_i),
      .out_data_o (r_beat),
      .count_o    (out_count)
  );

  assign release_slot = r_valid_o && r_ready_i && r_beat.final_beat;

  assign release_o = release_slot;

  assign r_id_o   = r_beat.id;
  assign r_data_o = r_beat.data;
  assign r_resp_o = r_beat.resp;
  assign r_last_o = r_beat.last;

`ifndef SYNTHESIS
  alloc_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> free_valid_o)
  else $error("read segment without a free slot");

  done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_i |-> busy_q[done_slot_i] && !done_q[done_slot_i])
  else $error("line_done for a read slot that is free or already done");

  refused_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   refused_i |-> busy_q[refused_slot_i] && !done_q[refused_slot_i] &&
                   !(done_i && (done_slot_i == refused_slot_i)))
  else $error("refused line for a read slot that is free or already done");

  out_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_q |-> out_ready)
  else $error("R output FIFO overflow");

  beat_from_done_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   issue |-> busy_q[beat.slot] && done_q[beat.slot])
  else $error("beat sent from a slot without data");

  free_grant_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $onehot0(free_grant) && ((free_grant & busy_q) == '0) &&
                   (free_valid_o == (free_grant != '0)) && (free_grant[free_slot_o] || !free_valid_o))
  else $error("free read slot pick not one-hot or busy");

  release_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_slot |-> busy_q[r_beat.slot] && !done_q[r_beat.slot])
  else $error("read slot given back while free or still holding data");

  done_slots_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_q & ~busy_q) == '0)
  else $error("read slot done while free");

  pick_done_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick_take |-> busy_q[pick_slot] && done_q[pick_slot] && head[pick_slot])
  else $error("read segment sent out of order or before its data");

  r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      r_beat
  ))
  else $error("R changed while stalled");
`endif

endmodule
