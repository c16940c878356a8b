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

# Package sizes of the layout, which a second top-level testbench build also takes. The
# tag and directory rows are under the flop limit of sol_ram_1p at these sizes, and the
# limit of zero puts them in macros to keep the layout units small.
PNR_SIZES ?= SOL_NUM_CORES=4 SOL_GENERAL_TRACKERS=8 SOL_EVICT_TRACKERS=4 SOL_WB_ENTRIES=4 \
             SOL_WRITE_TABLE=8 SOL_DATA_QUEUE=4 SOL_LLC_SET_BITS=4 SOL_DIR_SET_BITS=3 \
             SOL_RAM_FLOP_MAX_BITS=0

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

# elab: yosys reads the design, no latch, loop, undriven or multi-driven net
# The whole sol_llc at full size takes Yosys about 13 GB. Each part is checked alone
# and the top with the parts as black boxes, all at full size, and the whole design
# once more flat at the layout sizes, so that a loop through the ports of two parts
# is still found.
ELAB_PARTS := sol_slice sol_ingress sol_csr
ELAB_RUNS  := $(addprefix elab-,$(ELAB_PARTS) sol_llc)
.PHONY: $(ELAB_RUNS) elab-layout-sizes
elab: $(ELAB_RUNS) elab-layout-sizes
	@echo "elab: $(ELAB_PARTS), sol_llc and sol_llc at the layout sizes clean"

elab-sol_llc: ELAB_BLACKBOXES = $(ELAB_PARTS)
$(ELAB_RUNS): elab-%:
	@mkdir -p $(BUILD)/elab
	ELAB_TOP=$* ELAB_BLACKBOXES="$(ELAB_BLACKBOXES)" ELAB_DIR=$(BUILD)/elab TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl

elab-layout-sizes:
	@mkdir -p $(BUILD)/elab
	ELAB_TOP=sol_llc ELAB_DEFINES="$(PNR_SIZES)" TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/sol_llc_layout_sizes.log -c syn/elab.tcl

include dv/unit/unit.mk
include dv/formal/formal.mk
-include dv/dv.mk

clean:
	rm -rf $(BUILD)

test: unit

# mutants: the table's rows whose test is listed, each built and run against its test.
# A mutant waits for its unit's own build, so the compiler cache holds every file it leaves alone.
MUTANT_TESTS ?= unit-common unit-csr unit-tagpipe unit-ingress unit-data unit-mem unit-slice unit-reloc unit-quiesce unit-maint
MUTANT_ROWS  := $(shell awk -F'\t' -v tests=" $(MUTANT_TESTS) " 'NR > 1 && index(tests, " " $$7 " ") { print $$1 ":" $$7 }' dv/mutants/mutants.tsv)
mutants: $(foreach row,$(MUTANT_ROWS),mutant-$(firstword $(subst :, ,$(row))))
	@BUILD=$(BUILD) dv/mutants/run.sh summary $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))

$(foreach row,$(MUTANT_ROWS),$(eval mutant-$(firstword $(subst :, ,$(row))): | $(subst unit-,unit-build-,$(lastword $(subst :, ,$(row))))))
mutant-%:
	+@BUILD=$(BUILD) dv/mutants/run.sh one $*

# model: the rumur models, outside CI, each on one thread and cut at five minutes of processor time.
# A run with MODEL_EXPECT set must stop with that error.
MODEL_RUNS := sol_msg sol_msg_three_lines sol_msg_three_lines_classic sol_msg_three_lines_noninclusive \
              sol_msg_maintenance sol_msg_maintenance_classic sol_msg_maintenance_noninclusive \
              sol_msg_two_ways sol_msg_two_ways_classic sol_msg_two_ways_noninclusive \
              sol_msg_slices sol_msg_slices_noninclusive sol_msg_slices_early sol_msg_take_early \
              sol_pipe sol_pipe_plan
