# Unit test of the CABAC context memory, included by the project Makefile

CTX_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
CTX_BUILD ?= build/unit/ctx
CTX_SEEDS ?= 1
CTX_WORDS ?= 60000
# SIM_CMD and its option variables come from tools/tools.mk
VERILATOR ?= verilator

CTX_SOURCES := $(CTX_DIR)/tb_cabac_ctx.sv $(CTX_DIR)/ctx_ref.c \
  $(abspath $(CTX_DIR)/../../model/akb_model_cabac_tables.c)
CTX_DEPS := $(CTX_SOURCES) $(CTX_DIR)/ctx.f $(abspath $(CTX_DIR)/../../../rtl/akb_cabac_ctx.sv) \
  $(abspath $(CTX_DIR)/../../../rtl/akb_pkg.sv)
CTX_COVERS := c_same_context c_forward c_forward_stalled

.PHONY: test-ctx test-ctx-verilator

# every seed must end with the PASS line and a zero exit status
test-ctx:
	@if [ -z "$(SIM_CMD)" ]; then echo "test-ctx: no simulator command (SIM_CMD)"; exit 1; fi
	@mkdir -p $(CTX_BUILD)
	@set -e; for seed in $(CTX_SEEDS); do \
	  log=$(abspath $(CTX_BUILD))/seed$$seed.log; \
	  if (cd $(CTX_BUILD) && $(SIM_CMD) -F $(CTX_DIR)/ctx.f $(CTX_SOURCES) \
	      $(SIM_TOP_OPT) tb_cabac_ctx $(SIM_SEED_OPT) $$seed +seed=$$seed +words=$(CTX_WORDS) \
	      $(if $(MAX_CYCLES),+max_cycles=$(MAX_CYCLES))) > $$log 2>&1 \
	      && grep -q "tb_cabac_ctx: PASS" $$log && ! grep -q "ERROR" $$log; then \
	    grep "^tb_cabac_ctx:" $$log; echo "test-ctx: seed $$seed passed"; \
	  else \
	    tail -n 30 $$log; echo "test-ctx: seed $$seed FAILED"; exit 1; \
	  fi; \
	done

# The Verilator build collects the RTL's cover points, and the run prints how
# often each was reached. A point that was never reached fails the run.
$(CTX_BUILD)/verilator/Vtb_cabac_ctx: $(CTX_DEPS)
	@mkdir -p $(CTX_BUILD)/verilator
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --coverage-user \
	  -F $(CTX_DIR)/ctx.f $(CTX_SOURCES) --top-module tb_cabac_ctx \
	  -Mdir $(CTX_BUILD)/verilator -o Vtb_cabac_ctx

test-ctx-verilator: $(CTX_BUILD)/verilator/Vtb_cabac_ctx
	@set -e; for seed in $(CTX_SEEDS); do \
	  log=$(CTX_BUILD)/verilator/seed$$seed.log; \
	  data=$(CTX_BUILD)/verilator/seed$$seed.dat; \
	  if $(CTX_BUILD)/verilator/Vtb_cabac_ctx +seed=$$seed +words=$(CTX_WORDS) \
	      +verilator+seed+$$seed +verilator+coverage+file+$$data > $$log 2>&1 \
	      && grep -q "tb_cabac_ctx: PASS" $$log && ! grep -q "ERROR" $$log; then \
	    echo "test-ctx-verilator: seed $$seed passed"; \
	  else \
	    tail -n 30 $$log; echo "test-ctx-verilator: seed $$seed FAILED"; exit 1; \
	  fi; \
	  for point in $(CTX_COVERS); do \
	    hits=$$(grep -a "o.$$point[^a-z_]" $$data | sed "s/.* //"); \
	    echo "test-ctx-verilator: seed $$seed cover $$point $${hits:-missing}"; \
	    [ -n "$$hits" ] && [ "$$hits" -gt 0 ]; \
	  done; \
	done
