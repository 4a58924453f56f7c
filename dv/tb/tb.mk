# Top-level testbench: test list, simulator runs and Verilator coverage runs

TB_DIR := dv/tb
TB_CASES := dv/tests/cases
TB_SEED ?= 1
TB_BUILD := $(BUILD)/tb-common

# C sources of the generator, the reconstruction, the model and the
# testbench, less the standalone drivers
TB_C_ALL := $(wildcard dv/gen/*.c dv/recon/*.c dv/model/*.c dv/tb/*.c)
TB_C_LIB := $(if $(TB_C_ALL),$(shell grep -L -E '^int[[:space:]]+main[^_[:alnum:]]' $(TB_C_ALL)))
TB_C_HOST := $(filter-out %_dpi.c,$(TB_C_LIB))
TB_C_FLAGS := -O2 -std=c11 -Idv/gen -Idv/model -Idv/recon

TB_SV_FILES := -F rtl/akb_ec.f -F rtl/prim/models.f -F $(TB_DIR)/tb.f
TB_PARAMS_BIN := $(TB_BUILD)/akb_tb_params

# Test table: name, case, test, plusargs, extra simulator options
TB_TESTS :=
tb_add = $(eval TB_TESTS += $1)$(eval TB_CASE_$1 := $2)$(eval TB_TEST_$1 := $3)$(eval TB_ARGS_$1 := $4)$(eval TB_OPTS_$1 := $5)

# random streams per chroma format and bit depth
$(call tb_add,mix_400_8bit,mix_400_8bit,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,mix_400_9bit,mix_400_9bit,stream,+STAT=0 +GAP_PCT=40 +BP_PCT=10)
$(call tb_add,mix_400_10bit,mix_400_10bit,stream,+STAT=1 +GAP_PCT=10 +BP_PCT=40)
$(call tb_add,mix_420_8bit,mix_420_8bit,stream,+STAT=1 +GAP_PCT=25 +BP_PCT=25)
$(call tb_add,mix_420_9bit,mix_420_9bit,stream,+STAT=1 +GAP_PCT=5 +BP_PCT=60)
$(call tb_add,mix_420_10bit,mix_420_10bit,stream,+STAT=0 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,mix_422_8bit,mix_422_8bit,stream,+STAT=1 +GAP_PCT=60 +BP_PCT=5)
$(call tb_add,mix_422_9bit,mix_422_9bit,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,mix_422_10bit,mix_422_10bit,stream,+STAT=1 +GAP_PCT=0 +BP_PCT=30)

# corner cases
$(call tb_add,ip_420_8bit,ip_420_8bit,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,width_1,width_1,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,odd_width_45,odd_width_45,stream,+STAT=1 +GAP_PCT=10 +BP_PCT=10)
$(call tb_add,mid_row,mid_row,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,max_width,max_width,stream,+STAT=0 +GAP_PCT=5 +BP_PCT=5)
$(call tb_add,streams_4,streams_4,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=30)
$(call tb_add,chroma422_dc_full,chroma422_dc_full,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,escape_10bit_high,escape_10bit_high,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=50)
$(call tb_add,pcm_heavy,pcm_heavy,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,skip_heavy,skip_heavy,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,one_beat_direct,one_beat_direct,stream,+STAT=1 +GAP_PCT=10 +BP_PCT=10)
$(call tb_add,random_init,mix_420_8bit,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20,$(SIM_RANDOM_INIT_OPTS))

# one slice longer than 2^24 bytes, with every output always ready
$(call tb_add,stat_long,stat_long,stream,+STAT=1 +GAP_PCT=0 +BP_PCT=0 +MAX_CYCLES=3000000 +MIN_PACKET=16777217)

# streams that are also reconstructed and compared picture by picture
$(call tb_add,recon_intra_420_8bit,recon_intra_420_8bit,stream,+STAT=1 +GAP_PCT=10 +BP_PCT=40)
$(call tb_add,recon_intra_422_8bit,recon_intra_422_8bit,stream,+STAT=0 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,recon_mid_row,recon_mid_row,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,recon_p_400_9bit,recon_p_400_9bit,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,recon_p_420_8bit,recon_p_420_8bit,stream,+STAT=0 +GAP_PCT=40 +BP_PCT=10)
$(call tb_add,recon_p_420_10bit,recon_p_420_10bit,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,recon_p_422_10bit,recon_p_422_10bit,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=50)

# CABAC slices
TB_CABAC_MIXES := cabac_mix_400_8bit cabac_mix_400_10bit cabac_mix_420_8bit cabac_mix_420_10bit \
  cabac_mix_422_8bit cabac_mix_422_10bit
$(call tb_add,cabac_mix,cabac_mix,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,cabac_mix_400_8bit,cabac_mix_400_8bit,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,cabac_mix_400_10bit,cabac_mix_400_10bit,stream,+STAT=1 +GAP_PCT=40 +BP_PCT=10)
$(call tb_add,cabac_mix_420_8bit,cabac_mix_420_8bit,stream,+STAT=1 +GAP_PCT=10 +BP_PCT=40)
$(call tb_add,cabac_mix_420_10bit,cabac_mix_420_10bit,stream,+STAT=0 +GAP_PCT=25 +BP_PCT=25)
$(call tb_add,cabac_mix_422_8bit,cabac_mix_422_8bit,stream,+STAT=1 +GAP_PCT=5 +BP_PCT=60)
$(call tb_add,cabac_mix_422_10bit,cabac_mix_422_10bit,stream,+STAT=1 +GAP_PCT=60 +BP_PCT=5)
$(call tb_add,cabac_pcm,cabac_pcm,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,cabac_pcm_edges,cabac_pcm_edges,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=30)
$(call tb_add,cabac_large_levels,cabac_large_levels,stream,+STAT=1 +GAP_PCT=10 +BP_PCT=40)
$(call tb_add,cabac_width_1,cabac_width_1,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,cabac_t8x8_mix,cabac_t8x8_mix,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,intra_in_inter,intra_in_inter,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,cabac_backpressure,cabac_mix_420_8bit,stream,+STAT=1 +GAP_PCT=0 +BP_PCT=85)
$(call tb_add,cabac_worst_main,cabac_worst_main,stream,+STAT=1 +GAP_PCT=10 +BP_PCT=10)
$(call tb_add,cabac_skip_heavy,cabac_skip_heavy,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,recon_cabac,recon_cabac,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,recon_cabac_intra,recon_cabac_intra,stream,+STAT=1 +GAP_PCT=10 +BP_PCT=30)
$(call tb_add,cabac_error_mb_type,cabac_error_mb_type,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,cabac_error_all,cabac_error_all,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,cabac_outstanding,cabac_outstanding,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20 +MIN_RUN=2000)
$(call tb_add,cabac_outstanding_short,cabac_outstanding_short,stream,+STAT=1 +GAP_PCT=0 +BP_PCT=0)

# error injection, one case per error code and one with all of them
TB_ERROR_CASES := error_coder_then_ingress error_kind error_framing error_framing_descriptor error_unsupported \
  error_desc_field error_entry error_mb_addr error_mb_type error_mb_field error_level error_pcm_sample error_empty_8x8 \
  error_level_prefix error_ps_header error_all
$(foreach c,$(TB_ERROR_CASES),$(call tb_add,$c,$c,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20))

# every error with statistics off, where a rejected descriptor sends no record
$(call tb_add,error_all_no_stat,error_all,stream,+STAT=0 +GAP_PCT=20 +BP_PCT=20)

# Coder errors under heavy output backpressure, so the coder's queue is full
# when its error word reaches the assembler
$(call tb_add,error_level_prefix_backpressure,error_level_prefix,stream,+STAT=1 +GAP_PCT=0 +BP_PCT=90)

# reduced builds
$(call tb_add,build_narrow,build_narrow,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,build_no422,build_no422,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,build_no8x8,build_no8x8,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)
$(call tb_add,build_no_cabac,build_no_cabac,stream,+STAT=1 +GAP_PCT=20 +BP_PCT=20)

# registers, collisions and reset
$(call tb_add,regs,error_all,regs,+STAT=1 +GAP_PCT=10 +BP_PCT=10)
$(call tb_add,collide,mix_420_8bit,collide,+STAT=0)
$(call tb_add,w1c_collide,error_all,w1c_collide,+STAT=1)
$(call tb_add,reset_alone,mix_420_8bit,reset_alone,+STAT=1)
$(call tb_add,reset_mid,mix_420_8bit,reset_mid,+STAT=1 +GAP_PCT=10 +BP_PCT=30 +RESETS=3)
$(call tb_add,reset_edges,mix_420_8bit,reset_edges,+STAT=0)
$(call tb_add,first_cycle,mix_420_8bit,first_cycle,+STAT=0)

# measured targets
$(call tb_add,target_worst_main,worst_main,targets,+LIMIT=240)
$(call tb_add,target_worst_high,worst_high,targets,+LIMIT=240)
$(call tb_add,target_header_mb,header_runs,targets,+LIMIT=2 +METRIC=one_beat +WARMUP=64)
$(call tb_add,target_skip_run,skip_runs,targets,+LIMIT=2 +METRIC=skip +WARMUP=64)
$(foreach c,$(TB_CABAC_MIXES),$(call tb_add,target_$c,$c,targets,+MIN_RATE=1.8 +METRIC=cabac))
$(call tb_add,target_first_bin,cabac_first_bin,first_bin,+LIMIT=80)

# The ffmpeg check takes every stream run except stat_long, whose picture is
# coded only in part, so the strict decoder check would fail on the
# macroblocks that are never sent.
TB_NO_DECODE := stat_long
TB_STREAM_TESTS := $(filter-out $(TB_NO_DECODE),$(foreach t,$(TB_TESTS),$(if $(filter stream,$(TB_TEST_$t)),$t)))

tb_case = $(TB_CASES)/$(TB_CASE_$1).case
tb_plusargs = +CASE=$(call tb_case,$1) +SEED=$(TB_SEED) +OUT_DIR=$2/out +TEST=$(TB_TEST_$1) $(TB_ARGS_$1)

# Simulator run: compiles and runs at once with the case's build parameters
TB_RUN = mkdir -p $2/out && rm -f $2/out/* && \
  nice $(SIM_CMD) $(TB_SV_FILES) $(TB_C_LIB) $(SIM_TOP_OPT) tb $(SIM_SEED_OPT) $(TB_SEED) $(TB_OPTS_$1) \
  `$(TB_PARAMS_BIN) $(call tb_case,$1) '$(SIM_PARAM_OPT)'` $(call tb_plusargs,$1,$2)

$(TB_PARAMS_BIN): $(TB_DIR)/akb_tb_params.c $(TB_C_HOST)
	@mkdir -p $(dir $@)
	gcc $(TB_C_FLAGS) -o $@ $^ -lm

$(addprefix $(RESULTS)/tb/,$(TB_TESTS)): $(TB_PARAMS_BIN)

# Verilator runs, for line, branch and cover-point coverage. One model is
# built for each set of build parameters. A run goes on past an assertion
# failure so that its coverage is still written, and the failure is then
# found in its log.
TB_VL_ROOT := $(abspath $(BUILD))/tb-verilator
TB_VL_LIB := $(TB_VL_ROOT)/libakbdv.a
TB_VL_FLAGS := $(VERILATOR_COV_FLAGS) $(VERILATOR_TOP_OPT) tb

# Rebuilt on every coverage run, which also drops the old Verilator models,
# so that no run uses a model built from older sources.
$(TB_VL_LIB): $(TB_C_LIB) FORCE
	rm -rf $(TB_VL_ROOT)
	@mkdir -p $(TB_VL_ROOT)/obj
	for f in $(TB_C_LIB); do \
	  gcc $(TB_C_FLAGS) -I`$(VERILATOR) --getenv VERILATOR_ROOT`/include/vltstd -c $$f \
	    -o $(TB_VL_ROOT)/obj/`basename $$f .c`.o || exit 1; \
	done
	ar rcs $@ $(TB_VL_ROOT)/obj/*.o

TB_VL_RUN = mkdir -p $2/out && rm -f $2/out/* && \
  params=`$(TB_PARAMS_BIN) $(call tb_case,$1) '$(VERILATOR_PARAM_OPT)'` && \
  model=$(TB_VL_ROOT)/`echo $$params | tr -d ' -' | tr '=' '_'` && \
  flock $$model.lock sh -c "test -x $$model/Vtb || $(VERILATOR) $(TB_VL_FLAGS) -Mdir $$model $$params \
    $(TB_SV_FILES) $(TB_VL_LIB) -CFLAGS -O2 > $$model.build.log 2>&1 || { tail -20 $$model.build.log; exit 1; }" && \
  { nice $$model/Vtb $(call verilator_run_opts,$(TB_SEED),$2/coverage.dat) \
      $(call tb_plusargs,$1,$2) > $2/sim.log 2>&1; \
    status=$$?; cat $2/sim.log; test $$status = 0 && ! grep -q '%Error' $2/sim.log; }

TB_COVER_TESTS ?= $(TB_TESTS)

.PHONY: tb-coverage

$(RESULTS)/tb-vl/%: $(TB_PARAMS_BIN) $(TB_VL_LIB) FORCE
	$(call check,tb-vl/$*,nice $(call TB_VL_RUN,$*,$(abspath $(BUILD))/tb-vl/$*))

tb-coverage: $(addprefix $(RESULTS)/tb-vl/,$(TB_COVER_TESTS))
	verilator_coverage --write $(BUILD)/tb-vl/merged.dat $(wildcard $(BUILD)/tb-vl/*/coverage.dat)
	verilator_coverage --annotate $(BUILD)/tb-vl/annotated --annotate-min 1 $(BUILD)/tb-vl/merged.dat
	$(call summary,$(addprefix tb-vl/,$(TB_COVER_TESTS)))

.PHONY: tb-list
tb-list:
	@echo $(TB_TESTS)
