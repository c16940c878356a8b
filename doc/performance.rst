Performance
===========

Streaming misses
----------------

The top-level testbench contains a passive monitor of slice 0 (``sol_perf_mon`` in ``dv/tb``), instantiated in ``tb_top``. It reads the core ports of the ingress and the unit ports of slice 0 through hierarchical references and drives nothing. The tests ``r12_stream`` (clean victims) and ``r10_dirty_stream`` (dirty victims) open its window for their own 5,000-cycle measurement and print its tables after their figure. ``make perf-stream`` runs both tests on seed 1 and prints the figure and the tables, which are the lines that start with ``MEASURED`` and ``PERF``. The test settings are those of the requirement: 16 streaming cores, an 86-cycle memory and no backpressure.

Measurement points
~~~~~~~~~~~~~~~~~~

The monitor follows each request of slice 0 from its acceptance at the core port to the free of its tracker. Only signals of the slice interfaces chapter and the ingress ports are read. Where the event itself is internal, the nearest port is used, as the table states.

.. list-table::
   :header-rows: 1

   * - event
     - port
     - note
   * - ingress acceptance
     - ``core_req_valid_i`` and ``core_req_ready_o`` of ``u_ingress``
     - matched to the slice request by core and ``txn``
   * - tracker allocation
     - ``req_valid_i`` of slice 0, plus one cycle
     - the allocation itself is internal, and the slice interfaces chapter places it in the cycle after arrival
   * - tracker index
     - ``op_grant_i`` of ``u_tracker``, with ``op_o[t]`` naming the core and line of the request
     - the first grant binds the request to tracker t
   * - lookup issue
     - ``op_grant_i[t]``
     - the last grant before the AR, so replayed lookups count as waiting for issue
   * - AR
     - ``m_axi_arvalid_o`` and ``m_axi_arready_i`` of slice 0
     - ARID is the tracker index
   * - first R beat
     - ``m_axi_rvalid_i`` and ``m_axi_rready_o`` of slice 0
     - first beat with that RID
   * - first core beat
     - ``core_rdata_valid_o`` and ``core_rdata_ready_i`` of ``u_ingress``
     - beat 0, matched by core and ``txn``
   * - delivery report
     - ``deliver_i[t]`` of slice 0
     -
   * - tracker free
     - ``loc_o[t]`` of ``u_tracker``
     - the free is internal. The record clears at the edge that ends the free cycle, so the free is taken as the cycle before the first cycle at or after the delivery report in which neither record is valid
   * - acknowledgement of Evict and WriteBack
     - ``core_rsp_valid_o`` and ``core_rsp_ready_i`` of ``u_ingress``
     - matched by core and ``txn``
   * - busy trackers
     - the events above
     - counted from allocation to free, because the busy flags are internal
   * - ingress credits
     - ``credit_o``, ``evict_credit_o``, ``req_valid_i`` and ``req_i.evict_credit`` of slice 0
     - the credit counters of the ingress are internal, so for each kind the credits returned minus the requests that spent one since reset are counted
   * - tag pipeline issue slots
     - ``op_grant_o`` and ``move_grant_o`` of ``u_tagpipe``
     - grants per cycle, and cycles in which an operation is valid and none is granted
   * - data array read return
     - ``rsp_valid_o`` of ``u_data``
     - beats per cycle
   * - array write ports
     - ``wr_valid_i`` and ``wr_ready_o`` of ``u_data``, one bit per sub-bank
     - beats accepted per cycle over the four ports, and refused writes per cycle over the four ports
   * - writeback buffer
     - ``wb_free_o`` of ``u_mem``
     - 16 minus the free entries, printed for dirty victims only

A phase average is taken over the misses whose tracker frees inside the window. A miss is a read request whose tracker sent an AR. An acknowledgement that a slice sends with a tracker index outside 0 to 59 gets no delivery report, so its request is retired at the acknowledgement and its hold is counted up to that cycle. The monitor prints a line with the count when this happens.

Results
~~~~~~~

The tables below were printed by the runs of ``r12_stream`` and ``r10_dirty_stream`` on seed 1 (``make build/dv/run/r12_stream.1.pass build/dv/run/r10_dirty_stream.1.pass``), which are the runs that ``make perf-stream`` makes. The tests measure 0.419 lines per cycle per slice with clean victims and 0.226 with dirty victims, on the RTL before the registered slice outputs, which give 0.417 in ``r12_stream`` (the tables below are of the earlier run). The release before the eviction trackers measured 0.343 and 0.225. In the clean stream every miss is followed by an Evict of the core's oldest line, and in the dirty stream by a WriteBack. Every acknowledgement left the queue, so the hold of an Evict or WriteBack is counted up to its acknowledgement at the core.

.. list-table:: Average cycles per miss
   :header-rows: 1

   * - phase
     - clean victims
     - dirty victims
   * - ingress acceptance to tracker allocation
     - 25.5
     - 15.2
   * - tracker allocation to lookup issue
     - 2.8
     - 1.5
   * - lookup issue to AR handshake
     - 8.0
     - 8.0
   * - AR handshake to first R beat
     - 86.5
     - 86.4
   * - first R beat to first core beat
     - 8.2
     - 6.4
   * - first core beat to delivery report
     - 2.0
     - 2.0
   * - first core beat to tracker free
     - 2.3
     - 62.7
   * - tracker held (allocation to free)
     - 107.8
     - 164.9
   * - ingress acceptance to tracker free
     - 133.2
     - 180.1

