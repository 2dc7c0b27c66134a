+incdir+rtl/common
rtl/pkg/slx_pkg.sv
rtl/pkg/slx_axi_pkg.sv
rtl/common/slx_fifo.sv
rtl/common/slx_ram_1r1w.sv
rtl/common/slx_sync.sv
rtl/common/slx_rst_sync.sv
rtl/common/slx_rr_pick.sv
rtl/common/slx_rr_onehot.sv
