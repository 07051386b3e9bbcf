# Commands of the simulator, synthesis, router and equivalence checker.
# The rest of the build names only these variables.

SIM        ?= poppy sim
SIM_FLAGS  ?= --timescale 1ns/1ps
SIM_SEED    = --seed
# Random initial state of one module; @SEED@ and @MODULE@ are filled in per test
SIM_RANDOM_INIT ?= --two-state=random:@SEED@ --two-state-module @MODULE@

ELAB       ?= gatesyn lint
ELAB_FLAGS ?= --rules chip --no-latches

SYNTH      ?= gatesyn
EQUIV      ?= eqcheck
PNR        ?= laypnr

TOOL_CHECK = poppy gatesyn
