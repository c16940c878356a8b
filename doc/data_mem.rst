Data array and memory interface
===============================

Each slice keeps its line data in ``sol_data`` and reaches memory through ``sol_mem``. The data array holds two 256-bit beats per line in four single-port sub-banks, protected by SECDED per 64-bit word. The memory interface is the slice's AXI4 master. It fetches fills for the trackers and writes dirty lines out of a writeback buffer, keeping each write in a write table until its response so that no fill or second write of the line can overtake it.

Data array
----------

Organization
~~~~~~~~~~~~

The bank of a line is set[1:0], so each of the four sub-banks holds the lines of one quarter of the sets. A sub-bank is one ``sol_ram_1p`` of ``DATA_ROW_W`` (288) bits by ``LLC_SETS / 4 * 16 * 2`` rows (32,768 at full size, 128 in the reduced build), so it is tiled by the wrapper into 128 rows of one ``fakeram7_256x256`` and one ``fakeram7_256x32`` at full size.

The sub-banks use the wrapper's distribution stage (parameter ``DISTRIBUTE``), because one register cannot drive the address, enable and data pins of 256 macros within a cycle. The macro rows are split into groups of eight rows (16 macros at full size). Each group has its own request, write enable, address and write data registers, which are placed with its macros and are the only drivers of their pins, and its own read register. A request reaches the macros one cycle after the wrapper pins. The group read register takes the row of its group in the cycle after the macro read, and the group is selected behind that register in the cycle in which ``sol_data`` decodes the beat.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - instance of sub-bank b
     - ``u_data.gen_bank[b].u_ram``
   * - row address
     - {set[LLC_SET_BITS-1:2], way, beat}
   * - word k of the beat
     - bits [k*72 +: 72], data in the low 64 bits and check bits above
   * - code
     - SECDED (72,64) Hsiao code of ``sol_data_ecc_enc`` and ``sol_data_ecc_dec``
   * - poison
     - the word's check bits XORed with the mark syndrome 8'h7f

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - use
   * - ``rd_valid_i``, ``rd_i``
     - in
     - ``data_rd_t``
     - read of both beats of (set, way) for destination ``dest``, ``dest_id``, one-cycle pulse
   * - ``rd_free_o``
     - out
     - ``DATA_QUEUE_W`` + 1 bits
     - free entries of the read queue at the start of the cycle
   * - ``rsp_next_valid_o``, ``rsp_next_o``
     - out
     - ``data_rd_t``
     - beat 0 of this read is on ``rsp_o`` in the next cycle
   * - ``rsp_valid_o``, ``rsp_o``
     - out
     - ``data_rd_rsp_t``
     - one corrected beat with its poison bits, one-cycle pulse
   * - ``wb_pend_o``
     - out
     - one bit per writeback entry
     - a read into that entry was requested and its beat 1 has not been on ``rsp_o`` yet
   * - ``wr_valid_i[b]``, ``wr_i[b]``, ``wr_ready_o[b]``
     - in, in, out
     - ``data_wr_t``, one port per sub-bank
     - write of one beat of sub-bank b with its poison bits, valid/ready
   * - ``wr_wait_o``
     - out
     - one bit per sub-bank
     - the write of that sub-bank's port has been refused for more than four cycles
   * - ``err_o``
     - out
     - ``err_rec_t``
     - ``ERR_DATA_CE`` and ``ERR_DATA_UE`` records

Reads
~~~~~

``rsp_o`` carries one beat a cycle and the two beats of a read go back to back, so at most one read starts every two cycles. A read starts in the cycle it is requested when no read started in the cycle before, no read waits in the queue and no write to its sub-bank is accepted in that cycle. A read that cannot start is placed at the tail of an eight-entry queue (``DATA_QUEUE``). In each cycle in which no read started in the cycle before, the oldest queued read starts unless a write to its sub-bank is accepted in that cycle, and a new read starts only when no queued read does. Reads of different lines have no order between them, so a new read can pass a queued read that waits for a write. A younger queued read never needs to pass the oldest, because writes are refused on the oldest read's sub-bank once it has waited a cycle (see the writes below), so a write can hold it back only in its first cycle at the head, when it is the only queued read. The requester must never send a read while the queue is full, counting the reads it still has on the way (the tag pipeline's issue rule does this with ``rd_free_o``).

A read that starts in cycle k owns the pins of its sub-bank in k+1 and k+2, one beat each. On an unloaded array k is the cycle of the request, and the beats are on ``rsp_o`` four and five cycles after it. A read that meets a read started in the cycle before, or a write accepted on its sub-bank, starts one or two cycles later, so a hit measured behind a fill, writeback or scrub write can take one or two cycles more than the unloaded hit.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - k
     - read starts (``rd_valid_i`` in the same cycle, or the queue)
   * - k+1
     - beat 0 row on the sub-bank wrapper pins
   * - k+2
     - beat 0 on the macro pins, beat 1 on the wrapper pins
   * - k+3
     - beat 0 captured by the group read register, beat 1 on the macro pins, ``rsp_next_valid_o`` for beat 0
   * - k+4
     - beat 0 corrected from that register and presented on ``rsp_o``
   * - k+5
     - beat 1 on ``rsp_o``, error record of beat 0 on ``err_o``
   * - k+6
     - error record of beat 1 on ``err_o``

The destination fields are returned unchanged with each beat. ``rsp_next_valid_o`` lets the tracker raise a data response one cycle before its beat 0 reaches the line buffer, whenever the read starts. ``wb_pend_o`` is registered. It rises in the cycle after a read with ``DEST_WB`` is requested and falls in the cycle after its beat 1, and the writeback buffer keeps the entry until then.

Writes
~~~~~~

Each sub-bank has its own write port, so up to four beats can be written in one cycle. Port b (``wr_valid_i[b]``, ``wr_i[b]``, ``wr_ready_o[b]``) carries only writes whose set has set[1:0] equal to b, and an assertion checks this. A write carries one beat. It is accepted in a cycle in which its valid and ready are both high, encoded and registered, put on the wrapper pins in the next cycle and written into the macro one cycle later. Reads and writes pass the distribution stage in the same order. Writes come before reads that have not started, and ``wr_ready_o[b]`` is low only in these cases:

* in reset and in the first cycle after it,
* when the read that started in the cycle before owns sub-bank b in the next cycle (its beat 1),
* when the oldest queued read waited in the cycle before and its sub-bank is b, which bounds how long writes can hold a read back,
* when a queued read names the set and way of ``wr_i[b]``, so that the write cannot change the data of a read requested before it.

``wr_ready_o[b]`` is formed from registers and from the set and way of ``wr_i[b]``, never from ``rd_valid_i``, from a valid input or from another port. A read requested late in the cycle therefore does not reach the write handshakes of the tracker and the slots, and a port refused for a queued read of its line does not hold back the other ports. The writer must hold ``wr_valid_i[b]`` and ``wr_i[b]`` until the write is accepted.

A read requested in or after the cycle in which a write of the same beat is accepted returns the written data. A read requested earlier returns the old data. The slice never requests a read and accepts a write of the same line in one cycle, because the line of a pending write is locked before the reading operation's decision, and an assertion checks it on every port.

``wr_wait_o[b]`` is registered. It is high from the cycle after the fifth consecutive refusal of the write on port b up to and including the cycle in which that write is accepted. A refusal for a queued read of the same line does not count, because holding back new reads does not help it. The tag pipeline then issues no read-capable operation to sub-bank b, and the write is accepted once the reads to that sub-bank already queued or started have left its pins. Any number of bits can be set at once.

Errors and poison
~~~~~~~~~~~~~~~~~

Every word of the beat in the wrapper register is decoded in the cycle it is presented.

