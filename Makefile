# Solsona-LLC build and check targets

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
BUILD       ?= build
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
RUMUR       ?= rumur

FULL_F  := rtl/lint/sol_llc_lint.f
SMALL_F := rtl/sol_llc_small.f
VLT     := rtl/lint/verilator.vlt
FLOW_HOME ?= /opt/orfs/flow

.PHONY: all lint test elab model mutants clean
all: lint test elab

# lint: Verilator -Wall and slang on the full-size synthesis view and the reduced simulation build.
# The synthesis view compiles the assertions out, so signals that only assertions read
# are unused there; the reduced build lints them with the assertions in.
lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM --top-module sol_llc $(VLT) -f $(FULL_F)
	$(VERILATOR) --lint-only -Wall --top-module sol_llc $(VLT) -f $(SMALL_F)
	$(SLANG) --top sol_llc -f $(FULL_F) -q
	$(SLANG) --top sol_llc -f rtl/sol_llc_sim.f -q
	$(SLANG) --top sol_llc -f $(SMALL_F) -q
	@echo "lint: full-size and reduced builds clean"

# elab: yosys reads the whole design, no latch, loop, undriven or multi-driven net
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

include dv/unit/unit.mk
-include dv/dv.mk

clean:
	rm -rf $(BUILD)

test: unit

# mutants: the table's rows whose test is listed, each against its test
MUTANT_TESTS ?= unit-common unit-csr unit-tagpipe unit-ingress unit-data unit-mem unit-slice
mutants:
	dv/mutants/run.sh $(MUTANT_TESTS)

# model: the rumur models, outside CI; each run is cut at five minutes
MODELS := $(basename $(notdir $(wildcard model/*.m)))
model: $(addprefix model-,$(MODELS))
model-%:
	@mkdir -p $(BUILD)/model
	$(RUMUR) --output $(BUILD)/model/$*.c model/$*.m
	cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	timeout 300 $(BUILD)/model/$* | tee $(BUILD)/model/$*.log | tail -20
