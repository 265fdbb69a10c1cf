mft_hazard
----------

The hazard table keeps every host unit between intake and its commit (writes and deallocates)
or its translation (reads), chained per LBA in acceptance order. It is built from two pipelines
that share the unit records: the LBA table (``mft_hazard_table``) finds or inserts the LBA of an
arriving unit and links the unit behind the chain's tail, and the chain engine
(``mft_hazard_chain``) applies every later event to one unit record and decides what the unit
may do next. The LBA table takes one event per cycle. The chain engine takes one event per cycle
and, beside it, the arrival of a unit that starts a new chain, so the unit channel keeps one unit
per cycle while placement returns a sequence report for every write.

Unit records
~~~~~~~~~~~~

Each unit holds one of ``UNITS`` records (index ``hz_idx``, taken from a free list). A record is
split over three RAMs so that each has one writer.

.. list-table::
   :header-rows: 1

   * - RAM
     - Content
     - Written by
     - Size at default
   * - Static record
     - generation, op, FUA, hot hint, LBA, handle, tag, offset, location of the LBA entry
     - LBA table, at acceptance
     - 16,384 x 110 bits
   * - State record
     - generation, token and progress flags, S_low holder, programmed PPA, re-placed and dropped
       flags, dropped predecessor (valid bit and index)
     - chain engine
     - 16,384 x 71 bits
   * - Link
     - valid bit, index of the next unit of the LBA, and whether that unit is a write or a
       deallocate
     - chain engine
     - 16,384 x 16 bits
   * - Free list
     - free record indices, each with the generation of its next use
     - LBA table
     - 16,384 x 15 bits (RAM FIFO)

After reset the block clears both bucket banks, every state record and every link, and fills the
free list, one index per cycle (16,385 cycles at default). The unit port stays low until this
ends.

A record's generation bit alternates with each use. The free list hands it out with the index, the
LBA table writes it into the static record, and the chain engine writes the unit's generation into
every state record it writes. The first unit of a chain does not write its state record (see
Chain engine), so while a state record's generation differs from that of its static record, the
record still holds its previous use and is read as the state that such an arrival leaves: all
three tokens, request sent, and the clear token passed for a read. Every use writes its state
record at least once before it leaves, so the bits differ again at the next allocation. Reset
clears the state records to generation 0 and fills the free list with generation 1.

Record and bucket RAMs
~~~~~~~~~~~~~~~~~~~~~~

The static record, the state record, the link and each bucket bank are read and written in the same
cycle, yet each is built from one-port SRAM (``mft_hazard_ram``). Each RAM is split into eight
sub-banks. The sub-bank is the index (the record index or the bucket number) folded onto three bits
by XOR, and the row is the index above its low three bits, so that the read and the write of one
cycle usually fall into different sub-banks, also for strided indices.

A write goes straight into its sub-bank when that sub-bank is not read in the cycle and has
nothing waiting in the RAM's write buffer. Otherwise it is placed in the write buffer, where a
write to an address that is already buffered replaces the buffered data, so an address is never
buffered twice. Every sub-bank that is not read in a cycle takes one buffered write of its own. A
read that finds its address in the buffer returns the buffered data. A read therefore returns
every write made before its cycle, as a two-port RAM would. A write made in the cycle of the read
is returned only when its address was already buffered, and the callers forward that write in
either case.

A buffer that could overflow before its writers stop asserts a hold. The chain engine then admits
no event into its main pipeline, while the fast lane keeps running, and the LBA table admits
neither an arrival nor a release. The hold is asserted while the free slots of a buffer number no
more than the writes that can still reach it: one for the chain engine's RAMs, whose write
follows the read by one cycle, and two for the LBA table's RAMs. Nothing is read from a held RAM,
so each of its sub-banks drains one buffered write per cycle until the hold drops.

