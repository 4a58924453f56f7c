# Commands of the team's tools, included by the top Makefile

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# simulation
SIM_CMD ?= poppy sim
SIM_ELAB_CMD ?= poppy elab
SIM_INIT_SEED ?= 1
SIM_RANDOM_INIT_OPTS ?= --two-state=random:$(SIM_INIT_SEED) --two-state-module akb_ec

# Options that take a value: the top module, the run's seed and a build
# parameter. A parameter option is written against its NAME=VALUE with no
# space. They are exported so that the scripts of the unit and mutant runs
# see them too.
SIM_TOP_OPT ?= --top
SIM_SEED_OPT ?= --seed
SIM_PARAM_OPT ?= -G
# the option that loads a shared library of DPI functions, before its path
SIM_SV_LIB_OPT ?= -sv_lib
export SIM_TOP_OPT SIM_SEED_OPT SIM_PARAM_OPT

# elaboration check and synthesis
ELAB_CMD ?= $(TOOLS_DIR)/elab.sh
SYNTH_CMD ?= $(TOOLS_DIR)/synth.sh

# layout and equivalence
include $(TOOLS_DIR)/pnr.mk

# gate-level simulation of a synthesized netlist
GATE_SIM_CMD ?= $(TOOLS_DIR)/gate_sim.sh

# open tools
VERILATOR ?= verilator
SLANG ?= slang

# Verilator coverage runs: model build flags, the parameter option, and the
# run options for a seed ($1) and a coverage file ($2)
VERILATOR_COV_FLAGS ?= --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
  --coverage-line --coverage-user -j 2
VERILATOR_TOP_OPT ?= --top-module
VERILATOR_PARAM_OPT ?= -G
verilator_run_opts = +verilator+seed+$1 +verilator+error+limit+100000 +verilator+coverage+file+$2
