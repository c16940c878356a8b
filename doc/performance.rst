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
     - ``credit_o`` and ``req_valid_i`` of slice 0
     - the credit counter of the ingress is internal, so credits returned minus requests sent since reset are counted
   * - tag pipeline issue slots
     - ``op_grant_o`` and ``move_grant_o`` of ``u_tagpipe``
     - grants per cycle, and cycles in which an operation is valid and none is granted
   * - data array read return
     - ``rsp_valid_o`` of ``u_data``
     - beats per cycle
   * - array write port
     - ``wr_valid_i`` and ``wr_ready_o`` of ``u_data``
     - beats accepted per cycle, and cycles with a write refused
   * - writeback buffer
     - ``wb_free_o`` of ``u_mem``
     - 16 minus the free entries, printed for dirty victims only

A phase average is taken over the misses whose tracker frees inside the window. A miss is a read request whose tracker sent an AR. An acknowledgement that a slice sends with a tracker index outside 0 to 47 gets no delivery report, so its request is retired at the acknowledgement and its hold is counted up to that cycle. The monitor prints a line with the count when this happens.

Results
~~~~~~~

The tables below are from ``make perf-stream`` on the release before the read queue of the data array, the two-stage allocation and the early free of Evict and WriteBack trackers (seed 1 of each test). The slice 0 figures match that release's test figures, 0.339 lines per cycle per slice with clean victims and 0.216 with dirty victims. This release measures 0.343 and 0.225 in ``make test``, and its tables have not been taken. In the clean stream every miss is followed by an Evict of the core's oldest line, and in the dirty stream by a WriteBack.

.. list-table:: Average cycles per miss
   :header-rows: 1

   * - phase
     - clean victims
     - dirty victims
   * - ingress acceptance to tracker allocation
     - 47.5
     - 40.3
   * - tracker allocation to lookup issue
     - 6.4
     - 3.1
   * - lookup issue to AR handshake
     - 8.0
     - 8.0
   * - AR handshake to first R beat
     - 86.0
     - 86.0
   * - first R beat to first core beat
     - 6.7
     - 5.7
   * - first core beat to delivery report
     - 2.0
     - 2.0
   * - first core beat to tracker free
     - 2.0
     - 40.9
   * - tracker held (allocation to free)
     - 109.0
     - 143.5
   * - ingress acceptance to tracker free
     - 156.5
     - 183.8

.. list-table:: Average cycles per Evict (clean) or WriteBack (dirty)
   :header-rows: 1

   * - phase
     - clean victims
     - dirty victims
   * - ingress acceptance to tracker allocation
     - 8.0
     - 4.0
   * - tracker allocation to lookup issue
     - 3.3
     - 2.6
   * - lookup issue to acknowledgement at the core
     - 10.3
     - 10.1
   * - acknowledgement to delivery report
     - 1.0
     - 1.0
   * - delivery report to tracker free
     - 0.0
     - 40.8
   * - tracker held (allocation to free)
     - 14.5
     - 54.5

.. list-table:: Utilization of slice 0 over the 5,000-cycle window
   :header-rows: 1

   * - resource
     - clean victims
     - dirty victims
   * - misses retired per cycle
     - 0.34
     - 0.22
   * - tag pipeline grants per cycle (all operations)
     - 0.68
     - 0.43
   * - ``TP_READ`` grants per cycle
     - 0.34
     - 0.21
   * - cycles with an operation waiting and none granted
     - 0.24
     - 0.17
   * - data array read return, beats per cycle
     - 0.00
     - 0.43
   * - array write port, beats accepted per cycle
     - 0.68
     - 0.86
   * - cycles with an array write refused
     - 0.00
     - 0.14
   * - AXI R, beats per cycle
     - 0.68
     - 0.43
   * - AXI W, beats per cycle
     - 0.00
     - 0.43
   * - trackers busy, average of 48
     - 42.6
     - 43.1
   * - trackers busy, maximum
     - 47
     - 47
   * - ingress credits held, average of 47
     - 4.1
     - 3.9
   * - cycles with ingress credits at or below the eviction share (4)
     - 0.49
     - 0.62
   * - cycles with no ingress credit
     - 0.03
     - 0.04
   * - writeback buffer entries in use, average and maximum of 16
     -
     - 1.7 and 4

