// Data row coherence on every ime_ctr_cache_pipe

bind ime_ctr_cache_pipe ime_ctr_cache_pipe_props #(
    .Cfg          (Cfg),
    .LineAddrWidth(LineAddrWidth),
    .SetIdxWidth  (SetIdxWidth),
    .Stages       (Stages)
) u_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .take_i(s0_take),
    .take_set_i(s0_op.set),
    .busy_valid_i(busy_valid_o),
    .busy_set_i(busy_set_o),
    .write_hit_i (s4_valid_q && s4_act_q == ime_ctr_cache_pkg::ActHit &&
                  s4_q.kind == ime_ctr_cache_pkg::OpRequest && s4_q.req.op == ime_pkg::LineWrite),
    .hit_row_i(line_addr(s4_q.set, s4_q.way)),
    .data_rdata_i(data_rdata_o),
    .data_we_i(data_we),
    .data_waddr_i(data_waddr),
    .data_wdata_i(data_wdata)
);
