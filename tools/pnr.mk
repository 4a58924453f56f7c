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
