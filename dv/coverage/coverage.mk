# Coverage sign-off, included by the top Makefile after dv/tb/tb.mk. The
# top-level runs of tb-coverage and the unit testbenches below are merged,
# and only runs that passed count.

PYTHON ?= python3
COV_BUILD := $(abspath $(BUILD))/coverage
COV_EXCLUSIONS := dv/coverage/exclusions
COV_VL_FLAGS := $(VERILATOR_COV_FLAGS)

# unit testbenches: file list, top module, extra sources and the line that
# ends a passing run
COV_UNITS := ep cavlc bae ctx
COV_UNIT_TOP_ep := tb_akb_ep
COV_UNIT_PASS_ep := EP TEST PASSED
COV_UNIT_TOP_cavlc := tb_cavlc
COV_UNIT_SOURCES_cavlc := dv/unit/cavlc/tb_cavlc.sv dv/unit/cavlc/cavlc_ref.c
COV_UNIT_PASS_cavlc := tb_cavlc: PASS
COV_UNIT_TOP_bae := tb_cabac_bae
COV_UNIT_PASS_bae := tb_cabac_bae: PASS
COV_UNIT_TOP_ctx := tb_cabac_ctx
COV_UNIT_SOURCES_ctx := dv/unit/ctx/tb_cabac_ctx.sv dv/unit/ctx/ctx_ref.c dv/model/akb_model_cabac_tables.c
COV_UNIT_PASS_ctx := tb_cabac_ctx: PASS
COV_UNIT_SEED ?= 1

COV_UNIT_CHECKS := $(addprefix cov-unit/,$(COV_UNITS))
COV_TB_CHECKS := $(addprefix tb-vl/,$(TB_COVER_TESTS))

# Akebia-RC. Its rc-vl runs are set up in dv/rc/rc.mk, which is included
# after this file and so names them as the prerequisites of coverage/rc.
COV_RC_BUILD := $(COV_BUILD)/rc
COV_RC_EXCLUSIONS := dv/coverage/rc_exclusions
COV_RC_COVERS := dv/coverage/rc_cover_points

.PHONY: coverage

coverage: $(RESULTS)/coverage/signoff $(RESULTS)/coverage/rc
	@sed -n '1,/^$$/p' $(COV_BUILD)/report.txt 2>/dev/null || true
	@tail -n 1 $(COV_BUILD)/report.txt 2>/dev/null || true
	@echo "Akebia-RC"
	@grep -E '^(failed run|rate figures missed)' $(LOGS)/coverage/rc.log 2>/dev/null || true
	@sed -n '1,/^$$/p' $(COV_RC_BUILD)/report.txt 2>/dev/null || true
	@tail -n 1 $(COV_RC_BUILD)/report.txt 2>/dev/null || true
	$(call summary,coverage/signoff coverage/rc)

$(RESULTS)/cov-unit/%: FORCE
	$(call check,cov-unit/$*,rm -rf $(COV_BUILD)/unit/$* && mkdir -p $(COV_BUILD)/unit/$* && \
	  $(VERILATOR) $(COV_VL_FLAGS) -F $(abspath dv/unit/$*/$*.f) $(abspath $(COV_UNIT_SOURCES_$*)) \
	    $(VERILATOR_TOP_OPT) $(COV_UNIT_TOP_$*) -Mdir $(COV_BUILD)/unit/$*/obj > $(COV_BUILD)/unit/$*/build.log 2>&1 && \
	  cd $(COV_BUILD)/unit/$* && \
	  nice ./obj/V$(COV_UNIT_TOP_$*) +seed=$(COV_UNIT_SEED) \
	    $(call verilator_run_opts,$(COV_UNIT_SEED),$(COV_BUILD)/unit/$*/coverage.dat) > sim.log 2>&1; \
	  status=$$?; tail -n 5 $(COV_BUILD)/unit/$*/sim.log; \
	  test $$status = 0 && grep -q '$(COV_UNIT_PASS_$*)' $(COV_BUILD)/unit/$*/sim.log && \
	  ! grep -q '%Error' $(COV_BUILD)/unit/$*/sim.log)

# The merge waits for every run and takes the hits of those that passed. A
# failed run adds its points with no hits, so that a unit only it builds still
# counts in the total.
$(RESULTS)/coverage/signoff: $(addprefix $(RESULTS)/,$(COV_TB_CHECKS) $(COV_UNIT_CHECKS)) FORCE
	$(call check,coverage/signoff,mkdir -p $(COV_BUILD) && rm -f $(COV_BUILD)/report.txt && \
	  data=''; for run in $(COV_TB_CHECKS) $(COV_UNIT_CHECKS); do \
	    file=$(abspath $(BUILD))/$$run/coverage.dat; \
	    [ "$${run%%/*}" = cov-unit ] && file=$(COV_BUILD)/unit/$${run#cov-unit/}/coverage.dat; \
	    if [ "$$(cat $(RESULTS)/$$run 2>/dev/null)" = pass ]; then data="$$data $$file"; \
	    elif [ -f $$file ]; then echo "failed run (points only): $$run"; \
	      data="$$data --points-only $$file"; \
	    else echo "failed run without coverage: $$run"; fi; \
	  done; \
	  $(PYTHON) dv/coverage/coverage.py --root . --rtl $(RTL_F) --exclusions $(COV_EXCLUSIONS) \
	    --report $(COV_BUILD)/report.txt $$data)

# The same merge for Akebia-RC. The primitives of its file list are counted
# by coverage/signoff, so only rtl/rc is measured here. A run whose only
# failures are missed rate figures passes its rc-vl check, so its hits count,
# and it is named here from the TB RATE MISS lines of its log.
$(RESULTS)/coverage/rc: FORCE
	$(call check,coverage/rc,mkdir -p $(COV_RC_BUILD) && rm -f $(COV_RC_BUILD)/report.txt && \
	  if [ -z "$(RC_VL_CHECKS)" ]; then echo "no Akebia-RC runs: dv/rc/rc.mk is missing or sets no RC_TESTS"; exit 1; fi; \
	  data=''; for run in $(RC_VL_CHECKS); do \
	    file=$(RC_VL_ROOT)/$${run#rc-vl/}/coverage.dat; \
	    if [ "$$(cat $(RESULTS)/$$run 2>/dev/null)" = pass ]; then data="$$data $$file"; \
	      if grep -q '^TB RATE MISS' $(RC_VL_ROOT)/$${run#rc-vl/}/sim.log; then \
	        echo "rate figures missed (hits counted): $$run"; fi; \
	    elif [ -f $$file ]; then echo "failed run (points only): $$run"; \
	      data="$$data --points-only $$file"; \
	    else echo "failed run without coverage: $$run"; fi; \
	  done; \
	  $(PYTHON) dv/coverage/coverage.py --root . --rtl $(RC_F) --under rtl/rc --exclusions $(COV_RC_EXCLUSIONS) \
	    --merge-parameter-sets --require-covers $(COV_RC_COVERS) --report $(COV_RC_BUILD)/report.txt $$data)
