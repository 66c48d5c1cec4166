// Port widths and handshake masks of a build, printed as defines for the netlist benches

module ime_gate_ports;
  import ime_pkg::*;

`ifdef IME_GATE_LARGE
  typedef host512_req_t host_req_t;
  typedef host512_rsp_t host_rsp_t;
  typedef mem512_req_t mem_req_t;
  typedef mem512_rsp_t mem_rsp_t;
`else
  typedef host128_req_t host_req_t;
  typedef host128_rsp_t host_rsp_t;
  typedef mem128_req_t mem_req_t;
  typedef mem128_rsp_t mem_rsp_t;
`endif

  host_rsp_t host_rsp;
  mem_req_t  mem_req;
  apb_rsp_t  apb_rsp;
  nv_req_t   nv_req;

  initial begin
    host_rsp          = '0;
    host_rsp.aw_ready = 1'b1;
    host_rsp.w_ready  = 1'b1;
    host_rsp.b_valid  = 1'b1;
    host_rsp.ar_ready = 1'b1;
    host_rsp.r_valid  = 1'b1;

    mem_req           = '0;
    mem_req.aw_valid  = 1'b1;
    mem_req.w_valid   = 1'b1;
    mem_req.b_ready   = 1'b1;
    mem_req.ar_valid  = 1'b1;
    mem_req.r_ready   = 1'b1;

    apb_rsp           = '0;
    apb_rsp.pready    = 1'b1;

    nv_req            = '0;
    nv_req.valid      = 1'b1;

    $display("`define GATE_HOST_REQ_W %0d", $bits(host_req_t));
    $display("`define GATE_HOST_RSP_W %0d", $bits(host_rsp_t));
    $display("`define GATE_MEM_REQ_W %0d", $bits(mem_req_t));
    $display("`define GATE_MEM_RSP_W %0d", $bits(mem_rsp_t));
    $display("`define GATE_APB_REQ_W %0d", $bits(apb_req_t));
    $display("`define GATE_APB_RSP_W %0d", $bits(apb_rsp_t));
    $display("`define GATE_KEY_REQ_W %0d", $bits(key_req_t));
    $display("`define GATE_NV_REQ_W %0d", $bits(nv_req_t));
    $display("`define GATE_NV_RSP_W %0d", $bits(nv_rsp_t));
    $display("`define GATE_HOST_RSP_CONTROL %0d'h%h", $bits(host_rsp_t), host_rsp);
    $display("`define GATE_MEM_REQ_CONTROL %0d'h%h", $bits(mem_req_t), mem_req);
    $display("`define GATE_APB_RSP_CONTROL %0d'h%h", $bits(apb_rsp_t), apb_rsp);
    $display("`define GATE_NV_REQ_CONTROL %0d'h%h", $bits(nv_req_t), nv_req);
    $finish;
  end
endmodule
