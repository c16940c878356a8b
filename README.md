# Solsona-LLC

Solsona-LLC is a shared, inclusive last-level cache for 16 cores with MESI private caches. It has 8 slices of 4 MiB (4,096 sets of 16 ways, 64-byte lines), a sparse directory of 2,048 sets by 16 ways per slice, one AXI4 master with 256-bit data per slice and an APB4 register port. It is written in SystemVerilog for one 575 MHz clock on ASAP7 with the fakeram7 SRAM macros.

```
            16 core ports: req, wdata, rsp, rdata, snp, snprsp
                                  |
   +------------------------------------------------------------+
   | sol_ingress: slice hash, per-slice queues and credits,      |
   |              request crossbar, return matcher, delivery     |
   +------------------------------------------------------------+
        |               |                             |
   +-----------+   +-----------+                 +-----------+
   | sol_slice |   | sol_slice |   ...  (8)      | sol_slice |
   +-----------+   +-----------+                 +-----------+
        |               |                             |
      AXI4            AXI4                          AXI4

   sol_slice:  sol_tracker (48 + 12 trackers, line buffers, line compare)
                 |    \______ sol_snoop (multicast snoops, timeout)
               sol_tagpipe + sol_dir (tag and directory RAMs, decision) <--> sol_reloc (bitmap, 2 move slots)
                 |
               sol_data (4 sub-banks, SECDED, poison)    sol_mem (AXI4, writeback buffer, write table)

   APB4 --> sol_csr: configuration, commit, error log, counters --> irq_o
            sol_quiesce: full quiesce (hold the ports, drain, walker job, write responses)
            sol_maint: maintenance commands, one walker per slice --> slices
```

## Features

What is built and tested today:

- 16 coherent core ports with six valid/ready channels each, the slice hash for 8, 4 or 2 active slices, two-entry queues per core and slice for reads and one eviction queue per core, per-slice credits for reads and credits of their own for Evict and WriteBack, up to two WriteBacks per port not yet sent to their slice, with a four-beat data buffer, a limit of 16 open requests per port and slice so that a core that stops taking responses holds at most 16 trackers or credits of a slice, and a request-grant-accept return matcher that runs every cycle.
- Per slice: 48 trackers and 12 eviction trackers with flop line buffers, line compare with wait chains, location locks, a tag pipeline of one operation per cycle over four single-port banks with same-row forwarding and a victim line check after the decision, a directory of MESI state and sharer vectors with directory victims, SRRIP and tree-PLRU replacement chosen at run time, partition and retirement masks on allocation, multicast snoops with dirty-data capture and a timeout, four data sub-banks with a write port each, SECDED per 64-bit word and poison, and an AXI4 master with a 16-line writeback buffer, a 48-entry write table, victim-before-fill ordering and error handling.
- Read lookups issue every cycle, and the data array queues the line reads they cause (eight entries) and starts one every two cycles. Evict and WriteBack trackers free as soon as their work is done and leave their acknowledgement in a per-slice queue with a pick per core. The allocation line compare runs over two stages, and credits return from a register.
- The relocating inclusion policy: a victim that cores hold is moved by a relocation slot to a set found in a two-level bitmap, its directory entry points to the new place, and it returns home or is written back when its last holder leaves. Lines reached through a pointer are read at the latency of any hit. A read miss whose partition is left, after a repartition or a retirement, only ways of its mask that hold relocated lines moves one of them out of the way it needs: to another set in the relocating policy, back home with its holders invalidated in the classic policy, and out of the LLC with its entry marked LLC-absent in the non-inclusive policy. A relocation that finds no way within its partition mask after RELOC_LIMIT tries takes any way that no core holds, the last way of another partition included, and a commit that retires more ways than the lines that cores can hold leave room for, while a relocation may run or is decided and unplaced, is refused. The relocating slot goes to the trackers that need it in turn, a read keeps the way its move-on freed from other relocations, and a slot that keeps failing holds new work in its slice until its line is placed, so every relocation is placed within a stated bound. Relocating is the reset policy, and the classic back-invalidating policy is selected by a commit.
- The non-inclusive policy: a victim that cores hold leaves the LLC without a snoop and its directory entry is marked LLC-absent. A read of such a line snoops an owner first and fills from its dirty answer or from memory, and a WriteBack places it in the LLC again, or writes it to memory when no way of its set outside the retired ways can take it.
- Maintenance by physical address, relocated lines included, and by slice, set and way: clean, invalidate and clean-and-invalidate, with busy, done and error status and an interrupt. A clean completes after the write response of its dirty data. Invalidation by set and way releases a quarantined tag entry, after the command by address has run on every entry of that set left without a tag. A command by address on such a line treats it as LLC-absent, so its holders are snooped and a dirty answer is written to memory.
- A maintenance walker per slice, which serves set/way commands and, after a commit that retires ways, evacuates every line of the retired ways under traffic with at most a quarter of the tag pipeline's issue slots. Its jobs at the full quiesce point scan with four cursors and keep up to 48 internal requests in flight.
- SECDED on tag and directory entries with correction and quarantine of uncorrectable entries. In a directory set marked by such an error, a WriteBack that no entry names snoops its sender and keeps a dirty answer, and a whole-cache invalidation clears the marks in the relocating and classic policies. A read there that finds neither entry nor tag snoops every other core before its fill in every policy. A directory entry lost while its line is being relocated is written back quarantined without a pointer, and the relocation slot clears the way it placed the line in and writes a dirty line to memory. After such a loss the slice keeps its marks and quarantined directory entries until reset.
- APB4 registers with shadow configuration committed at a pipeline quiesce point, an error log, an interrupt and per-slice counters, and a C register header checked against the RTL by a test.
- Two rumur models, of the coherence messages (with relocation, the non-inclusive policy, queued acknowledgements, maintenance, way retirement and a slice-count change) and of the tag pipeline (`make model`).
- SymbiYosys proofs of the SECDED codes, the held WriteBack beats of a core port, the FIFO, the round-robin arbiter, the location locks, the ingress credits, the tracker wait chains, the relocation bitmap search, exclusive ownership in the directory decision and the cycle bound of the full quiesce sequencer, with each property also run in Verilator (`make formal`).

