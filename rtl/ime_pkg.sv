// Esbjerg-IME shared configuration, formats and unit messages

// Every build and unit shares this package, and no single one uses every constant
/* verilator lint_off UNUSEDPARAM */
package ime_pkg;

  // Fixed formats
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineWidth = 8 * LineBytes;
  localparam int unsigned LinesPerPage = 64;
  localparam int unsigned BlockWidth = 128;
  localparam int unsigned KeyWidth = 256;
  localparam int unsigned LineIdxWidth = 40;
  localparam int unsigned BlockIdxWidth = LineIdxWidth - 6;
  localparam int unsigned PageOffsetWidth = 6;
  localparam int unsigned MajorWidth = 49;
  localparam int unsigned MaxMinorWidth = 7;
  localparam int unsigned IvWidth = 96;
  localparam int unsigned TagWidth = 64;
  localparam int unsigned EntryWidth = 64;
  localparam int unsigned EntriesPerNode = 8;
  localparam int unsigned HeaderWidth = 128;
  localparam int unsigned CmacMsgWidth = HeaderWidth + LineWidth;
  localparam int unsigned GenerationWidth = 16;

  // Read data returned with SLVERR and DECERR
  localparam logic [7:0] PoisonByte = 8'hde;
  localparam logic [LineWidth-1:0] PoisonLine = {LineBytes{PoisonByte}};

  // Bus and tag widths
  localparam int unsigned HostAddrWidth = 48;
  localparam int unsigned MemAddrWidth = 48;
  localparam int unsigned HostIdWidth = 8;
  localparam int unsigned MemIdWidth = 11;
  localparam int unsigned MemUserWidth = 64;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned SlotWidth = 8;
  localparam int unsigned SeqWidth = 10;
  localparam int unsigned LevelWidth = 4;
  localparam int unsigned AesTagWidth = 12;
  localparam int unsigned GhashTagWidth = 12;
  localparam int unsigned MemTagWidth = 8;
  localparam int unsigned MaxTreeLevels = 9;
  localparam int unsigned RecordWidth = 256;

  // Build configuration
  typedef logic [MaxTreeLevels-1:0][31:0] level_sizes_t;

  typedef struct packed {
    int unsigned  data_width;
    int unsigned  region_log2_max;
    int unsigned  tree_levels;
    int unsigned  aes_pipes;
    int unsigned  ghash_mults;
    // CMAC jobs live at once, at least one for every stage of every AES pipeline
    int unsigned  cmac_slots;
    int unsigned  rd_outstanding;
    int unsigned  wr_outstanding;
    int unsigned  ctr_lines;
    int unsigned  ctr_ways;
    int unsigned  ctr_mshrs;
    int unsigned  spec_entries;
    int unsigned  minor_width;
    int unsigned  upd_credits;
    int unsigned  miss_credits;
    int unsigned  drain_bound;
    // AES passes that live chains, counter fills and writes may owe at once
    int unsigned  drain_cost_limit;
    // index k-1 holds level k, unused levels are zero
    level_sizes_t node_lines;
    level_sizes_t node_ways;
  } ime_cfg_t;

  localparam ime_cfg_t CfgLarge = '{
      data_width: 512,
      region_log2_max: 39,
      tree_levels: 9,
      aes_pipes: 4,
      ghash_mults: 4,
      cmac_slots: 64,
      rd_outstanding: 128,
      wr_outstanding: 64,
      ctr_lines: 2048,
      ctr_ways: 8,
      ctr_mshrs: 16,
      spec_entries: 8,
      minor_width: 7,
      upd_credits: 64,
      miss_credits: 8,
      drain_bound: 4096,
      drain_cost_limit: 4400,
      node_lines: {32'd1, 32'd8, 32'd64, 32'd64, 32'd128, 32'd256, 32'd512, 32'd1024, 32'd2048},
      node_ways: {32'd1, 32'd8, 32'd8, 32'd8, 32'd8, 32'd8, 32'd8, 32'd8, 32'd8}
  };

  localparam ime_cfg_t CfgSmall = '{
      data_width: 128,
      region_log2_max: 33,
      tree_levels: 7,
      aes_pipes: 1,
      ghash_mults: 1,
      cmac_slots: 16,
      rd_outstanding: 32,
      wr_outstanding: 8,
      ctr_lines: 256,
      ctr_ways: 4,
      ctr_mshrs: 4,
      spec_entries: 4,
      minor_width: 7,
      upd_credits: 16,
      miss_credits: 4,
      drain_bound: 4096,
      drain_cost_limit: 960,
      node_lines: {32'd0, 32'd0, 32'd1, 32'd8, 32'd16, 32'd32, 32'd64, 32'd128, 32'd256},
      node_ways: {32'd0, 32'd0, 32'd1, 32'd8, 32'd4, 32'd4, 32'd4, 32'd4, 32'd4}
  };

  // Proof and model-checking size only, never shipped
  localparam ime_cfg_t CfgFormal = '{
      data_width: 128,
      region_log2_max: 18,
      tree_levels: 2,
      aes_pipes: 1,
      ghash_mults: 1,
      cmac_slots: 2,
      rd_outstanding: 2,
      wr_outstanding: 2,
      ctr_lines: 2,
      ctr_ways: 2,
      ctr_mshrs: 2,
      spec_entries: 2,
      minor_width: 3,
      upd_credits: 2,
      miss_credits: 1,
      drain_bound: 1024,
      drain_cost_limit: 60,
      node_lines: {32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd1, 32'd2},
      node_ways: {32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd1, 32'd2}
  };

  // Derived sizes, a function reads only some fields of the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned cfg_beats(ime_cfg_t cfg);
    return LineWidth / cfg.data_width;
  endfunction

  function automatic int unsigned cfg_level_nodes(ime_cfg_t cfg, int unsigned level);
    return 1 << (cfg.region_log2_max - 12 - 3 * level);
  endfunction

  // Read tags of each memory master port, in the top's port order (data: line data path,
  // recovery, re-encryption; metadata: counter cache, tree levels 1 up, recovery). Each port
  // reads under its own range of memory IDs, so these must cover every tag its unit uses.
  localparam int unsigned MemDataPorts = 3;
  localparam int unsigned MemMetaPortsMax = MaxTreeLevels + 2;

  function automatic logic [MemDataPorts-1:0][15:0] cfg_data_read_tags(ime_cfg_t cfg);
    return {16'(LinesPerPage), 16'((cfg.aes_pipes > 1) ? 64 : 32),
            16'(cfg.rd_outstanding + cfg.wr_outstanding)};
  endfunction

  function automatic logic [MemMetaPortsMax-1:0][15:0] cfg_meta_read_tags(ime_cfg_t cfg);
    logic [MemMetaPortsMax-1:0][15:0] tags;
    tags = '0;
    tags[0] = 16'(cfg.ctr_mshrs);
    for (int unsigned level = 1; level <= cfg.tree_levels; level++) tags[level] = 16'(cfg.spec_entries);
    tags[cfg.tree_levels+1] = 16'((cfg.aes_pipes > 1) ? cfg.aes_pipes : 2);
    return tags;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Crypto formats
  typedef struct packed {
    logic [14:0] zero;
    logic [MajorWidth-1:0] major;
    logic [LinesPerPage-1:0][MaxMinorWidth-1:0] minor;
  } ctr_block_t;

  typedef struct packed {
    logic [LineIdxWidth-1:0]  line;
    logic [MajorWidth-1:0]    major;
    logic [MaxMinorWidth-1:0] minor;
  } iv_t;

  typedef logic [EntriesPerNode-1:0][EntryWidth-1:0] tree_node_t;

  typedef struct packed {
    logic [7:0]  level;
    logic [55:0] zero;
    logic [63:0] index;
  } cmac_header_t;

  // Memory byte i of a line is bits [8i+7:8i]. A 128-bit AES or GF block
  // holds its byte 0 in bits [127:120], so line byte order is reversed per block.
  function automatic logic [BlockWidth-1:0] line_block(logic [LineWidth-1:0] line, int unsigned b);
    logic [BlockWidth-1:0] block;
    for (int i = 0; i < 16; i++) block[BlockWidth-1-8*i-:8] = line[8*(16*b+i)+:8];
    return block;
  endfunction

  function automatic logic [LineWidth-1:0] blocks_line(logic [3:0][BlockWidth-1:0] blocks);
    logic [LineWidth-1:0] line;
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < 16; i++) line[8*(16*b+i)+:8] = blocks[b][BlockWidth-1-8*i-:8];
    end
    return line;
  endfunction

  // First 8 bytes of a MAC, stored with byte 0 at the lowest address
  function automatic logic [63:0] mac_entry(logic [BlockWidth-1:0] mac);
    logic [63:0] entry;
    for (int i = 0; i < 8; i++) entry[8*i+:8] = mac[BlockWidth-1-8*i-:8];
    return entry;
  endfunction

  // Root record
  localparam logic [31:0] RecordMagic = 32'h494d_4531;

  typedef enum logic [7:0] {
    RecInvalid    = 8'h00,
    RecClean      = 8'h01,
    RecClosed     = 8'h02,
    RecOpen       = 8'h03,
    RecFormatting = 8'h04
  } rec_state_e;

  typedef struct packed {
    logic [31:0]                magic;
    logic [31:0]                seq;
    logic [63:0]                root;
    rec_state_e                 state;
    logic [GenerationWidth-1:0] generation;
    logic [7:0]                 region_log2;
    logic [7:0]                 stop_loss;
    logic [87:0]                zero;
  } root_record_t;

  // Host and memory AXI4
  typedef enum logic [1:0] {
    AxiBurstFixed = 2'b00,
    AxiBurstIncr  = 2'b01,
    AxiBurstWrap  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    AxiOkay   = 2'b00,
    AxiExokay = 2'b01,
    AxiSlverr = 2'b10,
    AxiDecerr = 2'b11
  } axi_resp_e;

  `define IME_AXI_TYPEDEFS(name, ADDR, DATA, ID, USER)                                    \
  typedef struct packed {                                                               \
    logic [ID-1:0] id;                                                                  \
    logic [ADDR-1:0] addr;                                                              \
    logic [7:0] len;                                                                    \
    logic [2:0] size;                                                                   \
    axi_burst_e burst;                                                                  \
    logic lock;                                                                         \
    logic [3:0] cache;                                                                  \
    logic [2:0] prot;                                                                   \
    logic [3:0] qos;                                                                    \
  } name``_ax_t;                                                                        \
  typedef struct packed {                                                               \
    logic [DATA-1:0] data;                                                              \
    logic [DATA/8-1:0] strb;                                                            \
    logic last;                                                                         \
    logic [USER-1:0] user;                                                              \
  } name``_w_t;                                                                         \
  typedef struct packed {                                                               \
    logic [ID-1:0] id;                                                                  \
    axi_resp_e resp;                                                                    \
  } name``_b_t;                                                                         \
  typedef struct packed {                                                               \
    logic [ID-1:0] id;                                                                  \
    logic [DATA-1:0] data;                                                              \
    axi_resp_e resp;                                                                    \
    logic last;                                                                         \
    logic [USER-1:0] user;                                                              \
  } name``_r_t;                                                                         \
  typedef struct packed {                                                               \
    name``_ax_t aw;                                                                     \
    logic aw_valid;                                                                     \
    name``_w_t w;                                                                       \
    logic w_valid;                                                                      \
    logic b_ready;                                                                      \
    name``_ax_t ar;                                                                     \
    logic ar_valid;                                                                     \
    logic r_ready;                                                                      \
  } name``_req_t;                                                                       \
  typedef struct packed {                                                               \
    logic aw_ready;                                                                     \
    logic w_ready;                                                                      \
    logic b_valid;                                                                      \
    name``_b_t b;                                                                       \
    logic ar_ready;                                                                     \
    logic r_valid;                                                                      \
    name``_r_t r;                                                                       \
  } name``_rsp_t;

  // The host port carries no user bits, its one-bit xUSER fields are ignored and return zero
  `IME_AXI_TYPEDEFS(host512, HostAddrWidth, 512, HostIdWidth, 1)
  `IME_AXI_TYPEDEFS(host128, HostAddrWidth, 128, HostIdWidth, 1)
  `IME_AXI_TYPEDEFS(mem512, MemAddrWidth, 512, MemIdWidth, MemUserWidth)
  `IME_AXI_TYPEDEFS(mem128, MemAddrWidth, 128, MemIdWidth, MemUserWidth)

  `undef IME_AXI_TYPEDEFS

  // APB4
  typedef struct packed {
    logic [ApbAddrWidth-1:0]   paddr;
    logic [2:0]                pprot;
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [ApbDataWidth-1:0]   pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
  } apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } apb_rsp_t;

  // Key port and non-volatile record port
  typedef enum logic {
    KeyData = 1'b0,
    KeyTree = 1'b1
  } key_sel_e;

  typedef struct packed {
    logic                valid;
    key_sel_e            sel;
    logic [KeyWidth-1:0] key;
  } key_req_t;

  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic                   slot;
    logic [RecordWidth-1:0] data;
  } nv_req_t;

  typedef struct packed {
    logic                   ready;
    logic                   rvalid;
    logic [RecordWidth-1:0] rdata;
  } nv_rsp_t;

  // Line requests from the host slave
  typedef enum logic [1:0] {
    LineRead    = 2'd0,
    LineWrite   = 2'd1,
    LineRmwRead = 2'd2
  } line_op_e;

  typedef struct packed {
    line_op_e                op;
    logic [SlotWidth-1:0]    slot;
    logic [LineIdxWidth-1:0] line;
  } line_req_t;

  // A counter ready for a line, the new one for a write
  typedef struct packed {
    line_op_e                 op;
    logic [SlotWidth-1:0]     slot;
    logic [LineIdxWidth-1:0]  line;
    logic [MajorWidth-1:0]    major;
    logic [MaxMinorWidth-1:0] minor;
    logic                     refused;
  } line_ctr_t;

  // Finished line back to the host slave
  typedef struct packed {
    line_op_e             op;
    logic [SlotWidth-1:0] slot;
    axi_resp_e            resp;
    logic [LineWidth-1:0] data;
  } line_done_t;

  // Finished write or refused line back to the host slave, which carries no data
  typedef struct packed {
    line_op_e             op;
    logic [SlotWidth-1:0] slot;
    axi_resp_e            resp;
  } line_ack_t;

  // Write data read from the host slave's buffer
  typedef struct packed {logic [SlotWidth-1:0] slot;} wbuf_req_t;

  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [LineWidth-1:0] data;
  } wbuf_rsp_t;

  // AES service
  typedef enum logic [1:0] {
    AesSingle = 2'd0,
    AesCtr5   = 2'd1,
    AesCmac   = 2'd2
  } aes_kind_e;

  typedef enum logic [2:0] {
    AesClassReadPad  = 3'd0,
    AesClassWritePad = 3'd1,
    AesClassHash     = 3'd2,
    AesClassReenc    = 3'd3,
    AesClassRecover  = 3'd4
  } aes_class_e;

  localparam int unsigned AesClasses = 5;

  // msg holds the block (Single), the IV in its low bits (Ctr5), or header and child (Cmac)
  typedef struct packed {
    aes_kind_e               kind;
    key_sel_e                key;
    logic [AesTagWidth-1:0]  tag;
    logic [CmacMsgWidth-1:0] msg;
  } aes_req_t;

  // index is the counter value minus one for Ctr5, the whole MAC for Cmac
  typedef struct packed {
    aes_kind_e              kind;
    logic [AesTagWidth-1:0] tag;
    logic [2:0]             index;
    logic [BlockWidth-1:0]  block;
  } aes_rsp_t;

  // GHASH service
  typedef struct packed {
    logic [GhashTagWidth-1:0]   tag;
    logic [3:0][BlockWidth-1:0] cipher;
    logic [BlockWidth-1:0]      mask;
    logic                       check;
    logic [TagWidth-1:0]        expected;
  } ghash_req_t;

  typedef struct packed {
    logic [GhashTagWidth-1:0] tag;
    logic [TagWidth-1:0]      tag_value;
    logic                     match;
  } ghash_rsp_t;

  // R beat of a data line read, forwarded from the memory master to the GHASH read port. The
  // beat sits in the low bits of data in bus order, and tag is the reader's own tag.
  typedef struct packed {
    logic [MemTagWidth-1:0] tag;
    logic [1:0]             beat;
    logic                   last;
    logic [LineWidth-1:0]   data;
  } data_rd_beat_t;

  // Data lines to and from memory, tags in user bits
  typedef struct packed {
    logic [MemTagWidth-1:0]  tag;
    logic [LineIdxWidth-1:0] line;
  } data_rd_req_t;

  typedef struct packed {
    logic [MemTagWidth-1:0] tag;
    logic [LineWidth-1:0]   data;
    logic [TagWidth-1:0]    user;
    logic                   error;
  } data_rd_rsp_t;

  typedef struct packed {
    logic [MemTagWidth-1:0]  tag;
    logic [LineIdxWidth-1:0] line;
    logic [LineWidth-1:0]    data;
    logic [TagWidth-1:0]     user;
  } data_wr_req_t;

  typedef struct packed {
    logic [MemTagWidth-1:0] tag;
    logic                   error;
  } data_wr_rsp_t;

  // Metadata lines, addressed by level and index, mapped by the memory master
  typedef struct packed {
    logic                     write;
    logic [MemTagWidth-1:0]   tag;
    logic [LevelWidth-1:0]    level;
    logic [BlockIdxWidth-1:0] index;
    logic [LineWidth-1:0]     data;
  } meta_req_t;

  typedef struct packed {
    logic                   write;
    logic [MemTagWidth-1:0] tag;
    logic [LineWidth-1:0]   data;
    logic                   error;
  } meta_rsp_t;

  // Chain messages between levels
  typedef enum logic {
    ChainVeri = 1'b0,
    ChainUpd  = 1'b1
  } chain_op_e;

  // index is the child's index at the sending level
  typedef struct packed {
    chain_op_e                op;
    logic                     spec;
    logic                     child_fetched;
    logic [SeqWidth-1:0]      seq;
    logic [BlockIdxWidth-1:0] index;
    logic [EntryWidth-1:0]    entry;
  } chain_msg_t;

  // Hash of a fetched node or block at its own level
  typedef struct packed {
    logic [SeqWidth-1:0]      seq;
    logic [LevelWidth-1:0]    level;
    logic [BlockIdxWidth-1:0] index;
    logic [EntryWidth-1:0]    hash;
  } check_rec_t;

  // Parent entry expected for a fetched child of the given level
  typedef struct packed {
    logic [SeqWidth-1:0]   seq;
    logic [LevelWidth-1:0] level;
    logic [EntryWidth-1:0] entry;
  } expect_rec_t;

  // trusted is set when a VERI chain ends at a cached, verified node
  typedef struct packed {
    logic [SeqWidth-1:0]   seq;
    logic [LevelWidth-1:0] level;
    logic                  trusted;
  } end_rec_t;

  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    logic                early;
  } release_t;

  // Faults
  typedef enum logic [3:0] {
    FaultNone       = 4'd0,
    FaultDataTag    = 4'd1,
    FaultCounter    = 4'd2,
    FaultNode       = 4'd3,
    FaultRoot       = 4'd4,
    FaultRecovery   = 4'd5,
    FaultMemError   = 4'd6,
    FaultOpenRecord = 4'd7
  } fault_kind_e;

  typedef struct packed {
    fault_kind_e             kind;
    logic [LevelWidth-1:0]   level;
    logic [LineIdxWidth-1:0] index;
  } fault_t;

  // Run-time control from the register block
  typedef struct packed {
    logic [5:0]              region_log2;
    logic [MemAddrWidth-1:0] meta_base;
    logic [3:0]              stop_loss;
    logic [31:0]             idle_cycles;
  } ctl_t;

  // Sequence order with wrap, a is older than or equal to b
  function automatic logic seq_le(logic [SeqWidth-1:0] a, logic [SeqWidth-1:0] b);
    logic [SeqWidth-1:0] diff;
    diff = b - a;
    return ~diff[SeqWidth-1];
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
