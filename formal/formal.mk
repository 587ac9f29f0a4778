SBY ?= sby
FORMAL_ROOT ?= formal
FORMAL_TIMEOUT ?= 900
FORMAL_SBY := $(sort $(wildcard $(FORMAL_ROOT)/*/*.sby))
FORMAL_NAMES := $(patsubst $(FORMAL_ROOT)/%.sby,%,$(FORMAL_SBY))

# Proofs that fail on the current RTL for a reason given in the README known
# issues, as folder/file or folder/file/task. They still run and their result
# is printed, but they do not fail the target. A known proof that passes is
# reported so that it can be taken off the list.
FORMAL_KNOWN ?=

.PHONY: formal $(FORMAL_NAMES:%=formal-%)

# One target per .sby file, so that make -j runs the files side by side. The
# recipe is marked recursive because sby takes its task slots from the make
# jobserver, which keeps every proof process within the -j limit.
$(FORMAL_NAMES:%=formal-%): formal-%:
	+@cd $(FORMAL_ROOT)/$(*D) && echo "formal: $*.sby" && rm -rf $(*F) $(*F)_*/ && \
	  { timeout $(FORMAL_TIMEOUT) $(SBY) -f $(*F).sby > $(*F).log 2>&1 || true; }

# A task passes only if its status file starts with PASS, so a proof that errors, times
# out or never starts fails the target. A reachability task written as an assertion
# that the condition never holds sets expect fail, and passes only with its trace.
formal: $(FORMAL_NAMES:%=formal-%)
	@fail=0; known=' $(strip $(FORMAL_KNOWN)) '; \
	printf '%-30s %-18s %-16s %s\n' proof engine depth result; \
	for path in $(FORMAL_SBY); do \
	  unit=$$(basename $$(dirname $$path)); file=$$(basename $$path); base=$${file%.sby}; \
	  tasks=$$(cd $(FORMAL_ROOT)/$$unit && $(SBY) --dumptasks $$file); \
	  for task in $${tasks:-.}; do \
	    if [ "$$task" = . ]; then dir=$$base; name=$$unit/$$base; task=; \
	    else dir=$${base}_$$task; name=$$unit/$$base/$$task; fi; \
	    cfg=$$(cd $(FORMAL_ROOT)/$$unit && $(SBY) --dumpcfg $$file $$task); \
	    engine=$$(printf '%s\n' "$$cfg" | awk '/^\[/ {sec = $$0; next} \
	      sec == "[engines]" && NF {print $$1 "-" $$2; exit}'); \
	    depth=$$(printf '%s\n' "$$cfg" | awk '/^\[/ {sec = $$0; next} \
	      sec == "[options]" && $$1 == "mode" {mode = $$2} \
	      sec == "[options]" && $$1 == "depth" {depth = $$2} \
	      END {if (mode == "prove") print "unbounded"; \
	        else print mode " " (depth == "" ? 20 : depth)}'); \
	    expect=$$(printf '%s\n' "$$cfg" | awk '/^\[/ {sec = $$0; next} \
	      sec == "[options]" && $$1 == "expect" {print toupper($$2); exit}'); \
	    expect=$${expect:-PASS}; \
	    result=$$(awk '{print $$1; exit}' $(FORMAL_ROOT)/$$unit/$$dir/status 2>/dev/null); \
	    result=$${result:-NONE}; \
	    ok=0; [ "$$result" = "$$expect" ] && ok=1; \
	    [ "$$expect" = PASS ] || result="$$result (expected)"; \
	    case "$$known" in \
	      *" $$name "*|*" $$unit/$$base "*) result="$$result (known)";; \
	      *) [ $$ok -eq 1 ] || fail=1;; \
	    esac; \
	    printf '%-30s %-18s %-16s %s\n' $$name $$engine "$$depth" "$$result"; \
	  done; \
	done; \
	if [ $$fail -ne 0 ]; then echo "formal: failed, logs beside the .sby files in $(FORMAL_ROOT)"; exit 1; fi; \
	echo "formal: every proof passed or is listed in FORMAL_KNOWN"
