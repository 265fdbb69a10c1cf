mft_errh
--------

The error handler turns NAND failures into repairs and error log entries. Program failures are
repaired inside placement, which still holds every slot of the failed group, and the error handler
logs them and marks the failed planes grown bad in the block manager and the block remap. Erase
failures of the collector, of FORMAT and of journal truncation are repaired by the error handler
itself, which replaces the failed block from its plane's spares and returns its superblock to the
free pool. Uncorrectable host reads are reported by intake and need no repair.

Program failure
~~~~~~~~~~~~~~~

Any program completion other than clean or corrected is a failure of the whole group. The
completion handler of placement sends a program failure notice (``prog_fail_t``) to the error
handler and queues the group for re-placement, and then goes on with the next completion. A
queue of ``GROUPS`` entries holds the failed groups, so it can never be full while a completion
waits.

The re-placement reader takes the failed groups in order and reads their data slots from the
completion copy of the slot RAM, one a cycle, in placement order (positions 0 to fill - 1 of the
group buffer). It uses the RAM only in cycles where the completion handler does not, and sends
each slot with its stream and a ``last`` flag on the final slot of the group to the placement core
through a four-entry queue. Host slots first ask the hazard table whether they are dropped (see
Dropped host slots). Pads and summary slots are not re-placed. An anchor slot is not
re-placed either: it goes back on the stream done port with ``failed`` set and an all-ones PPA, so
the anchor writer moves on to its next wordline. Anchor groups hold anchor slots only. When the
last slot of a group has been read, its buffer returns to the pool. A failed summary group returns its buffer and frees
its staging area at once. Its slots on the failed planes are untrusted, so the collector's
summary reads of them fail the OOB check and fall back to ``READ_OOB`` of the slots they cover.

The placement core takes a re-placed slot ahead of host units and relocation or metadata slots, as
a slot of its own stream. A re-placed slot never shares a group with a new slot:

* The open group of a stream is marked as a re-placement group when a re-placed slot opens it.
* A re-placed slot that finds an ordinary open group in its stream raises the seal request of that
  stream and waits until the group is sealed.
* A new slot waits while its stream has a re-placement group open.
* The slot with ``last`` seals its group in the cycle it is placed, as does a slot that fills it.

A re-placement group takes new sequence numbers at its seal like any other group, so each
re-placed slot is programmed with a new number. A host re-placement group takes no S_low holder
and sends no sequence reports, because each of its host units already counts against the holder
of the failed group and the hazard table already has its sequence report. The failed group's
holder therefore stays in the ring until every host unit it counted has committed from its new
location or, if dropped, until the unit that replaced it has committed. Its completion sends program reports and handle releases, and relocation and metadata
slots leave on the stream done port, exactly as for a group that was never re-placed. A failed
re-placement group is re-placed again in the same way. Acknowledged host data is held by its
handle until a program of it succeeds, so it is never lost.

The copies of a failed group on the planes that did not fail are never referenced. The summary
staging area keeps the LBA of each such position, which the collector rejects because the
mapping entry no longer names that slot.

Groups of the same die and superblock that were sealed before the failure never program the
failed planes. Placement programs them without those planes and places the data slots of those
planes again in the same way, with no notice of their own (see ``mft_place``, Program jobs and
slot operations). A later failure of one of them is handled in the same way, and all its data
slots are placed again.

Dropped host slots
~~~~~~~~~~~~~~~~~~

A host slot whose LBA already has a later write or deallocate in the hazard table is dropped
instead of re-placed. Its data is superseded, and a copy placed again would take a sequence number
above that of the later unit, so a power-loss scan would take the older data as the newer. A
dropped slot keeps its place in the S_low ring until the later unit that replaces it has
committed, following the chain if that unit fails too, so a FLUSH never completes while the data
it covers is only in a failed group.

