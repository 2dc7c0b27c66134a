-Idv/top
dv/top/slx_tb_ctl_if.sv
dv/top/slx_tb_axi_if.sv
dv/top/slx_tb_axil_if.sv
dv/top/slx_tb_key_if.sv
dv/top/slx_tb_pkg.sv
dv/top/tb_slx_top.sv
formal/slx_fv_order_ring_props.sv
formal/slx_fv_order_cpl_props.sv
formal/slx_fv_order_cpl_bind.sv
formal/slx_fv_key_out_props.sv
formal/slx_fv_key_out_bind.sv
dv/top/slx_tb_bind.sv
