SHELL := /bin/bash
.DEFAULT_GOAL := test

# compile jobs of each testbench build when make runs without -j
NPROC ?= $(shell nproc)
TOP_NPROC ?= $(NPROC)
# simulations run one per core
TEST_JOBS ?= $(shell nproc)
BUILD := build
TOP_F ?= rtl/dkd_top.f
TOP ?= dkd_top
INC := rtl/include
TB_F := dv/tb/files.f
TEST_LIST := dv/tests/list.txt
CASES := dv/tests/cases
SCRIPTS := dv/scripts

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
CROSS ?= riscv64-unknown-elf-

# simulation builds, warnings are the lint target's job. SIM_OPT applies to
# the code that runs every cycle. At -O2 the top-level testbench takes twice
# the compiler time and its tests run about as fast as at -O1. Constructors,
# coverage tables and initial processes run once and are compiled unoptimized
SIM_OPT ?= -O1
VERILATOR_FLAGS ?=
VSIM_FLAGS := --main --exe --timing --assert -Wno-fatal -I$(INC) --output-groups 0 \
	--x-assign unique --x-initial unique $(VERILATOR_FLAGS)

# verilate, move the initial processes to the unoptimized classes, compile.
# The compilers join the job slots of make -j, or run NPROC at a time
SIM_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(1))

# with ccache installed, a compile seen before in this tree or in a mutant
# copy of it, such as the verilator runtime of every build, is not repeated
OBJCACHE ?= $(shell command -v ccache)
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache

define VERILATE
@rm -f $@
@mkdir -p $(@D)
@echo "verilator: $(2)"
+@{ $(VERILATOR) $(VSIM_FLAGS) $(1) --top-module $(2) -Mdir $(@D) -o Vtb \
	&& $(PYTHON) $(SCRIPTS)/cold_classes.py $(@D)/V$(2)_classes.mk \
	&& $(MAKE) --no-print-directory -C $(@D) -f V$(2).mk $(call SIM_JOBS,$(3)) \
		OPT_FAST=$(SIM_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O2 OBJCACHE=$(OBJCACHE) Vtb; } > $(@D)/build.log 2>&1 \
	|| { tail -n 40 $(@D)/build.log; echo "build of $(2) failed"; exit 1; }
endef

VLINT_WAIVERS := $(wildcard dv/lint/*.vlt)
SLANG_WAIVERS := $(shell test -f dv/lint/slang.txt && grep -v '^\#' dv/lint/slang.txt)

# shipped RTL is kept in the default style of verible-verilog-format (column
# limit 100, 2-space indent). failsafe_success is turned off because the tool
# otherwise exits 0 on a file that it cannot read or parse
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_FLAGS := --failsafe_success=false
RTL_FILES = $(sort $(shell awk 'NF && $$1 !~ /^([-+\#]|\/\/)/ {print $$1}' rtl/*.f) \
	$(wildcard $(INC)/*.v $(INC)/*.vh))

# programs
ASM_FLAGS := -march=rv32ima_zicsr_zifencei -mabi=ilp32 -nostdlib -nostartfiles -static \
	-I$(CASES)/include -Wl,--no-relax -T dv/tests/link.ld
C_FLAGS := -march=rv32im -mabi=ilp32 -O2 -nostdlib -ffreestanding -mno-relax \
	-mcmodel=medlow -fno-pic -fno-tree-loop-distribute-patterns

LIST_LINES := grep -v '^[[:space:]]*\#' $(TEST_LIST) | awk 'NF >= 2'
IMAGES := $(sort $(shell $(LIST_LINES) | awk '$$2 != "-" {print $$2}'))
QEMU_IMAGES := $(sort $(shell $(LIST_LINES) | awk '{for (i = 6; i <= NF; i++) if ($$i == "qemu") print $$2}'))
HEX_FILES := $(IMAGES:%=$(BUILD)/tests/%.hex)
QEMU_LOGS := $(QEMU_IMAGES:%=$(BUILD)/tests/%.qemu.log)

UNITS := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))

# the longest builds first, so that make -j starts them before the short ones
SLOW_UNITS := $(filter fetch dcache lsu merge,$(UNITS))
ORDERED_UNITS := $(SLOW_UNITS) $(filter-out $(SLOW_UNITS),$(UNITS))

.PHONY: lint test elab coverage coverage-report images qemu-refs unit-bins top-bin cov-bins mutants mutants-ci clean FORCE
.SECONDARY:

# lint

lint:
	@test -f $(TOP_F) || { echo "lint: $(TOP_F) is missing"; exit 1; }
	$(VERILATOR) --lint-only -Wall -I$(INC) $(VLINT_WAIVERS) -f $(TOP_F) --top-module $(TOP)
	$(SLANG) -I$(INC) -f $(TOP_F) --top $(TOP) -Werror $(SLANG_WAIVERS)
	@echo "lint: $(TOP) passed verilator -Wall and slang"
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint: $(VERIBLE_FORMAT) is not on the PATH"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@status=0; \
	[ -n "$(RTL_FILES)" ] || { echo "lint: no RTL files found through rtl/*.f"; exit 1; }; \
	for file in $(RTL_FILES); do \
		if [ ! -f "$$file" ]; then \
			echo "lint: $$file is listed but missing"; status=1; \
		elif ! $(VERIBLE_FORMAT) $(VERIBLE_FLAGS) "$$file" > $(BUILD)/lint/formatted.v 2> $(BUILD)/lint/format.log; then \
			echo "lint: $(VERIBLE_FORMAT) failed on $$file"; cat $(BUILD)/lint/format.log; status=1; \
		elif ! cmp -s $(BUILD)/lint/formatted.v "$$file"; then \
			echo "lint: $$file is not formatted, run $(VERIBLE_FORMAT) --inplace $$file"; status=1; \
		fi; \
	done; \
	[ $$status -eq 0 ] || exit 1; \
	echo "lint: $(words $(RTL_FILES)) RTL files unchanged by $(VERIBLE_FORMAT)"

# elaboration checks. opt_clean first removes the unread registers that
# yosys-slang infers for loop variables of clocked blocks

ELAB_YS := read_slang -I$(INC) -f $(TOP_F) --top $(TOP); \
	hierarchy -check -top $(TOP); \
	proc; \
	flatten; \
	opt_clean; \
	tee -o $(BUILD)/elab/stat.txt stat; \
	check -assert -nolatches

elab:
	@test -f $(TOP_F) || { echo "elab: $(TOP_F) is missing"; exit 1; }
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -p '$(ELAB_YS)'
	@echo "elab: $(TOP) flattened to $$(awk '$$2 == "cells" {print $$1; exit}' $(BUILD)/elab/stat.txt) cells"
	@echo "elab: checked for latches, combinational loops, undriven and multiply driven nets, none found"

# simulation builds

unit-bins: $(ORDERED_UNITS:%=$(BUILD)/unit/%/Vtb)

top-bin: $(BUILD)/top/Vtb

$(BUILD)/unit/%/Vtb: FORCE
	$(call VERILATE,-j $(NPROC) -f dv/unit/$*/files.f,tb_$*,$(NPROC))

$(BUILD)/top/Vtb: FORCE
	@test -f $(TOP_F) || { echo "$(TOP_F) is missing"; exit 1; }
	@test -f $(TB_F) || { echo "$(TB_F) is missing"; exit 1; }
	$(call VERILATE,-j $(TOP_NPROC) -f $(TOP_F) -f $(TB_F),tb_top,$(TOP_NPROC))

# program images

images: $(HEX_FILES)

qemu-refs: $(QEMU_LOGS)

$(BUILD)/tests/%.elf: $(CASES)/%.S $(CASES)/include/dkd_pkt.inc dv/tests/link.ld
	@mkdir -p $(@D)
	$(CROSS)gcc $(ASM_FLAGS) -o $@ $<

# random programs: primary only, four contexts, and four contexts with a
# primary that stays off the bus
$(BUILD)/tests/rand_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* -o $@

$(BUILD)/tests/randmt_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --contexts 4 -o $@

$(BUILD)/tests/randiso_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --contexts 4 --no-primary-device -o $@

# four contexts with create, join and exit, and the same with a primary off
# the bus
$(BUILD)/tests/randthr_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --threads -o $@

$(BUILD)/tests/randthriso_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --threads --no-primary-device -o $@

# the same with code in the cacheable region: the primary alone, and the
# secondaries of four contexts
$(BUILD)/tests/randc_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --cached 0 -o $@

$(BUILD)/tests/randmtc_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --contexts 4 --cached 1,2,3 -o $@

$(BUILD)/tests/randisoc_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --contexts 4 --no-primary-device --cached 1,2,3 -o $@

# four contexts in u mode under the mpu, and the same with a primary off the bus
$(BUILD)/tests/randuser_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --contexts 4 --user -o $@

$(BUILD)/tests/randisouser_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --contexts 4 --no-primary-device --user -o $@

# four contexts with data in the cacheable region, and the same with the
# primary's data in the d-tcm
$(BUILD)/tests/randcache_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --contexts 4 --cacheable -o $@

$(BUILD)/tests/randisocache_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --contexts 4 --no-primary-device --cacheable -o $@

# four contexts for debug and interrupt traffic on split secondary packets
$(BUILD)/tests/randdbg_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --debug --packets 800 -o $@

# the same with context 3 halted and resumed by the primary's stores
$(BUILD)/tests/randdbgp_%.S: $(SCRIPTS)/randgen.py
	@mkdir -p $(@D)
	$(PYTHON) $(SCRIPTS)/randgen.py --seed $* --debug --program-halts --packets 550 -o $@

$(BUILD)/tests/rand%.elf: $(BUILD)/tests/rand%.S $(CASES)/include/dkd_pkt.inc dv/tests/link.ld
	$(CROSS)gcc $(ASM_FLAGS) -o $@ $<

$(BUILD)/tests/%.s: $(CASES)/%.c
	@mkdir -p $(@D)
	$(CROSS)gcc $(C_FLAGS) -S -o $@ $<

$(BUILD)/tests/%.pkt.S: $(BUILD)/tests/%.s $(SCRIPTS)/packetize.py
	$(PYTHON) $(SCRIPTS)/packetize.py $< -o $@

$(BUILD)/tests/%.elf: $(BUILD)/tests/%.pkt.S $(CASES)/include/crt0.S $(CASES)/include/dkd_pkt.inc dv/tests/link.ld
	$(CROSS)gcc $(ASM_FLAGS) -o $@ $(CASES)/include/crt0.S $<

# c programs with all their code in the cacheable region
$(BUILD)/tests/%_cached.elf: $(BUILD)/tests/%.pkt.S $(CASES)/include/crt0.S $(CASES)/include/dkd_pkt.inc dv/tests/link_cached.ld
	$(CROSS)gcc $(subst dv/tests/link.ld,dv/tests/link_cached.ld,$(ASM_FLAGS)) -o $@ $(CASES)/include/crt0.S $<

$(BUILD)/tests/%.hex: $(BUILD)/tests/%.elf $(SCRIPTS)/mkimage.py
	$(PYTHON) $(SCRIPTS)/mkimage.py $< -o $@

$(BUILD)/tests/%.qemu.log: $(BUILD)/tests/%.elf $(SCRIPTS)/qemu_log.py
	$(PYTHON) $(SCRIPTS)/qemu_log.py trace $< -o $@

# tests. With COVERAGE=1 the tests run on the builds with coverage counters,
# and a later make coverage with COVERAGE=1 reports the counts of that run
# instead of running every test again

COV_BUILD := $(BUILD)/cov
COV_FLAGS := --coverage-line --coverage-user dv/tb/coverage.vlt
COVERAGE ?= 0

# the coverage builds share the program images of the plain ones
LINK_TESTS = mkdir -p $(COV_BUILD) && ln -sfn ../tests $(COV_BUILD)/tests

ifeq ($(COVERAGE),1)
TEST_BUILD := $(COV_BUILD)
TEST_BINS := cov-bins
else
TEST_BUILD := $(BUILD)
TEST_BINS := top-bin unit-bins
endif

test:
	-@$(MAKE) --no-print-directory -k $(TEST_BINS) images qemu-refs
	@rm -rf $(TEST_BUILD)/run
	@if [ -d $(TEST_BUILD)/unit ]; then find $(TEST_BUILD)/unit -name coverage.dat -delete; fi
	@$(LINK_TESTS)
	$(PYTHON) $(SCRIPTS)/run_tests.py --build $(TEST_BUILD) --list $(TEST_LIST) --jobs $(TEST_JOBS)

# coverage: line, branch and cover-point counts of every test, merged

cov-bins: $(COV_BUILD)/top/Vtb $(ORDERED_UNITS:%=$(COV_BUILD)/unit/%/Vtb)

$(COV_BUILD)/unit/%/Vtb: FORCE
	$(call VERILATE,-j $(NPROC) $(COV_FLAGS) -f dv/unit/$*/files.f,tb_$*,$(NPROC))

$(COV_BUILD)/top/Vtb: FORCE
	@test -f $(TOP_F) || { echo "$(TOP_F) is missing"; exit 1; }
	@test -f $(TB_F) || { echo "$(TB_F) is missing"; exit 1; }
	$(call VERILATE,-j $(TOP_NPROC) $(COV_FLAGS) -f $(TOP_F) -f $(TB_F),tb_top,$(TOP_NPROC))

# failing tests are reported by make test, so only the figures decide here
ifeq ($(COVERAGE),1)
coverage:
	@test -d $(COV_BUILD)/run || { echo "coverage: no run under $(COV_BUILD), make COVERAGE=1 test first"; exit 1; }
	$(MAKE) --no-print-directory coverage-report
else
coverage: images qemu-refs
	$(MAKE) --no-print-directory cov-bins
	@rm -rf $(COV_BUILD)/run
	@find $(COV_BUILD)/unit -name coverage.dat -delete
	@$(LINK_TESTS)
	-$(PYTHON) $(SCRIPTS)/run_tests.py --build $(COV_BUILD) --list $(TEST_LIST) --jobs $(TEST_JOBS) > $(COV_BUILD)/runs.log 2>&1
	@tail -n 1 $(COV_BUILD)/runs.log
	$(MAKE) --no-print-directory coverage-report
endif

coverage-report:
	cd $(COV_BUILD) && $(PYTHON) $(CURDIR)/$(SCRIPTS)/coverage.py --waivers $(CURDIR)/dv/coverage_waivers.txt \
		--cover-points $(CURDIR)/dv/cover_points.txt --sources $(CURDIR)/$(TOP_F) \
		$$(find unit run -name coverage.dat)

# mutants, applied to copies under build/mutants

mutants: images
	@$(LINK_TESTS)
	$(PYTHON) $(SCRIPTS)/mutants.py run --all --baseline-build $(TEST_BUILD)

mutants-ci: images
	@$(LINK_TESTS)
	$(PYTHON) $(SCRIPTS)/mutants.py run --enabled dv/mutants_enabled.txt --baseline-build $(TEST_BUILD)

clean:
	rm -rf $(BUILD)

FORCE:

# proofs, models and the physical flow, outside the per-landing checks

include formal/formal.mk
include syn/syn.mk
include dv/gates/gates.mk

.PHONY: model
model:
	bash model/run.sh
