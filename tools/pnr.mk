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

# Both blocks are proved whole from any power-up state without the control
# rule, which paired no register of the reference with the output flop of
# their reset synchronizer and gave no answer (exit 2). Their netlists must
# then have plain controls: clocks through buffers only and clears from the
# synchronizer.
EQ_CONTROLS_akb_ec ?= plain
EQ_CONTROLS_akb_rc ?= plain
export EQ_CONTROLS_akb_ec EQ_CONTROLS_akb_rc
