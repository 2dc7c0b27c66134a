// Binds the result timeout properties into every slx_key.
bind slx_key slx_fv_key_out_props u_fv_key_out (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .key_timeout_i   (key_timeout_i),
    .res_valid_i     (res_valid_i),
    .res_ready_i     (res_ready_o),
    .res_key_valid_i (res_key_valid_i),
    .res_id_i        (res_id_i),
    .res_data_i      (res_data_i),
    .res_last_i      (res_last_i),
    .res_status_i    (res_status_i),
    .res_drop_i      (res_drop_o),
    .abandoned_i     (abandoned_o),
    .key_req_valid_i (key_req_valid_o),
    .key_req_ready_i (key_req_ready_i),
    .key_req_id_i    (key_req_id_o),
    .key_out_valid_i (key_out_valid_o),
    .key_out_ready_i (key_out_ready_i),
    .key_out_id_i    (key_out_id_o),
    .key_out_data_i  (key_out_data_o),
    .key_out_last_i  (key_out_last_o),
    .key_out_status_i(key_out_status_o)
);