.. list-table::
   :header-rows: 1

   * - stored word
     - word on ``rsp_o``
     - error record
     - stored word afterwards
   * - correct
     - data
     - none
     - unchanged
   * - single-bit error
     - corrected data
     - ``ERR_DATA_CE``
     - rewritten corrected
   * - double-bit error
     - poison bit set
     - ``ERR_DATA_UE``
     - rewritten with the poison mark
   * - poison mark
     - poison bit set
     - none
     - unchanged
   * - poison mark and a single-bit error
     - poison bit set
     - ``ERR_DATA_UE``
     - rewritten with the poison mark

An error record is registered and follows its beat by one cycle. It holds the kind, set, way and syndrome of one word: an uncorrectable word before a correctable one, and the lowest word first. Further errors in the same beat are corrected or poisoned in the response but not recorded. The line, core and unused fields are zero.

The mark is the syndrome 8'h7f, which has odd weight and is not a column of the code. Every double-bit error has an even syndrome and every single-bit error the syndrome of one column, so neither reaches the mark, and every double-bit error is recorded as ``ERR_DATA_UE``. A poisoned word with one flipped bit has an even syndrome other than zero and is therefore an uncorrectable word, which stays poisoned and is recorded. A poisoned word with two flipped bits has the syndrome of a triple error and is outside what the code detects. In 1,326 of its 2,556 patterns it decodes as a corrected word without poison.

Scrub
~~~~~

A beat with a single- or double-bit error is rewritten through a two-entry scrub queue. The entry is taken in the response cycle and holds set, way, beat, the corrected data and the poison bits, which mark the uncorrectable words and the words that were already poisoned. An entry is written when its sub-bank's pins are free in the next cycle, that is when no read starts on that sub-bank in the same cycle, the read started in the cycle before does not own them for its beat 1, and no write was accepted on the sub-bank's port in the same cycle. Reads and writes of the port therefore come first.

A port write of the same beat supersedes a correction. An entry is dropped when such a write is accepted, and a read whose pin cycle came before the write lands does not enqueue at all. An entry is taken only when a slot is free at the start of the response cycle, so an entry leaving in that cycle makes no room. When both slots are taken the correction is dropped and the error stays stored, so the next read of the beat finds and records it again.

Memory interface
----------------

The AXI4 usage (IDs, burst, cache and user fields, ordering) is given in the interface specification, section "Memory interface". ``sol_mem`` holds RREADY, BREADY and ``ar_ready_o`` low in reset and in the first cycle after it, and RREADY and BREADY high from then on. Its AXI outputs come from registers.

Fills
~~~~~

A fill request (``ar_valid_i``, ``ar_i``) is accepted when the two-entry AR queue has room. ``ar_ready_o`` depends on the queue's count register only, so ``m_axi_arready_i`` never reaches the trackers. The queue's head moves into the AR register when that register is empty or is handed over in the same cycle, and its line is not in ``lines_o`` and not being allocated a writeback entry in the same cycle. A head that conflicts waits until the line has left, and the requests behind it wait too. Accepted requests go out on AR in the order of acceptance, from the cycle after acceptance at the earliest, with ARID equal to the tracker index.

Each R beat appears on ``fill_o`` in the cycle it arrives, with the tracker taken from RID. It is registered in ``sol_tracker``, which decodes the line buffer row before the register, so the fill path adds no register stage of its own to a miss. The beat index comes from the beat's place in its burst, counted per ID, so bursts of different IDs may interleave. A beat with RRESP SLVERR or DECERR has ``err`` set and every poison bit set. Otherwise its poison bits are RUSER. The first failing beat of a burst is logged as ``ERR_AXI_READ`` with the line of the request, which is kept per tracker for that purpose.

Writeback buffer
~~~~~~~~~~~~~~~~

