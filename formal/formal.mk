SBY ?= sby
FORMAL_DIR ?= formal/merge
FORMAL_TIMEOUT ?= 1800

.PHONY: formal

# Every task of every .sby file in FORMAL_DIR runs there, each file under a time limit.
# A task passes only if its status file starts with PASS, so a proof that errors, times
# out or never starts fails the target.
formal:
	@cd $(FORMAL_DIR) && for file in *.sby; do \
	  echo "formal: $$file"; \
	  rm -rf $${file%.sby} $${file%.sby}_*/; \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -f $$file > $${file%.sby}.log 2>&1; \
	done; \
	fail=0; \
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
