// Increment step on every ime_ctr_cache_update

bind ime_ctr_cache_update ime_ctr_cache_update_props #(
    .Cfg          (Cfg),
    .LineAddrWidth(LineAddrWidth),
    .ListIdxWidth (ListIdxWidth)
) u_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .drain_i(drain_i),
    .write_hit_i       (valid_i && act_i == ime_ctr_cache_pkg::ActHit &&
                         op_i.kind == ime_ctr_cache_pkg::OpRequest &&
                         op_i.req.op == ime_pkg::LineWrite),
    .commit_i          (valid_i && act_i == ime_ctr_cache_pkg::ActHit &&
                         op_i.kind == ime_ctr_cache_pkg::OpCommit),
    .fill_i(valid_i && act_i == ime_ctr_cache_pkg::ActFill),
    .op_row_i(line_addr(op_i.set, op_i.way)),
    .op_offset_i(op_i.req.line[ime_pkg::PageOffsetWidth-1:0]),
    .data_rdata_i(data_rdata_i),
    .fetch_rdata_i(fetch_rdata_i),
    .data_we_i(data_we_o),
    .data_waddr_i(data_waddr_o),
    .data_wdata_i(data_wdata_o),
    .out_push_i(out_push_o),
    .out_i(out_o),
    .increment_i(increment_o),
    .wait_append_i(wait_append_o),
    .wait_append_list_i(wait_append_list_o)
);
