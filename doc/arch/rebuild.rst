mft_rebuild
-----------

The rebuild unit runs FORMAT, the walk of the valid-count recount and the power-loss rebuild.
``mft_rebuild_seq`` runs the seven rebuild steps in order through their sub-modules and hands the
new generation to the journal.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_cfg``
     - in
     - ``mft_cfg_t``
     - Geometry, ``max_lba``, ``region_base``, ``table_page`` and ``remap_page``
   * - ``i_running``
     - in
     - 1
     - Block state is running
   * - ``i_format_start``, ``o_format_done``
     - in, out
     - 1
     - Start pulse from the register file, done pulse back
   * - ``i_rebuild_start``, ``o_rebuild_done``
     - in, out
     - 1
     - Rebuild start and done pulse
   * - ``o_fatal``
     - out
     - 1
     - Pulse for the register file's ``i_fatal``
   * - ``o_mem_rd_req_*``, ``i_mem_rd_rsp_*``
     -
     - ``mem_rd_req_t``, ``mem_rd_rsp_t``
     - Read port of client ``MC_REBUILD``
   * - ``o_mem_wr_req_*``, ``i_mem_wr_rsp_*``
     -
     - ``mem_wr_req_t``, ``mem_wr_rsp_t``
     - Write port of client ``MC_REBUILD``
   * - ``o_job_*``, ``i_done_*``
     -
     - ``sched_job_t``, ``sched_done_t``
     - Scheduler port of client ``SC_REBUILD``
   * - ``i_init_done``
     - in
     - 1
     - The block manager has ended its clearing sweep
   * - ``o_free_push_*``
     - out
     - ``sb_t``
     - Erased superblocks into the free pool
   * - ``o_spare_wr_valid``, ``_plane``, ``_index``, ``_used``, ``_sb``
     - out
     -
     - Reverse spare table writes of FORMAT and rebuild, valid only
   * - ``o_report_valid``, ``i_report_ready``, ``o_report``
     - out, in, out
     - ``erase_report_t``
     - Erase failures and retirements of FORMAT to the error handler
   * - ``i_repair_busy``
     - in
     - 1
     - The error handler's ``o_busy``
   * - ``o_spare_busy``
     - out
     - 1
     - Reverse spare table writes may still come, the error handler's ``i_spare_hold``
   * - ``o_recount_start_valid``, ``i_recount_start_ready``, ``i_recount_wanted``,
       ``i_recount_done``
     - out, in, in, in
     - 1
     - Recount channel of the block manager
   * - ``o_restore_valid``, ``i_restore_ready``, ``o_restore``
     - out, in, out
     - 1, 1, ``sb_restore_t``
     - Superblock states restored by rebuild, and the retired state of a superblock without a
       block after FORMAT, into the block manager
   * - ``o_seq_set_valid``, ``o_seq_set``
     - out
     - 1, ``seq_t``
     - Sequence floor before the anchor hand-over, then the sequence restart of placement
   * - ``i_seq_head``
     - in
     - ``seq_t``
     - Sequence counter of placement
   * - ``o_anchor_format_valid``, ``i_anchor_fail``
     - out, in
     - 1
     - Start of the first anchor record after FORMAT, and the anchor's pulse that the remap names
       no anchor block, that both anchor blocks have failed, or that the generation list has no
       room for the new generation
   * - ``o_jrestart_valid``, ``o_jrestart_oldest``, ``o_jrestart_raise``, ``o_jrestart_floor``
     - out
     - 1, ``jpage_t``, ``jpage_t``, ``seq_t``
     - Restart of the checkpoint rounds with the oldest live J, the J of the newest round that
       the record pass found complete, and the sequence floor (the journal's ``i_restart_*``)
   * - ``o_anchor_load_valid``, ``o_anchor_load``
     - out
     - 1, ``anchor_load_t``
     - Lists of the newest anchor record for the journal's anchor sub-module, valid only
   * - ``o_anchor_gen_*``, ``i_anchor_gen_ready``, ``i_anchor_gen_done``
     - out, in, in
     -
     - New generation (number, first page) for the anchor, and the pulse once a record holds it.
       During FORMAT the pulse confirms the first record.
   * - ``o_gen_valid``, ``i_gen_ready``, ``o_gen``
     - out, in, out
     - 1, 1, ``jgen_t``
     - Generation start of the journal, with the hold
   * - ``o_hold_end_valid``, ``i_hold_end_ready``
     - out, in
     - 1
     - End of the journal's rebuild hold, ready once every record taken before it is durable
   * - ``o_xreq_*``, ``i_xrsp_*``
     -
     - ``xlate_req_t``, ``xlate_rsp_t``
     - Translation client ``XC_REBUILD``
   * - ``o_log_*``
     - out
     - ``log_entry_t``
     - Error log port of source ``SRC_REBUILD``

The unit is ``mft_rebuild`` with these sub-modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``mft_rebuild_remap``
     - Block remap reads of FORMAT, erase jobs, reverse spare table writes, one post per superblock
   * - ``mft_rebuild_walk``
     - Lookups of the recount walk
   * - ``mft_rebuild_seq``
     - Order of the seven rebuild steps, sharing of the scheduler and memory ports among them,
       hand-over to the journal, sequence restart, end of rebuild and its log
   * - ``mft_rebuild_anchor``, ``mft_rebuild_meta``, ``mft_rebuild_records``
     - Steps 1, 2 and the record pass of step 3 (see the section on the checkpoint and anchor
       sub-modules)
   * - ``mft_rebuild_power``
     - Sequencing of steps 4 to 6, scan array clearing and writes, sequence restart
   * - ``mft_rebuild_load``
     - Step 3 after the record pass: checkpoint slots and pairs collected in DRAM, READs of the
       copy that the newest pair of each segment and of both snapshots names, UNMAPPED over never-copied
       segments, snapshot entries for ``mft_rebuild_states`` (described with the checkpoint
       sub-modules of the journal)
   * - ``mft_rebuild_states``
     - Superblock states from the snapshot and the replayed records, capacities from the block
       remap, restores into the block manager
   * - ``mft_rebuild_replay``
     - Step 4: page index reads, page reads into the replay buffers, headers, UPDATE requests and
       deallocates of the records
   * - ``mft_rebuild_remap_replay``
     - Step 4: remap entry and reverse spare table writes of the grown bad block and block retired
       records
   * - ``mft_rebuild_scan``
     - Step 5: remap loads of the scan set, READ_OOB jobs, OOB checks, scan array writes
   * - ``mft_rebuild_order``
     - Step 6: scan array reads in order, UPDATE requests

Format
~~~~~~

A format runs three activities side by side. The table writer sends one beat a cycle with all
ones and full strobes from ``region_base + 4096 * table_page`` up, ``(max_lba + 7) / 8`` beats in
all, and counts the write responses. It keeps no limit of its own on outstanding writes (the AXI
manager's quota applies). The remap reader and the plane walk send the erase jobs, and a count
RAM records when each superblock is finished.

The remap reader reads, for superblocks 1 to ``superblocks`` - 1 in order and then for the rows of
the spare blocks (1,024 - ``spares`` to 1,023) when ``spares`` is not 0, the beats of the block
remap that hold the planes in use: for each channel in use the beat at byte
``1024 n + 64 channel`` from ``region_base + 4096 * remap_page``, and the beat after it when more
than four dies are in use. A beat holds the sixteen entries of four dies. The beats go into a
buffer of two rows (64 beats in a 1R1W RAM), addressed by the read tag, whose two halves the
reader and the plane walk take in turn, and reading runs at most one row ahead of the plane walk.
The AXI manager's read quota bounds the reads outstanding.

Once every beat of superblock n has arrived, the plane walk visits its planes in use, one a
cycle, channel fastest, then die, then plane, so that consecutive jobs go to different dies and
the scheduler keeps one erase in flight on every die. Each visit reads the buffer, picks the
entry in the next cycle and decodes it in the cycle after.

.. list-table:: Remap entry of superblock n
   :header-rows: 1

   * - Entry
     - Erase job
     - Reverse spare table write
   * - n
     - block n
     - none
   * - 1,024 - ``SPARE_SLOTS`` to 1,023, other than n
     - that spare block
     - plane, index 1,023 - block, used, superblock n
   * - ``0xFFFF``, a grown bad block (``0x8000`` plus the block) or any other value
     - none (plane absent)
     - none

A row of a spare block b sends no erase and posts nothing. An entry of ``0xFFFF`` there marks the
spare factory bad, and is written to the reverse spare table as (plane, index 1,023 - b, used,
superblock 0), so that the spare map never offers it. Any other entry leaves the spare free.

An erase job has class erase, page and slot 0, and ``ctx`` set to the superblock number. Jobs
wait in a four-entry FIFO, and a visit starts only when the FIFO has room for it and for the two
visits in the stages behind it, so the walk never stalls inside its pipeline. The plane walk
waits for ``i_init_done`` because a spare table write made during the block manager's clearing
sweep would be lost. The last visit of a superblock posts the number of its present blocks.

A 1,024 x 13 RAM holds, for each superblock, the posted count minus the finished erases, a posted
flag and a failure flag. It is cleared in the first 1,024 cycles of a format, before any erase is
sent. Posts and erase completions share one read-modify-write, posts first: a read in one cycle,
a write of the updated value in the next, with the value written in the previous cycle forwarded
when both name one superblock. Because erases of a superblock can finish before its post, the
count may go below zero until the post arrives. A superblock is finished when it is posted and
the count is zero. A finished superblock is pushed into a four-entry FIFO, marked as a
retirement when one of its erases failed, and as absent when it has no present block, in which
case it is finished at its post. Posts and completions are taken only while that FIFO has room for
two more. An entry of the FIFO leaves on ``o_free_push_*`` towards the free pool, as a retirement
on ``o_report_*``, or, when absent, as a restore on ``o_restore_*`` that sets the superblock
retired (state 7) with no erase, capacity or stamp. The rebuild sequencer drives the same port,
but only one of FORMAT and REBUILD runs after each reset.

Each erase completion other than clean or corrected is logged and reported on ``o_report_*``
with its superblock and plane. The report waits in a register, and completions are taken only
while it is empty. A retirement leaves the FIFO only while no report waits, so it always follows
the failures of its superblock. The error handler replaces each failed block and then pushes the
retired superblock into the free pool (see ``mft_errh``). ``o_spare_busy`` is high from the start
of a format while the count RAM is cleared or the remap reader and plane walk are active, and for
four cycles after, so that the last reverse spare table write has reached the spare map before
the error handler queries it.

FORMAT ends with the first anchor record. When every table write has its response, every
superblock is finished, the FIFO and the report register are empty and ``i_repair_busy`` is low,
``o_anchor_format_valid`` pulses and the journal's anchor writes its record (generation 0 at page
0, empty chain). ``o_format_done`` pulses in the cycle after ``i_anchor_gen_done``. Because the
record is started only after the last erase and repair, an anchor on NAND always follows a
finished format. An ``i_anchor_fail`` pulse gives a fatal pulse in every mode, so a FORMAT whose
record cannot be written ends in the failed state, and the anchor makes the LOG_FATAL entry.
While FORMAT runs, ``i_anchor_gen_done`` is not passed to ``mft_rebuild_seq``.

Valid-count recount
~~~~~~~~~~~~~~~~~~~

While the block is running and the block manager raises ``i_recount_wanted``, the unit offers a
start on the recount channel and holds it until it is taken. The walk starts in the next cycle.
It sends a LOOKUP on ``XC_REBUILD`` for every LBA from 0 to ``max_lba`` - 1 in order, one a cycle
when the engine takes it, with the low 16 bits of the LBA as cookie. Responses arrive in any
order. A 64-bit map marks the answered LBAs above the lowest unanswered one (low), and low moves
up by one a cycle over answered LBAs. LBA x is sent only while x - low is below 64, so at most 64
lookups are outstanding and every response finds its place in the map. The walk ends when every
LBA is sent and answered. No second start is offered while a walk runs.

Power-loss rebuild
~~~~~~~~~~~~~~~~~~

Rebuild follows the seven steps given under Units of later releases (``mft_rebuild``).
``mft_rebuild_seq`` starts them one after the other, each when the one before it has ended:

.. list-table::
   :header-rows: 1

   * - Phase
     - Sub-modules
     - Ends with
   * - Step 1
     - ``mft_rebuild_anchor``
     - The newest anchor record, its oldest live J and its lists
   * - Step 2
     - ``mft_rebuild_meta``, after the anchor has emitted its lists into it
     - The journal page index and the first missing page number E
   * - Step 3
     - ``mft_rebuild_records`` and the segment load, side by side
     - The loaded table, the snapshots, and every checkpoint pair taken
   * - Spare table
     - ``mft_rebuild_remap`` over the loaded block remap, erase jobs and posts dropped
     - The last reverse spare table write
   * - Anchor hand-over
     - ``mft_rebuild_anchor`` emits its lists again, with E as the first page of the new
       generation, into the journal's anchor
     - The anchor's pulse that a record holds the new generation
   * - Steps 4 and 5
     - ``mft_rebuild_power``, started with the anchor hand-over, and the generation start of the
       journal once the hand-over has ended
     - Every UPDATE of step 4 answered, every scan write answered, and the sequence restart
   * - Superblock states
     - ``mft_rebuild_states`` counts present planes from the end of replay, side by side with the
       scan, and restores once the scan has ended, while ``mft_rebuild_power`` waits before step 6
     - The last restore taken
   * - Step 6
     - ``mft_rebuild_power``
     - Every UPDATE of step 6 answered
   * - Step 7
     - The recount walk and the end of the journal's hold, side by side
     - The block manager's recount done and the hold end served

The block manager's reset sweep empties its reverse spare table and spare map, and without them
a slot on a spare block is counted in no superblock by the recount of step 7 and a used spare
could be claimed again. Once step 3 has loaded the block remap, the remap reader and plane walk of
FORMAT therefore run once more and write the reverse spare table. They hold the read port alone
(tags as in FORMAT), and their erase jobs and posts are dropped. A read of this rewrite answered
other than OKAY ends the rebuild in the failed state (End and errors). Replay adds the spares of the
block retired records after the snapshot (Block remap after a rebuild). ``o_spare_busy`` is high
from the rebuild start until the superblock states start their restores, so the error handler
takes no spare before the spare map holds every spare that the remap names.

``mft_rebuild_states`` is started with the rebuild, so its clearing is over long before step 3
offers snapshot entries, and it takes the superblock records of replay while step 4 runs. While
the anchor's lists go to the journal, after the snapshot entries and before replay, each
superblock of the metadata chain is also given to it as an open record of the metadata stream. A
chain superblock whose open record lies before J would otherwise come back free although it holds
programmed pages, and this way it comes back closed without summary in the metadata stream, which
keeps it out of the free pool and the collector's trees until truncation frees it. These open
records are marked as chain records, and no later record of replay changes the state in which a
chain superblock is restored. Replay can hold the erase of a chain superblock's previous life
while the open record of its current life never became durable (a torn metadata group), and the
newest anchor record lists the superblock only if truncation has not erased it since.
When step 2 finds no page (E equal to J), steps 4 to 6 are skipped. The recovered S_low is 1 and
the scan set is empty. No host group can be on NAND then, because a host superblock is named only
after a durable page.

Anchor groups and the metadata groups of journal pages that never became durable can lie on NAND
with numbers above everything that steps 4 to 6 see, because the chain read takes such a page's slot
but not its records. The anchor search reads slot 0 of each page of an anchor group, and the 11 pads
carry the 11 numbers after the record slot. A torn record program can leave the record page
unreadable and a later page of the wordline readable, so pads count as well. The open superblocks of
the scan set are read only after the hand-over, and their numbers can lie above all of these. The
floor is therefore the largest of 12 above the highest number in a trusted anchor or pad OOB of the
anchor blocks, one above the highest number in a trusted OOB that the chain read of step 2 has read
(0 when it read none), and the scan window above the S_low of the last page (that page's header as
the record pass of step 3 read it). The window is ``SCAN_ENTRIES``, but at most 2^23, because the
records of the hold are kept within 24 bits of the recovered S_low. A scanned host slot above the
window sets ``o_error``, so no slot that the rebuild keeps can carry a number from the floor up.
When steps 4 to 6 are skipped, the window term is 0. The floor is registered while step 3 and the
spare table run.

The anchor hand-over record and the journal pages of step 4 are sealed before the restart. In
the cycle the journal hand-over ends, ``o_seq_set_valid`` therefore pulses with the floor, and
they take numbers from there. The restart is the larger of the restart of ``mft_rebuild_power``
and the floor raised to ``i_seq_head``, which is registered one cycle late. When steps 4 to 6 are
skipped, it is the raised floor alone.

The steps share the unit's scheduler and memory ports. A request port is granted to one
sub-module at a time, by fixed priority, and the grant is held while the request waits. The read
requests of every sub-module pass a two-entry queue ahead of the grant and another behind it, so a
read leaves the read port two cycles after it is offered at the earliest. Every
completion and response is taken at once, except a completion of steps 4 to 6, which waits for
their ready. They are routed by range:

.. list-table::
   :header-rows: 1

   * - Range
     - Steps 1 to 3
     - Steps 4 to 7
   * - ``ctx`` bits 31:30 ``10``
     - Anchor search
     -
   * - ``ctx`` bits 31:30 ``11``
     - Chain read, then record pass
     -
   * - ``ctx`` bits 31:30 ``01``
     - Segment load
     -
   * - ``ctx`` bits 31:30 ``00``
     -
     - ``mft_rebuild_power``
   * - Read tags ``0x00`` to ``0x3F``
     -
     - ``mft_rebuild_power``
   * - Read tags ``0x40`` to ``0x7F``
     - Chain read, then record pass
     - ``mft_rebuild_states``
   * - Read tags ``0x80`` to ``0x9F`` and ``0xC0``
     - Anchor search
     -
   * - Read tags ``0xA0`` to ``0xBF``
     - Segment load
     -
   * - Write tags ``0x00``, ``0x40``, ``0x80`` to ``0x9F`` and ``0xC0``
     - Chain read (``0x40``), segment load (``0x80`` to ``0x9F``)
     - ``mft_rebuild_power`` (``0x00``), ``mft_rebuild_remap_replay`` (``0xC0``)

The translation client ``XC_REBUILD`` carries the UPDATEs of steps 4 and 6 and then the lookups
of the recount walk, which is the walk the block runs while it is running.

Block remap after a rebuild
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Firmware writes the factory remap before REBUILD, and the block remap that the block leaves is
rebuilt in two parts. Step 3 loads the block-remap snapshot of the newest checkpoint round whose
snapshot pair is durable and writes it over the remap area (Segment load of rebuild in the
checkpoint section). Without such a round the remap stays as firmware wrote it. Replay in step 4
then applies every grown bad block and block retired record from J on, in journal order, which
gives the remap as it stood at the last durable page. Every remap change after the snapshot's
J is such a record, and a change that the snapshot already holds is written again with the same
value. The replacements of FORMAT are journaled in the first journal page and are held by every
block-remap snapshot, so they come back by replay until the first round has completed and by the
snapshot after it. Both depend on the chain read finding every durable page, which it can only do
when every replaced-plane entry of the anchor record is written over the remap first.

.. list-table:: Records applied by replay
   :header-rows: 1

   * - Record
     - Remap entry (superblock, plane)
     - Reverse spare table
     - Superblock states
   * - Grown bad block
     - ``0x8000`` plus the block
     - none
     - none
   * - Block retired, a spare block
     - the spare block
     - (plane, 1,023 - spare, used, superblock) when the spare is one of the top ``SPARE_SLOTS``
       blocks
     - none
   * - Block retired, no spare left
     - ``0xFFFF``
     - none
     - none
   * - Block retired, plane ``0x1FF``
     - none
     - none
     - state retired

``mft_rebuild_remap_replay`` takes one record at a time from replay's event port. It writes the
entry as one beat with a two-byte strobe at byte ``2 (512 superblock + plane)`` of the remap
(write tag ``0xC0``) and takes the record only when the write has been answered, so replay, and
with it the scan, ends only once DRAM holds every entry. A write answered other than OKAY sets the
error bit of step 4. The spare of a block retired record is written to the reverse spare table
whatever the answer, because it was claimed before the cut. Records are rare, so the round trip
of each is not hidden.

A whole-superblock retirement keeps the superblock out of the free pool after the rebuild unless
a later record opens or erases it. The error handler returns a retired superblock to the pool
once its failed blocks are replaced, and that push is not journaled, so a retirement after the
last durable page may keep a superblock out that had already been returned. This costs one
superblock of capacity until the next FORMAT. It is never returned without its replacements,
which could leave a block that failed its erase in the pool.

The steps read NAND through the remap as it stands when they run:

.. list-table::
   :header-rows: 1

   * - Reader
     - Remap used
   * - Anchor search (superblock 0)
     - Firmware's remap
   * - Chain read of step 2
     - Firmware's remap with the anchor's replaced-plane entries written over it
   * - Segment load of step 3
     - The same (the copy pages are read by the PPA of their slots)
   * - Scan of step 5
     - Snapshot and replayed records
   * - Superblock states (capacity), block manager and every later erase or program
     - Snapshot and replayed records

The anchor search, the chain read and the scan read a grown bad block as well (``0x8000`` plus
the block), because the pages it holds from before the program failure are still valid. The
capacity leaves it out, as the block manager does.

The snapshot cannot be loaded before the chain read, because its place on NAND is known only from
a durable pair of the record pass, which reads the journal pages that the chain read has found.
The chain read therefore takes the blocks of the chain superblocks from the newest anchor record.
Before its first remap read it writes every replaced-plane entry of the record over the remap,
so each plane of a chain superblock names the block it had when the superblock joined the chain:
its own block where the record lists nothing, or the listed block. A grown bad block is listed as
its block, so the pages it holds from before the program failure are read. The snapshot load of
step 3 and the replay of step 4 then write over these entries as they write over firmware's.

Journal hand-over
~~~~~~~~~~~~~~~~~

The new generation is one above the newest generation that the anchor record lists, and its
first page is E. Once step 3 has ended, the anchor's lists go to the journal's anchor on
``o_anchor_load_*``, the state entry first, and the new generation follows on ``o_anchor_gen_*``.
A chain entry placed before the superblock that holds the location of the first copy of the
record pass's newest complete round leaves with ``block`` set and the highest page that the chain
read indexed in it plus one as ``page`` (J when it has none, and at most E), counted by chain
place. Every other
chain entry leaves with ``block`` clear, and so does every entry when no round was found or the
location lies on a spare block (a block number at or above ``GEO_SUPERBLOCKS``).
``mft_rebuild_power`` is started in the cycle the spare table ends, so its header and page reads
run while the anchor writes its record. Its superblock records are taken only once the lists have
gone out, which keeps them behind the chain records. The generation start is offered only after
``i_anchor_gen_done`` has pulsed, so no journal page of the new generation can be written, and no
UPDATE sent, before an anchor record lists it. An ``i_anchor_fail`` pulse instead (the generation
list is full) gives ``o_fatal``, and the anchor makes the LOG_FATAL entry. Once the pulse has come
and ``mft_rebuild_power`` has raised ``o_recovered``, the generation start ``o_gen`` (the new
generation, first page E, the recovered S_low and scan set, hold set) is offered. In the cycle it is taken, ``o_jrestart_valid`` pulses
with J, and the records of steps 4 and 6 are let through from the next cycle on.

``mft_rebuild_power`` raises ``o_scanned`` when the scan has ended and every scan write has its
response, with the sequence restart on ``o_seq_restart``, and holds step 6 until ``i_order_go``.
In the cycle ``o_scanned`` is first seen, ``o_seq_set_valid`` pulses with the restart and the
superblock states start their restores, so every metadata group after the rebuild takes numbers
above every number found on NAND, and the metadata stream finds free superblocks for the pages of
step 6. ``i_order_go`` rises when the last restore has been taken. When step 6 has ended,
``o_hold_end_valid`` is raised and held until taken. The journal answers it once every page
holding a record of steps 4 and 6 is durable. Until then every page the journal writes carries
the recovered S_low and scan set.

End and errors
~~~~~~~~~~~~~~

``o_rebuild_done`` pulses when step 7 has ended and the rebuild's log entry, if any, has been
taken, so ``ENABLE`` can be set only after every record of step 6 is durable. An error flag of
any step (the chain read, the record pass, the segment load, the reverse spare table rewrite,
steps 4 to 6 or the superblock states) does not stop the rebuild. The steps run to their end, and
one ``LOG_REBUILD_ERROR`` entry gives the steps that reported an error as a mask in its LBA field
(bit n for step n).

.. list-table:: Mask bits of ``LOG_REBUILD_ERROR``
   :header-rows: 1

   * - Bit
     - Set by
   * - 2
     - The chain read of step 2
   * - 3
     - The record pass and the segment load of step 3
   * - 4
     - Steps 4 to 6 (``o_error`` of ``mft_rebuild_power``)
   * - 7
     - The superblock states

Three faults end the rebuild in the failed state instead, with ``o_fatal`` and a ``LOG_FATAL``
entry in place of the done pulse: an anchor search that finds no record, a copy named by a durable
pair that the segment load could not load (``o_lost``, a location slot that does not read), and a
remap read of the reverse spare table rewrite answered other than OKAY. A copy that is not loaded
leaves its part of the table or snapshot undefined. A failed remap beat gives its planes no
reverse spare table entry, so a spare it names could be claimed a second time. The rewrite runs
to its end, and the rebuild stops before the anchor hand-over, so nothing of the new generation
reaches NAND.

A journal page whose slot holds a trusted OOB but whose READ fails also ends the rebuild in the
failed state, because the page may hold durable records and a later page may name superblocks that
already hold data. The ``o_lost`` flag of each reader gives it, and the rebuild stops at the end
of that step:

.. list-table::
   :header-rows: 1

   * - Step
     - Flag
     - Rebuild stops
   * - 2
     - ``o_lost`` of ``mft_rebuild_meta``
     - After the chain read, before step 3
   * - 3
     - ``o_lost`` of ``mft_rebuild_records``
     - After the reverse spare table rewrite, before the anchor hand-over
   * - 4
     - ``o_lost`` of ``mft_rebuild_power``
     - At the done pulse of ``mft_rebuild_power``, which comes once replay has ended, with no
       scan and no step 6

A failure in step 4 comes after the anchor hand-over, so the new generation is on NAND with no
page of its own. A later rebuild reads the same pages from J again.

The UPDATEs of step 4 carry cookie ``XL_COOKIE_REPLAY``, and the journal takes no record of
them. The pages they come from stay live, because the oldest live J stays at the J that rebuild
replayed from until a checkpoint round has ended after the rebuild and the durable S_low has
reached placement's S_low at the end of the hold (Checkpoint rounds in the journal's section),
or rises only to the J of a round whose copies already hold the pages below it, once the durable
S_low has reached the sequence floor. That round's copies hold every change of step 4 in the table, and
from then on no replayed deallocate lies at or above the S_low that a later rebuild recovers. Were they journaled again, every rebuild would append all records from J
to the new generation, including those that earlier rebuilds had appended, so a run of cuts that
each came before the first round after a rebuild had ended would grow the live journal with every
rebuild until the metadata superblocks took the whole free pool. The UPDATEs of step 6 are journaled, because the slots they come from are in no
journal page.

