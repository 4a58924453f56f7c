# Unit-by-unit layout at the slow and fast corners, included by the top Makefile

PNR_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PNR_BUILD := $(BUILD)/pnr

# Akebia-EC units of the full-size top at its parameters. akb_fifo is laid out
# as the widest and deepest of its four top-level queues (the command queue,
# hdr_cmd_t of 95 bits and 32 entries).
PNR_EC_UNITS := akb_cabac_bin akb_ingress akb_cavlc akb_cabac_ctx akb_mb_store akb_hdr_writer \
  akb_assembler akb_fifo akb_cabac_bae akb_regs
PNR_PARAMS_akb_fifo := WIDTH=95 DEPTH=32

# Akebia-RC units at the parameters of the default akb_rc. rc_sums_queue is
# its queue of issue sums (u_sums_queue), rc_sums_t of 78 bits and
# SLICES_IN_FLIGHT entries. It holds more entries than the other five queues
# together, which are two to four entries deep.
PNR_RC_UNITS := akb_rc_ctx akb_rc_req akb_rc_fb akb_rc_aq akb_rc_regs akb_rc_bu rc_sums_queue
PNR_PARAMS_akb_rc_regs := NUM_STREAMS=256 SLICES_IN_FLIGHT=32
PNR_PARAMS_akb_rc_req := NUM_STREAMS=256 SLICES_IN_FLIGHT=32
PNR_PARAMS_akb_rc_fb := NUM_STREAMS=256 SLICES_IN_FLIGHT=32
PNR_PARAMS_akb_rc_ctx := NUM_STREAMS=256
PNR_PARAMS_akb_rc_bu := NUM_STREAMS=256
PNR_PARAMS_akb_rc_aq := NUM_STREAMS=256
PNR_TOP_rc_sums_queue := akb_fifo
PNR_PARAMS_rc_sums_queue := WIDTH=78 DEPTH=32

# Each block whole, so that the paths between its units and through the logic
# of its top level are laid out and timed as well. The blocks are larger than
# one unit, so each has a cell limit of its own.
PNR_BLOCK_UNITS := akb_ec_top akb_rc_top

# Akebia-EC at its full size, about 156,000 cells after synthesis
PNR_TOP_akb_ec_top := akb_ec
PNR_CELL_LIMIT_akb_ec_top := 180000

# Akebia-RC at 129 streams, the least size at which every stream table that is
# a macro at 256 is still one, because the RAM wrapper builds arrays of up to
# 4,096 bits from flops and the model's newest-picture table (u_newest_table)
# holds 32 bits a stream.
PNR_TOP_akb_rc_top := akb_rc
PNR_PARAMS_akb_rc_top := NUM_STREAMS=129 SLICES_IN_FLIGHT=32
PNR_CELL_LIMIT_akb_rc_top := 80000

# PNR_UNITS can name a subset, such as $(PNR_RC_UNITS) alone.
PNR_UNITS ?= $(PNR_EC_UNITS) $(PNR_RC_UNITS) $(PNR_BLOCK_UNITS)

pnr_top = $(or $(PNR_TOP_$1),$1)
pnr_rc = $(filter $1,$(PNR_RC_UNITS) akb_rc_top)
pnr_block = $(if $(pnr_rc),Akebia-RC,Akebia-EC)
pnr_list = $(if $(pnr_rc),$(RC_F),$(RTL_F))

# cores for each layout, and layouts at once
PNR_CORES ?= 2
PNR_JOBS ?= 2

.PHONY: pnr pnr-report

PNR_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

pnr:
	-@$(PNR_MAKE) -k -j$(PNR_JOBS) $(PNR_UNITS:%=$(PNR_BUILD)/%/verdict)
	@$(PNR_MAKE) pnr-report

pnr-report:
	@mkdir -p $(PNR_BUILD)
	@python3 $(PNR_DIR)/report.py $(PNR_BUILD) \
	  $(foreach unit,$(PNR_UNITS),$(call pnr_block,$(unit)):$(unit):$(call pnr_top,$(unit))) \
	  > $(PNR_BUILD)/summary.txt; status=$$?; cat $(PNR_BUILD)/summary.txt; exit $$status

$(PNR_BUILD)/%/verdict: FORCE
	@test -n "$(PNR_CMD)" || { echo "make pnr: PNR_CMD is not set (tools/pnr.mk)"; false; }
	@mkdir -p $(PNR_BUILD)
	PNR_CORES=$(PNR_CORES) $(if $(PNR_CELL_LIMIT_$*),PNR_CELL_LIMIT=$(PNR_CELL_LIMIT_$*)) $(PNR_CMD) $(PNR_BUILD)/$* $(call pnr_top,$*) $(call pnr_list,$*) $(MODELS_F) \
	  $(PNR_DIR)/constraints.sdc $(PNR_DIR)/config.mk $(addprefix -G ,$(PNR_PARAMS_$*)) \
	  > $(PNR_BUILD)/$*.log 2>&1; status=$$?; tail -3 $(PNR_BUILD)/$*.log; exit $$status
