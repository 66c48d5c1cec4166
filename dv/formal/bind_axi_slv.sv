// Write increment properties on every ime_axi_slv

bind ime_axi_slv ime_axi_slv_props #(
    .Cfg(Cfg)
) u_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .aw_valid_i       (host_req_i.aw_valid),
    .aw_ready_o       (host_rsp_o.aw_ready),
    .aw_addr_i        (host_req_i.aw.addr),
    .aw_len_i         (host_req_i.aw.len),
    .aw_size_i        (host_req_i.aw.size),
    .aw_burst_i       (host_req_i.aw.burst),
    .region_log2_i    (ctl_i.region_log2),
    .running_i        (running_i),
    .lock_i           (lock_i),
    .drain_i          (drain_i),
    .writes_open_o    (writes_open_o),
    .line_req_valid_o (line_req_valid_o),
    .line_req_ready_i (line_req_ready_i),
    .line_req_o       (line_req_o),
    .line_done_valid_i(line_done_valid_i),
    .line_done_ready_o(line_done_ready_o),
    .line_done_op_i   (line_done_i.op),
    .line_done_slot_i (line_done_i.slot),
    .line_done_okay_i (line_done_i.resp == ime_pkg::AxiOkay),
    .line_ack_valid_i (line_ack_valid_i),
    .line_ack_ready_o (line_ack_ready_o),
    .line_ack_op_i    (line_ack_i.op),
    .line_ack_slot_i  (line_ack_i.slot)
);
