// ime_ctr_cache_pipe at the formal size with the entry, MSHRs, hash loader and memory
// replaced by free inputs. An operation enters only while no older one that changes its
// set is in the stages, as the entry admits it. Requests use lines 0 and 1 of pages 0 to 3,
// and fetched blocks carry a free major bit and two free 3-bit minors.

module fv_minor_pipe
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    localparam ime_cfg_t Cfg = CfgFormal,
    localparam int unsigned Stages = 4,
    localparam int unsigned HashDepth = Stages + 2,
    localparam int unsigned Sets = Cfg.ctr_lines / Cfg.ctr_ways,
    localparam int unsigned Ways = Cfg.ctr_ways,
    localparam int unsigned Lines = Cfg.ctr_lines,
    localparam int unsigned Mshrs = Cfg.ctr_mshrs,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned SetIdxWidth = (Sets > 1) ? SetBits : 1,
    localparam int unsigned WayIdxWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned LineAddrWidth = $clog2(Lines),
    localparam int unsigned LineTagWidth = BlockIdxWidth - SetBits,
    localparam int unsigned PersistCountWidth = 3,
    localparam int unsigned MshrIdxWidth = (Mshrs > 1) ? $clog2(Mshrs) : 1,
    localparam int unsigned ListIdxWidth = $clog2(Mshrs + 1),
    localparam int unsigned CreditWidth = $clog2(Cfg.upd_credits + 1)
) (
    input logic clk_i,
    input logic lock_i,
    input logic drain_i,
    input logic writes_open_i,
    input logic take_fill_i,
    input logic take_request_i,
    input logic take_sweep_i,
    input logic take_commit_i,
    input line_op_e req_op_i,
    input logic [1:0] req_block_i,
    input logic req_offset_i,
    input logic [SlotWidth-1:0] req_slot_i,
    input logic fetch_major_i,
    input logic [1:0][2:0] fetch_minor_i,
    input logic take_replay_i,
    input logic [ListIdxWidth-1:0] take_list_i,
    input logic take_credit_i,
    input logic take_miss_credit_i,
    input logic take_pin_i,
    input logic [MshrIdxWidth-1:0] fill_idx_i,
    input logic [BlockIdxWidth-1:0] fill_block_i,
    input logic [BlockIdxWidth-1:0] commit_block_i,
    input logic [SetIdxWidth-1:0] sweep_set_i,
    input logic [WayIdxWidth-1:0] sweep_way_i,
    input logic [$clog2(HashDepth+1)-1:0] hash_count_i,
    input logic [CreditWidth-1:0] upd_used_i,
    input logic [CreditWidth-1:0] miss_used_i,
    input logic [$clog2(Mshrs+1)-1:0] mshr_free_count_i,
    input logic chain_room_i,
    input logic [Ways-1:0] pin_ways_i,
    input logic [Ways-1:0] protect_ways_i,
    input logic mshr_hit_i,
    input logic [MshrIdxWidth-1:0] mshr_hit_idx_i,
    input logic [MshrIdxWidth-1:0] mshr_alloc_idx_i,
    input logic [3:0] n_i,
    input logic hash_want_i,
    input logic [LineAddrWidth-1:0] hash_row_i,
    input logic fetch_we_i,
    input logic [MshrIdxWidth-1:0] fetch_waddr_i,
    input logic veri_want_i,
    input logic [MshrIdxWidth-1:0] veri_idx_i,
    input logic meta_ready_i,
    input logic ctr_ready_i,
    input logic overflow_ready_i,
    input logic reenc_done_valid_i,
    input logic reenc_done_ok_i
);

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

  typedef struct packed {
    logic                     write;
    logic [MemTagWidth-1:0]   tag;
    logic [BlockIdxWidth-1:0] index;
    logic [LineAddrWidth-1:0] row;
  } desc_t;

  logic rst_ni;

  ime_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  line_req_t take_req;
  ctr_block_t fetched;
  logic [LineWidth-1:0] fetch_wdata;

  always_comb begin
    take_req = '0;
    take_req.op = req_op_i;
    take_req.slot = req_slot_i;
    take_req.line = {
      (LineIdxWidth - PageOffsetWidth - 2)'(0), req_block_i, (PageOffsetWidth - 1)'(0), req_offset_i
    };
    fetched = '0;
    fetched.major = MajorWidth'(fetch_major_i);
    fetched.minor[0] = MaxMinorWidth'(fetch_minor_i[0]);
    fetched.minor[1] = MaxMinorWidth'(fetch_minor_i[1]);
    fetch_wdata = LineWidth'(fetched);
  end

  logic [Stages-1:0]                  busy_valid;
  logic [Stages-1:0][SetIdxWidth-1:0] busy_set;

  ime_ctr_cache_pipe #(
      .Cfg              (Cfg),
      .op_t             (op_t),
      .way_state_t      (way_state_t),
      .desc_t           (desc_t),
      .Stages           (Stages),
      .OutDepth         (Stages + 2),
      .MetaDepth        (Stages + 2),
      .HashDepth        (HashDepth),
      .PersistCountWidth(PersistCountWidth)
  ) u_pipe (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .lock_i              (lock_i),
      .drain_i             (drain_i),
      .writes_open_i       (writes_open_i),
      .init_o              (),
      .take_fill_i         (take_fill_i),
      .take_commit_i       (take_commit_i),
      .take_request_i      (take_request_i),
      .take_sweep_i        (take_sweep_i),
      .take_req_i          (take_req),
      .take_replay_i       (take_replay_i),
      .take_list_i         (take_list_i),
      .take_credit_i       (take_credit_i),
      .take_miss_credit_i  (take_miss_credit_i),
      .take_pin_i          (take_pin_i),
      .fill_idx_i          (fill_idx_i),
      .fill_block_i        (fill_block_i),
      .commit_block_i      (commit_block_i),
      .sweep_set_i         (sweep_set_i),
      .sweep_way_i         (sweep_way_i),
      .hash_count_i        (hash_count_i),
      .upd_used_i          (upd_used_i),
      .miss_used_i         (miss_used_i),
      .mshr_free_count_i   (mshr_free_count_i),
      .chain_room_i        (chain_room_i),
      .room_req_o          (),
      .room_meta_o         (),
      .room_hash_o         (),
      .room_upd_o          (),
      .room_miss_o         (),
      .room_write_o        (),
      .room_mshr_o         (),
      .inflight_credit_o   (),
      .stage_valid_o       (stage_valid),
      .stage_op_o          (stage_op),
      .busy_valid_o        (busy_valid),
      .busy_set_o          (busy_set),
      .s2_act_o            (),
      .s3_act_o            (),
      .s4_act_o            (s4_act),
      .pin_ways_i          (pin_ways_i),
      .protect_ways_i      (protect_ways_i),
      .mshr_hit_i          (mshr_hit_i),
      .mshr_hit_idx_i      (mshr_hit_idx_i),
      .mshr_alloc_idx_i    (mshr_alloc_idx_i),
      .n_i                 (n_i),
      .hash_want_i         (hash_want_i),
      .hash_row_i          (hash_row_i),
      .hash_grant_o        (),
      .side_starved_o      (),
      .data_rdata_o        (data_rdata),
      .fetch_we_i          (fetch_we_i),
      .fetch_waddr_i       (fetch_waddr_i),
      .fetch_wdata_i       (fetch_wdata),
      .veri_want_i         (veri_want_i),
      .veri_idx_i          (veri_idx_i),
      .veri_grant_o        (),
      .fetch_rdata_o       (),
      .increment_o         (),
      .fill_done_o         (),
      .fill_retry_o        (),
      .row_o               (),
      .chain_start_o       (),
      .chain_start_op_o    (),
      .wait_append_o       (),
      .wait_append_list_o  (),
      .fill_room_o         (),
      .sweep_in_flight_o   (),
      .meta_valid_o        (),
      .meta_req_o          (),
      .meta_ready_i        (meta_ready_i),
      .meta_idle_o         (),
      .ctr_valid_o         (),
      .ctr_o               (),
      .ctr_ready_i         (ctr_ready_i),
      .write_answer_valid_o(),
      .write_answer_slot_o (),
      .ovf_offer_o         (),
      .overflow_valid_o    (),
      .overflow_block_o    (),
      .overflow_major_o    (),
      .overflow_ctr_o      (),
      .overflow_ready_i    (overflow_ready_i),
      .reenc_done_valid_i  (reenc_done_valid_i),
      .reenc_done_ready_o  (),
      .reenc_done_ok_i     (reenc_done_ok_i),
      .commit_valid_o      (),
      .commit_block_o      (),
      .hold_valid_o        ()
  );

  // Admission as the entry does it
  always_comb begin
    if (rst_ni) begin
      assume (req_op_i != line_op_e'(2'd3));
      assume (!(take_fill_i || take_commit_i || take_request_i || take_sweep_i) ||
              busy_valid == '0);
    end
  end

endmodule
