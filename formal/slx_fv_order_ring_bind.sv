// Binds the acceptance order and abort properties into every slx_ring.
bind slx_ring slx_fv_order_ring_props #(
    .NUM_CTX(NUM_CTX)
) u_fv_order (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .cfg_i    (cfg_i),
    .status_i (status_o),
    .pop_i    (pop),
    .pop_ctx_i(head.meta.ctx),
    .pop_seq_i(head.meta.seq)
);
