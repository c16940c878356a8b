# synthesis and timing, ASAP7 slow corner

SYN_DIR     := $(BUILD)/synth
SYN_SRC     ?= $(CURDIR)
SYN_UNITS   := sol_ingress sol_slice sol_csr
SYN_THREADS ?= 4
STA         ?= sta

# tag pipeline lookup and decision stages
SYN_WATCH   ?= *u_tagpipe?dec_q* *u_tagpipe?chk_q*

# the flow gets a clean make environment and the shared machine a low priority
FLOW_WORK = $(SYN_DIR)
FLOW_SRC  = $(SYN_SRC)
SYN_FLOW  = cd $(FLOW_HOME) && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp \
	nice -n 10 make --no-print-directory -f Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(FLOW_WORK)) \
	SOL_SRC=$(abspath $(FLOW_SRC)) NUM_CORES=$(SYN_THREADS)

syn_netlist = $(abspath $(SYN_DIR))/results/asap7/$(1)/base/1_2_yosys.v

# timing of top $(1) from netlists $(2)
define syn_sta
	@mkdir -p $(SYN_DIR)/$(1)
	libs="$$($(SYN_FLOW) DESIGN_NAME=$(1) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	SYN_TOP=$(1) SYN_LIBS="$$libs" SYN_NETLISTS="$(2)" SYN_OUT=$(SYN_DIR)/$(1) SYN_WATCH="$(SYN_WATCH)" \
	SYN_SDC=syn/constraint.sdc nice -n 10 $(STA) -no_init -no_splash -threads $(SYN_THREADS) \
	-exit syn/sta.tcl > $(SYN_DIR)/$(1)/sta.log
	@tail -1 $(SYN_DIR)/$(1)/summary.txt | grep -qx end || { echo "$(1): timing summary incomplete"; exit 1; }
	@test -s $(SYN_DIR)/$(1)/setup_paths.rpt || { echo "$(1): no setup path report"; exit 1; }
endef

.PHONY: synth synth-slice pnr

# Every distinct unit is synthesized once at full size, and the full design is then
# timed from the units and the synthesized top. Slice 0 stands for all eight, because
# the slice index reaches only the snoop tags and eight slice netlists would not fit in
# memory, so the other seven are left as black boxes. The top is mapped flat, because
# the hierarchy pass wants a size for every black box, and its parameter overrides are
# stripped, since the STA netlist reader does not take them.
synth: $(addprefix synth-unit-,$(SYN_UNITS))
	$(SYN_FLOW) DESIGN_NAME=sol_llc SYNTH_HIERARCHICAL=0 "SYNTH_BLACKBOXES=$(SYN_UNITS)" \
	  $(call syn_netlist,sol_llc)
	@mkdir -p $(SYN_DIR)/sol_llc
	perl -0pe 's/ #\(\n(?:\s*\.\w+\([^()\n]*\),?\n)+\s*\) / /g' $(call syn_netlist,sol_llc) \
	  | perl -pe 's/^(\s*)sol_slice (\\gen_slice\[[1-9])/$$1sol_slice_shell $$2/' > $(SYN_DIR)/sol_llc/top.v
	$(call syn_sta,sol_llc,$(SYN_DIR)/sol_llc/top.v $(foreach unit,$(SYN_UNITS),$(call syn_netlist,$(unit))))
	cat $(foreach unit,$(SYN_UNITS) sol_llc,$(SYN_DIR)/$(unit)/summary.txt)

synth-slice: synth-unit-sol_slice
	cat $(SYN_DIR)/sol_slice/summary.txt

synth-unit-%:
	$(SYN_FLOW) DESIGN_NAME=$* synth
	$(call syn_sta,$*,$(call syn_netlist,$*))

# Layout goes unit by unit, because slice 0 with its ingress and registers is about
# 560,000 cells at the layout sizes and the flow needs about 18 GB for 60,000. Each unit
# of the layout top, or each sub-unit of a unit that stays far past 40,000 cells, is its
# own design of the flow with the same configuration and SDC, on a copy of rtl/ taken
# when the run starts. Units run one at a time, in the order of the list.
PNR_DIR   := $(BUILD)/pnr
PNR_CORES ?= 3
PNR_UNITS ?= sol_quiesce sol_tracker_out sol_tracker_entry sol_tagpipe_lock sol_tagpipe_issue \
             sol_tagpipe_lookup sol_mem sol_data sol_ingress_port sol_dir sol_csr sol_maint sol_snoop \
             sol_reloc sol_tracker_cam sol_ingress_reqxbar sol_tagpipe_decide_read \
             sol_tagpipe_decide_notice sol_tagpipe_decide_move sol_tagpipe_decide_maint sol_tracker_lbuf

