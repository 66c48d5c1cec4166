// ime_ctr_cache_update at the formal size with every input free: the operation in the fourth
// stage, its decision, way state and data row, the fetch store, the drain and the
// re-encryption hand-off

module fv_minor_step
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    localparam ime_cfg_t Cfg = CfgFormal,
    localparam int unsigned Sets = Cfg.ctr_lines / Cfg.ctr_ways,
    localparam int unsigned Ways = Cfg.ctr_ways,
    localparam int unsigned Lines = Cfg.ctr_lines,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned SetIdxWidth = (Sets > 1) ? SetBits : 1,
    localparam int unsigned WayIdxWidth = (Ways > 1) ? $clog2(Ways) : 1,
    localparam int unsigned LineAddrWidth = $clog2(Lines),
    localparam int unsigned LineTagWidth = BlockIdxWidth - SetBits,
    localparam int unsigned PersistCountWidth = 3,
    localparam int unsigned MshrIdxWidth = (Cfg.ctr_mshrs > 1) ? $clog2(Cfg.ctr_mshrs) : 1,
    localparam int unsigned ListIdxWidth = $clog2(Cfg.ctr_mshrs + 1)
) (
    input logic                              clk_i,
    input logic                              drain_i,
    input logic                              valid_i,
    input op_kind_e                          kind_i,
    input line_req_t                         req_i,
    input logic                              credit_i,
    input logic      [     MshrIdxWidth-1:0] mshr_i,
    input logic      [      WayIdxWidth-1:0] way_i,
    input action_e                           act_i,
    input logic                              state_valid_i,
    input logic      [     LineTagWidth-1:0] state_tag_i,
    input logic      [PersistCountWidth-1:0] state_count_i,
    input logic      [        LineWidth-1:0] data_rdata_i,
    input logic      [        LineWidth-1:0] fetch_rdata_i,
    input logic      [                  3:0] n_i,
    input logic                              victim_room_i,
    input logic                              overflow_ready_i,
    input logic                              reenc_done_valid_i,
    input logic                              reenc_done_ok_i,
    input logic                              commit_take_i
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

  op_t        op;
  way_state_t way_state;

  always_comb begin
    op        = '0;
    op.kind   = kind_i;
    op.req    = req_i;
    op.credit = credit_i;
    op.mshr   = mshr_i;
    op.way    = way_i;
    way_state = '{valid: state_valid_i, tag: state_tag_i, count: state_count_i};
  end

  // The store and the fetch store hold minors within the configured width. The store takes
  // its blocks only from fills of verified blocks, commits and increments, and a fetched
  // minor above the width fails the tree's check before its fill.
  localparam logic [MaxMinorWidth-1:0] MinorMax = MaxMinorWidth'((1 << Cfg.minor_width) - 1);

  ctr_block_t stored;
  ctr_block_t fetched;

  assign stored  = ctr_block_t'(data_rdata_i);
  assign fetched = ctr_block_t'(fetch_rdata_i);

  always_comb begin
    for (int i = 0; i < LinesPerPage; i++) begin
      assume (stored.minor[i] <= MinorMax);
      assume (fetched.minor[i] <= MinorMax);
    end
  end

  ime_ctr_cache_update #(
      .Cfg              (Cfg),
      .op_t             (op_t),
      .way_state_t      (way_state_t),
      .desc_t           (desc_t),
      .PersistCountWidth(PersistCountWidth)
  ) u_update (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_o            (),
      .drain_i           (drain_i),
      .valid_i           (valid_i),
      .op_i              (op),
      .act_i             (act_i),
      .way_state_i       (way_state),
      .data_rdata_i      (data_rdata_i),
      .fetch_rdata_i     (fetch_rdata_i),
      .n_i               (n_i),
      .tag_we_o          (),
      .tag_waddr_o       (),
      .tag_wdata_o       (),
      .data_we_o         (),
      .data_waddr_o      (),
      .data_wdata_o      (),
      .out_push_o        (),
      .out_o             (),
      .desc_push_o       (),
      .desc_o            (),
      .victim_o          (),
      .victim_block_o    (),
      .victim_room_i     (victim_room_i),
      .fill_done_o       (),
      .fill_retry_o      (),
      .increment_o       (),
      .row_o             (),
      .chain_start_o     (),
      .chain_start_op_o  (),
      .wait_append_o     (),
      .wait_append_list_o(),
      .overflow_valid_o  (),
      .overflow_block_o  (),
      .overflow_major_o  (),
      .overflow_ctr_o    (),
      .overflow_ready_i  (overflow_ready_i),
      .reenc_done_valid_i(reenc_done_valid_i),
      .reenc_done_ready_o(),
      .reenc_done_ok_i   (reenc_done_ok_i),
      .commit_valid_o    (),
      .commit_block_o    (),
      .commit_take_i     (commit_take_i),
      .hold_valid_o      (),
      .hold_block_o      ()
  );

endmodule
