# Line, branch and cover point coverage

COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_REPORT := $(COVERAGE_BUILD)/report.txt
COVERAGE_HOLES := $(COVERAGE_BUILD)/holes.txt
# A run of each shipped build must have left its counts
COVERAGE_BUILDS := test-top-main-verilator test-top-no-hst-verilator test-top-wander-absent-verilator

.PHONY: coverage coverage-clean coverage-report

# Run the Verilator halves that make check runs, then report
coverage: coverage-clean
	MAKEFLAGS= /usr/bin/time -f 'top-level Verilator builds: %e s, %U s user, %S s system' \
		$(MAKE) --no-print-directory -j 2 $(TOP_VERILATOR_BUILDS)
	status=0; \
	MAKEFLAGS= TEST_JOBS=$(CHECK_VERILATOR_JOBS) dv/run_tests.sh dv/testlist.txt top-verilator || status=1; \
	MAKEFLAGS= TEST_JOBS=$(CHECK_TEST_JOBS) dv/run_tests.sh dv/testlist.txt unit || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

coverage-clean:
	rm -rf $(COVERAGE_DATA)

# Judge the counts left by the Verilator runs so far
coverage-report:
	@echo "coverage: lines and branches of rtl/, cover points of the test plan"
	python3 dv/coverage/report.py --data $(COVERAGE_DATA) --exclusions dv/coverage/exclusions.txt \
		--plan doc/test_plan.rst --report $(COVERAGE_REPORT) --holes $(COVERAGE_HOLES) \
		$(foreach target,$(COVERAGE_BUILDS),--require $(target))
