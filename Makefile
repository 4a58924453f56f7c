# Akebia-EC and Akebia-RC checks: make ci runs lint, elab, test, formal,
# coverage and mutants

BUILD ?= build
JOBS ?= $(shell nproc)

# A mutant run ends at the testbench's cycle watchdog, or at MUTANT_MAX_CYCLES
# where that is set. MUTANT_TIMEOUT is the wall-clock limit in seconds.
MUTANT_TIMEOUT ?= 600
MUTANT_MAX_CYCLES ?=

include tools/tools.mk

TOP := akb_ec
RTL_F := rtl/akb_ec.f
MODELS_F := rtl/prim/models.f
RESULTS := $(BUILD)/results
LOGS := $(BUILD)/logs
KNOWN_FAILURES := dv/known_failures.txt

# shipped builds and their parameters
BUILDS := full no_cabac no_8x8 no_422
PARAMS_full :=
PARAMS_no_cabac := CABAC_EN=0
PARAMS_no_8x8 := TRANSFORM_8X8_EN=0
PARAMS_no_422 := HIGH422_EN=0

# Akebia-RC, with its own top and file list, at the default size and with one
# stream
RC_TOP := akb_rc
RC_F := rtl/akb_rc.f
RC_BUILDS := rc_full rc_one
PARAMS_rc_full :=
PARAMS_rc_one := NUM_STREAMS=1
top_of = $(if $(filter rc_%,$1),$(RC_TOP),$(TOP))
list_of = $(if $(filter rc_%,$1),$(RC_F),$(RTL_F))

.DEFAULT_GOAL := ci

# top-level tests and unit test fragments
TB_MK := dv/tb/tb.mk
include $(wildcard $(TB_MK) dv/unit/*/*.mk)
include formal/formal.mk dv/coverage/coverage.mk
include $(wildcard dv/rc/rc.mk)

# Akebia-RC driving Akebia-EC, with the encoder's statistics closing the loop
include dv/sys/sys.mk

# targets outside CI: layout, gate-level simulation and the seed regression
include $(wildcard syn/pnr/pnr.mk syn/gate.mk dv/regress.mk)

.PHONY: ci ci-summary lint elab test mutants synth synth-rc pnr clean FORCE

# Run a check and keep its log. The recipe never fails, so that every check
# runs under -j, and the summary decides.
define check
@mkdir -p $(dir $(RESULTS)/$1) $(dir $(LOGS)/$1)
@if ( $2 ) > $(LOGS)/$1.log 2>&1; then echo pass; else echo fail; fi > $(RESULTS)/$1
@echo "$$(cat $(RESULTS)/$1) $1"
endef

# Print each outcome and the count. A listed known failure is reported and
# counted, but does not fail the target.
define summary
@passed=0; failed=0; unexpected=0; \
for name in $1; do \
  result=$$(cat $(RESULTS)/$$name 2>/dev/null || echo missing); \
  reason=$$(awk -v name="$$name" '$$1 == name { $$1 = ""; print; exit }' $(KNOWN_FAILURES) 2>/dev/null); \
  if [ "$$result" = pass ]; then \
    passed=$$((passed + 1)); \
    if [ -n "$$reason" ]; then echo "PASS   $$name, listed as a known failure"; else echo "PASS   $$name"; fi; \
  else \
    failed=$$((failed + 1)); \
    if [ -n "$$reason" ]; then echo "KNOWN  $$name:$$reason"; \
    else unexpected=$$((unexpected + 1)); echo "FAIL   $$name, log $(LOGS)/$$name.log"; fi; \
  fi; \
done; \
echo "$$passed passed, $$failed failed"; \
[ $$unexpected -eq 0 ]
endef

# lint
LINT_CHECKS := $(foreach b,$(BUILDS) $(RC_BUILDS),lint/verilator.$b lint/slang.$b)

lint: $(addprefix $(RESULTS)/,$(LINT_CHECKS))
	$(call summary,$(LINT_CHECKS))

$(RESULTS)/lint/verilator.%: FORCE
	$(call check,lint/verilator.$*,$(VERILATOR) --lint-only -Wall --top-module $(call top_of,$*) \
	  $(addprefix -G,$(PARAMS_$*)) lint/verilator.vlt -F $(call list_of,$*) -F $(MODELS_F))

$(RESULTS)/lint/slang.%: FORCE
	$(call check,lint/slang.$*,$(SLANG) -f lint/slang.f --top $(call top_of,$*) \
	  $(addprefix -G ,$(PARAMS_$*)) -F $(call list_of,$*) -F $(MODELS_F))

# elaboration check
ELAB_CHECKS := $(foreach b,$(BUILDS) $(RC_BUILDS),elab/$b)

elab: $(addprefix $(RESULTS)/,$(ELAB_CHECKS))
	$(call summary,$(ELAB_CHECKS))

$(RESULTS)/elab/%: FORCE
	$(call check,elab/$*,$(ELAB_CMD) $(BUILD)/elab/$* $(call top_of,$*) $(call list_of,$*) $(MODELS_F) \
	  $(PARAMS_$*))

# unit testbenches, each run by its own script or by the test-NAME target of
# its fragment dv/unit/NAME/NAME.mk
UNITS := $(patsubst dv/unit/%/,%,$(sort $(dir $(wildcard dv/unit/*/*))))
UNIT_CHECKS := $(addprefix unit/,$(UNITS))

