# Formal proofs, included by the top Makefile. Each task of a .sby file is a
# check of its own, formal/PROOF/TASK, so that make runs the tasks in
# parallel, and a check fails unless its task passes. Every task works in a
# folder of its own, because runs that share one also share a status database.

SBY ?= sby

FORMAL_SBY_ep := formal/ep/ep.sby
FORMAL_TASKS_ep := insert align insert_cover align_cover
FORMAL_SBY_fifo := formal/fifo/fifo.sby
FORMAL_TASKS_fifo := depth1 depth3 depth4

FORMAL_SBY_bae := formal/bae/bae.sby
FORMAL_TASKS_bae := stages items bits out_shape out_pick0 out_pick1 out_pick2 out_cover

FORMAL_SBY_rc_inflight := formal/rc_inflight/rc_inflight.sby
FORMAL_TASKS_rc_inflight := depth2 depth4 depth8
FORMAL_SBY_rc_fb := formal/rc_fb/rc_fb.sby
FORMAL_TASKS_rc_fb := slices2 slices4 cover

FORMAL_PROOFS := ep fifo bae rc_inflight rc_fb
FORMAL_CHECKS := $(foreach p,$(FORMAL_PROOFS),$(addprefix formal/$p/,$(FORMAL_TASKS_$p)))

formal_proof = $(firstword $(subst /, ,$1))
formal_task = $(lastword $(subst /, ,$1))

.PHONY: formal

formal: $(addprefix $(RESULTS)/,$(FORMAL_CHECKS))
	$(call summary,$(FORMAL_CHECKS))

$(RESULTS)/formal/%: FORCE
	$(call check,formal/$*,SBY='$(SBY)' TMPDIR=/tmp nice formal/sby_run.sh \
	  $(FORMAL_SBY_$(call formal_proof,$*)) $(abspath $(BUILD))/formal/$* $(call formal_task,$*))
