Performance
===========

Streaming misses
----------------

The top-level testbench contains a passive monitor of slice 0 (``sol_perf_mon`` in ``dv/tb``), instantiated in ``tb_top``. It reads the core ports of the ingress and the unit ports of slice 0 through hierarchical references and drives nothing. The tests ``r12_stream`` (clean victims) and ``r10_dirty_stream`` (dirty victims) open its window for their own 5,000-cycle measurement and print its tables after their figure. ``make perf-stream`` runs both tests on seed 1, and ``r10_dirty_stream`` once more with every line written back right after its grant (``+STREAM_WRITEBACK_AT_GRANT``), and prints the figure and the tables, which are the lines that start with ``MEASURED`` and ``PERF``. The test settings are those of the requirement: 16 streaming cores, an 86-cycle memory and no backpressure.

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

The tables below were printed by the runs of ``r12_stream`` and ``r10_dirty_stream`` on seed 1, which are the runs that ``make perf-stream`` makes, on the RTL with a write port per sub-bank and the registered slice outputs. The tests measure 0.418 lines per cycle per slice with clean victims and 0.378 with dirty victims. In the clean stream every miss is followed by an Evict of the core's oldest line. In the dirty stream every request is a ReadUnique followed by a store, and every miss by a WriteBack. Every acknowledgement left the queue, so the hold of an Evict or WriteBack is counted up to its acknowledgement at the core.

.. list-table:: Average cycles per miss
   :header-rows: 1

   * - phase
     - clean victims
     - dirty victims
   * - ingress acceptance to tracker allocation
     - 34.5
     - 4.8
   * - tracker allocation to lookup issue
     - 2.9
     - 2.4
   * - lookup issue to AR handshake
     - 8.0
     - 8.0
   * - AR handshake to first R beat
     - 86.4
     - 86.7
   * - first R beat to first core beat
     - 9.1
     - 8.4
   * - first core beat to delivery report
     - 2.0
     - 2.0
   * - first core beat to tracker free
     - 2.0
     - 4.2
   * - tracker held (allocation to free)
     - 108.4
     - 109.7
   * - ingress acceptance to tracker free
     - 142.9
     - 114.4

.. list-table:: Average cycles per Evict (clean) or WriteBack (dirty)
   :header-rows: 1

   * - phase
     - clean victims
     - dirty victims
   * - ingress acceptance to tracker allocation
     - 5.7
     - 4.0
   * - tracker allocation to lookup issue
     - 3.0
     - 2.4
   * - lookup issue to acknowledgement at the core
     - 10.2
     - 21.8
   * - tracker held (allocation to acknowledgement)
     - 13.1
     - 24.2

.. list-table:: Utilization of slice 0 over the 5,000-cycle window
   :header-rows: 1

   * - resource
     - clean victims
     - dirty victims
   * - misses retired per cycle
     - 0.42
     - 0.38
   * - tag pipeline grants per cycle (all operations)
     - 0.84
     - 0.76
   * - ``TP_READ`` grants per cycle
     - 0.42
     - 0.38
   * - cycles with an operation waiting and none granted
     - 0.13
     - 0.16
   * - data array read return, beats per cycle
     - 0.00
     - 0.75
   * - array write ports, beats accepted per cycle over the four ports
     - 0.83
     - 1.51
   * - array write refusals, port cycles per cycle over the four ports
     - 0.00
     - 0.33
   * - AXI R, beats per cycle
     - 0.83
     - 0.76
   * - AXI W, beats per cycle
     - 0.00
     - 0.76
   * - trackers busy, average of 60
     - 51.6
     - 51.2
   * - trackers busy, maximum
     - 57
     - 59
   * - eviction trackers busy, average of 12
     - 4.2
     - 7.8
   * - general trackers held by Evict or WriteBack, average
     - 0.0
     - 0.4
   * - general credits held by the ingress, average of 47
     - 0.90
     - 4.35
   * - cycles with no general credit at the ingress
     - 0.15
     - 0.05
   * - eviction credits held by the ingress, average of 12
     - 7.02
     - 3.76
   * - cycles with no eviction credit at the ingress
     - 0.00
     - 0.03
   * - Evict or WriteBack sent on a general credit
     - 0.00
     - 0.04
   * - writeback buffer entries in use, average and maximum of 16
     -
     - 4.2 and 9

The tests also print how often a core's request port refuses a valid request, counted over all 16 cores. With clean victims a request waits behind an Evict in 12% of core cycles and behind a read in 25%. With dirty victims it waits behind a WriteBack in 62% of core cycles and never behind a read.

Where the cycles go
~~~~~~~~~~~~~~~~~~~

