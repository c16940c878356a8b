Ingress
=======

The ingress (``sol_ingress``) connects the sixteen core ports to the eight slices. On the way in it hashes each request to its home slice, keeps a small queue per core and slice for reads and one queue per core for evictions, and sends one request per cycle to each slice against that slice's credits, which come in a general kind and a kind that only evictions may spend. Write data and snoop responses follow the same crossbar without credits, because a slice always takes them. On the way out it matches slices to cores every cycle for read data, dataless responses and snoops, queues each message at the core port and reports to the slice when the core has taken a response.

All of it runs on ``clk_i`` and is reset by ``rst_ni`` (active low, asynchronous). The only configuration it reads is the active slice count ``cfg_i.slices``.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - instances
     - contents
   * - ``sol_ingress``
     - 1
     - ports, delivery decode, the parts below
   * - ``sol_ingress_port``
     - 16
     - one core port: read queues per slice, eviction queue, WriteBack rule, write data buffer, snoop data and snoop response registers, output queues, delivery registers
   * - ``sol_ingress_outq``
     - 3 per port
     - one output queue with its credit counter
   * - ``sol_ingress_reqxbar``
     - 1
     - per slice: two credit counters, round-robin arbiters for requests, write data and snoop responses, crossbar registers
   * - ``sol_ingress_retxbar``
     - 3
     - one return channel (rdata, rsp, snp): request masking, grant registers, input registers, routing into the output queues
   * - ``sol_ingress_match``
     - 1 per return channel
     - request-grant-accept matcher of slices to cores
   * - ``sol_ingress_pkg``
     - package
     - queue depths and the queue entry types

The common FIFO (``sol_fifo``) holds every queue and the common round-robin arbiter (``sol_rr_arb``) makes every choice.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - use
   * - ``cfg_i``
     - in
     - ``cfg_t``
     - only ``slices`` is read, for the slice hash
   * - ``init_done_i``
     - in
     - ``logic``
     - every slice has initialized its arrays
   * - ``hold_i``
     - in
     - ``logic``
     - no request is accepted at a core port (full quiesce)
   * - ``idle_o``
     - out
     - ``logic``
     - registered, nothing is queued or buffered for a slice
   * - ``core_*``
     - both
     - core port types, one per core
     - the six core channels of the Interface specification
   * - ``slc_req_valid_o``, ``slc_req_o``
     - out
     - ``slc_req_t`` per slice
     - one request per cycle, sent against a credit
   * - ``slc_credit_i``
     - in
     - one bit per slice
     - one general credit returned per pulse
   * - ``slc_evict_credit_i``
     - in
     - one bit per slice
     - one eviction credit returned per pulse
   * - ``slc_wdata_valid_o``, ``slc_wdata_o``
     - out
     - ``slc_wdata_t`` per slice
     - one WriteBack or snoop data beat per cycle
   * - ``slc_snprsp_valid_o``, ``slc_snprsp_o``
     - out
     - ``slc_snprsp_t`` per slice
     - one snoop response per cycle
   * - ``slc_deliver_o``
     - out
     - ``trk_vec_t`` per slice
     - delivery reports, one bit per tracker
   * - ``slc_rdata_offer_i``, ``slc_rsp_offer_i``, ``slc_snp_offer_i``
     - in
     - ``core_vec_t`` per slice
     - cores the slice has a message ready for
   * - ``slc_rdata_grant_o``, ``slc_rsp_grant_o``, ``slc_snp_grant_o``
     - out
     - ``slc_grant_t`` per slice
     - registered match result
   * - ``slc_rdata_valid_i``, ``slc_rdata_i``
     - in
     - ``slc_rdata_t`` per slice
     - read data beat answering a grant
   * - ``slc_rsp_valid_i``, ``slc_rsp_i``
     - in
     - ``slc_rsp_t`` per slice
     - dataless response answering a grant
   * - ``slc_snp_valid_i``, ``slc_snp_i``
     - in
     - ``core_snp_t`` per slice
     - snoop answering a grant

