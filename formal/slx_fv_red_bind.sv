// Binds the reduction properties into every slx_red and slx_ctl.
bind slx_red slx_fv_red_props #(
    .W(W)
) u_fv_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .sel_a_i   (sel_a_i[0]),
    .sel_b_i   (sel_b_i[0]),
    .sel_u_i   (sel_u_i[0]),
    .sel_y_i   (sel_y_i[0]),
    .zero_a_i  (zero_a_o),
    .zero_b_i  (zero_b_o),
    .a0_i      (a0_q[W-1:0]),
    .b0_i      (b0_q[W-1:0]),
    .a3_i      (a3_q[W+1:0]),
    .b3_i      (b3_q[W+1:0]),
    .ab_sum_i  (ab_sum_q),
    .ab_carry_i(ab_carry_q),
    .bz_sum_i  (bz_sum_q),
    .bz_carry_i(bz_carry_q)
);

bind slx_ctl slx_fv_ctl_props u_fv_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .b0_low_i (b0_low_i),
    .op_i     (op_q),
    .sel_a_i  (sel_a_q[0]),
    .sel_b_i  (sel_b_q[0]),
    .sel_u_i  (sel_u_q[0]),
    .sel_y_i  (sel_y_q[0]),
    .kb0_i    (kb0_q),
    .neg_vb0_i(neg_vb0_q)
);
