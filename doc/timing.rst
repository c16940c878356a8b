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

The run before the relocation unit measured -404.5 ps on the same fill path and -30.6 ps in the tag pipeline's decision stage, so the move operations cost the decision stage about 690 ps. Splitting the decision of a move (the placement's way choice and partition rule) from the decision of core operations, or moving the placement's way choice into the lookup stage, is the fix the tag pipeline needs.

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