The buffer holds ``WB_ENTRIES`` (16) lines in flops. ``wb_free_o`` is a registered count of free entries. ``wb_alloc_valid_i`` allocates the lowest free entry, whose index is on ``wb_alloc_id_o`` in the same cycle. The index depends only on registers.

.. list-table::
   :header-rows: 1

   * - entry field
     - set at
     - meaning
   * - valid, line, auto release
     - allocation
     - the entry and its line are listed on ``lines_o``
   * - beat present (per beat)
     - array beat (``DEST_WB``), tracker beat (``wbdata_*``), line buffer beat (``lbuf_wbdata_*``) or slot beat (``slot_wbdata_*``)
     - both beats are needed before the write
   * - from tracker (per beat)
     - tracker, line buffer or slot beat
     - a later array beat of that beat is ignored
   * - released
     - ``wb_release_*`` or ``slot_release_*`` with ``drop`` clear
     - the write may go out
   * - older lines
     - allocation
     - entries of the same line allocated earlier and still present
   * - sent
     - address issue
     - the entry is in the W order queue

A tracker beat and an array beat of the same beat in the same cycle also leave the tracker's data. A release with ``drop`` set frees the entry without a write. An array read into an entry can wait in the data array's queue, so its beats may come after the tracker's snoops have completed and after its release. While ``wb_pend_i`` is set for an entry, the entry is not ready for a write and is not freed, and a release with ``drop`` that arrives then frees it in the cycle after ``wb_pend_i`` falls. A late array beat can therefore never land in a freed or reused entry.

Writes and the write table
~~~~~~~~~~~~~~~~~~~~~~~~~~

An entry is ready when both beats are present, auto release is set or the entry was released, it is not yet sent, and no older entry of the same line is present. Each cycle a round-robin arbiter picks one ready entry, other than the one already staged, into a pick stage that holds the entry and its line. The staged entry issues in a later cycle when it is still ready, its line is in no write table entry, a table entry is free and the AW register is free or handed over. It then takes the lowest free table entry as AWID, loads AW with AWUSER set when any of its eight words is poisoned, and joins the W order queue. The arbiter loads the stage in the cycle in which it is empty or its entry leaves, so writes can issue in consecutive cycles. A staged entry whose line is in the table, or which is no longer ready, leaves the stage and is picked again later, so a second write to a line waits for the first one's B without blocking other lines. The stage keeps the arbiter, the line multiplexer and the table compare in separate cycles, and it adds one cycle from ready to AW.

W beats leave in AW order from a 16-entry queue of buffer indices. They do not wait for the AW handshake. Beat 1 has WLAST, WSTRB is all ones and WUSER holds the beat's poison bits. The buffer entry is freed when its beat 1 is loaded into the W register.

The write table has ``WRITE_TABLE`` (48) entries of line and valid. A B response is registered and frees its entry in the next cycle. A response with SLVERR or DECERR is logged as ``ERR_AXI_WRITE`` with the line from the table. The data of that write is lost.

Lines in flight
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``lines_o`` index
     - content
     - valid
   * - 0 to 15
     - writeback buffer entry
     - from the cycle after allocation until the cycle of release with drop or of beat 1 loaded into W
   * - 16 to 63
     - write table entry
     - from the cycle after address issue until the cycle after the B response

Every line is listed from the cycle after its allocation until the cycle after its B response without a gap, because a table entry is filled when its write issues and the buffer entry is freed only later.

Error log
~~~~~~~~~

``err_o`` carries one registered record a cycle. A read error and a write error waiting in the same cycle are reported one after the other, alternating between the kinds. Each kind holds one waiting record, and a further error of that kind that arrives while its record waits is not logged.

