// Lint and elaboration top for ime_axi_slv in a shipped build, IME_LINT_SMALL picks the small one

`ifdef IME_LINT_SMALL
`define IME_LINT_CFG ime_pkg::CfgSmall
`define IME_LINT_HOST_REQ ime_pkg::host128_req_t
`define IME_LINT_HOST_RSP ime_pkg::host128_rsp_t
`else
`define IME_LINT_CFG ime_pkg::CfgLarge
`define IME_LINT_HOST_REQ ime_pkg::host512_req_t
`define IME_LINT_HOST_RSP ime_pkg::host512_rsp_t
`endif

module ime_axi_slv_lint (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  `IME_LINT_HOST_REQ                                  host_req_i,
    output `IME_LINT_HOST_RSP                                  host_rsp_o,
    input  ime_pkg::ctl_t                                      ctl_i,
    input  logic                                               running_i,
    input  logic                                               lock_i,
    input  logic                                               accept_i,
    input  logic                                               drain_i,
    output logic                                               writes_open_o,
    output logic                                               line_req_valid_o,
    input  logic                                               line_req_ready_i,
    output ime_pkg::line_req_t                                 line_req_o,
    input  logic                                               line_done_valid_i,
    output logic                                               line_done_ready_o,
    input  ime_pkg::line_done_t                                line_done_i,
    input  logic                                               line_ack_valid_i,
    output logic                                               line_ack_ready_o,
    input  ime_pkg::line_ack_t                                 line_ack_i,
    input  logic                                               wbuf_req_valid_i,
    output logic                                               wbuf_req_ready_o,
    input  ime_pkg::wbuf_req_t                                 wbuf_req_i,
    output logic                                               wbuf_rsp_valid_o,
    output ime_pkg::wbuf_rsp_t                                 wbuf_rsp_o,
    input  logic                                               write_answer_valid_i,
    input  logic                [      ime_pkg::SlotWidth-1:0] write_answer_slot_i,
    input  logic                                               reenc_page_valid_i,
    input  logic                [  ime_pkg::BlockIdxWidth-1:0] reenc_page_i,
    input  logic                [   ime_pkg::LinesPerPage-1:0] reenc_held_i,
    input  logic                [ime_pkg::PageOffsetWidth-1:0] reenc_lock_line_i,
    output logic                                               reenc_lock_free_o
);

  ime_axi_slv #(
      .Cfg       (`IME_LINT_CFG),
      .host_req_t(`IME_LINT_HOST_REQ),
      .host_rsp_t(`IME_LINT_HOST_RSP)
  ) u_axi_slv (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .host_req_i          (host_req_i),
      .host_rsp_o          (host_rsp_o),
      .ctl_i               (ctl_i),
      .running_i           (running_i),
      .lock_i              (lock_i),
      .accept_i            (accept_i),
      .drain_i             (drain_i),
      .writes_open_o       (writes_open_o),
      .line_req_valid_o    (line_req_valid_o),
      .line_req_ready_i    (line_req_ready_i),
      .line_req_o          (line_req_o),
      .line_done_valid_i   (line_done_valid_i),
      .line_done_ready_o   (line_done_ready_o),
      .line_done_i         (line_done_i),
      .line_ack_valid_i    (line_ack_valid_i),
      .line_ack_ready_o    (line_ack_ready_o),
      .line_ack_i          (line_ack_i),
      .wbuf_req_valid_i    (wbuf_req_valid_i),
      .wbuf_req_ready_o    (wbuf_req_ready_o),
      .wbuf_req_i          (wbuf_req_i),
      .wbuf_rsp_valid_o    (wbuf_rsp_valid_o),
      .wbuf_rsp_o          (wbuf_rsp_o),
      .write_answer_valid_i(write_answer_valid_i),
      .write_answer_slot_i (write_answer_slot_i),
      .reenc_page_valid_i  (reenc_page_valid_i),
      .reenc_page_i        (reenc_page_i),
      .reenc_held_i        (reenc_held_i),
      .reenc_lock_line_i   (reenc_lock_line_i),
      .reenc_lock_free_o   (reenc_lock_free_o)
  );

endmodule

`undef IME_LINT_CFG
`undef IME_LINT_HOST_REQ
`undef IME_LINT_HOST_RSP
