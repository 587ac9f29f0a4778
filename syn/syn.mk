SYN_BUILD ?= build/syn
SYN_CORES ?= 4
SYN_TOP ?= dkd_top
# Units past 40,000 cells are laid out as their submodules. One layout serves
# every instance of a module, and the glue logic of a unit between its
# submodules is not laid out on its own. A predictor half (dkd_bpred) is a
# submodule of dkd_fetch_port and is laid out inside it.
PNR_LSU := dkd_dcache dkd_dtcm dkd_stbuf dkd_lsu_ex dkd_lsu_io dkd_lsu_resv dkd_lsu_wait
PNR_FETCH := dkd_icache dkd_itcm dkd_pktbuf dkd_fetch_port
PNR_PIPE := dkd_pipe_rd dkd_regbank dkd_opcap dkd_bypass dkd_mpu dkd_mac dkd_div dkd_pipe_ex1 dkd_pipe_ex2 dkd_trap
PNR_BLOCKS ?= dkd_apb_regs dkd_axi_master dkd_axi_slave dkd_merge dkd_sched \
	$(PNR_LSU) $(PNR_FETCH) $(PNR_PIPE)

SYN_ROOT := $(CURDIR)
SYN_FILES := $(SYN_BUILD)/files.lst

# flow call for one block, its results under build/syn/<block>
syn_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk \
	WORK_HOME=$(SYN_ROOT)/$(SYN_BUILD)/$(1) \
	DKD_BLOCK=$(1) \
	NUM_CORES=$(SYN_CORES)

# report lines that every summary must hold
SYN_KEYS := setup_wc hold_wc setup_bc hold_bc cells area
PNR_KEYS := $(SYN_KEYS) macros utilization drc routed

syn_check = for key in $(2); do \
	grep -q "^$$key " $(1) || { echo "$(1): $$key is missing"; exit 1; }; \
	done

syn_negative = grep -E '^(setup|hold)_(wc|bc) +-' $(1)

.PHONY: synth pnr syn-files syn-flow-home FORCE

syn-flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME does not name the OpenROAD flow"; exit 1; }

# flattened file list, first occurrence kept
syn-files: $(SYN_FILES)

$(SYN_FILES): FORCE
	@mkdir -p $(@D)
	@flatten() { \
		while read -r line; do \
			case "$$line" in \
				-f\ *) test -f "$${line#-f }" || { echo "$${line#-f } is missing" >&2; exit 1; }; \
					flatten < "$${line#-f }" || exit 1 ;; \
				rtl/*.v) echo "$$line" ;; \
			esac; \
		done; \
	}; \
	flatten < rtl/dkd_top.f | awk '!seen[$$0]++' > $@.tmp
	@while read -r file; do test -f "$$file" || { echo "$$file is missing"; exit 1; }; done < $@.tmp
	@mv $@.tmp $@
	@echo "syn: $$(wc -l < $@) files in $@"

# synthesis and timing at both corners, one block
synth: synth-$(SYN_TOP)

# The flow's make rules did not notice an RTL change below an earlier result,
# so every synthesis starts from an empty block directory.
synth-%: syn-flow-home $(SYN_FILES)
	rm -rf $(SYN_BUILD)/$*
	$(call syn_flow,$*) synth
	@rm -f $(SYN_BUILD)/$*/summary.txt
	$(call syn_flow,$*) run RUN_SCRIPT=$(SYN_ROOT)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_3_timing
	@$(call syn_check,$(SYN_BUILD)/$*/summary.txt,$(SYN_KEYS))
	@cat $(SYN_BUILD)/$*/summary.txt
	@if $(call syn_negative,$(SYN_BUILD)/$*/summary.txt) > /dev/null; then echo "$*: negative slack, see $(SYN_BUILD)/$*/timing.txt"; fi

# layout unit by unit, to routed and checked
pnr: $(PNR_BLOCKS:%=pnr-%)

pnr-%: syn-flow-home $(SYN_FILES)
	$(call syn_flow,$*) route
	@rm -f $(SYN_BUILD)/$*/summary_route.txt
	$(call syn_flow,$*) run RUN_SCRIPT=$(SYN_ROOT)/syn/route_check.tcl RUN_LOG_NAME_STEM=5_4_check
	@$(call syn_check,$(SYN_BUILD)/$*/summary_route.txt,$(PNR_KEYS))
	@if $(call syn_negative,$(SYN_BUILD)/$*/summary_route.txt); then echo "$*: negative slack"; exit 1; fi
	@if ! grep -qx 'drc 0' $(SYN_BUILD)/$*/summary_route.txt; then echo "$*: router DRC violations"; exit 1; fi
	@if ! grep -qx 'routed 1' $(SYN_BUILD)/$*/summary_route.txt; then echo "$*: unrouted nets"; exit 1; fi
	@cat $(SYN_BUILD)/$*/summary_route.txt

FORCE:
