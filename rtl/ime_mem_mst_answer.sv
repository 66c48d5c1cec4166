// Answers of the memory master: read lines, data write responses and metadata write acks

// R beats are gathered into whole lines, and a line is steered by its ID alone. Each data
// beat also goes out to its port as soon as it is registered. The top bit
// gives the class, the bits above the tag give the port and the low bits are the requester's
// own tag. The port valids are decoded while the line's last beat is registered, and every
// metadata port gets its own tag register, so each answer leaves a flop that drives one unit.
// A data write holds a write slot until its B, which keeps the port and tag, and the write
// table's acks use the metadata bus when no read line does.
module ime_mem_mst_answer
  import ime_pkg::*;
#(
    parameter int unsigned DataWidth = 512,
    parameter int unsigned ReadSlots = 16,
    parameter int unsigned NumDataPorts = 1,
    parameter int unsigned NumMetaPorts = 2,
    parameter int unsigned DataTagWidth = 8,
    parameter int unsigned MetaTagWidth = 4,
    parameter int unsigned DataWriteIds = 8,
    parameter int unsigned Entries = 16,
    parameter int unsigned IndexWidth = BlockIdxWidth,
    localparam int unsigned DataPortWidth = (NumDataPorts > 1) ? $clog2(NumDataPorts) : 1,
    localparam int unsigned MetaPortWidth = (NumMetaPorts > 1) ? $clog2(NumMetaPorts) : 1,
    localparam int unsigned WriteSlotWidth = (DataWriteIds > 1) ? $clog2(DataWriteIds) : 1,
    localparam int unsigned EntryIdxWidth = (Entries > 1) ? $clog2(Entries) : 1,
    localparam int unsigned IdLowWidth = MemIdWidth - 1,
    localparam int unsigned ReadSlotWidth = $clog2(ReadSlots)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              active_i,
    // R channel, with the read slot of the beat's ID
    input  logic                              r_valid_i,
    input  logic         [    MemIdWidth-1:0] r_id_i,
    input  logic         [ ReadSlotWidth-1:0] r_slot_i,
    input  logic         [     DataWidth-1:0] r_data_i,
    input  axi_resp_e                         r_resp_i,
    input  logic                              r_last_i,
    input  logic         [      TagWidth-1:0] r_user_i,
    output logic                              r_ready_o,
    input  logic         [     ReadSlots-1:0] slot_busy_i,
    // A whole line answered, and whether on the metadata bus
    output logic                              line_valid_o,
    output logic         [ ReadSlotWidth-1:0] line_slot_o,
    output logic                              meta_line_o,
    // Metadata write acks
    input  logic         [  NumMetaPorts-1:0] ack_port_i,
    input  logic         [   MemTagWidth-1:0] ack_tag_i,
    input  logic                              ack_error_i,
    input  logic         [    IndexWidth-1:0] ack_index_i,
    // B channel
    input  logic                              b_valid_i,
    input  logic         [    MemIdWidth-1:0] b_id_i,
    input  axi_resp_e                         b_resp_i,
    output logic                              b_ready_o,
    // Metadata write B, popped in the cycle it is shown
    output logic                              b_meta_valid_o,
    output logic         [ EntryIdxWidth-1:0] b_meta_entry_o,
    output logic                              b_error_o,
    // Data write slots
    input  logic                              wr_take_i,
    input  logic         [ DataPortWidth-1:0] wr_port_i,
    input  logic         [   MemTagWidth-1:0] wr_tag_i,
    output logic                              wr_free_o,
    output logic         [WriteSlotWidth-1:0] wr_slot_o,
    // Answers
    output logic         [  NumDataPorts-1:0] data_rd_beat_valid_o,
    output data_rd_beat_t                     data_rd_beat_o,
    output logic         [  NumDataPorts-1:0] data_rd_rsp_valid_o,
    output data_rd_rsp_t                      data_rd_rsp_o,
    output logic         [  NumDataPorts-1:0] data_wr_rsp_valid_o,
    output data_wr_rsp_t                      data_wr_rsp_o,
    output logic         [  NumMetaPorts-1:0] meta_rsp_valid_o,
    output meta_rsp_t    [  NumMetaPorts-1:0] meta_rsp_o,
    // No data write slot in use and no B waiting
    output logic                              wr_idle_o,
    output logic                              b_idle_o
);

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    axi_resp_e             resp;
  } b_entry_t;

  // ---------------------------------------------------------------------------------------
  // Read lines
  // ---------------------------------------------------------------------------------------

  logic                     line_valid;
  logic                     line_load;
  logic [   MemIdWidth-1:0] line_next_id;
  logic [    LineWidth-1:0] line_data;
  logic [     TagWidth-1:0] line_user;
  logic                     line_error;
  logic                     next_meta;
  logic [DataPortWidth-1:0] next_data_port;
  logic [MetaPortWidth-1:0] next_meta_port;
  logic                     beat_valid;
  logic [              1:0] beat_index;
  logic                     beat_last;
  logic [    DataWidth-1:0] beat_data;

  // Ready from the register after reset, answers to clients have no backpressure
  assign r_ready_o = active_i;

  ime_mem_mst_rdata #(
      .DataWidth(DataWidth),
      .ReadSlots(ReadSlots)
  ) u_rdata (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .r_valid_i     (r_valid_i),
      .r_ready_i     (r_ready_o),
      .r_id_i        (r_id_i),
      .r_slot_i      (r_slot_i),
      .r_data_i      (r_data_i),
      .r_resp_i      (r_resp_i),
      .r_last_i      (r_last_i),
      .r_user_i      (r_user_i),
      .slot_busy_i   (slot_busy_i),
      .beat_valid_o  (beat_valid),
      .beat_index_o  (beat_index),
      .beat_last_o   (beat_last),
      .beat_data_o   (beat_data),
      .resp_valid_o  (line_valid),
      .resp_slot_o   (line_slot_o),
      .resp_load_o   (line_load),
      .resp_next_id_o(line_next_id),
      .resp_data_o   (line_data),
      .resp_user_o   (line_user),
      .resp_error_o  (line_error)
  );

  assign line_valid_o   = line_valid;
  assign next_meta      = line_next_id[MemIdWidth-1];
  assign next_data_port = line_next_id[DataTagWidth+:DataPortWidth];
  assign next_meta_port = line_next_id[MetaTagWidth+:MetaPortWidth];

  // Port valids and tags, registered with the line
  logic                                      meta_line_q;
  logic [NumDataPorts-1:0]                   data_valid_q;
  logic [DataTagWidth-1:0]                   data_tag_q;
  logic [NumMetaPorts-1:0]                   meta_load;
  logic [NumMetaPorts-1:0]                   meta_valid_q;
  logic [NumMetaPorts-1:0][MetaTagWidth-1:0] meta_tag_q;

  always_comb begin
    for (int p = 0; p < NumMetaPorts; p++) begin
      meta_load[p] = line_load && next_meta && (next_meta_port == MetaPortWidth'(p));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_line_q  <= 1'b0;
      data_valid_q <= '0;
      data_tag_q   <= '0;
      meta_valid_q <= '0;
    end else begin
      meta_line_q  <= line_load && next_meta;
      meta_valid_q <= meta_load;
      for (int p = 0; p < NumDataPorts; p++) begin
        data_valid_q[p] <= line_load && !next_meta && (next_data_port == DataPortWidth'(p));
      end
      if (line_load && !next_meta) begin
        data_tag_q <= line_next_id[DataTagWidth-1:0];
      end
    end
  end

  // Each metadata port loads its own tag register, and only for its own lines, so synthesis
  // can't merge the copies. One register for all ports would drive every tree level and the
  // recovery unit across unit boundaries, where the unit's synthesis adds no buffers.
  for (genvar p = 0; p < NumMetaPorts; p++) begin : g_meta_tag
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_tag_q[p] <= '0;
      end else if (meta_load[p]) begin
        meta_tag_q[p] <= line_next_id[MetaTagWidth-1:0];
      end
    end
  end

  assign meta_line_o = meta_line_q;

  // Data beats, decoded from the registered ID
  always_comb begin
    for (int p = 0; p < NumDataPorts; p++) begin
      data_rd_beat_valid_o[p] = beat_valid && !next_meta && (next_data_port == DataPortWidth'(p));
    end
    data_rd_beat_o      = '0;
    data_rd_beat_o.tag  = MemTagWidth'(line_next_id[DataTagWidth-1:0]);
    data_rd_beat_o.beat = beat_index;
    data_rd_beat_o.last = beat_last;
    data_rd_beat_o.data[DataWidth-1:0] = beat_data;
  end

  always_comb begin
    data_rd_rsp_valid_o = data_valid_q;
    data_rd_rsp_o.tag   = MemTagWidth'(data_tag_q);
    data_rd_rsp_o.data  = line_data;
    data_rd_rsp_o.user  = line_user;
    data_rd_rsp_o.error = line_error;
  end

  // ---------------------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------------------

  logic                                             b_fifo_in_ready;
  b_entry_t                                         b_fifo_in;
  logic                                             b_fifo_out_valid;
  b_entry_t                                         b_fifo_out;
  logic     [               1:0]                    unused_b_count;
  logic                                             b_meta;
  logic     [WriteSlotWidth-1:0]                    b_slot;
  logic     [  DataWriteIds-1:0]                    wr_busy_q;
  logic     [  DataWriteIds-1:0][DataPortWidth-1:0] wr_port_q;
  logic     [  DataWriteIds-1:0][  MemTagWidth-1:0] wr_tag_q;

  assign b_ready_o      = active_i && b_fifo_in_ready;
  assign b_fifo_in.id   = b_id_i;
  assign b_fifo_in.resp = b_resp_i;

  // Every B leaves the queue in the cycle after it arrives
  ime_fifo #(
      .T    (b_entry_t),
      .Depth(2)
  ) u_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (b_valid_i && active_i),
      .in_ready_o (b_fifo_in_ready),
      .in_data_i  (b_fifo_in),
      .out_valid_o(b_fifo_out_valid),
      .out_ready_i(b_fifo_out_valid),
      .out_data_o (b_fifo_out),
      .count_o    (unused_b_count)
  );

  assign b_meta         = b_fifo_out.id[MemIdWidth-1];
  assign b_slot         = WriteSlotWidth'(b_fifo_out.id[IdLowWidth-1:0]);
  assign b_error_o      = (b_fifo_out.resp != AxiOkay);
  assign b_meta_valid_o = b_fifo_out_valid && b_meta;
  assign b_meta_entry_o = EntryIdxWidth'(b_fifo_out.id[IdLowWidth-1:0]);

  always_comb begin
    for (int p = 0; p < NumDataPorts; p++) begin
      data_wr_rsp_valid_o[p] = b_fifo_out_valid && !b_meta &&
                               (wr_port_q[b_slot] == DataPortWidth'(p));
    end
    data_wr_rsp_o.tag   = wr_tag_q[b_slot];
    data_wr_rsp_o.error = b_error_o;
  end

  // Lowest free data write slot
  always_comb begin
    wr_free_o = 1'b0;
    wr_slot_o = '0;
    for (int s = DataWriteIds - 1; s >= 0; s--) begin
      if (!wr_busy_q[s]) begin
        wr_free_o = 1'b1;
        wr_slot_o = WriteSlotWidth'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q <= '0;
      wr_port_q <= '0;
      wr_tag_q  <= '0;
    end else begin
      if (b_fifo_out_valid && !b_meta) begin
        wr_busy_q[b_slot] <= 1'b0;
      end
      if (wr_take_i) begin
        wr_busy_q[wr_slot_o] <= 1'b1;
        wr_port_q[wr_slot_o] <= wr_port_i;
        wr_tag_q[wr_slot_o]  <= wr_tag_i;
      end
    end
  end

  assign wr_idle_o = (wr_busy_q == '0);
  assign b_idle_o  = !b_fifo_out_valid;

  // ---------------------------------------------------------------------------------------
  // Metadata answers, read lines first
  // ---------------------------------------------------------------------------------------

  // A write answer names its block or node in the low data bits for the fault log. Its
  // other data bits are those of the read line bus and mean nothing.
  always_comb begin
    for (int p = 0; p < NumMetaPorts; p++) begin
      meta_rsp_valid_o[p] = meta_valid_q[p] || ack_port_i[p];
      meta_rsp_o[p].write = !meta_valid_q[p];
      meta_rsp_o[p].tag   = meta_valid_q[p] ? MemTagWidth'(meta_tag_q[p]) : ack_tag_i;
      meta_rsp_o[p].error = meta_valid_q[p] ? line_error : ack_error_i;
      meta_rsp_o[p].data  = line_data;
      if (!meta_valid_q[p]) meta_rsp_o[p].data[BlockIdxWidth-1:0] = BlockIdxWidth'(ack_index_i);
    end
  end

`ifndef SYNTHESIS
  b_slot_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_fifo_out_valid && !b_meta |-> wr_busy_q[b_slot])
  else $error("B for an ID not in use");

  no_write_slot_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_take_i |-> wr_free_o)
  else $error("ime_mem_mst_answer data write taken with every slot in use");

  ack_beside_no_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_port_i != '0 |-> !meta_line_o)
  else $error("ime_mem_mst_answer write ack and read line on the metadata bus at once");

  line_on_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) line_valid |-> $onehot(
      {data_valid_q, meta_valid_q}
  ))
  else $error("ime_mem_mst_answer read line answered on no port or on several");

  port_valid_with_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (data_valid_q != '0 || meta_valid_q != '0) |-> line_valid)
  else $error("ime_mem_mst_answer port valid without a read line");
`endif

endmodule
