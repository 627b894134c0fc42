// Softmax row path checkers

bind dv_smx_merge dv_smx_merge_checker u_dv_smx_merge_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .enable   (enable),
    .sum_valid(merge_valid_m4),
    .sum      (merge_sum_m4)
);

bind dv_smx_partials dv_smx_partials_checker u_dv_smx_partials_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .enable     (enable),
    .chunk_valid(chunk_valid_c0),
    .chunk_first(chunk_first_c0),
    .chunk_last (chunk_last_c0),
    .row_valid  (row_valid_c5)
);

bind dv_smx_recip dv_smx_recip_checker u_dv_smx_recip_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .enable     (enable),
    .recip_valid(recip_valid_r8),
    .recip_value(recip_value_r8)
);

bind dv_smx_rowend dv_smx_rowend_checker u_dv_smx_rowend_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .enable     (enable),
    .stats_valid(stats_valid_e20),
    .stats      (stats_row_e20)
);