Requests
--------

A request is hashed with ``slice_hash(line, cfg_i.slices)`` in the cycle it arrives. Reads (ReadShared, ReadUnique and Upgrade) enter the two-entry queue that the port keeps for their slice. Evictions (Evict and WriteBack) enter the two-entry eviction queue of the port together with their slice. Every request is registered in its queue before it takes part in arbitration (``REQ_QUEUE_BYPASS`` in ``sol_ingress_pkg`` is clear), so the hash and the arbitration each have a cycle of their own and the slice allocates in cycle 3, as in the hit path of the Architecture overview. Setting the parameter lets an empty queue hand a request on in the cycle of its transfer. This saves a cycle but puts the hash and the arbitration behind the core's output delay, which does not fit the clock.

The port is ready when the queue that the request would enter has room and the port has fewer than 16 open requests to the request's slice (``PORT_OPEN_LIMIT`` in ``sol_ingress_pkg``), so ``core_req_ready_o`` depends combinationally on the operation and the line presented. A full queue or a full count stops only the core that filled it, which holds its refused request until a place is free. Requests of other cores are not affected.

The port counts its open requests per slice in ``open_q``. A count rises when a request for that slice is accepted and falls when the core takes the last beat of a data response or a dataless response whose output queue entry names that slice. Every request has exactly one such response from the slice it was sent to, so a change of the hash after a full quiesce leaves each count right. The flag that refuses requests is registered from the next count, so the ready path gains only a flop behind the slice selection. The limit keeps a core that stops taking responses from holding more than 16 trackers or acknowledgement credits of a slice, which leaves every other core at least 31 of the 47 general trackers.

Each slice has two credit counters, which start at zero after reset. The general counter counts up on every ``slc_credit_i`` pulse and never exceeds 48 (``GENERAL_TRACKERS``). The eviction counter counts up on every ``slc_evict_credit_i`` pulse and never exceeds 12 (``EVICT_TRACKERS``). A request sent counts down the counter it spends, and the crossbar register carries that choice to the slice in ``slc_req_t.evict_credit``.

.. list-table::
   :header-rows: 1

   * - request
     - may be sent while
     - spends
   * - ReadShared, ReadUnique, Upgrade
     - the general counter is above zero
     - a general credit
   * - Evict, WriteBack
     - either counter is above zero
     - an eviction credit when the eviction counter is above zero, otherwise a general credit

Reads may therefore use every general credit, and an eviction waits for a credit only while both counters are zero. An eviction needs no memory read and frees its tracker much sooner than a read miss. A core that must evict a line to make room for a fill is therefore not held up by the reads of other cores, because its eviction neither waits for a read's tracker nor queues behind a read.

Each port presents one head per slice. The head of the read queue for that slice qualifies when reads may be sent, and the head of the eviction queue qualifies at its own slice when evictions may be sent. When both qualify at one slice they take turns, and a flag per slice records which went last. A round-robin arbiter per slice picks one of the sixteen port heads that qualify, and the winner is loaded into the slice's crossbar register, which drives ``slc_req_valid_o`` and ``slc_req_o`` in the next cycle. One credit covers a request and, for a WriteBack, its two data beats.

Reads of one core to one slice reach the slice in the order the core sent them, and so do the evictions of one core. An eviction can pass an earlier read of the same core. The Interface specification allows this, because a core has at most one request outstanding per line. Requests to different slices are not ordered.

A head that qualifies in consecutive cycles waits at most 31 of them (2 x 16 - 1) and is sent in the next. Its slice sends one request in every such cycle. The arbiter's pointer never passes a port that keeps requesting, so every other port sends at most once ahead of the head, and the turns between the read and eviction heads of one port double that.

WriteBack data
--------------

The core sends the two beats of a WriteBack after the request and in the order of its WriteBack requests. The port keeps a record of the home slice of each WriteBack whose data is still to come (two records at most, ``WB_RECORDS``) and a four-beat buffer for the data (``WB_BUFFER_DEPTH``). Each beat is written into the buffer as soon as it arrives, so the core's write data channel is never blocked by a WriteBack that is waiting for a credit.

A WriteBack is unsent from its acceptance until its request has been loaded into a slice's crossbar register. It waits for a credit only while both credit counters of its slice are zero. The port holds at most two unsent WriteBacks (``WB_UNSENT_LIMIT``), and it refuses a further WriteBack request (ready low) in these cases:

.. list-table::
   :header-rows: 1

   * - condition
     - reason
   * - two WriteBacks are unsent
     - at most two WriteBacks may wait for a credit, so that their four beats always fit in the buffer
   * - two WriteBacks still owe data
     - the records are full

Other requests are not affected. Beats of an unsent WriteBack stay in the buffer until its request has been sent, and are then sent to its slice behind it. Beats of WriteBacks already sent go straight on. A beat therefore reaches its slice at least one cycle after its request, and the beats of one core arrive in the order of that core's WriteBack requests.

The port counts the buffered beats of unsent WriteBacks (``held_q``) and offers the head of the buffer only while the buffer holds more beats than that count. WriteBacks leave the eviction queue in the order of their acceptance and their data arrives in the same order, so the held beats are the tail of the buffer, an arriving beat belongs to an unsent WriteBack exactly when no more WriteBacks owe data than are unsent, and the first two held beats belong to the oldest unsent WriteBack. When a WriteBack is sent, its held beats (two, or all held beats when fewer are held) are taken off a count that already includes a beat of an unsent WriteBack arriving in the same cycle. A beat that arrives in the send cycle of its own WriteBack is therefore released with it, and the count is zero whenever no WriteBack is unsent.

Write data always has a place, so WriteBack data never blocks the snoop data that a slice without credits waits for (design-review row R1). Every unsent WriteBack is younger than any sent one, and its data comes later. A beat of a sent WriteBack therefore finds no held beat in the buffer, and every beat ahead of it leaves without a credit. A beat of an unsent WriteBack finds at most three held beats (the two of an older unsent WriteBack and its own beat 0), so at least one place is taken by a beat that can leave. Snoop data has a buffer of its own.

A core must send its WriteBack data without waiting for a later request to be accepted, because the third WriteBack in a row is accepted only after the data of the first has arrived.

Snoop responses and snoop data
------------------------------

A snoop response is accepted into a register at the port and sent to the slice named in its snoop tag. A snoop data beat is accepted into a two-beat buffer of its own and sent to the slice and tracker named in its tag. A snoop data beat is held while the response it belongs to (same tag) is still in the port's response register, so the slice always sees the response first.

The port offers one write data beat per cycle to the crossbar. When both a snoop beat and a buffered WriteBack beat are ready, it alternates between them, so a snoop beat never waits behind more than one WriteBack beat. Each slice takes one write data beat and one snoop response per cycle, chosen round-robin among the ports, through registers that drive ``slc_wdata_*`` and ``slc_snprsp_*``. The response register accepts a new response in the cycle in which its content is taken, and the two data buffers accept a beat whenever they are not full, so a port runs at one transfer per cycle on each channel. The write data ready therefore depends only on registers and on the kind of the beat presented.

Return crossbar
---------------

The rdata, rsp and snp channels each have their own matcher and grant registers and work the same way. In every cycle a slice offers the set of cores it has a message for. A request from slice s to core c is formed when all of these hold:

* ``init_done_i`` was set in the cycle before (the matchers take it from a register, which keeps its fanout off the match, and no slice offers before a request has been accepted),
* slice s offers core c,
* the output queue of core c on that channel has room for the whole message,
* for rdata, slice s and core c were not matched in the previous cycle.

The matcher makes one request-grant-accept pass over these requests. Each core grants one requesting slice with a round-robin pointer, and each slice accepts one of the cores that granted it with a second round-robin pointer. As in iSLIP, a core's grant pointer moves past a slice only when that slice accepts, and a slice's accept pointer moves past the core it accepted. A slice that offers several cores is matched with any of them that grants it, so a core whose queue is full (its ready held low) drops out of the requests and does not stop the slice from sending to the others.

The match is registered and drives ``slc_*_grant_o`` in the next cycle. The slice answers in that cycle with the message, which the ingress registers at its input together with the grant it answers. In the cycle after that the message is routed to the core's output queue, which passes it to the core at once when the queue is empty. The slice forms the message from its trackers in the grant cycle, and the input register keeps that logic out of the routing and the queue write without adding a cycle. An rdata grant brings beat 0 in the grant cycle and beat 1 in the cycle after it. Because neither the slice nor the core of an rdata match can be matched again in the next cycle, the two beats of a response enter the core's queue in consecutive cycles with nothing between them, and every queue receives at most one beat per cycle.

A slice may answer a grant with valid low when it has withdrawn the item. The ingress then returns the space it had reserved, one cycle after the grant, and for rdata it expects no second beat.

Output queues
-------------

Each core has one queue per return channel. The head of the queue drives the core's valid and payload, and an empty queue passes an arriving entry straight through. Space is reserved at match time with a credit counter per queue, which starts at the queue depth, drops by the message size at each match, rises by one for each entry the core takes and rises by the message size for a withdrawn grant. A match needs a credit count of at least the message size. The counter is registered, and its next value is formed with and without the match's reservation so that the match only selects between them. An entry taken by the core is seen by the matcher one cycle later, and the depths below are the smallest that keep a port at one beat or message per cycle.

.. list-table::
   :header-rows: 1

   * - channel
     - depth
     - message size
     - entry
   * - rdata
     - 4 beats
     - 2
     - ``slc_rdata_t`` with the slice and a last-beat flag
   * - rsp
     - 3
     - 1
     - ``slc_rsp_t`` with the slice
   * - snp
     - 3
     - 1
     - ``core_snp_t``

Beat 1 of a response is presented in the cycle after the core takes beat 0, and no other beat comes between them. A core that holds ready low only fills its own queues.

Delivery
--------

When a core takes the last beat of a data response or a dataless response, the port registers the slice and tracker of that message, and ``slc_deliver_o[s][t]`` is set for one cycle in the following cycle. Several bits can be set in one cycle, at most two per core (one from rdata and one from rsp). Snoops are not reported.

Latency
-------

.. list-table::
   :header-rows: 1

   * - path
     - cycles
     - counted from
     - to
   * - request, queue empty, credit available, no contention
     - 2
     - transfer at the core port (cycle 0)
     - ``slc_req_valid_o`` (cycle 2), so the slice allocates in cycle 3
   * - request, queue not empty
     - 1 per request ahead of it
     -
     -
   * - write data or snoop response
     - 2
     - transfer at the core port
     - ``slc_wdata_valid_o`` or ``slc_snprsp_valid_o``
   * - return, no contention and room in the queue
     - 2
     - offer seen in cycle N (match, registered at its end)
     - ``slc_*_grant_o`` and the slice's message in cycle N+1 (registered at the input), ``core_*_valid_o`` in cycle N+2
   * - delivery report
     - 1
     - core takes the last beat
     - ``slc_deliver_o``

In the hit path of the Architecture overview, the ingress has cycles 1 and 2 for a request and cycles 13 and 14 from the offer to the port register. This design keeps to those cycles.

Initialization and reset
------------------------

Until ``init_done_i`` is set, the ready outputs of req, wdata and snprsp are low, no match is made (until the cycle after it is set), and the valid outputs of rsp, rdata and snp therefore stay low. Requests can be accepted in the first cycle in which ``init_done_i`` is set. Every queue, counter, pointer and register that carries control state is reset by ``rst_ni``. The credit counters restart at zero, so the slices must return their credits again after a reset.

Hold and idle
-------------

