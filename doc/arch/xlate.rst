mft_xlate
---------

The translation engine owns the mapping table. It takes one request per cycle from six
clients, applies every request on one entry in the order it accepted them, and reports each
applied change once on the result stream. A request that finds its beat neither in the cache nor
in the beat buffer reads the 256-bit beat (eight entries) from DRAM, and later requests to that
beat wait on the same read.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_xreq_valid``, ``o_xreq_ready``, ``i_xreq``
     - in, out, in
     - ``xlate_req_t`` [``NUM_XC``]
     - Requests, one port per ``xlate_client_e``
   * - ``o_xrsp_valid``, ``o_xrsp``
     - out
     - ``xlate_rsp_t`` [``NUM_XC``]
     - Responses, valid only
   * - ``o_result_valid``, ``i_result_ready``, ``o_result``
     - out, in, out
     - ``xlate_result_t``
     - Applied changes in application order
   * - ``o_mem_rd_req_*``, ``i_mem_rd_rsp_*``
     -
     - ``mem_rd_req_t``, ``mem_rd_rsp_t``
     - Beat reads, client ``MC_XLATE`` of ``mft_axi``. The tag is the beat buffer slot.
   * - ``o_mem_wr_req_*``, ``i_mem_wr_rsp_*``
     -
     - ``mem_wr_req_t``, ``mem_wr_rsp_t``
     - Beat writes with byte strobes, tagged by slot
   * - ``o_log_valid``, ``i_log_ready``, ``o_log``
     - out, in, out
     - ``log_entry_t``
     - Error log, source ``SRC_XLATE``
   * - ``o_idle``
     - out
     - 1
     - No request, slot or result in the engine. Status only.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``MAP_CACHE``
     - 1
     - Build the 64K-entry cache
   * - ``MISSES``
     - 48
     - Miss entries (beats read and not yet replayed)
   * - ``HOLD_BEATS``
     - 64
     - Beat buffer slots beyond the miss entries
   * - ``POOL``
     - 128
     - Requests waiting on a beat
   * - ``CACHE_SETS``
     - 2048
     - Sets of four 8-entry lines
   * - ``SEGMENT_BEATS``
     - 128
     - Beats per table segment (1,024 LBAs, one table page)

The entry of LBA l is the 32-bit word at ``REGION_BASE + 4096 TABLE_PAGE + 4 l``. The walk
request (``XOP_WALK``) names a segment in its ``lba`` field. Segment s covers LBAs ``1024 s`` to
``1024 s + 1023``.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Request and outcome
     - ``old_entry``
     - ``success``
     - Result record
     - Response time
   * - LOOKUP
     - entry
     - 1
     - none
     - when applied
   * - LOOKUP of ``XC_REBUILD``
     - entry
     - 1
     - walk record, entry to entry
     - when applied
   * - UPDATE
     - entry before
     - 1
     - old, new
     - when the record is taken
   * - CAS, entry equals ``expected``
     - entry before
     - 1
     - old, new
     - when the record is taken
   * - CAS, entry differs
     - entry
     - 0
     - none
     - when applied
   * - LOOKUP after SLVERR
     - POISON
     - 1
     - POISON to POISON, poisoned
     - when applied
   * - UPDATE after SLVERR
     - POISON
     - 1
     - POISON to new, poisoned
     - when the record is taken
   * - CAS after SLVERR
     - POISON
     - 0
     - POISON to POISON, poisoned
     - when applied
   * - LOOKUP or CAS, after DECERR or another failed read
     - POISON
     - 0
     - none, nothing written
     - when applied
   * - UPDATE, after DECERR or another failed read
     - POISON
     - 1
     - POISON to new, poisoned
     - when the record is taken
   * - LOOKUP of ``XC_REBUILD``, after DECERR or another failed read
     - POISON
     - 0
     - walk record, POISON to POISON, nothing written
     - when applied
   * - WALK
     - 0
     - 1
     - none
     - when every owed table write has its response

``poisoned`` in a response is set exactly when ``old_entry`` is POISON. A LOOKUP with ``success``
0 therefore marks an AXI error, which the host path reports as INTERNAL_ERROR. An UPDATE always
succeeds. A record's ``old_entry`` is POISON, and ``poisoned`` is set, when a failed read hid the
value that the change replaced, so the block manager recounts the valid counts. Records of one entry leave in acceptance order, and records of different entries in
application order.

