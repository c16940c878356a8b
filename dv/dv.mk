# top-level testbench: one Verilator build, every test selected by +TEST and +SEED

DV_BUILD := $(BUILD)/dv
DV_TB    := $(DV_BUILD)/obj/tb
DV_JOBS  ?= 4
DV_COV_FLAGS ?= --coverage-line
DV_SRCS  := dv/tb/sol_tb_pkg.sv dv/tb/sol_ref_model.sv dv/tb/sol_tb_if.sv dv/tb/sol_apb_bfm.sv \
            dv/tb/sol_core_model.sv dv/tb/sol_checker.sv dv/tb/sol_axi_mem.sv dv/tb/sol_perf_mon.sv \
            dv/tests/sol_tests.sv dv/tb/tb_top.sv
DV_DEPS  := $(DV_SRCS) dv/tb/sol_tb_dpi.cpp \
            $(SMALL_F) $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/sim/*.sv)

# test.seed that must pass
DV_TESTS := smoke.1 dir_states.1 race_evict.1 race_writeback.1 stale_writeback.1 upgrade_lost.1 \
            dir_victims.1 incl_victims.1 random.1 random.2 random.3 reset_traffic.1 reset_traffic.2 \
            registers.1 err_data.1 err_tag.1 err_dir.1 err_axi_read.1 err_axi_write.1 err_snoop_timeout.1 \
            r1_credit_writeback.1 r2_victim_race.1 r2_victim_race.2 pipe_cancel_forward.1 \
            pipe_cancel_forward.2 s2_victim_reread.1 hit_latency.1 r8_hit_rate.1 r9_hit_rate_stall.1 \
            race_writeback_second_snoop.1 race_fill_behind_writeback.1 race_directory_row_back_to_back.1 \
            err_dir_marked_writeback.1 err_dir_marked_writeback_snoop.1 \
            maint_clean.1 maint_invalidate.1 maint_clean_invalidate.1 maint_random.1 maint_random.2 \
            maint_random.3 \
            uc1_relocating.1 uc1_relocating.2 uc1_classic.1 uc1_classic.2 reloc_pointer_hit.1 reloc_return.1 \
            reloc_race_evict.1 reloc_dir_victim.1 reloc_data_error.1 reloc_partition_full.1 reloc_target_in_flight.1 \
            reloc_guarded_ways.1 \
            noninc_drop.1 noninc_read_absent.1 noninc_writeback.1 noninc_dir_victim.1 noninc_axi_read_error.1 \
            noninc_maint.1 uc1_noninclusive.1 \
            maint_reloc.1 maint_set_way.1 maint_quarantine.1 maint_clean_quarantined_owner.1 \
            maint_quarantine_owner.1 retire_walk.1 retire_walk.2 \
            uc4_partition.1 uc4_partition.2 repartition.1 repartition.2 reset_mid_commit.1 reset_mid_commit.2 \
            first_cycle_after_reset.1 r12_stream.1 slices_8_4_8.1 slices_8_2_8.1 maint_whole_cache.1 \
            maint_whole_marks.1 reset_mid_quiesce.1 \
            counters.1 uc4_isolation.1 uc4_isolation.2 uc4_isolation.3 uc4_isolation.4 reset_mid_walk.1 \
            policy_cycle.1 policy_cycle.2 maint_set_way_traffic.1 k2_walker_clean.1 \
            s5_reloc_behind_walker.1 rsp_stall_evict.1 reloc_lost_victim.1 c1_fairness.1 \
            whole_clean_rate.1 k1_absent_bound.1 err_dir_marked_writeback_held_set.1 \
            err_dir_marked_writeback_stale.1 noninc_maint_whole_marks.1 noninc_marked_writeback.1 \
            counters_hit_miss.1 counters_reloc.1 counters_dir_victims.1 counters_ecc.1 \
            err_reloc_double_fault.1 err_reloc_double_fault_dirty.1 r10_dirty_stream.1 r10_dirty_stream_noninc.1 \
            partition_relocated_ways.1 partition_relocated_ways_classic.1 retire_relocated_ways.1 \
            noninc_writeback_relocated_ways.1 err_marked_writeback_relocated_ways.1 err_marked_writeback_no_way.1 \
            moveon_random.1 moveon_random.2 moveon_random.3

# test.seed that fail today or have not yet passed, each listed in the known issues; they run and report but do not fail make test
DV_KNOWN := err_marked_reloc_read.1 err_marked_writeback_no_way_reloc.1

# test.seed of either list that took 80 s or more in a CI run, longest first, so that the
# last runs to start are short ones. Known failures are listed too, because dv-known
# would otherwise start them after every other run. The three tests of partitions left one
# way took 240 to 260 s each outside CI, and the three seeds of moveon_random 69 to 76 s,
# three at a time, and up to 186 s on a busier machine.
DV_FIRST := moveon_random.1 moveon_random.3 moveon_random.2 reset_mid_commit.2 reset_mid_commit.1 \
            retire_relocated_ways.1 partition_relocated_ways_classic.1 partition_relocated_ways.1 \
            policy_cycle.2 policy_cycle.1 \
            pipe_cancel_forward.2 pipe_cancel_forward.1 uc1_noninclusive.1 reset_mid_quiesce.1 \
            r2_victim_race.2 r2_victim_race.1 uc4_partition.2 uc4_partition.1 maint_whole_cache.1 \
            s5_reloc_behind_walker.1 repartition.2 repartition.1 slices_8_2_8.1 k2_walker_clean.1 \
            slices_8_4_8.1 reloc_race_evict.1 race_fill_behind_writeback.1 first_cycle_after_reset.1 \
            reset_traffic.1 reset_traffic.2 stale_writeback.1 r10_dirty_stream.1 r10_dirty_stream_noninc.1 uc4_isolation.1 \
            uc4_isolation.2 race_directory_row_back_to_back.1 uc4_isolation.3 r9_hit_rate_stall.1 \
            r8_hit_rate.1 uc4_isolation.4 retire_walk.1 c1_fairness.1 uc1_classic.1 retire_walk.2 \
            race_writeback.1 whole_clean_rate.1 random.1 race_evict.1 uc1_relocating.2 uc1_classic.2 \
            uc1_relocating.1 random.2 random.3

# Random traffic length of a test in make test, and in make dv-long, which runs the tests of
# DV_LONG outside CI at the length they were written with. Both lengths make every check.
DV_ARGS_random           := +RANDOM_CYCLES=8000
DV_ARGS_uc1_relocating   := +RANDOM_CYCLES=8000
DV_ARGS_uc1_classic      := +RANDOM_CYCLES=8000
DV_ARGS_maint_random     := +MAINT_COMMANDS=16
DV_LONG := random.1 random.2 random.3 uc1_relocating.1 uc1_relocating.2 uc1_classic.1 uc1_classic.2 \
           maint_random.1 maint_random.2 maint_random.3
DV_LONG_ARGS_random           := +RANDOM_CYCLES=24000
DV_LONG_ARGS_uc1_relocating   := +RANDOM_CYCLES=24000
DV_LONG_ARGS_uc1_classic      := +RANDOM_CYCLES=24000
DV_LONG_ARGS_maint_random     := +MAINT_COMMANDS=48

DV_PASS := $(addprefix $(DV_BUILD)/run/,$(addsuffix .pass,$(DV_TESTS)))
DV_FIRST_RUNS := $(foreach run,$(filter $(DV_TESTS) $(DV_KNOWN),$(DV_FIRST)),$(DV_BUILD)/run/$(run)$(if $(filter $(run),$(DV_KNOWN)),.known,.pass))

.PHONY: dv-build dv-first dv-test dv-known dv-long dv-lint perf-stream dv-pnr-test
test: dv-first dv-test dv-known dv-pnr-test
dv-build: $(DV_TB)
dv-first: $(DV_FIRST_RUNS)
dv-test: $(DV_PASS)

dv-known: $(addprefix $(DV_BUILD)/run/,$(addsuffix .known,$(DV_KNOWN)))

# a known issue reports its result and never fails the target
$(DV_BUILD)/run/%.known: $(DV_TB)
	@mkdir -p $(@D)
	@seed=$(subst .,,$(suffix $*)); log=$(DV_BUILD)/run/$*.log; \
	if timeout 600 $(DV_TB) +TEST=$(basename $*) +SEED=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	     +verilator+error+limit+100000 $(DV_ARGS_$(basename $*)) > $$log 2>&1; then \
	  echo "known issue $*: now passes, move it to DV_TESTS"; \
	else \
	  echo "known issue $*: fails ($$(grep -m1 -E 'FAIL|Error|failed' $$log | cut -c1-120))"; \
	fi

# Verilator writes the C++, and the compile runs in the job slots of make -j when given, else in DV_JOBS
$(DV_TB): $(DV_DEPS)
	@mkdir -p $(DV_BUILD)
	@$(VERILATOR) --cc --exe --main --timing --assert $(DV_COV_FLAGS) --verilate-jobs $(DV_JOBS) --output-groups 0 \
	  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps -f $(SMALL_F) -Idv/tb $(DV_SRCS) $(CURDIR)/dv/tb/sol_tb_dpi.cpp \
	  --top-module tb_top --Mdir $(DV_BUILD)/obj -o tb > $(DV_BUILD)/build.log 2>&1 \
	  || { tail -40 $(DV_BUILD)/build.log; exit 1; }
	+@$(MAKE) --no-print-directory -C $(DV_BUILD)/obj -f Vtb_top.mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(DV_JOBS)) OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
	  >> $(DV_BUILD)/build.log 2>&1 || { tail -40 $(DV_BUILD)/build.log; exit 1; }
	@echo "dv: testbench built"

# a run passes when the binary exits with status zero
$(DV_BUILD)/run/%.pass: $(DV_TB)
	@mkdir -p $(@D)
	@rm -f $@
	@seed=$(subst .,,$(suffix $*)); \
	$(DV_TB) +TEST=$(basename $*) +SEED=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	  +verilator+error+limit+100000 +verilator+coverage+file+$(DV_BUILD)/run/$*.dat $(DV_ARGS_$(basename $*)) \
	  > $(DV_BUILD)/run/$*.log 2>&1; rc=$$?; \
	grep -E '^(MEASURED|FAIL)|passed, [0-9]+ failed$$' $(DV_BUILD)/run/$*.log | head -20 | sed 's/^/$*: /'; \
	test $$rc -eq 0 && touch $@

# the long versions, outside CI
dv-long: $(addprefix $(DV_BUILD)/long/,$(addsuffix .pass,$(DV_LONG)))

$(DV_BUILD)/long/%.pass: $(DV_TB)
	@mkdir -p $(@D)
	@rm -f $@
	@seed=$(subst .,,$(suffix $*)); \
	$(DV_TB) +TEST=$(basename $*) +SEED=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	  +verilator+error+limit+100000 +verilator+coverage+file+$(DV_BUILD)/long/$*.dat $(DV_LONG_ARGS_$(basename $*)) \
	  > $(DV_BUILD)/long/$*.log 2>&1; rc=$$?; \
	grep -E '^(MEASURED|FAIL)|passed, [0-9]+ failed$$' $(DV_BUILD)/long/$*.log | head -20 | sed 's/^/$*: /'; \
	test $$rc -eq 0 && touch $@

# Line and branch coverage of the RTL merged over the tests of DV_TESTS, and the cover bins that
# no test hit. The simulation models of the macros are left out, because they are not the design.
# The target fails below 90% of lines or of branches; bins never hit are listed, not failed.
.PHONY: coverage
coverage: $(DV_PASS)
	@verilator_coverage --write-info $(DV_BUILD)/coverage.info $(DV_PASS:.pass=.dat) > $(DV_BUILD)/coverage.log 2>&1 \
	  || { cat $(DV_BUILD)/coverage.log; exit 1; }
	@python3 dv/tb/cov_report.py $(DV_BUILD)/coverage.info $(DV_PASS:.pass=.log) \
	  | tee $(DV_BUILD)/coverage.txt | grep -E '^cover'

# Slice throughput before and during a retirement walk, in a build of 1,024 sets per slice so
# that the walk spans thousands of cycles. The test fails below 60% of the throughput before.
# The C++ is optimized because the run simulates hundreds of thousands of cycles of the full
# slice width, which an unoptimized build does not finish.
DV_RATE_BUILD := $(BUILD)/dv_rate
DV_RATE_TB    := $(DV_RATE_BUILD)/obj/tb

.PHONY: dv-retire-rate
$(DV_RATE_TB): $(DV_DEPS)
	@mkdir -p $(DV_RATE_BUILD)
	@$(VERILATOR) --cc --exe --main --timing --assert --verilate-jobs $(DV_JOBS) --output-groups 0 \
	  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps +define+SOL_LLC_SET_BITS=10 -f rtl/sol_llc_sim.f \
	  -Idv/tb $(DV_SRCS) $(CURDIR)/dv/tb/sol_tb_dpi.cpp \
	  --top-module tb_top --Mdir $(DV_RATE_BUILD)/obj -o tb > $(DV_RATE_BUILD)/build.log 2>&1 \
	  || { tail -40 $(DV_RATE_BUILD)/build.log; exit 1; }
	+@$(MAKE) --no-print-directory -C $(DV_RATE_BUILD)/obj -f Vtb_top.mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(DV_JOBS)) OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2 \
	  >> $(DV_RATE_BUILD)/build.log 2>&1 || { tail -40 $(DV_RATE_BUILD)/build.log; exit 1; }

dv-retire-rate: $(DV_RATE_TB)
	@$(DV_RATE_TB) +TEST=r17_retire_rate +SEED=1 +verilator+seed+1 +verilator+rand+reset+2 \
	  +verilator+error+limit+100000 > $(DV_RATE_BUILD)/r17_retire_rate.log 2>&1; rc=$$?; \
	grep -E '^(MEASURED|FAIL)|passed, [0-9]+ failed$$' $(DV_RATE_BUILD)/r17_retire_rate.log | head -20; \
	test $$rc -eq 0

dv-lint:
	$(VERILATOR) --lint-only -Wall --timing --timescale 1ns/1ps --top-module tb_top -f $(SMALL_F) $(VLT) \
	  dv/tb/sol_tb_waivers.vlt -Idv/tb $(DV_SRCS)

# Phase and utilization tables of slice 0 in the streaming tests, as test.seed with plusargs
# after a colon. The last run writes each line back right after its grant.
PERF_STREAM := r12_stream.1 r10_dirty_stream.1 r10_dirty_stream.1:+STREAM_WRITEBACK_AT_GRANT

perf-stream: $(DV_TB)
	@mkdir -p $(DV_BUILD)/run
	@for run in $(PERF_STREAM); do \
	  spec=$${run%%:*}; args=$$(echo "$${run#$$spec}" | tr ':' ' '); \
	  test=$${spec%.*}; seed=$${spec##*.}; log=$(DV_BUILD)/run/perf-$$(echo "$$run" | tr -d '+' | tr ':' '-').log; \
	  timeout 1200 $(DV_TB) +TEST=$$test +SEED=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+error+limit+100000 +verilator+coverage+file+$${log%.log}.dat $$args > $$log 2>&1 || true; \
	  echo "$$run"; \
	  grep -E '^(MEASURED|PERF)' $$log || { echo "$$run: no PERF lines, see $$log"; exit 1; }; \
	done

# The same testbench at the layout's package sizes (PNR_SIZES), built without coverage, runs
# the smoke test, one random test and a directed move-on whose relocation is owed across commits.
DV_PNR_BUILD := $(BUILD)/dv_pnr
DV_PNR_TB    := $(DV_PNR_BUILD)/obj/tb
DV_PNR_TESTS := smoke.1 random.1 reloc_owed_take.1

$(DV_PNR_TB): $(DV_DEPS)
	@mkdir -p $(DV_PNR_BUILD)
	@$(VERILATOR) --cc --exe --main --timing --assert --verilate-jobs $(DV_JOBS) --output-groups 0 \
	  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps -f $(SMALL_F) $(addprefix +define+,$(PNR_SIZES)) \
	  -Idv/tb $(DV_SRCS) $(CURDIR)/dv/tb/sol_tb_dpi.cpp \
	  --top-module tb_top --Mdir $(DV_PNR_BUILD)/obj -o tb > $(DV_PNR_BUILD)/build.log 2>&1 \
	  || { tail -40 $(DV_PNR_BUILD)/build.log; exit 1; }
	+@$(MAKE) --no-print-directory -C $(DV_PNR_BUILD)/obj -f Vtb_top.mk $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(DV_JOBS)) OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
	  >> $(DV_PNR_BUILD)/build.log 2>&1 || { tail -40 $(DV_PNR_BUILD)/build.log; exit 1; }
	@echo "dv: testbench at the layout sizes built"

$(DV_PNR_BUILD)/run/%.pass: $(DV_PNR_TB)
	@mkdir -p $(@D)
	@rm -f $@
	@seed=$(subst .,,$(suffix $*)); \
	$(DV_PNR_TB) +TEST=$(basename $*) +SEED=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	  +verilator+error+limit+100000 > $(DV_PNR_BUILD)/run/$*.log 2>&1; rc=$$?; \
	grep -E '^(MEASURED|FAIL)|passed, [0-9]+ failed$$' $(DV_PNR_BUILD)/run/$*.log | head -20 | sed 's/^/pnr sizes $*: /'; \
	test $$rc -eq 0 && touch $@

dv-pnr-test: $(addprefix $(DV_PNR_BUILD)/run/,$(addsuffix .pass,$(DV_PNR_TESTS)))
