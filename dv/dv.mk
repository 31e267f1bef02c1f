# Test and coverage targets

TEST_JOBS ?= 8
TESTS ?=
COVERAGE_RUNS ?= passed
test_selection = $(if $(TESTS),--tests "$(TESTS)")

.PHONY: test test-verilator coverage

test:
	python3 dv/run_tests.py --simulator sim --jobs $(TEST_JOBS) $(test_selection)

test-verilator:
	python3 dv/run_tests.py --simulator verilator --jobs $(TEST_JOBS) $(test_selection)

coverage:
	python3 dv/run_tests.py --simulator verilator --coverage --coverage-runs $(COVERAGE_RUNS) --jobs $(TEST_JOBS) \
	  $(test_selection)
