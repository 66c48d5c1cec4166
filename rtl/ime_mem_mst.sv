// Memory AXI4 master shared by the data path and the metadata levels

// Every request is one line. Reads take an ID from a free pool per class, so responses may
// return in any order, and the beats of a line are gathered per ID in lane RAMs. Metadata
// writes wait in a small table in which a later write replaces a queued one or waits for the B
// of the one in flight, and a metadata read waits while its address is in the table. Metadata
// reads go first, and data writes go ahead of metadata writes until one of those has waited
// WriteBackAgeLimit cycles.
module ime_mem_mst
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter type mem_req_t = mem512_req_t,
    parameter type mem_rsp_t = mem512_rsp_t,
    parameter int unsigned NumDataPorts = 1,
    parameter int unsigned NumMetaPorts = Cfg.tree_levels + 2,
    parameter int unsigned DataReadIds = Cfg.rd_outstanding + Cfg.wr_outstanding,
    parameter int unsigned DataWriteIds = Cfg.wr_outstanding,
    parameter int unsigned MetaReadIds = Cfg.ctr_mshrs + Cfg.tree_levels * Cfg.spec_entries,
    parameter int unsigned MetaWriteEntries = 16,
    parameter int unsigned WriteBackAgeLimit = 256,
    localparam int unsigned DataPortWidth = (NumDataPorts > 1) ? $clog2(NumDataPorts) : 1,
    localparam int unsigned MetaPortWidth = (NumMetaPorts > 1) ? $clog2(NumMetaPorts) : 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  ctl_t                            ctl_i,
    // Data lines
    input  logic         [NumDataPorts-1:0] data_rd_valid_i,
    input  data_rd_req_t [NumDataPorts-1:0] data_rd_req_i,
    output logic         [NumDataPorts-1:0] data_rd_ready_o,
    output logic         [NumDataPorts-1:0] data_rd_rsp_valid_o,
    output data_rd_rsp_t [NumDataPorts-1:0] data_rd_rsp_o,
    input  logic         [NumDataPorts-1:0] data_wr_valid_i,
    input  data_wr_req_t [NumDataPorts-1:0] data_wr_req_i,
    output logic         [NumDataPorts-1:0] data_wr_ready_o,
    output logic         [NumDataPorts-1:0] data_wr_rsp_valid_o,
    output data_wr_rsp_t [NumDataPorts-1:0] data_wr_rsp_o,
    // Metadata lines
    input  logic         [NumMetaPorts-1:0] meta_valid_i,
    input  meta_req_t    [NumMetaPorts-1:0] meta_req_i,
    output logic         [NumMetaPorts-1:0] meta_ready_o,
    output logic         [NumMetaPorts-1:0] meta_rsp_valid_o,
    output meta_rsp_t    [NumMetaPorts-1:0] meta_rsp_o,
    // Memory
    output mem_req_t                        mem_req_o,
    input  mem_rsp_t                        mem_rsp_i,
    // Nothing queued or outstanding, and no write outstanding
    output logic                            idle_o,
    output logic                            writes_idle_o
);

  localparam int unsigned DataWidth = Cfg.data_width;
  localparam int unsigned Beats = LineWidth / DataWidth;
  localparam int unsigned BeatWidth = (Beats > 1) ? $clog2(Beats) : 1;
  localparam int unsigned LaneRams = (Beats > 1) ? Beats - 1 : 1;
  localparam logic [2:0] AxSize = 3'($clog2(DataWidth / 8));
  localparam logic [7:0] AxLen = 8'(Beats - 1);
  localparam logic [3:0] AxCache = 4'b0010;
  localparam logic [3:0] QosMetaRead = 4'd2;
  localparam logic [3:0] QosData = 4'd1;
  localparam logic [3:0] QosMetaWrite = 4'd0;
  localparam int unsigned IdLowWidth = MemIdWidth - 1;
  localparam int unsigned ReadSlots = DataReadIds + MetaReadIds;
  localparam int unsigned ReadSlotWidth = $clog2(ReadSlots);
  localparam int unsigned WriteSlotWidth = (DataWriteIds > 1) ? $clog2(DataWriteIds) : 1;
  localparam int unsigned EntryIdxWidth = (MetaWriteEntries > 1) ? $clog2(MetaWriteEntries) : 1;
  localparam int unsigned PortWidth = (DataPortWidth > MetaPortWidth) ? DataPortWidth
                                                                       : MetaPortWidth;
  localparam int unsigned AgeWidth = $clog2(WriteBackAgeLimit + 1);
  localparam int unsigned AckDepth = 2;

  if (DataReadIds > (1 << IdLowWidth) || MetaReadIds > (1 << IdLowWidth) ||
      DataWriteIds > (1 << IdLowWidth) || MetaWriteEntries > (1 << IdLowWidth)) begin : g_id_check
    $error("ime_mem_mst ID pools exceed the AXI ID space");
  end

  // Level start offsets inside the metadata window
  typedef logic [MemAddrWidth-1:0] addr_t;

  function automatic addr_t level_offset(int unsigned level);
    addr_t offset;
    offset = '0;
    for (int unsigned j = 0; j < level; j++) begin
      offset = offset + (addr_t'(1) << (Cfg.region_log2_max - 12 - 3 * j + 6));
    end
    return offset;
  endfunction

  function automatic addr_t meta_address(addr_t base, logic [LevelWidth-1:0] level,
                                         logic [BlockIdxWidth-1:0] index);
    addr_t offset;
    offset = '0;
    for (int unsigned k = 0; k <= Cfg.tree_levels; k++) begin
      if (32'(level) == k) offset = level_offset(k);
    end
    return base + (offset | (addr_t'(index) << 6));
  endfunction

  function automatic int unsigned first_set(logic [ReadSlots-1:0] vector, int unsigned low,
                                            int unsigned count);
    int unsigned found;
    found = low;
    for (int i = int'(low + count) - 1; i >= int'(low); i--) begin
      if (vector[i]) found = unsigned'(i);
    end
    return found;
  endfunction

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    addr_t                 addr;
    logic [3:0]            qos;
  } ax_entry_t;

  typedef struct packed {
    logic [LineWidth-1:0] data;
    logic [TagWidth-1:0]  user;
  } wline_t;

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    axi_resp_e             resp;
  } b_entry_t;

  typedef struct packed {
    logic [MemTagWidth-1:0] tag;
    logic                   error;
  } ack_t;

  typedef struct packed {
    logic                     meta;
    logic [IdLowWidth-1:0]    id;
    logic [LevelWidth-1:0]    level;
    logic [BlockIdxWidth-1:0] index;
    logic [LineIdxWidth-1:0]  line;
  } ar_stage_t;

  typedef struct packed {
    logic                     meta;
    logic [IdLowWidth-1:0]    id;
    logic [LevelWidth-1:0]    level;
    logic [BlockIdxWidth-1:0] index;
    logic [LineIdxWidth-1:0]  line;
    logic [LineWidth-1:0]     data;
    logic [TagWidth-1:0]      user;
  } w_stage_t;

  // Out of reset, so no port takes a transfer while in reset
  logic active_q;

  // Only the window base is used here
  logic unused_ctl;
  assign unused_ctl = ^{ctl_i.region_log2, ctl_i.stop_loss, ctl_i.idle_cycles};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------------------
  // Metadata write table
  // ---------------------------------------------------------------------------------------

  logic [MetaWriteEntries-1:0]                       entry_valid_q;
  logic [MetaWriteEntries-1:0]                       entry_issued_q;
  logic [MetaWriteEntries-1:0]                       entry_wait_q;
  logic [MetaWriteEntries-1:0][   EntryIdxWidth-1:0] entry_pred_q;
  logic [MetaWriteEntries-1:0][      LevelWidth-1:0] entry_level_q;
  logic [MetaWriteEntries-1:0][   BlockIdxWidth-1:0] entry_index_q;
  logic [MetaWriteEntries-1:0][   MetaPortWidth-1:0] entry_port_q;
  logic [MetaWriteEntries-1:0][     MemTagWidth-1:0] entry_tag_q;
  logic [MetaWriteEntries-1:0][        AgeWidth-1:0] entry_age_q;

  // Head of each metadata port against the table
  logic [    NumMetaPorts-1:0]                       meta_rd_blocked;
  logic [    NumMetaPorts-1:0][MetaWriteEntries-1:0] meta_match;

  always_comb begin
    for (int p = 0; p < NumMetaPorts; p++) begin
      for (int e = 0; e < MetaWriteEntries; e++) begin
        meta_match[p][e] = entry_valid_q[e] && (entry_level_q[e] == meta_req_i[p].level) &&
                           (entry_index_q[e] == meta_req_i[p].index);
      end
      meta_rd_blocked[p] = (meta_match[p] != '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------------------

  logic        [    ReadSlots-1:0]                  rd_busy_q;
  logic        [    ReadSlots-1:0][  PortWidth-1:0] rd_port_q;
  logic        [    ReadSlots-1:0][MemTagWidth-1:0] rd_tag_q;

  logic        [ NumMetaPorts-1:0]                  meta_rd_req;
  logic        [ NumMetaPorts-1:0]                  meta_rd_gnt;
  logic        [MetaPortWidth-1:0]                  meta_rd_idx;
  logic                                             meta_rd_any;
  logic        [ NumDataPorts-1:0]                  data_rd_gnt;
  logic        [DataPortWidth-1:0]                  data_rd_idx;
  logic                                             data_rd_any;
  logic                                             meta_rd_free;
  logic                                             data_rd_free;
  int unsigned                                      meta_rd_slot;
  int unsigned                                      data_rd_slot;
  logic                                             ar_take_meta;
  logic                                             ar_take_data;

  logic                                             ar_stage_valid_q;
  ar_stage_t                                        ar_stage_q;
  logic                                             ar_stage_free;
  logic                                             ar_fifo_in_ready;
  ax_entry_t                                        ar_fifo_in;
  logic                                             ar_fifo_out_valid;
  ax_entry_t                                        ar_fifo_out;
  logic        [              1:0]                  unused_ar_count;

  always_comb begin
    for (int p = 0; p < NumMetaPorts; p++) begin
      meta_rd_req[p] = meta_valid_i[p] && !meta_req_i[p].write && !meta_rd_blocked[p];
    end
  end

  ime_rr_arb #(
      .N(NumMetaPorts)
  ) u_meta_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (meta_rd_req),
      .ack_i    (ar_take_meta),
      .gnt_o    (meta_rd_gnt),
      .gnt_idx_o(meta_rd_idx),
      .valid_o  (meta_rd_any)
  );

  // One data port needs no arbiter
  if (NumDataPorts > 1) begin : g_data_rd_arb
    ime_rr_arb #(
        .N(NumDataPorts)
    ) u_data_rd_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (data_rd_valid_i),
        .ack_i    (ar_take_data),
        .gnt_o    (data_rd_gnt),
        .gnt_idx_o(data_rd_idx),
        .valid_o  (data_rd_any)
    );
  end else begin : g_data_rd_one
    assign data_rd_gnt = data_rd_valid_i;
    assign data_rd_idx = '0;
    assign data_rd_any = data_rd_valid_i[0];
  end

  assign meta_rd_free  = (~rd_busy_q[DataReadIds+:MetaReadIds] != '0);
  assign data_rd_free  = (~rd_busy_q[0+:DataReadIds] != '0);
  assign meta_rd_slot  = first_set(~rd_busy_q, DataReadIds, MetaReadIds);
  assign data_rd_slot  = first_set(~rd_busy_q, 0, DataReadIds);
  assign ar_stage_free = !ar_stage_valid_q || ar_fifo_in_ready;

  // Metadata reads first, then data reads
  assign ar_take_meta  = active_q && ar_stage_free && meta_rd_any && meta_rd_free;
  assign ar_take_data  = active_q && ar_stage_free && !ar_take_meta && data_rd_any && data_rd_free;

  always_comb begin
    for (int p = 0; p < NumDataPorts; p++) begin
      data_rd_ready_o[p] = ar_take_data && data_rd_gnt[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_stage_valid_q <= 1'b0;
      ar_stage_q       <= '0;
    end else if (ar_take_meta) begin
      ar_stage_valid_q <= 1'b1;
      ar_stage_q.meta  <= 1'b1;
      ar_stage_q.id    <= IdLowWidth'(meta_rd_slot - DataReadIds);
      ar_stage_q.level <= meta_req_i[meta_rd_idx].level;
      ar_stage_q.index <= meta_req_i[meta_rd_idx].index;
      ar_stage_q.line  <= '0;
    end else if (ar_take_data) begin
      ar_stage_valid_q <= 1'b1;
      ar_stage_q.meta  <= 1'b0;
      ar_stage_q.id    <= IdLowWidth'(data_rd_slot);
      ar_stage_q.level <= '0;
      ar_stage_q.index <= '0;
      ar_stage_q.line  <= data_rd_req_i[data_rd_idx].line;
    end else if (ar_fifo_in_ready) begin
      ar_stage_valid_q <= 1'b0;
    end
  end

  always_comb begin
    ar_fifo_in.id = {ar_stage_q.meta, ar_stage_q.id};
    if (ar_stage_q.meta) begin
      ar_fifo_in.addr = meta_address(ctl_i.meta_base, ar_stage_q.level, ar_stage_q.index);
      ar_fifo_in.qos  = QosMetaRead;
    end else begin
      ar_fifo_in.addr = addr_t'({ar_stage_q.line, 6'b0});
      ar_fifo_in.qos  = QosData;
    end
  end

  ime_fifo #(
      .T    (ax_entry_t),
      .Depth(2)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ar_stage_valid_q),
      .in_ready_o (ar_fifo_in_ready),
      .in_data_i  (ar_fifo_in),
      .out_valid_o(ar_fifo_out_valid),
      .out_ready_i(mem_rsp_i.ar_ready),
      .out_data_o (ar_fifo_out),
      .count_o    (unused_ar_count)
  );

  // ---------------------------------------------------------------------------------------
  // Metadata write intake
  // ---------------------------------------------------------------------------------------

  logic      [    NumMetaPorts-1:0] meta_wr_req;
  logic      [    NumMetaPorts-1:0] meta_wr_gnt;
  logic      [   MetaPortWidth-1:0] meta_wr_idx;
  logic                             meta_wr_any;
  meta_req_t                        wr_in;
  logic                             unused_wr_in_write;
  logic      [MetaWriteEntries-1:0] wr_in_match;
  logic      [MetaWriteEntries-1:0] wr_in_queued;
  logic      [MetaWriteEntries-1:0] wr_in_flight;
  logic                             wr_replace;
  logic      [   EntryIdxWidth-1:0] wr_replace_idx;
  logic      [   EntryIdxWidth-1:0] wr_flight_idx;
  logic                             wr_free_any;
  logic      [   EntryIdxWidth-1:0] wr_free_idx;
  logic                             wr_take;
  logic                             wr_alloc;
  logic      [    NumMetaPorts-1:0] ack_in_ready;
  logic      [    NumMetaPorts-1:0] ack_push_b;
  logic                             replace_ack_ok;

  // Write issue selection, needed here so that an entry being issued is not replaced
  logic                             w_issue_meta;
  logic      [   EntryIdxWidth-1:0] w_issue_entry;

  always_comb begin
    for (int p = 0; p < NumMetaPorts; p++) begin
      meta_wr_req[p] = meta_valid_i[p] && meta_req_i[p].write;
    end
  end

  ime_rr_arb #(
      .N(NumMetaPorts)
  ) u_meta_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (meta_wr_req),
      .ack_i    (wr_take),
      .gnt_o    (meta_wr_gnt),
      .gnt_idx_o(meta_wr_idx),
      .valid_o  (meta_wr_any)
  );

  assign wr_in              = meta_req_i[meta_wr_idx];
  assign unused_wr_in_write = wr_in.write;
  assign wr_in_match        = meta_match[meta_wr_idx];

  always_comb begin
    for (int e = 0; e < MetaWriteEntries; e++) begin
      wr_in_queued[e] = wr_in_match[e] && !entry_issued_q[e] &&
                        !(w_issue_meta && (w_issue_entry == EntryIdxWidth'(e)));
      wr_in_flight[e] = wr_in_match[e] && !wr_in_queued[e];
    end
    wr_replace_idx = '0;
    wr_flight_idx  = '0;
    wr_free_idx    = '0;
    wr_free_any    = 1'b0;
    for (int e = MetaWriteEntries - 1; e >= 0; e--) begin
      if (wr_in_queued[e]) wr_replace_idx = EntryIdxWidth'(e);
      if (wr_in_flight[e]) wr_flight_idx = EntryIdxWidth'(e);
      if (!entry_valid_q[e]) begin
        wr_free_idx = EntryIdxWidth'(e);
        wr_free_any = 1'b1;
      end
    end
  end

  // A replaced write is answered at once, its data can no longer reach memory
  assign wr_replace = (wr_in_queued != '0);
  assign replace_ack_ok = ack_in_ready[entry_port_q[wr_replace_idx]] &&
                          !ack_push_b[entry_port_q[wr_replace_idx]];
  assign wr_take = active_q && meta_wr_any && (wr_replace ? replace_ack_ok : wr_free_any);
  assign wr_alloc = wr_take && !wr_replace;

  // ---------------------------------------------------------------------------------------
  // Write issue
  // ---------------------------------------------------------------------------------------

  logic      [    DataWriteIds-1:0]                  wr_busy_q;
  logic      [    DataWriteIds-1:0][  PortWidth-1:0] wr_port_q;
  logic      [    DataWriteIds-1:0][MemTagWidth-1:0] wr_tag_q;
  logic                                              data_wr_free;
  logic      [  WriteSlotWidth-1:0]                  data_wr_slot;
  logic      [    NumDataPorts-1:0]                  data_wr_gnt;
  logic      [   DataPortWidth-1:0]                  data_wr_idx;
  logic                                              data_wr_any;
  logic      [MetaWriteEntries-1:0]                  entry_ready;
  logic      [MetaWriteEntries-1:0]                  entry_aged;
  logic                                              aged_any;
  logic      [   EntryIdxWidth-1:0]                  aged_idx;
  logic      [MetaWriteEntries-1:0]                  unused_entry_gnt;
  logic      [   EntryIdxWidth-1:0]                  entry_gnt_idx;
  logic                                              entry_any;
  logic                                              w_take_data;
  logic                                              w_take_meta;

  logic                                              w_stage_valid_q;
  w_stage_t                                          w_stage_q;
  logic                                              w_stage_free;
  logic                                              w_stage_push;
  logic      [       LineWidth-1:0]                  meta_wdata;
  logic                                              aw_fifo_in_ready;
  ax_entry_t                                         aw_fifo_in;
  logic                                              aw_fifo_out_valid;
  ax_entry_t                                         aw_fifo_out;
  logic      [                 1:0]                  unused_aw_count;
  logic      [                 1:0]                  unused_wline_count;
  logic                                              wl_fifo_in_ready;
  wline_t                                            wl_fifo_in;
  logic                                              wl_fifo_out_valid;
  wline_t                                            wl_fifo_out;
  logic                                              wl_fifo_pop;
  logic      [       BeatWidth-1:0]                  w_beat_q;
  logic                                              w_last_beat;

  always_comb begin
    data_wr_free = 1'b0;
    data_wr_slot = '0;
    for (int s = DataWriteIds - 1; s >= 0; s--) begin
      if (!wr_busy_q[s]) begin
        data_wr_free = 1'b1;
        data_wr_slot = WriteSlotWidth'(s);
      end
    end
    aged_any = 1'b0;
    aged_idx = '0;
    for (int e = MetaWriteEntries - 1; e >= 0; e--) begin
      entry_ready[e] = entry_valid_q[e] && !entry_issued_q[e] && !entry_wait_q[e];
      entry_aged[e]  = entry_ready[e] && (entry_age_q[e] == AgeWidth'(WriteBackAgeLimit));
      if (entry_aged[e]) begin
        aged_any = 1'b1;
        aged_idx = EntryIdxWidth'(e);
      end
    end
  end

  if (NumDataPorts > 1) begin : g_data_wr_arb
    ime_rr_arb #(
        .N(NumDataPorts)
    ) u_data_wr_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (data_wr_valid_i),
        .ack_i    (w_take_data),
        .gnt_o    (data_wr_gnt),
        .gnt_idx_o(data_wr_idx),
        .valid_o  (data_wr_any)
    );
  end else begin : g_data_wr_one
    assign data_wr_gnt = data_wr_valid_i;
    assign data_wr_idx = '0;
    assign data_wr_any = data_wr_valid_i[0];
  end

  ime_rr_arb #(
      .N(MetaWriteEntries)
  ) u_entry_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (entry_ready),
      .ack_i    (w_take_meta && !aged_any),
      .gnt_o    (unused_entry_gnt),
      .gnt_idx_o(entry_gnt_idx),
      .valid_o  (entry_any)
  );

  assign w_stage_free = !w_stage_valid_q || w_stage_push;

  // An aged metadata write first, then data writes, then metadata writes
  assign w_take_meta   = active_q && w_stage_free &&
                         (aged_any || (entry_any && !(data_wr_any && data_wr_free)));
  assign w_take_data = active_q && w_stage_free && !w_take_meta && data_wr_any && data_wr_free;
  assign w_issue_meta = w_take_meta;
  assign w_issue_entry = aged_any ? aged_idx : entry_gnt_idx;

  always_comb begin
    for (int p = 0; p < NumDataPorts; p++) begin
      data_wr_ready_o[p] = w_take_data && data_wr_gnt[p];
    end
  end

  // Metadata write data, written at intake and read at issue
  ime_ram_1r1w #(
      .Depth(MetaWriteEntries),
      .Width(LineWidth)
  ) u_meta_wdata (
      .clk_i  (clk_i),
      .we_i   (wr_take),
      .waddr_i(wr_replace ? wr_replace_idx : wr_free_idx),
      .wdata_i(wr_in.data),
      .re_i   (w_take_meta),
      .raddr_i(w_issue_entry),
      .rdata_o(meta_wdata)
  );

  // The RAM output holds until the next read, which waits for this stage to move on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_stage_valid_q <= 1'b0;
      w_stage_q       <= '0;
    end else if (w_take_meta) begin
      w_stage_valid_q <= 1'b1;
      w_stage_q.meta  <= 1'b1;
      w_stage_q.id    <= IdLowWidth'(w_issue_entry);
      w_stage_q.level <= entry_level_q[w_issue_entry];
      w_stage_q.index <= entry_index_q[w_issue_entry];
      w_stage_q.line  <= '0;
      w_stage_q.data  <= '0;
      w_stage_q.user  <= '0;
    end else if (w_take_data) begin
      w_stage_valid_q <= 1'b1;
      w_stage_q.meta  <= 1'b0;
      w_stage_q.id    <= IdLowWidth'(data_wr_slot);
      w_stage_q.level <= '0;
      w_stage_q.index <= '0;
      w_stage_q.line  <= data_wr_req_i[data_wr_idx].line;
      w_stage_q.data  <= data_wr_req_i[data_wr_idx].data;
      w_stage_q.user  <= data_wr_req_i[data_wr_idx].user;
    end else if (w_stage_push) begin
      w_stage_valid_q <= 1'b0;
    end
  end

  assign w_stage_push = w_stage_valid_q && aw_fifo_in_ready && wl_fifo_in_ready;

  always_comb begin
    aw_fifo_in.id = {w_stage_q.meta, w_stage_q.id};
    if (w_stage_q.meta) begin
      aw_fifo_in.addr = meta_address(ctl_i.meta_base, w_stage_q.level, w_stage_q.index);
      aw_fifo_in.qos  = QosMetaWrite;
      wl_fifo_in.data = meta_wdata;
      wl_fifo_in.user = '0;
    end else begin
      aw_fifo_in.addr = addr_t'({w_stage_q.line, 6'b0});
      aw_fifo_in.qos  = QosData;
      wl_fifo_in.data = w_stage_q.data;
      wl_fifo_in.user = w_stage_q.user;
    end
  end

  ime_fifo #(
      .T    (ax_entry_t),
      .Depth(2)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (w_stage_push),
      .in_ready_o (aw_fifo_in_ready),
      .in_data_i  (aw_fifo_in),
      .out_valid_o(aw_fifo_out_valid),
      .out_ready_i(mem_rsp_i.aw_ready),
      .out_data_o (aw_fifo_out),
      .count_o    (unused_aw_count)
  );

  ime_fifo #(
      .T    (wline_t),
      .Depth(2)
  ) u_wline_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (w_stage_push),
      .in_ready_o (wl_fifo_in_ready),
      .in_data_i  (wl_fifo_in),
      .out_valid_o(wl_fifo_out_valid),
      .out_ready_i(wl_fifo_pop),
      .out_data_o (wl_fifo_out),
      .count_o    (unused_wline_count)
  );

  // W beats of the head line, the tag rides on the first beat
  assign w_last_beat = (w_beat_q == BeatWidth'(Beats - 1));
  assign wl_fifo_pop = wl_fifo_out_valid && mem_rsp_i.w_ready && w_last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
    end else if (wl_fifo_out_valid && mem_rsp_i.w_ready) begin
      w_beat_q <= w_last_beat ? '0 : w_beat_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // AXI request channels
  // ---------------------------------------------------------------------------------------

  logic r_ready;
  logic b_ready;

  always_comb begin
    mem_req_o          = '0;
    mem_req_o.ar_valid = ar_fifo_out_valid;
    mem_req_o.ar.id    = ar_fifo_out.id;
    mem_req_o.ar.addr  = ar_fifo_out.addr;
    mem_req_o.ar.len   = AxLen;
    mem_req_o.ar.size  = AxSize;
    mem_req_o.ar.burst = AxiBurstIncr;
    mem_req_o.ar.cache = AxCache;
    mem_req_o.ar.qos   = ar_fifo_out.qos;
    mem_req_o.aw_valid = aw_fifo_out_valid;
    mem_req_o.aw.id    = aw_fifo_out.id;
    mem_req_o.aw.addr  = aw_fifo_out.addr;
    mem_req_o.aw.len   = AxLen;
    mem_req_o.aw.size  = AxSize;
    mem_req_o.aw.burst = AxiBurstIncr;
    mem_req_o.aw.cache = AxCache;
    mem_req_o.aw.qos   = aw_fifo_out.qos;
    mem_req_o.w_valid  = wl_fifo_out_valid;
    mem_req_o.w.data   = wl_fifo_out.data[32'(w_beat_q)*DataWidth+:DataWidth];
    mem_req_o.w.strb   = '1;
    mem_req_o.w.last   = w_last_beat;
    mem_req_o.w.user   = (w_beat_q == '0) ? wl_fifo_out.user : '0;
    mem_req_o.r_ready  = r_ready;
    mem_req_o.b_ready  = b_ready;
  end

  // ---------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------

  logic                     r_valid_q;
  logic [   MemIdWidth-1:0] r_id_q;
  logic [    DataWidth-1:0] r_data_q;
  logic                     r_error_q;
  logic                     r_last_q;
  logic [     TagWidth-1:0] r_user_q;
  logic [ReadSlotWidth-1:0] r_slot;

  logic                     resp_valid_q;
  logic [ReadSlotWidth-1:0] resp_slot_q;
  logic [    DataWidth-1:0] resp_last_q;
  logic                     resp_error_q;
  logic [    LineWidth-1:0] resp_data;
  logic [     TagWidth-1:0] resp_user;
  logic                     resp_meta;
  logic [    PortWidth-1:0] resp_port;
  logic [  MemTagWidth-1:0] resp_tag;

  // Ready from the register after reset, responses to clients have no backpressure
  assign r_ready = active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_id_q    <= '0;
      r_data_q  <= '0;
      r_error_q <= 1'b0;
      r_last_q  <= 1'b0;
      r_user_q  <= '0;
    end else begin
      r_valid_q <= mem_rsp_i.r_valid && r_ready;
      if (mem_rsp_i.r_valid && r_ready) begin
        r_id_q    <= mem_rsp_i.r.id;
        r_data_q  <= mem_rsp_i.r.data;
        r_error_q <= (mem_rsp_i.r.resp != AxiOkay);
        r_last_q  <= mem_rsp_i.r.last;
        r_user_q  <= mem_rsp_i.r.user;
      end
    end
  end

  assign r_slot = r_id_q[MemIdWidth-1] ? ReadSlotWidth'(32'(r_id_q[IdLowWidth-1:0]) + DataReadIds)
                                       : ReadSlotWidth'(r_id_q[IdLowWidth-1:0]);

  if (Beats > 1) begin : g_gather
    logic [ReadSlots-1:0][BeatWidth-1:0] beat_q;
    logic [ReadSlots-1:0]                error_q;
    logic [ LaneRams-1:0][DataWidth-1:0] lane_rdata;
    logic [ TagWidth-1:0]                lane_user;
    logic                                r_first;

    assign r_first = (beat_q[r_slot] == '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        beat_q  <= '0;
        error_q <= '0;
      end else if (r_valid_q) begin
        beat_q[r_slot]  <= r_last_q ? '0 : beat_q[r_slot] + 1'b1;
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
        .we_i   (!r_last_q),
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
          .req_i  (r_valid_q && (r_last_q || (beat_q[r_slot] == BeatWidth'(lane)))),
          .we_i   (!r_last_q),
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

    assign resp_data = {resp_last_q, lane_rdata};
    assign resp_user = lane_user;

`ifndef SYNTHESIS
    last_on_final_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     r_valid_q |-> (r_last_q == (beat_q[r_slot] == BeatWidth'(Beats - 1))))
    else $error("RLAST does not match the beat count of a line");
`endif
  end else begin : g_single
    logic [TagWidth-1:0] resp_user_q;
    logic                unused_last;

    assign unused_last = r_last_q;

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

    assign resp_data = resp_last_q;
    assign resp_user = resp_user_q;
  end

  assign resp_meta = (32'(resp_slot_q) >= DataReadIds);
  assign resp_port = rd_port_q[resp_slot_q];
  assign resp_tag  = rd_tag_q[resp_slot_q];

  always_comb begin
    for (int p = 0; p < NumDataPorts; p++) begin
      data_rd_rsp_valid_o[p] = resp_valid_q && !resp_meta && (resp_port == PortWidth'(p));
      data_rd_rsp_o[p].tag   = resp_tag;
      data_rd_rsp_o[p].data  = resp_data;
      data_rd_rsp_o[p].user  = resp_user;
      data_rd_rsp_o[p].error = resp_error_q;
    end
  end

  // Read slot pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
      rd_port_q <= '0;
      rd_tag_q  <= '0;
    end else begin
      if (resp_valid_q) begin
        rd_busy_q[resp_slot_q] <= 1'b0;
      end
      if (ar_take_meta) begin
        rd_busy_q[meta_rd_slot] <= 1'b1;
        rd_port_q[meta_rd_slot] <= PortWidth'(meta_rd_idx);
        rd_tag_q[meta_rd_slot]  <= meta_req_i[meta_rd_idx].tag;
      end
      if (ar_take_data) begin
        rd_busy_q[data_rd_slot] <= 1'b1;
        rd_port_q[data_rd_slot] <= PortWidth'(data_rd_idx);
        rd_tag_q[data_rd_slot]  <= data_rd_req_i[data_rd_idx].tag;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------------------

  logic                          b_fifo_in_ready;
  b_entry_t                      b_fifo_in;
  logic                          b_fifo_out_valid;
  b_entry_t                      b_fifo_out;
  logic     [               1:0] unused_b_count;
  logic                          b_pop;
  logic                          b_meta;
  logic     [ EntryIdxWidth-1:0] b_entry;
  logic     [WriteSlotWidth-1:0] b_slot;
  logic                          b_error;

  assign b_ready        = active_q && b_fifo_in_ready;
  assign b_fifo_in.id   = mem_rsp_i.b.id;
  assign b_fifo_in.resp = mem_rsp_i.b.resp;

  ime_fifo #(
      .T    (b_entry_t),
      .Depth(2)
  ) u_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (mem_rsp_i.b_valid && active_q),
      .in_ready_o (b_fifo_in_ready),
      .in_data_i  (b_fifo_in),
      .out_valid_o(b_fifo_out_valid),
      .out_ready_i(b_pop),
      .out_data_o (b_fifo_out),
      .count_o    (unused_b_count)
  );

  assign b_meta  = b_fifo_out.id[MemIdWidth-1];
  assign b_entry = EntryIdxWidth'(b_fifo_out.id[IdLowWidth-1:0]);
  assign b_slot  = WriteSlotWidth'(b_fifo_out.id[IdLowWidth-1:0]);
  assign b_error = (b_fifo_out.resp != AxiOkay);

  // A metadata B waits while its port's answer queue is full
  assign b_pop   = b_fifo_out_valid && (!b_meta || ack_in_ready[entry_port_q[b_entry]]);

  always_comb begin
    for (int p = 0; p < NumMetaPorts; p++) begin
      ack_push_b[p] = b_pop && b_meta && (entry_port_q[b_entry] == MetaPortWidth'(p));
    end
    for (int p = 0; p < NumDataPorts; p++) begin
      data_wr_rsp_valid_o[p] = b_pop && !b_meta && (wr_port_q[b_slot] == PortWidth'(p));
      data_wr_rsp_o[p].tag   = wr_tag_q[b_slot];
      data_wr_rsp_o[p].error = b_error;
    end
  end

  // Data write slot pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q <= '0;
      wr_port_q <= '0;
      wr_tag_q  <= '0;
    end else begin
      if (b_pop && !b_meta) begin
        wr_busy_q[b_slot] <= 1'b0;
      end
      if (w_take_data) begin
        wr_busy_q[data_wr_slot] <= 1'b1;
        wr_port_q[data_wr_slot] <= PortWidth'(data_wr_idx);
        wr_tag_q[data_wr_slot]  <= data_wr_req_i[data_wr_idx].tag;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Metadata write table state
  // ---------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q  <= '0;
      entry_issued_q <= '0;
      entry_wait_q   <= '0;
      entry_pred_q   <= '0;
      entry_level_q  <= '0;
      entry_index_q  <= '0;
      entry_port_q   <= '0;
      entry_tag_q    <= '0;
      entry_age_q    <= '0;
    end else begin
      for (int e = 0; e < MetaWriteEntries; e++) begin
        if (entry_valid_q[e] && !entry_issued_q[e] &&
            entry_age_q[e] != AgeWidth'(WriteBackAgeLimit)) begin
          entry_age_q[e] <= entry_age_q[e] + 1'b1;
        end
        // The B of the write ahead releases the one waiting on it
        if (b_pop && b_meta && entry_wait_q[e] && (entry_pred_q[e] == b_entry)) begin
          entry_wait_q[e] <= 1'b0;
        end
      end

      if (b_pop && b_meta) begin
        entry_valid_q[b_entry]  <= 1'b0;
        entry_issued_q[b_entry] <= 1'b0;
      end

      if (w_take_meta) begin
        entry_issued_q[w_issue_entry] <= 1'b1;
      end

      if (wr_take && wr_replace) begin
        entry_port_q[wr_replace_idx] <= meta_wr_idx;
        entry_tag_q[wr_replace_idx]  <= wr_in.tag;
      end

      if (wr_alloc) begin
        entry_valid_q[wr_free_idx] <= 1'b1;
        entry_issued_q[wr_free_idx] <= 1'b0;
        entry_level_q[wr_free_idx] <= wr_in.level;
        entry_index_q[wr_free_idx] <= wr_in.index;
        entry_port_q[wr_free_idx] <= meta_wr_idx;
        entry_tag_q[wr_free_idx] <= wr_in.tag;
        entry_age_q[wr_free_idx] <= '0;
        // Behind a write already on the bus, unless its B arrives now
        entry_wait_q[wr_free_idx]   <= (wr_in_flight != '0) &&
                                       !(b_pop && b_meta && (b_entry == wr_flight_idx));
        entry_pred_q[wr_free_idx] <= wr_flight_idx;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Metadata answers, read data first
  // ---------------------------------------------------------------------------------------

  logic [NumMetaPorts-1:0] ack_out_valid;
  ack_t [NumMetaPorts-1:0] ack_out;
  logic [NumMetaPorts-1:0] ack_pop;
  logic [NumMetaPorts-1:0] meta_rd_rsp;

  for (genvar p = 0; p < NumMetaPorts; p++) begin : g_ack
    ack_t                          ack_in;
    logic [$clog2(AckDepth+1)-1:0] unused_ack_count;

    always_comb begin
      if (ack_push_b[p]) begin
        ack_in.tag   = entry_tag_q[b_entry];
        ack_in.error = b_error;
      end else begin
        ack_in.tag   = entry_tag_q[wr_replace_idx];
        ack_in.error = 1'b0;
      end
    end

    ime_fifo #(
        .T    (ack_t),
        .Depth(AckDepth)
    ) u_ack_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flush_i(1'b0),
        .in_valid_i (ack_push_b[p] || (wr_take && wr_replace &&
                                       (entry_port_q[wr_replace_idx] == MetaPortWidth'(p)))),
        .in_ready_o(ack_in_ready[p]),
        .in_data_i(ack_in),
        .out_valid_o(ack_out_valid[p]),
        .out_ready_i(ack_pop[p]),
        .out_data_o(ack_out[p]),
        .count_o(unused_ack_count)
    );

    assign meta_rd_rsp[p] = resp_valid_q && resp_meta && (resp_port == PortWidth'(p));
    assign ack_pop[p]     = ack_out_valid[p] && !meta_rd_rsp[p];

    always_comb begin
      meta_rsp_valid_o[p] = meta_rd_rsp[p] || ack_out_valid[p];
      meta_rsp_o[p].write = !meta_rd_rsp[p];
      meta_rsp_o[p].tag   = meta_rd_rsp[p] ? resp_tag : ack_out[p].tag;
      meta_rsp_o[p].data  = meta_rd_rsp[p] ? resp_data : '0;
      meta_rsp_o[p].error = meta_rd_rsp[p] ? resp_error_q : ack_out[p].error;
    end
  end

  always_comb begin
    for (int p = 0; p < NumMetaPorts; p++) begin
      meta_ready_o[p] = (ar_take_meta && meta_rd_gnt[p]) || (wr_take && meta_wr_gnt[p]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------

  assign writes_idle_o = (entry_valid_q == '0) && (wr_busy_q == '0) && !w_stage_valid_q &&
                         !aw_fifo_out_valid && !wl_fifo_out_valid;
  assign idle_o        = writes_idle_o && (rd_busy_q == '0) && !ar_stage_valid_q &&
                         !ar_fifo_out_valid && !b_fifo_out_valid && (ack_out_valid == '0);

`ifndef SYNTHESIS
  // Handshakes toward memory hold until taken
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_req_o.ar_valid && !mem_rsp_i.ar_ready |=>
                   mem_req_o.ar_valid && $stable(
      mem_req_o.ar
  ))
  else $error("AR changed before it was taken");

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_req_o.aw_valid && !mem_rsp_i.aw_ready |=>
                   mem_req_o.aw_valid && $stable(
      mem_req_o.aw
  ))
  else $error("AW changed before it was taken");

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_req_o.w_valid && !mem_rsp_i.w_ready |=>
                   mem_req_o.w_valid && $stable(
      mem_req_o.w
  ))
  else $error("W changed before it was taken");

  // Responses only for IDs in use
  r_id_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q |-> rd_busy_q[r_slot])
  else $error("R beat for an ID not in use");

  r_id_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_q |-> (r_id_q[MemIdWidth-1] ? 32'(r_id_q[IdLowWidth-1:0]) < MetaReadIds
                                                        : 32'(r_id_q[IdLowWidth-1:0]) < DataReadIds))
  else $error("R beat ID out of range");

  b_id_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_fifo_out_valid |-> (b_meta ? entry_valid_q[b_entry] && entry_issued_q[b_entry]
                                                : wr_busy_q[b_slot]))
  else $error("B for an ID not in use");

  // At most one write per address on the bus and one queued behind it
  for (genvar e = 0; e < MetaWriteEntries; e++) begin : g_entry_check
    for (genvar f = e + 1; f < MetaWriteEntries; f++) begin : g_pair
      one_issued_per_address :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       entry_valid_q[e] && entry_valid_q[f] &&
                       entry_level_q[e] == entry_level_q[f] &&
                       entry_index_q[e] == entry_index_q[f] |->
                       !(entry_issued_q[e] && entry_issued_q[f]) &&
                       (entry_issued_q[e] || entry_issued_q[f]))
      else $error("two writes to one metadata address are outstanding or queued");
    end
  end

  // Clients hold their requests until taken
  for (genvar p = 0; p < NumMetaPorts; p++) begin : g_meta_stable
    meta_level_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     meta_valid_i[p] |-> 32'(meta_req_i[p].level) <= Cfg.tree_levels)
    else $error("metadata level out of range");

    meta_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     meta_valid_i[p] && !meta_ready_o[p] |=>
                     meta_valid_i[p] && $stable(
        meta_req_i[p]
    ))
    else $error("metadata request changed before it was taken");
  end

  for (genvar p = 0; p < NumDataPorts; p++) begin : g_data_stable
    data_rd_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     data_rd_valid_i[p] && !data_rd_ready_o[p] |=>
                     data_rd_valid_i[p] && $stable(
        data_rd_req_i[p]
    ))
    else $error("data read request changed before it was taken");

    data_wr_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     data_wr_valid_i[p] && !data_wr_ready_o[p] |=>
                     data_wr_valid_i[p] && $stable(
        data_wr_req_i[p]
    ))
    else $error("data write request changed before it was taken");
  end

  bus_width_matches :
  assert property (@(posedge clk_i) $bits(mem_req_o.w.data) == DataWidth)
  else $error("mem_req_t data width differs from Cfg.data_width");

`endif

endmodule
