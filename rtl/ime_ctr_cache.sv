// Counter cache, level 0 of the integrity tree

// A pipeline of an entry and four stages looks up counter blocks in a set-associative cache.
// It admits an operation, reads the tag set, compares it and picks a way, reads the data row,
// and then increments a minor, answers, persists and starts chains. Every store pin is driven from a
// register. Every operation reserves its room in the output queues before it enters, so the
// pipeline never stalls, and an operation waits at the entry while an older one changes its
// set. A miss takes an MSHR and starts a VERI chain, and its requests replay once the
// verified block has been copied in from the fetch store.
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
    // A verifier fault not yet in the fault log
    input  logic                           fault_pending_i,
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
    output ctr_block_t                     overflow_ctr_o,
    input  logic                           overflow_ready_i,
    // Re-encryption finished, ok when the page's new block may be committed
    input  logic                           reenc_done_valid_i,
    output logic                           reenc_done_ready_o,
    input  logic                           reenc_done_ok_i,
    // Write answers, which end a write's wait for its increment
    output logic                           write_answer_valid_o,
    output logic       [    SlotWidth-1:0] write_answer_slot_o,
    // Stop-loss bound for the record, and write-back of every dirty block
    output logic       [              3:0] stop_loss_bound_o,
    input  logic                           flush_i,
    output logic                           flush_done_o,
    // Status
    output logic                           chains_live_o,
    output logic                           chain_pending_o,
    output logic                           meta_idle_o,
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
  localparam int unsigned Stages = 4;
  localparam int unsigned ChainSlots = 1 << $clog2(Cfg.upd_credits + Cfg.ctr_mshrs + Stages + 1);
  localparam int unsigned SlotIdxWidth = $clog2(ChainSlots);
  localparam int unsigned CreditWidth = $clog2(Cfg.upd_credits + 1);
  localparam int unsigned OutDepth = Stages + 2;
  localparam int unsigned MetaDepth = Stages + 2;
  localparam int unsigned HashDepth = Stages + 2;
  localparam int unsigned GateDepth = 4;
  localparam int unsigned ReplayDepth = 4;
  localparam int unsigned EndCountWidth = $clog2(NumEnds + 1);

  // Drain cost in AES passes. A CMAC job is five passes and a write's line five blocks. An
  // UPD chain is charged a hash at every level and the counter block, and the passes of the
  // write that holds its increment, because that line is encrypted while the chain runs. A
  // level-1 miss adds a check at every level up to the first cached one, at most the top,
  // and a counter fill its own check and the same climb.
  localparam int unsigned HashPasses = 5;
  localparam int unsigned LinePasses = 5;
  localparam int unsigned ChainCost = HashPasses * (Cfg.tree_levels + 1) + LinePasses;
  localparam int unsigned MissCost = HashPasses * Cfg.tree_levels;
  localparam int unsigned FillCost = HashPasses * (Cfg.tree_levels + 1);
  localparam int unsigned CostLimit = Cfg.drain_cost_limit;
  localparam int unsigned CostWidth = $clog2(CostLimit + 1);

  // Reservation of the operation admitted in a cycle, by case
  localparam int unsigned CostCases = 6;
  localparam int unsigned CostCaseWidth = $clog2(CostCases);
  localparam int unsigned CaseNone = 0;
  localparam int unsigned CaseCommit = 1;
  localparam int unsigned CaseRequest = 2;
  localparam int unsigned CaseRequestChain = 3;
  localparam int unsigned CaseRequestMiss = 4;
  localparam int unsigned CaseRequestBoth = 5;
  localparam int unsigned CaseCost[CostCases] = '{
      0,
      ChainCost + MissCost,
      FillCost,
      FillCost + ChainCost,
      FillCost + MissCost,
      FillCost + ChainCost + MissCost
  };

  if (CostLimit < ChainCost + MissCost) begin : g_cost_check
    $error("ime_ctr_cache drain cost limit below one write that misses level 1");
  end

  typedef struct packed {
    logic                         valid;
    logic [LineTagWidth-1:0]      tag;
    logic [PersistCountWidth-1:0] count;
  } way_state_t;

  typedef struct packed {
    op_kind_e                kind;
    line_req_t               req;
    logic                    replay;
    logic [ListIdxWidth-1:0] list;
    logic                    credit;
    logic                    miss_credit;
    logic                    pin;
    logic [MshrIdxWidth-1:0] mshr;
    logic [SetIdxWidth-1:0]  set;
    logic [WayIdxWidth-1:0]  way;
  } op_t;

  // A queued metadata request, a write names the data row it is read from
  typedef struct packed {
    logic                     write;
    logic [MemTagWidth-1:0]   tag;
    logic [BlockIdxWidth-1:0] index;
    logic [LineAddrWidth-1:0] row;
  } desc_t;

  // These take whole indices and use part of them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BlockIdxWidth-1:0] block_of(logic [LineIdxWidth-1:0] line);
    return line[LineIdxWidth-1:PageOffsetWidth];
  endfunction

  function automatic logic [SetIdxWidth-1:0] set_of(logic [BlockIdxWidth-1:0] block);
    return (Sets > 1) ? SetIdxWidth'(block) : '0;
  endfunction

  function automatic logic [SetIdxWidth-1:0] set_of_row(logic [LineAddrWidth-1:0] row);
    return (Sets > 1) ? SetIdxWidth'(row >> WayIdxWidth) : '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Only the stop-loss interval is used here
  logic unused_ctl;
  assign unused_ctl = ^{ctl_i.region_log2, ctl_i.meta_base, ctl_i.idle_cycles};

  // Pipeline: entry, tag read, compare, data read, update
  logic init;
  logic [Stages-1:0] stage_valid;
  // Whole operations, each user takes its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  op_t [Stages-1:0] stage_op;
  op_t s2_q;
  op_t s3_q;
  op_t s4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  action_e s2_act;
  action_e s3_act;
  action_e s4_act;
  logic [Stages-1:0] busy_valid;
  logic [Stages-1:0][SetIdxWidth-1:0] busy_set;
  logic [CreditWidth-1:0] inflight_credit;

  // Stores
  logic hash_want;
  logic [LineAddrWidth-1:0] hash_row;
  logic hash_grant;
  logic side_starved;
  logic [LineWidth-1:0] data_rdata;
  logic veri_want;
  logic [MshrIdxWidth-1:0] veri_want_idx;
  logic veri_grant;
  logic [LineWidth-1:0] fetch_rdata;

  // Queues toward other units
  logic [$clog2(HashDepth+1)-1:0] hash_count;
  logic sweep_in_flight;
  logic fill_room;
  logic meta_idle;

  // Admission
  logic room_meta;
  // Also watched by the performance bench
  /* verilator lint_off UNUSEDSIGNAL */
  logic room_hash;
  logic room_upd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic room_miss;
  logic room_req;
  logic room_write;
  logic room_mshr;
  logic take_fill;
  logic take_commit;
  logic commit_valid;
  logic [BlockIdxWidth-1:0] commit_block;
  logic hold_valid;
  logic take_sweep;
  logic ovf_offer;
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
  logic replay_valid;
  logic [ListIdxWidth-1:0] replay_list;
  wait_req_t replay_req;

  // MSHRs
  logic mshr_hit;
  logic [MshrIdxWidth-1:0] mshr_hit_idx;
  logic mshr_alloc;
  logic [MshrIdxWidth-1:0] mshr_alloc_idx;
  logic [$clog2(Mshrs+1)-1:0] mshr_free_count;
  logic mshr_hash_valid;
  logic [MshrIdxWidth-1:0] mshr_hash_idx;
  logic [BlockIdxWidth-1:0] mshr_hash_block;
  logic mshr_hash_take;
  logic [MshrIdxWidth-1:0] check_idx;
  logic [SeqWidth-1:0] check_seq;
  logic [BlockIdxWidth-1:0] check_block;
  logic mshr_fill_valid;
  logic [MshrIdxWidth-1:0] mshr_fill_idx;
  logic [BlockIdxWidth-1:0] mshr_fill_block;
  logic [Ways-1:0] protect_ways;
  logic miss_idle;
  logic fetch_valid;
  logic [BlockIdxWidth-1:0] fetch_block;

  // Hashes
  logic hash_veri_done;
  logic [MshrIdxWidth-1:0] hash_veri_idx;
  logic hash_idle;
  logic [HashDepth-1:0] job_valid;
  logic [HashDepth-1:0][LineAddrWidth-1:0] job_row;
  logic [HashDepth-1:0][SetIdxWidth-1:0] job_set;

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
  logic [EndCountWidth-1:0] upd_ends;
  logic [EndCountWidth-1:0] miss_ends;
  logic [Ways-1:0] pin_ways;
  logic chain_idle;

  // Drain cost
  logic [CostWidth-1:0] cost_q;
  logic [31:0] cost_held;
  logic [31:0] cost_add;
  logic [CostWidth-1:0] cost_return;
  logic [CostWidth-1:0] cost_return_q;
  int cost_base;
  logic [CostCases-1:0] next_room_chain;
  logic [CostCases-1:0] next_room_miss;
  logic [CostCases-1:0] next_room_fill;
  logic [CostCaseWidth-1:0] cost_case;
  logic closed;
  logic cost_room_chain_q;
  logic cost_room_miss_q;
  logic cost_room_fill_q;
  logic cost_room_chain;
  logic cost_room_miss;
  logic cost_room_fill;

  // Stop-loss and sweeps
  logic [3:0] n_use;
  logic sweep_want;
  logic sweep_turn;
  logic [SetIdxWidth-1:0] sweep_set;
  logic [WayIdxWidth-1:0] sweep_way;
  logic sweep_active;

  // Fourth stage
  logic s4_increment;
  logic fill_done;
  logic fill_retry;
  logic [LineAddrWidth-1:0] s4_row;

  // ---------------------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------------------

  always_comb begin
    for (int j = 0; j < HashDepth; j++) job_set[j] = set_of_row(job_row[j]);
  end

  ime_ctr_cache_issue #(
      .ListIdxWidth(ListIdxWidth),
      .ReplayDepth (ReplayDepth),
      .GateDepth   (GateDepth),
      .Sets        (Sets),
      .SetIdxWidth (SetIdxWidth),
      .Busy        (Stages),
      .Jobs        (HashDepth)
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
      .room_mshr_i       (room_mshr && cost_room_fill),
      .room_write_i      (room_write && cost_room_chain),
      .room_miss_i       (room_miss && cost_room_miss),
      .fill_valid_i      (mshr_fill_valid),
      .commit_valid_i    (commit_valid),
      .sweep_want_i      (sweep_want && !closed),
      .sweep_turn_i      (sweep_turn),
      .busy_valid_i      (busy_valid),
      .busy_set_i        (busy_set),
      .job_valid_i       (job_valid),
      .job_set_i         (job_set),
      .fill_set_i        (set_of(mshr_fill_block)),
      .commit_set_i      (set_of(commit_block)),
      .sweep_set_i       (sweep_set),
      .fill_room_i       (fill_room),
      .bubble_i          (side_starved),
      .take_fill_o       (take_fill),
      .take_commit_o     (take_commit),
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

  // ---------------------------------------------------------------------------------------
  // Pipeline and stores
  // ---------------------------------------------------------------------------------------

  ime_ctr_cache_pipe #(
      .Cfg              (Cfg),
      .op_t             (op_t),
      .way_state_t      (way_state_t),
      .desc_t           (desc_t),
      .Stages           (Stages),
      .OutDepth         (OutDepth),
      .MetaDepth        (MetaDepth),
      .HashDepth        (HashDepth),
      .PersistCountWidth(PersistCountWidth)
  ) u_pipe (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lock_i              (lock_i),
      .drain_i             (drain_i),
      .writes_open_i       (writes_open_i),
      .init_o              (init),
      .take_fill_i         (take_fill),
      .take_commit_i       (take_commit),
      .take_request_i      (take_request),
      .take_sweep_i        (take_sweep),
      .take_req_i          (take_req),
      .take_replay_i       (take_replay),
      .take_list_i         (take_list),
      .take_credit_i       (take_credit),
      .take_miss_credit_i  (take_miss_credit),
      .take_pin_i          (take_pin),
      .fill_idx_i          (mshr_fill_idx),
      .fill_block_i        (mshr_fill_block),
      .commit_block_i      (commit_block),
      .sweep_set_i         (sweep_set),
      .sweep_way_i         (sweep_way),
      .hash_count_i        (hash_count),
      .upd_used_i          (upd_used),
      .miss_used_i         (miss_used),
      .mshr_free_count_i   (mshr_free_count),
      .chain_room_i        (chain_room),
      .room_req_o          (room_req),
      .room_meta_o         (room_meta),
      .room_hash_o         (room_hash),
      .room_upd_o          (room_upd),
      .room_miss_o         (room_miss),
      .room_write_o        (room_write),
      .room_mshr_o         (room_mshr),
      .inflight_credit_o   (inflight_credit),
      .stage_valid_o       (stage_valid),
      .stage_op_o          (stage_op),
      .busy_valid_o        (busy_valid),
      .busy_set_o          (busy_set),
      .s2_act_o            (s2_act),
      .s3_act_o            (s3_act),
      .s4_act_o            (s4_act),
      .pin_ways_i          (pin_ways),
      .protect_ways_i      (protect_ways),
      .mshr_hit_i          (mshr_hit),
      .mshr_hit_idx_i      (mshr_hit_idx),
      .mshr_alloc_idx_i    (mshr_alloc_idx),
      .n_i                 (n_use),
      .hash_want_i         (hash_want),
      .hash_row_i          (hash_row),
      .hash_grant_o        (hash_grant),
      .side_starved_o      (side_starved),
      .data_rdata_o        (data_rdata),
      .fetch_we_i          (fetch_valid),
      .fetch_waddr_i       (MshrIdxWidth'(meta_rsp_i.tag)),
      .fetch_wdata_i       (meta_rsp_i.data),
      .veri_want_i         (veri_want),
      .veri_idx_i          (veri_want_idx),
      .veri_grant_o        (veri_grant),
      .fetch_rdata_o       (fetch_rdata),
      .fill_room_o         (fill_room),
      .sweep_in_flight_o   (sweep_in_flight),
      .meta_valid_o        (meta_valid_o),
      .meta_req_o          (meta_req_o),
      .meta_ready_i        (meta_ready_i),
      .meta_idle_o         (meta_idle),
      .increment_o         (s4_increment),
      .fill_done_o         (fill_done),
      .fill_retry_o        (fill_retry),
      .row_o               (s4_row),
      .chain_start_o       (chain_start),
      .chain_start_op_o    (chain_start_op),
      .wait_append_o       (wait_append),
      .wait_append_list_o  (wait_append_list),
      .ctr_valid_o         (ctr_valid_o),
      .ctr_o               (ctr_o),
      .ctr_ready_i         (ctr_ready_i),
      .write_answer_valid_o(write_answer_valid_o),
      .write_answer_slot_o (write_answer_slot_o),
      .ovf_offer_o         (ovf_offer),
      .overflow_valid_o    (overflow_valid_o),
      .overflow_block_o    (overflow_block_o),
      .overflow_major_o    (overflow_major_o),
      .overflow_ctr_o      (overflow_ctr_o),
      .overflow_ready_i    (overflow_ready_i),
      .reenc_done_valid_i  (reenc_done_valid_i),
      .reenc_done_ready_o  (reenc_done_ready_o),
      .reenc_done_ok_i     (reenc_done_ok_i),
      .commit_valid_o      (commit_valid),
      .commit_block_o      (commit_block),
      .hold_valid_o        (hold_valid)
  );

  assign s2_q       = stage_op[1];
  assign s3_q       = stage_op[2];
  assign s4_q       = stage_op[3];
  assign mshr_alloc = (s2_act == ActAllocate);

  // ---------------------------------------------------------------------------------------
  // Hashes of incremented and fetched blocks
  // ---------------------------------------------------------------------------------------

  ime_ctr_cache_hash #(
      .SlotIdxWidth (SlotIdxWidth),
      .MshrIdxWidth (MshrIdxWidth),
      .Mshrs        (Mshrs),
      .JobDepth     (HashDepth),
      .LineAddrWidth(LineAddrWidth)
  ) u_hash (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .upd_push_i      (s4_increment),
      .upd_slot_i      (next_seq[SlotIdxWidth-1:0]),
      .upd_block_i     (block_of(s4_q.req.line)),
      .upd_row_i       (s4_row),
      .upd_count_o     (hash_count),
      .job_valid_o     (job_valid),
      .job_row_o       (job_row),
      .veri_valid_i    (mshr_hash_valid),
      .veri_idx_i      (mshr_hash_idx),
      .veri_block_i    (mshr_hash_block),
      .veri_take_o     (mshr_hash_take),
      .data_want_o     (hash_want),
      .data_row_o      (hash_row),
      .data_grant_i    (hash_grant),
      .data_rdata_i    (data_rdata),
      .fetch_want_o    (veri_want),
      .fetch_idx_o     (veri_want_idx),
      .fetch_grant_i   (veri_grant),
      .fetch_rdata_i   (fetch_rdata),
      .hash_valid_o    (hash_valid_o),
      .hash_req_o      (hash_req_o),
      .hash_ready_i    (hash_ready_i),
      .hash_rsp_valid_i(hash_rsp_valid_i),
      .hash_rsp_i      (hash_rsp_i),
      .upd_done_o      (chain_hash_valid),
      .upd_done_slot_o (chain_hash_slot),
      .upd_done_entry_o(chain_hash_entry),
      .veri_done_o     (hash_veri_done),
      .veri_done_idx_o (hash_veri_idx),
      .check_idx_o     (check_idx),
      .check_seq_i     (check_seq),
      .check_block_i   (check_block),
      .check_valid_o   (check_valid_o),
      .check_o         (check_o),
      .check_ready_i   (check_ready_i),
      .idle_o          (hash_idle)
  );

  // ---------------------------------------------------------------------------------------
  // MSHRs, waiting lists and replays
  // ---------------------------------------------------------------------------------------

  assign fetch_valid = meta_rsp_valid_i && !meta_rsp_i.write;

  ime_ctr_cache_miss #(
      .Cfg        (Cfg),
      .WaitEntries(WaitEntries),
      .ReplayDepth(ReplayDepth)
  ) u_miss (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lock_i(lock_i),
      .fault_pending_i(fault_pending_i),
      .drain_i(drain_i),
      .lookup_block_i(block_of(s2_q.req.line)),
      .lookup_hit_o(mshr_hit),
      .lookup_idx_o(mshr_hit_idx),
      .alloc_i(mshr_alloc),
      .alloc_idx_o(mshr_alloc_idx),
      .free_count_o(mshr_free_count),
      .start_i(stage_valid[3] && s4_act == ActAllocate),
      .start_idx_i(s4_q.mshr),
      .start_seq_i(next_seq),
      .fetch_valid_i(fetch_valid),
      .fetch_idx_i(MshrIdxWidth'(meta_rsp_i.tag)),
      .fetch_block_o(fetch_block),
      .hash_valid_o(mshr_hash_valid),
      .hash_idx_o(mshr_hash_idx),
      .hash_block_o(mshr_hash_block),
      .hash_take_i(mshr_hash_take),
      .hash_done_i(hash_veri_done),
      .hash_done_idx_i(hash_veri_idx),
      .check_idx_i(check_idx),
      .check_seq_o(check_seq),
      .check_block_o(check_block),
      .release_valid_i(release_valid_i),
      .release_i(release_i),
      .fill_valid_o(mshr_fill_valid),
      .fill_idx_o(mshr_fill_idx),
      .fill_block_o(mshr_fill_block),
      .fill_take_i(take_fill),
      .fill_done_i(fill_done),
      .fill_retry_i(fill_retry),
      .fill_result_idx_i(s4_q.mshr),
      .fill_set_i(s4_q.set),
      .fill_way_i(s4_q.way),
      .protect_set_i(s2_q.set),
      .protect_ways_o(protect_ways),
      .append_i(wait_append),
      .append_list_i(wait_append_list),
      .append_req_i('{req: s4_q.req, pin: s4_q.pin}),
      .overflow_pending_i(hold_valid),
      .replay_room_i(replay_room),
      .replay_valid_o(replay_valid),
      .replay_list_o(replay_list),
      .replay_req_o(replay_req),
      .join_i({
        stage_valid[2] && s3_act == ActAppend, stage_valid[1] && s2_q.kind == OpRequest && mshr_hit
      }),
      .join_idx_i({s3_q.mshr, mshr_hit_idx}),
      .done_i(stage_valid[3] && s4_q.kind == OpRequest && s4_q.replay),
      .done_list_i(s4_q.list),
      .idle_o(miss_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Chains
  // ---------------------------------------------------------------------------------------

  ime_ctr_cache_chain #(
      .Cfg    (Cfg),
      .Slots  (ChainSlots),
      .NumEnds(NumEnds),
      .Ahead  (Stages + 1)
  ) u_chain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (chain_start),
      .start_op_i     (chain_start_op),
      .start_block_i  (block_of(s4_q.req.line)),
      .start_miss_i   (s4_q.miss_credit),
      .start_pin_i    (s4_q.pin),
      .start_set_i    (s4_q.set),
      .start_way_i    (s4_q.way),
      .next_seq_o     (next_seq),
      .room_o         (chain_room),
      .hash_valid_i   (chain_hash_valid),
      .hash_slot_i    (chain_hash_slot),
      .hash_entry_i   (chain_hash_entry),
      .chain_valid_o  (chain_valid_o),
      .chain_o        (chain_o),
      .chain_pins_o   (chain_pins_o),
      .chain_ready_i  (chain_ready_i),
      .end_valid_i    (end_valid_i),
      .end_i          (end_i),
      .release_valid_i(release_valid_i),
      .release_i      (release_i),
      .upd_used_o     (upd_used),
      .miss_used_o    (miss_used),
      .upd_ends_o     (upd_ends),
      .miss_ends_o    (miss_ends),
      .pin_set_i      (s2_q.set),
      .pin_ways_o     (pin_ways),
      .live_o         (chains_live_o),
      .idle_o         (chain_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Drain cost
  // ---------------------------------------------------------------------------------------

  // Held cost with the reservations of the operations in the pipeline. A credited operation
  // may start an UPD chain and a request in the first two stages may allocate an MSHR.
  always_comb begin
    cost_held = 32'(cost_q);
    for (int i = 0; i < Stages; i++) begin
      if (stage_valid[i] && stage_op[i].credit) cost_held = cost_held + ChainCost;
      if (stage_valid[i] && stage_op[i].miss_credit) cost_held = cost_held + MissCost;
    end
    for (int i = 0; i < 2; i++) begin
      if (stage_valid[i] && stage_op[i].kind == OpRequest) cost_held = cost_held + FillCost;
    end
  end

  // A chain gives its cost back at its end, a fill once the verified block is in the cache.
  // The returns are registered and taken off a cycle later, to keep the end counts off the
  // counter's adder.
  always_comb begin
    cost_add = '0;
    if (chain_start && chain_start_op == ChainUpd) begin
      cost_add = cost_add + ChainCost + (s4_q.miss_credit ? MissCost : 0);
    end
    if (mshr_alloc) cost_add = cost_add + FillCost;
    cost_return = CostWidth'(32'(upd_ends) * ChainCost + 32'(miss_ends) * MissCost +
                             (fill_done ? FillCost : 0));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_q        <= '0;
      cost_return_q <= '0;
    end else begin
      cost_q        <= CostWidth'(32'(cost_q) + cost_add - 32'(cost_return_q));
      cost_return_q <= cost_return;
    end
  end

  // Room for the next cycle. The admission path is too long for the adder and compares, so
  // we register the room one cycle ahead. Next cycle's held cost is at most this cycle's
  // held cost plus the reservation of the operation admitted now, because a chain start or
  // an allocation only moves a reservation into the counter. Returns, and reservations
  // dropped without a chain or an allocation, are left out for one cycle. The admitted operation is only known late, so every case is
  // compared against a constant and the take signals select the result.
  assign cost_base = int'(cost_held);

  always_comb begin
    for (int k = 0; k < CostCases; k++) begin
      next_room_chain[k] = cost_base <= int'(CostLimit) - int'(CaseCost[k] + ChainCost);
      next_room_miss[k]  = cost_base <= int'(CostLimit) - int'(CaseCost[k] + ChainCost + MissCost);
      next_room_fill[k]  = cost_base <= int'(CostLimit) - int'(CaseCost[k] + FillCost);
    end
  end

  // Same priority as the first stage's operation
  always_comb begin
    cost_case = CostCaseWidth'(CaseNone);
    if (take_fill) begin
      cost_case = CostCaseWidth'(CaseNone);
    end else if (take_commit) begin
      cost_case = CostCaseWidth'(CaseCommit);
    end else if (take_request && take_credit && take_miss_credit) begin
      cost_case = CostCaseWidth'(CaseRequestBoth);
    end else if (take_request && take_credit) begin
      cost_case = CostCaseWidth'(CaseRequestChain);
    end else if (take_request && take_miss_credit) begin
      cost_case = CostCaseWidth'(CaseRequestMiss);
    end else if (take_request) begin
      cost_case = CostCaseWidth'(CaseRequest);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cost_room_chain_q <= 1'b1;
      cost_room_miss_q  <= 1'b1;
      cost_room_fill_q  <= 1'b1;
    end else begin
      cost_room_chain_q <= next_room_chain[cost_case];
      cost_room_miss_q  <= next_room_miss[cost_case];
      cost_room_fill_q  <= next_room_fill[cost_case];
    end
  end

  // Under lock or in a drain a write goes on at once to be refused, and no fill starts
  assign closed = lock_i || drain_i;
  assign cost_room_chain = cost_room_chain_q;
  assign cost_room_miss = cost_room_miss_q;
  assign cost_room_fill = closed || cost_room_fill_q;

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
      .stop_i      (closed),
      .take_i      (take_sweep),
      .in_flight_i (sweep_in_flight),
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
    end else begin
      fault_valid_o <= meta_rsp_valid_i && meta_rsp_i.error;
    end
  end

  always_ff @(posedge clk_i) begin
    fault_o.kind <= FaultCounter;
    fault_o.level <= '0;
    fault_o.index <= meta_rsp_i.write ? LineIdxWidth'(meta_rsp_i.data[BlockIdxWidth-1:0]) :
                                        LineIdxWidth'(fetch_block);
  end

  // No sweep step left to take or in the pipeline, and no metadata request queued or held.
  // This does not wait for chains, so it ends after a failed check as well.
  assign meta_idle_o = !sweep_active && !sweep_in_flight && meta_idle;

  // A page commit offered or a credited operation in the pipeline starts a chain within a few
  // cycles, while chains_live_o is still low. Under lock the increment flag stays low, so this
  // keeps the lock's record behind a page that completes there.
  assign chain_pending_o = commit_valid || (inflight_credit != '0);

  // A page still offered when a drain begins is never taken, because no page starts in a
  // drain, so the drain does not wait for it. Nor does it wait for a sweep, which stops in a
  // drain because caches are not written back there.
  assign idle_o = !init && (stage_valid == '0) && issue_idle &&
                  !(ovf_offer && !drain_i) && !commit_valid &&
                  miss_idle && chain_idle && hash_idle && meta_idle &&
                  !ctr_valid_o && !(sweep_active && !drain_i);

`ifndef SYNTHESIS
  // Credits in use never exceed the configuration, with the ones reserved in the pipeline
  credits_with_reservations :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(upd_used) + 32'(inflight_credit) <= Cfg.upd_credits)
  else $error("update credits overcommitted");

  // Drain cost never passes its limit and never gives back more than it holds
  cost_within_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(cost_q) <= CostLimit)
  else $error("drain cost over its limit");

  // The registered room is never wider than the room of the held cost
  cost_room_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (cost_room_chain_q -> cost_held + ChainCost <= CostLimit) &&
                   (cost_room_miss_q -> cost_held + ChainCost + MissCost <= CostLimit) &&
                   (cost_room_fill_q -> cost_held + FillCost <= CostLimit))
  else $error("drain cost room ahead of the held cost");

  cost_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(cost_q) + cost_add >= 32'(cost_return_q))
  else $error("drain cost returned more than was held");

  idle_means_no_chain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> !chains_live_o)
  else $error("idle while a chain is live");

  allocate_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_alloc |-> mshr_free_count != '0)
  else $error("allocation without a free MSHR");
`endif

endmodule
