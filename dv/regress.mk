# Seed regression of the top-level tests, outside make ci

REGRESS_SEEDS ?= 1 2 3 4 5 6 7 8 9 10
REGRESS_EXCLUDE ?=
REGRESS_TESTS ?= $(filter-out $(REGRESS_EXCLUDE),$(TB_TESTS))
REGRESS_CHECKS = $(addprefix tb/,$(REGRESS_TESTS)) \
  $(addprefix ffmpeg/,$(filter $(TB_STREAM_TESTS),$(REGRESS_TESTS)))
REGRESS_CABAC_TESTS = $(filter $(addprefix target_,$(TB_CABAC_MIXES)),$(REGRESS_TESTS))

regress_dir = $(BUILD)/seed$1

.PHONY: regress

# Each seed runs as its own make in its own build folder, so that TB_SEED
# (and the random start state of tb/random_init) can differ. The seed makes
# share the job slots of this one.
regress-seed%: FORCE
	@mkdir -p $(call regress_dir,$*)
	@echo "seed $*: $(words $(REGRESS_CHECKS)) checks, log $(call regress_dir,$*)/make.log"
	-@$(MAKE) --no-print-directory -k BUILD=$(call regress_dir,$*) TB_SEED=$* SIM_INIT_SEED=$* \
	  $(addprefix $(call regress_dir,$*)/results/,$(REGRESS_CHECKS)) > $(call regress_dir,$*)/make.log 2>&1

# Failures, counts and the CABAC rate. A check is named regress/CHECK/seedN
# in the known-failure list. The rate adds the bins and bin cycles that the
# CABAC target tests read from CNT_BINS and CNT_BIN_CYCLES, with input always
# available and output ready, and a passed target test without its figure
# fails the regression. The other stream runs with CABAC slices are added up
# apart, because their input gaps and backpressure lower the rate.
regress: $(addprefix regress-seed,$(REGRESS_SEEDS))
	@echo "Regression summary"
	@passed=0; failed=0; known=0; unexpected=0; bins=0; cycles=0; figures=0; all_bins=0; all_cycles=0; all_runs=0; \
	for seed in $(REGRESS_SEEDS); do \
	  dir=$(call regress_dir,$$seed); \
	  for check in $(REGRESS_CHECKS); do \
	    name=regress/$$check/seed$$seed; \
	    result=$$(cat $$dir/results/$$check 2>/dev/null || echo missing); \
	    reason=$$(awk -v name="$$name" '$$1 == name { $$1 = ""; print; exit }' $(KNOWN_FAILURES) 2>/dev/null); \
	    if [ "$$result" = pass ]; then \
	      passed=$$((passed + 1)); \
	      [ -n "$$reason" ] && echo "PASS   $$name, listed as a known failure"; \
	    else \
	      failed=$$((failed + 1)); \
	      if [ -n "$$reason" ]; then known=$$((known + 1)); echo "KNOWN  $$name:$$reason"; \
	      else unexpected=$$((unexpected + 1)); \
	        echo "FAIL   $$check, seed $$seed, log $$dir/logs/$$check.log"; fi; \
	    fi; \
	  done; \
	  for test in $(REGRESS_CABAC_TESTS); do \
	    log=$$dir/logs/tb/$$test.log; \
	    figure=$$(sed -n 's/^TARGET .*metric=cabac_bins .* bins=\([0-9]*\) cycles=\([0-9]*\) .*/\1 \2/p' $$log 2>/dev/null | head -n 1); \
	    if [ -n "$$figure" ]; then \
	      set -- $$figure; bins=$$((bins + $$1)); cycles=$$((cycles + $$2)); figures=$$((figures + 1)); \
	    elif [ "$$(cat $$dir/results/tb/$$test 2>/dev/null)" = pass ]; then \
	      unexpected=$$((unexpected + 1)); echo "FAIL   no CABAC rate in $$log"; \
	    fi; \
	  done; \
	  for test in $(filter-out $(REGRESS_CABAC_TESTS),$(REGRESS_TESTS)); do \
	    figure=$$(sed -n 's/^TARGET .*metric=cabac_bins .* bins=\([0-9]*\) cycles=\([0-9]*\) .*/\1 \2/p' \
	      $$dir/logs/tb/$$test.log 2>/dev/null | head -n 1); \
	    if [ -n "$$figure" ]; then \
	      set -- $$figure; all_bins=$$((all_bins + $$1)); all_cycles=$$((all_cycles + $$2)); all_runs=$$((all_runs + 1)); \
	    fi; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed ($$known listed as known) over seeds $(firstword $(REGRESS_SEEDS)) to $(lastword $(REGRESS_SEEDS))"; \
	if [ $$cycles -gt 0 ]; then \
	  awk -v b=$$bins -v c=$$cycles -v n=$$figures \
	    'BEGIN { printf "CABAC bins per cycle: %.3f (%d bins in %d bin cycles, %d target runs)\n", b / c, b, c, n }'; \
	else echo "CABAC bins per cycle: not measured, no target run gave a figure"; fi; \
	if [ $$all_cycles -gt 0 ]; then \
	  awk -v b=$$all_bins -v c=$$all_cycles -v n=$$all_runs \
	    'BEGIN { printf "CABAC bins per cycle of the other CABAC stream runs, with their input gaps and output backpressure: %.3f (%d bins in %d bin cycles, %d runs)\n", b / c, b, c, n }'; fi; \
	[ $$unexpected -eq 0 ]