Where the cycles go
~~~~~~~~~~~~~~~~~~~

With clean victims a miss spends 107 cycles from allocation to its first beat at the core, which is 21 cycles beyond the memory's 86. Of these, 6.4 are spent waiting for the tag pipeline, 8 from issue to the AXI AR handshake (the tracker's AR is valid in u+7 and reaches the AXI port one cycle later), and 6.7 from the first R beat through the line buffer, the offer, the grant and the ingress output queue. The tracker frees two cycles after the first beat, so it is held for 109 cycles. The slice keeps on average 42.6 of its 47 offered trackers busy, and the ingress holds no more than the eviction share in half of all cycles. Nearly all of the 47.5 cycles from acceptance to allocation are spent in the ingress queues waiting for a credit. The slice is therefore limited by its credits, and no unit is saturated. The tag pipeline grants 0.68 operations per cycle, with ``TP_READ`` at 0.34 against its limit of 0.5. The array write port takes 0.68 beats per cycle, and AXI R carries 0.68.

With dirty victims every line of the stream is written into the array twice, once as a fill (two beats) and later as the core's WriteBack data (two beats). The single array write port takes one beat per cycle, so the dirty stream cannot exceed 0.25 lines per cycle per slice, and at 0.216 the port is busy in 86% of cycles and refuses a write in 14%. The waits appear after delivery. A miss tracker frees 40.9 cycles after its first core beat and a WriteBack tracker 40.8 cycles after its delivery report. Both wait for their array writes, since the write port is the only resource near its limit. This raises the hold of a miss to 143.5 cycles and of a WriteBack to 54.5, and the credits run out as in the clean stream. The victim reads (0.43 beats per cycle on the data array return), AXI W and the writeback buffer (1.7 entries on average, 4 at most) are far from their limits.

Sizing
~~~~~~

The trackers a slice needs are the line rate times the cycles each request holds its tracker. Note that an Evict or WriteBack holds its ingress credit for the same time, so the credits follow the same sum. At 0.4 lines per cycle with the clean holds measured here, misses need 0.4 × 109.0 = 43.6 trackers and Evicts 0.4 × 14.5 = 5.8, which is 49.4 against the 47 trackers offered to cores (48 less the one kept for internal requests). The eviction share of 4 credits limits reads to 43 trackers, which at a hold of 109 cycles allows at most 0.394 lines per cycle, even when every other limit is removed. A miss held 86 + 25 = 111 cycles needs 44.4 trackers, more than the 43 that reads may hold.

The figures imply these sizes for the clean stream at 0.4 lines per cycle:

* With 48 trackers, misses and evictions together must hold a tracker for at most 117.5 cycles per line (47 / 0.4). With Evicts at 14.5 cycles, a miss may hold its tracker for at most 103 cycles, which is 17 cycles beyond the memory. With the miss hold at 109 cycles, an Evict may hold its credit for at most 8.5 cycles.
* The eviction share must leave reads 0.4 times the miss hold, so a share of 4 requires a miss hold of at most 107.5 cycles, and a share of 3 allows 110.
* Evictions occupy 5.8 trackers on average at 0.4 lines per cycle, more than the share of 4. The share does not limit evictions, which also take unreserved credits, but it guarantees them only 4, so beyond that they compete with reads.
* Freeing an Evict tracker early lowers the tracker count but not the credit count, as long as its credit returns only with its acknowledgement. The credit hold then stays near the 13.6 cycles from allocation to acknowledgement measured here.

For the dirty stream, 0.4 lines per cycle needs 1.6 array write beats per cycle, so no tracker or credit count reaches the target while the array has one write port. At the holds measured here the dirty stream would need 0.4 × (143.5 + 54.5) = 79 trackers.
