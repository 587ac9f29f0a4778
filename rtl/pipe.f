rtl/regs/dkd_regbank.v
rtl/regs/dkd_accbank.v
rtl/regs/dkd_bypass.v
rtl/issue/dkd_opcap.v
rtl/ctrl/dkd_trap_commit.v
rtl/ctrl/dkd_trap_ctx.v
rtl/ctrl/dkd_trap.v
rtl/ctrl/dkd_pipe_rd.v
rtl/ctrl/dkd_pipe_ex1.v
rtl/ctrl/dkd_pipe_ex2.v
rtl/ctrl/dkd_pipe.v
