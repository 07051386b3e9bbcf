# Line and branch coverage of rtl/ under Verilator, from every unit and top-level test

COVERAGE_TARGET ?= 90

.PHONY: coverage

coverage:
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs $(JOBS) \
	  --verilator $(VERILATOR) --target $(COVERAGE_TARGET) \
	  --exclusions dv/coverage/exclusions $(TESTS) $(TOP_TESTS)