With clean victims a miss holds its tracker for 108.4 cycles, 86.4 of them for memory. The remaining 22 cycles are the wait for the tag pipeline (2.9), issue to the AXI AR handshake (8, because the tracker's AR is valid in u+7 and reaches the AXI port one cycle later), the first R beat through the line buffer, the offer, the grant and the ingress output queue (9.1) and two cycles from the first core beat to the free. The ingress holds less than one general credit on average and has none in 15% of cycles, and requests wait 34.5 cycles at the ingress, so the slice is limited by its 47 general credits. At a hold of 108.4 + 4 cycles they allow 47 / 112.4 = 0.42 lines per cycle, which the stream reaches. An Evict holds its tracker for 13.1 cycles, the ingress keeps 7 of the 12 eviction credits on average, and no Evict took a general credit.

With dirty victims no slice resource is at its limit. A miss holds its tracker for 109.7 cycles, 1.3 cycles more than a clean miss, and frees 4.2 cycles after its first core beat instead of 2.0. A WriteBack holds its tracker for 24.2 cycles. The resources of the slice, with their use at 0.378 and their limit, are these:

* General credits. The ingress holds 4.35 on average and has none in 5% of cycles. At a hold of 109.7 + 4 cycles, 47 credits allow 0.41 lines per cycle.
* Eviction credits. The ingress holds 3.76 on average and has none in 3% of cycles, and 4% of the WriteBacks took a general credit. At a hold of 24.2 + 4 cycles, 12 credits allow 0.43 WriteBacks per cycle.
* Array writes. The four ports take 1.51 beats per cycle of their 4 and refuse 0.33 port cycles per cycle, for a reading victim or a queued read of the line.
* Array reads. The victims read 0.75 beats per cycle, which is 0.375 read starts per cycle of the 0.5 that one start every two cycles allows.
* Memory. AXI W carries 0.76 beats per cycle of 1, and the writeback buffer holds 4.2 of its 16 entries on average and 9 at most.
* Tag pipeline. It grants 0.76 operations per cycle.

The stream is held back at the core ports. A core's requests leave in order on one channel, and in 62% of core cycles a core presents a WriteBack that its ingress port does not take, so its next read waits too. A port takes a WriteBack only while no earlier WriteBack of the port is still unsent to its slice, while one of its two data records is free, and its two beats then need the port's two-beat buffer. This rule (design-review row R1) keeps the write-data channel free for snoop data. At 0.4 lines per cycle per slice each core must send 0.4 x 8 / 16 = 0.2 WriteBacks per cycle, one every 5 cycles. A port's WriteBacks are serial. One accepted in cycle t is at the head of the eviction queue in t+1, is taken by the slice's request crossbar in t+1 at the earliest, and the port takes the next in t+2. Each slice's request crossbar carries 0.8 requests per cycle of 1 in this stream, and its write-data crossbar 0.8 beats per cycle of 1, so each waits about 0.8 / (2 x (1 - 0.8)) = 2 cycles on average, and a WriteBack waits for the request crossbar and then for its beats to leave before the buffer holds the next line. The measured rate is 0.378 x 8 / 16 = 0.189 WriteBacks per core and cycle, one every 5.3 cycles, which is consistent with this period. Which of the three conditions refuses a WriteBack most often is not measured, because they are internal to the port. The clean stream has no such rule for Evicts.

Sizing
~~~~~~

The trackers of one kind that a slice needs are the line rate times the cycles each request holds its credit. A credit is held from its send at the ingress to its return, which is the tracker hold plus about four cycles (arrival to allocation, free to the credit register, the register to the ingress counter, and the counter to the crossbar register).

* Reads. At 0.4 lines per cycle and a miss hold of 108.4 + 4 cycles, the reads need 45.0 of the 47 general credits. All 47 allow at most 0.42 lines per cycle at this hold, which the clean stream reaches.
* Evictions. An Evict holds its credit for about 13.1 + 4 = 17 cycles, so 0.4 Evicts per cycle hold 6.8 eviction credits on average. Twelve eviction trackers leave room for bursts, and in the clean stream no Evict spilled into the general credits.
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
     - 109.7 cycles measured at 0.378
   * - WriteBack hold on an eviction credit
     - 12 credits, at most 26 cycles
     - 24.2 cycles measured at 0.378
   * - requests into one slice
     - 1 per cycle
     - 0.8 per cycle (0.4 reads and 0.4 WriteBacks)
   * - WriteBack beats into one slice
     - 1 per cycle
     - 0.8 per cycle
   * - WriteBacks of one core port
     - one unsent at a time, one every 5.3 cycles measured at 0.378
     - one every 5 cycles (0.2 per cycle)
