# System testbench of Akebia-RC driving Akebia-EC

SYS_DIR := dv/sys
SYS_CASES := dv/tests/cases
SYS_SEED ?= 1
SYS_BUILD := $(BUILD)/sys-common

# C sources of the scenario, the encoder's generator, reconstruction and
# model, and the engine's model, less standalone drivers. The engine's
# scenario and the context checker's helper come along so that every import
# of the two testbench packages that we reuse resolves. They are compiled once
# into $(SYS_BUILD): a shared library for the simulator and an archive for the
# standalone programs. svdpi.h is taken from Verilator, as the encoder's
# Verilator build does.
SYS_C_DIRS := dv/gen dv/recon dv/model dv/rc/model dv/rc/env $(SYS_DIR)/env
SYS_C_ALL := $(wildcard $(addsuffix /*.c,$(SYS_C_DIRS))) dv/tb/akb_tb_ctx.c
SYS_C_LIB := $(shell grep -L -E '^int[[:space:]]+main[^_[:alnum:]]' $(SYS_C_ALL))
SYS_C_HEADERS := $(wildcard $(addsuffix /*.h,$(SYS_C_DIRS)))
SYS_SVDPI_DIR = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
SYS_C_FLAGS = -O2 -std=c11 -Wall $(addprefix -I,$(SYS_C_DIRS)) -I$(SYS_SVDPI_DIR)
SYS_OBJECTS := $(patsubst %.c,$(SYS_BUILD)/obj/%.o,$(notdir $(SYS_C_LIB)))
SYS_SHARED := $(SYS_BUILD)/libsys.so
SYS_ARCHIVE := $(SYS_BUILD)/libsys.a

# Both file lists name the shared primitives, so they are merged into one
# list with absolute paths, each file once.
SYS_RTL_F := $(SYS_BUILD)/rtl.f
SYS_SV_FILES := -F $(SYS_RTL_F) -F $(SYS_DIR)/tb/tb.f

# Test table: name, case, plusargs. Gaps and backpressure come from the case.
SYS_TESTS :=
sys_add = $(eval SYS_TESTS += $1)$(eval SYS_CASE_$1 := $2)$(eval SYS_ARGS_$1 := $3)

# rate figures on three interleaved streams, CBR, VBR and constant QP
$(call sys_add,rate_cavlc,sys_rate_cavlc,)
$(call sys_add,rate_cabac,sys_rate_cabac,)

# Rejected descriptors (DESC_FIELD) and an aborted slice (MB_FIELD) must show
# as STAT_ABORTED in the engine, and no slice may be lost (STAT_LOST)
$(call sys_add,errors,sys_errors,+RC_ERR=0x200 +RC_ERR_CLEAR=0x40 +EC_ERR=0x110)

# random traffic
$(call sys_add,mix,sys_mix,)

SYS_RATE_TESTS := rate_cavlc rate_cabac

sys_case = $(SYS_CASES)/$(SYS_CASE_$1).case

# Simulator run of test $1 in folder $2 with seed $3. The scenario writes the
# stream files into $2/out.
SYS_RUN = mkdir -p $2/out && rm -f $2/out/* && \
  nice $(SIM_CMD) $(SYS_SV_FILES) $(SIM_SV_LIB_OPT) $(abspath $(SYS_SHARED:.so=)) $(SIM_TOP_OPT) tb \
  $(SIM_SEED_OPT) $3 +CASE=$(call sys_case,$1) +SEED=$3 +OUT_DIR=$2/out +TEST=$1 $(SYS_ARGS_$1)

# A rate run passes when it printed TARGET lines and each ends in pass
sys_rate_judge = awk '/^TARGET/ { print; lines++; if ($$NF != "pass") bad++ } \
  END { if (lines == 0) print "no TARGET line in " FILENAME; exit lines == 0 || bad > 0 }' $1

define sys_object_rule
$(SYS_BUILD)/obj/%.o: $1/%.c $(SYS_C_HEADERS)
	@mkdir -p $$(dir $$@)
	gcc $$(SYS_C_FLAGS) -fPIC -c $$< -o $$@
endef
$(foreach d,$(SYS_C_DIRS) dv/tb,$(eval $(call sys_object_rule,$d)))

$(SYS_SHARED): $(SYS_OBJECTS)
	gcc -shared -o $@ $^ -lm

$(SYS_ARCHIVE): $(SYS_OBJECTS)
	rm -f $@ && ar rcs $@ $^

$(SYS_RTL_F): $(RC_F) $(RTL_F) $(MODELS_F)
	@mkdir -p $(dir $@)
	for list in $^; do \
	  dir=$(CURDIR)/$$(dirname $$list); \
	  sed -e '/^[[:space:]]*$$/d' -e "s|^+incdir+|+incdir+$$dir/|" -e "/^+incdir+/!s|^|$$dir/|" $$list; \
	done | awk '!seen[$$0]++' > $@

# checks: the simulation with every model and end check, the decoder, and the
# rate figures of the rate tests
SYS_SIM_CHECKS := $(addprefix sys/,$(SYS_TESTS))
SYS_CHECKS := $(SYS_SIM_CHECKS) sys/content_selftest $(addprefix ffmpeg/sys_,$(SYS_TESTS)) \
  $(addprefix sys-rate/,$(SYS_RATE_TESTS))

$(addprefix $(RESULTS)/,$(SYS_SIM_CHECKS)): $(SYS_SHARED) $(SYS_RTL_F)

$(RESULTS)/sys/%: FORCE
	$(call check,sys/$*,$(call SYS_RUN,$*,$(abspath $(BUILD))/sys/$*,$(SYS_SEED)))

$(RESULTS)/ffmpeg/sys_%: $(RESULTS)/sys/%
	$(call check,ffmpeg/sys_$*,dv/scripts/ffmpeg_check.sh $(BUILD)/sys/$*/out)

$(RESULTS)/sys-rate/%: $(RESULTS)/sys/%
	$(call check,sys-rate/$*,$(call sys_rate_judge,$(LOGS)/sys/$*.log))

# The self-test is compiled inside the check, so that a build error fails it
SYS_CONTENT_TEST := $(SYS_BUILD)/akb_sys_content_test

$(RESULTS)/sys/content_selftest: $(SYS_ARCHIVE) FORCE
	$(call check,sys/content_selftest,gcc $(SYS_C_FLAGS) -o $(SYS_CONTENT_TEST) \
	  $(SYS_DIR)/env/akb_sys_content_test.c $(SYS_ARCHIVE) -lm && $(SYS_CONTENT_TEST))

.PHONY: sys-test sys-list sys-model sys-long

sys-test: $(addprefix $(RESULTS)/,$(SYS_CHECKS))
	@cat $(patsubst %,$(LOGS)/%.log,$(SYS_SIM_CHECKS)) 2>/dev/null | grep '^TARGET' || true
	$(call summary,$(SYS_CHECKS))

sys-list:
	@echo $(SYS_TESTS)

# Model-only run of one case, with no RTL
SYS_RUN_BIN := $(SYS_BUILD)/akb_sys_run
SYS_CASE ?= $(SYS_CASES)/sys_mix.case
SYS_MODEL_DIR := $(BUILD)/sys-model

$(SYS_RUN_BIN): $(SYS_DIR)/env/akb_sys_run.c $(SYS_ARCHIVE)
	gcc $(SYS_C_FLAGS) -o $@ $^ -lm

sys-model: $(SYS_RUN_BIN)
	@mkdir -p $(SYS_MODEL_DIR) && rm -f $(SYS_MODEL_DIR)/*
	$(SYS_RUN_BIN) $(SYS_CASE) $(SYS_SEED) $(SYS_MODEL_DIR)

# The rate tests on more seeds, outside CI: sys-long/NAME/seedN runs and
# sys-long-rate/NAME/seedN judges the figures
SYS_LONG_SEEDS ?= 1 2 3
SYS_LONG_RUNS := $(foreach t,$(SYS_RATE_TESTS),$(foreach s,$(SYS_LONG_SEEDS),$t/seed$s))
SYS_LONG_CHECKS := $(addprefix sys-long/,$(SYS_LONG_RUNS)) $(addprefix sys-long-rate/,$(SYS_LONG_RUNS))
sys_long_test = $(patsubst %/,%,$(dir $1))
sys_long_seed = $(patsubst seed%,%,$(notdir $1))

$(addprefix $(RESULTS)/sys-long/,$(SYS_LONG_RUNS)): $(SYS_SHARED) $(SYS_RTL_F)

$(RESULTS)/sys-long/%: FORCE
	$(call check,sys-long/$*,$(call SYS_RUN,$(call sys_long_test,$*),$(abspath $(BUILD))/sys-long/$*,$(call sys_long_seed,$*)))

$(RESULTS)/sys-long-rate/%: $(RESULTS)/sys-long/%
	$(call check,sys-long-rate/$*,$(call sys_rate_judge,$(LOGS)/sys-long/$*.log))

sys-long: $(addprefix $(RESULTS)/,$(SYS_LONG_CHECKS))
	@cat $(patsubst %,$(LOGS)/sys-long/%.log,$(SYS_LONG_RUNS)) 2>/dev/null | grep '^TARGET' || true
	$(call summary,$(SYS_LONG_CHECKS))
