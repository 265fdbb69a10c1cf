mft_journal_ckpt and mft_journal_anchor
---------------------------------------

Two sub-modules of the journal keep what the journal pages alone cannot: the checkpoint copies
of the table, the superblock-table and block-remap snapshots, the anchor in superblock 0, and
the truncation of metadata superblocks. Their on-NAND formats are in the interface specification,
section Journal formats.

Checkpoint rounds
~~~~~~~~~~~~~~~~~

``mft_journal_ckpt`` starts a copy once the journal core's open page number has moved
``CKPT_INTERVAL`` pages past its value at the previous start (one page per sealed page) and that
copy has ended. While ``i_pool_low`` is set (free count at or below ``RESERVE``) a move of one
page is enough. A sealed page is still needed, so a drive with no record traffic starts no copy
however low the pool is. The first round after a rebuild is the exception. Every chain
superblock that the rebuild loaded without a stamp of its own waits for that round, and every cut
adds a metadata superblock to the chain, so while ``i_pool_low`` is set the copies of that round
start without a sealed page. The copy records the open page as J and works through one of three
kinds, in round order: a table segment, the superblock-table snapshot, the block-remap snapshot.

A table segment copy sends one ``XOP_WALK`` per table page on ``XC_JOURNAL``, with the page's
place in the segment as cookie. The next walk goes only once the previous one has answered,
because the translation engine runs one walk at a time and holds a second one at the head of its
input, where it would stall the requests of every other client. Each answer sets a bit in a 64-bit map.
Table pages go out as checkpoint slots in tag order, one a cycle, each as soon as its own walk
has answered, so the walks and the programs overlap. The
slot handle is ``REGION_HANDLE_BASE + TABLE_PAGE + page`` and the tag goes in ``aux``. The last
slot of a copy carries ``last``, which seals the metadata group behind it.

The superblock-table snapshot reads the block manager's snapshot port, superblock 0 upwards, one a
cycle, packs two answers into a 256-bit beat and writes each beat to the snapshot pages of journal
staging. A beat place in a four-entry queue is reserved when the read of its even entry is sent,
so the valid-only answers always find room. The pages go out as slots once every write has its
response. A write answered other than OKAY ends the copy without a record, and the round tries
the snapshot again at its next start. The block-remap snapshot sends the remap pages as slots at
once.

A completion names its copy by the first one that arrives, whose PPA goes into the location
record. Once every page of the copy has completed, the done and location pair is offered to the
journal core. When the pair of the block-remap snapshot is taken, the round ends. The oldest live
J becomes the J of the round's first copy only once the journal page holding that pair is durable,
because a power loss before then leaves the newest durable records naming the previous round.
That page is the one open three cycles after the take, because the core places the pair two
cycles after taking it and keeps its page open until the pair is complete. For the first round
after a rebuild, ``o_seal_want_*`` asks the core to seal that page at once, because the loaded
chain superblocks wait for it.

The move also waits until the durable S_low is at or above the deallocate floor that the core gave
when the round's first copy started (one above the highest deallocate number taken before it).
Rebuild places every replayed deallocate at or above the recovered S_low among the host slots of
its scan, and a scanned write older than the deallocate would otherwise be mapped again when the
deallocate lies below the J that rebuild replays from. While a rebuild hold is active the floor
reads as all ones, and a round that started then takes the floor again once the hold has ended.
The deallocates that rebuild replays are not journaled again, and those of its step 6 can lie
below the first J of the round after it. All of them are below the sequence restart, so the
hold end raises the floor to placement's S_low.

