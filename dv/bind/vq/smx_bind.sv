// Softmax checkers

bind dv_smx_path dv_smx_path_checker #(
    .TAG_W(TAG_W)
) u_dv_smx_path_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .enable          (enable),
    .valid_in        (path_valid_p0),
    .valid_out       (path_valid_p14),
    .pass_out        (path_pass_p14),
    .tag_out         (path_tag_p14),
    .pair_out        (path_pair_p14),
    .result_out      (path_result_p14),
    .lane_valid_score(lane_valid_p3),
    .lane_valid_pow  (lane_valid_p10),
    .valid_score     (valid_q[3]),
    .valid_pow       (valid_q[10]),
    .valid_t         (valid_q[6]),
    .pass_t          (side_q[6].pass),
    .row_nan_t       (side_q[6].row_nan),
    .row_class_t     (side_q[6].row_max.cls),
    .chunk_class_t   (chunk_q[6].cls),
    .finite_t        (~zero_p6),
    .t               (t_p6),
    .valid_sum       (valid_q[12]),
    .pass_sum        (side_q[12].pass),
    .chunk_class_sum (chunk_q[12].cls),
    .sum             (total_p12)
);
