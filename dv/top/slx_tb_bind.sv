// Binds the ring properties with the full abort bound into the design under test.
bind slx_ring slx_fv_order_ring_props #(
    .NUM_CTX    (NUM_CTX),
    .AbortCycles(slx_tb_pkg::slx_tb_bound_c(W, NUM_CORES, NUM_CTX, CreditJobs)),
    .AbortBursts(slx_tb_pkg::slx_tb_bound_k(W, NUM_CORES, NUM_CTX, CreditJobs))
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
    .latency_i (tb_slx_top.axi.worst_latency)
);