Throughput
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - resource
     - load at 0.4 dirty victims a cycle
     - capacity
   * - W channel
     - 0.8 beats a cycle
     - 1 beat a cycle
   * - AW channel and address issue
     - 0.4 a cycle
     - 1 a cycle
   * - writeback buffer
     - about 10 cycles per line (array beats 4 and 5 cycles after allocation, pick, issue, two W beats), 4 entries
     - 16 entries
   * - write table
     - address issue to B response plus one cycle, 0.4 x 100 = 40 entries at a write latency of 100 cycles
     - 48 entries, enough up to a latency of 120 cycles
   * - fills at 0.4 lines a cycle
     - 0.4 AR and 0.8 R beats a cycle
     - 1 AR and 1 R beat a cycle
   * - data array reads
     - 0.45 lines a cycle for hits
     - 0.5 lines a cycle, one read every two cycles

Unit tests
----------

Two self-checking Verilator testbenches are kept in ``dv/unit/mem``. Both print a line per check group and end with ``N passed, M failed``.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - what is checked
   * - ``tb_sol_mem``
     - full size
     - AXI slave model with random ready, random latency, out-of-order B, interleaved R and SLVERR or DECERR on either beat, against random fills, allocations, array and tracker beats in either order, slot beats and releases on their own port, line buffer beats on theirs, releases and drops on a pool of 20 lines, and a phase with a tracker beat in most cycles while slots and line buffer beats arrive beside them. It checks every AXI field, the W data and poison against the allocation order of each line, fill beats, victim-before-fill and one write per line at the slave, ``lines_o`` every cycle, error records, drain, a reset in mid-traffic with a request in the first cycle after it, and a streaming phase of 0.4 victims a cycle at a fixed write latency of 100 cycles.
   * - ``tb_sol_data``
     - reduced (``SOL_LLC_SET_BITS`` = 4)
     - random reads in any cycle while the queue has room and held writes with poison on 48 beats, one writer per port, single- and double-bit errors injected through the backdoor and judged against the stored code in the cycle in which each read is on the macro pins. A reference scheduler written from the read and write rules above predicts the start of every read and the ready of every port. It checks response timing and destination, ``rsp_next_valid_o``, ``rd_free_o``, ``wb_pend_o``, data, poison, error records, ``wr_ready_o``, ``wr_wait_o``, that every macro write is a port write or a scrub of a beat read with an error, that repeated sweeps leave no error stored, that other ports take writes while one waits for a queued read of its line, the wait on sub-banks 1 and 2, and a reset in mid-traffic with a read and writes on two ports presented in the first cycle after it, where the read is served and the writes are accepted one cycle later. A streaming phase offers about 0.4 write beats per port and 0.4 reads per cycle and prints the waits.

With the distribution stage, ``tb_sol_mem`` passed on seeds 1 and 2 and ``tb_sol_data`` on seeds 1 and 6. In the streaming phase ``tb_sol_mem`` measured 1,600 writes in 4,000 cycles (0.40 a cycle) with no allocation held back, at most 42 table entries and 3 buffer entries in use. Both units elaborate in Yosys at full and reduced size with no latch and a clean ``check``. With the read queue, ``tb_sol_data`` passed on seeds 1 and 6, with 7,920 and 7,903 reads started, the queue full at times, no queued read passing an older one and about 5,000 writes held for a queued read of their line. ``tb_sol_mem`` passed on seeds 1 and 2 with the wait for queued array beats added, but it holds ``wb_pend_i`` low, so that wait is exercised only above the unit. Synthesis and timing of the two units have not been run, so the start decision behind the write ready has not been timed. With a write port per sub-bank, ``tb_sol_data`` passed on seeds 1 and 6 (``make unit-data``). In its streaming phase the array took 1.56 and 1.60 write beats per cycle, a write was presented for 1.39 and 1.34 cycles on average, and 0.41 and 0.39 reads per cycle were requested with 1.3 and 1.1 reads queued on average. About 10,500 writes per seed were taken on one port while another waited for a queued read of its line. The pool of 24 lines makes waits for a queued read of the same line far more frequent than in a stream, so these waits are an upper bound for that load.
