// Metadata path properties on ime_top

bind ime_top ime_path_props #(
    .Bound(Cfg.drain_bound)
) u_path_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .lock_i      (lock),
    .drain_i     (mode_state == StateDraining),
    .low_valid_i (chain_valid[0]),
    .low_ready_i (chain_ready[0]),
    .low_op_i    (chain[0].op),
    .low_seq_i   (chain[0].seq),
    .root_valid_i(chain_valid[Levels]),
    .root_ready_i(chain_ready[Levels]),
    .root_op_i   (chain[Levels].op),
    .root_seq_i  (chain[Levels].seq),
    .live_i      (chains_live)
);
