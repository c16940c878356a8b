# unit testbenches: dv/unit/NAME/tb_NAME.f with top module tb_NAME, unless UNIT_FILE_NAME and UNIT_TOP_NAME say otherwise

UNITS            ?= common csr ingress tagpipe slice mem data reloc reloc_full formal quiesce maint
UNIT_SEEDS_common = 1 7
UNIT_SEEDS_csr    = 1 9
UNIT_SEEDS_tagpipe = 1 2
UNIT_SEEDS_slice  = 1 2 3 4 5 6 7 8
UNIT_SEEDS_ingress = 1 2
UNIT_EXTRA_ingress = --output-split-cfuncs 3000 dv/unit/ingress/tb_ingress.vlt
UNIT_FILE_mem     = dv/unit/mem/tb_mem.f
UNIT_TOP_mem      = tb_sol_mem
UNIT_SEEDS_mem    = 1 2
UNIT_FILE_data    = dv/unit/mem/tb_data.f
UNIT_TOP_data     = tb_sol_data
UNIT_SEEDS_data   = 1 6
UNIT_EXTRA_csr    = -CFLAGS -I$(CURDIR)/sw/include
UNIT_EXTRA_data   = dv/unit/mem/tb_data.vlt
UNIT_SEEDS_reloc  = 1 2
UNIT_SEEDS_quiesce = 1 2
UNIT_SEEDS_maint  = 1 2
UNIT_FILE_reloc_full = dv/unit/reloc/tb_reloc_full.f
UNIT_TOP_reloc_full = tb_reloc
UNIT_SEEDS_reloc_full = 3
UNIT_FILE_formal = dv/formal/tb_formal.f
UNIT_SEEDS_formal = 1 2
UNIT_EXTRA_formal = dv/formal/tb_formal.vlt
# the runs of most units take seconds, so their C++ is compiled without optimisation
UNIT_OPT          = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
UNIT_OPT_slice    = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
UNIT_OPT_tagpipe  = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# Verilator only writes the C++. The compile runs in the job slots of make -j when given, else in JOBS.
# One file per object (no output groups) keeps ccache hits for the files a mutant leaves alone.
UNIT_VFLAGS = --cc --exe --main --timing --assert -Wall --verilate-jobs 1 --output-groups 0 $(VLT)

.PHONY: unit
unit: $(addprefix unit-,$(UNITS))

unit-build-%:
	@mkdir -p $(BUILD)/unit/$*
	@$(VERILATOR) $(UNIT_VFLAGS) $(UNIT_EXTRA_$*) --top-module $(or $(UNIT_TOP_$*),tb_$*) --prefix Vtb_$* \
	  -f $(or $(UNIT_FILE_$*),dv/unit/$*/tb_$*.f) --Mdir $(BUILD)/unit/$* -o Vtb_$* > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	+@$(MAKE) --no-print-directory -C $(BUILD)/unit/$* -f Vtb_$*.mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS)) $(or $(UNIT_OPT_$*),$(UNIT_OPT)) >> $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@echo "unit $*: built"

# every seed is its own target, so the seeds of one build run side by side
define unit_seed_rules
.PHONY: unit-run-$(1)
unit-run-$(1): $(foreach seed,$(or $(UNIT_SEEDS_$(1)),1),unit-run-$(1)-$(seed))
unit-run-$(1)-%:
	@log=$(BUILD)/unit/$(1)/run_$$*.log; \
	$(BUILD)/unit/$(1)/Vtb_$(1) +seed=$$* > $$$$log 2>&1 || { tail -20 $$$$log; echo "unit $(1) seed $$*: FAILED"; exit 1; }; \
	grep -Eq '^[0-9]+ passed, 0 failed' $$$$log || { tail -20 $$$$log; echo "unit $(1) seed $$*: no passing summary"; exit 1; }; \
	echo "unit $(1) seed $$*: $$$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$$$log | tail -1)"
endef
$(foreach name,$(UNITS),$(eval $(call unit_seed_rules,$(name))))

unit-%: unit-build-%
	+@$(MAKE) --no-print-directory unit-run-$*
