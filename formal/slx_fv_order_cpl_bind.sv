// Binds the ordering properties into every slx_cpl_reorder.
bind slx_cpl_reorder slx_fv_order_cpl_props #(
    .NUM_CTX(NUM_CTX)
) u_fv_order (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .seq_mask_i   (seq_mask),
    .restart_i    (restart_i),
    .in_valid_i   (in_valid_i),
    .in_ctx_i     (in_entry_i.ctx),
    .out_valid_i  (out_valid_o),
    .out_ready_i  (out_ready_i),
    .out_ctx_i    (out_entry_o.ctx),
    .out_seq_i    (out_entry_o.seq),
    .stored_next_i(ready_vec),
    .read_i       (read),
    .read_ctx_i   (read_ctx),
    .post_space_i ((32'(post_count) + 32'(rd_pending_q)) < PostDepth)
);