Steps 4 to 6
~~~~~~~~~~~~

``mft_rebuild_power`` runs steps 4 to 6. It is started with J, the page number replay starts
from, and the first missing page number, both found in step 2, and ends with one done pulse and
the sequence number at which the counter restarts. Step 2 leaves the PPA of every page from J up
to the first missing number in the journal page index.

.. list-table:: Ports of ``mft_rebuild_power``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_start``, ``i_first_page``, ``i_end_page``
     - in
     - 1, ``jpage_t``, ``jpage_t``
     - Start pulse with J and the first missing page number, which must differ
   * - ``o_recovered``, ``o_slow``, ``o_scan_set``
     - out
     - 1, ``seq_t``, ``scan_set_t``
     - Level, S_low and scan set of the last page header are known (held until the next start)
   * - ``o_replayed``
     - out
     - 1
     - Level, replay has ended, so every superblock record has left and DRAM holds every remap
       entry of replay (low again once the done pulse has passed, and never high with ``o_lost``)
   * - ``i_records_open``
     - in
     - 1
     - Level, the journal has taken the new generation with the held S_low and scan set. It must
       stay high until the next reset.
   * - ``o_scanned``, ``i_order_go``
     - out, in
     - 1, 1
     - Level, the scan has ended and the restart is valid. Step 6 starts only with
       ``i_order_go`` high.
   * - ``o_done``, ``o_error``, ``o_seq_restart``
     - out
     - 1, 1, ``seq_t``
     - Done pulse, with the error flag and the restart value valid in that cycle
   * - ``o_lost``
     - out
     - 1
     - Level, a page READ of replay failed (low again at the next start)
   * - ``o_mem_rd_req_*``, ``o_mem_wr_req_*``
     -
     - ``mem_rd_req_t``, ``mem_wr_req_t``
     - Index, replay buffer, remap and scan array reads, array clearing and entry writes
   * - ``o_job_*``, ``i_done_*``
     -
     - ``sched_job_t``, ``sched_done_t``
     - Page reads of replay and READ_OOB jobs of the scan
   * - ``o_xreq_*``, ``i_xrsp_valid``
     -
     - ``xlate_req_t``
     - UPDATE requests of steps 4 and 6
   * - ``o_event_valid``, ``i_event_ready``, ``o_event``, ``o_event_base``
     - out, in, out, out
     - 1, 1, 64, ``seq_t``
     - Superblock records of replay in journal order, with the sequence base of their page
   * - ``o_log_*``
     - out
     - ``log_entry_t``
     - LOG_SCAN_SKIP entries

The rebuild area at ``REBUILD_PAGE`` holds three parts.

.. list-table::
   :header-rows: 1

   * - Pages
     - Content
   * - 0 to 63
     - Journal page index: the 32-bit PPA of page number p at byte ``4 (p mod 65,536)``
   * - 64 to 71
     - Eight replay buffers, read into by handle ``REGION_HANDLE_BASE + REBUILD_PAGE + 64 + b``
   * - 72 on
     - Scan array, ``SCAN_ENTRIES`` entries of 8 bytes

.. list-table:: Parameters of ``mft_rebuild_power``
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``SCAN_ENTRIES``
     - 16,777,216
     - Entries of the scan array, a power of two (128 MiB of DRAM)
   * - ``SCAN_DEPTH``
     - 1,024
     - READ_OOB jobs outstanding
   * - ``ORDER_DEPTH``
     - 32
     - Scan array reads outstanding in step 6

Replay reads the last page (the first missing number minus one) for its header alone, and then
every page from J up in order. Page k of that sequence goes to replay buffer k mod 8, which it
takes once the page before it in that buffer has been read out. A page is started by a read of
its index beat, whose answer sends a READ job (class metadata, ``ctx`` the buffer) into the
buffer. The beats of the pages whose READ has completed are read in page and beat order with up
to 32 reads outstanding, land in a 32-beat reorder RAM addressed by the read tag, and leave it in
order through a four-entry FIFO. The header page is read to beat 1. Any other page is read on
until its beat 1 has been parsed, and then only up to beat 1 + ceil(n / 4) for its record count
n. Beats already requested beyond that are drained and passed over. A beat leaves the RAM only
once the next beat of its page has been requested or its page has no more beats to request, so
the last beat of each page is known. Index reads go before beat reads, and a read that is not
taken is offered again before any other.

Every UPDATE of steps 4 and 6 waits for ``i_records_open``, because the journal must take the new
generation (Rebuild generations in the journal's section) before it takes any record. The
recovered S_low and scan set that the generation carries are on ``o_slow`` and ``o_scan_set``
from the cycle ``o_recovered`` rises.

Beat 0 of a page must hold the journal magic and the expected page number, and gives the
sequence base. Beat 1 gives the record count, and, for the last page, the sequence head at seal,
S_low and the scan set. The records of the later beats, up to the record count, leave one a
cycle. A mapping delta becomes an UPDATE of its LBA to its entry, and a
deallocate an UPDATE to UNMAPPED (both with cookie ``XL_COOKIE_REPLAY``) with the low 24 bits of its number (sequence base plus offset) in
``expected[23:0]``, and is pushed into a four-entry FIFO towards the scan array. A superblock
open, close, erase or parked record, a grown bad block and a block retired record leave on
``o_event_*`` with the page's sequence base, for the superblock states and the remap. Other
records are passed over. A mapping delta or deallocate whose LBA is at or above ``MAX_LBA``, and
a grown bad block or block retired record whose superblock is at or above ``GEO_SUPERBLOCKS``, is
passed over too and sets ``o_error``, because it would address DRAM outside the table or the
remap. Such a record can come from a page that was programmed before its records were written. The
limits are compared for every lane as the beat leaves the FIFO and kept with the records. Replay
ends when every page has been
parsed, every UPDATE has its response and every deallocate has been taken.

Entry i of the scan array is the 64-bit word at byte ``8 i``: bits 31:0 hold the LBA
and bits 63:32 the new mapping entry (a PPA, or UNMAPPED for a deallocate). Entry i stands for
sequence number S_low + i. An entry whose LBA is at or above ``0xF000_0000`` is empty. DRAM holds
nothing useful after a power cut, so the array is cleared to all ones from entry 0 up, but only
as far as the entries of this rebuild reach. The cleared part grows in steps of 256 beats (1,024
entries). An entry whose beat lies at or above the end of the cleared part is held, and the end
moves to the next multiple of 256 beats above that beat. Its clears are sent one full beat a cycle,
ahead of any entry write, and the entry is written once every write sent so far has its response.
No entry is written into a beat, and step 6 reads no beat, before that beat has been cleared in
this rebuild. A deallocate at or above S_low becomes the entry (LBA, UNMAPPED) at its index. The
scan starts once replay has ended.

Step 5 visits the places of the scan set in order and skips invalid places. For each superblock it
reads the 32 remap beats that hold its 512 planes, at most 32 outstanding, into a 32 x 256 RAM, and
then sends a READ_OOB job (class metadata, ``ctx`` 0) for every slot of every present block up to
the last page of the block. Present means bits 15:10 of the remap entry are zero or carry the
grown bad mark, which takes in a grown bad block (Block remap after a rebuild). The visit order
is page outermost, then plane, then slot, then die, then channel fastest, so consecutive jobs go to different dies and each die keeps
its four reads in flight. Each visit reads the remap RAM, selects the entry in the next cycle and
pushes the job in the cycle after into a four-entry FIFO. A visit starts only when the FIFO has room
for it and for the two visits behind it, and while fewer than ``SCAN_DEPTH`` jobs are outstanding.
The remap of the next superblock is loaded after the last visit of the previous one.

Completions are taken in any order, one a cycle, and pass three stages: take, check and write.
The check computes the OOB CRC and the index (sequence number minus S_low) side by side. A slot is
a trusted host slot when its status is clean or corrected, its CRC matches, its kind is data, its
stream is hot or cold and its LBA is below ``MAX_LBA``. Such a slot at or above S_low is written
as (LBA, PPA) at its index with the eight byte strobes of the entry. A completion with any other
status is logged as LOG_SCAN_SKIP with the PPA and adds nothing, so the write in that slot is
lost and its LBA keeps its previous copy. Every readable slot whose CRC matches, of any kind,
takes part in the highest sequence number found. The scan ends when every job has completed and
every array write has its response.

Step 6 reads the array beats from 0 to the beat of the highest index written, with up to
``ORDER_DEPTH`` reads outstanding. A read's tag is its beat number modulo ``ORDER_DEPTH``, the
beat lands at that place of a reorder RAM, and beats leave the RAM in order through a four-entry
FIFO. Every entry that is not empty becomes an UPDATE on ``XC_REBUILD`` with the entry's LBA and
new entry, at most one a cycle. Its ``expected[23:0]`` carries the low 24 bits of the entry's
sequence number (S_low plus the index), from which the journal rebuilds the number of a
deallocate record. Because the engine applies the requests of one entry in the order
it takes them, the last change of each LBA is its write or deallocate with the highest sequence
number. The step ends when every UPDATE has its response.

A page READ that completes other than clean or corrected raises ``o_lost``. Its buffer still holds
what was there before, so from then on no beat is parsed: no record leaves, ``o_recovered`` does
not rise when it is the header page, and every later page is read only to beat 1. Once replay
has ended with ``o_lost`` high, the scan and step 6 are skipped and the done pulse follows.

``o_seq_restart`` is the larger of the page's sequence head and one above the highest sequence
number found. Any DRAM response other than OKAY, a page read that is not clean or corrected, a
page without the magic or with another page number, a record passed over for its LBA or
superblock, and an index at or above the scan window
(``SCAN_ENTRIES``, at most 2^23) set ``o_error``, since the rebuilt table could then miss a write. The steps still run to their
end.

Superblock states
~~~~~~~~~~~~~~~~~

``mft_rebuild_states`` keeps one entry per superblock in a 1,024-word RAM (known flag, state,
stream, no-summary flag, erase count and close stamp), which it clears in its first 1,024 cycles
after ``i_start``. It then takes the entries of the superblock-table snapshot, one a cycle, and
the superblock records of replay with the sequence base of their page, one every two cycles (a
read in one cycle, the write in the next). A snapshot entry sets the whole entry. The records
change the entry they name:

.. list-table::
   :header-rows: 1

   * - Record
     - Change
   * - Superblock open
     - state open, the record's stream, no-summary flag cleared
   * - Superblock close
     - state closed, close stamp the page's sequence base
   * - Superblock erase
     - state free, the record's erase count
   * - Superblock parked
     - state parked
   * - Block retired with plane ``0x1FF``
     - state retired

Other records change nothing. The close record holds no stamp, so the page's sequence base stands
in for it, which is at or below the real stamp and makes the superblock look older to the
cost-benefit policy.

The present planes are counted once the remap is final, which is when ``i_count`` (the
``o_replayed`` level of ``mft_rebuild_power``) or ``i_finish`` is first seen, so the count runs
side by side with the scan. For superblocks 1 to ``GEO_SUPERBLOCKS`` - 1 in order, the unit reads
the remap beats of the channels in use (beat ``2 channel + half``, with half 1 only when more than
four dies are in use), one a cycle. Two superblocks can be read at a time, each in a slot of its
own named by bit 5 of the read tag, and the beats of a superblock may arrive in any order. The
present planes of the dies in use are counted as the beats arrive, and the count of each
superblock is written into a 1,024-entry RAM when its last beat has arrived.

After ``i_finish``, and once every count is written, the unit visits superblocks 1 to
``GEO_SUPERBLOCKS`` - 1 in order, reads the entry and the count of each in one cycle, forms the
restore in the next, and offers it to the block manager in the cycle after, with the capacity
(present planes x (``GEO_PAGES`` - 3) x 4) and the state below.

.. list-table::
   :header-rows: 1

   * - Entry
     - Restored state
   * - Named by a chain record
     - closed without summary, metadata stream
   * - Any other known entry with no plane present
     - retired, so that the collector never takes it and no erase returns it to the free pool
   * - Metadata stream, in any state other than free
     - closed without summary, relocation stream
   * - Open or erasing
     - closed without summary
   * - Victim
     - closed, or closed without summary when its flag is set
   * - Unknown (neither in the snapshot nor in a record)
     - free, or retired when no plane is present
   * - Any other
     - as it is

An unknown superblock can only be one that FORMAT left free and nothing has touched since, because
the snapshot of a completed round names every superblock. It comes back with erase count 1, the
erase of FORMAT, or 0 when it is retired. A remap read other than OKAY sets ``o_error``.

A metadata superblock that no chain record names has been dropped from the chain by an anchor
record, and power may have been cut before its truncation erase ended, so some of its blocks can
still hold pages. It is therefore restored as a victim in the relocation stream. The recount
gives it a valid count of 0, so the collector erases it without a slot scan before it enters the
free pool. Such a superblock is never unknown, because a chain superblock loaded by a rebuild is
truncated only after a checkpoint round has completed after that rebuild (Anchor, in the
journal's checkpoint section), and the snapshot of that round names it in the metadata stream.

Errors
~~~~~~

An erase completion with any status other than clean or corrected is logged as LOG_ERASE_FAIL
with the block's PPA and repaired by the error handler as described under Format. A write
response other than OKAY, or a remap read answered other than OKAY, lets the format run to its
end and then replaces the anchor record and the done pulse with a fatal pulse and a LOG_FATAL
entry. The beat of a failed remap read is taken as all planes absent, so no block it names is
erased.
