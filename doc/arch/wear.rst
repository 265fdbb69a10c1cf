mft_wear
--------

The wear unit chooses the maintenance victims of the collector. It offers a superblock whose
refresh flag is set, and otherwise the closed superblock with the lowest erase count once the
spread of erase counts exceeds ``WL_SPREAD``. It sets refresh flags from the read completions of
the scheduler, and with ``READ_DISTURB`` built in it counts the reads of every block in DRAM.

Victim offers
~~~~~~~~~~~~~

The unit offers one ``maint_req_t`` at a time on the maintenance channel, which the collector
takes only while its maintenance context is idle and the block is running. A refresh victim goes
before a wear victim. Refresh victims come from a queue of candidates that the block manager
reports. A wear victim is the root of the wear tree, offered while

``erase_max - wear_erases > WL_SPREAD``

where ``erase_max`` is the highest erase count written since reset (``o_erase_max`` of the block
manager) and ``wear_erases`` the erase count of the wear root. The subtraction and the compare
are registered in two stages. After a wear victim has been taken, no wear victim is offered for
``ROOT_HOLD`` cycles, so that the claim of the collector reaches the tree before the root is read
again. A victim that is no longer closed when the collector claims it is answered with ``found``
0 and dropped by the collector, so an offer that raced with the policy context costs one claim.

Refresh flags
~~~~~~~~~~~~~

Every completion delivered on the scheduler's host and collector ports is tapped at the top as a
``wear_tap_t``: the job's PPA, status, bucket and whether it was an erase. A read that completes
corrected with a bucket at or above ``REFRESH_BUCKET`` asks the block manager to set the refresh
flag of the superblock that holds it. The block of the PPA names the superblock when it is below
``GEO_SUPERBLOCKS``. A spare block (``1,023 - block`` below ``SPARE_SLOTS``) that replaced a bad
one is resolved through the reverse spare table of the block manager, whose entry names the
superblock. A spare whose entry is not in use flags nothing, and neither does any other block.

The block manager keeps the flag in the superblock table. A mark operation sets it, and an
erase (``SBC_ERASED`` or a free push) clears it. Whenever a table write leaves a superblock in the
victim set with its flag set, and before the write it was either out of the set or unflagged,
the block manager reports the superblock as a refresh candidate. This happens when a closed
superblock is marked, when a marked open superblock closes and when a marked victim is released.
The unit queues candidates in a 1,024-entry queue, and drops one only when the queue is full.
Metadata superblocks and superblock 0 never enter the victim set, so their flags are never
reported, and the journal reclaims them by truncation.

Read-disturb counters
~~~~~~~~~~~~~~~~~~~~~

Each block of each plane has a 32-bit read count in the read-counter area of DRAM (interface
specification, DRAM layout), eight to a beat. A write-back cache of ``RD_LINES`` beats holds the
counts in use. A read completion adds one to the count of its block, and a count at or above
``RD_LIMIT`` asks for a refresh mark exactly like a high bucket. An erase completion of the
collector sets the count of its block to zero. Marks of a flagged superblock change nothing, so a
count past the limit marks on every read until the block is erased.

A completion whose beat is not cached takes a line at once. The line starts at zero, counts the
reads that arrive meanwhile, and its fill read from DRAM is added to those counts when it
returns, except for the words that an erase set to zero in the meantime. Only lines that are not
filling are checked against the limit. A clean line is replaced without a write. A dirty one is
written back first, and a fill of a beat whose write-back is still outstanding waits for its
response. A fill or write-back that returns an error is logged as ``LOG_AXI_ERROR`` with the
address, and a failed fill counts as zero.

Counts in the cache are lost at a reset, and the counts in DRAM at a power cut, because firmware
writes zeros to the read-counter area before FORMAT and before REBUILD.

Pipeline
~~~~~~~~

The bucket test is made on the tap itself, and each port has a queue of four marks, so a high
bucket does not wait behind the counters. The two mark queues and the counters take turns,
round-robin and one mark a cycle, into the pending set of marks.

A mark of a spare block first waits in a queue of four for its lookup on the block manager's
superblock lookup port (``o_info_req``), one lookup at a time. The answer goes into the pending
set in the cycle after it arrives, ahead of a mark picked in that cycle, which waits. At the top
level placement and the wear unit share the lookup port. Placement goes first, a request offered
and not taken keeps the port, and a queue of four records whose answer is next, since the port
answers in order.

The pending set has a bit per superblock (``NUM_SUPERBLOCKS`` bits, cleared at reset) and a queue
of ``NUM_SUPERBLOCKS`` entries. A mark whose bit is clear sets it and enters the queue, and a mark
whose bit is set is dropped, since the queued mark of that superblock has not been sent yet. The
head of the queue goes to the block manager on the mark channel and clears its bit when it leaves
the queue. A superblock is queued at most once, so the queue is never full and takes a mark in
every cycle. The block manager's mark ready therefore holds back only the pending set, never a
mark queue, the counters or the tap.

