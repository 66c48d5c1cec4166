// Drain properties on every ime_mode

bind ime_mode ime_mode_props #(
    .Cfg(Cfg)
) u_props (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .pf_warn_ni        (pf_warn_ni),
    .write_ctr_i       (write_ctr_i),
    .write_done_i      (write_done_i),
    .quiet_i           (quiet_i),
    .host_writes_open_i(host_writes_open_i),
    .lock_i            (lock_i),
    .meta_fail_i       (meta_fail_i),
    .commit_valid_o    (commit_valid_o),
    .commit_state_o    (commit_state_o),
    .commit_ready_i    (commit_ready_i),
    .state_o           (state_o),
    .drain_done_o      (drain_done_o)
);
