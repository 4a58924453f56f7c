# Formal proofs, included by the top Makefile. Each check runs some tasks of
# one .sby file and fails unless every one of them passes.

SBY ?= sby

FORMAL_SBY_ep := formal/ep/ep.sby
FORMAL_TASKS_ep := insert align insert_cover align_cover
FORMAL_SBY_fifo := formal/fifo/fifo.sby
FORMAL_TASKS_fifo := depth1 depth3 depth4

FORMAL_SBY_bae := formal/bae/bae.sby
FORMAL_TASKS_bae := stages items bits out_shape out_pick0 out_pick1 out_pick2 out_cover

FORMAL_PROOFS := ep fifo bae
FORMAL_CHECKS := $(addprefix formal/,$(FORMAL_PROOFS))

.PHONY: formal

formal: $(addprefix $(RESULTS)/,$(FORMAL_CHECKS))
	$(call summary,$(FORMAL_CHECKS))

$(RESULTS)/formal/%: FORCE
	$(call check,formal/$*,SBY='$(SBY)' TMPDIR=/tmp nice formal/sby_run.sh \
	  $(FORMAL_SBY_$*) $(abspath $(BUILD))/formal/$* $(FORMAL_TASKS_$*))
