Timing
======

``make synth`` synthesizes every distinct unit of the full-size design for ASAP7 with the fakeram macros as black boxes and times the whole design at the slow corner against one 1,739 ps clock (575 MHz). Slice 0 stands for all eight slices. Inputs and outputs of a unit are constrained to 30% of the period on the far side (``syn/constraint.sdc``), so a port path of a unit is timed against 70% of the period. The summary of each run is written to ``build/synth/<top>/summary.txt`` and its worst paths to ``setup_paths.rpt``.

Results
-------

The figures below come from one ``make synth`` run of the RTL at the start of this release, which has the read queue of the data array, the two-stage allocation of the tracker, its acknowledgement queue, the AR queue of ``sol_mem``, the non-inclusive policy and the maintenance walker. The changes made since (the eviction trackers, the registered fill beat, the registered snoop timeout, the split of the tag pipeline's way classes, the full quiesce and the walker jobs) are not in it. The sections after the table give the unit runs of the changed blocks.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - worst setup (ps)
     - worst path
   * - whole design, ``sol_llc``
     - 1,724,210 (one slice, ingress, registers)
     - -608.0
     - operation in the lookup stage (``cmp_op_q``) through the tag row select, the SECDED decode and the victim choice into ``dec_q`` of the tag pipeline
   * - ``u_tagpipe``
     - 175,861
     - -608.0
     - as above
   * - ``u_tracker``
     - 452,152
     - -414.6
     - not listed by the run
   * - ``u_snoop``
     - 47,993
     - -490.7 from an input port, timed alone
     - snoop timeout compare from ``cfg_i`` to the error record
   * - ``u_data``
     - 424,226
     - -113.6
     - not listed by the run
   * - ``u_mem``
     - 105,927
     - -71.9
     - not listed by the run
   * - relocation slots ``u_reloc.gen_slot[0]`` and ``[1]``
     - 3,138 and 3,121
     - +484.7
     -
   * - relocation bitmap ``u_reloc.u_bitmap``
     - 31,463
     - +512.0
     -
   * - slice outputs (``sol_slice`` alone)
     -
     - -674.8
     - tracker entry state to the read data beat on ``rdata_o``
   * - ``u_ingress``
     - 445,521
     - -205.4 in the whole design
     - input port paths of the port blocks
   * - ``sol_csr``
     - 17,240
     - +213.2 in the whole design
     -

Hold slack is +40.9 ps for the whole design before clock tree synthesis. In the whole design the port paths of the units meet their real neighbours instead of the 30% budget, so the slice's output paths, which fail by 674.8 ps against that budget alone, are covered by the whole-design figure. The fill path from the tracker index of the AXI R channel, -745.7 ps in the run of the release before, is not among the worst paths of this run, and the tracker's own worst slack is -414.6 ps. The eviction trackers widen every per-tracker structure from 48 to 60 entries and have not been synthesized (design-review row C3).

Tag pipeline alone
------------------

``make synth-unit-sol_tagpipe`` synthesizes the tag pipeline alone at full size and times it with the same constraints. Its port paths therefore meet the 30% budget rather than their neighbours. The whole-design figure above comes from ``make synth`` on the RTL before the split.

.. list-table::
   :header-rows: 1

   * - RTL
     - worst setup (ps)
     - worst path
   * - before the split of the way classes
     - -678.5 into ``dec_q``, +272.0 into ``chk_q``
     - from the operation in the lookup stage (``cmp_op_q``) through the bank select of the tag row (about 400 ps), the SECDED decode (615 ps) and the classes and replacement choice (1,290 ps) into the victim way of ``dec_q``
   * - after the split
     - not measured
     - the unit run did not finish before this release

The ``chk_q`` figure was read with ``report_checks`` on the netlist of the same run, because the watched-register patterns of ``syn/syn.mk`` name the instance inside ``sol_llc`` and match nothing when the tag pipeline is the top. The lookup alone was compared on the same two RTL versions. ``make synth-unit-sol_tagpipe_lookup`` synthesizes it, but its timing step stops with an error, because the unit has no registers to group paths on, so its netlists were timed with ``report_checks`` and the same constraints. From a row input at 521.7 ps the latest output arrives at 2,422.2 ps before and 2,083.0 ps after the split, 339 ps earlier. The decision stage into ``dec_q`` is therefore expected near -340 ps, which still fails.

The run before the relocation unit measured -30.6 ps into ``dec_q``, so the move operations cost the lookup stage about 600 to 690 ps. The register ``dec_q`` is loaded at the end of the lookup stage, so the moves lengthened the lookup and not the decision. Its classes are now split, with the placement classes formed beside those of the core operations and the SRRIP victim picked per RRPV level in parallel (chapter on the tag pipeline). The rest of the fix is listed in the known issues.

Fill path and snoop timeout
---------------------------

The fill path now starts at a register. ``sol_mem`` passes the R beat to ``fill_o`` in the cycle it arrives, and ``sol_tracker`` registers the beat together with its line buffer row and beat decoded one-hot, so the write enables of the line buffers come from flops and a miss takes as many cycles as before. In ``sol_snoop`` the timeout threshold is registered and every timer is compared with it one cycle ahead into a flag per record, so the compare runs between registers.

The snoop unit was synthesized alone after the change with ``make synth-unit-sol_snoop``. The figure before the change is that of the full run above.

.. list-table::
   :header-rows: 1

   * - ``sol_snoop``
     - cells
     - worst setup (ps)
     - worst path
   * - before, ``make synth``
     - 48,411
     - -534.5
     - snoop timeout compare from ``cfg_i`` to the error record
   * - after, ``make synth-unit-sol_snoop``
     - 49,189
     - -103.9 (registers +206.3, inputs to registers +507.6, inputs to outputs +7.1)
     - priority register of a core's pick arbiter (``u_pick_arb``) through the pick and the record multiplexer to ``snp_o``, an output path timed against 70% of the period

``make synth-unit-sol_tracker`` was started on the RTL before and after the fill change, but neither run had finished mapping the line compare (``u_cam``) on the shared machine by the end of this release, so the tracker has no unit figure. ``sol_mem`` and ``sol_data`` were not synthesized.

Registered slice outputs
------------------------

``rdata_o`` and ``snp_o`` now leave from a stage per core, loaded one cycle or more ahead of the grant (chapter on the tracker and snoop unit). In the grant cycle beat 0 and the snoop pass only the multiplexer selected by the granted core, an input-to-output path, and beat 1 passes the line buffer's read multiplexer from a registered index. The snoop unit was synthesized alone on this RTL with ``make synth-unit-sol_snoop``, and every path group meets timing. The tracker unit and the slice have not been synthesized with the data stages (section below).

.. list-table::
   :header-rows: 1

   * - ``sol_snoop``
     - cells
     - worst setup (ps)
     - worst path
   * - with the snoop stages, ``make synth-unit-sol_snoop``
     - 69,037
     - +36.0 (inputs to registers +466.8, registers to outputs +781.5, inputs to outputs +61.7)
     - ``stage_valid_q`` of a core through the pick of the granted core and the record multiplexer into ``stage_op_q``, between registers. The grant to ``snp_o`` has +61.7 ps.

Hold slack of that run is +36.4 ps before clock tree synthesis. The 16 stages and the pick that leaves out the staged snoop add about 20,000 cells to the 49,189 of the run before.

Tracker unit run
----------------

``make synth-unit-sol_tracker SYN_THREADS=2`` was run once more on the RTL before the registered slice outputs, with its 48 general and 12 eviction trackers, and stopped after one hour without a netlist. It had passed elaboration, the coarse passes and the ABC mapping of every arbiter and of ``sol_tracker`` itself, and had spent the last 46 minutes in the ABC mapping (speed script) of the line compare ``u_cam``. The ABC input of ``u_cam`` holds 82,042 gates, about 53,000 of two inputs and 23,000 of three, most of them the line compares: the request in the allocation stage against the line and secondary line of all 60 trackers, the two victim lines of the tag pipeline against the same 120 lines, and the request and the recheck against the 66 held lines, about 490 compares of 42 bits. In those 46 minutes ABC got 4.5 minutes of processor time on the shared machine, so the run does not show whether the structure or the load stalls it. The line buffers and the 60 tracker entries had not been reached.
