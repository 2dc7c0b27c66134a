rtl/core/slx_core_pkg.sv
rtl/core/slx_csa.sv
rtl/core/slx_red_bezout.sv
rtl/core/slx_bound_check.sv
rtl/core/slx_red.sv
rtl/core/slx_ctl.sv
rtl/core/slx_cpa_lane.sv
rtl/core/slx_cpa.sv
rtl/core/slx_chk.sv
rtl/core/slx_dbg.sv
rtl/core/slx_seq_decode.sv
rtl/core/slx_seq.sv
rtl/core/slx_core.sv
