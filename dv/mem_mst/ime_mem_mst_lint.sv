// Lint and elaboration top for ime_mem_mst in a shipped build, IME_LINT_SMALL picks the small one

`ifdef IME_LINT_SMALL
`define IME_LINT_CFG ime_pkg::CfgSmall
`define IME_LINT_MEM_REQ ime_pkg::mem128_req_t
`define IME_LINT_MEM_RSP ime_pkg::mem128_rsp_t
`else
`define IME_LINT_CFG ime_pkg::CfgLarge
`define IME_LINT_MEM_REQ ime_pkg::mem512_req_t
`define IME_LINT_MEM_RSP ime_pkg::mem512_rsp_t
`endif

module ime_mem_mst_lint
  import ime_pkg::*;
#(
    localparam ime_cfg_t Cfg = `IME_LINT_CFG,
    localparam int unsigned NumDataPorts = MemDataPorts,
    localparam int unsigned NumMetaPorts = Cfg.tree_levels + 2,
    localparam logic [MemMetaPortsMax-1:0][15:0] MetaReadTags = cfg_meta_read_tags(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,
    input ctl_t ctl_i,
    input logic [NumDataPorts-1:0] data_rd_valid_i,
    input data_rd_req_t [NumDataPorts-1:0] data_rd_req_i,
    output logic [NumDataPorts-1:0] data_rd_ready_o,
    output logic [NumDataPorts-1:0] data_rd_beat_valid_o,
    output data_rd_beat_t data_rd_beat_o,
    output logic [NumDataPorts-1:0] data_rd_rsp_valid_o,
    output data_rd_rsp_t data_rd_rsp_o,
    input logic [NumDataPorts-1:0] data_wr_valid_i,
    input data_wr_req_t [NumDataPorts-1:0] data_wr_req_i,
    output logic [NumDataPorts-1:0] data_wr_ready_o,
    output logic [NumDataPorts-1:0] data_wr_rsp_valid_o,
    output data_wr_rsp_t data_wr_rsp_o,
    input logic [NumMetaPorts-1:0] meta_valid_i,
    input meta_req_t [NumMetaPorts-1:0] meta_req_i,
    output logic [NumMetaPorts-1:0] meta_ready_o,
    output logic [NumMetaPorts-1:0] meta_rsp_valid_o,
    output meta_rsp_t [NumMetaPorts-1:0] meta_rsp_o,
    output `IME_LINT_MEM_REQ mem_req_o,
    input `IME_LINT_MEM_RSP mem_rsp_i,
    output logic idle_o,
    output logic writes_idle_o,
    output logic meta_writes_idle_o
);

  ime_mem_mst #(
      .Cfg(Cfg),
      .mem_req_t(`IME_LINT_MEM_REQ),
      .mem_rsp_t(`IME_LINT_MEM_RSP),
      .NumDataPorts(NumDataPorts),
      .NumMetaPorts(NumMetaPorts),
      .DataReadTags(cfg_data_read_tags(Cfg)),
      .MetaReadTags(MetaReadTags[NumMetaPorts-1:0])
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ctl_i(ctl_i),
      .data_rd_valid_i(data_rd_valid_i),
      .data_rd_req_i(data_rd_req_i),
      .data_rd_ready_o(data_rd_ready_o),
      .data_rd_beat_valid_o(data_rd_beat_valid_o),
      .data_rd_beat_o(data_rd_beat_o),
      .data_rd_rsp_valid_o(data_rd_rsp_valid_o),
      .data_rd_rsp_o(data_rd_rsp_o),
      .data_wr_valid_i(data_wr_valid_i),
      .data_wr_req_i(data_wr_req_i),
      .data_wr_ready_o(data_wr_ready_o),
      .data_wr_rsp_valid_o(data_wr_rsp_valid_o),
      .data_wr_rsp_o(data_wr_rsp_o),
      .meta_valid_i(meta_valid_i),
      .meta_req_i(meta_req_i),
      .meta_ready_o(meta_ready_o),
      .meta_rsp_valid_o(meta_rsp_valid_o),
      .meta_rsp_o(meta_rsp_o),
      .mem_req_o(mem_req_o),
      .mem_rsp_i(mem_rsp_i),
      .idle_o(idle_o),
      .writes_idle_o(writes_idle_o),
      .meta_writes_idle_o(meta_writes_idle_o)
  );

endmodule

`undef IME_LINT_CFG
`undef IME_LINT_MEM_REQ
`undef IME_LINT_MEM_RSP
