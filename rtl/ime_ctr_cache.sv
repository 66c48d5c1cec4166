// Counter cache, level 0 of the integrity tree

// A three-stage pipeline looks up counter blocks in a set-associative cache. It reads the tag
// set, then compares and reads the line, then increments a minor, persists and hashes the
// block and starts chains. Every operation reserves its room in the output queues before it
// enters, so the pipeline never stalls. A miss takes an MSHR and starts a VERI chain, and its
// requests replay once the verified block has been filled.
module ime_ctr_cache
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    parameter ime_cfg_t Cfg = CfgLarge,
    parameter int unsigned NumEnds = Cfg.tree_levels + 1,
    parameter int unsigned WaitEntries = Cfg.rd_outstanding + Cfg.wr_outstanding,
    localparam int unsigned Sets = Cfg.ctr_lines / Cfg.ctr_ways,
    localparam int unsigned PinCountWidth = $clog2(Cfg.upd_credits + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  ctl_t                           ctl_i,
    input  logic                           lock_i,
    input  logic                           drain_i,
    input  logic                           writes_open_i,
    output logic                           inc_pending_o,
    // Line requests from the host slave
    input  logic                           req_valid_i,
    input  line_req_t                      req_i,
    output logic                           req_ready_o,
    // Counters to the line data path
    output logic                           ctr_valid_o,
    output line_ctr_t                      ctr_o,
    input  logic                           ctr_ready_i,
    // Counter blocks in memory
    output logic                           meta_valid_o,
    output meta_req_t                      meta_req_o,
    input  logic                           meta_ready_i,
    input  logic                           meta_rsp_valid_i,
    input  meta_rsp_t                      meta_rsp_i,
    // Hash port of the AES service
    output logic                           hash_valid_o,
    output aes_req_t                       hash_req_o,
    input  logic                           hash_ready_i,
    input  logic                           hash_rsp_valid_i,
    input  aes_rsp_t                       hash_rsp_i,
    // Chains to level 1
    output logic                           chain_valid_o,
    output chain_msg_t                     chain_o,
    output logic       [PinCountWidth-1:0] chain_pins_o,
    input  logic                           chain_ready_i,
    // Check records of fetched blocks
    output logic                           check_valid_o,
    output check_rec_t                     check_o,
    input  logic                           check_ready_i,
    // Release broadcast
    input  logic                           release_valid_i,
    input  release_t                       release_i,
    // End records of every level, taken when they are transferred
    input  logic       [      NumEnds-1:0] end_valid_i,
    input  end_rec_t   [      NumEnds-1:0] end_i,
    // Probe of level 1 before an increment
    output logic                           probe_valid_o,
    output logic       [BlockIdxWidth-1:0] probe_node_o,
    input  logic                           probe_ready_i,
    input  logic                           probe_rsp_valid_i,
    input  logic                           probe_on_chip_i,
    // Page overflow hand-off
    output logic                           overflow_valid_o,
    output logic       [BlockIdxWidth-1:0] overflow_block_o,
    output logic       [   MajorWidth-1:0] overflow_major_o,
    input  logic                           overflow_ready_i,
    // Stop-loss bound for the record, and write-back of every dirty block
    output logic       [              3:0] stop_loss_bound_o,
    input  logic                           flush_i,
    output logic                           flush_done_o,
    // Status
    output logic                           chains_live_o,
    output logic                           idle_o,
    output logic                           fault_valid_o,
    output fault_t                         fault_o
);

  localparam int unsigned Ways = Cfg.ctr_ways;
  localparam int unsigned Lines = Cfg.ctr_lines;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned SetIdxWidth = (Sets > 1) ? SetBits : 1;
  localparam int unsigned WayIdxWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned LineAddrWidth = $clog2(Lines);
  localparam int unsigned LineTagWidth = BlockIdxWidth - SetBits;
  localparam int unsigned PersistCountWidth = 3;
  localparam int unsigned Mshrs = Cfg.ctr_mshrs;
  localparam int unsigned MshrIdxWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1;
  localparam int unsigned Lists = Mshrs + 1;
  localparam int unsigned ListIdxWidth = $clog2(Lists);
  localparam int unsigned ChainSlots = 1 << $clog2(Cfg.upd_credits + Cfg.ctr_mshrs + 4);
  localparam int unsigned SlotIdxWidth = $clog2(ChainSlots);
  localparam int unsigned CreditWidth = $clog2(Cfg.upd_credits + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned MetaDepth = 4;
  localparam int unsigned HashDepth = 4;
  localparam int unsigned GateDepth = 4;
  localparam int unsigned ReplayDepth = 4;

  typedef struct packed {
    logic                         valid;
    logic [LineTagWidth-1:0]      tag;
    logic [PersistCountWidth-1:0] count;
  } way_state_t;

  typedef way_state_t [Ways-1:0] set_state_t;

  typedef struct packed {
    op_kind_e                 kind;
    line_req_t                req;
    logic                     replay;
    logic [ListIdxWidth-1:0]  list;
    logic                     credit;
    logic                     miss_credit;
    logic                     pin;
    logic [MshrIdxWidth-1:0]  mshr;
    logic [BlockIdxWidth-1:0] block;
    logic [SetIdxWidth-1:0]   set;
    logic [WayIdxWidth-1:0]   way;
  } op_t;

  // These take whole indices and use part of them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BlockIdxWidth-1:0] block_of(logic [LineIdxWidth-1:0] line);
    return line[LineIdxWidth-1:PageOffsetWidth];
  endfunction

  function automatic logic [SetIdxWidth-1:0] set_of(logic [BlockIdxWidth-1:0] block);
    return (Sets > 1) ? SetIdxWidth'(block) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Only the stop-loss interval is used here
  logic unused_ctl;
  assign unused_ctl = ^{ctl_i.region_log2, ctl_i.meta_base, ctl_i.idle_cycles};

  // Pipeline
  logic init;
  logic s1_valid_q;
  op_t s1_q;
  logic s2_valid_q;
  op_t s2_q;
  action_e s2_act_q;
  set_state_t s2_tags_q;
  logic s0_take;
  op_t s0_op;
  set_state_t s1_tags;
  action_e s1_act;
  logic [WayIdxWidth-1:0] s1_hit_way;
  logic [WayIdxWidth-1:0] s1_victim;

  // RAMs and forwarding
  set_state_t tag_rdata;
  logic tag_we;
  logic [SetIdxWidth-1:0] tag_waddr;
  set_state_t tag_wdata;
  logic last_tag_valid;
  logic [SetIdxWidth-1:0] last_tag_set;
  set_state_t last_tag;
  logic data_re;
  logic [LineAddrWidth-1:0] data_raddr;
  logic [LineWidth-1:0] data_rdata;
  logic data_we;
  logic [LineAddrWidth-1:0] data_waddr;
  logic [LineWidth-1:0] data_wdata;

  // Queues toward other units
  logic out_push;
  line_ctr_t out_in;
  logic out_in_ready;
  logic [$clog2(OutDepth+1)-1:0] out_count;
  logic meta_push;
  meta_req_t meta_in;
  logic meta_in_ready;
  logic [$clog2(MetaDepth+1)-1:0] meta_count;
  logic [$clog2(HashDepth+1)-1:0] hash_count;

  // Admission
  logic [1:0] inflight_any;
  logic [1:0] inflight_req;
  logic [1:0] inflight_credit;
  logic [1:0] inflight_miss;
  logic room_out;
  logic room_meta;
  logic room_hash;
  logic room_upd;
  logic room_miss;
  logic room_req;
  logic room_write;
  logic room_mshr;
  logic take_fill;
  logic take_sweep;
  logic take_request;
  line_req_t take_req;
  logic take_replay;
  logic [ListIdxWidth-1:0] take_list;
  logic take_credit;
  logic take_miss_credit;
  logic take_pin;
  logic issue_idle;
  logic replay_room;

  // Waiting lists
  logic wait_append;
  logic [ListIdxWidth-1:0] wait_append_list;
  logic wait_pop;
  logic [ListIdxWidth-1:0] wait_pop_list;
  logic replay_valid;
  logic [ListIdxWidth-1:0] replay_list;
  wait_req_t replay_req;
  logic [Lists-1:0] list_empty;
  logic wait_full;

  // MSHRs
  logic mshr_hit;
  logic [MshrIdxWidth-1:0] mshr_hit_idx;
  logic mshr_alloc;
  logic [MshrIdxWidth-1:0] mshr_alloc_idx;
  logic mshr_free_any;
  logic mshr_free_two;
  logic mshr_hash_valid;
  logic [MshrIdxWidth-1:0] mshr_hash_idx;
  logic [BlockIdxWidth-1:0] mshr_hash_block;
  logic [LineWidth-1:0] mshr_hash_data;
  logic mshr_hash_take;
  logic [SeqWidth-1:0] mshr_done_seq;
  logic [BlockIdxWidth-1:0] mshr_done_block;
  logic mshr_fill_valid;
  logic [MshrIdxWidth-1:0] mshr_fill_idx;
  logic [BlockIdxWidth-1:0] mshr_fill_block;
  logic [LineWidth-1:0] mshr_data;
  logic [Ways-1:0] protect_ways;
  logic [Mshrs-1:0] mshr_free_ok;
  logic [Mshrs-1:0] mshr_valid;
  logic [Mshrs-1:0] mshr_filled;
  logic mshr_idle;
  logic fetch_valid;
  logic [BlockIdxWidth-1:0] fetch_block;

  // Hashes
  logic hash_veri_done;
  logic [MshrIdxWidth-1:0] hash_veri_idx;
  logic hash_idle;

  // Chains
  logic chain_start;
  chain_op_e chain_start_op;
  logic [SeqWidth-1:0] next_seq;
  logic chain_room;
  logic chain_hash_valid;
  logic [SlotIdxWidth-1:0] chain_hash_slot;
  logic [EntryWidth-1:0] chain_hash_entry;
  logic [CreditWidth-1:0] upd_used;
  logic [CreditWidth-1:0] miss_used;
  logic [Ways-1:0] pin_ways;
  logic chain_idle;

  // Stop-loss and sweeps
  logic [3:0] n_use;
  logic sweep_want;
  logic sweep_turn;
  logic [SetIdxWidth-1:0] sweep_set;
  logic [WayIdxWidth-1:0] sweep_way;
  logic sweep_active;

  // Third stage
  logic s2_fill_commit;
  set_state_t s2_fill_tags;
  logic s2_touch;
  logic s2_increment;
  logic [LineWidth-1:0] s2_new_block;

  // Admission: replays, the write gate and the probe, with the room each operation needs
  always_comb begin
    inflight_any = 2'(s1_valid_q) + 2'(s2_valid_q);
    inflight_req    = 2'(s1_valid_q && s1_q.kind == OpRequest) +
                      2'(s2_valid_q && s2_q.kind == OpRequest);
    inflight_credit = 2'(s1_valid_q && s1_q.credit) + 2'(s2_valid_q && s2_q.credit);
    inflight_miss = 2'(s1_valid_q && s1_q.miss_credit) + 2'(s2_valid_q && s2_q.miss_credit);
  end

  assign room_out = (32'(out_count) + 32'(inflight_req) + 1 <= OutDepth);
  assign room_meta = (32'(meta_count) + 32'(inflight_any) + 1 <= MetaDepth);
  assign room_hash = (32'(hash_count) + 32'(inflight_credit) + 1 <= HashDepth);
  assign room_upd = (32'(upd_used) + 32'(inflight_credit) + 1 <= Cfg.upd_credits);
  assign room_miss = (32'(miss_used) + 32'(inflight_miss) + 1 <= Cfg.miss_credits);
  assign room_req = room_out && room_meta && chain_room;
  assign room_write = writes_open_i && room_hash && room_upd;

  // The second stage may allocate the last free MSHR in this cycle
  assign room_mshr = (s1_valid_q && s1_q.kind == OpRequest && !s1_q.replay) ? mshr_free_two
                                                                             : mshr_free_any;

  ime_ctr_cache_issue #(
      .ListIdxWidth(ListIdxWidth),
      .ReplayDepth (ReplayDepth),
      .GateDepth   (GateDepth)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_i            (init),
      .lock_i            (lock_i),
      .drain_i           (drain_i),
      .inc_pending_o     (inc_pending_o),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .req_ready_o       (req_ready_o),
      .replay_valid_i    (replay_valid),
      .replay_req_i      (replay_req),
      .replay_list_i     (replay_list),
      .replay_room_o     (replay_room),
      .probe_valid_o     (probe_valid_o),
      .probe_node_o      (probe_node_o),
      .probe_ready_i     (probe_ready_i),
      .probe_rsp_valid_i (probe_rsp_valid_i),
      .probe_on_chip_i   (probe_on_chip_i),
      .room_req_i        (room_req),
      .room_meta_i       (room_meta),
      .room_mshr_i       (room_mshr),
      .room_write_i      (room_write),
      .room_miss_i       (room_miss),
      .fill_valid_i      (mshr_fill_valid),
      .sweep_want_i      (sweep_want),
      .sweep_turn_i      (sweep_turn),
      .take_fill_o       (take_fill),
      .take_sweep_o      (take_sweep),
      .take_request_o    (take_request),
      .take_req_o        (take_req),
      .take_replay_o     (take_replay),
      .take_list_o       (take_list),
      .take_credit_o     (take_credit),
      .take_miss_credit_o(take_miss_credit),
      .take_pin_o        (take_pin),
      .idle_o            (issue_idle)
  );

  assign s0_take = take_fill || take_request || take_sweep;

  always_comb begin
    s0_op = '0;
    if (take_fill) begin
      s0_op.kind  = OpFill;
      s0_op.mshr  = mshr_fill_idx;
      s0_op.block = mshr_fill_block;
      s0_op.set   = set_of(mshr_fill_block);
    end else if (take_request) begin
      s0_op.kind        = OpRequest;
      s0_op.req         = take_req;
      s0_op.replay      = take_replay;
      s0_op.list        = take_list;
      s0_op.credit      = take_credit;
      s0_op.miss_credit = take_miss_credit;
      s0_op.pin         = take_pin;
      s0_op.block       = block_of(take_req.line);
      s0_op.set         = set_of(block_of(take_req.line));
    end else if (take_sweep) begin
      s0_op.kind = OpSweep;
      s0_op.set  = sweep_set;
      s0_op.way  = sweep_way;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Tag and data RAMs, and the pipeline
  // ---------------------------------------------------------------------------------------

  ime_ram_1r1w #(
      .Depth(Sets),
      .Width($bits(set_state_t))
  ) u_tags (
      .clk_i  (clk_i),
      .we_i   (tag_we),
      .waddr_i(tag_waddr),
      .wdata_i(tag_wdata),
      .re_i   (s0_take),
      .raddr_i(s0_op.set),
      .rdata_o(tag_rdata)
  );

  ime_ram_1r1w #(
      .Depth(Lines),
      .Width(LineWidth)
  ) u_data (
      .clk_i  (clk_i),
      .we_i   (data_we),
      .waddr_i(data_waddr),
      .wdata_i(data_wdata),
      .re_i   (data_re),
      .raddr_i(data_raddr),
      .rdata_o(data_rdata)
  );

  // Second stage
  ime_ctr_cache_lookup #(
      .Cfg        (Cfg),
      .op_t       (op_t),
      .set_state_t(set_state_t)
  ) u_lookup (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lock_i          (lock_i),
      .drain_i         (drain_i),
      .valid_i         (s1_valid_q),
      .op_i            (s1_q),
      .tag_rdata_i     (tag_rdata),
      .last_tag_valid_i(last_tag_valid),
      .last_tag_set_i  (last_tag_set),
      .last_tag_i      (last_tag),
      .fill_commit_i   (s2_fill_commit),
      .fill_set_i      (s2_q.set),
      .fill_tags_i     (s2_fill_tags),
      .touch_i         (s2_touch),
      .touch_set_i     (s2_q.set),
      .touch_way_i     (s2_q.way),
      .pin_ways_i      (pin_ways),
      .protect_ways_i  (protect_ways),
      .mshr_hit_i      (mshr_hit),
      .mshr_hit_idx_i  (mshr_hit_idx),
      .tags_o          (s1_tags),
      .act_o           (s1_act),
      .hit_way_o       (s1_hit_way),
      .victim_o        (s1_victim),
      .data_re_o       (data_re),
      .data_raddr_o    (data_raddr)
  );

  assign mshr_alloc = (s1_act == ActAllocate);

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q       <= '0;
      s2_valid_q <= 1'b0;
      s2_q       <= '0;
      s2_act_q   <= ActNone;
      s2_tags_q  <= '0;
    end else begin
      s1_valid_q <= s0_take;
      if (s0_take) s1_q <= s0_op;
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_q      <= s1_q;
        s2_act_q  <= s1_act;
        s2_tags_q <= s1_tags;
        unique case (s1_act)
          ActHit:      s2_q.way <= s1_hit_way;
          ActFill:     s2_q.way <= s1_victim;
          ActAppend:   s2_q.mshr <= mshr_hit_idx;
          ActAllocate: s2_q.mshr <= mshr_alloc_idx;
          default:     ;
        endcase
      end
    end
  end

  // Third stage
  ime_ctr_cache_update #(
      .Cfg              (Cfg),
      .op_t             (op_t),
      .way_state_t      (way_state_t),
      .set_state_t      (set_state_t),
      .PersistCountWidth(PersistCountWidth)
  ) u_update (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_o            (init),
      .drain_i           (drain_i),
      .valid_i           (s2_valid_q),
      .op_i              (s2_q),
      .act_i             (s2_act_q),
      .tags_i            (s2_tags_q),
      .data_rdata_i      (data_rdata),
      .n_i               (n_use),
      .fill_data_i       (mshr_data),
      .tag_we_o          (tag_we),
      .tag_waddr_o       (tag_waddr),
      .tag_wdata_o       (tag_wdata),
      .data_we_o         (data_we),
      .data_waddr_o      (data_waddr),
      .data_wdata_o      (data_wdata),
      .last_tag_valid_o  (last_tag_valid),
      .last_tag_set_o    (last_tag_set),
      .last_tag_o        (last_tag),
      .fill_commit_o     (s2_fill_commit),
      .fill_tags_o       (s2_fill_tags),
      .touch_o           (s2_touch),
      .out_push_o        (out_push),
      .out_o             (out_in),
      .meta_push_o       (meta_push),
      .meta_o            (meta_in),
      .increment_o       (s2_increment),
      .new_block_o       (s2_new_block),
      .chain_start_o     (chain_start),
      .chain_start_op_o  (chain_start_op),
      .wait_append_o     (wait_append),
      .wait_append_list_o(wait_append_list),
      .overflow_valid_o  (overflow_valid_o),
      .overflow_block_o  (overflow_block_o),
      .overflow_major_o  (overflow_major_o),
      .overflow_ready_i  (overflow_ready_i)
  );

  // ---------------------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------------------

  ime_fifo #(
      .T    (line_ctr_t),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (out_push),
      .in_ready_o (out_in_ready),
      .in_data_i  (out_in),
      .out_valid_o(ctr_valid_o),
      .out_ready_i(ctr_ready_i),
      .out_data_o (ctr_o),
      .count_o    (out_count)
  );

  ime_fifo #(
      .T    (meta_req_t),
      .Depth(MetaDepth)
  ) u_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (meta_push),
      .in_ready_o (meta_in_ready),
      .in_data_i  (meta_in),
      .out_valid_o(meta_valid_o),
      .out_ready_i(meta_ready_i),
      .out_data_o (meta_req_o),
      .count_o    (meta_count)
  );

  // ---------------------------------------------------------------------------------------
  // Hashes of incremented and fetched blocks
  // ---------------------------------------------------------------------------------------

  ime_ctr_cache_hash #(
      .SlotIdxWidth(SlotIdxWidth),
      .MshrIdxWidth(MshrIdxWidth),
      .Mshrs       (Mshrs),
      .JobDepth    (HashDepth)
  ) u_hash (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .upd_push_i       (s2_increment),
      .upd_slot_i       (next_seq[SlotIdxWidth-1:0]),
      .upd_block_i      (s2_q.block),
      .upd_data_i       (s2_new_block),
      .upd_count_o      (hash_count),
      .veri_valid_i     (mshr_hash_valid),
      .veri_idx_i       (mshr_hash_idx),
      .veri_block_i     (mshr_hash_block),
      .veri_data_i      (mshr_hash_data),
      .veri_take_o      (mshr_hash_take),
      .hash_valid_o     (hash_valid_o),
      .hash_req_o       (hash_req_o),
      .hash_ready_i     (hash_ready_i),
      .hash_rsp_valid_i (hash_rsp_valid_i),
      .hash_rsp_i       (hash_rsp_i),
      .upd_done_o       (chain_hash_valid),
      .upd_done_slot_o  (chain_hash_slot),
      .upd_done_entry_o (chain_hash_entry),
      .veri_done_o      (hash_veri_done),
      .veri_done_idx_o  (hash_veri_idx),
      .veri_done_seq_i  (mshr_done_seq),
      .veri_done_block_i(mshr_done_block),
      .check_valid_o    (check_valid_o),
      .check_o          (check_o),
      .check_ready_i    (check_ready_i),
      .idle_o           (hash_idle)
  );

  // ---------------------------------------------------------------------------------------
  // MSHRs
  // ---------------------------------------------------------------------------------------

  assign fetch_valid = meta_rsp_valid_i && !meta_rsp_i.write;

  ime_ctr_cache_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lock_i           (lock_i),
      .lookup_block_i   (s1_q.block),
      .lookup_hit_o     (mshr_hit),
      .lookup_idx_o     (mshr_hit_idx),
      .alloc_i          (mshr_alloc),
      .alloc_idx_o      (mshr_alloc_idx),
      .free_any_o       (mshr_free_any),
      .free_two_o       (mshr_free_two),
      .start_i          (s2_valid_q && s2_act_q == ActAllocate),
      .start_idx_i      (s2_q.mshr),
      .start_seq_i      (next_seq),
      .fetch_valid_i    (fetch_valid),
      .fetch_idx_i      (MshrIdxWidth'(meta_rsp_i.tag)),
      .fetch_data_i     (meta_rsp_i.data),
      .fetch_block_o    (fetch_block),
      .hash_valid_o     (mshr_hash_valid),
      .hash_idx_o       (mshr_hash_idx),
      .hash_block_o     (mshr_hash_block),
      .hash_data_o      (mshr_hash_data),
      .hash_take_i      (mshr_hash_take),
      .hash_done_i      (hash_veri_done),
      .hash_done_idx_i  (hash_veri_idx),
      .hash_done_seq_o  (mshr_done_seq),
      .hash_done_block_o(mshr_done_block),
      .release_valid_i  (release_valid_i),
      .release_i        (release_i),
      .fill_valid_o     (mshr_fill_valid),
      .fill_idx_o       (mshr_fill_idx),
      .fill_block_o     (mshr_fill_block),
      .fill_take_i      (take_fill),
      .data_idx_i       (s2_q.mshr),
      .data_o           (mshr_data),
      .fill_done_i      (s2_fill_commit),
      .fill_retry_i     (s2_valid_q && s2_act_q == ActFillRetry),
      .fill_result_idx_i(s2_q.mshr),
      .fill_set_i       (s2_q.set),
      .fill_way_i       (s2_q.way),
      .protect_set_i    (s1_q.set),
      .protect_ways_o   (protect_ways),
      .free_ok_i        (mshr_free_ok),
      .valid_o          (mshr_valid),
      .filled_o         (mshr_filled),
      .idle_o           (mshr_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Waiting lists and replays
  // ---------------------------------------------------------------------------------------

  ime_ctr_cache_wait #(
      .Entries(WaitEntries),
      .Lists  (Lists)
  ) u_wait (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .append_i      (wait_append),
      .append_list_i (wait_append_list),
      .append_req_i  ('{req: s2_q.req, pin: s2_q.pin}),
      .pop_i         (wait_pop),
      .pop_list_i    (wait_pop_list),
      .replay_valid_o(replay_valid),
      .replay_list_o (replay_list),
      .replay_req_o  (replay_req),
      .empty_o       (list_empty),
      .full_o        (wait_full)
  );

  ime_ctr_cache_replay #(
      .Mshrs      (Mshrs),
      .ReplayDepth(ReplayDepth)
  ) u_replay (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lock_i        (lock_i),
      .drain_i       (drain_i),
      .list_empty_i  (list_empty),
      .mshr_valid_i  (mshr_valid),
      .mshr_filled_i (mshr_filled),
      .mshr_free_ok_o(mshr_free_ok),
      .replay_room_i (replay_room),
      .pop_o         (wait_pop),
      .pop_list_o    (wait_pop_list),
      .join_i        (s1_valid_q && s1_q.kind == OpRequest && mshr_hit),
      .join_idx_i    (mshr_hit_idx),
      .append_i      (wait_append),
      .append_list_i (wait_append_list),
      .done_i        (s2_valid_q && s2_q.kind == OpRequest && s2_q.replay),
      .done_list_i   (s2_q.list)
  );

  // ---------------------------------------------------------------------------------------
  // Chains
  // ---------------------------------------------------------------------------------------

  ime_ctr_cache_chain #(
      .Cfg    (Cfg),
      .Slots  (ChainSlots),
      .NumEnds(NumEnds)
  ) u_chain (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (chain_start),
      .start_op_i   (chain_start_op),
      .start_block_i(s2_q.block),
      .start_miss_i (s2_q.miss_credit),
      .start_pin_i  (s2_q.pin),
      .start_set_i  (s2_q.set),
      .start_way_i  (s2_q.way),
      .next_seq_o   (next_seq),
      .room_o       (chain_room),
      .hash_valid_i (chain_hash_valid),
      .hash_slot_i  (chain_hash_slot),
      .hash_entry_i (chain_hash_entry),
      .chain_valid_o(chain_valid_o),
      .chain_o      (chain_o),
      .chain_pins_o (chain_pins_o),
      .chain_ready_i(chain_ready_i),
      .end_valid_i  (end_valid_i),
      .end_i        (end_i),
      .upd_used_o   (upd_used),
      .miss_used_o  (miss_used),
      .pin_set_i    (s1_q.set),
      .pin_ways_o   (pin_ways),
      .live_o       (chains_live_o),
      .idle_o       (chain_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Stop-loss interval and sweeps over every line
  // ---------------------------------------------------------------------------------------

  ime_ctr_cache_sweep #(
      .Lines(Lines),
      .Ways (Ways)
  ) u_sweep (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (init),
      .stop_loss_i (ctl_i.stop_loss),
      .flush_i     (flush_i),
      .take_i      (take_sweep),
      .in_flight_i ((s1_valid_q && s1_q.kind == OpSweep) || (s2_valid_q && s2_q.kind == OpSweep)),
      .n_o         (n_use),
      .bound_o     (stop_loss_bound_o),
      .want_o      (sweep_want),
      .turn_o      (sweep_turn),
      .set_o       (sweep_set),
      .way_o       (sweep_way),
      .active_o    (sweep_active),
      .flush_done_o(flush_done_o)
  );

  // ---------------------------------------------------------------------------------------
  // Faults and status
  // ---------------------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_o <= 1'b0;
      fault_o       <= '0;
    end else begin
      fault_valid_o <= meta_rsp_valid_i && meta_rsp_i.error;
      fault_o.kind <= FaultCounter;
      fault_o.level <= '0;
      fault_o.index <= meta_rsp_i.write ? LineIdxWidth'(meta_rsp_i.data[BlockIdxWidth-1:0]) :
                                          LineIdxWidth'(fetch_block);
    end
  end

  assign idle_o = !init && !s1_valid_q && !s2_valid_q && issue_idle && !replay_valid &&
                  (list_empty == '1) && mshr_idle && chain_idle && hash_idle && !meta_valid_o &&
                  !ctr_valid_o && !sweep_active;

`ifndef SYNTHESIS
  // Reservations keep every queue from overflowing
  out_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_in_ready)
  else $error("counter answer queue overflow");

  meta_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meta_push |-> meta_in_ready)
  else $error("metadata request queue overflow");

  wait_never_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_append |-> !wait_full)
  else $error("more waiting requests than line slots");

  counter_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ctr_valid_o && !ctr_ready_i |=> ctr_valid_o && $stable(
      ctr_o
  ))
  else $error("counter answer changed before it was taken");

  meta_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   meta_valid_o && !meta_ready_i |=> meta_valid_o && $stable(
      meta_req_o
  ))
  else $error("metadata request changed before it was taken");

  // Credits in use never exceed the configuration, with the ones reserved in the pipeline
  credits_with_reservations :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(upd_used) + 32'(inflight_credit) <= Cfg.upd_credits)
  else $error("update credits overcommitted");

  idle_means_no_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !chains_live_o)
  else $error("idle while a chain is live");

  allocate_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_alloc |-> mshr_free_any)
  else $error("allocation without a free MSHR");
`endif

endmodule