MODEL_FIXED := SWITCHING:false
MODEL_SET_sol_msg                          := QUEUED_ACKS:false
MODEL_SET_sol_msg_three_lines              := THREE_LINES:true $(MODEL_FIXED) QUEUED_ACKS:false
MODEL_SET_sol_msg_three_lines_classic      := THREE_LINES:true LATE_THIRD_LINE:true QUEUED_ACKS:false
MODEL_SET_sol_msg_three_lines_noninclusive := THREE_LINES:true LATE_THIRD_LINE:true ONE_COMMIT_POLICY:NonInclusive QUEUED_ACKS:false
MODEL_SET_sol_msg_maintenance              := MAINTENANCE:true $(MODEL_FIXED)
MODEL_SET_sol_msg_maintenance_classic      := MAINTENANCE:true $(MODEL_FIXED) FIRST_POLICY:Classic
MODEL_SET_sol_msg_maintenance_noninclusive := MAINTENANCE:true $(MODEL_FIXED) FIRST_POLICY:NonInclusive
MODEL_SET_sol_msg_two_ways                 := TWO_WAYS:true $(MODEL_FIXED)
MODEL_SET_sol_msg_two_ways_classic         := TWO_WAYS:true $(MODEL_FIXED) FIRST_POLICY:Classic
MODEL_SET_sol_msg_two_ways_noninclusive    := TWO_WAYS:true $(MODEL_FIXED) FIRST_POLICY:NonInclusive
MODEL_SET_sol_msg_slices                   := SLICE_CHANGE:true $(MODEL_FIXED) QUEUED_ACKS:false
MODEL_SET_sol_msg_slices_noninclusive      := SLICE_CHANGE:true $(MODEL_FIXED) FIRST_POLICY:NonInclusive QUEUED_ACKS:false
MODEL_SET_sol_msg_slices_early             := SLICE_CHANGE:true $(MODEL_FIXED) QUIESCE_WAITS_WRITES:false
MODEL_SET_sol_msg_take_early               := $(MODEL_FIXED) QUEUED_ACKS:false TAKE_HOLDS_LINE:false
MODEL_SET_sol_pipe_plan                    := PLAN_ISSUE_RULE:true
MODEL_EXPECT_sol_msg_slices_early := read returned stale data
MODEL_EXPECT_sol_msg_take_early   := invariant "memory or llc holds the latest write" failed
MODEL_EXPECT_sol_pipe_plan        := invariant "directory matches holders" failed
model: $(addprefix model-,$(MODEL_RUNS))
.PRECIOUS: $(BUILD)/model/sol_msg_%.m $(BUILD)/model/sol_pipe_%.m $(BUILD)/model/%.m

# each NAME:value pair rewrites one constant line, and a pair that finds no such line is an error
model_name  = $(word 1,$(subst :, ,$1))
model_value = $(word 2,$(subst :, ,$1))
model_set   = sed $(foreach pair,$1,-e 's/^  $(call model_name,$(pair)): [A-Za-z]*;/  $(call model_name,$(pair)): $(call model_value,$(pair));/') $2 > $3 \
              $(foreach pair,$1,&& grep -q '^  $(call model_name,$(pair)): $(call model_value,$(pair));' $3)

$(BUILD)/model/sol_msg_%.m: model/sol_msg.m Makefile
	@mkdir -p $(@D) && $(call model_set,$(MODEL_SET_sol_msg_$*),$<,$@)
$(BUILD)/model/sol_pipe_%.m: model/sol_pipe.m Makefile
	@mkdir -p $(@D) && $(call model_set,$(MODEL_SET_sol_pipe_$*),$<,$@)
$(BUILD)/model/%.m: model/%.m Makefile
	@mkdir -p $(@D) && $(if $(MODEL_SET_$*),$(call model_set,$(MODEL_SET_$*),$<,$@),cp $< $@)

model-%: $(BUILD)/model/%.m
	$(RUMUR) --threads 1 --output $(BUILD)/model/$*.c $<
	cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$* $(BUILD)/model/$*.c -lpthread
	@rc=0; TIMEFORMAT='$* used %U s of processor time'; \
	time (ulimit -t 300; $(BUILD)/model/$* > $(BUILD)/model/$*.log 2>&1) || rc=$$?; tail -5 $(BUILD)/model/$*.log; \
	if [ -n '$(MODEL_EXPECT_$*)' ]; then \
	  test $$rc -eq 1 && grep -qF '$(MODEL_EXPECT_$*)' $(BUILD)/model/$*.log; \
	else \
	  test $$rc -eq 0 && grep -q 'No error found' $(BUILD)/model/$*.log; \
	fi
include syn/syn.mk