A LOOKUP of client ``XC_REBUILD`` belongs to the valid-count recount, which needs one record for
every LBA it walks, so it leaves a walk record in every outcome. Old and new entry are both the
entry it found, or POISON after any read error, and ``poisoned`` is set only when an SLVERR
poisoned the entry, as for any LOOKUP. Apart from that poisoning, a walk record is no change.
Every walk record has ``walk`` set. An UPDATE of ``XC_REBUILD`` whose new entry equals the old one
(a replayed delta already in the loaded table, or a deallocate of an UNMAPPED LBA) also names one
entry twice, but it is an ordinary record with ``walk`` low.
After DECERR the record lets the recount end, and the entry that the read could not reach is
left out of the counts.

Pipeline
~~~~~~~~

The engine has four stages, and no request owns a state machine.

1. The input arbiter grants one client per cycle round-robin and pushes the request into a
   two-entry FIFO. Acceptance into this FIFO is the arrival order.
2. The front stage takes, in this priority, a cache fill, an item put aside by a fill, a walk
   probe or the next request. It compares the beat with every slot of the beat buffer and, with
   the cache, reads the set's tags and four lines. The compare result is kept exact while the
   item waits, because every slot that is freed or assigned in the same cycle is laid over it.
3. The decision stage picks one action per cycle: replay the next request waiting on a returned
   beat, handle a retire, or act on the front item. A miss or an attach can go alongside a
   replay. Freeing a clean slot, queueing its fill and dropping a stale retire also go
   alongside, unless the front item names that slot.
4. The execute stage reads the beat from the buffer, applies the request with the
   ``mft_xlate_apply`` datapath, writes the beat back, pushes the result record, the response,
   the log entry and the DRAM write. It waits when the result, log or write FIFO is full, when a
   returning beat holds the buffer's write port, or when a response would meet a take-time
   response to the same client.

A beat written by the execute stage in the cycle that the decision stage reads it is forwarded
into the execute stage, so back-to-back requests on one beat see each other's change.

With the cache, a clean slot is freed only when its fill passes the decision stage. A miss, or a
walk probe that finds a dirty line, needs a free slot, and while it waits in the decision stage
no fill can enter. If every slot then holds a queued fill, neither can move. Therefore, when the
front item needs a free slot, none is free and a fill is queued, the fill takes the decision
register and the item is put aside in a one-entry register of the front stage. The item goes
back in once no fill is queued, ahead of any probe or request, and its beat is compared with the
slots and its cache set is read again on the way. Requests thus pass the decision stage in
acceptance order, and the last probe of a walk still comes last. Because the item goes
back in before anything but a fill, the register is empty whenever another item could need it.

Sub-modules
~~~~~~~~~~~

``mft_xlate`` holds the table location register, the cache and the wiring of five sub-modules.
Types and encodings shared between them (the request item, the stage kinds and actions, the strobe
and pseudo-LRU functions) are in ``mft_xlate_pkg``.

``mft_xlate_front`` is the intake. It holds the round-robin arbiter and the input FIFO, the
front mux, the register of an item put aside by a fill, and the decision stage input register
with its match vector, which it keeps exact across the slot table events of each cycle.

``mft_xlate_decide`` is the decision stage. It chooses the action of the front item and of the
retire candidate, selects between replay, retire and front, and raises the slot table events
(free, assign). It owns the pool RAM, the read request FIFO, the fill queue and the read
address of the beat buffer.

``mft_xlate_slots`` manages the miss entries and the beat buffer. It holds the slot table, the
pool links, the free slot, pool and retire candidates, the count of outstanding reads, the beat
buffer RAM with its write port shared between returned beats and the execute stage, and the
replay FIFO.
The free slot and pool candidates are registered and searched in the registered tables, with a
second search that leaves out the current candidate for the cycle in which it is taken. An entry
freed in one cycle can therefore be a candidate two cycles later, not one.

``mft_xlate_exec`` is the execute stage. It loads the stage register, applies the request with
``mft_xlate_apply``, decides when the stage fires, and issues the beat writes of the write-hold
and write-back buffers, the error log entries and the cache update.

``mft_xlate_result`` holds the result FIFO, drives the responses of all three kinds, runs the
walk and its probes, and counts the writes owed per epoch.

Actions on the front item:

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
   * - A slot holds the beat and its queue is empty and the entry is known
     - apply from the slot
   * - A slot holds the beat, and its queue is not empty or the entry is unknown
     - attach to the slot's queue
   * - No slot, cache hit
     - apply to the cache line
   * - No slot, no hit
     - take a free slot and a miss entry, read the beat, attach
   * - Walk
     - start the probes (cache build) or go to the execute stage

