# Proofs, every job under dv/formal; a job with tasks must pass every task, and
# a job still running after FORMAL_TIMEOUT seconds fails
FORMAL_JOBS := $(wildcard dv/formal/*/*.sby)
FORMAL_TIMEOUT ?= 1800
formal:
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no jobs found under dv/formal"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@fail=0; for job in $(FORMAL_JOBS); do \
	  unit=$$(basename $$(dirname $$job)); name=$$(basename $$job .sby); \
	  out=$(BUILD)/formal/$$unit/$$name; mkdir -p $$(dirname $$out); \
	  echo "formal: $$unit/$$name"; \
	  if timeout $(FORMAL_TIMEOUT) $(SBY) -f --prefix $$out $$job > $$out.log 2>&1 && grep -q "DONE (PASS" $$out.log \
	     && ! grep -Eq "DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)" $$out.log; then \
	    echo "formal: $$unit/$$name PASS ($$(grep -c 'DONE (PASS' $$out.log) tasks)"; \
	  else echo "formal: $$unit/$$name FAIL (log in $$out.log)"; fail=1; fi; \
	done; exit $$fail
