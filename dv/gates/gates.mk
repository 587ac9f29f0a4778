GATES_BUILD := $(BUILD)/gates
GATES_NETLIST ?= $(SYN_BUILD)/$(SYN_TOP)/results/asap7/$(SYN_TOP)/base/1_2_yosys.v
GATES_TEST ?= memory
GATES_CYCLES ?= 20000
GATES_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*.v)
GATES_RAMS := $(wildcard dv/gates/fakeram7_*.v)
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gates gates-run gates-rtl gates-xsim gates-netlist

# synthesis of the full top, then the netlist run
gates:
	$(MAKE) --no-print-directory synth
	$(MAKE) --no-print-directory gates-run

gates-netlist: syn-flow-home
	@test -f $(GATES_NETLIST) || { echo "$(GATES_NETLIST) is missing, run make synth first"; exit 1; }
	@test -n "$(GATES_CELLS)" || { echo "no ASAP7 cell models under $(FLOW_HOME)"; exit 1; }

# expected results of the program from the reference model alone
$(GATES_BUILD)/expect/Vexpect: dv/gates/gates_expect.sv dv/model/dkd_model_pkg.sv dv/bfm/dkd_bfm_pkg.sv
	@mkdir -p $(@D)
	@$(VERILATOR) --binary -Wno-fatal -j $(NPROC) dv/model/dkd_model_pkg.sv dv/bfm/dkd_bfm_pkg.sv \
		dv/gates/gates_expect.sv --top-module gates_expect -Mdir $(@D) -o Vexpect > $(@D)/build.log 2>&1 \
		|| { tail -n 40 $(@D)/build.log; echo "build of gates_expect failed"; exit 1; }

$(GATES_BUILD)/$(GATES_TEST).expect: $(GATES_BUILD)/expect/Vexpect $(BUILD)/tests/$(GATES_TEST).hex
	@boot=$$($(LIST_LINES) | awk '$$1 == "$(GATES_TEST)" {print $$3}'); \
	$(GATES_BUILD)/expect/Vexpect +image=$(BUILD)/tests/$(GATES_TEST).hex +boot=$${boot:-0} +out=$@ \
		> $(GATES_BUILD)/$(GATES_TEST).expect.log 2>&1 \
		|| { cat $(GATES_BUILD)/$(GATES_TEST).expect.log; rm -f $@; exit 1; }
	@cat $(GATES_BUILD)/$(GATES_TEST).expect.log

# reset from unknown state, then the program, in icarus
gates_sim = mkdir -p $(GATES_BUILD)/$(1) && \
	echo "iverilog: tb_gates on $(2)" && \
	{ $(IVERILOG) -g2012 -o $(GATES_BUILD)/$(1)/sim.vvp $(3) $(GATES_RAMS) dv/gates/tb_gates.v \
		> $(GATES_BUILD)/$(1)/build.log 2>&1 \
		|| { grep -v "sorry: ifnone" $(GATES_BUILD)/$(1)/build.log | tail -n 20; echo "build of tb_gates failed"; exit 1; }; } && \
	boot=$$($(LIST_LINES) | awk '$$1 == "$(GATES_TEST)" {print $$3}'); \
	$(VVP) -n $(GATES_BUILD)/$(1)/sim.vvp +expect=$(GATES_BUILD)/$(GATES_TEST).expect +boot=$${boot:-0} \
		+cycles=$(GATES_CYCLES) > $(GATES_BUILD)/$(1)/$(GATES_TEST).log 2>&1; \
	status=$$?; grep -v "^ERROR" $(GATES_BUILD)/$(1)/$(GATES_TEST).log | tail -n 8; \
	grep -m 20 "^ERROR" $(GATES_BUILD)/$(1)/$(GATES_TEST).log; \
	test $$status -eq 0 && grep -q "^RESET PASSED" $(GATES_BUILD)/$(1)/$(GATES_TEST).log \
		&& grep -q "^TEST PASSED" $(GATES_BUILD)/$(1)/$(GATES_TEST).log \
		|| { echo "gates: $(GATES_TEST) failed on $(2)"; exit 1; }

# the netlist with the cell models of the platform
gates-run: gates-netlist $(GATES_BUILD)/$(GATES_TEST).expect
	@$(call gates_sim,sim,$(GATES_NETLIST),$(GATES_CELLS) $(GATES_NETLIST))

# the same testbench on the RTL with the macros mapped, which checks the testbench
gates-rtl: $(SYN_FILES) $(GATES_BUILD)/$(GATES_TEST).expect
	@$(call gates_sim,rtl,the RTL,-DDKD_RAM_MACRO -I$(INC) $$(cat $(SYN_FILES)))

# The RTL in Icarus takes one branch of an if or case on an unknown select,
# so gates-rtl cannot see an unknown value reach a control register. Here
# yosys elaborates the RTL to word-level cells and turns every if, case,
# enable, synchronous reset and memory into multiplexers, whose output is
# unknown where an unknown select picks between different values, as in the
# netlist. The macros stay the models of dv/gates.
GATES_XSIM_YS = read_verilog -lib $(GATES_RAMS); \
	read_slang -DDKD_RAM_MACRO -I$(INC) -f $(TOP_F) --top $(TOP); \
	hierarchy -check -top $(TOP); \
	proc; flatten; opt_clean; \
	memory -nomap; memory_map; opt_clean; \
	pmuxtree; bwmuxmap; dffunmap; opt_clean; \
	write_verilog -noattr $(GATES_BUILD)/xsim/$(TOP)_xsim.v

gates-xsim: $(GATES_BUILD)/$(GATES_TEST).expect
	@mkdir -p $(GATES_BUILD)/xsim
	@$(YOSYS) -q -l $(GATES_BUILD)/xsim/yosys.log -p '$(GATES_XSIM_YS)' > /dev/null \
		|| { tail -n 20 $(GATES_BUILD)/xsim/yosys.log; echo "gates-xsim: yosys failed"; exit 1; }
	@$(call gates_sim,xsim,the RTL with unknown selects kept unknown,$(GATES_BUILD)/xsim/$(TOP)_xsim.v)
