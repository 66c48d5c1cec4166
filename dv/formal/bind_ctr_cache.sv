// Increment properties on every ime_ctr_cache

bind ime_ctr_cache ime_ctr_cache_props #(
    .Cfg(Cfg)
) u_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i  (req_valid_i),
    .req_write_i  (req_i.op == ime_pkg::LineWrite),
    .req_line_i   (req_i.line),
    .req_slot_i   (req_i.slot),
    .req_ready_o  (req_ready_o),
    .ctr_valid_o  (ctr_valid_o),
    .ctr_write_o  (ctr_o.op == ime_pkg::LineWrite),
    .ctr_line_o   (ctr_o.line),
    .ctr_major_o  (ctr_o.major),
    .ctr_minor_o  (ctr_o.minor),
    .ctr_refused_o(ctr_o.refused),
    .ctr_ready_i  (ctr_ready_i),
    .meta_valid_o (meta_valid_o),
    .meta_write_o (meta_req_o.write),
    .meta_index_o (meta_req_o.index),
    .meta_ready_i (meta_ready_i),
    .write_answer_valid_o(write_answer_valid_o),
    .write_answer_slot_o (write_answer_slot_o)
);
