+incdir+dv/tb
dv/model/dkd_asm_pkg.sv
dv/model/dkd_model_pkg.sv
dv/bfm/dkd_bfm_pkg.sv
dv/tb/dkd_tb_pkg.sv
dv/bfm/dkd_axi_mem.sv
dv/bfm/dkd_axi_dma.sv
dv/bfm/dkd_apb_host.sv
dv/bfm/dkd_irq_src.sv
dv/assert/axi_master_chk.sv
dv/assert/axi_slave_chk.sv
dv/assert/apb_slave_chk.sv
dv/assert/dkd_top_chk.sv
dv/assert/dkd_sched_chk.sv
dv/assert/dkd_dcache_chk.sv
dv/assert/dkd_lsu_chk.sv
dv/assert/dkd_merge_wait_chk.sv
dv/assert/dkd_icache_chk.sv
dv/assert/dkd_pipe_chk.sv
dv/assert/dkd_trap_chk.sv
dv/assert/dkd_debug_chk.sv
dv/assert/dkd_deny_chk.sv
dv/tb/dkd_retire_mon.sv
dv/tb/dkd_retire_bind.sv
dv/tb/dkd_drain_mon.sv
dv/model/dkd_state_mon.sv
dv/model/dkd_apb_mon.sv
dv/tb/tb_top.sv
