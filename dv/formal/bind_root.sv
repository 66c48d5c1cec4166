// Root register properties on every ime_root

bind ime_root ime_root_props u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .chain_valid_i  (chain_valid_i),
    .chain_update_i (chain_i.op == ime_pkg::ChainUpd),
    .chain_spec_i   (chain_i.spec),
    .chain_seq_i    (chain_i.seq),
    .chain_entry_i  (chain_i.entry),
    .chain_ready_o  (chain_ready_o),
    .release_valid_i(release_valid_i),
    .release_early_i(release_i.early),
    .release_seq_i  (release_i.seq),
    .root_load_i    (root_load_i),
    .root_o         (root_o)
);
