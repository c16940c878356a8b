Timing
======

``make synth`` synthesizes every distinct unit of the full-size design for ASAP7 with the fakeram macros as black boxes and times the whole design at the slow corner against one 1,739 ps clock (575 MHz). Slice 0 stands for all eight slices. Inputs and outputs of a unit are constrained to 30% of the period on the far side (``syn/constraint.sdc``), so a port path of a unit is timed against 70% of the period. The summary of each run is written to ``build/synth/<top>/summary.txt`` and its worst paths to ``setup_paths.rpt``. The summary also gives the worst recovery and removal slack at the asynchronous set and clear pins and the number of those pins, and the two path reports include them.

Results
-------

The figures below come from one ``make synth`` run of an earlier RTL. That RTL has the 48 general and 12 eviction trackers, the registered fill beat, the registered snoop timeout, the split way classes of the lookup, the full quiesce and the walker jobs. It has none of the later changes (the row decode in the output stage of the tag pipeline, the registered slice outputs and the split modules of the decision stage and the register block), whose unit runs are given in the sections after the table. The slice rows give the slice synthesized alone (``build/synth/sol_slice/summary.txt``), so its port paths meet the 30% budget. The whole-design rows give the slice, the ingress and the registers timed together.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - worst setup (ps)
     - worst path
   * - whole design, ``sol_llc``
     - 1,944,840 (one slice, ingress, registers, top)
     - -428.8, hold +40.9
     - tracker entry state (``entry_q`` of a tracker) through the pick of the acknowledgement arbiter (``u_ack_arb``) into ``owed_q`` of ``u_tracker``
   * - slice, ``gen_slice[0].u_slice``
     - 1,465,711
     - -428.8
     - as above
   * - ``u_tracker``
     - 634,341
     - -428.9
     - as above
   * - ``u_tagpipe``
     - 189,968
     - -369.5 into ``dec_q``, +218.9 into ``chk_q`` (+363.0 in the whole design)
     - the lookup stage, from the operation in ``cmp_op_q`` through the tag row select, the SECDED decode and the victim choice into ``dec_q``
   * - ``u_mem``
     - 109,096
     - -247.4
     - not listed by the run
   * - ``u_data``
     - 424,109
     - -228.2
     - not listed by the run
   * - ``u_snoop``
     - 61,887
     - +98.2
     -
   * - relocation slots, bitmap and slot beat queue
     - 3,128, 3,132, 31,471 and 5,799
     - +502.3, +502.3, +493.2 and +1,118.1
     -
   * - slice outputs (``sol_slice`` alone)
     -
     - -778.8 to outputs, -301.3 from inputs to outputs, -191.3 from inputs to registers
     - tracker entry state to the read data beat on ``rdata_o``, ``rdata_grant_i`` to ``rdata_o`` and ``rsp_grant_i`` to ``ack_pick_q``, in that order
   * - ``u_ingress``
     - 451,610
     - -310.9 in the whole design, -119.9 alone (inputs to registers)
     - Not listed by the run in the whole design. Alone, the input paths of the 16 port blocks (about 18,900 cells each).
   * - ``u_csr``
     - 16,869
     - +122.7 in the whole design, +462.8 alone
     -

In the whole design the slice's output paths meet the ingress instead of the 30% budget, and the worst of them are not among the listed paths, so the -778.8 ps of the slice alone is an upper bound on their miss. The lookup stage measured -369.5 ps against the -340 ps expected from the split of its way classes.

Whole design with the dataless response stages
----------------------------------------------

``make synth`` was run on the RTL with the dataless response stages, the split line compare, the staged writeback pick, the shortened issue stage, the registered end of initialization in the ingress, the array write port per sub-bank with the second write stage of the tracker, the limit of open requests per port and the walker jobs. The RTL of this release differs from it only in the split of the tracker modules, which changes no behaviour and is shown equivalent in Yosys (chapter on verification, section Results). The run took 2 hours 48 minutes with ``make -j3 synth SYN_THREADS=3`` on the shared machine.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - worst setup (ps)
     - worst path
   * - whole design, ``sol_llc``
     - 2,135,171 (one slice, ingress, registers, top)
     - -445.3, hold +31.4
     - count of the odd write queue (``gen_write_queue[1].u_wr_queue.count_o``) through the arbiter of the second write stage (``gen_write_stage[0].u_wr_arb``) and the line buffer read port into the storage of the even write queue, 2,164.8 ps
   * - slice alone, ``sol_slice``
     - 1,629,988
     - -445.3 between registers, -154.6 from inputs, -15.0 from inputs to outputs
     - as above; ``deliver_i`` into the tracker's ``owed_q``; ``quiesce_i`` to ``walk_grant_o``
   * - ``u_tracker`` in the slice
     - 788,172
     - -445.3
     - as above
   * - ``u_mem`` in the slice
     - 110,111
     - -124.3
     - not listed by the run
   * - ``u_tagpipe``, ``u_data``, ``u_snoop``, ``u_reloc`` in the slice
     - 193,042, 426,718, 69,902 and 38,134
     - +56.0, +15.9, +71.7 and +393.0
     -
   * - ``u_ingress``
     - 456,394
     - -16.5 in the whole design, +145.7 alone
     - not listed by the run
   * - ``u_csr``
     - 18,157
     - +214.6 in the whole design, +528.0 alone
     -
   * - top
     - 30,632
     - +216.5
     -

