// Fault log properties on every ime_csr

bind ime_csr ime_csr_props #(
    .NumFaults(NumFaults)
) u_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .psel_i   (apb_req_i.psel),
    .penable_i(apb_req_i.penable),
    .pwrite_i (apb_req_i.pwrite),
    .word_i        (apb_req_i.paddr[ime_pkg::ApbAddrWidth-1:2]),
    .pwdata_fault_i(apb_req_i.pwdata[0]),
    .pready_o (apb_rsp_o.pready),
    .prdata_o (apb_rsp_o.prdata),
    .fault_i  (fault_i),
    .lock_o   (lock_o)
);
