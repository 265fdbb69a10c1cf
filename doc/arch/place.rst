mft_place
---------

Placement turns host writes and deallocates, and later relocation and metadata slots, into
sealed groups with sequence numbers and OOB, hands the die scheduler one program job per group,
and reports programmed slots back to the hazard table. It is built from a placement core that
takes one event per cycle and owns every stream's cursor, and from engines around it that each
read their own copy of the group buffers: the sequence reporter, the summary staging writer,
the job issuer and slot streamer, and the completion handler. The hot/cold classifier sits in
front of the core, and the S_low ring and the flush sequencer beside it.

.. list-table:: Sub-modules
   :header-rows: 1

   * - Module
     - Job
   * - ``mft_place_classify``
     - Hot/cold decision of each host write, with a pending buffer for out-of-order lookups
   * - ``mft_place_core``
     - Event choice, group open, fill and seal, sequence counter, PAD_IDLE, acknowledges
   * - ``mft_place_pool``
     - Free group buffers and the buffers each stream holds
   * - ``mft_place_super``
     - Superblock allocation, open and close events, naming, cursors
   * - ``mft_place_blocks``
     - Block lists fetched a group ahead
   * - ``mft_place_ring``
     - S_low holders and S_low
   * - ``mft_place_flush``
     - FLUSH sealing, the recorded head H and the flush done answer
   * - ``mft_place_report``
     - Sequence reports of sealed host slots and deallocates
   * - ``mft_place_stage``
     - Summary staging writes to DRAM, summary fences
   * - ``mft_place_issue``
     - Program jobs in seal order, superblock naming, slot operations with OOB and CRC-32C
   * - ``mft_place_done``
     - Program completions, program reports, handle releases, slot counters
   * - ``mft_place_walk``
     - Operation order of a group over its good planes (page, then plane, then slot)

Group buffers
~~~~~~~~~~~~~

The pool holds ``GROUPS`` buffers (192 at default) of 48 slots. A slot written at placement is
stored in four RAMs, one per reader, at address ``48 group + position``. Every group also has a
record written at seal, kept in two copies.

.. list-table::
   :header-rows: 1

   * - RAM
     - Content
     - Reader
     - Size at default
   * - Slot, issue copy
     - kind, LBA, handle, aux (hazard entry or expected old PPA)
     - slot streamer
     - 9,216 x 99 bits
   * - Slot, completion copy
     - kind, LBA, handle, aux
     - completion handler
     - 9,216 x 99 bits
   * - Hazard entries
     - ``hz_idx``
     - sequence reporter
     - 9,216 x 14 bits
   * - Slot LBAs
     - LBA
     - summary staging writer
     - 9,216 x 32 bits
   * - Group record, two copies
     - stream, summary flag, sequence base, operations, data slots, superblock, first page, die,
       good planes and blocks
     - slot streamer, completion handler
     - 192 x 135 bits each
   * - Job queues
     - group, stream, superblock open index, order, first PPA
     - job issuer
     - five RAM FIFOs of 192 x 66 bits

A buffer comes from a register FIFO of free indices, filled with every index after reset (one
per cycle). A stream may take one while it holds fewer than two, or while more buffers are free
than the other streams still need to reach two each. A buffer returns to the pool when both the
completion handler and the staging writer are done with it. The buffer of a failed group returns
once its slots have been read for re-placement.

Placement core
~~~~~~~~~~~~~~

Each stream keeps its current superblock, the next one once taken, a cursor (first page of the
wordline, channel and die of the next group), the block list of the cursor's die fetched ahead,
the open group (buffer, fill, operations, address) and, for the host streams, an idle counter.
The cursor walks a superblock stripe by stripe. Within a stripe the channel changes fastest:
(ch 0, die 0), (ch 1, die 0), ..., (ch ``GEO_CHANNELS`` - 1, die 0), (ch 0, die 1), and so on.
Wordlines 0 to ``GEO_PAGES``/3 - 2 hold data and the last one holds the summary.

Every cycle the core runs one event, picked in this order:

1. A stream event, lowest stream first: a requested seal of its open group, the next summary
   group of its summary stripe, a die passed over, or the close of its full superblock and the
   change to its next one.
2. A re-placed slot of a failed group (see ``mft_errh``).
3. A slot from the metadata port.
4. A host unit from the classifier or a slot from the relocation port, alternating when both can
   go.

The relocation and metadata slots have ports of their own, and each goes whenever its own
stream can take it. A relocation slot that waits for its stream's first superblock therefore
never holds back a metadata slot, which matters because the relocation superblock is named only
once a journal page is durable. Metadata slots go first because the journal keeps at most one
metadata group in flight, so they cannot starve the other sources.

A slot either fills the open group of its stream or opens a group at the cursor (taking a
buffer and the prefetched block list in the same cycle) and then advances the cursor. A slot
that fills the group seals it in the same cycle, so one slot per cycle reaches a sealed group as
long as buffers, block lists and superblocks are ready. A host write that is not FUA is
acknowledged when it is placed. A deallocate takes the next sequence number at once, joins the
S_low ring and is reported, and is not placed.

Sealing a group sets its sequence base to the sequence head and adds the group's operation
count (12 per good plane) to the head, so the group's operations take consecutive numbers in
operation order: data slots first, then pads. The seal writes the group record, queues the
staging work, queues the program job (data groups) and, for a host group, allocates an S_low
holder and queues its sequence reports. A group is sealed when it is full, when the flush
sequencer or the ``i_seal_req`` port asks, or after ``PAD_IDLE`` cycles without a new slot in a
host stream. The open relocation group is also sealed while ``i_reloc_starved`` is high and the
relocation stream holds no other group buffer. The collector raises it when a live slot waits for
a handle and every handle it has taken sits in placement, which a small handle pool allows.
Without the seal those handles would stay in the open group for good. A group never spans two superblocks, so no seal is needed at a superblock
change.

A die whose block list has no good plane (every block absent or grown bad) is passed over: the
cursor moves on without opening a group, in the summary stripe too.

When the cursor reaches the summary stripe and the stream has no open group, the core makes one
summary group per die, one per cycle, each opened and sealed at once with no data slots. After
the last one it sends the close event (stamp: the sequence head) as soon as the event queue has
room, whether or not the stream holds its next superblock, and changes to the next superblock
once it has one. A host stream at ``RESERVE`` gets no next superblock, and its full superblock
must still close, because only a closed superblock can become the victim whose collection lets
the stream go on. The metadata stream passes over every die of its summary stripe instead, so a metadata
superblock is closed without summary. No unit reads a metadata summary, and its program would
wait behind the summary groups of the other streams, where journal truncation could erase the
superblock first. A stream asks blkmgr for its next superblock when the cursor enters the last data stripe,
so the data stream does not wait at the change, and keeps asking after the close until it has
one. The first superblock of a stream is taken when
its first slot arrives. A host stream asks only while the free count is above ``RESERVE``,
and blkmgr refuses it otherwise, so host placement stops at the reserve. The metadata stream
asks while the pool is not empty. The relocation stream asks while the free count is above 1,
or for the last free superblock while the metadata stream's current superblock has its cursor
before the last data stripe. At or below ``RESERVE`` the metadata stream asks for its next
superblock only once its cursor has passed the end of its current one, not at its last data
stripe.
One allocation is in progress at a time,
so a request is made only when blkmgr can answer it and, for a host or relocation stream, when
the naming queue has room for its request. The naming queue has eight places, the length of the
journal's list of open records, so no open event in the event queue waits for the journal. An allocation waiting on the journal for naming room
would otherwise keep the metadata stream from the superblock that the journal needs. On every
allocation the core sends the open event (stamp: the sequence head) and, for a host or
relocation stream, a naming request to the journal.

A host stream that has passed the end of its superblock (or has none) while a re-placed slot
waits for it asks under the relocation stream's rule instead, and marks the request
(``o_sb_alloc_replace``) so that blkmgr takes it as it takes a relocation request. The re-placed
host units still count against the failed group's S_low holder, which keeps S_low below the
close stamp of every host superblock closed after that group was sealed, and the collector takes
a host victim only once the durable S_low has passed its close stamp. At the reserve only that
collection could free a superblock for the stream, so without the exception the collector and
the stream would wait for each other. New host units follow the re-placement group into the
superblock, so the stream goes below the reserve by at most one superblock each time its
re-placed units find it full.

