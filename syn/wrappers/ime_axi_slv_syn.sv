// Synthesis, lint and elaboration top for ime_axi_slv in either shipped build

module ime_axi_slv_syn
  import ime_pkg::*;
#(
    parameter bit Small = 1'b0,
    localparam ime_cfg_t Cfg = Small ? CfgSmall : CfgLarge,
    localparam int unsigned HostReqWidth = Small ? $bits(host128_req_t) : $bits(host512_req_t),
    localparam int unsigned HostRspWidth = Small ? $bits(host128_rsp_t) : $bits(host512_rsp_t)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic         [    HostReqWidth-1:0] host_req_i,
    output logic         [    HostRspWidth-1:0] host_rsp_o,
    input  ctl_t                                ctl_i,
    input  logic                                running_i,
    input  logic                                lock_i,
    input  logic                                accept_i,
    input  logic                                drain_i,
    output logic                                writes_open_o,
    output logic                                line_req_valid_o,
    input  logic                                line_req_ready_i,
    output line_req_t                           line_req_o,
    input  logic                                line_done_valid_i,
    output logic                                line_done_ready_o,
    input  line_done_t                          line_done_i,
    input  logic                                line_ack_valid_i,
    output logic                                line_ack_ready_o,
    input  line_ack_t                           line_ack_i,
    input  logic                                wbuf_req_valid_i,
    output logic                                wbuf_req_ready_o,
    input  wbuf_req_t                           wbuf_req_i,
    output logic                                wbuf_rsp_valid_o,
    output wbuf_rsp_t                           wbuf_rsp_o,
    input  logic                                write_answer_valid_i,
    input  logic         [       SlotWidth-1:0] write_answer_slot_i,
    input  logic                                reenc_page_valid_i,
    input  logic         [   BlockIdxWidth-1:0] reenc_page_i,
    input  logic         [    LinesPerPage-1:0] reenc_held_i,
    input  logic         [ PageOffsetWidth-1:0] reenc_lock_line_i,
    output logic                                reenc_lock_free_o
);

  // The host structs differ in width between the builds, so they cross the ports as vectors
  if (Small) begin : g_small
    host128_req_t host_req;
    host128_rsp_t host_rsp;

    assign host_req   = host_req_i;
    assign host_rsp_o = host_rsp;

    ime_axi_slv #(
        .Cfg       (Cfg),
        .host_req_t(host128_req_t),
        .host_rsp_t(host128_rsp_t)
    ) u_dut (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .host_req_i          (host_req),
        .host_rsp_o          (host_rsp),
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
  end else begin : g_large
    host512_req_t host_req;
    host512_rsp_t host_rsp;

    assign host_req   = host_req_i;
    assign host_rsp_o = host_rsp;

    ime_axi_slv #(
        .Cfg       (Cfg),
        .host_req_t(host512_req_t),
        .host_rsp_t(host512_rsp_t)
    ) u_dut (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .host_req_i          (host_req),
        .host_rsp_o          (host_rsp),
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
  end

endmodule