The path groups of the whole design are -445.3 ps between registers, +214.6 ps from inputs to registers, +281.6 ps from registers to outputs and +189.2 ps from inputs to outputs. ``dec_q`` is met by +434.7 ps and ``chk_q`` by +56.0 ps. Against the run below, the acknowledgement pick and the dataless response no longer fail, the data array and the tag pipeline meet the clock inside the slice, the memory interface improves from -227.4 to -124.3 ps and the ingress from -161.0 to -16.5 ps. The worst path is new. The second write stage picks a tracker for a queue with room and reads its beat from the line buffer in the same cycle, so the queue count, the arbiter and the line buffer read multiplexer form one path. The open-request counters of the ports (``owed_q``) take the delivery of the ingress in the cycle it arrives.

Whole design before the timing changes of this release
------------------------------------------------------

A second ``make synth`` was run on the RTL of the slice section below, with the row decode in the output stage and the registered slice outputs, before the changes of the later sections. It took 2 hours 22 minutes with ``SYN_THREADS=3`` on the shared machine.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - worst setup (ps)
     - worst path
   * - whole design, ``sol_llc``
     - 2,035,252 (one slice, ingress, registers, top)
     - -416.5, hold +30.5
     - tracker entry state (``op_o`` of entry 32) through the acknowledgement pick (``u_out.gen_ack_core[0].u_ack_arb``) into its ``priority_q``
   * - slice, ``gen_slice[0].u_slice``
     - 1,554,835
     - -416.5
     - as above
   * - ``u_ingress``
     - 451,610
     - -161.0 in the whole design
     - not listed by the run
   * - ``u_csr``
     - 18,157
     - +179.5 in the whole design, +528.0 alone
     -
   * - top
     - 10,650
     - +216.4
     -

The path groups of the whole design are -416.5 ps between registers, +214.6 ps from inputs to registers, +279.2 ps from registers to outputs and +182.7 ps from inputs to outputs. ``dec_q`` of the tag pipeline is met by +406.0 ps and ``chk_q`` by +123.6 ps.

Slice on the RTL of this release
--------------------------------

``make synth-slice`` was run on the RTL of this release, with the row decode in the output stage of the tag pipeline and the registered slice outputs. The slice is timed alone, so its port paths meet the 30% budget. The ingress and the registers were not synthesized again.

.. list-table::
   :header-rows: 1

   * - block or path group
     - cells
     - worst setup (ps)
     - worst path
   * - ``sol_slice``, between registers
     - 1,554,835
     - -416.5, hold +15.3
     - state of a tracker entry (``op_o``) through the acknowledgement pick of a core into the priority register of its arbiter (``u_out.gen_ack_core[0].u_ack_arb``)
   * - ``sol_slice``, registers to outputs
     -
     - -352.7
     - state of a tracker entry to the dataless response ``rsp_o``
   * - ``sol_slice``, inputs to registers
     -
     - -311.5
     - ``rsp_grant_i`` into the same acknowledgement arbiter
   * - ``sol_slice``, inputs to outputs
     -
     - -245.3
     - ``cfg_i`` to ``walk_grant_o``
   * - ``u_tracker``
     - 723,174
     - -416.5
     - as above
   * - ``u_tagpipe``
     - 185,357
     - -109.8, +279.2 into ``dec_q``, +119.4 into ``chk_q``
     - a port path not listed by the run
   * - ``u_mem``
     - 106,494
     - -227.4
     - not listed by the run
   * - ``u_data``
     - 424,247
     - -158.2
     - not listed by the run
   * - ``u_snoop``
     - 69,726
     - +67.5
     -
   * - relocation slots, bitmap and slot beat queue
     - 3,128, 3,129, 31,001 and 5,799
     - +499.7, +424.0, +542.6 and +1,118.9
     -

The lookup stage now meets the clock with +279.2 ps into ``dec_q``, and ``rdata_o`` is no longer among the worst output paths. The worst paths of the slice are those of the acknowledgement pick and the dataless response, which come from the tracker entry state through the per-core pick in the same cycle.

Data array alone
----------------

``make synth-unit-sol_data`` synthesizes the data array alone at full size with the same constraints, so its port paths meet the 30% budget. The run was made on the RTL with the single write port, before the write port per sub-bank.

.. list-table::
   :header-rows: 1

   * - group
     - worst setup slack (ps)
     - path
   * - register to register
     - +250.0
     - group read register of sub-bank 2 through the correction into the scrub queue
   * - input to register
     - +617.4
     - ``wr_i`` through the line compare with the read queue, the write ready and the read start into ``pin_req_q``
   * - register to output
     - +70.9
     - group read register of sub-bank 2 through the correction to ``rsp_o``
   * - input to output
     - +391.5
     - ``wr_i`` to ``wr_ready_o``

