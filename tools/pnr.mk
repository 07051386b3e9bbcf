# Layout of the blocks of syn/blocks.mk: gatesyn, the OpenROAD flow on
# laypnr, the report check and eqcheck of each routed netlist.
#   make pnr                     every block of PNR_BLOCKS
#   make pnr PNR_BLOCKS=fdb      one block
#   make eqcheck                 equivalence only, on layouts already built
#   make eqcheck-synth           gatesyn and eqcheck of its netlist, no layout
# A block with parts in PTL_SPLIT_ptl_<block> keeps them as modules through
# gatesyn and layout, and each part of its netlist is proved alone.
#   make eqcheck-split PNR_BLOCKS=credit
#                                the block's sub-units of syn/blocks.mk proved
#                                alone, the rest with them as black boxes

include syn/blocks.mk

PNR_DIR     ?= $(BUILD)/pnr
PNR_THREADS ?= 4
PNR_SCRIPT  := tools/layout_block.sh
pnr_empty   :=
pnr_space   := $(pnr_empty) $(pnr_empty)
# Each block with its top module, its sizes and the parts it is proved in,
# each list joined by '+', as fdb:ptl_fdb:SETS=128+VLANS=512: or
# credit:ptl_credit::ptl_credit_grant+ptl_credit_tx+ptl_credit_window
pnr_join     = $(subst $(pnr_space),+,$(strip $(1)))
PNR_SPECS    = $(foreach block,$(PNR_BLOCKS),$(block):$(or $(PTL_TOP_ptl_$(block)),ptl_$(block)):$(call pnr_join,$(PTL_SIZE_ptl_$(block))):$(call pnr_join,$(PTL_SPLIT_ptl_$(block))))

.PHONY: pnr eqcheck eqcheck-synth eqcheck-split

# Every block runs even if one fails, and the target fails at the end
define pnr_run
	@mkdir -p $(PNR_DIR); failed=0; \
	for spec in $(PNR_SPECS); do \
	  block=$${spec%%:*}; rest=$${spec#*:}; top=$${rest%%:*}; rest=$${rest#*:}; \
	  sizes=$$(echo $${rest%%:*} | tr + ' '); parts=$$(echo $${rest#*:} | tr + ' '); \
	  PNR_THREADS=$(PNR_THREADS) PNR_TOP=$$top PNR_PARTS="$$parts" \
	    $(PNR_SCRIPT) $(1) $$block $(PNR_DIR)/$$block $$sizes \
	    > $(PNR_DIR)/$$block.$(1).txt 2>&1 || failed=1; \
	  cat $(PNR_DIR)/$$block.$(1).txt; \
	done; \
	echo "== $(1) summary"; \
	for block in $(PNR_BLOCKS); do \
	  grep -hE "^(PASS|FAIL) " $(PNR_DIR)/$$block.$(1).txt || echo "FAIL $$block: no result"; \
	done; \
	test $$failed -eq 0
endef

pnr: tool-check
	$(call pnr_run,all)

eqcheck: tool-check
	$(call pnr_run,eqcheck)

eqcheck-synth: tool-check
	$(call pnr_run,synth)

# Blocks of PNR_BLOCKS with sub-units in PTL_SPLIT_ptl_<block>, as
# credit:ptl_credit_grant+ptl_credit_tx. Their sizes are not applied.
SPLIT_SPECS = $(foreach block,$(PNR_BLOCKS),$(if $(PTL_SPLIT_ptl_$(block)),$(block):$(subst $(pnr_space),+,$(strip $(PTL_SPLIT_ptl_$(block))))))

eqcheck-split: tool-check
	@test -n "$(SPLIT_SPECS)" || { echo "eqcheck-split: no block of PNR_BLOCKS has sub-units"; exit 1; }
	@mkdir -p $(PNR_DIR); failed=0; \
	for spec in $(SPLIT_SPECS); do \
	  block=$${spec%%:*}; units=$$(echo $${spec#*:} | tr + ' '); \
	  PNR_THREADS=$(PNR_THREADS) tools/prove_split.sh ptl_$$block $(PNR_DIR)/$$block.split $$units \
	    > $(PNR_DIR)/$$block.split.txt 2>&1 || failed=1; \
	  cat $(PNR_DIR)/$$block.split.txt; \
	done; \
	test $$failed -eq 0
