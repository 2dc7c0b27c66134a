// Binds the acceptance order and abort properties, with a fixed abort bound, into every slx_ring.
bind slx_ring slx_fv_order_ring_props #(
    .NUM_CTX(NUM_CTX)
) u_fv_order (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .cfg_i     (cfg_i),
    .status_i  (status_o),
    .disp_pop_i(pop_to_disp),
    .disp_ctx_i(fetched_disp_job.ctx),
    .disp_seq_i(fetched_disp_job.seq),
    .err_pop_i (pop_to_err),
    .err_ctx_i (fetched_err_job.ctx),
    .err_seq_i (fetched_err_job.seq),
    .latency_i ('0)
);
