// Synthesis, lint and elaboration top for ime_ghash in either shipped build

module ime_ghash_syn
  import ime_pkg::*;
#(
    parameter bit Small = 1'b0,
    localparam ime_cfg_t Cfg = Small ? CfgSmall : CfgLarge
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        h_valid_i,
    input  logic       [BlockWidth-1:0] h_i,
    output logic                        powers_ready_o,
    input  logic                        rd_beat_valid_i,
    input  data_rd_beat_t               rd_beat_i,
    output logic                        rd_rsp_valid_o,
    output ghash_rsp_t                  rd_rsp_o,
    input  logic                        wr_req_valid_i,
    output logic                        wr_req_ready_o,
    input  ghash_req_t                  wr_req_i,
    output logic                        wr_rsp_valid_o,
    output ghash_rsp_t                  wr_rsp_o,
    input  logic                        rec_req_valid_i,
    output logic                        rec_req_ready_o,
    input  ghash_req_t                  rec_req_i,
    output logic                        rec_rsp_valid_o,
    output ghash_rsp_t                  rec_rsp_o
);

  ime_ghash #(
      .Cfg  (Cfg),
      .req_t(ghash_req_t),
      .rsp_t(ghash_rsp_t)
  ) u_ghash (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .h_valid_i      (h_valid_i),
      .h_i            (h_i),
      .powers_ready_o (powers_ready_o),
      .rd_beat_valid_i(rd_beat_valid_i),
      .rd_beat_i      (rd_beat_i),
      .rd_rsp_valid_o (rd_rsp_valid_o),
      .rd_rsp_o       (rd_rsp_o),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready_o),
      .wr_req_i       (wr_req_i),
      .wr_rsp_valid_o (wr_rsp_valid_o),
      .wr_rsp_o       (wr_rsp_o),
      .rec_req_valid_i(rec_req_valid_i),
      .rec_req_ready_o(rec_req_ready_o),
      .rec_req_i      (rec_req_i),
      .rec_rsp_valid_o(rec_rsp_valid_o),
      .rec_rsp_o      (rec_rsp_o)
  );

endmodule
