// Lint and elaboration top for ime_line_dp in a shipped build

module ime_line_dp_lint
  import ime_pkg::*;
#(
    parameter bit Small = 1'b0,
    localparam ime_cfg_t Cfg = Small ? CfgSmall : CfgLarge,
    localparam int unsigned Pipes = Cfg.aes_pipes
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             line_ctr_valid_i,
    output logic                             line_ctr_ready_o,
    input  line_ctr_t                        line_ctr_i,
    input  logic                             moved_valid_i,
    input  logic         [BlockIdxWidth-1:0] moved_page_i,
    input  logic         [   MajorWidth-1:0] moved_major_i,
    input  logic         [ LinesPerPage-1:0] moved_i,
    output logic                             rd_pad_req_valid_o,
    input  logic                             rd_pad_req_ready_i,
    output aes_req_t                         rd_pad_req_o,
    input  logic         [        Pipes-1:0] rd_pad_rsp_valid_i,
    input  aes_rsp_t     [        Pipes-1:0] rd_pad_rsp_i,
    output logic                             wr_pad_req_valid_o,
    input  logic                             wr_pad_req_ready_i,
    output aes_req_t                         wr_pad_req_o,
    input  logic         [        Pipes-1:0] wr_pad_rsp_valid_i,
    input  aes_rsp_t     [        Pipes-1:0] wr_pad_rsp_i,
    output logic                             data_rd_req_valid_o,
    input  logic                             data_rd_req_ready_i,
    output data_rd_req_t                     data_rd_req_o,
    input  logic                             data_rd_rsp_valid_i,
    input  data_rd_rsp_t                     data_rd_rsp_i,
    output logic                             data_wr_req_valid_o,
    input  logic                             data_wr_req_ready_i,
    output data_wr_req_t                     data_wr_req_o,
    input  logic                             data_wr_rsp_valid_i,
    input  data_wr_rsp_t                     data_wr_rsp_i,
    output logic                             wbuf_req_valid_o,
    input  logic                             wbuf_req_ready_i,
    output wbuf_req_t                        wbuf_req_o,
    input  logic                             wbuf_rsp_valid_i,
    input  wbuf_rsp_t                        wbuf_rsp_i,
    output logic                             line_done_valid_o,
    input  logic                             line_done_ready_i,
    output line_done_t                       line_done_o,
    output fault_t                           fault_o,
    input  logic                             h_valid_i,
    input  logic         [   BlockWidth-1:0] h_i,
    output logic                             powers_ready_o,
    input  logic                             rec_req_valid_i,
    output logic                             rec_req_ready_o,
    input  ghash_req_t                       rec_req_i,
    output logic                             rec_rsp_valid_o,
    output ghash_rsp_t                       rec_rsp_o
);

  logic       ghash_rd_req_valid;
  logic       ghash_rd_req_ready;
  ghash_req_t ghash_rd_req;
  logic       ghash_rd_rsp_valid;
  ghash_rsp_t ghash_rd_rsp;
  logic       ghash_wr_req_valid;
  logic       ghash_wr_req_ready;
  ghash_req_t ghash_wr_req;
  logic       ghash_wr_rsp_valid;
  ghash_rsp_t ghash_wr_rsp;

  ime_line_dp #(
      .Cfg(Cfg)
  ) u_line_dp (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .line_ctr_valid_i    (line_ctr_valid_i),
      .line_ctr_ready_o    (line_ctr_ready_o),
      .line_ctr_i          (line_ctr_i),
      .moved_valid_i       (moved_valid_i),
      .moved_page_i        (moved_page_i),
      .moved_major_i       (moved_major_i),
      .moved_i             (moved_i),
      .rd_pad_req_valid_o  (rd_pad_req_valid_o),
      .rd_pad_req_ready_i  (rd_pad_req_ready_i),
      .rd_pad_req_o        (rd_pad_req_o),
      .rd_pad_rsp_valid_i  (rd_pad_rsp_valid_i),
      .rd_pad_rsp_i        (rd_pad_rsp_i),
      .wr_pad_req_valid_o  (wr_pad_req_valid_o),
      .wr_pad_req_ready_i  (wr_pad_req_ready_i),
      .wr_pad_req_o        (wr_pad_req_o),
      .wr_pad_rsp_valid_i  (wr_pad_rsp_valid_i),
      .wr_pad_rsp_i        (wr_pad_rsp_i),
      .data_rd_req_valid_o (data_rd_req_valid_o),
      .data_rd_req_ready_i (data_rd_req_ready_i),
      .data_rd_req_o       (data_rd_req_o),
      .data_rd_rsp_valid_i (data_rd_rsp_valid_i),
      .data_rd_rsp_i       (data_rd_rsp_i),
      .data_wr_req_valid_o (data_wr_req_valid_o),
      .data_wr_req_ready_i (data_wr_req_ready_i),
      .data_wr_req_o       (data_wr_req_o),
      .data_wr_rsp_valid_i (data_wr_rsp_valid_i),
      .data_wr_rsp_i       (data_wr_rsp_i),
      .wbuf_req_valid_o    (wbuf_req_valid_o),
      .wbuf_req_ready_i    (wbuf_req_ready_i),
      .wbuf_req_o          (wbuf_req_o),
      .wbuf_rsp_valid_i    (wbuf_rsp_valid_i),
      .wbuf_rsp_i          (wbuf_rsp_i),
      .ghash_rd_req_valid_o(ghash_rd_req_valid),
      .ghash_rd_req_ready_i(ghash_rd_req_ready),
      .ghash_rd_req_o      (ghash_rd_req),
      .ghash_rd_rsp_valid_i(ghash_rd_rsp_valid),
      .ghash_rd_rsp_i      (ghash_rd_rsp),
      .ghash_wr_req_valid_o(ghash_wr_req_valid),
      .ghash_wr_req_ready_i(ghash_wr_req_ready),
      .ghash_wr_req_o      (ghash_wr_req),
      .ghash_wr_rsp_valid_i(ghash_wr_rsp_valid),
      .ghash_wr_rsp_i      (ghash_wr_rsp),
      .line_done_valid_o   (line_done_valid_o),
      .line_done_ready_i   (line_done_ready_i),
      .line_done_o         (line_done_o),
      .fault_o             (fault_o)
  );

  ime_ghash #(
      .Cfg(Cfg)
  ) u_ghash (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .h_valid_i      (h_valid_i),
      .h_i            (h_i),
      .powers_ready_o (powers_ready_o),
      .rd_req_valid_i (ghash_rd_req_valid),
      .rd_req_ready_o (ghash_rd_req_ready),
      .rd_req_i       (ghash_rd_req),
      .rd_rsp_valid_o (ghash_rd_rsp_valid),
      .rd_rsp_o       (ghash_rd_rsp),
      .wr_req_valid_i (ghash_wr_req_valid),
      .wr_req_ready_o (ghash_wr_req_ready),
      .wr_req_i       (ghash_wr_req),
      .wr_rsp_valid_o (ghash_wr_rsp_valid),
      .wr_rsp_o       (ghash_wr_rsp),
      .rec_req_valid_i(rec_req_valid_i),
      .rec_req_ready_o(rec_req_ready_o),
      .rec_req_i      (rec_req_i),
      .rec_rsp_valid_o(rec_rsp_valid_o),
      .rec_rsp_o      (rec_rsp_o)
  );

endmodule