The condition is decided from the chain, not from sequence numbers. A later unit V that is placed
but not yet numbered when the failed unit U is checked can have its group sealed before U's
re-placement group, and U would then carry the higher number. The hazard table therefore drops U
exactly when U's chain successor is a write or a deallocate. A read between U and V must return
U's data, so U is then re-placed, and V cannot take a number before that read is translated, which
waits for U's commit. A re-placed unit without a successor stops passing its sequenced token until
its new program has been reported, so a unit that arrives behind it is numbered after the
re-placement group.

The re-placement reader sends the hazard entry of each failed host slot to the hazard table on the
drop query port and holds the slot in a queue of ``DROP_DEPTH`` entries (8) until the answer, which
comes back in order. Relocation and metadata slots pass through the same queue without a query, so
slots leave in placement order. A dropped slot is not re-placed, and the hazard table hands its
handle back through placement's ``o_hfree`` once the unit behind it has committed. The last
re-placed slot of a group carries ``last`` even when slots after it are dropped, because the reader
keeps each re-placed slot back until the next decision of its group. A group whose host slots are
all dropped opens no re-placement group.

In the hazard table a dropped unit passes its tokens as if committed, without an UPDATE, and keeps
its record. The head token it passes names it as the successor's dropped predecessor. When the
successor commits, it wakes that predecessor, which then releases its own S_low holder and its
handle, sends the ``hz_done`` of a FUA write, leaves the chain and wakes its own dropped predecessor
in turn. A run of dropped units therefore completes from the newest to the oldest, each after the
unit that replaced them all has committed.

Grown bad planes
~~~~~~~~~~~~~~~~

For each notice with a plane set in its mask, the error handler sends a grown bad mark
(``grown_bad_t``: superblock, die, failed planes) to the block manager, and writes the remap
entry of each failed plane as ``0x8000`` plus its block, one plane a cycle, so that every later
list of the superblock leaves the plane out of placement as well. Such a block is still read and
erased with its superblock but never programmed again, which retires it at its next erase.

The block manager keeps a grown bad bit for every plane of each loaded list, loaded from the
remap entries with the list. A mark sets the bits of its die in the list of its superblock, with a
read in the cycle it is taken and a write in the next. A mark is taken only while no list is loading and no block list request reads the list
RAM in that cycle, and a mark for a superblock without a loaded list changes nothing. Placement's
block list answers leave grown bad planes out of the plane mask. A list that placement has already
fetched keeps the plane, and placement leaves the plane out of that group itself. The collector's
answers keep the plane, because its earlier pages still hold data that must be checked and
relocated.

Erase failure
~~~~~~~~~~~~~

The error handler sees every erase completion that the scheduler delivers to the collector and
the ``SBC_ERASING``, ``SBC_ERASED`` and ``SBC_RETIRE`` commands that the block manager takes from
it. An erase completion with status erase fail
names its superblock in bits 17:8 of its context and its plane in its PPA. The collector logs the
failure, finishes the other erases of the victim and retires it with ``SBC_RETIRE``, so every
failure of a victim is seen before its retirement.

FORMAT and journal truncation send their failures on report channels of their own
(``erase_report_t``: retirement flag, superblock, plane), one report for each failed erase as its
completion is taken and one retirement once every erase of the superblock has completed. A
superblock with a failed erase is not pushed into the free pool by its unit but retired in this
way, and the retirement always follows the failures of its superblock on the same channel.

All of these go into one queue of ``EVENTS`` entries (1,024 at default) with the grown bad entry
writes, in this order of priority when they meet in one cycle: the collector's erase failure, grown
bad entry, report of FORMAT, report of truncation, the collector's retirement. The collector's
failures have no ready, so a report is taken only while the queue holds at most ``EVENTS`` / 2
entries. Each entry is handled in turn:

* A grown bad entry is written into the remap as it is.
* A failure takes the lowest free spare of its plane and writes it into the remap entry of
  (superblock, plane), or ``0xFFFF`` when no spare is left, so every later list of that
  superblock names the spare or leaves the plane out.
* A retirement pushes the superblock into the free pool, where the push counts as its erase
  (state free, erase count plus one), unless the superblock was left without a block (see
  Superblocks without a block).

A failure goes through these steps, one failure at a time:

1. Ask the block manager for the lowest free spare slot of the plane below ``GEO_SPARES``.
2. With none, write ``0xFFFF`` into the remap entry and end.
3. Claim the slot. The claim writes the reverse spare table entry (used, the superblock) and the
   slot's bit in the spare map.
4. Erase the spare block (1,023 minus the slot) with one ERASE job of class erase on scheduler
   client ``SC_ERRH``.
5. If the erase completes clean or corrected, write the spare block into the remap entry and end.
   Otherwise log ``LOG_ERASE_FAIL`` with source ``SRC_ERRH``, the superblock in the information
   field and the spare's PPA, and go back to step 1. The failed spare stays claimed and is never
   taken again.

The block manager keeps the spare map in ``mft_blkmgr_spares``: one row of ``SPARE_SLOTS`` bits
per plane in a 512 x 32 RAM, cleared by the reset sweep and set by every reverse spare table write
of FORMAT (factory-bad spares included) and by every claim. A write reads its row in one cycle and writes it in the next, with
the row of the previous write forwarded when both name one plane. A spare query reads the row and
answers two cycles after it is taken with the lowest clear bit below ``GEO_SPARES``. FORMAT's
writes go first, then claims, then queries.

The block manager writes one remap entry at a time as a single beat with a two-byte strobe on its
memory client ``MC_BLKMGR``, and takes no list load while a remap write waits for its response,
so a superblock loaded after its retirement never reads an entry that is still being written. A
remap write answered other than OKAY leaves the entry as it was. A write answered OKAY is
journaled on the block manager's journal event channel, as a grown bad block record for an entry
of ``0x8000`` plus a block and as a block retired record for a spare or ``0xFFFF``.

A failure at the head of the queue starts its spare query only while ``i_spare_hold`` is low.
FORMAT raises it while its plane walk can still write a reverse spare table entry, because until
then the spare map does not show every spare that the remap names, and a query could return one
of them.

Superblocks without a block
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A superblock whose erase round left no present block is never pushed into the free pool, because
placement would open it and find no plane to program. This happens when no erase of the round
completed clean or corrected and every failure of the round found no spare. The error handler
instead logs ``LOG_SB_LOST`` (code 0x0E) with source ``SRC_ERRH``, the superblock in the
information field and 0 in the LBA and PPA words, and drops the retirement. In the cycle the
entry is logged, the block manager takes the superblock on ``o_lost_*`` and sets it retired
(state 7), whichever of the collector, FORMAT and truncation retired it. A program failure is not
taken while that write waits. The superblock stays out of the pool until the next FORMAT. Each
such superblock gives exactly one entry, which is counted in ``LOG_ENTRIES`` like any other, and
no counter of its own.

The error handler keeps a kept bit per superblock (``NUM_SUPERBLOCKS`` bits, cleared at reset)
for the collector's rounds and for repairs:

* ``SBC_ERASING`` and ``SBC_ERASED`` taken by the block manager clear the bit, because they start
  and end a round of the collector.
* An erase completion of the collector that is clean or corrected sets it.
* A failure repaired with a spare sets it, once the spare is written into the remap.
* A retirement reads the bit and clears it.

FORMAT and journal truncation see every erase of their own rounds, so their retirement reports
carry the ``erased`` flag, which is set when any erase of the superblock completed clean or
corrected. A retirement keeps its superblock when either the flag or the bit is set. Failures of
a superblock are always ahead of its retirement in the queue, so the bit is complete when the
retirement reaches the head.

A rebuild brings no such superblock back once its remap entries are restored. Rebuild gives every
superblock outside the live metadata chain whose remap names no present plane the retired state,
whatever state the superblock-table snapshot and the replayed records give it
(``mft_rebuild``, Superblock states). This covers the collector's retirements, which are
journaled, and those of FORMAT and truncation, which are not.

``o_busy`` is high while the queue holds an entry, a failure is being repaired, a retirement
waits or a grown bad entry is still to be queued. FORMAT ends only once it is low, so the remap
and the free pool hold every repair of FORMAT when ``format done`` is set.

