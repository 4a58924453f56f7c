# Unit test of the CAVLC coder, included by the project Makefile

CAVLC_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
CAVLC_BUILD ?= build/unit/cavlc
CAVLC_SEEDS ?= 1 2 3
# SIM_CMD and its option variables come from tools/tools.mk
VERILATOR ?= verilator

CAVLC_SOURCES := $(CAVLC_DIR)/tb_cavlc.sv $(CAVLC_DIR)/cavlc_ref.c
CAVLC_DEPS := $(CAVLC_SOURCES) $(CAVLC_DIR)/cavlc.f $(wildcard $(CAVLC_DIR)/../../../rtl/akb_cavlc*.sv)

.PHONY: test-cavlc test-cavlc-verilator

# every seed must end with the PASS line and a zero exit status
test-cavlc:
	@if [ -z "$(SIM_CMD)" ]; then echo "test-cavlc: no simulator command (SIM_CMD)"; exit 1; fi
	@mkdir -p $(CAVLC_BUILD)
	@set -e; for seed in $(CAVLC_SEEDS); do \
	  log=$(abspath $(CAVLC_BUILD))/seed$$seed.log; \
	  if (cd $(CAVLC_BUILD) && $(SIM_CMD) -F $(CAVLC_DIR)/cavlc.f $(CAVLC_SOURCES) \
	      $(SIM_TOP_OPT) tb_cavlc $(SIM_SEED_OPT) $$seed +seed=$$seed) > $$log 2>&1 \
	      && grep -q "tb_cavlc: PASS" $$log; then \
	    echo "test-cavlc: seed $$seed passed"; \
	  else \
	    tail -n 30 $$log; echo "test-cavlc: seed $$seed FAILED"; exit 1; \
	  fi; \
	done

$(CAVLC_BUILD)/verilator/vtb_cavlc: $(CAVLC_DEPS)
	@mkdir -p $(CAVLC_BUILD)/verilator
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -F $(CAVLC_DIR)/cavlc.f $(CAVLC_SOURCES) --top-module tb_cavlc \
	  -Mdir $(CAVLC_BUILD)/verilator -o vtb_cavlc

test-cavlc-verilator: $(CAVLC_BUILD)/verilator/vtb_cavlc
	@set -e; for seed in $(CAVLC_SEEDS); do \
	  log=$(CAVLC_BUILD)/verilator/seed$$seed.log; \
	  if $(CAVLC_BUILD)/verilator/vtb_cavlc +seed=$$seed > $$log 2>&1 \
	      && grep -q "tb_cavlc: PASS" $$log; then \
	    echo "test-cavlc-verilator: seed $$seed passed"; \
	  else \
	    tail -n 30 $$log; echo "test-cavlc-verilator: seed $$seed FAILED"; exit 1; \
	  fi; \
	done