PNR_FLOW    = $(SYN_FLOW) "SOL_SIZES=$(PNR_SIZES)" NUM_CORES=$(PNR_CORES)
pnr_reports = $(abspath $(PNR_DIR))/reports/asap7/$(1)/base
pnr_logs    = $(abspath $(PNR_DIR))/logs/asap7/$(1)/base

.PHONY: pnr-src pnr-synth pnr-report
pnr-src:
	rm -rf $(PNR_DIR)/src
	mkdir -p $(PNR_DIR)/src
	cp -r rtl $(PNR_DIR)/src
	date -u +%FT%TZ > $(PNR_DIR)/src/snapshot_time.txt

# the whole layout top through synthesis only, for its cell count and make gate-reset
pnr-synth: FLOW_WORK = $(PNR_DIR)
pnr-synth: FLOW_SRC = $(PNR_DIR)/src
pnr-synth: pnr-src
	$(PNR_FLOW) DESIGN_NAME=sol_pnr_slice synth
	@awk '/^=== design hierarchy ===/ { hier = 1 } hier && $$NF == "sol_pnr_slice" { print "cells after synthesis: " $$1; found = 1 } \
	  END { exit !found }' $(call pnr_reports,sol_pnr_slice)/synth_stat.txt

# A unit that fails goes on to the next, and the report then fails for it.
pnr: pnr-src
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report; exit $$status

# one unit from where it stopped, on the copy already taken
pnr-unit-%: FLOW_WORK = $(PNR_DIR)
pnr-unit-%: FLOW_SRC = $(PNR_DIR)/src
pnr-unit-%:
	$(PNR_FLOW) DESIGN_NAME=$* finish || { $(PNR_FLOW) DESIGN_NAME=$* elapsed; exit 1; }

# Latest arrival at each input and earliest required time at each output of the units
# without registers in the tag pipeline, synthesized at the layout sizes, for the port
# delays of those units (one SDC fragment per module in the budget folder).
PNR_BUDGET_DIR   = $(abspath $(PNR_DIR))/budget
PNR_BUDGET_UNITS ?= u_lookup u_decide/u_move

.PHONY: pnr-budget
pnr-budget: FLOW_WORK = $(PNR_DIR)
pnr-budget: FLOW_SRC = $(PNR_DIR)/src
pnr-budget:
	$(PNR_FLOW) DESIGN_NAME=sol_tagpipe synth
	@mkdir -p $(PNR_BUDGET_DIR)
	libs="$$($(PNR_FLOW) DESIGN_NAME=sol_tagpipe print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	SYN_TOP=sol_tagpipe SYN_LIBS="$$libs" SYN_NETLISTS=$(abspath $(PNR_DIR))/results/asap7/sol_tagpipe/base/1_2_yosys.v \
	SYN_SDC=syn/constraint.sdc SYN_OUT=$(PNR_BUDGET_DIR) SYN_BUDGET_UNITS="$(PNR_BUDGET_UNITS)" \
	nice -n 10 $(STA) -no_init -no_splash -exit syn/budget.tcl > $(PNR_BUDGET_DIR)/sta.log
	@tail -1 $(PNR_BUDGET_DIR)/budget.txt | grep -qx end || { echo "budget report incomplete"; exit 1; }
	cat $(PNR_BUDGET_DIR)/budget.txt

# figures of every unit, failing on a missing report, a line it cannot read or an unmet figure
pnr-report:
	@status=0; for unit in $(PNR_UNITS); do \
	  echo "== $$unit"; \
	  syn/pnr_report.sh $$unit $(call pnr_reports,$$unit) $(call pnr_logs,$$unit) || status=1; \
	done; exit $$status

# The layout netlist, started from X in Icarus with the library's cell models, must leave
# reset with every output known and then serve a read miss, an eviction and a read hit.
# Three specify paths of the flop models are not supported
# by Icarus and are reported as such, which does not change the logic.
GATE_DIR     := $(BUILD)/gate
GATE_NETLIST := $(PNR_DIR)/results/asap7/sol_pnr_slice/base/1_2_yosys.v
GATE_CELLS    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: gate-reset
gate-reset:
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST), run make pnr-synth first"; exit 1; }
	@mkdir -p $(GATE_DIR)
	iverilog -g2012 $(addprefix -D,$(PNR_SIZES)) -s sol_gate_reset_tb -o $(GATE_DIR)/reset.vvp \
	  $(PNR_DIR)/src/rtl/sol_pkg.sv dv/gate/sol_gate_reset_tb.sv dv/gate/sol_gate_macros.sv \
	  $(GATE_NETLIST) $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v > $(GATE_DIR)/build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/build.log; exit 1; }
	vvp -n $(GATE_DIR)/reset.vvp > $(GATE_DIR)/reset.log 2>&1; rc=$$?; \
	grep -E '^(MEASURED|FAIL)|passed, [0-9]+ failed$$' $(GATE_DIR)/reset.log; exit $$rc
