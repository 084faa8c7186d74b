# Line, branch and cover-point coverage of the last test run

# Every model of make test carries the instrumentation (see COVERAGE in the
# Makefile), and each test leaves its counts in build/coverage/data. This target
# only merges and reports them. A test whose data is missing or older than its
# binary runs again first, unless COVERAGE_RERUN=0, which fails instead.
COVERAGE_RERUN ?= 1

# Test name patterns that limit the report to a subset of the list, for example
# COVERAGE_TESTS='small.share* small.sockets*'. A subset misses points that the
# rest of the list reaches, so only the full list measures the requirement.
COVERAGE_TESTS ?=

.PHONY: coverage
coverage:
	@$(PYTHON) dv/coverage/run_coverage --jobs $(JOBS) --build $(BUILD) --rerun $(COVERAGE_RERUN) \
	    $(foreach pattern,$(COVERAGE_TESTS),--tests '$(pattern)')
