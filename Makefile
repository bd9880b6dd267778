# Bronzite-IBDFE build and test entry points
include tools/tools.mk

PYTHON ?= python3
BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang

CENTRAL_F := rtl/central.f
DISTRIBUTED_F := rtl/distributed.f

.PHONY: all lint test elab clean

all: lint test elab

-include dv/unit/*/unit.mk
-include dv/tb/tb.mk

clean:
	rm -rf $(BUILD)
