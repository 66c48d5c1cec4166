// Pop order properties on every speculative buffer of a tree level

bind ime_tree_lvl_buf ime_tree_lvl_buf_props #(
    .Entries(Entries)
) u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_i        (alloc_i),
    .merge_i        (merge_i),
    .alloc_seq_i    (alloc_entry_i.seq),
    .release_valid_i(release_valid_i),
    .release_seq_i  (release_seq_i),
    .pop_i          (pop_i),
    .head_seq_i     (entries_o[head_o].seq),
    .head_valid_i   (valid_o[head_o]),
    .head_o         (head_o),
    .tail_o         (tail_o)
);
