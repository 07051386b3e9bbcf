# Mutant runs: deliberate one-line RTL faults, each against its catching test

MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_SEED  ?= pintle-tsn-mutants
MUTANT_UNITS ?= all
EQY          ?= eqy

.PHONY: mutants mutants-prove mutants-draw

# Rows of the units in MUTANT_UNITS, every row by default
mutants: tool-check
	mkdir -p $(BUILD)/mut
	cat $(TESTS) $(TOP_TESTS) > $(BUILD)/mut/all.list
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" SLANG="$(SLANG)" EQY="$(EQY)" \
	  python3 dv/mutants/run_mutants.py --table $(MUTANT_TABLE) --tests $(BUILD)/mut/all.list \
	  --build $(BUILD)/mut --jobs $(JOBS) --units "$(MUTANT_UNITS)"

# Also proves again, with eqy, the rows listed as equivalent
mutants-prove: tool-check
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" SLANG="$(SLANG)" EQY="$(EQY)" \
	  python3 dv/mutants/run_mutants.py --table $(MUTANT_TABLE) --tests $(TESTS) \
	  --build $(BUILD)/mut --jobs $(JOBS) --units "$(MUTANT_UNITS)" --reprove

# Adds rows until the table holds 15 control and 15 data faults
mutants-draw:
	python3 dv/mutants/draw_mutants.py --table $(MUTANT_TABLE) --tests $(TESTS) \
	  --build $(BUILD)/mut --seed $(MUTANT_SEED)