Beat buffer
~~~~~~~~~~~

The beat buffer has ``MISSES + HOLD_BEATS`` slots (112 by default) in one 1R1W RAM of 256-bit
words. A slot's tag, state and queue pointers sit in flops, because the front stage compares all
tags at once. At most ``MISSES`` slots count as miss entries, from the read until the last
attached request is replayed. The other slots hold changed beats until their write response
returns, which is the write-hold buffer, and with the cache they also hold lines evicted dirty,
which is the write-back buffer.

.. list-table:: Slot state
   :header-rows: 1

   * - Field
     - Meaning
   * - valid, beat
     - The slot holds this beat
   * - reading
     - A read is outstanding
   * - queued, head, tail
     - Requests wait in the pool, linked from head to tail
   * - known
     - Entries whose value the slot holds (all after a good read)
   * - dirty
     - Entries changed since the last write was issued
   * - writing
     - A write is outstanding
   * - read and write responses
     - The last response of each kind, for replay and logging
   * - write retries
     - Failed writes in a row (0 to 3)
   * - retire pending
     - A write response or the end of a replay needs a decision
   * - fill pending
     - A fill of this slot waits in the fill queue

Requests that wait are kept in a pool of ``POOL`` entries (a 1R1W RAM) with a next pointer per
entry in flops, so attaching and replaying are each one access. A returned beat is written into
its slot and the slot joins the replay queue, and the decision stage replays its requests one per
cycle from the head.

A change to a slot with no write outstanding is written at once with the strobes of every
changed entry. A change to a slot being written only marks the entry dirty. When the write
response arrives the slot is retired: a dirty slot is written again, a slot with requests that
wait for an unknown entry reads the beat again, and any other slot is freed (without the cache)
or filled into the cache (with it). A replayed slot is written once after its last request, not
once per change. So at most one write of a beat is outstanding, and a beat is never read while
a write of it is outstanding, because a slot that is writing has no read and a beat has at most
one slot.

Read errors
~~~~~~~~~~~

A read answered SLVERR leaves every entry of its slot unknown. Each replayed request whose entry
is unknown is poisoned as in the table above, the entry becomes known with its new value, and an
error log entry LOG_POISON is made with the LBA. Later requests on the same entry see the
written value. The slot is then written with the strobes of the poisoned entries only, so the
other entries of the beat in DRAM are untouched. A request that arrives while the slot is held
and needs an unknown entry waits in the slot's queue and is replayed after the beat is read again
once the write has its response.

A read answered DECERR (or EXOKAY) fails every LOOKUP and CAS replayed from it, which write
nothing, and logs LOG_AXI_ERROR once with the beat address. An UPDATE replayed from it does not
need the old value, so it writes its new value as after SLVERR and its entry becomes known. No
LOG_POISON entry is made.

A write answered SLVERR or DECERR is logged as LOG_AXI_ERROR (information bit 2 set, bits 1:0 the
response) and retried. The changes it carried were already answered, so they must reach DRAM. At
the retire that follows the response every known entry of the slot is marked dirty and the slot
is written again, with the log entry riding on that write. The slot counts its failed writes in
a row, and a good write or a new beat clears the count. After the fourth failure the slot is
retired as after a good write, and the beat in DRAM is undefined for the entries it carried.

A retried write stays owed in the epoch of the failed write, because the walk must not answer
before the change is in DRAM. The failed response therefore discharges nothing. If the slot was
already dirty with a change of the other epoch, that change's debt is discharged at the retire,
since one write now carries both.

Cache
~~~~~

With ``MAP_CACHE`` set, 2,048 sets of four ways hold 8-entry lines. The tags of a set (valid, an
18-bit tag and an 8-bit dirty mask per way) and three pseudo-LRU bits form one 111-bit word of a
1R1W RAM, and each way's lines are one 256-bit 1R1W bank, so every write is a whole word and no
write mask is needed. A 2,048-bit register marks the sets written since reset, and a set never
written reads as empty.

The front stage reads the set, and the decision stage checks the tags. Because the set read
misses a write made by the execute stage in the same cycle, that write is laid over the read
data, and a front item waits one cycle while the execute stage holds a cache change to its set.

.. list-table:: Cache actions
   :header-rows: 1

   * - Action
     - Effect
   * - Hit
     - The request is applied to the line, the entry's dirty bit is set, pseudo-LRU points away
       from the way
   * - Fill
     - A slot that is clean, not writing and fully known after its replay or write is put into
       the first empty way or the pseudo-LRU way. A dirty victim moves into the same slot, which
       takes the victim's beat and writes it with its dirty strobes.
   * - Probe
     - A walk probe that finds a dirty line of its segment moves it into a free slot and writes
       it. The line is invalidated.

