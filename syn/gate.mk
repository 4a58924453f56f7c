# Gate-level simulation of the synthesized netlists, included by the top Makefile

GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
GATE_RC_NETLIST ?= $(BUILD)/synth-rc/$(RC_TOP).v
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_DEFINE := AKB_GATE

# The netlist is the full build, so a case runs only with these parameters.
GATE_PARAMS := MAX_WIDTH_MBS=512 CABAC_EN=1 TRANSFORM_8X8_EN=1 HIGH422_EN=1
GATE_TB_TESTS := mix_420_8bit cabac_mix_420_8bit

# Akebia-RC tests, named as in dv/rc/rc.mk. The netlist has the default size,
# so their cases must set no build parameter.
GATE_RC_TESTS := mix reset_mid

GATE_CHECKS := $(addprefix gate/,$(GATE_TB_TESTS) reset_x $(addprefix rc_,$(GATE_RC_TESTS)) rc_reset_x)

# The testbench types its probe ports with the design package, so the
# package is read beside the netlist.
GATE_TB_FILES := -F $(MODELS_F) rtl/akb_pkg.sv -F $(TB_DIR)/tb.f
GATE_RC_TB_FILES := -F $(MODELS_F) -F $(RC_DIR)/tb/tb.f

.PHONY: gate

gate: $(addprefix $(RESULTS)/,$(GATE_CHECKS))
	$(call summary,$(GATE_CHECKS))

# top-level cases, compared with the reference model as in RTL simulation
GATE_TB_RUN = params="`$(TB_PARAMS_BIN) $(call tb_case,$1)`" && \
  if [ "$$params" != "$(GATE_PARAMS)" ]; then \
    echo "case $(TB_CASE_$1) has build parameters $$params, the netlist only $(GATE_PARAMS)"; exit 1; \
  fi && \
  mkdir -p $2/out && rm -f $2/out/* && \
  nice $(GATE_SIM_CMD) --define $(GATE_DEFINE) --seed $(TB_SEED) $2 $(GATE_NETLIST) $(GATE_CELL_DIR) tb \
    $(GATE_TB_FILES) $(TB_C_LIB) $(call tb_plusargs,$1,$2)

# The run must also reach the testbench's last line, so that a run cut short
# without an error cannot pass.
GATE_RC_RUN = if [ -z "$(RC_CASE_$1)" ]; then echo "no Akebia-RC test named $1"; exit 1; fi && \
  params="$(if $(RC_CASE_$1),$(call rc_params,$1))" && \
  if [ -n "$$params" ]; then \
    echo "case $(RC_CASE_$1) has build parameters $$params, the netlist only the defaults"; exit 1; \
  fi && \
  nice $(GATE_SIM_CMD) --define $(GATE_DEFINE) --seed $(RC_SEED) $2 $(GATE_RC_NETLIST) $(GATE_CELL_DIR) tb \
    $(GATE_RC_TB_FILES) $(SIM_SV_LIB_OPT) $(abspath $(RC_SHARED:.so=)) $(call rc_plusargs,$1) && \
  grep -q '^TB END test=$(RC_TEST_$1): no testbench check failed' $2/sim.log

$(RESULTS)/gate/reset_x: FORCE
	$(call check,gate/reset_x,nice $(GATE_SIM_CMD) $(abspath $(BUILD))/gate/reset_x $(GATE_NETLIST) \
	  $(GATE_CELL_DIR) akb_gate_reset_tb -F $(MODELS_F) dv/gate/akb_gate_reset_tb.sv)

$(RESULTS)/gate/rc_reset_x: FORCE
	$(call check,gate/rc_reset_x,nice $(GATE_SIM_CMD) $(abspath $(BUILD))/gate/rc_reset_x $(GATE_RC_NETLIST) \
	  $(GATE_CELL_DIR) akb_gate_rc_reset_tb -F $(MODELS_F) dv/gate/akb_gate_rc_reset_tb.sv)

$(RESULTS)/gate/rc_%: $(RC_SHARED) FORCE
	$(call check,gate/rc_$*,$(call GATE_RC_RUN,$*,$(abspath $(BUILD))/gate/rc_$*))

$(RESULTS)/gate/%: $(TB_PARAMS_BIN) FORCE
	$(call check,gate/$*,$(call GATE_TB_RUN,$*,$(abspath $(BUILD))/gate/$*))
