# Formal proofs, included by the Makefile

FORMAL_DIR := dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_JOBS := $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))

.PHONY: formal

# A job passes only when SymbiYosys exits 0 and its status file reads PASS, so an
# undecided proof or a tool error counts as a failure. The jobs run from their own folder
# because the [files] paths of a .sby file are taken from the working directory.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@pass=0; fail=0; \
	for job in $(FORMAL_JOBS); do \
	  out=$(abspath $(FORMAL_BUILD))/$$job; \
	  ( cd $(FORMAL_DIR) && sby -f $$job.sby -d $$out ) > $(FORMAL_BUILD)/$$job.log 2>&1; \
	  status=$$?; \
	  if [ $$status -eq 0 ] && grep -q '^PASS' $$out/status 2>/dev/null; then \
	    echo "$$job: PASS"; pass=$$((pass + 1)); \
	  else \
	    echo "$$job: FAIL (exit $$status), log in $(FORMAL_BUILD)/$$job.log"; \
	    grep -E 'failed assertion|counterexample trace|ERROR' $(FORMAL_BUILD)/$$job.log | head -n 5; \
	    fail=$$((fail + 1)); \
	  fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ] && [ $$pass -gt 0 ]
