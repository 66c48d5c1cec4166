// ime_ctr_cache_issue at the formal size with every input free

module fv_minor_admit
  import ime_pkg::*;
  import ime_ctr_cache_pkg::*;
#(
    localparam ime_cfg_t Cfg = CfgFormal,
    localparam int unsigned Stages = 4,
    localparam int unsigned Busy = Stages,
    localparam int unsigned Jobs = Stages + 2,
    localparam int unsigned Sets = Cfg.ctr_lines / Cfg.ctr_ways,
    localparam int unsigned SetIdxWidth = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int unsigned ListIdxWidth = $clog2(Cfg.ctr_mshrs + 1)
) (
    input logic clk_i,
    input logic init_i,
    input logic lock_i,
    input logic drain_i,
    input logic req_valid_i,
    input line_req_t req_i,
    input logic replay_valid_i,
    input wait_req_t replay_req_i,
    input logic [ListIdxWidth-1:0] replay_list_i,
    input logic probe_ready_i,
    input logic probe_rsp_valid_i,
    input logic probe_on_chip_i,
    input logic room_req_i,
    input logic room_meta_i,
    input logic room_mshr_i,
    input logic room_write_i,
    input logic room_miss_i,
    input logic fill_valid_i,
    input logic commit_valid_i,
    input logic sweep_want_i,
    input logic sweep_turn_i,
    input logic [Busy-1:0] busy_valid_i,
    input logic [Busy-1:0][SetIdxWidth-1:0] busy_set_i,
    input logic [Jobs-1:0] job_valid_i,
    input logic [Jobs-1:0][SetIdxWidth-1:0] job_set_i,
    input logic [SetIdxWidth-1:0] fill_set_i,
    input logic [SetIdxWidth-1:0] commit_set_i,
    input logic [SetIdxWidth-1:0] sweep_set_i,
    input logic fill_room_i,
    input logic bubble_i
);

  logic rst_ni;

  ime_fv_reset u_reset (
      .clk_i (clk_i),
      .rst_no(rst_ni)
  );

  // Set indices in range
  always_comb begin
    assume (32'(fill_set_i) < Sets);
    assume (32'(commit_set_i) < Sets);
    assume (32'(sweep_set_i) < Sets);
    for (int i = 0; i < Busy; i++) assume (32'(busy_set_i[i]) < Sets);
    for (int i = 0; i < Jobs; i++) assume (32'(job_set_i[i]) < Sets);
  end

  ime_ctr_cache_issue #(
      .ListIdxWidth(ListIdxWidth),
      .ReplayDepth (4),
      .GateDepth   (4),
      .Sets        (Sets),
      .SetIdxWidth (SetIdxWidth),
      .Busy        (Busy),
      .Jobs        (Jobs)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_i            (init_i),
      .lock_i            (lock_i),
      .drain_i           (drain_i),
      .inc_pending_o     (),
      .req_valid_i       (req_valid_i),
      .req_i             (req_i),
      .req_ready_o       (),
      .replay_valid_i    (replay_valid_i),
      .replay_req_i      (replay_req_i),
      .replay_list_i     (replay_list_i),
      .replay_room_o     (),
      .probe_valid_o     (),
      .probe_node_o      (),
      .probe_ready_i     (probe_ready_i),
      .probe_rsp_valid_i (probe_rsp_valid_i),
      .probe_on_chip_i   (probe_on_chip_i),
      .room_req_i        (room_req_i),
      .room_meta_i       (room_meta_i),
      .room_mshr_i       (room_mshr_i),
      .room_write_i      (room_write_i),
      .room_miss_i       (room_miss_i),
      .fill_valid_i      (fill_valid_i),
      .commit_valid_i    (commit_valid_i),
      .sweep_want_i      (sweep_want_i),
      .sweep_turn_i      (sweep_turn_i),
      .busy_valid_i      (busy_valid_i),
      .busy_set_i        (busy_set_i),
      .job_valid_i       (job_valid_i),
      .job_set_i         (job_set_i),
      .fill_set_i        (fill_set_i),
      .commit_set_i      (commit_set_i),
      .sweep_set_i       (sweep_set_i),
      .fill_room_i       (fill_room_i),
      .bubble_i          (bubble_i),
      .take_fill_o       (),
      .take_commit_o     (),
      .take_sweep_o      (),
      .take_request_o    (),
      .take_req_o        (),
      .take_replay_o     (),
      .take_list_o       (),
      .take_credit_o     (),
      .take_miss_credit_o(),
      .take_pin_o        (),
      .idle_o            ()
  );

endmodule
