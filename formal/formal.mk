SBY ?= sby
FORMAL_DIR ?= formal/merge
FORMAL_TIMEOUT ?= 1800
FORMAL_FILES := $(notdir $(wildcard $(FORMAL_DIR)/*.sby))

.PHONY: formal $(FORMAL_FILES:%.sby=formal-%)

# One target per .sby file, so that make -j runs the files side by side. The
# recipe is marked recursive because sby takes its task slots from the make
# jobserver, which keeps every proof process within the -j limit.
$(FORMAL_FILES:%.sby=formal-%): formal-%:
	+@cd $(FORMAL_DIR) && echo "formal: $*.sby" && rm -rf $* $*_*/ && \
	  { timeout $(FORMAL_TIMEOUT) $(SBY) -f $*.sby > $*.log 2>&1 || true; }

# A task passes only if its status file starts with PASS, so a proof that errors, times
# out or never starts fails the target.
formal: $(FORMAL_FILES:%.sby=formal-%)
	@cd $(FORMAL_DIR) && fail=0; \
	printf '%-24s %-18s %-16s %s\n' proof engine depth result; \
	for file in *.sby; do \
	  base=$${file%.sby}; \
	  tasks=$$($(SBY) --dumptasks $$file); \
	  for task in $${tasks:-.}; do \
	    if [ "$$task" = . ]; then dir=$$base; name=$$base; task=; \
	    else dir=$${base}_$$task; name=$$base/$$task; fi; \
	    cfg=$$($(SBY) --dumpcfg $$file $$task); \
	    engine=$$(printf '%s\n' "$$cfg" | awk '/^\[/ {sec = $$0; next} \
	      sec == "[engines]" && NF {print $$1 "-" $$2; exit}'); \
	    depth=$$(printf '%s\n' "$$cfg" | awk '/^\[/ {sec = $$0; next} \
	      sec == "[options]" && $$1 == "mode" {mode = $$2} \
	      sec == "[options]" && $$1 == "depth" {depth = $$2} \
	      END {if (mode == "prove") print "unbounded"; \
	        else print mode " " (depth == "" ? 20 : depth)}'); \
	    result=$$(awk '{print $$1; exit}' $$dir/status 2>/dev/null); \
	    result=$${result:-NONE}; \
	    [ "$$result" = PASS ] || fail=1; \
	    printf '%-24s %-18s %-16s %s\n' $$name $$engine "$$depth" $$result; \
	  done; \
	done; \
	if [ $$fail -ne 0 ]; then echo "formal: failed, logs in $(FORMAL_DIR)"; exit 1; fi; \
	echo "formal: every proof passed"
