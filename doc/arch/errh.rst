mft_errh
--------

The error handler turns NAND failures into repairs and error log entries. Program failures are
repaired inside placement, which still holds every slot of the failed group, and the error handler
logs them and marks the failed planes grown bad in the block manager. Erase failures are repaired
by the error handler itself, which replaces the failed block from its plane's spares. Uncorrectable
host reads are reported by intake and need no repair.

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
through a four-entry queue. Pads and summary slots are not re-placed. When the last slot of a group
has been read, its buffer returns to the pool. A failed summary group returns its buffer and frees
its staging area at once.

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
location. Its completion sends program reports and handle releases, and relocation and metadata
slots leave on the stream done port, exactly as for a group that was never re-placed. A failed
re-placement group is re-placed again in the same way. Acknowledged host data is held by its
handle until a program of it succeeds, so it is never lost.

A host slot whose LBA already has a later unit holding a sequence number is dropped instead of
re-placed, and its command completes when that later unit commits. The hazard table decides
this from the unit's chain. A dropped slot keeps its place in the S_low ring until the later unit
that replaces it has committed, following the chain if that unit fails too, so a FLUSH never
completes while the data it covers is only in a failed group.

The copies of a failed group on the planes that did not fail are never referenced. The summary
staging area keeps the LBA of each such position, which the collector rejects because the
mapping entry no longer names that slot.

Groups already sealed for the same die and superblock are programmed as sealed. A later failure
of one of them is handled in the same way.

Grown bad planes
~~~~~~~~~~~~~~~~

For each notice with a plane set in its mask, the error handler sends a grown bad mark
(``grown_bad_t``: superblock, die, failed planes) to the block manager. The block manager keeps a
grown bad bit for every plane of each loaded list, cleared when the list is loaded. A mark sets the
bits of its die in the list of its superblock, with a read in the cycle it is taken and a write in
the next. A mark is taken only while no list is loading and no block list request reads the list
RAM in that cycle, and a mark for a superblock without a loaded list changes nothing. Placement's
block list answers leave grown bad planes out of the plane mask. A list that placement has already
fetched keeps the plane, so at most one more group of the stream may use it. The collector's
answers keep the plane, because its earlier pages still hold data that must be checked and
relocated.

Erase failure
~~~~~~~~~~~~~

An erase failure notice (``erase_fail_t``: superblock and the PPA of the block) comes from FORMAT,
from the collector or from journal truncation. The error handler takes one notice at a time and
answers it on the notice's own response when the block is replaced, and the sender then counts
the erase as finished. The steps are:

1. Log ``LOG_ERASE_FAIL`` with the block's PPA.
2. Read the spare map of the plane in the block manager (one bit per spare slot) and pick the
   lowest free spare. With none free, the plane becomes absent.
3. Write the remap entry of (superblock, plane) in DRAM: the spare block, or ``0xFFFF``. Write the
   reverse spare table entry of the spare and set its spare map bit. Clear the reverse spare table
   entry of the failed block if it was a spare. The failed block is left in no table and is
   retired.
4. Erase the spare on scheduler client ``SC_ERRH``. A failed erase of the spare starts again at
   step 1 with the spare as the failed block.

Grown bad and retired blocks are journaled through the block manager's journal event channel
(records grown bad block and block retired).

Read errors
~~~~~~~~~~~

A host read that completes uncorrectable, or whose OOB fails its CRC or names another LBA,
completes with MEDIA_ERROR and is logged by intake with its LBA and PPA (source ``SRC_INTAKE``).
An uncorrectable relocation read is logged by the collector.

Error log entries
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Code
     - Information
     - LBA
     - PPA
   * - Program failure
     - ``LOG_PROGRAM_FAIL``
     - group index
     - 0
     - first slot of the group
   * - Erase failure
     - ``LOG_ERASE_FAIL``
     - superblock
     - 0
     - the block, page and slot 0

Every entry has source ``SRC_ERRH``. An entry waits for the log port, and the notice behind it
waits with it.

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
   * - ``o_log_valid``, ``i_log_ready``, ``o_log``
     - out, in, out
     - ``log_entry_t``
     - Error log port of source ``SRC_ERRH``

.. list-table:: Types
   :header-rows: 1

   * - Type
     - Fields
   * - ``prog_fail_t``
     - stream, summary flag, superblock, die, failed planes, group, PPA of the group's first slot
   * - ``grown_bad_t``
     - superblock, die, planes
   * - ``erase_fail_t``
     - superblock, PPA of the block