.. list-table:: Ports of ``mft_journal_ckpt``
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_restart_valid``, ``i_restart_oldest``
     - in
     - Pulse after FORMAT (oldest J 0) or rebuild (oldest J replayed from). The round starts
       again at segment 0. Given only while no copy runs.
   * - ``i_restart_rebuild``
     - in
     - With the restart, set when it follows a rebuild
   * - ``i_restart_raise``, ``i_restart_floor``
     - in
     - With the restart, the J of the newest round that the rebuild found complete (equal to
       ``i_restart_oldest`` when none is above it) and the rebuild's sequence floor
   * - ``i_run``
     - in
     - Copies may start
   * - ``i_pool_low``
     - in
     - Free count at or below ``RESERVE``. Copies start at every sealed page, and those of the
       first round after a rebuild without one.
   * - ``i_open_page``
     - in
     - The journal core's open page number (``page_open``)
   * - ``i_durable_pages``
     - in
     - The journal core's durable page count (pages below it are durable)
   * - ``i_durable_slow``, ``i_dealloc_floor``
     - in
     - The journal core's durable S_low and its deallocate floor
   * - ``o_oldest_live``, ``o_busy``
     - out
     - Oldest live J, and a copy in progress
   * - ``o_seal_want_valid``, ``o_seal_want_page``
     - out
     - While the end of the first round after a rebuild waits to be durable, the page bound that
       the core seals (one above the page of the round's last pair)
   * - ``o_rec_*``
     - out
     - Done and location pair (``jckpt_rec_t``), valid/ready
   * - ``o_xreq_*``, ``i_xrsp_*``
     - out, in
     - Walks on ``XC_JOURNAL``, one outstanding
   * - ``o_slot_*``, ``i_slot_done_*``
     - out, in
     - Checkpoint slots (``jmeta_slot_t``) valid/ready, their completions (``jmeta_done_t``)
       valid only
   * - ``o_sbt_req_*``, ``i_sbt_rsp_*``
     - out, in
     - Snapshot reads of the block manager, answered in order
   * - ``o_mem_wr_req_*``, ``i_mem_wr_rsp_*``
     - out, in
     - Snapshot beats, tag ``0x80``

Anchor
~~~~~~

``mft_journal_anchor`` holds the generation list and the chain as two 64-place circular lists in
flip-flops, with the place, block and anchor number of the next record. Changes wait until the
unit is idle, and then one is applied a cycle: a new generation, a metadata superblock opened by
placement (from a four-entry queue), or the truncation of the oldest chain entry. A generation
that no longer covers the oldest live J is dropped from the head in idle cycles, without a record
of its own. Once no change is left, a record starts. A new generation with the first page of the
newest one overwrites it, and one that finds all 64 places taken is dropped with an ``o_fail``
pulse and a LOG_FATAL entry.

After a power cut ``mft_journal_ckpt`` holds oldest J 0 until rebuild restarts the rounds, and
that restart comes only once a record lists the new generation. The anchor therefore takes the J
that rebuild replays from as soon as the state entry is loaded. Otherwise that record would carry
J 0, and a cut before the next record would make the following rebuild replay nothing and
truncate the chain at once, because every loaded stamp would then be at most J.

The replaced-plane list is a circular list of 1,024 entries in a RAM (``mft_ram_1r1w``), in chain
order, with the count of each chain place in flip-flops. An open is taken only when the list has
room for a whole row of the planes in use (the limit is registered from the geometry). The unit
then reads the remap beats of the new superblock one at a time (tag ``0xC2``), for the channels
and dies in use, and appends the listed lanes of each beat one a cycle, lowest lane first. The
record starts only after the last beat. A truncation drops the head place's count from the head
of the list. Rebuild's load gives the entries of the newest record as load entries of their own
after the chain.

A record first erases its block when it is the first after FORMAT or a rebuild, or when the
previous block is full. It then builds the anchor page a beat a cycle into a four-entry write
queue, all 128 beats, with the CRC-32C carried from beat to beat by a 256-bit step
(``mft_journal_anchor_crc``) and placed in beat 127. A beat of the replaced-plane list first
gathers its eight entries from the list RAM, one a cycle. Once every write has its response, the record
goes to placement as a stream slot of kind anchor with the PPA in ``aux``. Its completion confirms
every change the record holds: each metadata superblock it added is announced on ``o_named_*``,
a new generation on ``o_gen_done``, and a removed superblock is handed to the truncation engine.
That hand-off is valid/ready and is held until the engine takes it.
A write answered other than OKAY builds the page again.

Each anchor block has a failed flag, cleared by FORMAT and by rebuild's load and set by the remap
read when the entry carries the grown bad mark. A failed erase (logged as ``LOG_ERASE_FAIL``) or a
record completion marked failed sets the flag of its block. The record then keeps its lists and
anchor number, moves to wordline 0 of the other block, erases it and programs the page again. When
the block in use is full and the other block has failed, the same block is erased again. When
both flags are set, the unit logs ``LOG_FATAL``, pulses ``o_fail`` and writes no record until the
next FORMAT or load. Rebuild turns that pulse into the fatal state in every mode, so a FORMAT
waiting for its record ends there.

Truncation follows where metadata pages land. Each chain entry keeps a stamp, which every
completion of a journal or checkpoint page sets to the open page number plus one (at least the
journal page's own number plus one).
The fill point is the chain entry receiving pages, and a completion on a block below
``GEO_SUPERBLOCKS`` other than the fill entry's own moves it one place on. Completions on spare
blocks count for the fill entry, which can only make its stamp larger than the truth. The oldest
entry is truncated when the chain holds at least two, the fill point has moved past it and its
stamp is at most the oldest live J. Entries loaded by rebuild take the stamp that the chain load
gives when its ``block`` field is set. Rebuild sets it for the entries placed before the
superblock holding the location of the first copy of the newest round that its record pass found
complete, with the highest page that the chain read indexed in the entry plus one (the
rebuild's J when it indexed none), at most the first page of the new generation. The snapshots of
that round were written after such an entry was opened, so they name it. The journal sets
``i_trunc_hold`` from a rebuild's state entry until its hold has ended, and no entry is truncated
while it is set, because the superblock states restore every loaded entry late in the rebuild and
would take a truncated one out of the free pool again. Every other loaded entry takes the first page of the new generation, or one
above the J that rebuild replays from when that page equals it, and is truncated only after a
round following the rebuild, whose snapshot names it.

``mft_journal_anchor_trunc`` erases one truncated superblock at a time. It reads the remap beats
of the superblock, one per channel in use (two with more than four dies), with the beat position
in the tag, since reads return in any order. A walk over each beat sends one erase job per present
plane of a die in use on ``SC_JOURNAL`` (``ctx`` the superblock, bit 31 clear). A plane is present
when bits 15:10 of its entry are zero or hold the grown bad mark (``0x8000`` plus the block),
because a block whose program failed still holds pages of the superblock. When every job has
completed without failure, the superblock is pushed into the free pool.

A failed erase goes into a queue of ``NUM_PLANES`` entries (512), which has room for every job of
the superblock because completions cannot wait. Each entry leaves as a report to the error
handler (``erase_report_t``, on ``o_report_*``) together with a ``LOG_ERASE_FAIL`` entry. Once
every job has completed, a superblock with a failed erase is retired through the same queue
instead of pushed, and the error handler returns it to the free pool after replacing its failed
blocks (see ``mft_errh``). A remap read answered other than OKAY leaves the superblock out of the
pool, because the planes of that beat were not erased, and its failed erases are still reported.
The next superblock is taken only once the queue is empty.

.. list-table:: Ports of ``mft_journal_anchor``
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_format_valid``, ``i_format_generation``
     - in
     - Pulse once FORMAT's erases and repairs have ended. The lists become one generation at page
       0 and an empty chain, and the first record erases block A. Its completion pulses
       ``o_gen_done``, which ends FORMAT.
   * - ``i_load_valid``, ``i_load``
     - in
     - Rebuild's load of the newest record (``anchor_load_t``): the state first (anchor number,
       block, first page of the new generation), then generations and chain entries oldest first,
       then the replaced-plane entries (the page's 32-bit entry in ``number``)
   * - ``o_fail``
     - out
     - Pulse when the remap read of the anchor blocks is answered other than OKAY or does not name
       both blocks, when both blocks have failed, or when a new generation finds the generation
       list full. The unit logs LOG_FATAL and writes no record until the next FORMAT or load.
   * - ``i_gen_*``, ``o_gen_done``
     - in, out
     - A new generation (number, first page), valid/ready, and a pulse once a record holds it
   * - ``i_meta_open_*``, ``o_named_*``
     - in, out
     - Metadata superblocks opened by placement, valid only, and their names once a record lists
       them, valid only and in open order
   * - ``i_trunc_hold``
     - in
     - No truncation, from a rebuild's state entry until the end of its hold
   * - ``i_oldest_live``, ``i_open_page``
     - in
     - Oldest live J and the open page number. From a rebuild's state entry until the restart of
       the checkpoint rounds, the J is the one that rebuild replays from (``i_restart_oldest`` of
       the journal), otherwise that of ``mft_journal_ckpt``.
   * - ``i_page_durable_*``, ``i_ckpt_done_*``
     - in
     - Completions of journal pages and checkpoint pages (``jmeta_done_t``), valid only
   * - ``o_slot_*``, ``i_slot_done_*``
     - out, in
     - Anchor slot (``stream_slot_t``) to placement's metadata slot port, and its completion
   * - ``o_job_*``, ``i_done_*``
     - out, in
     - Erase jobs on ``SC_JOURNAL``, anchor erases with ``ctx`` bit 31 set
   * - ``o_mem_rd_req_*``, ``i_mem_rd_rsp_*``
     - out, in
     - Remap reads: tag ``0xC1`` for the anchor blocks, ``0xC2`` for the rows of superblocks
       added to the chain, ``0x80`` to ``0xBE`` for truncation
   * - ``o_mem_wr_req_*``, ``i_mem_wr_rsp_*``
     - out, in
     - Anchor page beats, tag ``0x81``
   * - ``o_free_push_*``
     - out
     - Truncated superblocks into the free pool
   * - ``o_report_*``
     - out
     - Erase failures and retirements of truncation to the error handler (``erase_report_t``),
       valid/ready
   * - ``o_log_*``
     - out
     - ``LOG_ERASE_FAIL`` and ``LOG_FATAL`` (anchor blocks not named by the remap or both failed)

Anchor groups in placement
~~~~~~~~~~~~~~~~~~~~~~~~~~

A stream slot of kind anchor takes a group buffer of the metadata stream and becomes a group of
its own: one plane, the block and page of the PPA in ``aux``, superblock 0, sealed at once with 12
operations (the record and 11 pads). It leaves the metadata stream's open group, cursor, block
list and seal request untouched. The staging writer releases its buffer without a write. The job
waits in a register of its own in the job issuer and goes ahead of the queues, because metadata
superblocks are named too and a metadata group of a new superblock waits in its queue until an
anchor lists that superblock.

Anchor search of rebuild
~~~~~~~~~~~~~~~~~~~~~~~~

``mft_rebuild_anchor`` is step 1 of rebuild, instantiated by ``mft_rebuild``. It reads the remap
beat of superblock 0 for the two anchor blocks, then sends a READ_OOB of slot 0 of every page of
block A and then block B on ``SC_REBUILD`` (class metadata, ``ctx`` bits 31:30 ``10``, bit 12 set,
bit 11 the block, bits 10:0 the page), one a cycle as the scheduler takes them. Each completion is
registered before its OOB CRC is checked, and the best candidate is the trusted anchor slot with the
highest number below the current limit. The chosen record is read into the anchor staging page
(READ, bit 12 clear) and its 32 beats are read from DRAM, in any order, into a 128-beat buffer. The
beats are read in four rounds of 32, each round waiting for its last response, so the beat number
within the round fits the tag (``0x80`` to ``0x9F``, ``0xC0`` for the remap beat). The buffer is
then read in order through the CRC. A record that fails its read, its magic, its number, its CRC or
its counts becomes the limit, and the scan runs again below it. ``o_done`` rises with ``o_found``
low when no record is left. ``o_seq_high`` gives the highest sequence number of every trusted anchor
or pad slot (stream metadata) the scans have read. The pages ``3w + 1`` and ``3w + 2`` are read only
for their pads, because a torn record program can leave one of them readable while the record page
is not.

On ``i_emit`` the record's lists leave as ``anchor_load_t`` entries, one a cycle: the state (with
``i_emit_page`` as the first page of the new generation), every generation, every chain place and
every replaced-plane entry, oldest first. Rebuild can ask twice, once for its own lists and once for the anchor sub-module.

Metadata chain read of rebuild
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``mft_rebuild_meta`` is step 2 of rebuild. It takes the generation list and the chain as the
``anchor_load_t`` entries of the anchor search (a state entry empties both lists), and on
``i_start`` it indexes every journal page from J (``i_oldest``) up. It first writes each
replaced-plane entry over the block remap, one beat with a two-byte strobe at byte
``2 (512 superblock + plane)``, with the superblock of its chain place, and waits for every
response before the first remap read. The entries are kept in a 1,024-entry FIFO as they are
loaded, and the writes end only when the FIFO's count is zero, because the start can follow the
last load by one cycle while the FIFO shows an entry three cycles after it is pushed. Because DRAM holds nothing useful after a power cut, the journal page index (pages 0 to 63
of ``REBUILD_PAGE``, 8,192 beats) is then written with all ones, one beat a cycle, while the chain
is visited. The clear and the index entries share a write tag, so no index entry is written, and
the index is not searched, before every write of the clear has its response. With an empty chain
the clear is the only write.

A journal page carries the chain place of its READ_OOB into its read buffer, and when it is
indexed, a register per place keeps the highest page number indexed there. Rebuild reads these
registers when it hands the chain to the anchor sub-module, for the stamps of the loaded entries.

.. list-table:: Ports of ``mft_rebuild_meta``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_load_valid``, ``o_load_ready``, ``i_load``
     - in, out, in
     - 1, 1, ``anchor_load_t``
     - Lists and replaced-plane entries of the newest anchor record, taken only while idle
   * - ``i_start``, ``i_oldest``
     - in
     - 1, ``jpage_t``
     - Start pulse with J, the oldest live J of the record
   * - ``o_done``, ``o_end_page``, ``o_error``
     - out
     - 1, ``jpage_t``, 1
     - Done pulse with the first missing page number, error flag held until the next start
   * - ``o_lost``
     - out
     - 1
     - A trusted journal slot whose page READ failed, held until the next start
   * - ``o_seq_high``
     - out
     - ``seq_t``
     - Highest sequence number in a trusted OOB read since the start, 0 if none
   * - ``i_top_place``, ``o_top_valid``, ``o_top_page``
     - in, out, out
     - 6, 1, ``jpage_t``
     - Highest indexed journal page of a chain place, valid once the place holds one
   * - ``o_ckpt_valid``, ``i_ckpt_ready``, ``o_ckpt_ppa``, ``o_ckpt_tag``, ``o_ckpt_order``
     - out, in, out
     - 1, 1, ``ppa_t``, ``lba_t``, ``meta_order_t``
     - Trusted checkpoint slots, in completion order
   * - ``o_job_*``, ``i_done_*``
     -
     - ``sched_job_t``, ``sched_done_t``
     - ``SC_REBUILD`` jobs, every completion taken (no ready)
   * - ``o_mem_rd_req_*``, ``i_mem_rd_rsp_*``, ``o_mem_wr_req_*``, ``i_mem_wr_rsp_*``
     -
     - ``mem_rd_req_t``, ``mem_rd_rsp_t``, ``mem_wr_req_t``, ``mem_wr_rsp_t``
     - ``MC_REBUILD`` reads and writes, every response taken

It then visits the chain oldest first. For each superblock the 32 remap beats of its 512 planes
are read into a 32 x 256 RAM, and a READ_OOB job on ``SC_REBUILD`` (class metadata) is sent for
every slot of every present block to the last page of the block. A block is present when its
entry has bits 15:10 zero or carries the grown bad mark (``0x8000`` plus the block). A grown bad
block is read because the pages programmed before its failure are still on it, and its pages
after the failure read as erased and are passed over as untrusted slots. Slots
are visited channel fastest, then die, slot, plane, page of the wordline and wordline, so that
consecutive reads go to different dies. Each visit reads the RAM, selects the
entry in the next cycle and pushes the job in the cycle after into a four-entry queue, and a visit
starts only when the queue has room for it and the two visits behind it. The next superblock's
remap is loaded once the last visit has left the pipeline.

Completions are registered and then sorted by their OOB. A slot is trusted when its status is
clean or corrected, its CRC matches and its stream is metadata. A trusted journal slot is queued
for a READ of the whole page into one of 32 read buffers, the region pages from ``REBUILD_PAGE``
+ 72 up. They are the start of the scan array, which step 5 clears before it uses it. These READs
go ahead of the visits whenever a buffer is free, and a buffer stays with its page until the
page's index entry is written or the page is passed over. A trusted checkpoint slot is offered on
``o_ckpt_*`` with its PPA, tag and placement order (chain place, wordline, die, channel, page,
plane, slot, ``meta_order_t``), which step 3 compares to find a copy's pages. Both queues hold 512
entries, and a visit holds a claim from the visit until its job is dropped for an absent plane, its
OOB is passed over or its queue entry leaves. Visits stop at 512 claims, so completions, which
have no ready, always find room and up to 512 READ_OOB jobs are in flight.

.. list-table:: Job context and memory tags
   :header-rows: 1

   * - Field
     - Content
   * - ``ctx`` 31:30
     - ``11``
   * - ``ctx`` 29
     - Set for a READ_OOB of the visit, clear for the READ of a journal page
   * - ``ctx`` 28:23, 22:13, 4:0
     - Chain place, wordline, read buffer
   * - Read tags ``0x40`` to ``0x5F``
     - Header beat of a read buffer (in the index search, ``0x40`` to ``0x4F`` by beat)
   * - Read tags ``0x60`` to ``0x7F``
     - Remap beat of the superblock being visited
   * - Write tag ``0x40``
     - Index clearing, replaced-plane entries and index entries

A journal page whose READ completes clean or corrected has beat 0 of its buffer read, which must
hold the journal magic and gives the page number p and generation g. The page is indexed only if
g is listed, p is at or above the first page of g and below the first page of the next listed
generation, and p - J is below 65,536. Its PPA is then written at byte ``4 (p mod 65,536)`` of the index with a four-byte strobe.
A page that fails its READ returns its buffer at once, is not indexed and raises ``o_lost``.
Its OOB shows that it was programmed, and it may have been durable, so rebuild ends in the failed
state after the chain read instead of taking it as the first missing page.

Once every job has completed and every buffer is back, the index is read from the beat of J up,
up to 16 beats outstanding, and the beats are taken in order through a map of their empty lanes.
The first empty entry at or above J gives the first missing page on ``o_end_page`` with the
``o_done`` pulse. ``o_error`` reports a remap, index or write answer other than OKAY, a
replaced-plane entry with a chain place beyond the chain, or an index with no empty entry in
65,536 pages.

Record pass of rebuild
~~~~~~~~~~~~~~~~~~~~~~

``mft_rebuild_records`` is the first part of step 3. It reads the journal pages from J to the
first missing page, as the chain read left them in the index, and offers every checkpoint done
record that is followed by a location record on ``o_pair_*`` as a ``ckpt_pair_t``: the segment,
the copy's J, the location PPA, and the page number and record index of the done record. The
newest copy of a segment is the pair with the highest page and record, and pairs leave in page
order. Only a copy named by such a pair may be loaded.

Page k of the pass (page number J + k) uses read buffer k mod 8, the first eight buffers of the
chain read, and is started at most eight pages ahead of the page being read. A start reads the
index beat of the page (tags ``0x60`` to ``0x67`` by buffer), and the answer sends a READ of the
PPA into the buffer (``ctx`` bits 31:30 ``11``, bits 2:0 the buffer). The pages are then read in
order, beat by beat with up to 32 outstanding (tags ``0x40`` to ``0x5F`` by beat), into a 32-beat
reorder RAM, and the beats leave it in order. Beat 0 must hold the journal magic and the page
number, and beat 1 gives the record count n. The records of later beats are looked at one a cycle
up to the count, and a pair is offered when a location record follows a done record in the same
page. Once beat 1 has been looked at, no beat above beat 1 + ceil(n / 4) is requested (above beat
1 when the header does not match), and beats already requested beyond that are taken and dropped. A page whose READ fails, whose index beat is answered other than OKAY or whose header
does not match is passed over and raises ``o_error``. A page whose READ fails also raises
``o_lost``, and rebuild then ends in the failed state once the spare table has been written. ``o_done`` pulses once every page has been
read and every pair has been taken.

The pass also finds the newest complete round. A restart always begins its round at segment 0,
so the last pair of segment 0 before a pair of segment ``0xFFFE`` is the first copy of that
round. ``o_round_valid`` is set once such a pair follows one of segment 0, with ``o_round_j`` the
J of that first copy and ``o_round_block`` the block of its location PPA.

.. list-table:: Ports of ``mft_rebuild_records``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_start``, ``i_first_page``, ``i_end_page``
     - in
     - 1, ``jpage_t``, ``jpage_t``
     - Start pulse with J and the first missing page number
   * - ``o_done``, ``o_error``, ``o_lost``
     - out
     - 1, 1, 1
     - Done pulse, error flag and lost page flag, the flags held until the next start
   * - ``o_pair_valid``, ``i_pair_ready``, ``o_pair``
     - out, in, out
     - 1, 1, ``ckpt_pair_t``
     - Checkpoint done and location pairs
   * - ``o_round_valid``, ``o_round_j``, ``o_round_block``
     - out
     - 1, ``jpage_t``, 10
     - Newest complete round, held until the next start
   * - ``o_job_*``, ``i_done_*``
     -
     - ``sched_job_t``, ``sched_done_t``
     - ``SC_REBUILD`` page READs, every completion taken
   * - ``o_mem_rd_req_*``, ``i_mem_rd_rsp_*``
     -
     - ``mem_rd_req_t``, ``mem_rd_rsp_t``
     - ``MC_REBUILD`` index and page beat reads, every response taken

Segment load of rebuild
~~~~~~~~~~~~~~~~~~~~~~~

``mft_rebuild_load`` is the rest of step 3. It collects the checkpoint slots of the chain read
and the pairs of the record pass in DRAM, and then loads, with READ jobs, exactly the copy that
the newest pair of each segment names, and likewise for the superblock-table snapshot and the
block-remap snapshot. A segment with no pair is written with UNMAPPED.

.. list-table:: Ports of ``mft_rebuild_load``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clear``
     - in
     - 1
     - Pulse at the start of a rebuild, before the first checkpoint slot. Clears both tables and
       the error flag.
   * - ``i_slot_valid``, ``o_slot_ready``, ``i_slot_ppa``, ``i_slot_tag``, ``i_slot_order``
     - in, out, in
     - 1, 1, ``ppa_t``, ``lba_t``, ``meta_order_t``
     - Trusted checkpoint slots of the chain read. Ready is low until the tables are cleared.
   * - ``i_start``
     - in
     - 1
     - Pulse once the chain read has ended
   * - ``i_pair_valid``, ``o_pair_ready``, ``i_pair``
     - in, out, in
     - 1, 1, ``ckpt_pair_t``
     - Pairs of the record pass, in page order
   * - ``i_pairs_done``
     - in
     - 1
     - Pulse once the record pass has ended
   * - ``o_done``, ``o_error``
     - out
     - 1, 1
     - Done pulse, error flag held until the next ``i_clear``
   * - ``o_lost``
     - out
     - 1
     - A copy named by a pair could not be loaded, held until the next ``i_clear``
   * - ``o_snap_valid``, ``i_snap_ready``, ``o_snap_sb``, ``o_snap``
     - out, in, out, out
     - 1, 1, ``sb_t``, 128
     - Superblock-table snapshot entries for ``mft_rebuild_states``, superblock 0 upwards
   * - ``o_job_*``, ``i_done_*``
     -
     - ``sched_job_t``, ``sched_done_t``
     - ``SC_REBUILD`` READs of copy pages, every completion taken
   * - ``o_mem_rd_req_*``, ``i_mem_rd_rsp_*``, ``o_mem_wr_req_*``, ``i_mem_wr_rsp_*``
     -
     - ``mem_rd_req_t``, ``mem_rd_rsp_t``, ``mem_wr_req_t``, ``mem_wr_rsp_t``
     - ``MC_REBUILD`` table reads and writes, UNMAPPED fill, every response taken

The tables and the slot list lie in the scan array, above the read buffers of the chain read.
The three tables are cleared to all ones one beat a cycle after ``i_clear``, and step 5 clears
the scan array again before it uses it.

.. list-table::
   :header-rows: 1

   * - Pages from ``REBUILD_PAGE``
     - Content
   * - 104 to 163
     - Segment table: the location PPA of the newest pair of segment s at byte ``4 s``
   * - 164 to 223
     - Order table: the placement order of the location slot of segment s at byte ``4 s``, bit
       31 clear once the slot is found
   * - 224 on
     - Slot table: one beat per checkpoint tag, beats 0 to 3 for the superblock-table snapshot
       pages, 4 to 259 for the remap snapshot pages and ``260 + p`` for table page p. The slot
       list follows it, one beat per slot.

A beat of the slot table holds four candidates of 64 bits, each a slot's PPA in bits 31:0 and
its placement order in bits 60:32 (chain place, wordline, die, channel, page within the
wordline, plane, slot, most significant first). A PPA of all ones marks an empty candidate.

The pairs arrive only after the chain read, so the load cannot tell from a slot alone whether a
durable pair will name its copy. Every trusted slot is therefore first appended to the slot list
(its tag beat and candidate value in the low 86 bits of a beat). A slot with a tag beyond the
table pages of ``MAX_LBA``, beyond page 3 of the superblock table or beyond the remap pages of
``GEO_SUPERBLOCKS`` is passed over. The list ends at the end of the scan array, and a slot that
finds it full is dropped and raises ``o_error``.

A pair writes its location PPA over the segment's entry. Pairs arrive in page order, so the last
write is the newest copy. A pair waits while an earlier write to the same entry is outstanding,
because the manager may reorder writes of different tags. The locations of the two snapshots
are kept in registers.

Once ``i_pairs_done`` has arrived and every list and pair write has its response, the list is
read twice, with up to eight list beats and eight table lookups outstanding. The first pass
finds each location. A slot of a table page reads the entry of its segment in the segment table,
and when its PPA equals the location, its order is written into the order table. A snapshot slot
is compared with the location register instead. The second pass reads the order table entry of
each slot's segment (or the register of a snapshot) and adds the slot to the slot table only when
its location was found and its order is at or after the location's order. A slot is added with a
read of its beat and a write of one candidate. It takes an empty place, or when all four are full
the place of the newest one if the slot is older, and is otherwise dropped. Up to 16 slots are in
this read and write at a time, and a slot whose beat is already in flight waits. Each tag thus
keeps the oldest slots at or after the location, and the first of them is the copy's page.

The load then visits the superblock-table snapshot, the remap snapshot and the table segments 0
upwards. A visit of a segment with a location reads the segment's slot beats (up to 32
outstanding) into a 64-beat RAM, and the candidate whose PPA equals the location gives the
location's order. Each page is then loaded from the oldest candidate at or after that order, one
page a cycle. This is exactly the first trusted slot of the tag at or after the location in
placement order. The remap snapshot can have up to 256 pages, so its beats are first read all for
the location alone and then again 64 at a time for the pages. The READ is sent with handle
``REGION_HANDLE_BASE`` plus the page's place:

.. list-table::
   :header-rows: 1

   * - Copy
     - Region page of page k
   * - Table segment s
     - ``TABLE_PAGE + 64 s + k``
   * - Superblock-table snapshot
     - ``JOURNAL_PAGE + 256 + k`` (the snapshot pages of journal staging)
   * - Block-remap snapshot
     - ``REMAP_PAGE + k``

A table segment without a location, or a page without a candidate, is written with all ones, one
beat a cycle. Segment s has pages ``64 s`` up to the last table page of ``MAX_LBA``. After every
READ has completed, the beats of the superblock-table snapshot pages are read back from journal
staging and leave as ``o_snap_*`` entries, two a beat, for superblocks 0 to
``GEO_SUPERBLOCKS`` - 1. Without a location for the superblock-table snapshot no entry leaves.

.. list-table:: Job context and memory tags
   :header-rows: 1

   * - Field
     - Content
   * - ``ctx`` 31:30, 23:22, 21:0
     - ``01``, copy kind (0 table, 1 superblock table, 2 remap), page
   * - Read tags ``0xA0`` to ``0xAF``
     - Slot beats being added, by place in flight
   * - Read tags ``0xB0`` to ``0xB7``, ``0xB8`` to ``0xBF``
     - List beats, and segment or order table lookups, by place in flight
   * - Read tags ``0xA0`` to ``0xBF``
     - Segment table beats, slot beats of a visit and snapshot beats, by beat number modulo 32
   * - Write tags ``0x80``, ``0x81``, ``0x84`` to ``0x87``, ``0x88``, ``0x89``, ``0x90`` to ``0x9F``
     - Table clearing, UNMAPPED fill, pair writes, list writes, order writes, candidate writes

``o_error`` reports a DRAM answer other than OKAY, a full slot list, a pair of a segment beyond
``MAX_LBA``, a location found among no candidate of its segment, a page of a located copy
without a candidate, and a READ that is not clean or corrected. The load then still runs to its
end. A page whose READ failed holds what the sequencer wrote, so the rebuild must not be trusted.

A location slot whose OOB no longer reads is missing from the list, and the order of the copy's
other pages then cannot be told from that of newer or older copies of the same pages. Such a
copy, of a table segment or of a snapshot, is not loaded and not filled with UNMAPPED. It raises
``o_error`` and ``o_lost``, and the rebuild ends in the failed state (End and errors in the
rebuild section).

Verification
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``journal_ckpt``
     - Round order, walks of every table page, no table page before its walk has answered, slot
       tags, handles and ``last``, snapshot beats against the table as read, no snapshot program
       before its writes have completed, failed snapshot writes, records only after every page,
       the location, J against the interval, the oldest live J (also with the durable S_low held
       below the deallocate floor and with a round started during a hold), a reset in a copy, a namespace
       with no segment and ``CKPT_INTERVAL`` 0, with random back-pressure and answer order
   * - ``journal_anchor``
     - Every anchor page decoded with an independent CRC-32C: magic, numbering, generation list
       against the history, chain against the opens and truncations, block and wordline order and
       erase before program, names only after a record lists the superblock, generation starts,
       truncation only of superblocks whose pages are all below the oldest live J and never of
       one the newest record lists, erases of exactly the remap's present blocks, failed erases
       each reported in completion order and their superblock retired after its last failure
       instead of pushed, a reset and a load from rebuild, the first record after FORMAT (one
       generation at page 0, an empty chain) and its generation done pulse, a remap that names
       no anchor block (failure pulse and LOG_FATAL, no erase and no record), the replaced-plane
       list against the remap rows of the chain (also after a load), an open held at the list
       limit and at 64 chain places until truncation makes room, a generation that replaces the
       newest, a 65th live generation refused, failed anchor erases and programs (the record
       again on the other block with the same number, no confirmation of a failed record) and
       both blocks failed (failure pulse and LOG_FATAL)
   * - ``place_anchor``
     - Anchor groups beside journal slots of the metadata stream: job PPA, the 12 operations,
       OOB and CRC, completions, buffer reuse, and no metadata group before its superblock is
       named
   * - ``blkmgr``
     - Snapshot reads of every superblock against the model, beside readout traffic
   * - ``rebuild_anchor``
     - Anchor blocks written by an encoder of the testbench, with torn pages, bad OOB and
       unreadable slots and pages: the newest whole record, its block and oldest J, every load
       entry twice (replaced-plane lists up to 848 entries), no read outside the anchor blocks,
       no read tag outstanding twice, and a reset in a search
   * - ``rebuild_meta``
     - A chain written by the testbench with live, stale, torn, unreadable and untrusted journal
       pages of three generations, pages below J and past a hole, checkpoint slots and slots of
       other kinds, and copies whose page does not read: the whole index against the testbench's
       list, the first missing page, every present slot read by READ_OOB once and none else, a
       READ of each trusted journal slot and of nothing else, buffer ownership, every trusted
       checkpoint slot with its tag and order, an empty chain, back-pressure and a reset in a read,
       with a firmware remap that names the own block on replaced planes of the chain: every
       replaced-plane entry written over it before the first remap read
   * - ``rebuild_records``
     - Journal pages from an encoder of the testbench with mapping deltas, other escapes, pairs
       anywhere in a page and across beats, done records not followed by a location, locations
       without a done, a pair cut by the record count, unreadable pages, an index that wraps, an
       empty range and a reset in a pass: every pair against the testbench's list and the error
       flag
   * - ``rebuild_load``
     - Rounds of copies placed by the testbench with failed programs placed again, pages that
       failed and still read whole, copies newer than the newest durable pair and older than J,
       slots with tags beyond the limits, no durable pair, part of a round durable, five newer
       copies of every page than the one to load, a location slot that no longer reads (the
       lost flag, and nothing written for that copy) and a page whose READ fails, with DRAM garbage before the
       clearing, writes that land in any order and a reset in a load: every table page, remap
       page and snapshot entry against the testbench's own choice of slot, READs only of trusted
       slots and each page once, writes only inside the load's areas, no tag in use twice and
       the error flag

Limits
~~~~~~

The oldest live J moves at the end of a round, to the J of the round's first copy, so journal
pages are kept for up to two rounds where one would do.

After a rebuild the J that rebuild replayed from is raised to ``i_restart_raise`` once the hold
has ended (``i_dealloc_floor`` no longer all ones) and the durable S_low is at or above
``i_restart_floor``, unless a round end has moved it higher first.
A rebuild starts from the J of its anchor record, and a cut before the record that follows a
round leaves that J a round or more behind. Loaded chain entries with their own stamps are then
truncated without a round in the new generation, which a run of close cuts may never complete.
The wait on the floor keeps every replayed deallocate below the S_low that a later rebuild
recovers. It also waits for the durable S_low to
reach the deallocate floor, so a slot that holds S_low back keeps the older pages live too.
The chain read takes a journal page of any copy that is trusted and whose header passes the
generation rule, so two good copies of one page (a program reported failed that still reads back
whole) leave whichever was written last in the index. The slot list takes one beat per trusted
checkpoint slot of the chain, in what the scan array leaves above the slot table, so a chain
holding more checkpoint slots than that raises the error flag and can leave pages unloaded. The
load visits one segment at a time and reads the segment table entry of every segment, so a visit
of a never-copied segment waits for one DRAM round trip. Both passes over the list read one
segment or order table entry for every slot, one DRAM round trip each with eight outstanding.
