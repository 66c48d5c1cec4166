// Synthesis top for ime_mem_mst in either shipped build, with the ports of ime_top

module ime_mem_mst_syn
  import ime_pkg::*;
#(
    parameter bit Small = 1'b0,
    localparam ime_cfg_t Cfg = Small ? CfgSmall : CfgLarge,
    localparam int unsigned NumDataPorts = 3,
    localparam int unsigned NumMetaPorts = Cfg.tree_levels + 2,
    localparam int unsigned MemReqWidth = Small ? $bits(mem128_req_t) : $bits(mem512_req_t),
    localparam int unsigned MemRspWidth = Small ? $bits(mem128_rsp_t) : $bits(mem512_rsp_t),
    localparam logic [MemMetaPortsMax-1:0][15:0] MetaReadTags = cfg_meta_read_tags(Cfg)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  ctl_t                            ctl_i,
    input  logic         [NumDataPorts-1:0] data_rd_valid_i,
    input  data_rd_req_t [NumDataPorts-1:0] data_rd_req_i,
    output logic         [NumDataPorts-1:0] data_rd_ready_o,
    output logic         [NumDataPorts-1:0] data_rd_beat_valid_o,
    output data_rd_beat_t                   data_rd_beat_o,
    output logic         [NumDataPorts-1:0] data_rd_rsp_valid_o,
    output data_rd_rsp_t                    data_rd_rsp_o,
    input  logic         [NumDataPorts-1:0] data_wr_valid_i,
    input  data_wr_req_t [NumDataPorts-1:0] data_wr_req_i,
    output logic         [NumDataPorts-1:0] data_wr_ready_o,
    output logic         [NumDataPorts-1:0] data_wr_rsp_valid_o,
    output data_wr_rsp_t                    data_wr_rsp_o,
    input  logic         [NumMetaPorts-1:0] meta_valid_i,
    input  meta_req_t    [NumMetaPorts-1:0] meta_req_i,
    output logic         [NumMetaPorts-1:0] meta_ready_o,
    output logic         [NumMetaPorts-1:0] meta_rsp_valid_o,
    output meta_rsp_t    [NumMetaPorts-1:0] meta_rsp_o,
    output logic         [ MemReqWidth-1:0] mem_req_o,
    input  logic         [ MemRspWidth-1:0] mem_rsp_i,
    output logic                            idle_o,
    output logic                            writes_idle_o,
    output logic                            meta_writes_idle_o
);

  // The memory port's struct follows the bus width, so it passes here as a vector
  if (Small) begin : g_small
    ime_mem_mst #(
        .Cfg         (Cfg),
        .mem_req_t   (mem128_req_t),
        .mem_rsp_t   (mem128_rsp_t),
        .NumDataPorts(NumDataPorts),
        .NumMetaPorts(NumMetaPorts),
        .DataReadTags(cfg_data_read_tags(Cfg)),
        .MetaReadTags(MetaReadTags[NumMetaPorts-1:0])
    ) u_mem_mst (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .ctl_i              (ctl_i),
        .data_rd_valid_i    (data_rd_valid_i),
        .data_rd_req_i      (data_rd_req_i),
        .data_rd_ready_o    (data_rd_ready_o),
        .data_rd_beat_valid_o(data_rd_beat_valid_o),
        .data_rd_beat_o      (data_rd_beat_o),
        .data_rd_rsp_valid_o(data_rd_rsp_valid_o),
        .data_rd_rsp_o      (data_rd_rsp_o),
        .data_wr_valid_i    (data_wr_valid_i),
        .data_wr_req_i      (data_wr_req_i),
        .data_wr_ready_o    (data_wr_ready_o),
        .data_wr_rsp_valid_o(data_wr_rsp_valid_o),
        .data_wr_rsp_o      (data_wr_rsp_o),
        .meta_valid_i       (meta_valid_i),
        .meta_req_i         (meta_req_i),
        .meta_ready_o       (meta_ready_o),
        .meta_rsp_valid_o   (meta_rsp_valid_o),
        .meta_rsp_o         (meta_rsp_o),
        .mem_req_o          (mem_req_o),
        .mem_rsp_i          (mem_rsp_i),
        .idle_o             (idle_o),
        .writes_idle_o      (writes_idle_o),
        .meta_writes_idle_o (meta_writes_idle_o)
    );
  end else begin : g_large
    ime_mem_mst #(
        .Cfg         (Cfg),
        .mem_req_t   (mem512_req_t),
        .mem_rsp_t   (mem512_rsp_t),
        .NumDataPorts(NumDataPorts),
        .NumMetaPorts(NumMetaPorts),
        .DataReadTags(cfg_data_read_tags(Cfg)),
        .MetaReadTags(MetaReadTags[NumMetaPorts-1:0])
    ) u_mem_mst (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .ctl_i              (ctl_i),
        .data_rd_valid_i    (data_rd_valid_i),
        .data_rd_req_i      (data_rd_req_i),
        .data_rd_ready_o    (data_rd_ready_o),
        .data_rd_beat_valid_o(data_rd_beat_valid_o),
        .data_rd_beat_o      (data_rd_beat_o),
        .data_rd_rsp_valid_o(data_rd_rsp_valid_o),
        .data_rd_rsp_o      (data_rd_rsp_o),
        .data_wr_valid_i    (data_wr_valid_i),
        .data_wr_req_i      (data_wr_req_i),
        .data_wr_ready_o    (data_wr_ready_o),
        .data_wr_rsp_valid_o(data_wr_rsp_valid_o),
        .data_wr_rsp_o      (data_wr_rsp_o),
        .meta_valid_i       (meta_valid_i),
        .meta_req_i         (meta_req_i),
        .meta_ready_o       (meta_ready_o),
        .meta_rsp_valid_o   (meta_rsp_valid_o),
        .meta_rsp_o         (meta_rsp_o),
        .mem_req_o          (mem_req_o),
        .mem_rsp_i          (mem_rsp_i),
        .idle_o             (idle_o),
        .writes_idle_o      (writes_idle_o),
        .meta_writes_idle_o (meta_writes_idle_o)
    );
  end

endmodule