unit_run = $(if $(wildcard dv/unit/$1/run.sh),dv/unit/$1/run.sh,\
  $(if $(wildcard dv/unit/$1/$1.mk),$(MAKE) --no-print-directory test-$1 \
    $(shell echo $1 | tr a-z A-Z)_BUILD=$(abspath $(BUILD))/unit/$1,\
  echo "dv/unit/$1 has neither run.sh nor $1.mk"; false))

$(RESULTS)/unit/%: FORCE
	$(call check,unit/$*,SIM_CMD='$(SIM_CMD)' BUILD_DIR=$(abspath $(BUILD))/unit/$* \
	  MAX_CYCLES=$(MAX_CYCLES) nice $(call unit_run,$*))

# top-level tests, and the decoder check of the streams that the stream
# tests write
TB_CHECKS := $(if $(TB_TESTS),$(addprefix tb/,$(TB_TESTS)),tb/none)
TB_STREAM_TESTS ?= $(foreach t,$(TB_TESTS),$(if $(filter stream,$(TB_TEST_$t)),$t))
FFMPEG_CHECKS := $(addprefix ffmpeg/,$(TB_STREAM_TESTS))

$(RESULTS)/tb/none: FORCE
	$(call check,tb/none,echo "no top-level tests: $(TB_MK) is missing or sets no TB_TESTS"; false)

$(RESULTS)/tb/%: FORCE
	$(call check,tb/$*,$(call TB_RUN,$*,$(abspath $(BUILD))/tb/$*))

$(RESULTS)/ffmpeg/%: $(RESULTS)/tb/%
	$(call check,ffmpeg/$*,dv/scripts/ffmpeg_check.sh $(BUILD)/tb/$*/out)

RC_CHECKS := $(if $(RC_TESTS),$(addprefix rc/,$(RC_TESTS)),rc/none)

$(RESULTS)/rc/none: FORCE
	$(call check,rc/none,echo "no Akebia-RC tests: dv/rc/rc.mk is missing or sets no RC_TESTS"; false)

TEST_CHECKS := $(UNIT_CHECKS) $(TB_CHECKS) $(FFMPEG_CHECKS) $(RC_CHECKS) $(SYS_CHECKS)

test: $(addprefix $(RESULTS)/,$(TEST_CHECKS))
	@cat $(patsubst %,$(LOGS)/%.log,$(TB_CHECKS) $(RC_CHECKS) $(SYS_SIM_CHECKS)) 2>/dev/null | grep '^TARGET' || true
	$(call summary,$(TEST_CHECKS))

# mutants, each run against the check named in its row; under ci the
# baselines come from the test run before
MUTANT_TESTS := $(shell dv/mutants/run.sh --tests 2>/dev/null)

mutants: $(if $(KEEP_RESULTS),,$(addprefix $(RESULTS)/,$(MUTANT_TESTS)))
	@SIM_ELAB_CMD='$(SIM_ELAB_CMD)' MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	  MUTANT_MAX_CYCLES=$(MUTANT_MAX_CYCLES) \
	  dv/mutants/run.sh --build $(abspath $(BUILD)) --jobs $(JOBS)

# everything CI runs, with one count at the end
ci:
	@rm -rf $(RESULTS) $(LOGS)
	-@$(MAKE) --no-print-directory -k -j$(JOBS) lint elab test formal
	-@$(MAKE) --no-print-directory -k -j$(JOBS) coverage
	-@$(MAKE) --no-print-directory mutants KEEP_RESULTS=1
	@$(MAKE) --no-print-directory ci-summary

ci-summary:
	@echo "CI summary"
	$(call summary,$(LINT_CHECKS) $(ELAB_CHECKS) $(TEST_CHECKS) $(FORMAL_CHECKS) coverage/signoff coverage/rc \
	  $(patsubst $(RESULTS)/%,%,$(sort $(wildcard $(RESULTS)/mutants/*))))

# full-size synthesis at the slow corner, each block with its own constraints
SYNTH_BLOCKS := $(TOP) $(RC_TOP)
synth_arguments_$(TOP) = $(BUILD)/synth $(TOP) $(RTL_F) $(MODELS_F) syn/constraints.sdc
synth_arguments_$(RC_TOP) = $(BUILD)/synth-rc $(RC_TOP) $(RC_F) $(MODELS_F) syn/rc_constraints.sdc

# Every block is synthesized even after one fails, and the target fails at
# the end if any did.
synth:
	@failed=; \
	$(foreach block,$(SYNTH_BLOCKS),\
	  echo "$(SYNTH_CMD) $(synth_arguments_$(block))"; \
	  $(SYNTH_CMD) $(synth_arguments_$(block)) || failed="$$failed $(block)"; ) \
	if [ -n "$$failed" ]; then echo "synthesis failed:$$failed"; exit 1; fi; \
	echo "synthesis passed: $(SYNTH_BLOCKS)"

# Akebia-RC alone
synth-rc:
	$(SYNTH_CMD) $(synth_arguments_$(RC_TOP))

clean:
	rm -rf $(BUILD)

FORCE:
