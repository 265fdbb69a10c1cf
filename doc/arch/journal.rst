mft_journal
-----------

The journal logs every change of the mapping table and every superblock event as 8-byte
records (formats in the interface specification, section Journal formats). Records are packed
in application order into 4 KiB pages of the journal staging ring in DRAM, and the ring pages go
to NAND as metadata slots of placement. The journal core takes one record per cycle. It answers
superblock-naming requests, journal barriers and placement's forced pages once the pages they
wait for are durable, keeps the scan set, and gives the S_low of the last durable page. The
checkpoint and anchor sub-modules share its record input and its metadata slot path.

.. list-table:: Sub-modules
   :header-rows: 1

   * - Module
     - Job
   * - ``mft_journal``
     - The core and the checkpoint and anchor sub-modules, their merged memory writes and log
   * - ``mft_journal_core``
     - Record sources, record pipeline, waiters, merge of staging and sub-module writes
   * - ``mft_journal_stage``
     - Staging writes of record beats and page headers, write responses
   * - ``mft_journal_meta``
     - Sealed page queue, metadata slots, metadata groups, durable page count and S_low
   * - ``mft_journal_name``
     - Superblock naming, scan set
   * - ``mft_journal_ckpt``, ``mft_journal_anchor``
     - Checkpoint rounds, snapshots, anchor and truncation (see their own section)

Record sources
~~~~~~~~~~~~~~

Each cycle one source is taken into the record pipeline, in this priority:

1. The second record of a checkpoint pair.
2. A marker of a journal barrier, a forced-page request or a hold release.
3. A superblock event from placement.
4. A journal event from the block manager.
5. A checkpoint record pair from the checkpoint sub-module.
6. A translation result.

The translation result stream and placement's superblock events each fork at the top to the
block manager and the journal. Each receiver takes a record once, possibly in different cycles,
and the sender's transfer completes in the cycle the later of the two takes it. The translation
engine answers an UPDATE in that cycle, so a unit never commits before its record has entered the
record pipeline. A translation result whose new entry equals its old entry (a walk record) carries no
change and is dropped there, and so is a result of client ``XC_REBUILD`` with cookie
``XL_COOKIE_REPLAY``, an UPDATE of rebuild's replay whose record is already in a live page.
Every other result becomes one record:

.. list-table::
   :header-rows: 1

   * - Source
     - Record
   * - Result with new entry UNMAPPED
     - Escape deallocate. Its sequence number is rebuilt from ``seq_low`` as the one number in
       [S, S + 2\ :sup:`24`) whose low 24 bits are ``seq_low``, where S is the effective S_low
   * - Any other result
     - Mapping delta (LBA, new entry)
   * - Superblock open, any stream
     - Escape superblock open, with the open stamp
   * - Superblock close, any stream
     - Escape superblock close
   * - Block manager event
     - Escape erase (with the new erase count), grown bad block, block retired or parked
   * - Checkpoint pair
     - Escape checkpoint done followed by escape checkpoint location, in one page

The hazard table keeps the low 24 bits of a deallocate's sequence number from its sequence
report and sends them in the ``expected`` field of the deallocate's UPDATE, which an UPDATE does
not otherwise use. The translation engine copies ``expected[23:0]`` of an UPDATE into the result's
``seq_low`` and gives 0 for every other request. A deallocate holds S_low at or below its number
until it commits, so the number is rebuilt exactly as long as it is less than 2\ :sup:`24` above
S_low, which an assertion checks.

The effective S_low is placement's S_low, or the held S_low while a rebuild hold is active (see
Rebuild generations).

Record pipeline
~~~~~~~~~~~~~~~

The pipeline has four stages and never stalls once a record is taken. A source is taken only
while the staging command queue has room for every command the stages ahead can still produce,
and while the ring page two ahead of the open page is free.

1. Select: the chosen record is registered with its kind and, for a deallocate, ``seq_low``.
2. Number: a deallocate's full sequence number is rebuilt (a 24-bit compare of ``seq_low`` with
   the low bits of the effective S_low, and a choice between the high bits and the high bits plus
   one, both registered).
3. Assign: the record is placed in the open page or opens the next page. The open page is sealed
   in the same cycle when it is full, when the record does not fit, or when a waiter needs it.
4. Format: the record's 64-bit word is built (the 24-bit offset from the page's sequence base is
   one subtract) and written into the beat under assembly.

A record does not fit the open page when its offset from the page's sequence base is
2\ :sup:`24` or more (deallocate and open records), or when the page has no place left for it (a
checkpoint pair needs two). A page opened by a record takes the effective S_low as its sequence
base. The journal pages are numbered consecutively from 0 after reset (or from the number a
rebuild gives), and page p stays in ring page p mod 256 until it is durable. A page opens only
when page p - 256 is durable.

Pages and headers
~~~~~~~~~~~~~~~~~

Four records make one 256-bit staging beat, and record i of a page is lane i mod 4 of beat
2 + i / 4. A beat is written when its fourth lane is filled, or at seal with the strobes of the
lanes filled. A sealed page then gets its two header beats:

.. list-table::
   :header-rows: 1

   * - Word
     - Content at seal
   * - 0
     - Magic ``0x4D46_544A_4E4C_0001``
   * - 1
     - Rebuild generation (63:32), page number (31:0)
   * - 2
     - Sequence base (effective S_low when the page was opened)
   * - 3
     - Effective S_low at seal
   * - 4
     - Placement's sequence head at seal
   * - 5
     - Record count
   * - 6, 7
     - Scan set, places 0 to 3 in word 6 and 4 to 7 in word 7, place k in bits 16 (k mod 4)
       + 15 to 16 (k mod 4)

The header S_low and scan set come from registers at seal, so a record taken into the pipeline
after the seal never lands in that page. Beats go to memory client ``MC_JOURNAL`` from a command
queue of 16 entries, at ``REGION_BASE + 4096 (JOURNAL_PAGE + p mod 256) + 32 beat``. Each write
takes one of 64 slots in turn, which holds its ring page, beat, data and strobes and goes out as
the write's tag. The slot is busy until its write has been answered OKAY. Responses return in any
order across IDs, so the answered count passes the slots in issue order, one a cycle, each once
it is no longer busy. A page is staged when that count reaches the last write of its second
header beat, so no write of the page is outstanding when its slot goes to placement. A new write
waits until the count has passed its slot.

A write response other than OKAY reads its slot and makes a ``LOG_AXI_ERROR`` entry (source
``SRC_JOURNAL``) with the ring page modulo 128 in the information field and bits 31:0 of the
write's address in the PPA word. An error that finds the two-entry log queue full is not logged.
The slot is queued and the write is issued again from it, ahead of new writes, up to three times
in a row. Only a fourth failure in a row frees the slot, and the page is then programmed with
that beat undefined.

A page is sealed on demand when one of these waits for it and it holds a record:

* A journal barrier or a hold release, for the page holding the last record taken before it.
* A forced-page request, for the last page holding a deallocate or POISON record.
* The checkpoint sub-module, for the page holding the last pair of the first round after a
  rebuild.
* A naming request, for the page holding its open record and the page that first lists its
  superblock in the scan set. When no page is open at that point, an empty page (header only,
  count 0) is opened and sealed at once.
* The idle timer. After 1,024 cycles without a record, the open page is sealed, or an empty page
  is written, when S_low has passed the close stamp of a host superblock (its scan-set place was
  freed) since the last header. This lets the durable S_low, which the collector waits on before
  it collects a host superblock, catch up when traffic stops. S_low alone is no reason, because
  every metadata group takes sequence numbers and moves it.
* The idle timer too, when a page sealed for being full is not yet durable. The open page is
  sealed with it, and the metadata group is sealed behind them. Such a page can hold the header
  whose S_low passes a victim's close stamp, and while the collector waits for that the host is
  held and adds no record that would fill the group.

Metadata groups
~~~~~~~~~~~~~~~

Sealed pages enter a queue of 256 entries that keeps each page's header S_low and the count of
writes its staging needs. Staged pages leave the head in page order as metadata slots: stream
metadata, kind journal, handle ``REGION_HANDLE_BASE + JOURNAL_PAGE + p mod 256``, LBA
``0xFFFF_FFFF``, and the page number in ``aux``. Checkpoint and snapshot pages of the checkpoint
sub-module go out on the same port, kind checkpoint, with the sub-module's own handle and
``aux``, and they are taken ahead of journal pages. The OOB LBA of a checkpoint or anchor slot
carries its ``aux``, which is the tag the checkpoint sub-module gives it.

The slots sent since the last group ended form one metadata group. At most 12 slots form a group,
which fits the smallest group placement can open (one good plane), and the journal pulses
``o_seal_meta`` (``i_seal_req`` of the metadata stream) when the group has 12 slots, when a
checkpoint slot with ``last`` was sent, or when a waiter needs a page that has been sent and no
further sealed page can go. No slot of the next group is sent before every slot of the current
group has come back on the stream done port, so exactly one metadata group is in flight and
every group starts a new placement group. Anchor slots (kind anchor) are programmed in superblock
0 outside the metadata groups. They are sent ahead of everything else, even while a group is in
flight, and are not counted in any group. Completions are routed by kind: journal pages to the
group count, checkpoint slots to the checkpoint sub-module, anchor slots to the anchor
sub-module. When the last slot has come back, the group's journal
pages are durable together, the durable page count advances past them, and the durable S_low
becomes the header S_low of the group's last journal page. A metadata program failure leaves the
group in flight until the error handler places its slots again.

Superblock naming and scan set
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Placement sends the open event of a superblock before its naming request, and asks for naming
of host and relocation superblocks only. The journal keeps the open records of those streams, once
assigned to a page, in a list of eight, and pairs the oldest with the oldest naming request
(their superblocks must match). The pair at the head is served alone, and requests are answered
in request order:

1. A host superblock takes a scan-set place. While all eight places are taken, it waits.
2. Its target page is the page that holds its open record or, for a host superblock, the page
   open when the place was taken (the next page if none was open), whichever is later. That page
   is sealed on demand.
3. Once the target page is durable, the superblock name is returned.

An open event of a host or relocation superblock is taken only while the list has room for it
and for the open records still in the pipeline. A close or a metadata open event is never held,
and a held open event holds back no other source, because the records behind it are what lets
S_low pass the close stamps that free places. Placement keeps at most eight host and relocation
superblocks waiting for their names, so it never offers an open event that the list cannot take.
This matters because placement's event queue carries the events of every stream in order, and a
held host open would hold the close that lets the metadata stream change superblock, and with it
the journal page that the naming at the head waits for.

A place holds a host superblock from naming until the effective S_low reaches its close stamp.
A close record that finds its superblock still in the list of open records marks it there, and
the place it takes later starts closed. The places are registers compared in parallel each
cycle.

This cannot deadlock. A host superblock waiting for a place holds back every later naming
request, so only superblocks named before it stay in the set. A host stream asks for its next
superblock a stripe before closing its current one, so at that moment the other host stream has
at most its current and next superblocks open, and every other place belongs to a closed
superblock whose stamp is below every number the waiting superblock can hold. S_low passes those
stamps without any program of the waiting superblock, so at least five places free up.
Relocation and metadata superblocks take no place, because they hold no host slot at or above
S_low that rebuild must scan.

Forced pages and barriers
~~~~~~~~~~~~~~~~~~~~~~~~~

A barrier of the collector and a hold release of rebuild enter the record pipeline as markers
and are answered in order once every page up to the page holding the last record before the
marker is durable. Placement's forced-page request (``i_jforce_*``, payload the flush head H,
not used) is a marker too, and ready is given once the last page holding a deallocate or POISON
record taken before the marker is durable. This covers every such record below H, because a
deallocate below H committed before S_low reached H. The request stays valid until ready, and
one is served at a time.

Rebuild generations
~~~~~~~~~~~~~~~~~~~

The journal starts with generation 0 and page 0 after reset. Rebuild loads a new start through
``i_gen_*`` (``jgen_t``: generation, first page number, S_low, scan set, hold) before any record
is taken, and only then. Rebuild must have the anchor record the generation and its first page
before it does so. The given S_low, recovered from the last page header, becomes the durable
S_low. It must not restart at 0, because a host superblock closed before the cut would then wait
for a new durable page, and no record may come while the host waits for the space of that
superblock. With ``hold`` set, every header written afterwards carries the given S_low
and scan set instead of the live ones, and the given S_low is the effective S_low for sequence
bases and deallocate numbers, so no superblock may be opened during the hold. Rebuild ends the hold with ``i_hold_end_*``, a marker answered
(ready) once the page holding the last record taken before it is durable, and the hold ends in
that cycle.

Checkpoints and anchor
~~~~~~~~~~~~~~~~~~~~~~

The checkpoint and anchor sub-modules are instantiated beside the core in ``mft_journal`` and
reach it through these core ports:

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir (core)
     - Meaning
   * - ``ckpt_rec_*``
     - in
     - Checkpoint pair (``jckpt_rec_t``: segment, start page J, PPA of the copy's first page),
       valid/ready. Logged as a done record and a location record in one page.
   * - ``ckpt_slot_*``
     - in
     - Table and snapshot pages (``jmeta_slot_t``: kind, handle, ``aux``, ``last``),
       valid/ready. ``last`` seals the metadata group after the slot.
   * - ``ckpt_want_*``
     - in
     - Page bound to seal up to (valid, page), from the checkpoint sub-module
   * - ``ckpt_done_*``
     - out
     - Each checkpoint slot after its program (``jmeta_done_t``: ``aux``, PPA), valid only
   * - ``anchor_slot_*``, ``anchor_done_*``
     - in, out
     - Anchor slots (``jmeta_slot_t``, kind anchor), valid/ready, and their completions, valid
       only
   * - ``meta_tap_*``
     - out
     - Every metadata stream completion (``stream_done_t``), valid only
   * - ``sub_wr_*``
     - in
     - Snapshot beats (tag ``0x80``) and anchor page beats (tag ``0x81``), merged in
       ``mft_journal`` with the snapshot first, then with the staging writes onto ``MC_JOURNAL``
       by round robin. Staging tags never set bit 7, and the responses are routed by the tag.
   * - ``anchor_named_*``, ``meta_open_*``
     - in, out
     - Metadata superblocks named by a programmed anchor, in open order, and the open records of
       metadata superblocks as they reach the assign stage
   * - ``page_sealed``
     - out
     - One pulse per sealed page
   * - ``page_durable_*``
     - out
     - Each journal page after its program (``jmeta_done_t``: page number, PPA), valid only
   * - ``page_open``
     - out
     - Number of the open page, or of the next page when none is open. A copy records this as
       its J.
   * - ``durable_pages``
     - out
     - Every page below this number is durable
   * - ``dealloc_floor``
     - out
     - One above the highest deallocate number taken in this generation, all ones while a
       rebuild hold is active. It is cleared by a generation start, and the hold end raises it to
       placement's S_low.
   * - ``generation``
     - out
     - Current rebuild generation

The checkpoint sub-module reaches the translation engine through the journal's own client
``XC_JOURNAL`` (``o_xreq_*``, ``i_xrsp_*``), which carries its walks only.

Metadata superblocks are named too, but unasked: placement sends no request for them, and the
journal passes each name from the anchor sub-module, in open order, as soon as an anchor listing
that superblock is programmed, ahead of any host or relocation answer. A request answered in
order would deadlock, because the first metadata superblock is opened only for the journal page
that an earlier host naming waits for. A metadata name needs no scan-set place and no durable
page. It leaves with ``o_named_meta`` set, and a host or relocation answer with it clear, because
an anchor can name a metadata superblock that placement has already closed and left.
The anchor's error log entries and the core's share the ``SRC_JOURNAL`` port, the anchor's first.

The checkpoint sub-module keeps the oldest live J and the page range of each metadata superblock
from ``page_durable_*``, which is all truncation needs. The staging ring does not depend on it.

Ports
~~~~~

Besides the channels of the unit list, ``mft_journal`` has these ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_result_*``
     - in
     - Translation results (``xlate_result_t``), valid/ready, forked with the block manager
   * - ``i_sb_event_*``
     - in
     - Superblock events of placement (open or close, superblock, stream, stamp), forked with the
       block manager
   * - ``i_jevent_*``
     - in
     - Journal events of the block manager (``jevent_t``: escape type, superblock, erase count,
       plane, block), valid/ready
   * - ``i_name_req_*``, ``o_named_*``
     - in, out
     - Superblock naming, valid/ready both ways. ``o_named_meta`` marks a metadata name.
   * - ``i_jbar_*``, ``o_jbar_done_*``
     - in, out
     - Journal barrier of the collector, valid/ready both ways
   * - ``i_jforce_*``
     - in
     - Forced pages of placement's flush, valid/ready, ready only when served
   * - ``i_slow``, ``i_seq_head``
     - in
     - Placement's S_low and sequence head
   * - ``o_durable_slow``
     - out
     - S_low of the last durable page (0 after reset, the S_low of a generation start after
       rebuild)
   * - ``i_free_count``
     - in
     - Free pool level of the block manager, compared with ``RESERVE`` for the checkpoint interval
   * - ``o_meta_slot_*``, ``i_meta_done_*``
     - out, in
     - Metadata slots (``stream_slot_t``) and their completions (``stream_done_t``),
       valid/ready both ways
   * - ``o_seal_meta``
     - out
     - Pulse that seals the open metadata group
   * - ``i_gen_*``
     - in
     - Rebuild generation start (``jgen_t``), valid/ready
   * - ``i_hold_end_*``
     - in
     - End of the rebuild hold, valid/ready, ready only when served
   * - ``o_xreq_*``, ``i_xrsp_*``
     - out, in
     - Translation client ``XC_JOURNAL``, walks of the checkpoint sub-module
   * - ``o_mem_wr_req_*``, ``i_mem_wr_rsp_*``
     - out, in
     - Staging and snapshot writes, memory client ``MC_JOURNAL``
   * - ``o_log_*``
     - out
     - Error log, source ``SRC_JOURNAL``

The metadata slots go to a port of placement of their own, apart from the collector's relocation
slots, so a relocation slot waiting for its superblock never holds back a journal page.
Placement's stream done port is routed by the stream of each completion: metadata to the journal,
relocation to the collector.

Verification
~~~~~~~~~~~~

The unit test ``journal`` runs ``mft_journal_core`` and plays the checkpoint and anchor sub-modules
at its ports. It drives random translation results, superblock events, block manager events,
checkpoint pairs, barriers, forced pages and naming requests with random back-pressure, answers
staging writes and metadata slots from models of DRAM and placement, and resets the unit in
mid-traffic. The DRAM model answers each write after its own random delay, so responses return out
of issue order, and a write it answers with SLVERR leaves memory unchanged. A failed beat fails
again on some of its rewrites. An independent model in the testbench checks every record of every
staged page in order, every header, that no page goes to placement or into a program while a staging
write to its ring page is unanswered, that a naming answer comes only after a durable page holding
its open record and listing its superblock, that barriers and forced pages are answered only when
their pages are durable and in order, and that one metadata group at a time is in flight.
