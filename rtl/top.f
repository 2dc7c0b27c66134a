-f rtl/common.f
-f rtl/core.f
rtl/pkg/slx_cpl_pkg.sv
rtl/pkg/slx_regs_pkg.sv
rtl/top/slx_regs_ctx.sv
rtl/top/slx_regs_dbg.sv
rtl/top/slx_regs.sv
rtl/top/slx_ring_check.sv
rtl/top/slx_ring_fetched.sv
rtl/top/slx_ring.sv
rtl/top/slx_dma_split.sv
rtl/top/slx_dma_rd.sv
rtl/top/slx_dma_wr.sv
rtl/top/slx_dma.sv
rtl/top/slx_stage_scan.sv
rtl/top/slx_stage_intake.sv
rtl/top/slx_stage_slots.sv
rtl/top/slx_stage_store.sv
rtl/top/slx_stage.sv
rtl/top/slx_cpl_irq.sv
rtl/top/slx_cpl_reorder.sv
rtl/top/slx_cpl_token.sv
rtl/top/slx_cpl_slots.sv
rtl/top/slx_cpl_key.sv
rtl/top/slx_cpl_writer.sv
rtl/top/slx_cpl.sv
rtl/top/slx_key.sv
rtl/top/slx_top.sv
