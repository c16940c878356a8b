Timing
======

``make synth`` synthesizes every distinct unit of the full-size design for ASAP7 with the fakeram macros as black boxes and times the whole design at the slow corner against one 1,739 ps clock (575 MHz). Slice 0 stands for all eight slices. Inputs and outputs of a unit are constrained to 30% of the period on the far side (``syn/constraint.sdc``), so a port path of a unit is timed against 70% of the period. The summary of each run is written to ``build/synth/<top>/summary.txt`` and its worst paths to ``setup_paths.rpt``.

Results
-------

The figures below come from one ``make synth`` run of the RTL before the relocation unit and maintenance were added. The relocation unit was synthesized alone (``make synth-unit-sol_reloc``). The tag pipeline and tracker with the move operations and maintenance have not been synthesized.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - worst setup (ps)
     - worst path
   * - whole design, ``sol_llc``
     - 1,590,704 (one slice, ingress, registers)
     - -404.5
     - fill tracker index of the AXI R channel to the tracker line buffer write enable
   * - ``u_tracker``
     - 407,375
     - -404.5
     - as above
   * - ``u_data``
     - 422,617
     - -191.2
     - not listed by the run
   * - ``u_mem``
     - 104,152
     - -43.0
     - not listed by the run
   * - ``u_tagpipe``
     - 146,727
     - -30.6
     - decision stage register (``dec_q``)
   * - ``u_snoop``
     - 48,079
     - -593.1 from an input port, timed alone
     - snoop timeout compare from ``cfg_i`` to the error record
   * - slice outputs (``sol_slice`` alone)
     -
     - -641.9
     - tracker entry state to the read data beat on ``rdata_o``
   * - ``u_ingress``
     - 445,521
     - -175.6 in the whole design, -138.0 alone from an input port, +205.2 alone between registers
     - alone, ``init_done_i`` to the response queue credit of port 15
   * - ``sol_csr``
     - 16,218
     - +432.5
     -
   * - ``sol_reloc`` alone
     - 38,552
     - +538.1
     -

Hold slack is +32.4 ps for the whole design before clock tree synthesis. In the whole design the port paths of the units meet their real neighbours instead of the 30% budget, so the slice's output paths, which fail by 641.9 ps against that budget alone, are covered by the whole-design figure of -404.5 ps.
