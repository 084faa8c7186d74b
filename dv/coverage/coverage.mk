# Line, branch and cover-point coverage of the last test run

# Every model of make test carries the instrumentation (see COVERAGE in the
# Makefile), and each test leaves its counts in build/coverage/data. This target
# only merges and reports them. A test whose data is missing or older than its
# binary runs again first, unless COVERAGE_RERUN=0, which fails instead.
COVERAGE_RERUN ?= 1

.PHONY: coverage
coverage:
	@$(PYTHON) dv/coverage/run_coverage --jobs $(JOBS) --build $(BUILD) --rerun $(COVERAGE_RERUN)
