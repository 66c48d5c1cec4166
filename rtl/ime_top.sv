// Esbjerg-IME top level

module ime_top #(
    parameter ime_pkg::ime_cfg_t Cfg = ime_pkg::CfgLarge,
    parameter type host_req_t = ime_pkg::host512_req_t,
    parameter type host_rsp_t = ime_pkg::host512_rsp_t,
    parameter type mem_req_t = ime_pkg::mem512_req_t,
    parameter type mem_rsp_t = ime_pkg::mem512_rsp_t
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  host_req_t         host_req_i,
    output host_rsp_t         host_rsp_o,
    output mem_req_t          mem_req_o,
    input  mem_rsp_t          mem_rsp_i,
    input  ime_pkg::apb_req_t apb_req_i,
    output ime_pkg::apb_rsp_t apb_rsp_o,
    input  ime_pkg::key_req_t key_req_i,
    output logic              key_ready_o,
    output ime_pkg::nv_req_t  nv_req_o,
    input  ime_pkg::nv_rsp_t  nv_rsp_i,
    input  logic              pf_warn_ni,
    output logic              drain_done_o,
    output logic              irq_o
);

  // Units are wired in as they land
  assign host_rsp_o   = '0;
  assign mem_req_o    = '0;
  assign apb_rsp_o    = '0;
  assign key_ready_o  = 1'b0;
  assign nv_req_o     = '0;
  assign drain_done_o = 1'b0;
  assign irq_o        = 1'b0;

endmodule
