// Slot storage that the zeroize test reads by hierarchy, relative to tb_slx_top

`define SLX_TB_STAGE_BANK(core, slot, operand, half) \
  u_top.g_core[core].u_stage.u_store.gen_slot[slot].gen_operand[operand].gen_half[half].u_bank.storage_q

`define SLX_TB_RESULT_BANK(core, slot, bank) \
  u_top.u_cpl.u_slots.gen_ram[core].gen_slot[slot].gen_bank[bank].u_bank.storage_q

// Core whose registers the zeroize test reads, relative to tb_slx_top
`define SLX_TB_CORE(core) u_top.g_core[core].u_core

// Stage units that the scan watch reads, relative to tb_slx_top
`define SLX_TB_STAGE(core) u_top.g_core[core].u_stage
`define SLX_TB_INTAKE(core) `SLX_TB_STAGE(core).u_intake
`define SLX_TB_SLOTS(core) `SLX_TB_STAGE(core).u_slots
`define SLX_TB_STORE(core) `SLX_TB_STAGE(core).u_store
