// Read data of the memory master: beats gathered per ID into whole lines

// Every R beat is registered with its ID, read slot and beat index, then written into the lane
// RAM of its beat at that slot. The registered beat also leaves at once on the beat outputs.
// The last beat reads the earlier lanes back, so the whole line leaves one cycle after it with
// the first beat's user bits and an error if any beat had one. The line's ID is not registered
// here: the answer side registers its own valids and tag copies from resp_next_id_o while
// resp_load_o is asserted.
module ime_mem_mst_rdata
  import ime_pkg::*;
#(
    parameter int unsigned DataWidth = 512,
    parameter int unsigned ReadSlots = 16,
    localparam int unsigned ReadSlotWidth = $clog2(ReadSlots)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // R channel
    input  logic                          r_valid_i,
    input  logic                          r_ready_i,
    input  logic      [   MemIdWidth-1:0] r_id_i,
    input  logic      [ReadSlotWidth-1:0] r_slot_i,
    input  logic      [    DataWidth-1:0] r_data_i,
    input  axi_resp_e                     r_resp_i,
    input  logic                          r_last_i,
    input  logic      [     TagWidth-1:0] r_user_i,
    // Read slots in use
    input  logic      [    ReadSlots-1:0] slot_busy_i,
    // Registered beats, the ID is resp_next_id_o
    output logic                          beat_valid_o,
    output logic      [              1:0] beat_index_o,
    output logic                          beat_last_o,
    output logic      [    DataWidth-1:0] beat_data_o,
    // Whole lines
    output logic                          resp_valid_o,
    output logic      [ReadSlotWidth-1:0] resp_slot_o,
    output logic                          resp_load_o,
    output logic      [   MemIdWidth-1:0] resp_next_id_o,
    output logic      [    LineWidth-1:0] resp_data_o,
    output logic      [     TagWidth-1:0] resp_user_o,
    output logic                          resp_error_o
);

  localparam int unsigned Beats = LineWidth / DataWidth;
  localparam int unsigned BeatWidth = (Beats > 1) ? $clog2(Beats) : 1;
  localparam int unsigned LaneRams = (Beats > 1) ? Beats - 1 : 1;

  logic                     r_valid_q;
  logic [ReadSlotWidth-1:0] r_slot_q;
  logic [   MemIdWidth-1:0] r_id_q;
  logic [    DataWidth-1:0] r_data_q;
  logic                     r_error_q;
  logic                     r_last_q;
  logic                     r_more_q;
  logic [     TagWidth-1:0] r_user_q;
  logic [    BeatWidth-1:0] r_beat_q;
  logic [    BeatWidth-1:0] r_beat_next;
  logic [ReadSlotWidth-1:0] r_slot;

  logic                     resp_valid_q;
  logic [ReadSlotWidth-1:0] resp_slot_q;
  logic [    DataWidth-1:0] resp_last_q;
  logic                     resp_error_q;

  assign resp_valid_o = resp_valid_q;
  assign resp_slot_o = resp_slot_q;
  assign resp_next_id_o = r_id_q;
  assign resp_error_o = resp_error_q;
  assign beat_valid_o = r_valid_q;
  assign beat_index_o = 2'(r_beat_q);
  assign beat_last_o = r_last_q;
  assign beat_data_o = r_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_slot_q  <= '0;
      r_id_q    <= '0;
      r_data_q  <= '0;
      r_error_q <= 1'b0;
      r_last_q  <= 1'b0;
      r_more_q  <= 1'b0;
      r_user_q  <= '0;
      r_beat_q  <= '0;
    end else begin
      r_valid_q <= r_valid_i && r_ready_i;
      if (r_valid_i && r_ready_i) begin
        r_slot_q  <= r_slot_i;
        r_id_q    <= r_id_i;
        r_data_q  <= r_data_i;
        r_error_q <= (r_resp_i != AxiOkay);
        r_last_q  <= r_last_i;
        r_more_q  <= !r_last_i;
        r_user_q  <= r_user_i;
        r_beat_q  <= r_beat_next;
      end
    end
  end

  assign r_slot = r_slot_q;

  if (Beats > 1) begin : g_gather
    logic [ReadSlots-1:0][BeatWidth-1:0] beat_q;
    logic [ReadSlots-1:0]                error_q;
    logic [ LaneRams-1:0][DataWidth-1:0] lane_rdata;
    logic [ TagWidth-1:0]                lane_user;
    logic                                r_first;

    assign r_first = (r_beat_q == '0);
    assign r_beat_next = beat_q[r_slot_i];

    // Beats are counted as they are taken, so the index is a flop in the next cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_q <= '0;
      end else if (r_valid_i && r_ready_i) begin
        beat_q[r_slot_i] <= r_last_i ? '0 : beat_q[r_slot_i] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        error_q <= '0;
      end else if (r_valid_q) begin
        error_q[r_slot] <= r_last_q ? 1'b0 : (error_q[r_slot] || r_error_q);
      end
    end

    // Lane 0 keeps the first beat's user bits
    ime_ram_1p #(
        .Depth(ReadSlots),
        .Width(DataWidth + TagWidth)
    ) u_lane0 (
        .clk_i  (clk_i),
        .req_i  (r_valid_q && (r_last_q || r_first)),
        .we_i   (r_more_q),
        .addr_i (r_slot),
        .wdata_i({r_user_q, r_data_q}),
        .rdata_o({lane_user, lane_rdata[0]})
    );

    for (genvar lane = 1; lane < LaneRams; lane++) begin : g_lane
      ime_ram_1p #(
          .Depth(ReadSlots),
          .Width(DataWidth)
      ) u_lane (
          .clk_i  (clk_i),
          .req_i  (r_valid_q && (r_last_q || (r_beat_q == BeatWidth'(lane)))),
          .we_i   (r_more_q),
          .addr_i (r_slot),
          .wdata_i(r_data_q),
          .rdata_o(lane_rdata[lane])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        resp_valid_q <= 1'b0;
        resp_slot_q  <= '0;
        resp_last_q  <= '0;
        resp_error_q <= 1'b0;
      end else begin
        resp_valid_q <= r_valid_q && r_last_q;
        if (r_valid_q && r_last_q) begin
          resp_slot_q  <= r_slot;
          resp_last_q  <= r_data_q;
          resp_error_q <= error_q[r_slot] || r_error_q;
        end
      end
    end

    assign resp_load_o = r_valid_q && r_last_q;
    assign resp_data_o = {resp_last_q, lane_rdata};
    assign resp_user_o = lane_user;

`ifndef SYNTHESIS
    last_on_final_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     r_valid_q |-> (r_last_q == (r_beat_q == BeatWidth'(Beats - 1))))
    else $error("RLAST does not match the beat count of a line");
`endif
  end else begin : g_single
    logic [TagWidth-1:0] resp_user_q;

    assign r_beat_next = '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        resp_valid_q <= 1'b0;
        resp_slot_q  <= '0;
        resp_last_q  <= '0;
        resp_error_q <= 1'b0;
        resp_user_q  <= '0;
      end else begin
        resp_valid_q <= r_valid_q;
        if (r_valid_q) begin
          resp_slot_q  <= r_slot;
          resp_last_q  <= r_data_q;
          resp_error_q <= r_error_q;
          resp_user_q  <= r_user_q;
        end
      end
    end

    assign resp_load_o = r_valid_q;
    assign resp_data_o = resp_last_q;
    assign resp_user_o = resp_user_q;
  end

`ifndef SYNTHESIS
  // Responses only for IDs in use
  r_id_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> slot_busy_i[r_slot])
  else $error("R beat for an ID not in use");

  r_id_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_i && r_ready_i |-> 32'(r_slot_i) < ReadSlots)
  else $error("R beat ID out of range");

  more_flag_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> r_more_q == !r_last_q)
  else $error("ime_mem_mst_rdata write enable register out of step with its beat");

  line_for_busy_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_q |-> slot_busy_i[resp_slot_q])
  else $error("ime_mem_mst_rdata line for a read slot not in use");
`endif

endmodule