The unit meets the clock alone, with 424k cells, most of them the distribution registers of the four sub-banks. The -158.2 ps of ``u_data`` inside the slice therefore comes from an input that arrives later than the 30% budget. ``wr_i`` comes from the tracker's write queues and the slot turn, which start at registers, while ``rd_valid_i`` arrives behind the victim line check of the tag pipeline, so the read request is taken as the failing input. The RTL now lets ``rd_valid_i`` enter only the last gate of each read select (the pin request, the scrub choice, the queue push and the start), and the row and destination selects no longer depend on it. That RTL has not been synthesized, because one run of the unit takes over an hour on the shared machine, so the slack of the slice on it is not known.

Tag pipeline alone
------------------

``make synth-unit-sol_tagpipe`` synthesizes the tag pipeline alone at full size and times it with the same constraints. Its port paths therefore meet the 30% budget rather than their neighbours. The whole-design figure above comes from ``make synth`` on the RTL after the split and before the row decode moved to the output stage.

.. list-table::
   :header-rows: 1

   * - RTL
     - worst setup (ps)
     - worst path
   * - before the split of the way classes
     - -678.5 into ``dec_q``, +272.0 into ``chk_q``
     - from the operation in the lookup stage (``cmp_op_q``) through the bank select of the tag row (about 400 ps), the SECDED decode (615 ps) and the classes and replacement choice (1,290 ps) into the victim way of ``dec_q``
   * - after the split
     - -369.5 into ``dec_q`` in ``make synth`` (table above), the unit run was not made
     - as before the split
   * - after the row decode moved to the output stage
     - +140.0 between registers (``clk_i`` group), -115.6 from inputs to registers, -306.4 from inputs to outputs, hold +16.9, 187,263 cells
     - between registers, from ``dec_q`` through the shared facts and the read decision into ``chk_q``, so every path into ``dec_q`` has at least +140.0. The port paths run from ``op_i`` through the issue arbiter (``u_issue``) to ``op_grant_o`` and to the walk charge register ``walk_spend_o``, timed against 70% of the period

The ``chk_q`` figure was read with ``report_checks`` on the netlist of the same run, because the watched-register patterns of ``syn/syn.mk`` name the instance inside ``sol_llc`` and match nothing when the tag pipeline is the top. The lookup alone was compared on the same two RTL versions. ``make synth-unit-sol_tagpipe_lookup`` synthesizes it, but its timing step stops with an error, because the unit has no registers to group paths on, so its netlists were timed with ``report_checks`` and the same constraints. From a row input at 521.7 ps the latest output arrives at 2,422.2 ps before and 2,083.0 ps after the split, 339 ps earlier. The decision stage into ``dec_q`` is therefore expected near -340 ps, which still fails.

The run before the relocation unit measured -30.6 ps into ``dec_q``, so the move operations cost the lookup stage about 600 to 690 ps. The register ``dec_q`` is loaded at the end of the lookup stage, so the moves lengthened the lookup and not the decision. Its classes are now split, with the placement classes formed beside those of the core operations and the SRRIP victim picked per RRPV level in parallel (chapter on the tag pipeline). The rest of the fix is listed in the known issues.

Row decode in the output stage
------------------------------

The tag and directory rows are decoded in the output stage (u+2) instead of the lookup stage. Their banks are built without the RAM wrapper's output register. The read stage registers the bank of the row one-hot, the output stage selects the bank's read data with it, decodes the 16 tag and 16 directory entries and registers them decoded, with the quarantine vectors, the replacement state and the error records. The write register and its copy keep the written rows decoded as well, so a forwarded row needs no decode. The lookup stage therefore starts from registered entries and performs only the row select among the RAM row and the two forwarded rows, the compares, the classes, the partition rule of a placement within the mask and the replacement choices. No stage is added, so the hit latency and the issue rules are unchanged. The relocated way class of a move-on (chapter on relocation) is formed beside the other classes from the same allowed ways, with one lowest-way pick and an empty test of the partition's ways that are neither retired nor relocated, so it is not on the path of the victim choice. No synthesis has been run with it.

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

Memory interface, issue stage and ingress
-----------------------------------------

The three units were synthesized alone with their unit targets, so their port paths meet the 30% budget. The slice and the whole design were not synthesized on this RTL.

In ``sol_mem`` the write issue took the round-robin pick of a ready writeback entry, the 16 to 1 multiplexer of its line, the compare with the 48 lines of the write table and the issue enables of the table in one cycle. The pick now loads a stage (``staged_q``, ``staged_line_q``), and the table is compared with the staged line in the next cycle (chapter on the data array and memory interface).

.. list-table::
   :header-rows: 1

   * - ``sol_mem``, ``make synth-unit-sol_mem``
     - cells
     - worst setup (ps)
     - worst path
   * - before the pick stage
     - 107,673
     - -235.8 (registers +139.1, inputs to registers -235.8, registers to outputs +642.1, inputs to outputs +212.1), hold +37.3
     - ``wb_pend_i`` through the ready vector, the pick arbiter ``u_pick``, the line multiplexer and the table compare into ``wt_valid_q`` and ``wt_line_q``, arriving at 1,939.0 ps
   * - with the pick stage
     - 106,898
     - +212.1 (registers +655.3, inputs to registers +292.8, registers to outputs +639.6), hold +37.3
     - ``m_axi_r_i`` to ``fill_o``, an input-to-output path. Between registers the worst path is the pick into ``staged_line_q``.

