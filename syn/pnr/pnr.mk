# Unit-by-unit layout at the slow and fast corners, included by the top Makefile

PNR_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PNR_BUILD := $(BUILD)/pnr

# Units of the full-size top at its parameters. akb_fifo is laid out as the
# widest and deepest of its four top-level queues (the command queue,
# hdr_cmd_t of 95 bits and 32 entries).
PNR_UNITS ?= akb_cabac_bin akb_ingress akb_cavlc akb_cabac_ctx akb_mb_store akb_hdr_writer \
  akb_assembler akb_fifo akb_cabac_bae akb_regs
PNR_PARAMS_akb_fifo := WIDTH=95 DEPTH=32

# cores for each layout, and layouts at once
PNR_CORES ?= 3
PNR_JOBS ?= 2

.PHONY: pnr pnr-report

PNR_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

pnr:
	-@$(PNR_MAKE) -k -j$(PNR_JOBS) $(PNR_UNITS:%=$(PNR_BUILD)/%/verdict)
	@$(PNR_MAKE) pnr-report

pnr-report:
	@mkdir -p $(PNR_BUILD)
	@python3 $(PNR_DIR)/report.py $(PNR_BUILD) $(PNR_UNITS) > $(PNR_BUILD)/summary.txt; \
	  status=$$?; cat $(PNR_BUILD)/summary.txt; exit $$status

$(PNR_BUILD)/%/verdict: FORCE
	@test -n "$(PNR_CMD)" || { echo "make pnr: PNR_CMD is not set (tools/pnr.mk)"; false; }
	@mkdir -p $(PNR_BUILD)
	PNR_CORES=$(PNR_CORES) $(PNR_CMD) $(PNR_BUILD)/$* $* $(RTL_F) $(MODELS_F) \
	  $(PNR_DIR)/constraints.sdc $(PNR_DIR)/config.mk $(addprefix -G ,$(PNR_PARAMS_$*)) \
	  > $(PNR_BUILD)/$*.log 2>&1; status=$$?; tail -3 $(PNR_BUILD)/$*.log; exit $$status