The last free superblock is kept for the metadata stream because truncation alone returns a
metadata superblock, and truncation moves only as journal pages are programmed. Relocation may
still take it while the metadata stream has a stripe of room, because the collector's barriers
and the naming of the relocation superblock need only a few journal pages, and the erase of its
victim then refills the pool. A metadata superblock taken a stripe ahead at the reserve would
instead keep a superblock from the collector with no page to place in it. A journal page can
wait at the change for one allocation, which is short. After a power cut the metadata stream
starts without a superblock, and the rebuild waits for its journal pages to be durable, so the
last free superblock matters most there.

The sequence counter starts at 1 after reset and is loaded by ``i_seq_set`` (format or rebuild).

The core keeps the open groups and the event choice, and three sub-modules hold the rest of the
stream state. ``mft_place_pool`` holds the free buffer FIFO, the two owner flags of every buffer
and the count of buffers each stream holds, and tells the core per stream whether a buffer may be
taken. ``mft_place_super`` holds each stream's current and next superblock with their open
indices, the cursor, the single outstanding allocation request, the event queue towards blkmgr,
and the naming queue with its record of requesting streams, from which it counts the names
returned per stream. It moves the cursor on every group open and resets it when a stream takes
its first superblock or changes to the next one. ``mft_place_blocks`` holds one block list per
stream, each empty, requested or ready. It requests the list of the lowest stream whose cursor
has none, keeps the requesting streams in a FIFO because blkmgr answers in order, and empties a
stream's list when a group of that stream opens.

Host pacing
~~~~~~~~~~~

While ``i_host_hold`` is high the core takes no host write. A write at the head of the
classifier output waits there, and a deallocate at the head is still taken. ``o_host_placed``
pulses in the cycle the core takes a host write, one pulse per write. The hold is an input of
the event choice only and adds no register.

Hot/cold classifier
~~~~~~~~~~~~~~~~~~~

With ``HOT_COLD`` = 0 the classifier is a wire and every host write goes to the hot stream. With
``HOT_COLD`` = 1 a write with the hot hint and every deallocate pass straight to the core. Any
other write is stored in a pending buffer of ``CLASSIFY_DEPTH`` entries (64, one RAM) and sends a
LOOKUP on the ``XC_CLASSIFY`` port with the entry index as cookie. An UNMAPPED or POISON old entry,
or a poisoned response, makes the write cold. Any other old entry goes to blkmgr's superblock
info port, and the write is hot when the sequence head minus the superblock's open stamp is below
``HOT_WINDOW`` (and the PPA names a superblock). The info response is registered before the age
is computed, so its write is decided in the second cycle after the response. Decided writes leave
in decision order, so responses that return out of order never hold back a later write. Every queue of the classifier
has one place per pending entry, so the valid-only responses always find room.

S_low ring
~~~~~~~~~~

A holder is an entry of a ring of ``HOLDERS`` entries (256 at default); ``holder_t`` carries its
index. A sealed host group takes a new holder whose count is its number of host slots. A
deallocate shares the newest holder while that holder is a deallocate holder with a live count
below 32, and takes a new one otherwise. Each holder release decrements its count. The head moves
past holders whose count is zero, and S_low is the sequence number of the head holder (read from
a 256 x 48-bit RAM, with a bypass for the holder written in the same cycle) or the sequence head
when the ring is empty. Holders are created in sequence order, so the head holds the lowest
number. A shared holder keeps the number of its first deallocate, which can only hold S_low lower
than needed. The core stalls a seal or deallocate while the ring is full.

Flush
~~~~~

An accepted FLUSH raises the seal request of both host streams. Once neither has an open group
left to seal, the sequencer records the tag and H, the sequence head at that moment, in a queue
of four. The oldest entry waits until S_low is at least H, then asks the journal to make durable
every page with deallocate or poison records below H (``o_jforce``, answered by ready; the top
ties it high until the journal exists), and then sends flush done. H only grows, so flushes
complete in acceptance order.

Sequence reports
~~~~~~~~~~~~~~~~