The full quiesce point (the ports hold new requests, every transaction drains, the walkers run their job and every write response returns before the load) serves commits that change the active slice count or leave the non-inclusive policy, and maintenance of the whole cache. `slices_8_4_8`, `slices_8_2_8`, `maint_whole_cache`, `maint_whole_marks`, `reset_mid_quiesce` and the policy cycle under traffic (`policy_cycle`, seeds 1 and 2) pass. `doc/known_issues.rst` lists every failing test.

## Measured results

| target | requirement | measured | make target (test) |
|---|---|---|---|
| read hit, acceptance to first beat | at most 16 cycles | 15 cycles | `make test` (`hit_latency`) |
| read hit through a relocation pointer | at most 16 cycles | 15 cycles | `make test` (`reloc_pointer_hit`) |
| hit throughput, 16 requesters over 8 slices | at least 0.45 lines per cycle per slice | 0.456 | `make test` (`r8_hit_rate`) |
| hit throughput with one core stalled | at least 0.45 lines per cycle per slice | 0.454 | `make test` (`r9_hit_rate_stall`) |
| hit throughput of 15 cores while the 16th holds rsp ready low and keeps evicting | at least 0.45 lines per cycle per slice | 0.453, and 0.455 in a second test with up to 64 Evicts in flight (bound 0.422) | `make test` (`rsp_stall_evict`, `c1_fairness`) |
| streaming misses, 86-cycle memory | at least 0.4 lines per cycle per slice | 0.418 | `make test` (`r12_stream`); phases in `make perf-stream` |
| dirty streaming misses, 86-cycle memory | at least 0.4 lines per cycle per slice | 0.3815, missed, and 0.3803 in the non-inclusive policy, with each core keeping 32 sequential lines and writing the oldest back. With each line written back right after its grant, 0.326. The two tests fail below floors of 0.3815 and 0.3803. The tracker hold of a WriteBack is the next limit | `make test` (`r10_dirty_stream`, `r10_dirty_stream_noninc`, see the known issues); the order at grant and the phases in `make perf-stream` |
| inclusion victims in the relocating policy, random traffic | zero while relocations occur | 0, with 48 and 40 relocations | `make test` (`uc1_relocating`, seeds 1 and 2, 8,000 cycles of traffic) |
| the same seeds in the classic policy | back-invalidations seen | 362 and 351 inclusion victims | `make test` (`uc1_classic`, seeds 1 and 2, 8,000 cycles of traffic) |
| inclusion victims in the non-inclusive policy | zero | 0 | `make test` (`uc1_noninclusive`, 24,000 cycles of traffic) |
| hit rate of a partition of four dedicated ways while another partition streams | within one percentage point of its rate alone | 100.0% alone and beside the stream, change 0.0 points (the working set fits its ways exactly, see the known issues) | `make test` (`uc4_partition`, seeds 1 and 2) |
| the same with a protected working set of six lines per set, larger than its four ways | within one percentage point of its rate alone | 49.25%, 51.25%, 47.25% and 53.00% alone and the same beside the stream, change 0.0 points | `make test` (`uc4_isolation`, seeds 1 to 4) |
| slice throughput during a way-retirement walk | at least 60% of steady | 97.4% (0.452 lines per cycle per slice before the walk and 0.440 during its 93,834 cycles, 1,024 sets per slice), on the RTL before this release's registered slice outputs | `make dv-retire-rate` (`r17_retire_rate`) |
| whole-cache clean, every way of the reduced build dirty and without holders, 86-cycle memory | every transaction within a stated bound (the job bound J); design target 0.35 lines per cycle per slice in steady state | 733 job cycles on every slice against J = 35,132, 0.434 lines per cycle | `make test` (`whole_clean_rate`) |
| one-line RTL faults caught by their unit tests | 30, at most two waived | 30 rows, 28 killed and 2 waived | `make mutants` |
| line and branch coverage of the RTL | at least 90% | 98.7% of lines, 98.3% of branches, every cover bin hit or excluded with its reason | `make coverage` |
| 575 MHz on ASAP7 | no negative slack | not met, -445.3 ps for the whole design (ingress -16.5 ps, registers +214.6 ps) on the RTL of this release before the split of the tracker modules, which changes no behaviour, from a write queue count of the tracker's second array write stage through its arbiter and the line buffer read (see `doc/timing.rst` and `doc/known_issues.rst`). That run had the recovery and removal checks switched off, and `make synth` has not been run with them | `make synth`, `make synth-slice` |
| layout of one slice with its ingress and registers at the layout sizes, unit by unit | every net routed, no router DRC violation, no negative setup, hold, recovery or removal slack at WC and BC | not shown: of the 21 units ten have been laid out, all on the current RTL and SDC with `rst_ni` timed as an input. `sol_quiesce`, `sol_snoop`, `sol_tracker_out`, `sol_tagpipe_lock`, `sol_tracker_entry`, `sol_reloc` and `sol_csr` meet every figure, and so do `sol_tagpipe_lookup` and `sol_tagpipe_decide_move`, which have no registers and are laid out with the port delays of their place in the tag pipeline (`make pnr-budget`). `sol_tagpipe_issue` meets every figure but setup at WC, -124.0 ps from `move_i` to `grant_op_o`. The others were not run (see `doc/timing.rst`) | `make pnr`, `make pnr-report` |
| synthesized layout netlist in Icarus from unknown values | every control output known after reset, one test passes | met for reset: every control output known, 1,486 checks passed, ready 6 cycles after reset; the test is the gate-level testbench's own read miss, eviction and read hit, not a test of `tb_top` | `make gate-reset` |

