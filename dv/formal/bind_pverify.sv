// Release properties on every ime_pverify

bind ime_pverify ime_pverify_props #(
    .Cfg   (Cfg),
    .Window(Window)
) u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .check_valid_i  (check_valid_i),
    .check_i        (check_i),
    .check_bad_i    (check_bad_i),
    .expect_valid_i (expect_valid_i),
    .expect_i       (expect_i),
    .due_valid_i    (due_valid_i),
    .due_seq_i      (due_seq_i),
    .end_valid_i    (end_valid_i),
    .end_i          (end_i),
    .release_valid_o(release_valid_o),
    .release_o      (release_o),
    .head_seq_o     (head_seq_o),
    .lock_o         (lock_o)
);