.. list-table::
   :header-rows: 1

   * - RAM
     - Sub-banks at default
     - Buffer slots
     - Held from
   * - Static record
     - 8 x 2,048 x 110 bits
     - 8
     - 6 buffered
   * - State record
     - 8 x 2,048 x 71 bits
     - 6
     - 5 buffered
   * - Link
     - 8 x 2,048 x 16 bits
     - 6
     - 5 buffered
   * - Bucket bank (each)
     - 8 x 256 x 248 bits
     - 8
     - 6 buffered

A RAM with fewer entries than eight (the small builds of the unit tests and the proof) has one
sub-bank per entry. A reset drops the buffered writes, which is harmless because the block clears
the bucket banks, state records and links after reset and writes a static record at each
allocation.

LBA table
~~~~~~~~~

An LBA entry holds a valid bit, the LBA, the chain's tail index and the number of uncommitted
writes in the chain. Entries sit in two banks of ``BUCKETS`` four-way buckets (2,048 each at
default, 16,384 entries in all, one RAM word per bucket) and in ``CAM_ENTRIES`` overflow
registers (16 at default). Each LBA has one candidate bucket per bank, from two different
XOR-folding hashes. An LBA that is not present is inserted into the bank whose candidate bucket
has more free ways (bank 0 on a tie), and into a free overflow register when both candidate
buckets are full. An entry never moves, so its location is kept in the static record of every
unit of the chain.

The pipeline has three stages. The first picks an event and reads both candidate buckets (an
arrival) or the bucket at a stored location (a release). The second folds in the bank write made
in the cycle of the read, which the read missed. The third folds in the write of the previous
cycle, compares the four ways of both buckets and the overflow registers, and writes the bucket
back. Back-to-back units on one bucket therefore see each other's writes.

.. list-table:: LBA table events
   :header-rows: 1

   * - Event
     - Action
   * - Arrival
     - On a hit, the unit becomes the new tail and the old tail is passed on as its predecessor.
       On a miss, a new entry is made with the unit as tail. A free record is taken and the
       static record written.
   * - Release
     - Sent by the chain engine when a unit leaves its chain. A write decrements the entry's
       write count. A unit that left with no successor is compared with the tail: if it is still
       the tail the entry is freed, and the record returns to the free list. A unit that had a
       successor returns its record at once.

Arrivals wait in a four-entry queue and issue speculatively. An arrival that finds no free way in
either bucket and no free overflow register, or no free record, fails in the third stage: the
arrivals behind it are dropped from the pipeline and the queue issues again from the failed unit,
so arrival order is kept. After a full-table failure (``o_table_full``) arrivals are held until a
release frees an entry. Releases and all chain events keep running meanwhile, so a full table
stalls only the unit channel. Units of one LBA never need more than one entry.

The LBA table is built from four sub-modules. ``mft_hazard_table_queue`` holds the arrival queue
with its write, issue and head pointers, and moves the issue pointer back to the head when an
arrival fails. ``mft_hazard_table_bank`` holds both bucket banks, forms the two candidate buckets
of an LBA, folds the missed bank writes into the second and third stages, and compares the four
ways of both buckets. ``mft_hazard_table_cam`` holds the overflow registers and gives the
matching register and the lowest free one. ``mft_hazard_table_rec`` holds the free list and the
static record RAM, which is written at the head of the free list.

Chain rules
~~~~~~~~~~~

Order within a chain is kept by three tokens that each unit passes to its successor. A unit
passes a token as soon as it holds it and its own condition is met. If the unit has no successor
yet, it records the token and the next arrival on the LBA inherits it.

.. list-table::
   :header-rows: 1

   * - Token
     - Meaning for the holder
     - Passed on when the unit
   * - Sequenced
     - every earlier unit has a sequence number or is translated
     - holds it and has its sequence number (write, deallocate) or is translated (read)
   * - Clear
     - no earlier write or deallocate is uncommitted
     - holds it and is a read, or has committed
   * - Head
     - every earlier unit has left the chain
     - holds it and has committed (write, deallocate) or is translated (read)

The first unit of a chain holds all three. The tokens give the rules of the architecture:

.. list-table::
   :header-rows: 1

   * - Action
     - Condition
   * - LOOKUP of a read (client ``XC_HOST_READ``, cookie ``{epoch, hz_idx}``)
     - Clear
   * - Write or deallocate to placement (``punit``)
     - Sequenced
   * - UPDATE of a write (client ``XC_COMMIT``, new entry the programmed PPA)
     - Head, sequence report and program report received
   * - UPDATE of a deallocate (new entry UNMAPPED, ``expected`` the low 24 bits of its sequence
       number)
     - Head and sequence report received
   * - Leave the chain
     - Head, and committed (write, deallocate) or translated (read)

A write or deallocate therefore takes its sequence number only after every earlier unit has one
and every earlier read is translated, a read waits for every earlier write or deallocate to
commit, and UPDATEs of one LBA are issued in acceptance order, each after the previous one has
committed. The response to an UPDATE means committed, because the translation engine answers an
UPDATE in the cycle its result record is taken. The unit then sends its holder release, and a FUA
write or a deallocate sends ``hz_done`` OK.

A deallocate keeps the low 24 bits of its sequence number, from its sequence report, in the PPA
field of its unit record, which a deallocate does not otherwise use. The journal rebuilds the
whole number from them.

``hot_hint`` is set for a write when the LBA entry counted an uncommitted write at the unit's
arrival.

Chain engine
~~~~~~~~~~~~

The engine is a two-stage pipeline: the first stage picks one event and reads the three unit
RAMs, the second applies the event, evaluates the rules above, writes the state record, and
emits at most one token message, one release and one send. Writes of the previous cycle are
forwarded into the second stage. Events in priority order are: token messages (an internal
queue), wake messages (another internal queue), UPDATE responses, LOOKUP responses, program
reports, sequence reports, drop queries, deferred sends, and new units linked behind a
predecessor.

A new unit that starts a chain (no predecessor in its LBA entry) needs neither a record read nor
a record write: it holds all three tokens and only sends its place unit or LOOKUP. The LBA table
passes the unit's static record along with the index, and such a unit takes the fast lane beside
the event of the main pipeline. Only a token message or a deferred place unit or LOOKUP can send
on the same outputs, so the fast lane waits in the cycles in which the main pipeline takes one of
these. Its send goes out directly or is deferred like any other. A new unit linked behind a predecessor takes the main
pipeline as the lowest-priority event: it reads the predecessor's state record and static record,
inherits the tokens that the predecessor passed while it had no successor, and either links
behind the predecessor or returns the predecessor's record if it has already left.

Units of distinct LBAs therefore enter at one per cycle while sequence reports take the main
pipeline at the same rate. Linked units share the main pipeline with the reports, and releases share the LBA
table's slot with arrivals, so a burst on hot LBAs or a stream of commits lowers the unit rate.

Sends to placement and translation never stall the engine. A send goes out directly when its
output FIFO has room (and, for the translation ports, a response credit) and nothing is deferred
ahead of it. Otherwise the unit index is queued in a deferred-send FIFO of ``UNITS`` entries (one
each for placement, LOOKUP and UPDATE), which cannot overflow because a unit is in at most one
of them. Deferred entries re-enter the engine when their output has room. This keeps sequence
and program reports and responses flowing while placement or the translation engine holds its
ready low, which placement may do while it waits for those reports. The translation responses
are valid only: each port has a response FIFO of ``RSP_DEPTH`` entries and a credit counter that
counts requests from their send until their response leaves the FIFO.

Events that produce ``hz_done``, read jobs or holder releases wait in the first stage until
their output FIFO has room. These outputs do not depend on the hazard table's own progress.

The chain engine is built from four sub-modules around the report and response FIFOs and the
epoch counters. ``mft_hazard_chain_pick`` is the first stage: it holds the token message and wake queues,
admits one event in the priority order above, and registers it for the second stage.
``mft_hazard_chain_rec`` holds the state record and link RAMs and forwards the previous cycle's
writes. ``mft_hazard_chain_rule`` is the token engine of the second stage, which applies the
event, substitutes the arrival state for a record of an older generation, evaluates the rules and
builds the payloads of every output, including the send of the fast lane. ``mft_hazard_chain_send``
holds the output FIFOs, the three deferred-send FIFOs and the translation credit counters, and
decides whether a send goes out directly or is deferred. The event kinds and the state record
type are shared through the package ``mft_hazard_pkg``.

