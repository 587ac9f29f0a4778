# The RD stage is laid out without its register banks, operand bypasses and
# operand capture, which have layouts of their own. Their pins become ports of
# the block, so the port budgets of the SDC stand for them. Their clock and
# reset pins are dropped, because a clock output of the block would stop clock
# tree synthesis at the output buffer on the clock net.
if { $::env(DESIGN_NAME) == "dkd_pipe_rd" } {
  blackbox dkd_regbank* dkd_bypass* dkd_opcap*
  expose -evert -sep __ dkd_pipe_rd/t:dkd_regbank* dkd_pipe_rd/t:dkd_bypass* dkd_pipe_rd/t:dkd_opcap*
  delete -port dkd_pipe_rd/o:*__clk dkd_pipe_rd/o:*__rst_n
  hierarchy -top dkd_pipe_rd
}