.. list-table:: Average cycles per Evict (clean) or WriteBack (dirty)
   :header-rows: 1

   * - phase
     - clean victims
     - dirty victims
   * - ingress acceptance to tracker allocation
     - 6.5
     - 7.7
   * - tracker allocation to lookup issue
     - 3.1
     - 1.5
   * - lookup issue to acknowledgement at the core
     - 10.2
     - 78.3
   * - tracker held (allocation to acknowledgement)
     - 13.2
     - 79.8

.. list-table:: Utilization of slice 0 over the 5,000-cycle window
   :header-rows: 1

   * - resource
     - clean victims
     - dirty victims
   * - misses retired per cycle
     - 0.42
     - 0.23
   * - tag pipeline grants per cycle (all operations)
     - 0.84
     - 0.45
   * - ``TP_READ`` grants per cycle
     - 0.42
     - 0.23
   * - cycles with an operation waiting and none granted
     - 0.12
     - 0.10
   * - data array read return, beats per cycle
     - 0.00
     - 0.45
   * - array write port, beats accepted per cycle
     - 0.84
     - 0.91
   * - cycles with an array write refused
     - 0.00
     - 0.09
   * - AXI R, beats per cycle
     - 0.84
     - 0.45
   * - AXI W, beats per cycle
     - 0.00
     - 0.45
   * - trackers busy, average of 60
     - 51.5
     - 56.0
   * - trackers busy, maximum
     - 57
     - 60
   * - eviction trackers busy, average of 12
     - 4.2
     - 10.8
   * - general trackers held by Evict or WriteBack, average
     - 0.0
     - 7.0
   * - general credits held by the ingress, average of 47
     - 0.95
     - 2.17
   * - cycles with no general credit at the ingress
     - 0.20
     - 0.36
   * - eviction credits held by the ingress, average of 12
     - 6.98
     - 1.12
   * - cycles with no eviction credit at the ingress
     - 0.00
     - 0.54
   * - Evict or WriteBack sent on a general credit
     - 0.00
     - 0.38

Where the cycles go
~~~~~~~~~~~~~~~~~~~

With clean victims a miss holds its tracker for 107.8 cycles, 86.5 of them for memory. The remaining 21 cycles are the wait for the tag pipeline (2.8), issue to the AXI AR handshake (8, because the tracker's AR is valid in u+7 and reaches the AXI port one cycle later), the first R beat through the line buffer, the offer, the grant and the ingress output queue (8.2) and two cycles from the first core beat to the free. Reads keep 45.2 general trackers busy on average, and the ingress holds less than one general credit on average, so the slice is still limited by its general credits, now at a rate above the target. An Evict is acknowledged 13.2 cycles after its allocation, and its tracker frees no later. The eviction trackers are 4.2 busy on average, the ingress holds 7 of their 12 credits on average and never runs out of them, and no Evict took a general credit. The tag pipeline grants 0.84 operations per cycle, with ``TP_READ`` at 0.42 against its limit of 0.5. The array write port takes 0.84 beats per cycle, and AXI R carries 0.84.

With dirty victims every line of the stream is written into the array twice, once as a fill (two beats) and later as the core's WriteBack data (two beats). The single array write port takes one beat per cycle, so the dirty stream cannot exceed 0.25 lines per cycle per slice. At 0.226 the port accepts 0.91 beats per cycle and refuses a write in 9% of cycles. A miss tracker frees 62.7 cycles after its first core beat and a WriteBack is acknowledged 78.3 cycles after its lookup, both waiting for their array writes. The eviction trackers are full in more than half of all cycles, so 38% of the WriteBacks take a general credit and hold 7 general trackers on average. The victim reads, AXI W and the writeback buffer are far from their limits.

Sizing
~~~~~~

The trackers of one kind that a slice needs are the line rate times the cycles each request holds its credit. A credit is held from its send at the ingress to its return, which is the tracker hold plus about four cycles (arrival to allocation, free to the credit register, the register to the ingress counter, and the counter to the crossbar register).

* Reads. At 0.4 lines per cycle and a miss hold of 107.8 + 4 cycles, the reads need 44.7 of the 47 general credits. All 47 allow at most 0.42 lines per cycle at this hold, which the clean stream reaches.
* Evictions. An Evict holds its credit for about 13.2 + 4 = 17 cycles, so 0.4 Evicts per cycle hold 6.9 eviction credits on average. Twelve eviction trackers leave room for bursts, and in the clean stream no Evict spilled into the general credits.
* Dirty victims. A dirty miss writes four beats into the array and reads two, and its WriteBack holds an eviction credit until its writes are accepted. The budgets at 0.4 lines per cycle are given below (design-review rows Q7 and B1).

.. list-table:: Budgets of the dirty stream at 0.4 lines per cycle per slice
   :header-rows: 1

   * - resource
     - limit
     - needed
   * - array write beats, all ports
     - 4 per cycle (one port per sub-bank)
     - 1.6 per cycle
   * - array write beats, one port or sub-bank
     - 1 per cycle
     - 0.4 per cycle, with sets spread evenly
   * - pin cycles of one sub-bank (reads and writes)
     - 1 per cycle
     - 0.6 per cycle
   * - read starts
     - one every two cycles
     - 0.4 per cycle, 0.8 of the start cycles
   * - miss hold on a general credit
     - 47 credits, at most 113.5 cycles
     - 107.8 cycles in the clean stream
   * - WriteBack hold on an eviction credit
     - 12 credits, at most 26 cycles
     - 13.2 cycles for a clean Evict
