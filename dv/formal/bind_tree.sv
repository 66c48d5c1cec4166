// Properties on every tree level

bind ime_tree_lvl ime_tree_lvl_props #(
    .Level    (Level),
    .NodeWidth(NodeWidth)
) u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .chain_valid_i  (chain_valid_i),
    .chain_seq_i    (chain_i.seq),
    .chain_node_i   (NodeWidth'(chain_i.index >> 3)),
    .chain_ready_o  (chain_ready_o),
    .chain_valid_o  (chain_valid_o),
    .chain_update_o (chain_o.op == ime_pkg::ChainUpd),
    .chain_spec_o   (chain_o.spec),
    .chain_node_o   (NodeWidth'(chain_o.index)),
    .meta_valid_o   (meta_valid_o),
    .meta_write_o   (meta_req_o.write),
    .meta_node_o    (NodeWidth'(meta_req_o.index)),
    .meta_ready_i   (meta_ready_i),
    .check_valid_o  (check_valid_o),
    .check_seq_o    (check_o.seq),
    .check_node_o   (NodeWidth'(check_o.index)),
    .end_valid_o    (end_valid_o),
    .end_seq_o      (end_o.seq),
    .end_trusted_o  (end_o.trusted),
    .release_valid_i(release_valid_i),
    .release_early_i(release_i.early),
    .release_seq_i  (release_i.seq)
);
