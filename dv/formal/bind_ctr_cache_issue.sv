// Admission on every ime_ctr_cache_issue

bind ime_ctr_cache_issue ime_ctr_cache_issue_props #(
    .Sets       (Sets),
    .SetIdxWidth(SetIdxWidth),
    .Busy       (Busy)
) u_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .take_fill_i   (take_fill_o),
    .take_commit_i (take_commit_o),
    .take_sweep_i  (take_sweep_o),
    .take_request_i(take_request_o),
    .take_line_i   (take_req_o.line),
    .fill_set_i    (fill_set_i),
    .commit_set_i  (commit_set_i),
    .sweep_set_i   (sweep_set_i),
    .busy_valid_i  (busy_valid_i),
    .busy_set_i    (busy_set_i)
);