A beat is never in the cache and in a slot at once. Changes applied while a beat sits in a
slot are written through the slot, so only cache hits leave dirty lines.

Clean walk
~~~~~~~~~~

Writes owed are counted in two epochs. A change that makes a clean slot dirty, and every
eviction write, counts in the current epoch and is discharged by the write response that carries
it. The walk ends in the execute stage, where it flips the epoch, and it responds once the
count of the old epoch is zero. Without the cache this is the whole walk. With the cache, the walk
first sends one probe per cycle through the front stage for the 128 beats of its segment, and
the last probe ends it. So the response arrives when every table write issued before the walk
ended, write-hold and write-back beats included, has its response.

One walk runs at a time. A later walk waits at the head of the input FIFO while a walk runs or
sits in the decision stage, and the requests queued behind it wait with it. It must not wait in
the decision stage, because the probes of the running walk enter through the front stage and
would find it occupied.

Throughput
~~~~~~~~~~

A miss uses the decision stage twice (allocation and replay), and the allocation can go
alongside a replay. With a 150-cycle DRAM the 48 miss entries hold about 40 reads for one
translation every 4 cycles. The unit test measures 3.3 cycles per translation with every
lookup missing in both builds, and about 0.13 commits per cycle beside 0.17 lookups per cycle
on sparse LBAs (``make test-xlate``, ``make test-xlate_nocache``).

Checks
~~~~~~

The assertions of the sub-modules cover the handshakes of the outputs, one slot per beat, exact
match vectors, one outstanding write per beat, no read of a slot being written, the miss limit,
the pool and slot candidates, that a CAS changes its entry only when it held the expected value,
that a direct apply never passes a queued request, and that an item waits aside only behind a
fill. ``mft_xlate`` checks that every valid slot is held by a read, a queue, a write, a pending
retire or fill, or the execute stage, and that a queued fill is in the decision register in the
cycle after it meets an item there that waits for a free slot.

The order of one entry is checked in simulation by ``mft_xlate_result``. It tracks one entry at
a time, taken from a request accepted while no other request of the same 256-entry bucket (the
low LBA bits) is in flight, so no earlier request to the entry can still arrive. A request is in
flight until it is applied without a record, or until its record leaves. Requests to the tracked
entry are numbered at acceptance. Each must be applied in that order with its own client and
cookie, and each record must leave in that order. The check pauses if more than 64 requests to
the entry are in flight, and starts again with the next entry once they have drained.

The unit test also drives bursts of back-to-back LOOKUP, UPDATE and CAS requests from five
clients on one beat, half of them on one entry, with a quarter of the traffic on other beats of
the same cache set. The beat's miss entry is allocated, replayed, held for its write and freed
many times under this traffic, and read errors make it wait for a second read. The outcomes are
checked against the test's model of the table.

Table reads and writes answer SLVERR or DECERR at random. The test treats a beat as undefined
only after four failed writes of it in a row, checks every other beat in DRAM at the end, and
fails unless at least one UPDATE was written after a failed read and one beat was written again
after a failed write. Its first reset is a single cycle from power-up.

The cases ``xlate_slots_full`` and ``xlate_nocache_slots_full`` run the same bench with table
writes that answer after 1,000 cycles. UPDATEs to new beats, and to beats still being written,
then take all 112 slots while a miss waits in the decision stage, and with the cache the slots
queue their fills behind it. Every outcome and the table in DRAM are checked against the model.
With the cache the case fails unless that state is reached, and its watchdogs name the oldest
unanswered requests.

A bounded proof with SymbiYosys (``dv/formal/xlate``, run by ``make formal-xlate``)
checks the engine without the cache at 2 miss entries, 2 further slots and 4 pool entries, with
three clients over two beats and a memory that answers reads in any order with any response.
It proves to a depth of 15 cycles, from reset, that every record of a tracked entry belongs to
a request still waiting and passes none accepted before it, that a CAS changes the entry only
when the entry held the expected value, that each record's old value is the previous record's
new value (or the DRAM value), that one write of a beat is outstanding at a time, and that no
beat is read while it is written. It also proves that every response answers a request of its
client that is still owed one, once, and that ``o_idle`` is never high while a response is owed.
Write errors are left out of the proof, because they leave the
entry undefined. The concurrent assertions of the RTL are not read by the proof, and run in the
unit test instead.
