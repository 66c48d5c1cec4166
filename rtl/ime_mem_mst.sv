// Memory AXI4 master shared by the data path and the metadata levels

// Every request is one line. A read goes out under an ID made of its class, its port and the
// requester's own tag, so responses may return in any order and each answer is steered from
// the ID alone. The beats of a line are gathered per ID in lane RAMs. Metadata ports are
// granted one at a time by a registered ready, and taken requests pass in order through one
// short queue, while a write's line goes straight into its row of the write table. In that
// table a later write replaces a queued one or waits for the B of the one in flight, and a
// metadata read waits while its address is in the table. Metadata reads go first, and data
// writes go ahead of metadata writes until one of those has waited WriteBackAgeLimit cycles.
module ime_mem_mst
  import ime_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter type mem_req_t = mem512_req_t,
    parameter type mem_rsp_t = mem512_rsp_t,
    parameter int unsigned NumDataPorts = 1,
    parameter int unsigned NumMetaPorts = Cfg.tree_levels + 2,
    // Reads each port may have in flight, tagged from 0 up
    parameter logic [NumDataPorts-1:0][15:0] DataReadTags = {NumDataPorts{16'(Cfg.rd_outstanding)}},
    parameter logic [NumMetaPorts-1:0][15:0] MetaReadTags = {NumMetaPorts{16'(Cfg.spec_entries)}},
    parameter int unsigned DataWriteIds = Cfg.wr_outstanding,
    parameter int unsigned MetaWriteEntries = 16,
    parameter int unsigned WriteBackAgeLimit = 256,
    parameter int unsigned IntakeWriteAgeLimit = 64,
    parameter int unsigned IntakeDepth = 4,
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
    output logic         [NumDataPorts-1:0] data_rd_beat_valid_o,
    output data_rd_beat_t                   data_rd_beat_o,
    output logic         [NumDataPorts-1:0] data_rd_rsp_valid_o,
    output data_rd_rsp_t                    data_rd_rsp_o,
    input  logic         [NumDataPorts-1:0] data_wr_valid_i,
    input  data_wr_req_t [NumDataPorts-1:0] data_wr_req_i,
    output logic         [NumDataPorts-1:0] data_wr_ready_o,
    output logic         [NumDataPorts-1:0] data_wr_rsp_valid_o,
    output data_wr_rsp_t                    data_wr_rsp_o,
    // Metadata lines
    input  logic         [NumMetaPorts-1:0] meta_valid_i,
    input  meta_req_t    [NumMetaPorts-1:0] meta_req_i,
    output logic         [NumMetaPorts-1:0] meta_ready_o,
    output logic         [NumMetaPorts-1:0] meta_rsp_valid_o,
    output meta_rsp_t    [NumMetaPorts-1:0] meta_rsp_o,
    // Memory
    output mem_req_t                        mem_req_o,
    input  mem_rsp_t                        mem_rsp_i,
    // Nothing queued or outstanding, no write outstanding, and no metadata write outstanding
    output logic                            idle_o,
    output logic                            writes_idle_o,
    output logic                            meta_writes_idle_o
);

  // Tags of the ports before a port, and the most tags of one port
  function automatic int unsigned data_tags_below(int unsigned port);
    int unsigned sum = 0;
    for (int unsigned p = 0; p < port; p++) sum += 32'(DataReadTags[p]);
    return sum;
  endfunction

  function automatic int unsigned meta_tags_below(int unsigned port);
    int unsigned sum = 0;
    for (int unsigned p = 0; p < port; p++) sum += 32'(MetaReadTags[p]);
    return sum;
  endfunction

  function automatic int unsigned data_tags_most();
    int unsigned most = 1;
    for (int unsigned p = 0; p < NumDataPorts; p++) if (32'(DataReadTags[p]) > most) most = 32'(DataReadTags[p]);
    return most;
  endfunction

  function automatic int unsigned meta_tags_most();
    int unsigned most = 1;
    for (int unsigned p = 0; p < NumMetaPorts; p++) if (32'(MetaReadTags[p]) > most) most = 32'(MetaReadTags[p]);
    return most;
  endfunction

  localparam int unsigned DataWidth = Cfg.data_width;
  localparam int unsigned IdLowWidth = MemIdWidth - 1;
  localparam int unsigned DataReadIds = data_tags_below(NumDataPorts);
  localparam int unsigned MetaReadIds = meta_tags_below(NumMetaPorts);
  localparam int unsigned DataTagWidth = (data_tags_most() > 1) ? $clog2(data_tags_most()) : 1;
  localparam int unsigned MetaTagWidth = (meta_tags_most() > 1) ? $clog2(meta_tags_most()) : 1;
  localparam int unsigned ReadSlots = DataReadIds + MetaReadIds;
  localparam int unsigned ReadSlotWidth = $clog2(ReadSlots);
  localparam int unsigned WriteSlotWidth = (DataWriteIds > 1) ? $clog2(DataWriteIds) : 1;
  localparam int unsigned EntryIdxWidth = (MetaWriteEntries > 1) ? $clog2(MetaWriteEntries) : 1;
  localparam int unsigned MetaReadIdxWidth = (MetaReadIds > 1) ? $clog2(MetaReadIds) : 1;
  // Level 0 has the most entries, so its index width holds every level's
  localparam int unsigned IndexWidth = Cfg.region_log2_max - 12;
  localparam int unsigned AddressKeyWidth = 12;
  localparam int unsigned AddressWidth = LevelWidth + IndexWidth;

  if (DataPortWidth + DataTagWidth > IdLowWidth || MetaPortWidth + MetaTagWidth > IdLowWidth ||
      DataWriteIds > (1 << IdLowWidth) || MetaWriteEntries > (1 << IdLowWidth)) begin : g_id_check
    $error("ime_mem_mst ID ranges exceed the AXI ID space");
  end

  // A read ID below its class bit, port above tag
  function automatic logic [IdLowWidth-1:0] data_read_id(logic [DataPortWidth-1:0] port,
                                                         logic [DataTagWidth-1:0] tag);
    return IdLowWidth'({port, tag});
  endfunction

  function automatic logic [IdLowWidth-1:0] meta_read_id(logic [MetaPortWidth-1:0] port,
                                                         logic [MetaTagWidth-1:0] tag);
    return IdLowWidth'({port, tag});
  endfunction

  // Read slot of an ID, data slots first and each port's tags side by side. The slot indexes
  // the lane RAMs and the flags of reads in flight, never the answer.
  function automatic logic [ReadSlotWidth-1:0] slot_of_id(logic [MemIdWidth-1:0] id);
    logic [ReadSlotWidth-1:0] base;
    base = '0;
    if (id[MemIdWidth-1]) begin
      for (int unsigned p = 0; p < NumMetaPorts; p++) begin
        if (id[MetaTagWidth+:MetaPortWidth] == MetaPortWidth'(p)) begin
          base = ReadSlotWidth'(DataReadIds + meta_tags_below(p));
        end
      end
      return base + ReadSlotWidth'(id[MetaTagWidth-1:0]);
    end
    for (int unsigned p = 0; p < NumDataPorts; p++) begin
      if (id[DataTagWidth+:DataPortWidth] == DataPortWidth'(p)) begin
        base = ReadSlotWidth'(data_tags_below(p));
      end
    end
    return base + ReadSlotWidth'(id[DataTagWidth-1:0]);
  endfunction

  // Short key of a metadata address, its level and index folded by XOR
  function automatic logic [AddressKeyWidth-1:0] address_key(logic [LevelWidth-1:0] level,
                                                      logic [IndexWidth-1:0] index);
    logic [AddressWidth-1:0] address;
    logic [    AddressKeyWidth-1:0] key;
    address = {level, index};
    key = '0;
    for (int i = 0; i < AddressWidth; i++) key[i%AddressKeyWidth] = key[i%AddressKeyWidth] ^ address[i];
    return key;
  endfunction

  typedef struct packed {
    logic                     meta;
    logic [IdLowWidth-1:0]    id;
    logic [LevelWidth-1:0]    level;
    logic [IndexWidth-1:0]    index;
    logic [LineIdxWidth-1:0]  line;
  } ar_stage_t;

  // A metadata request taken from its port, with the write table row of a write's line
  typedef struct packed {
    logic                     write;
    logic [MetaPortWidth-1:0] port;
    logic [MemTagWidth-1:0]   tag;
    logic [LevelWidth-1:0]    level;
    logic [IndexWidth-1:0]    index;
    logic [EntryIdxWidth-1:0] row;
  } meta_head_t;

  typedef struct packed {
    logic                     meta;
    logic [IdLowWidth-1:0]    id;
    logic [LevelWidth-1:0]    level;
    logic [IndexWidth-1:0]    index;
    logic [LineIdxWidth-1:0]  line;
    logic [LineWidth-1:0]     data;
    logic [TagWidth-1:0]      user;
  } w_stage_t;

  typedef struct packed {
    logic                     meta;
    logic [IdLowWidth-1:0]    id;
    logic [LevelWidth-1:0]    level;
    logic [IndexWidth-1:0]    index;
    logic [LineIdxWidth-1:0]  line;
  } w_head_t;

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
  // Metadata intake
  // ---------------------------------------------------------------------------------------

  logic                     row_free;
  logic                     row_spare;
  logic [EntryIdxWidth-1:0] row_next;
  logic                     row_take;
  logic                     row_we;
  logic [EntryIdxWidth-1:0] row_waddr;
  logic [    LineWidth-1:0] row_wdata;
  logic                     head_valid;
  meta_head_t               head;
  logic                     head_pop;
  logic                     intake_idle;

  ime_mem_mst_intake #(
      .NumMetaPorts(NumMetaPorts),
      .Entries     (MetaWriteEntries),
      .QueueDepth   (IntakeDepth),
      .WriteAgeLimit(IntakeWriteAgeLimit),
      .IndexWidth  (IndexWidth),
      .head_t      (meta_head_t)
  ) u_intake (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (active_q),
      .meta_valid_i(meta_valid_i),
      .meta_req_i  (meta_req_i),
      .meta_ready_o(meta_ready_o),
      .row_free_i  (row_free),
      .row_spare_i (row_spare),
      .row_i       (row_next),
      .row_take_o  (row_take),
      .row_we_o    (row_we),
      .row_waddr_o (row_waddr),
      .row_wdata_o (row_wdata),
      .head_valid_o(head_valid),
      .head_o      (head),
      .head_pop_i  (head_pop),
      .idle_o      (intake_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Metadata write table
  // ---------------------------------------------------------------------------------------

  logic                                        head_blocked;
  logic                                        head_take_write;
  logic                                        w_stage_free;
  logic                                        data_wr_first;
  logic                                        w_take_meta;
  logic [EntryIdxWidth-1:0]                    w_issue_entry;
  logic [   LevelWidth-1:0]                    w_issue_level;
  logic [   IndexWidth-1:0]                    w_issue_index;
  logic [    LineWidth-1:0]                    meta_wdata;
  logic                                        meta_wdata_valid;
  logic                                        b_meta_valid;
  logic [EntryIdxWidth-1:0]                    b_meta_entry;
  logic                                        b_error;
  logic [ NumMetaPorts-1:0]                    ack_port;
  logic [  MemTagWidth-1:0]                    ack_tag;
  logic                                        ack_error;
  logic [   IndexWidth-1:0]                    ack_index;
  logic                                        meta_line;
  logic                                        table_idle;
  logic [    ReadSlots-1:0]                    rd_busy_q;
  logic [  MetaReadIds-1:0][     AddressKeyWidth-1:0] rd_key_q;
  logic [     AddressKeyWidth-1:0]                    head_key;
  logic                                        resp_valid;
  logic [ReadSlotWidth-1:0]                    resp_slot;

  ime_mem_mst_wtab #(
      .NumMetaPorts     (NumMetaPorts),
      .Entries          (MetaWriteEntries),
      .Reads            (MetaReadIds),
      .WriteBackAgeLimit(WriteBackAgeLimit),
      .IndexWidth       (IndexWidth),
      .AddressKeyWidth         (AddressKeyWidth),
      .head_t           (meta_head_t)
  ) u_wtab (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .active_i         (active_q),
      .row_free_o       (row_free),
      .row_spare_o      (row_spare),
      .row_o            (row_next),
      .row_take_i       (row_take),
      .row_we_i         (row_we),
      .row_waddr_i      (row_waddr),
      .row_wdata_i      (row_wdata),
      .head_valid_i     (head_valid),
      .head_i           (head),
      .head_blocked_o   (head_blocked),
      .head_take_o      (head_take_write),
      .read_valid_i     (rd_busy_q[DataReadIds+:MetaReadIds]),
      .read_key_i       (rd_key_q),
      .head_key_i       (head_key),
      // A metadata line's return releases a write that waits for it
      .read_done_i      (resp_valid && (32'(resp_slot) >= DataReadIds)),
      .read_done_idx_i  (MetaReadIdxWidth'(32'(resp_slot) - DataReadIds)),
      .stage_free_i     (w_stage_free),
      .data_ready_i     (data_wr_first),
      .issue_o          (w_take_meta),
      .issue_entry_o    (w_issue_entry),
      .issue_level_o    (w_issue_level),
      .issue_index_o    (w_issue_index),
      .issue_data_o     (meta_wdata),
      .issue_data_valid_o(meta_wdata_valid),
      .b_valid_i        (b_meta_valid),
      .b_entry_i        (b_meta_entry),
      .b_error_i        (b_error),
      .b_pop_i          (b_meta_valid),
      .ack_port_o       (ack_port),
      .ack_tag_o        (ack_tag),
      .ack_error_o      (ack_error),
      .ack_index_o      (ack_index),
      .line_out_i       (meta_line),
      .idle_o           (table_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------------------


  logic                                           head_read;
  logic      [ NumDataPorts-1:0]                  data_rd_gnt;
  logic      [DataPortWidth-1:0]                  data_rd_idx;
  logic                                           data_rd_any;
  logic      [   IdLowWidth-1:0]                  meta_rd_id;
  logic      [   IdLowWidth-1:0]                  data_rd_id;
  logic      [ReadSlotWidth-1:0]                  meta_rd_slot;
  logic      [ReadSlotWidth-1:0]                  data_rd_slot;
  logic                                           ar_take_meta;
  logic                                           ar_take_data;

  logic                                           ar_stage_valid_q;
  ar_stage_t                                      ar_stage_q;
  logic                                           ar_stage_free;
  logic                                           ar_fifo_in_ready;

  assign head_read = head_valid && !head.write && !head_blocked;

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

  // A requester never reuses a tag before its answer, so its ID is free whenever it asks
  assign meta_rd_id    = meta_read_id(MetaPortWidth'(head.port), MetaTagWidth'(head.tag));
  assign data_rd_id    = data_read_id(data_rd_idx, DataTagWidth'(data_rd_req_i[data_rd_idx].tag));
  assign meta_rd_slot  = slot_of_id({1'b1, meta_rd_id});
  assign data_rd_slot  = slot_of_id({1'b0, data_rd_id});
  assign ar_stage_free = !ar_stage_valid_q || ar_fifo_in_ready;

  // Metadata reads first, then data reads
  assign ar_take_meta  = active_q && ar_stage_free && head_read;
  assign ar_take_data  = active_q && ar_stage_free && !ar_take_meta && data_rd_any;

  always_comb begin
    for (int p = 0; p < NumDataPorts; p++) begin
      data_rd_ready_o[p] = ar_take_data && data_rd_gnt[p];
    end
  end

  // The queue head leaves as a read or into the write table
  assign head_pop = ar_take_meta || head_take_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_stage_valid_q <= 1'b0;
      ar_stage_q       <= '0;
    end else if (ar_take_meta) begin
      ar_stage_valid_q <= 1'b1;
      ar_stage_q.meta  <= 1'b1;
      ar_stage_q.id    <= meta_rd_id;
      ar_stage_q.level <= head.level;
      ar_stage_q.index <= head.index;
      ar_stage_q.line  <= '0;
    end else if (ar_take_data) begin
      ar_stage_valid_q <= 1'b1;
      ar_stage_q.meta  <= 1'b0;
      ar_stage_q.id    <= data_rd_id;
      ar_stage_q.level <= '0;
      ar_stage_q.index <= '0;
      ar_stage_q.line  <= data_rd_req_i[data_rd_idx].line;
    end else if (ar_fifo_in_ready) begin
      ar_stage_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write issue
  // ---------------------------------------------------------------------------------------

  logic                                           data_wr_free;
  logic     [WriteSlotWidth-1:0]                  data_wr_slot;
  logic     [  NumDataPorts-1:0]                  data_wr_gnt;
  logic     [ DataPortWidth-1:0]                  data_wr_idx;
  logic                                           data_wr_any;
  logic                                           w_take_data;
  logic                                           w_stage_valid_q;
  w_head_t                                        w_stage_q;
  w_stage_t                                       w_stage;
  logic     [     LineWidth-1:0]                  w_data_q;
  logic     [      TagWidth-1:0]                  w_user_q;
  logic                                           w_stage_done;
  logic                                           w_stage_data_valid;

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

  assign w_stage_free  = !w_stage_valid_q || w_stage_done;
  assign data_wr_first = data_wr_any && data_wr_free;
  assign w_take_data   = active_q && w_stage_free && !w_take_meta && data_wr_any && data_wr_free;

  always_comb begin
    for (int p = 0; p < NumDataPorts; p++) begin
      data_wr_ready_o[p] = w_take_data && data_wr_gnt[p];
    end
  end

  // The write stage holds one line until its last beat is taken. A metadata line is not
  // copied here, its beats come from the write table's RAM output.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_stage_valid_q <= 1'b0;
      w_stage_q.meta  <= 1'b0;
      w_stage_q.id    <= '0;
      w_stage_q.level <= '0;
      w_stage_q.index <= '0;
      w_stage_q.line  <= '0;
    end else if (w_take_meta) begin
      w_stage_valid_q <= 1'b1;
      w_stage_q.meta  <= 1'b1;
      w_stage_q.id    <= IdLowWidth'(w_issue_entry);
      w_stage_q.level <= w_issue_level;
      w_stage_q.index <= w_issue_index;
      w_stage_q.line  <= '0;
    end else if (w_take_data) begin
      w_stage_valid_q <= 1'b1;
      w_stage_q.meta  <= 1'b0;
      w_stage_q.id    <= IdLowWidth'(data_wr_slot);
      w_stage_q.level <= '0;
      w_stage_q.index <= '0;
      w_stage_q.line  <= data_wr_req_i[data_wr_idx].line;
    end else if (w_stage_done) begin
      w_stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take_data) begin
      w_data_q <= data_wr_req_i[data_wr_idx].data;
      w_user_q <= data_wr_req_i[data_wr_idx].user;
    end
  end

  assign w_stage.meta       = w_stage_q.meta;
  assign w_stage.id         = w_stage_q.id;
  assign w_stage.level      = w_stage_q.level;
  assign w_stage.index      = w_stage_q.index;
  assign w_stage.line       = w_stage_q.line;
  assign w_stage.data       = w_data_q;
  assign w_stage.user       = w_user_q;
  assign w_stage_data_valid = !w_stage_q.meta || meta_wdata_valid;

  // ---------------------------------------------------------------------------------------
  // Request channels
  // ---------------------------------------------------------------------------------------

  logic r_ready;
  logic b_ready;
  logic ar_bus_busy;
  logic w_bus_busy;

  ime_mem_mst_bus #(
      .Cfg       (Cfg),
      .mem_req_t (mem_req_t),
      .ar_stage_t(ar_stage_t),
      .w_stage_t (w_stage_t)
  ) u_bus (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .meta_base_i  (ctl_i.meta_base),
      .ar_valid_i   (ar_stage_valid_q),
      .ar_i         (ar_stage_q),
      .ar_ready_o   (ar_fifo_in_ready),
      .w_valid_i    (w_stage_valid_q),
      .w_data_valid_i(w_stage_data_valid),
      .w_i          (w_stage),
      .w_meta_data_i(meta_wdata),
      .w_done_o     (w_stage_done),
      .mem_req_o    (mem_req_o),
      .ar_ready_i   (mem_rsp_i.ar_ready),
      .aw_ready_i   (mem_rsp_i.aw_ready),
      .w_ready_i    (mem_rsp_i.w_ready),
      .r_ready_i    (r_ready),
      .b_ready_i    (b_ready),
      .ar_busy_o    (ar_bus_busy),
      .w_busy_o     (w_bus_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Reads in flight
  // ---------------------------------------------------------------------------------------

  // Address keys of metadata reads in flight, for the write table
  assign head_key = address_key(head.level, head.index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_key_q <= '0;
    end else if (ar_take_meta) begin
      rd_key_q[32'(meta_rd_slot)-DataReadIds] <= head_key;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
    end else begin
      if (resp_valid) rd_busy_q[resp_slot] <= 1'b0;
      if (ar_take_meta) rd_busy_q[meta_rd_slot] <= 1'b1;
      if (ar_take_data) rd_busy_q[data_rd_slot] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------------------

  logic wr_idle;
  logic b_idle;

  ime_mem_mst_answer #(
      .DataWidth   (DataWidth),
      .ReadSlots   (ReadSlots),
      .NumDataPorts(NumDataPorts),
      .NumMetaPorts(NumMetaPorts),
      .DataTagWidth(DataTagWidth),
      .MetaTagWidth(MetaTagWidth),
      .DataWriteIds(DataWriteIds),
      .Entries     (MetaWriteEntries),
      .IndexWidth  (IndexWidth)
  ) u_answer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .active_i           (active_q),
      .r_valid_i          (mem_rsp_i.r_valid),
      .r_id_i             (mem_rsp_i.r.id),
      .r_slot_i           (slot_of_id(mem_rsp_i.r.id)),
      .r_data_i           (mem_rsp_i.r.data),
      .r_resp_i           (mem_rsp_i.r.resp),
      .r_last_i           (mem_rsp_i.r.last),
      .r_user_i           (mem_rsp_i.r.user),
      .r_ready_o          (r_ready),
      .slot_busy_i        (rd_busy_q),
      .line_valid_o       (resp_valid),
      .line_slot_o        (resp_slot),
      .meta_line_o        (meta_line),
      .ack_port_i         (ack_port),
      .ack_tag_i          (ack_tag),
      .ack_error_i        (ack_error),
      .ack_index_i        (ack_index),
      .b_valid_i          (mem_rsp_i.b_valid),
      .b_id_i             (mem_rsp_i.b.id),
      .b_resp_i           (mem_rsp_i.b.resp),
      .b_ready_o          (b_ready),
      .b_meta_valid_o     (b_meta_valid),
      .b_meta_entry_o     (b_meta_entry),
      .b_error_o          (b_error),
      .wr_take_i          (w_take_data),
      .wr_port_i          (data_wr_idx),
      .wr_tag_i           (data_wr_req_i[data_wr_idx].tag),
      .wr_free_o          (data_wr_free),
      .wr_slot_o          (data_wr_slot),
      .data_rd_beat_valid_o(data_rd_beat_valid_o),
      .data_rd_beat_o      (data_rd_beat_o),
      .data_rd_rsp_valid_o(data_rd_rsp_valid_o),
      .data_rd_rsp_o      (data_rd_rsp_o),
      .data_wr_rsp_valid_o(data_wr_rsp_valid_o),
      .data_wr_rsp_o      (data_wr_rsp_o),
      .meta_rsp_valid_o   (meta_rsp_valid_o),
      .meta_rsp_o         (meta_rsp_o),
      .wr_idle_o          (wr_idle),
      .b_idle_o           (b_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------

  assign writes_idle_o = intake_idle && table_idle && wr_idle && !w_stage_valid_q && !w_bus_busy;
  // A metadata write holds its table row from intake to its answer
  assign meta_writes_idle_o = table_idle;
  assign idle_o        = writes_idle_o && (rd_busy_q == '0) && !ar_stage_valid_q && !ar_bus_busy &&
                         b_idle;

`ifndef SYNTHESIS
  // Indices beyond the largest region never occur, so the master keeps only IndexWidth bits
  function automatic logic index_fits(meta_req_t [NumMetaPorts-1:0] requests);
    for (int p = 0; p < NumMetaPorts; p++) begin
      if (meta_valid_i[p] && (requests[p].index >> IndexWidth) != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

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

  read_issue_unblocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_take_meta |-> head_valid && !head.write && !head_blocked)
  else $error("ime_mem_mst metadata read issued over a write to its address");

  head_leaves_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ar_take_meta && head_take_write))
  else $error("ime_mem_mst queue head issued as a read and a write at once");

  // Each line is answered on the port of its read slot
  // Each port reads under its own tags, and never under one still in flight
  meta_read_tag_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_take_meta |-> 32'(head.tag) < 32'(MetaReadTags[head.port]))
  else $error("ime_mem_mst metadata read tag beyond its port's ID range");

  data_read_tag_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_take_data |->
                   32'(data_rd_req_i[data_rd_idx].tag) < 32'(DataReadTags[data_rd_idx]))
  else $error("ime_mem_mst data read tag beyond its port's ID range");

  meta_read_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_take_meta |-> !rd_busy_q[meta_rd_slot])
  else $error("ime_mem_mst metadata read under a tag still in flight");

  data_read_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ar_take_data |-> !rd_busy_q[data_rd_slot])
  else $error("ime_mem_mst data read under a tag still in flight");

  // Whole addresses of the reads in flight, for the check below
  logic [MetaReadIds-1:0][LevelWidth-1:0] check_level_q;
  logic [MetaReadIds-1:0][IndexWidth-1:0] check_index_q;

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < MetaReadIds; m++) begin
      if (ar_take_meta && 32'(meta_rd_slot) == DataReadIds + m) begin
        check_level_q[m] <= head.level;
        check_index_q[m] <= head.index;
      end
    end
  end

  function automatic logic read_open_at(logic [LevelWidth-1:0] level,
                                        logic [IndexWidth-1:0] index);
    for (int m = 0; m < MetaReadIds; m++) begin
      if (rd_busy_q[DataReadIds+m] && check_level_q[m] == level && check_index_q[m] == index) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  no_write_over_open_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_take_meta |-> !read_open_at(w_issue_level, w_issue_index))
  else $error("ime_mem_mst write issued while a read of its address is in flight");

  meta_index_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meta_valid_i != '0 |-> index_fits(meta_req_i))
  else $error("ime_mem_mst metadata index past the largest region");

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

`endif

endmodule
