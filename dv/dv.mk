# Top-level test targets

TEST_JOBS ?= 8
TESTS ?=
test_selection = $(if $(TESTS),--tests "$(TESTS)")

.PHONY: test test-verilator test-slow

test:
	python3 dv/run_tests.py --simulator sim --jobs $(TEST_JOBS) $(test_selection)

test-verilator:
	python3 dv/run_tests.py --simulator verilator --jobs $(TEST_JOBS) $(test_selection)

test-slow:
	python3 dv/run_tests.py --simulator sim --jobs $(TEST_JOBS) --list dv/tests_slow.txt $(test_selection)