For counting, completions enter two tap queues of ``TAP_DEPTH`` entries, one per scheduler port,
because the scheduler can deliver on both ports in one cycle. Each entry carries an order number,
and the older head is served first, one completion a cycle, so that a read is never counted after
the erase that followed it. The pipeline stops only for a returned fill, a miss that finds no line
or memory port free, and a full mark queue. The taps are registered on
entry, because they come from the ready logic of the scheduler's clients.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Tap
     - Superblock of the PPA, beat and word
   * - Match
     - Tag compare over the lines, line allocation, fill and write-back requests
   * - Count
     - Add or clear of the word, or the add of a returned fill to its line
   * - Limit
     - Compare with ``RD_LIMIT`` and mark request

Every miss reads DRAM, so the counters keep up with at most ``FILL_SLOTS`` misses per DRAM round
trip (8 per 150 cycles with the test conditions of the interface specification), and the read
quota of ``MC_WEAR`` in the AXI manager (8) allows as many.

Tap flow control
~~~~~~~~~~~~~~~~

Every completion is counted, so the tap has a ready per port (``o_tap_ready``). At the top level a
completion of the host or collector port is handed to its client, and taken from the scheduler,
only in a cycle where both the client and the tap of that port are ready. A completion that the
wear unit cannot take therefore waits in the scheduler's done queue, which holds its tag slot
until the client takes it (``mft_sched``, Completions). The ready of a port is high while its tap
queue holds fewer than ``TAP_DEPTH`` entries and its bucket mark queue fewer than four, where a
completion still in the input register counts as an entry of both. The completion taken in one
cycle therefore always finds room in the next. Without ``READ_DISTURB`` only the bucket mark
queues hold the tap.

When misses come faster than the counters take them, host reads and collector jobs complete at the
rate of the counters. The wait ends without help from the completion path, because the counters
stall only for DRAM, which always answers, and for their mark queue. The pending set takes from
that queue at least every third cycle, except while the spare lookups fill their queue, and the
block manager answers a lookup without waiting on either completion port. Neither a tap queue nor a bucket mark queue drops an entry,
and ``a_tap_room`` checks that no completion is pushed into a full tap queue.

Marks of the counters wait in a queue of four, whose registered ready holds the pipeline. The
count stage is the only writer of the
line data, so no forwarding is needed. The match stage
never chooses the line that the count stage writes in the same cycle, and a returned fill takes
the count stage for one cycle while the match stage waits.

Parameters and ports
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``READ_DISTURB``
     - 1
     - Read counters built in. With 0 the cache, its queue and its memory traffic are absent.
   * - ``RD_LINES``
     - 16
     - Cached beats of eight counts
   * - ``WB_SLOTS``
     - 4
     - Write-backs outstanding
   * - ``FILL_SLOTS``
     - 8
     - Fills outstanding
   * - ``TAP_DEPTH``
     - 16
     - Entries of each tap queue
   * - ``ROOT_HOLD``
     - 32
     - Cycles without a wear offer after one was taken
   * - ``SPARE_SLOTS``
     - 32
     - Spare slots per plane, as in the block manager

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``, ``i_running``
     - in
     - Configuration, block running
   * - ``i_tap_valid``, ``o_tap_ready``, ``i_tap``
     - in, out, in
     - ``[2]``, ``[2]``, ``wear_tap_t [2]``: completions of the host and collector ports,
       valid/ready
   * - ``i_erase_max``
     - in
     - Highest erase count of the block manager
   * - ``i_wear_valid``, ``i_wear_sb``, ``i_wear_erases``
     - in
     - Root of the wear tree
   * - ``o_mark_valid``, ``i_mark_ready``, ``o_mark_sb``
     - out, in, out
     - Refresh mark of a superblock, valid/ready
   * - ``i_refresh_valid``, ``i_refresh_sb``
     - in
     - Refresh candidate from the block manager, valid only
   * - ``o_info_req_valid``, ``i_info_req_ready``, ``o_info_req``, ``i_info_rsp_valid``,
       ``i_info_rsp``
     - out, in, out, in, in
     - Superblock of a spare block (``ppa_t`` with page 0, ``sb_info_t``), valid/ready request and
       valid-only answer in order
   * - ``o_maint_valid``, ``i_maint_ready``, ``o_maint``
     - out, in, out
     - Maintenance victim (``maint_req_t``), valid/ready
   * - ``o_mem_rd_req_*``, ``i_mem_rd_rsp_*``, ``o_mem_wr_req_*``, ``i_mem_wr_rsp_*``
     - out, in
     - Memory client ``MC_WEAR``
   * - ``o_log_*``
     - out
     - Error log source ``SRC_WEAR``

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/wear``) drives random completions on both taps, erase completions,
a DRAM model with random latency and injected error responses, random readiness of the mark and
maintenance channels, and a block manager model that keeps erase counts, the wear root, the
refresh flags and the candidate reports. Its own model of the counts in DRAM and of every flag
checks each mark, each offer and its kind, and at the end, after the cache is written back by
evictions, the count of every block touched.