A LOOKUP response with ``success`` 0 (an AXI error other than SLVERR on the mapping read) gives
``hz_done`` INTERNAL_ERROR and no log entry. Of the successful responses, UNMAPPED gives
``hz_done`` DEALLOCATED, POISON (or the poisoned flag) gives ``hz_done`` MEDIA_ERROR and, a cycle
later, a ``LOG_POISON_READ`` entry with the unit's LBA on ``o_log``, and any other entry gives a
read job (class ``CLS_HOST_READ``, ``NOP_READ``, the entry as PPA, the unit's handle, ``ctx`` a
``read_ctx_t``). An UPDATE response always has ``success`` set, because the translation engine
writes an UPDATE's new value even after a failed read of its beat.

Drop queries
~~~~~~~~~~~~

Placement asks about every host slot of a failed group before it places the slot again (see the
error handler's Dropped host slots). A query names the unit's record, and the chain engine answers
it in its second stage, in query order, with one valid-only answer a cycle later. The queried unit
is a write that has its sequence report and no program report.

.. list-table::
   :header-rows: 1

   * - Link of the unit
     - Answer
     - State record change
   * - Successor that is a write or deallocate
     - drop
     - Dropped and done, UPDATE marked sent. The unit passes clear and head as if committed.
   * - Successor that is a read
     - re-place
     - Re-placed
   * - No successor
     - re-place
     - Re-placed, sequenced token taken back from a later arrival

A re-placed unit passes its sequenced token only once its program report has arrived (or it is
dropped on a later query), so that a write or deallocate that arrives behind it is numbered after
its re-placement group. A read successor may already hold the token, since it cannot be
translated before the unit commits.

A dropped unit does not leave its chain when it passes its head token. The token message carries the
unit's index, and the successor keeps it as its dropped predecessor. When the successor's UPDATE
response arrives, it pushes a wake message for that predecessor. A woken unit releases its own
holder, sends its handle to placement's handle free queue, sends ``hz_done`` OK if it is a FUA
write, sends its release to the LBA table (a write with a successor, so the record returns at once),
and wakes its own dropped predecessor. The wake queue holds four entries. An UPDATE response is
admitted only while two entries are free and a wake message only while one is, which covers the push
of the event already in the second stage. A dropped unit that is woken writes no state record, so
its record keeps the generation that it wrote at the drop.

Read epochs
~~~~~~~~~~~

Two counters hold the reads of each epoch. A read counts in the current epoch from the cycle its
LOOKUP is queued for the translation port, and its epoch bit travels in the cookie and in the read
job context. It leaves the count when its LOOKUP response resolves it without NAND, or when intake
returns the read retire with the same bit. ``i_epoch_flip`` makes the other epoch current, and
``o_epoch_drained`` is high while the count of the old epoch is zero. Garbage collection must flip
only while the old epoch is drained.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_unit_valid``, ``o_unit_ready``, ``i_unit``
     - in
     - Units from intake (``host_unit_t``)
   * - ``o_punit_valid``, ``i_punit_ready``, ``o_punit``
     - out
     - Writes and deallocates to placement (``place_unit_t``)
   * - ``i_seq_report_*``, ``i_prog_report_*``
     - in
     - Sequence and program reports from placement
   * - ``o_xlook_valid``, ``i_xlook_ready``, ``o_xlook``
     - out
     - LOOKUP requests on the translation client ``XC_HOST_READ``
   * - ``i_xlook_rsp_valid``, ``i_xlook_rsp``
     - in
     - Their responses, valid only
   * - ``o_xcommit_valid``, ``i_xcommit_ready``, ``o_xcommit``
     - out
     - UPDATE requests on the translation client ``XC_COMMIT``
   * - ``i_xcommit_rsp_valid``, ``i_xcommit_rsp``
     - in
     - Their responses, valid only
   * - ``i_drop_query_valid``, ``o_drop_query_ready``, ``i_drop_query_idx``
     - in
     - Drop queries from placement (``hz_idx_t``)
   * - ``o_drop_rsp_valid``, ``o_drop_rsp_drop``
     - out
     - Their answers in order, valid only
   * - ``o_drop_free_valid``, ``i_drop_free_ready``, ``o_drop_free_handle``
     - out
     - Handles of woken dropped writes, released through placement
   * - ``o_hz_done_*``, ``o_read_job_*``, ``o_holder_release_*``
     - out
     - Unit done events to intake, read jobs to the scheduler, holder releases to placement
   * - ``i_read_retire_valid``, ``i_read_retire``
     - in
     - Read retire from intake with the read's epoch bit
   * - ``i_epoch_flip``, ``o_epoch_drained``, ``o_epoch``
     - in, out
     - Read epochs for garbage collection (``o_epoch`` is the current epoch)
   * - ``o_table_full``
     - out
     - Arrivals are held on a full LBA table
   * - ``o_log_valid``, ``i_log_ready``, ``o_log``
     - out
     - Error log port (``log_entry_t``), at most one entry a cycle

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``UNITS``
     - ``HZ_UNITS`` (16,384)
     - Unit records, a power of two
   * - ``BUCKETS``
     - 2,048
     - Four-way buckets per bank, a power of two
   * - ``CAM_ENTRIES``
     - 16
     - Overflow entries
   * - ``RSP_DEPTH``
     - 8
     - Response FIFO and credits per translation port

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/hazard``) runs the table at 64 records, four buckets per bank and two
overflow entries against a model of intake, placement (sequence and program reports in random
order), the translation engine (random latency, in order per entry, with its own mapping table) and
the scheduler. It checks per LBA that UPDATEs follow acceptance order, that no LOOKUP passes an
uncommitted write or deallocate, that no unit reaches placement before every earlier unit has its
sequence number or translation, that every read returns the entry of the last earlier write or
deallocate, that every unit completes once and every holder is released once, and that the old epoch
never reads as drained while a read from before the flip is outstanding. It drives hot-LBA rewrite
bursts, random backpressure on every port, a reset in mid-traffic, and a bucket overflow with
placement held, which must stall the unit channel and resume. One write in eight that would get its
program report fails instead and is queried, and a re-placed write gets its program report 50 to 300
cycles after the answer, so later units of its LBA arrive meanwhile. The testbench checks that a
drop has a write or deallocate behind it, that a unit whose successor write or deallocate had
reached placement before the answer is dropped, that a dropped unit is never updated, that its
holder, handle and FUA completion come only after the unit behind it has committed, that a write or
deallocate accepted after a re-place answer reaches placement only after the re-placed unit's
program report, and that the run has both answers. The same testbench runs at default sizes as
``hazard_full``.

The RAM test (``dv/unit/hazard_ram``) drives one banked RAM of 64 entries and five buffer slots
as the LBA table does, with a write two cycles after each admitted read and no admission during a
hold. Its addresses are drawn from every sub-bank, from one sub-bank or from two addresses of one
sub-bank, and each read, with the write of its own cycle forwarded, is compared with an array
model. The run must reach at least one hold and one read and write of one address in one cycle.

The fill test (``dv/unit/hazard_fill``) offers writes of distinct random LBAs at default sizes
to a placement model that returns one sequence report per place unit and no program report. The
first 9,216 writes (the group-buffer slots) must be taken without a single stall cycle, each
must reach placement once with its own record, and nothing may commit.

The ordering rules are also proved at small sizes with SymbiYosys (``dv/formal/hazard``): two
records, one bucket per bank, one overflow entry, two LBAs and three arrivals, with every placement
and translation answer and every drop query free. The proof is bounded at 23 cycles from reset
(about a minute) and runs under ``make formal-hazard``. A drop answer is reached within
that bound, but the release of a dropped handle is not. The same harness runs on random choices in
``make formal`` and in the unit test ``hazard_order``, where each rule is a concurrent assertion.
