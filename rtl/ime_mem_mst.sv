// Memory AXI4 master shared by the data path and the metadata levels

// Every request is one line. Reads take an ID from a free pool per class, so responses may
// return in any order, and the beats of a line are gathered per ID in lane RAMs. Each class
// has one answer bus that every port shares, and a port's valid says which one it is for. Metadata
// ports are granted one at a time by a registered ready, and taken requests pass in order
// through one short queue, while a write's line goes straight into its row of the write
// table. In that table a later write replaces a queued one or waits for the B of the one in
// flight, and a metadata read waits while its address is in the table. Metadata reads go
// first, and data writes go ahead of metadata writes until one of those has waited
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
    output meta_rsp_t                       meta_rsp_o,
    // Memory
    output mem_req_t                        mem_req_o,
    input  mem_rsp_t                        mem_rsp_i,
    // Nothing queued or outstanding, and no write outstanding
    output logic                            idle_o,
    output logic                            writes_idle_o
);

  localparam int unsigned DataWidth = Cfg.data_width;
  localparam int unsigned IdLowWidth = MemIdWidth - 1;
  localparam int unsigned ReadSlots = DataReadIds + MetaReadIds;
  localparam int unsigned ReadSlotWidth = $clog2(ReadSlots);
  localparam int unsigned WriteSlotWidth = (DataWriteIds > 1) ? $clog2(DataWriteIds) : 1;
  localparam int unsigned EntryIdxWidth = (MetaWriteEntries > 1) ? $clog2(MetaWriteEntries) : 1;
  localparam int unsigned MetaReadIdxWidth = (MetaReadIds > 1) ? $clog2(MetaReadIds) : 1;
  localparam int unsigned PortWidth = (DataPortWidth > MetaPortWidth) ? DataPortWidth
                                                                       : MetaPortWidth;
  // Level 0 has the most entries, so its index width holds every level's
  localparam int unsigned IndexWidth = Cfg.region_log2_max - 12;
  localparam int unsigned AddressKeyWidth = 12;
  localparam int unsigned AddressWidth = LevelWidth + IndexWidth;

  if (DataReadIds > (1 << IdLowWidth) || MetaReadIds > (1 << IdLowWidth) ||
      DataWriteIds > (1 << IdLowWidth) || MetaWriteEntries > (1 << IdLowWidth)) begin : g_id_check
    $error("ime_mem_mst ID pools exceed the AXI ID space");
  end

  // Read slots of each class
  localparam logic [ReadSlots-1:0] DataSlots = {{MetaReadIds{1'b0}}, {DataReadIds{1'b1}}};
  localparam logic [ReadSlots-1:0] MetaSlots = ~DataSlots;

  // Lowest set bit alone, from a prefix OR in log depth where a scan would chain every slot
  function automatic logic [ReadSlots-1:0] lowest_slot(logic [ReadSlots-1:0] vector);
    logic [ReadSlots-1:0] below;
    below = vector;
    for (int shift = 1; shift < ReadSlots; shift = shift * 2) below = below | (below << shift);
    return vector & ~(below << 1);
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

  // Index of a one-hot slot vector, an OR tree per index bit
  function automatic logic [ReadSlotWidth-1:0] slot_of(logic [ReadSlots-1:0] onehot);
    logic [ReadSlotWidth-1:0] index;
    logic [    ReadSlots-1:0] mask;
    for (int b = 0; b < ReadSlotWidth; b++) begin
      for (int i = 0; i < ReadSlots; i++) mask[i] = ((i >> b) & 1) != 0;
      index[b] = |(onehot & mask);
    end
    return index;
  endfunction

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    axi_resp_e             resp;
  } b_entry_t;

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
      .QueueDepth  (IntakeDepth),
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
  logic                                        b_fifo_out_valid;
  logic                                        b_meta;
  logic [EntryIdxWidth-1:0]                    b_entry;
  logic                                        b_error;
  logic                                        b_pop;
  logic [ NumMetaPorts-1:0]                    ack_port;
  logic [  MemTagWidth-1:0]                    ack_tag;
  logic                                        ack_error;
  logic [   IndexWidth-1:0]                    ack_index;
  logic                                        meta_line_q;
  logic                                        table_idle;
  logic [  MetaReadIds-1:0]                    open_read_valid;
  logic [  MetaReadIds-1:0][     AddressKeyWidth-1:0] open_read_key;
  logic [     AddressKeyWidth-1:0]                    head_key;
  logic                                        resp_valid;
  logic [ReadSlotWidth-1:0]                    resp_slot;
  logic                                        resp_slot_meta;
  logic [MetaReadIdxWidth-1:0]                 resp_meta_idx;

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
      .read_valid_i     (open_read_valid),
      .read_key_i       (open_read_key),
      .head_key_i       (head_key),
      .read_done_i      (resp_valid && resp_slot_meta),
      .read_done_idx_i  (resp_meta_idx),
      .stage_free_i     (w_stage_free),
      .data_ready_i     (data_wr_first),
      .issue_o          (w_take_meta),
      .issue_entry_o    (w_issue_entry),
      .issue_level_o    (w_issue_level),
      .issue_index_o    (w_issue_index),
      .issue_data_o     (meta_wdata),
      .issue_data_valid_o(meta_wdata_valid),
      .b_valid_i        (b_fifo_out_valid && b_meta),
      .b_entry_i        (b_entry),
      .b_error_i        (b_error),
      .b_pop_i          (b_pop && b_meta),
      .ack_port_o       (ack_port),
      .ack_tag_o        (ack_tag),
      .ack_error_o      (ack_error),
      .ack_index_o      (ack_index),
      .line_out_i       (meta_line_q),
      .idle_o           (table_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------------------

  logic      [    ReadSlots-1:0]                  rd_busy_q;

  logic                                           head_read;
  logic      [ NumDataPorts-1:0]                  data_rd_gnt;
  logic      [DataPortWidth-1:0]                  data_rd_idx;
  logic                                           data_rd_any;
  logic                                           meta_rd_free;
  logic                                           data_rd_free;
  logic      [    ReadSlots-1:0]                  meta_slot_pick;
  logic      [    ReadSlots-1:0]                  data_slot_pick;
  logic      [ReadSlotWidth-1:0]                  meta_rd_id;
  logic      [ReadSlotWidth-1:0]                  data_rd_id;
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

  assign meta_rd_free   = ((~rd_busy_q & MetaSlots) != '0);
  assign data_rd_free   = ((~rd_busy_q & DataSlots) != '0);
  assign meta_slot_pick = lowest_slot(~rd_busy_q & MetaSlots);
  assign data_slot_pick = lowest_slot(~rd_busy_q & DataSlots);
  assign meta_rd_id     = slot_of(meta_slot_pick >> DataReadIds);
  assign data_rd_id     = slot_of(data_slot_pick);
  assign ar_stage_free  = !ar_stage_valid_q || ar_fifo_in_ready;

  // Metadata reads first, then data reads
  assign ar_take_meta   = active_q && ar_stage_free && head_read && meta_rd_free;
  assign ar_take_data   = active_q && ar_stage_free && !ar_take_meta && data_rd_any && data_rd_free;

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
      ar_stage_q.id    <= IdLowWidth'(meta_rd_id);
      ar_stage_q.level <= head.level;
      ar_stage_q.index <= head.index;
      ar_stage_q.line  <= '0;
    end else if (ar_take_data) begin
      ar_stage_valid_q <= 1'b1;
      ar_stage_q.meta  <= 1'b0;
      ar_stage_q.id    <= IdLowWidth'(data_rd_id);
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

  logic     [  DataWriteIds-1:0]                  wr_busy_q;
  logic     [  DataWriteIds-1:0][  PortWidth-1:0] wr_port_q;
  logic     [  DataWriteIds-1:0][MemTagWidth-1:0] wr_tag_q;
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

  always_comb begin
    data_wr_free = 1'b0;
    data_wr_slot = '0;
    for (int s = DataWriteIds - 1; s >= 0; s--) begin
      if (!wr_busy_q[s]) begin
        data_wr_free = 1'b1;
        data_wr_slot = WriteSlotWidth'(s);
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
  // Read data
  // ---------------------------------------------------------------------------------------

  logic                     resp_error;
  logic [    LineWidth-1:0] resp_data;
  logic [     TagWidth-1:0] resp_user;
  logic                     last_valid;
  logic [ReadSlotWidth-1:0] last_slot;
  logic                     last_meta;
  logic [    PortWidth-1:0] last_port;
  logic [  MemTagWidth-1:0] resp_tag;

  // Ready from the register after reset, responses to clients have no backpressure
  assign r_ready = active_q;

  ime_mem_mst_rdata #(
      .DataWidth  (DataWidth),
      .DataReadIds(DataReadIds),
      .MetaReadIds(MetaReadIds)
  ) u_rdata (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .r_valid_i   (mem_rsp_i.r_valid),
      .r_ready_i   (r_ready),
      .r_id_i      (mem_rsp_i.r.id),
      .r_data_i    (mem_rsp_i.r.data),
      .r_resp_i    (mem_rsp_i.r.resp),
      .r_last_i    (mem_rsp_i.r.last),
      .r_user_i    (mem_rsp_i.r.user),
      .slot_busy_i (rd_busy_q),
      .last_valid_o(last_valid),
      .last_slot_o (last_slot),
      .resp_valid_o(resp_valid),
      .resp_slot_o (resp_slot),
      .resp_data_o (resp_data),
      .resp_user_o (resp_user),
      .resp_error_o(resp_error)
  );

  // Port and tag of every read slot, written from registers one cycle after the grant and
  // read at the line's last beat, so they come out of the RAM beside the line
  typedef struct packed {
    logic [PortWidth-1:0]   port;
    logic [MemTagWidth-1:0] tag;
  } slot_info_t;

  logic                     info_we_q;
  logic [ReadSlotWidth-1:0] info_waddr_q;
  slot_info_t               info_wdata_q;
  slot_info_t               info_rdata;
  logic                     data_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) info_we_q <= 1'b0;
    else info_we_q <= ar_take_meta || ar_take_data;
  end

  always_ff @(posedge clk_i) begin
    if (ar_take_meta) begin
      info_waddr_q      <= ReadSlotWidth'(32'(meta_rd_id) + DataReadIds);
      info_wdata_q.port <= PortWidth'(head.port);
      info_wdata_q.tag  <= head.tag;
    end else if (ar_take_data) begin
      info_waddr_q      <= data_rd_id;
      info_wdata_q.port <= PortWidth'(data_rd_idx);
      info_wdata_q.tag  <= data_rd_req_i[data_rd_idx].tag;
    end
  end

  ime_ram_1r1w #(
      .Depth(ReadSlots),
      .Width($bits(slot_info_t))
  ) u_slot_info (
      .clk_i  (clk_i),
      .we_i   (info_we_q),
      .waddr_i(info_waddr_q),
      .wdata_i(info_wdata_q),
      .re_i   (last_valid),
      .raddr_i(last_slot),
      .rdata_o(info_rdata)
  );

  assign last_meta = (32'(last_slot) >= DataReadIds);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_line_q <= 1'b0;
      meta_line_q <= 1'b0;
    end else begin
      data_line_q <= last_valid && !last_meta;
      meta_line_q <= last_valid && last_meta;
    end
  end

  assign last_port = info_rdata.port;
  assign resp_tag  = info_rdata.tag;

  always_comb begin
    for (int p = 0; p < NumDataPorts; p++) begin
      data_rd_rsp_valid_o[p] = data_line_q && (last_port == PortWidth'(p));
    end
    data_rd_rsp_o.tag   = resp_tag;
    data_rd_rsp_o.data  = resp_data;
    data_rd_rsp_o.user  = resp_user;
    data_rd_rsp_o.error = resp_error;
  end

  // A metadata line's return releases a write that waits for it
  assign resp_slot_meta = (32'(resp_slot) >= DataReadIds);
  assign resp_meta_idx  = MetaReadIdxWidth'(32'(resp_slot) - DataReadIds);

  // Address keys of metadata reads in flight, for the write table
  logic [MetaReadIds-1:0][AddressKeyWidth-1:0] rd_key_q;

  assign head_key = address_key(head.level, head.index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_key_q <= '0;
    end else begin
      for (int m = 0; m < MetaReadIds; m++) begin
        if (ar_take_meta && meta_slot_pick[DataReadIds+m]) rd_key_q[m] <= head_key;
      end
    end
  end

  assign open_read_valid = rd_busy_q[DataReadIds+:MetaReadIds];
  assign open_read_key   = rd_key_q;

  // Read slot pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= '0;
    end else begin
      if (resp_valid) begin
        rd_busy_q[resp_slot] <= 1'b0;
      end
      for (int i = 0; i < ReadSlots; i++) begin
        if ((ar_take_meta && meta_slot_pick[i]) || (ar_take_data && data_slot_pick[i])) begin
          rd_busy_q[i] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------------------

  logic                          b_fifo_in_ready;
  b_entry_t                      b_fifo_in;
  b_entry_t                      b_fifo_out;
  logic     [               1:0] unused_b_count;
  logic     [WriteSlotWidth-1:0] b_slot;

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

  // Every B leaves the queue in the cycle after it arrives
  assign b_pop   = b_fifo_out_valid;

  always_comb begin
    for (int p = 0; p < NumDataPorts; p++) begin
      data_wr_rsp_valid_o[p] = b_pop && !b_meta && (wr_port_q[b_slot] == PortWidth'(p));
    end
    data_wr_rsp_o.tag   = wr_tag_q[b_slot];
    data_wr_rsp_o.error = b_error;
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
  // Metadata answers, read data first
  // ---------------------------------------------------------------------------------------

  // A write answer names its block or node in the low data bits for the fault log. Its
  // other data bits are those of the read line bus and mean nothing.
  always_comb begin
    for (int p = 0; p < NumMetaPorts; p++) begin
      meta_rsp_valid_o[p] = (meta_line_q && (last_port == PortWidth'(p))) || ack_port[p];
    end
    meta_rsp_o.write = !meta_line_q;
    meta_rsp_o.tag   = meta_line_q ? resp_tag : ack_tag;
    meta_rsp_o.error = meta_line_q ? resp_error : ack_error;
    meta_rsp_o.data  = resp_data;
    if (!meta_line_q) meta_rsp_o.data[BlockIdxWidth-1:0] = BlockIdxWidth'(ack_index);
  end

  // ---------------------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------------------

  assign writes_idle_o = intake_idle && table_idle && (wr_busy_q == '0) && !w_stage_valid_q &&
                         !w_bus_busy;
  assign idle_o        = writes_idle_o && (rd_busy_q == '0) &&
                         !ar_stage_valid_q && !ar_bus_busy && !b_fifo_out_valid;

`ifndef SYNTHESIS
  // Indices beyond the largest region never occur, so the master keeps only IndexWidth bits
  function automatic logic index_fits(meta_req_t [NumMetaPorts-1:0] requests);
    for (int p = 0; p < NumMetaPorts; p++) begin
      if (meta_valid_i[p] && (requests[p].index >> IndexWidth) != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  b_slot_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_fifo_out_valid && !b_meta |-> wr_busy_q[b_slot])
  else $error("B for an ID not in use");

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
  line_answer_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $onehot0({data_rd_rsp_valid_o, meta_rsp_valid_o & {NumMetaPorts{meta_line_q}}}) &&
                   (resp_valid == ({data_rd_rsp_valid_o,
                                    meta_rsp_valid_o & {NumMetaPorts{meta_line_q}}} != '0)))
  else $error("ime_mem_mst read line answered on no port or on several");

  line_answer_matches_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resp_valid |-> (meta_line_q == resp_slot_meta) && (data_line_q == !resp_slot_meta))
  else $error("ime_mem_mst answer class differs from the line's read slot");

  // Whole addresses of the reads in flight, for the check below
  logic [MetaReadIds-1:0][LevelWidth-1:0] check_level_q;
  logic [MetaReadIds-1:0][IndexWidth-1:0] check_index_q;

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < MetaReadIds; m++) begin
      if (ar_take_meta && meta_slot_pick[DataReadIds+m]) begin
        check_level_q[m] <= head.level;
        check_index_q[m] <= head.index;
      end
    end
  end

  function automatic logic read_open_at(logic [LevelWidth-1:0] level,
                                        logic [IndexWidth-1:0] index);
    for (int m = 0; m < MetaReadIds; m++) begin
      if (open_read_valid[m] && check_level_q[m] == level && check_index_q[m] == index) begin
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