While ``hold_i`` is set, ``core_req_ready_o`` is low at every port and no request enters a queue. Requests already queued are sent on against credits as usual. Write data and snoop data, snoop responses and the return channels are not held, so a WriteBack accepted before the hold still receives its data and the walkers' snoops are answered.

``idle_o`` is set in the cycle after one in which every port has its read queues, eviction queue, WriteBack records, WriteBack data buffer, snoop data buffer and snoop response register empty, and no crossbar register holds a request, a write data beat or a snoop response for a slice. The output queues toward the cores are not part of it, because their messages carry nothing toward a slice. Because the report is registered, the full quiesce samples it together with the slice reports, which are registered in the same way.

Assertions
----------

Every module checks its own handshakes and invariants with the macros of ``sol_assert.svh``.

.. list-table::
   :header-rows: 1

   * - module
     - checks
   * - ``sol_ingress_port``
     - core valid and payload held until ready, nothing accepted before initialization or while held, open requests per slice within the limit and never taken below zero, no request accepted at the limit, at most two unsent WriteBacks and each of them in the eviction queue, reads taken only while reads may be sent and evictions only with a credit, one eviction head, WriteBack data only with a record and in beat order, held beats within the buffer, equal to the buffered beats of unsent WriteBacks and zero when no WriteBack is unsent, a WriteBack beat refused only while the buffer holds a beat that can leave, rdata beats back to back with the same transaction id
   * - ``sol_ingress_outq``
     - credits plus entries plus reserved entries equal the depth, no reservation without room, no push into a full queue, output held until taken, nothing valid before initialization
   * - ``sol_ingress_reqxbar``
     - general counter at most 48 and eviction counter at most 12, no credit beyond either limit, no request without credit, a read only with a general credit, an eviction on an eviction credit whenever the counter has one, one grant per slice and channel, each winner comes from its own port
   * - ``sol_ingress_match``
     - one match per slice and per core, matches only where requested, a core is matched to the slice it granted
   * - ``sol_ingress_retxbar``
     - no grant without an offer or before initialization, no message without a grant, second rdata beat present, one source per core and cycle, no slice or core matched for rdata in consecutive cycles
   * - ``sol_ingress``
     - a delivery only for a tracker that has handed over its response, one response in flight per tracker

The proof ``ingress_port`` of ``make formal`` (harness ``fv_ingress_port``) takes one port with free inputs and slices that take only what is offered. It counts the WriteBacks and WriteBack beats that enter and leave the port and proves, with no depth bound, that the held count equals the buffered beats of unsent WriteBacks and is zero when none is unsent, that the buffer holds exactly the beats accepted and not sent, that no beat leaves before the cycle after its request, and that a WriteBack beat is refused only while the buffer holds a beat that can leave. ``make unit-formal`` runs the same properties as concurrent assertions under random stimulus.

Unit testbench
--------------

The testbench in ``dv/unit/ingress`` connects the ingress to sixteen core models and eight slice models. The core models send random requests, WriteBack data and snoop answers (dirty ones with data) and put random backpressure on rsp, rdata and snp. The slice models return credits of both kinds at random, take requests and write data, answer them after random delays (or at once with a dataless response in the sink mode of the throughput and fairness tests, because a port keeps at most 16 requests per slice open, with the credit returned at the delivery), send random snoops, raise offers at random and occasionally withdraw a granted item. A monitor compares everything that reaches a slice or a core with what was sent: the reads and the evictions of every core to every slice, each in order, WriteBack data after its request and in order, snoop responses and snoop data, every returned message with its payload, and every delivery report one cycle after the core took the message. It computes the slice hash with its own implementation of the address mapping rule. The slice models keep the two kinds of credit apart and flag a request that arrives without an unused credit of the kind it names, and a read that names an eviction credit. A fairness monitor counts, for the read heads and the eviction head of every port, the consecutive cycles in which a head qualifies and is not sent, and fails when a count exceeds the bound of 31 given under Requests.