The -227.4 ps of ``u_mem`` in the slice (table of this release's slice run) is on the RTL before the stage, and that run did not list the path. In the unit run before the stage every failing path is one of the pick and table compare, so the slice path is probably among them, which has not been shown.

The tag pipeline's issue stage keeps its single cycle and was shortened in three places (chapter on the tag pipeline): the inclusion policy comes from a register, the history and the walk charge take the facts of the granted candidate instead of decoding the granted operation, and the tracker grant no longer waits for the walker grant, which needs the OR of every tracker's eligibility. ``make synth-unit-sol_tagpipe_issue`` was started on this RTL and had not finished the ABC mapping of the arbiter after an hour on the shared machine, where it got about 5% of a processor. The figure before the change is that of the tag pipeline alone in the section above (-306.4 ps from ``op_i`` to ``op_grant_o``).

In the ingress the worst path alone (-119.9 ps) ran from ``init_done_i``, with its fanout of 99, through the request of a return matcher, the match and the reservation into the credit counter of a core's output queue. The matchers now take the end of initialization from a register, and the credit counter forms its next value with and without the reservation before the match selects it. From the slices' offer inputs the same path had +155.2 ps alone before the change (``report_checks`` on the ingress netlist of a ``make synth`` run of the earlier RTL). ``make synth-unit-sol_ingress`` was started on this RTL and had not finished by the end of this release.

The three changes were run together in the unit tests of the memory interface (seeds 1 and 2), the ingress (1 and 2), the tag pipeline (1 and 2) and the slice (1 to 8), and in the top-level tests below, each of which passed.

.. list-table::
   :header-rows: 1

   * - test
     - figure
     - before the changes
   * - ``hit_latency.1``
     - 15 cycles
     - 15 cycles
   * - ``r8_hit_rate.1``
     - 0.459 lines per cycle per slice
     - 0.459
   * - ``r9_hit_rate_stall.1``
     - 0.454 lines per cycle per slice
     - 0.454
   * - ``r12_stream.1``
     - 0.417 lines per cycle per slice
     - 0.417
   * - ``smoke.1`` and ``random.1``
     - 137 and 414,587 checks passed
     - 137 and 415,295

Dataless response stages and split line compare
-----------------------------------------------

The acknowledgement pick and the dataless response no longer run in the grant cycle. Each core has a stage for its next dataless response, loaded from registered candidate vectors of the general trackers and of the acknowledgement slots (chapter on the tracker and snoop unit). The register-to-register path is now a candidate register through one 75-way round-robin pick and a 75-way one-hot AND-OR into the stage, instead of two picks in series, and ``rsp_o`` passes one 16-to-1 multiplexer of stage flops selected by ``rsp_grant_i``, like beat 0 of ``rdata_o``. The line compares of ``u_cam`` are split into five instances of ``sol_tracker_cam_match`` (three of 120 entries, two of 66), which hierarchical synthesis maps one at a time, and the recheck key is selected one-hot.

The baseline is the ``make synth-slice`` run of the section on the slice above, which a ``make synth`` of the same RTL reproduced to the picosecond in every block and path group. In that run ``u_cam`` was mapped as one module of the slice, and the whole slice took 81 minutes, 48 of them in ABC. Neither change has a timing figure yet.

.. list-table::
   :header-rows: 1

   * - run
     - RTL
     - outcome
   * - ``make synth-unit-sol_tracker SYN_THREADS=2``
     - split line compare, output unit before the stages
     - stopped after 126 minutes on the loaded shared machine, 63 of them in ABC. It had mapped the 54 arbiters, ``sol_tracker`` itself, the rest of ``u_cam`` and three of the five match modules, and was mapping the fourth. The rest of ``u_cam`` and each match module took minutes, where the flat ``u_cam`` of the earlier run had not ended after 46. The output unit, the line buffers and the 60 entries were not reached, so there is no figure
   * - ``make synth-slice SYN_THREADS=2``
     - both changes
     - stopped after 25 minutes in the coarse passes, before any mapping, to leave the shared machine to the build of the top-level testbench, so no figure

Write stages with the lane to the writeback buffer
--------------------------------------------------

The beats of a WriteBack that goes to memory pass the even write stage of the tracker unit and leave it from a register (chapter on the tracker and snoop unit, section Requests to other units). ``make synth-unit-sol_tracker_write SYN_THREADS=2`` was run at full size on the RTL before and after that change. The unit alone has the line buffer read outside it, so its worst register path is a queue count through the room, the arbiter and the grant index into a queue, and the line buffer data enters at an input. The slice was not synthesized on this RTL, because ``make synth-slice`` takes more than an hour on the shared machine.

.. list-table::
   :header-rows: 1

   * - figure (ps, slow corner)
     - before
     - after
   * - cells
     - 16,655
     - 18,663
   * - register to register
     - -27.0
     - -2.9
   * - input to register
     - -358.4
     - -358.4
   * - register to output
     - -516.9
     - -466.3
   * - input to output
     - -848.3
     - -821.9

Only the queue of sub-bank 0 takes the memory flag of the granted beat into its push, because a beat for memory has set 0. The port paths of the unit alone are judged against the 30% budget of ``syn/constraint.sdc``.

Layout unit by unit
-------------------

``make pnr`` lays out the layout top ``sol_pnr_slice`` (``syn/sol_pnr_slice.sv``) through the OpenROAD flow for ASAP7, one unit at a time. The layout top holds slice 0, the ingress, the maintenance unit, the full quiesce and the register block. The other seven slices are absent and never return a credit. The package sizes are those of ``PNR_SIZES`` in the Makefile: 4 cores, 8 general and 4 eviction trackers, 4 writeback buffer entries, 8 write table entries, a data read queue of 4, 16 LLC sets and 8 directory sets per slice. ``SOL_RAM_FLOP_MAX_BITS=0`` places the tag and directory rows in fakeram7 macros, which they are at full size, instead of flops.

The whole top is not laid out. Its synthesis by the flow (``make pnr-synth`` on the current RTL) gives 468,836 cells with the rows in macros, and the flow needs about 18 GB for 60,000 ASAP7 cells, which the shared machine cannot give. Each unit of ``sol_pnr_slice`` is therefore its own design of the flow, and a unit that stays far past 40,000 cells at the layout sizes is replaced by its sub-units. Every unit uses the same configuration (``syn/config.mk``) and SDC (``syn/constraint.sdc``) and runs on a copy of ``rtl/`` taken when ``make pnr`` starts. ``PNR_UNITS`` in ``syn/syn.mk`` lists the units in the order they run, and ``make pnr-unit-<module>`` runs one of them.

.. list-table::
   :header-rows: 1

   * - unit
     - part of
     - cells in the layout top
     - laid out
   * - ``sol_quiesce``
     - layout top
     - merged into the top by synthesis
     - whole
   * - ``sol_maint``
     - layout top
     - 11,144
     - whole
   * - ``sol_csr``
     - layout top
     - 17,369
     - whole
   * - ``sol_ingress_port``
     - ``sol_ingress`` (113,626)
     - 18,743 to 18,802 each
     - port 0 for the four ports, which differ only in ``CORE_ID``
   * - ``sol_ingress_reqxbar``
     - ``sol_ingress``
     - 14,676
     - whole
   * - ``sol_tracker_out``, ``sol_tracker_cam``, ``sol_tracker_entry``, ``sol_tracker_lbuf``
     - ``sol_tracker`` (132,485)
     - 14,286, 12,479, 1,728 each and 75,284
     - whole, tracker entry 0 for the twelve entries
   * - ``sol_tagpipe_lookup``, ``sol_dir``, ``sol_tagpipe_issue``, ``sol_tagpipe_lock``
     - ``sol_tagpipe`` (116,798)
     - 4,030, 23,412, 2,606 and 1,071
     - whole, directory rows in macros
   * - ``sol_tagpipe_decide_read``, ``sol_tagpipe_decide_notice``, ``sol_tagpipe_decide_move``, ``sol_tagpipe_decide_maint``
     - ``sol_tagpipe_decide`` (58,874) in ``sol_tagpipe``
     - 8,278, 7,540, 4,113 and 24,942
     - whole
   * - ``sol_data``, ``sol_mem``, ``sol_snoop``, ``sol_reloc``
     - ``sol_slice`` (325,258)
     - 24,959, 27,354, 10,244 and 7,660
     - whole

The cell counts are those of the synthesis of the whole top, where each unit has its own module. A unit laid out alone keeps every port, so logic that synthesis removes in the layout top stays in it, for example the lanes of the absent slices in the ingress request crossbar. The logic of a unit outside its sub-units is not laid out: the return crossbars and delivery decode of the ingress (23,865 cells), the arbiters, queues and allocation of the tracker (10,118), the issue stage, row decode and write path of the tag pipeline (21,217 and the tag macros), the merge of the decision stage (14,001), the slot queues of the slice and the reset synchronizer. Paths that cross from one unit into another are timed only in synthesis (``make synth``, ``make synth-slice``). ``sol_tracker_lbuf`` is a flat array of flops with no sub-units and stays past 40,000 cells.

Constraints
~~~~~~~~~~~

The clock is 1,739 ps (575 MHz) in both corners of the flow (``CORNERS = WC BC``). Every input and output has its own maximum and minimum delay:

.. list-table::
   :header-rows: 1

   * - ports
     - maximum delay
     - minimum delay
   * - inputs
     - 521.7 ps (30% of the period)
     - 30 ps
   * - outputs
     - 521.7 ps (30% of the period)
     - -20 ps
   * - inputs and outputs of ``sol_tagpipe_lookup``
     - 160 to 790 ps by input and 80 ps at ``look_o`` (tables below)
     - 30 ps and -20 ps
   * - inputs and outputs of ``sol_tagpipe_decide_move``
     - 170 to 690 ps by input and 340 ps at ``decision_o``
     - 30 ps and -20 ps

The delays are taken from the clock pin of one flop of the unit (``-reference_pin``), because a neighbour block sits on the same balanced clock tree. Taken from the ideal clock, every short path from an input to a flop of a unit alone misses hold by the insertion delay of its clock tree, and the first run of ``sol_tracker_out`` stopped in clock tree synthesis after 3,291 hold buffers for 1,522 such endpoints at -107 ps. Before clock tree synthesis, and in ``make synth``, the clock is ideal and the reference adds nothing.

``sol_tagpipe_lookup`` has no registers. In the tag pipeline its row comes from the decoded row registers through the forwarding select and ``look_o`` is loaded into ``dec_q`` with no logic between, so the two 30% budgets would leave 695.6 ps of a stage that has nearly the whole period. ``sol_tagpipe_decide_move`` has no registers either. It reads the operation and the tag and directory lookups from ``dec_q`` and the facts that ``sol_tagpipe_decide`` forms from them, and its decision passes the merge of the decision units into ``chk_q``. The maximum delays of the two units are therefore those of their place in the tag pipeline, set by ``syn/sol_tagpipe_lookup.sdc`` and ``syn/sol_tagpipe_decide_move.sdc``, which ``syn/config.mk`` gives to each unit alone (``SOL_PORT_DELAYS_<module>``).

``make pnr-budget`` synthesizes ``sol_tagpipe`` at the layout sizes from the copy of ``make pnr-src``, with the budgets above on its own ports. For each instance in ``PNR_BUDGET_UNITS`` (``syn/syn.mk``) it reads with OpenSTA the latest arrival at every input port and the earliest required time at the loads of every output port, and writes them to ``build/pnr/budget/budget.txt`` and the delays to one SDC fragment per module (``build/pnr/budget/<module>.sdc``), of which the files in ``syn/`` are copies. The target stops on an instance that contains registers. Each input delay is the arrival plus 50 ps for the wires of the tag pipeline, which its synthesized netlist does not have, rounded up to 10 ps. The output delay is the period less the required time, plus the same 50 ps, rounded up to 10 ps. A port is taken as a whole, because the fields of a packed struct port have no names in the netlist. Bits that no cell of the unit reads are left out, because the unit laid out alone has no path from them, and an input none of whose bits is read keeps the 30% budget. The figures below are from ``make pnr-budget`` on the current RTL.

.. list-table::
   :header-rows: 1

   * - port of ``sol_tagpipe_lookup``
     - latest arrival in ``sol_tagpipe`` (ps)
     - starts at
     - maximum delay (ps)
   * - ``row_i``
     - 448.2
     - ``wr_q`` (forwarding select)
     - 500
   * - ``line_i``
     - 106.3
     - ``cmp_op_q``
     - 160
   * - ``lock_i``
     - 412.0
     - ``wr_q``
     - 470
   * - ``alloc_mask_i``
     - 731.7
     - ``cfg_i``
     - 790
   * - ``nonheld_first_i``
     - 634.4
     - ``cfg_i``
     - 690
   * - ``nonheld_only_i``
     - 195.0
     - ``cmp_op_q``
     - 250
   * - ``guard_i``
     - 258.1
     - ``cmp_op_q``
     - 310
   * - ``part_mask_i``, ``retired_i``, ``repl_i``
     - 521.7
     - ``cfg_i``
     - 580
   * - ``look_o``
     - required 1,716.0 at ``dec_q``
     -
     - 80 (output)

.. list-table::
   :header-rows: 1

   * - port of ``sol_tagpipe_decide_move``
     - latest arrival in ``sol_tagpipe`` (ps)
     - starts at
     - maximum delay (ps)
   * - ``op_i``
     - 120.3
     - ``dec_q``
     - 180
   * - ``tag_i``
     - 115.9
     - ``dec_q``
     - 170
   * - ``dir_i``
     - 120.3
     - ``dec_q``
     - 180
   * - ``facts_i``
     - 631.7
     - ``slot_free_i`` (slot pick)
     - 690
   * - ``repl_i``
     - 521.7
     - ``cfg_i``
     - 580
   * - ``decision_o``
     - required 1,454.2 at the merge in ``sol_tagpipe_decide``
     -
     - 340 (output)

The inputs that start at ``cfg_i`` or ``slot_free_i`` of the tag pipeline carry its own 30% input budget. ``valid_i`` of both units is read only by the assertions, so it keeps the 30% budget. The lookup compares only the tag bits of ``line_i`` (38 of 42), and ``sol_tagpipe_decide_move`` reads 54 of the 207 bits of ``facts_i``. The minimum delays are those of every unit.

``rst_ni`` is timed like the other inputs, and its release is checked at the clear pin of every flop, for recovery against the maximum input delay and for removal against the minimum. The only exception is the path from ``rst_ni`` to the clear pins of the two flops of ``u_rst_sync`` in ``sol_llc``, because the second stage of the synchronizer resolves a release that misses recovery. A unit laid out alone receives the synchronized reset on its ``rst_ni`` port, so every flop of it is checked. Before placement the reset net is not buffered, and the recovery slack of ``make synth`` is that of one driver with the whole fanout. In ``make synth-unit-sol_csr`` on the current RTL, ``rst_ni`` drives 2,509 pins from the driving cell of the inputs, with a slew of 13.7 ns, so recovery fails by -7,094.5 ps and removal is met by +4,114.6 ps, while setup is met by +214.6 ps and hold by +15.3 ps.

A small unit with wide ports can have more pins than its die edge holds at the flow's default spacing of two tracks. ``sol_tagpipe_issue`` has 1,391 pins for 2,549 instances and stopped in pin placement, so ``syn/config.mk`` lets pins sit on every track (``PLACE_PINS_ARGS``). Even on every track the die of 40% utilization is too small for the three units of the decision stage other than ``sol_tagpipe_decide_maint`` and for the request crossbar of the ingress, which have 4,276 to 5,746 pins for 4,113 to 14,676 cells. ``sol_tagpipe_decide_move`` stopped in pin placement with 4,276 pins for 2,536 places. These units are laid out at a lower utilization (``SOL_UTILIZATION_<module>`` in ``syn/config.mk``: 12% for ``sol_tagpipe_decide_move``, 15% for ``sol_tagpipe_decide_notice`` and ``sol_ingress_reqxbar``, 16% for ``sol_tagpipe_decide_read``), chosen from the perimeter that the pin placer asked for and the pin counts of the units at the layout sizes.

``make pnr-report`` reads the reports of every unit and prints the cell count after synthesis, the violation count of the detailed router's last iteration, the unrouted signal nets, the worst and total negative setup and hold slack of each corner, and the worst recovery and removal slack of each corner with the number of asynchronous set and clear pins that are not tied off. All but the first two come from ``6_signoff.rpt``, which ``syn/pnr_signoff.tcl`` writes after the flow's final report. A unit without such pins is reported as having none. The target fails when a report or a section is missing, when a line cannot be read, when a figure is not met, and when one of the pins has no recovery check.

Results
~~~~~~~

Each row gives the figures of ``make pnr-report`` for a unit laid out by ``make pnr-unit-<module>``. Slack is in ps, and the hold figures are those after the flow's hold repair. Every row was laid out with the SDC above from a copy of ``rtl/`` taken by ``make pnr-src``, whose files of these units are those of the current RTL. ``sol_tagpipe_lookup`` and ``sol_tagpipe_decide_move`` have no registers and were laid out with the port delays of their place in the tag pipeline (section Constraints).

.. list-table::
   :header-rows: 1

   * - unit
     - cells after synthesis
     - setup at WC
     - hold at WC
     - setup at BC
     - hold at BC
     - recovery at WC and BC
     - removal at WC and BC
     - unrouted nets
     - router violations
   * - ``sol_quiesce``
     - 110
     - +455.5
     - +53.2
     - +587.3
     - +40.0
     - +1,178.6 and +1,202.2 (15 pins)
     - +30.2 and +30.1
     - 0
     - 0
   * - ``sol_snoop``
     - 9,567
     - +279.9
     - +23.2
     - +470.9
     - +16.4
     - +709.0 and +948.6 (1,365 pins)
     - +24.6 and +28.5
     - 0
     - 0
   * - ``sol_tracker_out``
     - 14,750
     - +113.5
     - +48.5
     - +363.8
     - +34.9
     - +754.2 and +985.0 (853 pins)
     - +23.0 and +25.2
     - 0
     - 0
   * - ``sol_tagpipe_lock``
     - 1,513
     - +610.1
     - +48.3
     - +940.8
     - +28.6
     - +973.2 and +1,084.1 (144 pins)
     - +22.4 and +22.1
     - 0
     - 0
   * - ``sol_tracker_entry``
     - 2,107
     - +205.0
     - +46.2
     - +477.6
     - +35.8
     - +899.6 and +1,061.4 (235 pins)
     - +37.9 and +30.8
     - 0
     - 0
   * - ``sol_tagpipe_issue``
     - 2,989
     - -124.0 (total -8,935.6)
     - +27.3
     - +277.0
     - +25.3
     - +934.4 and +1,067.9 (108 pins)
     - +37.0 and +29.4
     - 0
     - 0
   * - ``sol_tagpipe_lookup``, port delays of its place
     - 4,171
     - +14.9
     - +22.5
     - +486.8
     - +16.0
     - no asynchronous pins
     - no asynchronous pins
     - 0
     - 0
   * - ``sol_tagpipe_decide_move``, port delays of its place
     - 6,340
     - +99.9
     - +22.6
     - +418.0
     - +16.1
     - no asynchronous pins
     - no asynchronous pins
     - 0
     - 0
   * - ``sol_reloc``
     - 9,218
     - +427.7
     - +22.1
     - +819.2
     - +20.6
     - +898.5 and +1,062.4 (283 pins)
     - +26.3 and +22.2
     - 0
     - 0
   * - ``sol_csr``
     - 17,264
     - +32.3
     - +25.0
     - +416.9
     - +24.1
     - +676.8 and +934.3 (2,481 pins)
     - +63.9 and +45.3
     - 0
     - 0

The pin count is that of the asynchronous set and clear pins that are not tied off, and every one of them has a recovery check at both corners. Seven units meet every figure at 40% utilization with pins on every track (``sol_quiesce``, ``sol_snoop``, ``sol_tracker_out``, ``sol_tagpipe_lock``, ``sol_tracker_entry``, ``sol_reloc`` and ``sol_csr``). ``sol_tagpipe_issue`` routes with no violation and meets hold, recovery, removal and the BC corner, but fails setup at WC by 124.0 ps (total -8,935.6 ps, -198.6 ps before the issue-stage changes) on paths from an input to an output, the worst from ``move_i`` to ``grant_op_o``. Its steps took 12 minutes with a peak of 2.6 GB. The worst recovery path of each runs from ``rst_ni`` through the buffers that the flow places on the reset net, one in ``sol_quiesce`` and four in ``sol_tracker_out``. The worst setup path of ``sol_tracker_out`` runs from ``rdata_grant_i`` to ``rdata_o``, and that of ``sol_quiesce`` from ``job_busy_i`` to ``marks_clear_o``, both from an input to an output. The steps of ``sol_tracker_out`` took 27 minutes with a peak of 5.9 GB, those of ``sol_snoop`` 18 minutes with 4.4 GB, and ``sol_quiesce`` less than 5 minutes with 1.7 GB, with ``PNR_CORES=4`` on the shared machine.

``sol_tagpipe_lookup`` and ``sol_tagpipe_decide_move`` have no registers, so every path of them runs from an input to an output. With the 30% budgets they failed setup at WC by 324.1 ps and 203.9 ps (``sol_tagpipe_lookup`` from ``row_i`` through the victim choice to ``look_o``, and ``sol_tagpipe_decide_move`` from ``op_i`` to ``decision_o``), because the two budgets leave 695.6 ps of a stage that has nearly the whole period in the tag pipeline. With the port delays of their place both meet every figure. The worst path of ``sol_tagpipe_lookup`` then runs from ``retired_i`` through the classes and the victim choice to ``look_o``, and that of ``sol_tagpipe_decide_move`` from ``facts_i`` to ``decision_o``. Their steps took 14 and 8 minutes with peaks of 1.8 and 2.8 GB. ``sol_reloc``, ``sol_tracker_entry`` and ``sol_tagpipe_lock`` were laid out again on the RTL with the owed relocations, the turn of the relocating slot, the reserved ways and the hold (``make pnr-unit-*`` and ``make pnr-report`` on one copy of ``rtl/``). Each meets every figure at 40% utilization. Their steps took 22, 4 and 5 minutes with peaks of 4.1, 2.1 and 2.0 GB beside other builds. The turn and the gate of the slot facts are in the glue of ``sol_tagpipe`` and ``sol_tagpipe_decide``, outside the laid-out units, and ``sol_tagpipe_lookup`` and ``sol_tagpipe_decide_move`` did not change. ``sol_csr`` meets every figure, and its steps took 36 minutes with a peak of 7.3 GB. The change of the partition rule to placements within the mask is in ``sol_tagpipe``, outside the laid-out units, and only a comment of ``sol_tagpipe_lookup`` changed, so the layout of the lookup stands on its netlist. Its port delays come from a ``make pnr-budget`` run on the RTL before the change, in which ``guard_i`` also rose for ``PLACE_ANY`` through one more compare.

The other units of ``PNR_UNITS`` were not laid out in this release, because the shared machine gave a layout too little memory and processor time, so ``make pnr-report`` fails for them with a missing report. Of the units not yet laid out, ``sol_tagpipe_decide_notice``, ``sol_tagpipe_decide_read``, ``sol_maint``, ``sol_tracker_cam``, ``sol_ingress_reqxbar``, ``sol_ingress_port``, ``sol_dir``, ``sol_tagpipe_decide_maint``, ``sol_data`` and ``sol_mem`` are to run next, in that order, on one copy of ``rtl/``. ``sol_tracker_lbuf`` (75,284 cells) stays past 40,000 cells at the layout sizes and may not fit in the memory of the machine.

Gate-level reset test
~~~~~~~~~~~~~~~~~~~~~

``make gate-reset`` compiles the flow's synthesized netlist of the whole layout top (``1_2_yosys.v`` of ``make pnr-synth``) in Icarus with the platform's cell models and the testbench's own models of the macros, because the project's macro models do not compile in Icarus 13. Every flop and macro holds X when reset is asserted. The testbench checks every control output in every cycle and each payload output while its valid is high, waits for ``core_req_ready_o`` and reads STATUS, then core 0 reads a line that misses and is filled from memory, evicts it, and core 1 reads it again from the data array. It checks the address of the AXI read and the data, transaction id, error and poison of every beat.

.. list-table::
   :header-rows: 1

   * - figure
     - result
   * - checks
     - 1,486 passed, 0 failed
   * - cycles from the end of reset to ``core_req_ready_o`` on every port
     - 6
   * - read miss, from acceptance to the second beat, memory answering in the cycle after the AR
     - 20 cycles
   * - read hit after the eviction, from acceptance to the second beat
     - 16 cycles

The run was made on the netlist of the layout top from ``make pnr-synth`` on the current RTL, with the tag and directory rows in macros. On the netlist of the earlier run, whose ingress hold input was open, ``core_req_ready_o`` stayed unknown after reset, which is how the open ports were found.
