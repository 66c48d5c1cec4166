// Large build of Esbjerg-IME

module ime_top_large (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  ime_pkg::host512_req_t host_req_i,
    output ime_pkg::host512_rsp_t host_rsp_o,
    output ime_pkg::mem512_req_t  mem_req_o,
    input  ime_pkg::mem512_rsp_t  mem_rsp_i,
    input  ime_pkg::apb_req_t     apb_req_i,
    output ime_pkg::apb_rsp_t     apb_rsp_o,
    input  ime_pkg::key_req_t     key_req_i,
    output logic                  key_ready_o,
    output ime_pkg::nv_req_t      nv_req_o,
    input  ime_pkg::nv_rsp_t      nv_rsp_i,
    input  logic                  pf_warn_ni,
    output logic                  drain_done_o,
    output logic                  irq_o
);

  ime_top #(
      .Cfg       (ime_pkg::CfgLarge),
      .host_req_t(ime_pkg::host512_req_t),
      .host_rsp_t(ime_pkg::host512_rsp_t),
      .mem_req_t (ime_pkg::mem512_req_t),
      .mem_rsp_t (ime_pkg::mem512_rsp_t)
  ) u_top (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .host_req_i  (host_req_i),
      .host_rsp_o  (host_rsp_o),
      .mem_req_o   (mem_req_o),
      .mem_rsp_i   (mem_rsp_i),
      .apb_req_i   (apb_req_i),
      .apb_rsp_o   (apb_rsp_o),
      .key_req_i   (key_req_i),
      .key_ready_o (key_ready_o),
      .nv_req_o    (nv_req_o),
      .nv_rsp_i    (nv_rsp_i),
      .pf_warn_ni  (pf_warn_ni),
      .drain_done_o(drain_done_o),
      .irq_o       (irq_o)
  );

endmodule
