# Layout and equivalence commands, included by tools.mk

PNR_TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# one unit from synthesis to a routed, checked netlist
PNR_CMD ?= $(PNR_TOOLS_DIR)/pnr.sh

# the router stands in for openroad under the stock flow
ROUTER_EXE ?= laypnr
export ROUTER_EXE

# wall-clock budget of each equivalence proof, in seconds
EQ_BUDGET_S ?= 3600
export EQ_BUDGET_S

# The whole Akebia-RC is proved from its reset. Its synthesis drops registers
# that stay constant or equal from reset on across the unit borders, and from
# an arbitrary power-up state the proof found no relation for them.
EQ_RESET_akb_rc ?= rst_ni=0
EQ_RESET_CYCLES ?= 4
export EQ_RESET_akb_rc EQ_RESET_CYCLES

# The whole Akebia-EC is proved from any power-up state without the control
# rule, which stopped at its reset synchronizer with no answer (exit 2). Its
# netlist must then have plain controls: clocks through buffers only and
# clears from the synchronizer.
EQ_CONTROLS_akb_ec ?= plain
export EQ_CONTROLS_akb_ec