The throughput, latency, streaming, relocation, isolation, whole-clean, mutant and coverage figures come from one `bash .ci/run` on the RTL of this release, with seed 1 unless the row names others. The retirement-rate figure comes from an earlier RTL. The throughput and relocation figures are from the reduced build (16 LLC sets per slice). The use case 1 tests give each group of four cores a partition of four ways, because at that size one directory set covers two LLC sets, so with full way masks a set never has every way held while its directory set has room, and no relocation would be needed.

## Layout

| folder | contents |
|---|---|
| rtl/ | the design, `sol_pkg.sv` and one module per file; `rtl/sim/` holds simulation models of the SRAM macros; `*.f` are the file lists of the builds |
| dv/ | testbench (`dv/tb/`), top-level tests (`dv/tests/`), unit testbenches (`dv/unit/`), mutant table and scripts (`dv/mutants/`) |
| doc/ | reference manual in reStructuredText, starting at `doc/index.rst`; the interface specification is `doc/interface.rst` |
| model/ | rumur models of the coherence messages and of the tag pipeline |
| syn/ | elaboration check, synthesis and layout scripts, the flow configuration and SDC, and the layout top `sol_pnr_slice` |
| sw/include/ | C register header `sol_llc_regs.h` |

## Builds

| file list | build |
|---|---|
| rtl/sol_llc.f | full size, for synthesis (macros are black boxes) |
| rtl/sol_llc_sim.f | full size with the macro simulation models |
| rtl/sol_llc_small.f | reduced size (16 LLC sets and 8 directory sets per slice) with the macro models, used by the tests |
| `PNR_SIZES` in the Makefile | layout sizes: 4 cores, 8 general and 4 eviction trackers, 4 writeback buffer entries, 8 write table entries, a data read queue of 4, 16 LLC sets and 8 directory sets per slice, with the tag and directory rows in macros (`SOL_RAM_FLOP_MAX_BITS=0`); taken by `make pnr` and by a second top-level testbench build that runs `smoke.1`, `random.1` and `reloc_owed_take.1` in `make test` |

