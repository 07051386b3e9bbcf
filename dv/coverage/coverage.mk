# Line and branch coverage of rtl/ under Verilator, from every unit and top-level test,
# with the test plan's cover points of the hub

COVERAGE_TARGET ?= 90

# Limit of one test's run in seconds
COVERAGE_TIMEOUT ?= 1800

.PHONY: coverage

coverage:
	@for t in $(VERILATOR) verilator_coverage perl g++ python3 stdbuf; do \
	  command -v $$t >/dev/null || { echo "coverage: missing tool $$t"; exit 1; }; done
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS) \
	  --verilator $(VERILATOR) --target $(COVERAGE_TARGET) --timeout $(COVERAGE_TIMEOUT) \
	  --exclusions dv/coverage/exclusions $(TESTS) $(TOP_TESTS)
