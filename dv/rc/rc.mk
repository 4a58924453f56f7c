# Akebia-RC top-level testbench: test list, simulator runs, Verilator build
# and the model-only rate run

RC_DIR := dv/rc
RC_CASES := dv/tests/cases
RC_SEED ?= 1
RC_BUILD := $(BUILD)/rc-common

# C sources of the scenario generator and the model, less standalone drivers.
# They are compiled once into $(RC_BUILD): a shared library for the simulator's
# DPI imports and an archive for the standalone programs and Verilator.
RC_C_ALL := $(wildcard $(RC_DIR)/env/*.c $(RC_DIR)/model/*.c)
RC_C_LIB := $(if $(RC_C_ALL),$(shell grep -L -E '^int[[:space:]]+main[^_[:alnum:]]' $(RC_C_ALL)))
RC_C_HEADERS := $(wildcard $(RC_DIR)/env/*.h $(RC_DIR)/model/*.h)
RC_C_FLAGS := -O2 -std=c11 -Wall -I$(RC_DIR)/env -I$(RC_DIR)/model
RC_OBJECTS := $(patsubst %.c,$(RC_BUILD)/obj/%.o,$(notdir $(RC_C_LIB)))
RC_SHARED := $(RC_BUILD)/librc.so
RC_ARCHIVE := $(RC_BUILD)/librc.a
RC_SV_FILES := -F rtl/akb_rc.f -F rtl/prim/models.f -F $(RC_DIR)/tb/tb.f

# Test table: name, case, test, plusargs
RC_TESTS := model_selftest
rc_add = $(eval RC_TESTS += $1)$(eval RC_CASE_$1 := $2)$(eval RC_TEST_$1 := $3)$(eval RC_ARGS_$1 := $4)

# random traffic
$(call rc_add,mix,rc_mix,mix,+GAP_PCT=20 +BP_PCT=20)
$(call rc_add,mix_backpressure,rc_mix,mix,+GAP_PCT=5 +BP_PCT=70)
$(call rc_add,mix_starved,rc_mix,mix,+GAP_PCT=60 +BP_PCT=5)
$(call rc_add,first_picture,rc_first_picture,mix,+GAP_PCT=20 +BP_PCT=20)
$(call rc_add,live_pictures,rc_live_pictures,mix,+GAP_PCT=10 +BP_PCT=30)
$(call rc_add,plan_wait,rc_plan_wait,mix,+GAP_PCT=0 +BP_PCT=10)
$(call rc_add,one_stream,rc_one_stream,mix,+GAP_PCT=20 +BP_PCT=20)

# rate control
$(call rc_add,cbr_rate,rc_cbr_rate,mix,+GAP_PCT=10 +BP_PCT=10)
$(call rc_add,vbr_rate,rc_vbr_rate,mix,+GAP_PCT=10 +BP_PCT=10)
$(call rc_add,cqp_exact,rc_cqp_exact,mix,+GAP_PCT=20 +BP_PCT=20)
$(call rc_add,scene_cut,rc_scene_cut,mix,+GAP_PCT=10 +BP_PCT=10)
$(call rc_add,vbr_extra_bits,rc_vbr_extra_bits,mix,+GAP_PCT=10 +BP_PCT=10)
$(call rc_add,cpb_empty,rc_cpb_empty,mix,+GAP_PCT=10 +BP_PCT=10)
$(call rc_add,cpb_full,rc_cpb_full,mix,+GAP_PCT=10 +BP_PCT=10)
$(call rc_add,guard_cut,rc_guard_cut,mix,+GAP_PCT=5 +BP_PCT=5)
$(call rc_add,cut_activity,rc_cut_activity,mix,+GAP_PCT=10 +BP_PCT=10)
$(call rc_add,plan_overshoot,rc_plan_overshoot,mix,+GAP_PCT=10 +BP_PCT=10)

# picture shapes and QP ranges
$(call rc_add,width_1,rc_width_1,mix,+GAP_PCT=20 +BP_PCT=20)
$(call rc_add,pictures_4k,rc_4k,mix,+GAP_PCT=5 +BP_PCT=5)
$(call rc_add,huge_bytes,rc_huge_bytes,mix,+GAP_PCT=5 +BP_PCT=5)
$(call rc_add,bit_depth_10,rc_10bit,mix,+GAP_PCT=20 +BP_PCT=20)

# errors, lost slices and commands
$(call rc_add,errors,rc_errors,mix,+GAP_PCT=20 +BP_PCT=20)
$(call rc_add,lost_slices,rc_lost,mix,+GAP_PCT=20 +BP_PCT=20)
$(call rc_add,lost_run,rc_cover_lost_run,mix,+GAP_PCT=20 +BP_PCT=20)
$(call rc_add,rejected,rc_rejected,mix,+GAP_PCT=20 +BP_PCT=20)
$(call rc_add,abandon_flush,rc_abandon,mix,+GAP_PCT=20 +BP_PCT=20)
$(call rc_add,init_busy,rc_init_busy,mix,+GAP_PCT=20 +BP_PCT=20)
$(call rc_add,counter_wrap,rc_counter_wrap,mix,+GAP_PCT=20 +BP_PCT=20)
$(call rc_add,cmd_busy_commit,rc_cmd_busy_commit,mix,+GAP_PCT=20 +BP_PCT=20 +BUSY_COMMIT_PCT=30)
$(call rc_add,cmd_early,rc_cmd_early,mix,+GAP_PCT=10 +BP_PCT=20 +EARLY_CMD_PCT=100)
$(call rc_add,cmd_outcomes,rc_cmd_outcomes,mix,+GAP_PCT=20 +BP_PCT=20)

# reset
$(call rc_add,reset_mid,rc_mix,reset_mid,+GAP_PCT=20 +BP_PCT=20 +RESETS=3)
$(call rc_add,first_cycle,rc_mix,first_cycle,+GAP_PCT=0 +BP_PCT=0)

# measured port targets, with no input gap and no backpressure
$(call rc_add,target_flow,rc_target_flow,targets,)
$(call rc_add,target_latency,rc_target_latency,targets,)
$(call rc_add,guard_latency,rc_guard_latency,targets,)
$(call rc_add,target_unit_end,rc_target_unit_end,targets,)
$(call rc_add,slice_end,rc_slice_end,slice_end,)
$(call rc_add,later_slice_gap,rc_later_slice_gap,later_slice_gap,)
$(call rc_add,short_unit_gap,rc_short_unit_gap,later_slice_gap,)
$(call rc_add,short_unit_gap_cqp1,rc_short_unit_gap_cqp1,later_slice_gap,)
$(call rc_add,short_unit_gap_cqp2,rc_short_unit_gap_cqp2,later_slice_gap,)
$(call rc_add,head_decision,rc_head_decision,head_decision,)
$(call rc_add,head_decision_evicted,rc_head_decision_evicted,head_decision,)

# counters against their port events
$(call rc_add,counter_timing,rc_counter_timing,counter_timing,)

rc_case = $(RC_CASES)/$(RC_CASE_$1).case

# build parameters a case asks for, as build.NAME = VALUE lines
rc_params = $(shell sed -n 's/^[[:space:]]*build\.\([A-Z_]*\)[[:space:]]*=[[:space:]]*\([0-9]*\).*/\1=\2/p' $(call rc_case,$1))
rc_plusargs = +CASE=$(call rc_case,$1) +SEED=$(RC_SEED) +TEST=$(RC_TEST_$1) $(RC_ARGS_$1)

RC_RUN = nice $(SIM_CMD) $(RC_SV_FILES) $(SIM_SV_LIB_OPT) $(abspath $(RC_SHARED:.so=)) $(SIM_TOP_OPT) tb \
  $(SIM_SEED_OPT) $(RC_SEED) $(addprefix $(SIM_PARAM_OPT),$(call rc_params,$1)) $(call rc_plusargs,$1)

$(RC_BUILD)/obj/%.o: $(RC_DIR)/env/%.c $(RC_C_HEADERS)
	@mkdir -p $(dir $@)
	gcc $(RC_C_FLAGS) -fPIC -c $< -o $@

$(RC_BUILD)/obj/%.o: $(RC_DIR)/model/%.c $(RC_C_HEADERS)
	@mkdir -p $(dir $@)
	gcc $(RC_C_FLAGS) -fPIC -c $< -o $@

$(RC_SHARED): $(RC_OBJECTS)
	gcc -shared -o $@ $^ -lm

$(RC_ARCHIVE): $(RC_OBJECTS)
	rm -f $@ && ar rcs $@ $^

$(addprefix $(RESULTS)/rc/,$(filter-out model_selftest,$(RC_TESTS))): $(RC_SHARED)

$(RESULTS)/rc/%: FORCE
	$(call check,rc/$*,$(call RC_RUN,$*))

# The self-test is compiled inside the check, so that a build error fails it
RC_SELFTEST_BIN := $(RC_BUILD)/akb_rc_model_test

$(RESULTS)/rc/model_selftest: $(RC_ARCHIVE) FORCE
	$(call check,rc/model_selftest,gcc $(RC_C_FLAGS) -o $(RC_SELFTEST_BIN) $(RC_DIR)/model/akb_rc_model_test.c \
	  $(RC_ARCHIVE) -lm && $(RC_SELFTEST_BIN))

.PHONY: rc-test rc-list rc-rate rc-verilator

rc-test: $(addprefix $(RESULTS)/rc/,$(RC_TESTS))
	@cat $(patsubst %,$(LOGS)/rc/%.log,$(RC_TESTS)) 2>/dev/null | grep '^TARGET' || true
	$(call summary,$(addprefix rc/,$(RC_TESTS)))

rc-list:
	@echo $(RC_TESTS)

# Model-only run of the rate case, with no RTL
RC_RATE_BIN := $(RC_BUILD)/akb_rc_rate
RC_RATE_CASE ?= $(RC_CASES)/rc_rate.case

$(RC_RATE_BIN): $(RC_DIR)/env/akb_rc_rate.c $(RC_ARCHIVE)
	gcc $(RC_C_FLAGS) -o $@ $^ -lm

rc-rate: $(RC_RATE_BIN)
	$(RC_RATE_BIN) $(RC_RATE_CASE) $(RC_SEED)

# Verilator build and run of one test, for coverage later. The run goes on
# past a failed assertion so that its coverage is written, and the log then
# decides, because Verilator exits 0 after $error.
RC_VL_TEST ?= mix
RC_VL_DIR = $(abspath $(BUILD))/rc-verilator/$(RC_VL_TEST)

rc-verilator: $(RC_ARCHIVE)
	@mkdir -p $(RC_VL_DIR)
	$(VERILATOR) $(VERILATOR_COV_FLAGS) $(VERILATOR_TOP_OPT) tb -Mdir $(RC_VL_DIR) \
	  $(addprefix $(VERILATOR_PARAM_OPT),$(call rc_params,$(RC_VL_TEST))) \
	  $(RC_SV_FILES) $(abspath $(RC_ARCHIVE)) -CFLAGS -O2
	$(RC_VL_DIR)/Vtb $(call verilator_run_opts,$(RC_SEED),$(RC_VL_DIR)/coverage.dat) \
	  $(call rc_plusargs,$(RC_VL_TEST)) > $(RC_VL_DIR)/sim.log 2>&1; \
	  status=$$?; cat $(RC_VL_DIR)/sim.log; test $$status = 0 && ! grep -q '%Error' $(RC_VL_DIR)/sim.log

# Verilator runs for coverage/rc: every top-level test with the seed of CI. A
# model is built for each set of build parameters that the cases ask for, by
# the first run that needs it, and the other runs wait on its lock.
RC_VL_TESTS := $(filter-out model_selftest,$(RC_TESTS))
RC_VL_CHECKS := $(addprefix rc-vl/,$(RC_VL_TESTS))
RC_VL_ROOT := $(abspath $(BUILD))/rc-vl
RC_VL_MODELS := $(RC_VL_ROOT)/models
rc_vl_model = $(RC_VL_MODELS)/$(or $(subst =,_,$(subst $() ,.,$(strip $(call rc_params,$1)))),default)

# The models are dropped on every coverage run, so that none is built from
# older sources.
$(RC_VL_MODELS)/.fresh: $(RC_ARCHIVE) FORCE
	rm -rf $(RC_VL_MODELS)
	@mkdir -p $(RC_VL_MODELS)
	@touch $@

RC_VL_RUN = model=$(call rc_vl_model,$1) && \
  flock $$model.lock sh -c "test -x $$model/Vtb || $(VERILATOR) $(VERILATOR_COV_FLAGS) $(VERILATOR_TOP_OPT) tb \
    -Mdir $$model $(addprefix $(VERILATOR_PARAM_OPT),$(call rc_params,$1)) $(RC_SV_FILES) $(abspath $(RC_ARCHIVE)) \
    -CFLAGS -O2 > $$model.build.log 2>&1 || { tail -20 $$model.build.log; exit 1; }" && \
  rm -rf $2 && mkdir -p $2 && \
  { nice $$model/Vtb $(call verilator_run_opts,$(RC_SEED),$2/coverage.dat) $(call rc_plusargs,$1) > $2/sim.log 2>&1; \
    status=$$?; cat $2/sim.log; test $$status = 0 && ! grep -q '%Error' $2/sim.log && \
    grep -q '^TB END test=$(RC_TEST_$1):' $2/sim.log; }

$(RESULTS)/rc-vl/%: $(RC_VL_MODELS)/.fresh FORCE
	$(call check,rc-vl/$*,$(call RC_VL_RUN,$*,$(RC_VL_ROOT)/$*))

# runs merged by coverage/rc in dv/coverage/coverage.mk
$(RESULTS)/coverage/rc: $(addprefix $(RESULTS)/,$(RC_VL_CHECKS))