## Use

The tools are Verilator 5.052, slang, Yosys with read_slang, and for `make model` rumur (Debian package `rumur`).

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the full and reduced builds |
| `make test` | unit testbenches and top-level tests on fixed seeds |
| `make elab` | Yosys reads the slice, the ingress and the registers each alone and the top with them as black boxes at full size, and the whole design at the layout sizes, and checks each for latches, loops, undriven and multiply driven nets |
| `make mutants` | the mutant table's rows for units whose tests pass, each against its test |
| `make formal` | SymbiYosys proofs of the harnesses in `dv/formal/` (the same properties run in Verilator as the unit test `formal`) |
| `make perf-stream` | the clean and dirty streaming tests, and the dirty one with each line written back right after its grant, with the phase and utilization tables of slice 0 |
| `make dv-long` | the random tests, `uc1_relocating`, `uc1_classic` and `maint_random` at their full length (24,000 cycles of traffic and 48 commands), which `make test` runs at 8,000 cycles and 16 commands (not part of CI) |
| `make dv-retire-rate` | the retirement-walk throughput test in a build of 1,024 sets per slice (not part of CI) |
| `make model` | the two rumur models (not part of CI) |
| `make synth` | ASAP7 synthesis and timing of every unit at full size (not part of CI) |
| `make pnr` | layout of the units of slice 0, its ingress, the maintenance unit, the full quiesce and the registers at the layout sizes of the builds table, one unit at a time through the OpenROAD flow at 575 MHz in the WC and BC corners, then `make pnr-report` (not part of CI; the units are listed in `PNR_UNITS` in `syn/syn.mk` and in `doc/timing.rst`) |
| `make pnr-unit-<module>` | layout of one unit, on the copy of `rtl/` that `make pnr` or `make pnr-src` took |
| `make pnr-synth` | the flow's synthesis step of the whole layout top `sol_pnr_slice`, with its cell count, for `make gate-reset` |
| `make pnr-report` | cells, router violations, unrouted nets and the setup and hold slack of each corner of every unit; fails on a missing report, an unreadable line or an unmet figure |
| `make gate-reset` | the layout top's synthesized netlist in Icarus from unknown values: every control output known through reset, a status read, a read miss, an eviction and a read hit |

CI runs `bash .ci/run`, which runs `make dv-build elab lint test coverage formal mutants` in one make with a job per core. The longest top-level runs (`DV_FIRST` in `dv/dv.mk`) start first. The tests of `make dv-long` run in CI at their shorter length. The full-length runs of `make dv-long` and the targets `make dv-retire-rate`, `make perf-stream`, `make model`, `make synth` and `make pnr` run outside CI.

## Known issues

See `doc/known_issues.rst`.
