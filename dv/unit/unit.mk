# unit testbenches: dv/unit/NAME/tb_NAME.f with top module tb_NAME, unless UNIT_FILE_NAME and UNIT_TOP_NAME say otherwise

UNITS            ?= common csr ingress tagpipe slice mem data
UNIT_SEEDS_common = 1 7
UNIT_SEEDS_csr    = 1 9
UNIT_SEEDS_tagpipe = 1 2
UNIT_SEEDS_slice  = 1 2 3 4
UNIT_SEEDS_ingress = 1 2
UNIT_EXTRA_ingress = --output-split-cfuncs 3000 dv/unit/ingress/tb_ingress.vlt
UNIT_FILE_mem     = dv/unit/mem/tb_mem.f
UNIT_TOP_mem      = tb_sol_mem
UNIT_SEEDS_mem    = 1 2
UNIT_FILE_data    = dv/unit/mem/tb_data.f
UNIT_TOP_data     = tb_sol_data
UNIT_SEEDS_data   = 1 6
UNIT_EXTRA_csr    = -CFLAGS -I$(CURDIR)/sw/include
UNIT_VFLAGS       = --binary --timing --assert -Wall -j $(JOBS) $(VLT) \
                    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
UNIT_EXTRA_data   = dv/unit/mem/tb_data.vlt -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: unit
unit: $(addprefix unit-,$(UNITS))

unit-build-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(UNIT_VFLAGS) $(UNIT_EXTRA_$*) --top-module $(or $(UNIT_TOP_$*),tb_$*) \
	  -f $(or $(UNIT_FILE_$*),dv/unit/$*/tb_$*.f) --Mdir $(BUILD)/unit/$* -o Vtb_$* > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }

unit-run-%:
	@for seed in $(or $(UNIT_SEEDS_$*),1); do \
	  log=$(BUILD)/unit/$*/run_$$seed.log; \
	  $(BUILD)/unit/$*/Vtb_$* +seed=$$seed > $$log 2>&1 || { tail -20 $$log; echo "unit $* seed $$seed: FAILED"; exit 1; }; \
	  grep -Eq '^[0-9]+ passed, 0 failed' $$log || { tail -20 $$log; echo "unit $* seed $$seed: no passing summary"; exit 1; }; \
	  echo "unit $* seed $$seed: $$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -1)"; \
	done

unit-%: unit-build-%
	@$(MAKE) --no-print-directory unit-run-$*