Read errors
~~~~~~~~~~~

A host read that completes uncorrectable, or whose OOB fails its CRC or names another LBA,
completes with MEDIA_ERROR and is logged by intake with its LBA and PPA (source ``SRC_INTAKE``).
An uncorrectable relocation read is logged by the collector.

Error log entries
~~~~~~~~~~~~~~~~~

The error handler logs every program failure as ``LOG_PROGRAM_FAIL`` with source ``SRC_ERRH``, the
group index in the information field and the PPA of the group's first slot, and every failed
erase of a spare as above. An entry waits for the log port, and the work behind it waits with it.
Erase failures of the collector's, FORMAT's and truncation's own erases are logged by those
units.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_prog_fail_valid``, ``o_prog_fail_ready``, ``i_prog_fail``
     - in, out, in
     - ``prog_fail_t``
     - Program failure notices from placement
   * - ``o_grown_valid``, ``i_grown_ready``, ``o_grown``
     - out, in, out
     - ``grown_bad_t``
     - Grown bad marks to the block manager
   * - ``i_erase_done_valid``, ``i_erase_done``
     - in
     - ``sched_done_t``
     - Erase completion taken by the collector, valid only
   * - ``i_retire_valid``, ``i_retire_sb``
     - in
     - ``sb_t``
     - ``SBC_RETIRE`` command taken by the block manager, valid only
   * - ``i_round_valid``, ``i_round_sb``
     - in
     - ``sb_t``
     - ``SBC_ERASING`` or ``SBC_ERASED`` command taken by the block manager, valid only
   * - ``i_format_report_valid``, ``o_format_report_ready``, ``i_format_report``
     - in, out, in
     - ``erase_report_t``
     - Erase failures and retirements of FORMAT
   * - ``i_trunc_report_valid``, ``o_trunc_report_ready``, ``i_trunc_report``
     - in, out, in
     - ``erase_report_t``
     - Erase failures and retirements of journal truncation
   * - ``o_busy``
     - out
     - 1
     - Erase events queued or in repair
   * - ``i_spare_hold``
     - in
     - 1
     - FORMAT may still write reverse spare table entries, no spare query starts
   * - ``o_remap_wr_valid``, ``i_remap_wr_ready``, ``o_remap_wr``
     - out, in, out
     - ``remap_wr_t``
     - Remap entry writes to the block manager
   * - ``o_free_push_valid``, ``i_free_push_ready``, ``o_free_push``
     - out, in, out
     - ``sb_t``
     - Retired superblocks into the free pool, after FORMAT's pushes at the top
   * - ``o_lost_valid``, ``i_lost_ready``, ``o_lost``
     - out, in, out
     - ``sb_t``
     - Superblock left with no block, set retired by the block manager
   * - ``o_spare_query_*``, ``i_spare_query_rsp_*``
     - out, in
     - plane / found, slot
     - Lowest free spare slot of a plane, valid/ready query and valid-only answer
   * - ``o_spare_claim_*``
     - out
     - plane, slot, ``sb_t``
     - Spare slot taken for a superblock, valid/ready
   * - ``o_job_*``, ``i_done_*``
     - out, in
     - ``sched_job_t``, ``sched_done_t``
     - Scheduler port of client ``SC_ERRH``, spare erases
   * - ``o_log_valid``, ``i_log_ready``, ``o_log``
     - out, in, out
     - ``log_entry_t``
     - Error log port of source ``SRC_ERRH``

.. list-table:: Types
   :header-rows: 1

   * - Type
     - Fields
   * - ``prog_fail_t``
     - stream, summary flag, superblock, die, failed planes, group, PPA of the group's first slot,
       blocks of the group
   * - ``grown_bad_t``
     - superblock, die, planes
   * - ``remap_wr_t``
     - superblock, plane (``4 {channel, die} + plane``), entry
   * - ``erase_report_t``
     - retirement flag, superblock, plane (of a failure), ``erased`` (of a retirement: an erase
       of the superblock completed clean or corrected)
