# Aberlour-TLB build and check targets
SHELL := /bin/bash
BUILD ?= build
RTL_F := rtl/abt.f
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

BUILDS := default nog nolink min
PARAMS_default := -GGSTAGE_EN=1 -GXLINK_EN=1
PARAMS_nog := -GGSTAGE_EN=0 -GXLINK_EN=1
PARAMS_nolink := -GGSTAGE_EN=1 -GXLINK_EN=0
PARAMS_min := -GGSTAGE_EN=0 -GXLINK_EN=0

UNIT_TESTS :=
TOP_TESTS :=

.PHONY: all lint test elab coverage formal mutants model synth pnr qemu clean

all: lint elab test

-include dv/unit/*/unit.mk
-include dv/tb/top.mk
-include model/model.mk

clean:
	rm -rf $(BUILD)
