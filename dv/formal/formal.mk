# Formal proofs of the common wrappers, run by SymbiYosys
# Each entry is name:sby-file[:task]

FORMAL_BUILD  ?= $(BUILD)/formal
FORMAL_PROOFS := fifo:ptl_fifo.sby \
                 async_fifo:ptl_async_fifo.sby \
                 frame_fifo:ptl_frame_fifo.sby:one_bank \
                 frame_fifo_banks:ptl_frame_fifo.sby:banks \
                 rr_arb:ptl_rr_arb.sby \
                 ingress_pick:ptl_ingress_pick.sby \
                 stats_drops:ptl_stats_drops.sby:handshake \
                 stats_drops_fair:ptl_stats_drops.sby:fair \
                 secded_13:ptl_secded.sby:w13 \
                 secded_64:ptl_secded.sby:w64 \
                 credit_tx_clamp:ptl_credit_tx.sby:clamp \
                 credit_tx_rules:ptl_credit_tx.sby:rules \
                 bufmgr_freelist:ptl_bufmgr_freelist.sby \
                 eqm:ptl_eqm.sby \
                 eqm_push:ptl_eqm_push.sby \
                 eqm_one_copy:ptl_eqm_faults.sby:one \
                 eqm_cut:ptl_eqm_faults.sby:cut \
                 frer:ptl_frer.sby \
                 frer_resets:ptl_frer_resets.sby \
                 frer_ram:ptl_frer_ram.sby

.PHONY: formal

formal:
	@command -v sby >/dev/null || { echo "missing tool: sby"; exit 1; }
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  set -- $$(echo $$proof | tr ':' ' '); \
	  dv/formal/run_proof.sh $(FORMAL_BUILD) $$1 $$2 $$3 || failed=1; \
	done; \
	exit $$failed