The sequence reporter takes one queue entry at a time: a sealed host group sends one report per
host slot (sequence base plus position, hazard entry read from its RAM, the group's holder), and
a deallocate sends its single report. It sends one report per cycle into a four-entry output
queue, issuing a read only when the queue has room for it.

Summary staging
~~~~~~~~~~~~~~~

The staging writer takes sealed groups in seal order from a queue with a place for every buffer.
For a data group it walks the 48 words of the group's wordline in the staging area of its
(stream, die) and writes each 32-byte beat in full: the placed slot's LBA, or ``0xFFFF_FFFF`` for
a pad, a metadata slot or an absent plane. This is one word per cycle and six writes per group. Beats go from a
four-entry queue through a request register to the ``MC_PLACE`` write port under sixteen tags.
Each tag keeps its beat and address until the write is answered OKAY, because responses of
different tags can return out of order. A write answered with an error is logged and its tag is
queued for a rewrite, which takes the request register ahead of new beats. A fourth failure of
one beat in a row frees its tag without another write, so a DRAM that keeps failing cannot stop
the writer.

A summary group stops the writer until no tag is busy, so every staging write issued so far has
been answered OKAY or given up, then goes to the job issuer, and marks its (stream, die) area busy. A later data group of the same
area waits until that summary program completes, because the sequencer reads the staging pages
when it programs them and the new superblock would overwrite them. Groups of other areas behind
it wait too, and the group buffers they hold return to the pool later. Data programs never wait
for the staging writer.

Summary group operation k of die d in stream s is a summary slot for k below
ceil((``GEO_PAGES`` - 3) / 64), with handle ``REGION_HANDLE_BASE + SUMMARY_PAGE + (4 d + s) 32 +
k`` and kind summary, and a pad otherwise.

Program jobs and slot operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Data groups enter the job queue of their stream when sealed, and summary groups enter a fifth
queue when staged. An anchor group (a stream slot of kind anchor) waits in a register of its own
and goes ahead of them, as described with the journal's anchor. A queue head may go when its superblock is named: each stream counts its
superblock allocations and the names returned, and a group carries the open index of its
superblock. The journal answers host and relocation requests in request order and names a
metadata superblock unasked once an anchor lists it, because the journal page that an earlier
request waits for can only be programmed into a named metadata superblock. The journal marks each
metadata name (``i_sb_named_meta``), and placement counts a marked name for the metadata stream and
any other for the stream at the head of its naming record. A match with the metadata stream's
current or next superblock cannot serve instead, because an anchor can name a metadata superblock
that the stream has already closed and left. A summary group also waits until every data
group its stream sealed before it has gone, so each die's blocks see their pages in order. A
round-robin arbiter over the five heads fills the program job register: class by stream, op
PROGRAM, PPA of the group's first slot, group index in ``group`` and ``ctx``.

A block whose program failed must not be programmed again, also by groups sealed before the
failure. The issuer therefore lets a queue head go only when the completion of the previous group
of its (stream, die) pair has been judged by the completion handler (``pending``, one bit per
pair), so the groups of a pair reach the scheduler one at a time. Each judged completion with
failed planes stores them with the group's superblock and the blocks of those planes, at the pair
and the low two bits of the superblock's open index (a RAM of 2,048 entries). The open index bits
keep a summary group that waits behind data groups of the stream's next superblocks apart from
their failures. An entry is never cleared, so it can outlive the erase of its superblock. The
stored blocks keep a later open of that superblock, whose failed blocks have been retired and may
have been replaced by spares, from matching it. When a group is loaded into the job register, the
issuer reads the superblock and blocks of the group (a RAM written at seal) and the stored entry,
and a group of the same superblock skips every plane whose block is a stored one:

* If it keeps at least one plane, it is programmed on the kept planes, so each of their blocks
  still sees its pages in order. Each operation carries the slot of its position in the sealed
  group, so the summary staging words of the kept planes name what they hold, and the operations
  take consecutive numbers from the group's sequence base. The numbers of the left-out operations
  stay unused. The job PPA names its first kept slot.
* If it keeps none, no program job is sent. The group reaches the completion handler as a clean
  completion in the cycle after it leaves the job register, ahead of the scheduler's completions.

The skipped planes of a group are kept until its completion (see Program completions). They are
stored for its pair again when it is judged, so later groups skip them as well. The block manager's
grown bad mark keeps the planes out of every list fetched after it. Anchor groups are neither held
nor skipped, because the anchor writer leaves a failed anchor block by itself.

When sched names a group on the group stream, the streamer reads its record and then sends one
slot operation per cycle in operation order (page, then plane over the good planes, then slot),
with ``last`` on the final one. The operation's OOB holds the LBA (``0xFFFF_FFFF`` for pad and
summary slots), the sequence base plus the position, the stream, the kind and the CRC-32C of
bytes 0 to 11. Pads have ``pad`` set and handle 0. One group streams at a time. The CRC over
sequence number and stream is summed in the cycle of the slot RAM read, and the part over kind
and LBA in a stage of its own after it, so an operation enters the output queue two cycles after
the streamer issues it.

