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

# Verilator's C++ goes through ccache when the machine has it, with the cache inside the build folder
ifneq ($(shell command -v ccache),)
export OBJCACHE       := ccache
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

.PHONY: all lint test elab model mutants clean
all: lint test elab

# lint: Verilator -Wall and slang on the full-size synthesis view and the reduced simulation build.
# The synthesis view compiles the assertions out, so signals that only assertions read
# are unused there; the reduced build lints them with the assertions in.
LINT_STEPS := verilator-full verilator-small slang-full slang-sim slang-small
.PHONY: $(addprefix lint-,$(LINT_STEPS))
lint: $(addprefix lint-,$(LINT_STEPS))
	@echo "lint: full-size and reduced builds clean"

lint-verilator-full:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM --top-module sol_llc $(VLT) -f $(FULL_F)
lint-verilator-small:
	$(VERILATOR) --lint-only -Wall --top-module sol_llc $(VLT) -f $(SMALL_F)
lint-slang-full:
	$(SLANG) --top sol_llc -f $(FULL_F) -q
lint-slang-sim:
	$(SLANG) --top sol_llc -f rtl/sol_llc_sim.f -q
lint-slang-small:
	$(SLANG) --top sol_llc -f $(SMALL_F) -q

# elab: yosys reads the whole design, no latch, loop, undriven or multi-driven net
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

include dv/unit/unit.mk
-include dv/dv.mk

clean:
	rm -rf $(BUILD)

test: unit

# mutants: the table's rows whose test is listed, each built and run against its test.
# A mutant waits for its unit's own build, so the compiler cache holds every file it leaves alone.
MUTANT_TESTS ?= unit-common unit-csr unit-tagpipe unit-ingress unit-data unit-mem unit-slice unit-reloc
MUTANT_ROWS  := $(shell awk -F'\t' -v tests=" $(MUTANT_TESTS) " 'NR > 1 && index(tests, " " $$7 " ") { print $$1 ":" $$7 }' dv/mutants/mutants.tsv)
mutants: $(foreach row,$(MUTANT_ROWS),mutant-$(firstword $(subst :, ,$(row))))
	@BUILD=$(BUILD) dv/mutants/run.sh summary $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))

$(foreach row,$(MUTANT_ROWS),$(eval mutant-$(firstword $(subst :, ,$(row))): | $(subst unit-,unit-build-,$(lastword $(subst :, ,$(row))))))
mutant-%:
	+@BUILD=$(BUILD) dv/mutants/run.sh one $*

# model: the rumur models, outside CI; each run is cut at five minutes.
# sol_pipe_plan runs the plan's original issue rule and must find its counterexample.
MODEL_RUNS := sol_msg sol_msg_three_lines sol_pipe sol_pipe_plan
model: $(addprefix model-,$(MODEL_RUNS))

$(BUILD)/model/sol_msg.m: model/sol_msg.m ; @mkdir -p $(@D) && cp $< $@
$(BUILD)/model/sol_pipe.m: model/sol_pipe.m ; @mkdir -p $(@D) && cp $< $@
$(BUILD)/model/sol_msg_three_lines.m: model/sol_msg.m
	@mkdir -p $(@D) && sed 's/^  THREE_LINES: false;/  THREE_LINES: true;/' $< > $@
$(BUILD)/model/sol_pipe_plan.m: model/sol_pipe.m
	@mkdir -p $(@D) && sed 's/^  PLAN_ISSUE_RULE: false;/  PLAN_ISSUE_RULE: true;/' $< > $@

model-%: $(BUILD)/model/%.m
	$(RUMUR) --output $(BUILD)/model/$*.c $<
	cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	@rc=0; timeout 300 $(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1 || rc=$$?; tail -5 $(BUILD)/model/$*.log; \
	if [ "$*" = sol_pipe_plan ]; then \
	  test $$rc -eq 1 && grep -q 'invariant "directory matches holders" failed' $(BUILD)/model/$*.log; \
	else \
	  test $$rc -eq 0 && grep -q 'No error found' $(BUILD)/model/$*.log; \
	fi
include syn/syn.mk
