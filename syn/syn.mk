# synthesis and timing, ASAP7 slow corner

SYN_DIR     := $(BUILD)/synth
SYN_SRC     ?= $(CURDIR)
SYN_UNITS   := sol_ingress sol_slice sol_csr
SYN_THREADS ?= 4
STA         ?= sta

# tag pipeline lookup and decision stages
SYN_WATCH   ?= *u_tagpipe?dec_q* *u_tagpipe?chk_q*

# the flow gets a clean make environment and the shared machine a low priority
SYN_FLOW = cd $(FLOW_HOME) && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp \
	nice -n 10 make --no-print-directory -f Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(SYN_DIR)) \
	SOL_SRC=$(abspath $(SYN_SRC)) NUM_CORES=$(SYN_THREADS)

syn_netlist = $(abspath $(SYN_DIR))/results/asap7/$(1)/base/1_2_yosys.v

# timing of top $(1) from netlists $(2)
define syn_sta
	@mkdir -p $(SYN_DIR)/$(1)
	libs="$$($(SYN_FLOW) DESIGN_NAME=$(1) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')"; \
	SYN_TOP=$(1) SYN_LIBS="$$libs" SYN_NETLISTS="$(2)" SYN_OUT=$(SYN_DIR)/$(1) SYN_WATCH="$(SYN_WATCH)" \
	SYN_SDC=syn/constraint.sdc nice -n 10 $(STA) -no_init -no_splash -threads $(SYN_THREADS) \
	-exit syn/sta.tcl > $(SYN_DIR)/$(1)/sta.log
endef

.PHONY: synth synth-slice

# Every distinct unit is synthesized once at full size, and the full design is then
# timed from the units and the synthesized top. Slice 0 stands for all eight, because
# SLICE_ID reaches nothing but assertions and eight slice netlists would not fit in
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