Program completions
~~~~~~~~~~~~~~~~~~~

A completion with status clean or corrected walks the group's operations, one per cycle, and
pulses one slot counter per operation: ``host_slot`` for a host data slot, ``reloc_slot`` for a
relocation data slot, ``meta_slot`` for a summary slot or a metadata data slot, ``pad_slot`` for
a pad. Each host data slot sends a program report (hazard entry and PPA) and releases its handle
on the handle free port. A relocation or metadata data slot leaves on the stream done port
instead. The group buffer then returns to the pool, and a summary group frees its staging area.

A clean completion of a skipped group walks its kept planes as above, and then queues the group for
re-placement with no notice, as a failed group whose slots on the kept planes are passed over like
dropped ones. Any other status sends a program failure notice to the error handler (naming the
first slot programmed) and queues the group for re-placement (see ``mft_errh``). The failed group
sends no report and releases no handle, and its S_low holder stays taken until its host units
commit from their new locations or are dropped and replaced by a committed later unit.

Ports
~~~~~

Besides the channels of the unit list, ``mft_place`` has these ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_reloc_slot_*``
     - in
     - Relocation slots of the collector (``stream_slot_t``: stream, kind, LBA, handle, aux),
       valid/ready
   * - ``i_meta_slot_*``
     - in
     - Metadata and anchor slots of the journal (``stream_slot_t``), valid/ready
   * - ``o_stream_done_*``
     - out
     - Their completions with the programmed PPA (``stream_done_t``), valid/ready. ``failed`` is set
       only for an anchor slot whose program failed.
   * - ``o_drop_query_valid``, ``i_drop_query_ready``, ``o_drop_query_idx``
     - out, in, out
     - Hazard entry of a failed host slot, asking whether it is dropped (``hz_idx_t``)
   * - ``i_drop_rsp_valid``, ``i_drop_rsp_drop``
     - in
     - Answers in query order, valid only. ``drop`` set means the slot is dropped
   * - ``i_drop_free_valid``, ``o_drop_free_ready``, ``i_drop_free_handle``
     - in, out, in
     - Handles of dropped writes from the hazard table, put on ``o_hfree`` in cycles without a
       program report
   * - ``i_seal_req``
     - in
     - One pulse per stream seals its open group
   * - ``i_reloc_starved``
     - in
     - The collector waits for a handle and placement holds every handle it has taken
   * - ``i_host_hold``, ``o_host_placed``
     - in, out
     - Hold of host writes, and one pulse per host write taken
   * - ``o_jforce_*``
     - out
     - Flush journal hook, valid/ready, payload the recorded head H
   * - ``i_seq_set_valid``, ``i_seq_set``
     - in
     - Loads the sequence counter
   * - ``o_seq_head``, ``o_slow``
     - out
     - Sequence head and S_low
   * - ``i_sb_named_meta``
     - in
     - Marks a name on ``i_sb_named`` as that of a metadata superblock
   * - ``i_free_count``
     - in
     - Free superblocks, from blkmgr
   * - ``o_sb_alloc_replace``
     - out
     - Marks a host stream's allocation request as one for re-placed units, held with the request
   * - ``o_sb_event_close``, ``_sb``, ``_stream``, ``_stamp``
     - out
     - Superblock event fields
   * - ``o_blk_req_sb``, ``o_blk_req_die``
     - out
     - Block list request fields