It is built and run from the repository root with::

   verilator --binary --timing --assert --output-split-cfuncs 3000 -CFLAGS -O0 \
     -f dv/unit/ingress/tb_ingress.f --top-module tb_ingress -Mdir build/ingress/obj -o tb_ingress
   build/ingress/obj/tb_ingress +seed=1

The C++ is compiled without optimization because the flattened crossbar makes large functions that take several minutes to optimize, while the run itself takes under a minute.

It prints one line per test with the measured figures, then ``N passed, M failed``, and exits with a non-zero status when a test fails.

.. list-table::
   :header-rows: 1

   * - test
     - what is checked
   * - initialization
     - no port is ready and nothing is valid before ``init_done_i``, requests are accepted in its first cycle
   * - random traffic, 8, 4 and 2 slices
     - everything above under random load, with each request sent to its home slice under the slice count
   * - random traffic with withdrawn grants
     - reservations are returned when a slice withdraws an item
   * - unloaded latency
     - request at the slice two cycles after acceptance, read data at the port two cycles after the offer
   * - uncredited WriteBack
     - slice 3 has given every credit to open requests (reads of cores 1 to 11 for the general credits, then two Evicts each of cores 12 to 15 for the eviction credits) and waits on dirty snoop data from core 0, which first sends WriteBacks to slices 3 and 5 with their data and presents a third WriteBack before it answers the snoop. The snoop data must reach slice 3 while neither WriteBack moves, the port must hold both with four held beats and refuse the third, and all three must go once the credits return.
   * - WriteBack sent in the cycle of an arriving beat
     - slice 3 starts from reset without credits, and core 0 holds the data of one or two WriteBacks to it. The release of the data is swept over 13 offsets against the release of the credits, so that the first WriteBack is sent in the cycle in which a beat of an unsent WriteBack arrives behind 0, 1, 2 and 3 held beats (beat 0 of the sent WriteBack, its beat 1, and beats 0 and 1 of the second). Every held count must be met, and every beat must reach slice 3 in the drain after each offset.
   * - stalled core
     - every slice streams read data to every core, and the lowest per-slice throughput to the other cores is measured with core 0 holding ready low
   * - port rate
     - all eight slices stream read data and responses to one core
   * - request throughput
     - sixteen cores send a request every cycle to random slices that answer each request at once with a dataless response, and the mean number of requests per cycle and slice is measured
   * - request fairness
     - sixteen cores send a request every cycle, a quarter of them Evicts, all to slice 2, which answers each request at once, and the longest wait of a qualifying head is measured
   * - hold
     - random traffic, then ``hold_i`` set for a drain under traffic. No core port is ready while it is set, ``idle_o`` is reached, and when it has been set for four cycles nothing accepted from a core is still on its way to a slice. Traffic resumes after the release.
   * - reset in traffic
     - reset under random traffic, then initialization and traffic again

Measured with seed 1:

.. list-table::
   :header-rows: 1

   * - measurement
     - bound
     - result
   * - read data to other cores, core 0 stalled, lowest slice
     - 0.9 beats per cycle
     - 1.000
   * - read data, every core ready, lowest slice
     - 0.9 beats per cycle
     - 1.000
   * - one port fed by every slice
     - 0.99 beats and 0.99 responses per cycle
     - 1.000 and 1.000
   * - requests at saturation, mean over the slices
     - 0.9 per cycle
     - 0.943 (lowest slice 0.924)
   * - longest wait of a qualifying head, every core sending to one slice
     - 31 cycles
     - 31 (every core 125 of the 2,000 requests)

Since the limit of open requests, the sink slices answer every request. The request rate at saturation depends on the random draws that the tests before it leave, so it moves when a test is added ahead of it. It is 0.943 with seed 1 and 0.918 with seed 2 (lowest slice 0.902), close to its bound, in ``make unit-ingress``. The request bound is the crossbar load of the hit throughput target (0.45 lines per cycle per slice, one Evict per line read). The read data bound is the return crossbar load of the same target.
