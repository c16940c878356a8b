Timing
======

``make synth`` synthesizes every distinct unit of the full-size design for ASAP7 with the fakeram macros as black boxes and times the whole design at the slow corner against one 1,739 ps clock (575 MHz). Slice 0 stands for all eight slices. Inputs and outputs of a unit are constrained to 30% of the period on the far side (``syn/constraint.sdc``), so a port path of a unit is timed against 70% of the period. The summary of each run is written to ``build/synth/<top>/summary.txt`` and its worst paths to ``setup_paths.rpt``.

Results
-------

The figures below come from one ``make synth`` run of the RTL with the relocation unit and maintenance by address, before the read queue of the data array, the two-stage allocation of the tracker, its acknowledgement queue, the AR queue of ``sol_mem``, the non-inclusive policy and the maintenance walker were added. None of these later changes has been synthesized.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - worst setup (ps)
     - worst path
   * - whole design, ``sol_llc``
     - 1,675,426 (one slice, ingress, registers)
     - -745.7
     - fill tracker index of the AXI R channel (``u_mem``) to the tracker line buffer write enable
   * - ``u_tracker``
     - 428,365
     - -745.7
     - as above
   * - ``u_tagpipe``
     - 164,996
     - -719.4
     - into the decision stage register (``dec_q``), which now takes the move operations and the partition rule of a placement
   * - ``u_snoop``
     - 48,411
     - -534.5 from an input port, timed alone
     - snoop timeout compare from ``cfg_i`` to the error record
   * - relocation slots ``u_reloc.gen_slot[0]`` and ``[1]``
     - 3,128 and 3,116
     - -169.8 and -217.4
     - not listed by the run
   * - ``u_data``
     - 422,217
     - -111.8
     - not listed by the run
   * - ``u_mem``
     - 103,360
     - -34.5
     - not listed by the run
   * - slice outputs (``sol_slice`` alone)
     -
     - -649.0
     - tracker entry state to the read data beat on ``rdata_o``
   * - ``u_ingress``
     - 445,521
     - -175.1 in the whole design
     - input port paths of the port blocks
   * - ``sol_csr``
     - 16,248
     - +466.4
     -
   * - relocation bitmap ``u_reloc.u_bitmap``
     - 31,415
     - +531.1
     -

Hold slack is +39.7 ps for the whole design before clock tree synthesis. In the whole design the port paths of the units meet their real neighbours instead of the 30% budget, so the slice's output paths, which fail by 649.0 ps against that budget alone, are covered by the whole-design figure.

Tag pipeline alone
------------------

``make synth-unit-sol_tagpipe`` synthesizes the tag pipeline alone at full size and times it with the same constraints. Its port paths therefore meet the 30% budget rather than their neighbours, and the whole-design figure above comes from ``make synth``, which was not run for this release.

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

The run before the relocation unit measured -404.5 ps on the same fill path and -30.6 ps in the tag pipeline's decision stage, so the move operations cost the decision stage about 690 ps. The register ``dec_q`` is loaded at the end of the lookup stage, so the move operations lengthened the lookup. Its classes are now split, with the placement classes formed beside those of the core operations and the SRRIP victim picked per RRPV level in parallel (chapter on the tag pipeline). The rest of the fix is listed in the known issues. The fill path needs the AXI R tracker index registered before it selects the line buffer row.
