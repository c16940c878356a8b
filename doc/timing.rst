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
   * - after the row decode moved to the output stage
     - +140.0 between registers (``clk_i`` group), -115.6 from inputs to registers, -306.4 from inputs to outputs, hold +16.9, 187,263 cells
     - between registers, from ``dec_q`` through the shared facts and the read decision into ``chk_q``, so every path into ``dec_q`` has at least +140.0. The port paths run from ``op_i`` through the issue arbiter (``u_issue``) to ``op_grant_o`` and to the walk charge register ``walk_spend_o``, timed against 70% of the period

The ``chk_q`` figure was read with ``report_checks`` on the netlist of the same run, because the watched-register patterns of ``syn/syn.mk`` name the instance inside ``sol_llc`` and match nothing when the tag pipeline is the top. The lookup alone was compared on the same two RTL versions. ``make synth-unit-sol_tagpipe_lookup`` synthesizes it, but its timing step stops with an error, because the unit has no registers to group paths on, so its netlists were timed with ``report_checks`` and the same constraints. From a row input at 521.7 ps the latest output arrives at 2,422.2 ps before and 2,083.0 ps after the split, 339 ps earlier. The decision stage into ``dec_q`` is therefore expected near -340 ps, which still fails.

The run before the relocation unit measured -30.6 ps into ``dec_q``, so the move operations cost the lookup stage about 600 to 690 ps. The register ``dec_q`` is loaded at the end of the lookup stage, so the moves lengthened the lookup and not the decision. Its classes are now split, with the placement classes formed beside those of the core operations and the SRRIP victim picked per RRPV level in parallel (chapter on the tag pipeline). The rest of the fix is listed in the known issues.

Row decode in the output stage
------------------------------

The tag and directory rows are decoded in the output stage (u+2) instead of the lookup stage. Their banks are built without the RAM wrapper's output register. The read stage registers the bank of the row one-hot, the output stage selects the bank's read data with it, decodes the 16 tag and 16 directory entries and registers them decoded, with the quarantine vectors, the replacement state and the error records. The write register and its copy keep the written rows decoded as well, so a forwarded row needs no decode. The lookup stage therefore starts from registered entries and performs only the row select among the RAM row and the two forwarded rows, the compares, the classes, the partition rule of a placement and the replacement choices. No stage is added, so the hit latency and the issue rules are unchanged.

``make synth-unit-sol_tagpipe`` on this RTL (table above) meets the clock between registers with +140.0 ps, and the decision stage into ``chk_q`` is now the worst register path. The estimate below, made before that run, uses the figures of the earlier runs in this chapter and a clock-to-output of about 220 ps for the fakeram7 macros. A tag row is 944 bits (16 entries of 57 bits and 32 bits of replacement state) and a directory row 1,231 bits.

.. list-table::
   :header-rows: 1

   * - stage
     - path
     - estimate (ps)
   * - output
     - macro clock to output 220, wrapper row select 80, bank select with a registered one-hot select over 944 bits 120, SECDED decode 615, error way and syndrome select in parallel with the correction, setup 30
     - 1,065 to 1,215, slack +524 to +674
   * - lookup
     - row select with registered selects 120, classes and choice 946 (2,083.0 - 521.7 - 615 from the lookup timed alone after the split), setup 30
     - about 1,100, slack about +640, and about +440 on the placement class with its partition rule
   * - decision
     - unchanged
     - +272.0 into ``chk_q`` measured before the split

The four per-bank output registers of the tag side (4 x 944 bits) are replaced by one decoded register of 862 bits, and the write register and its copy gain decoded copies of 848 bits each, about 1,210 flops fewer. The directory side saves about 1,550.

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
