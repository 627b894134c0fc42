// Softmax checkers

bind dv_smx_path dv_smx_path_checker #(
    .TAG_W(TAG_W)
) u_dv_smx_path_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .enable          (enable),
    .valid_in        (path_valid_p0),
    .valid_out       (path_valid_p15),
    .pass_out        (path_pass_p15),
    .tag_out         (path_tag_p15),
    .pair_out        (path_pair_p15),
    .result_out      (path_result_p15),
    .lane_valid_score(lane_valid_p4),
    .lane_valid_pow  (lane_valid_p11),
    .valid_score     (valid_q[4]),
    .valid_pow       (valid_q[11]),
    .valid_t         (valid_q[7]),
    .pass_t          (side_q[7].pass),
    .row_nan_t       (side_q[7].row_nan),
    .row_class_t     (side_q[7].row_max.cls),
    .chunk_class_t   (chunk_q[7].cls),
    .finite_t        (~zero_p7),
    .t               (t_p7),
    .valid_sum       (valid_q[13]),
    .pass_sum        (side_q[13].pass),
    .chunk_class_sum (chunk_q[13].cls),
    .sum             (total_p13)
);
