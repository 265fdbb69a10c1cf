mft_gc
------

The collector frees superblocks. It takes victims from the block manager, reads each victim's
summaries, checks every slot that names an LBA against the mapping table, copies the slots that
still hold their mapping to the relocation stream, installs each copy by CAS, and erases the
victim once nothing maps into it. Two contexts run side by side: the policy context, which works
on the victim the selection tree gives, and the maintenance context, which works on one refresh
or wear victim at a time.

Victims
~~~~~~~

The policy context starts a victim while the block is running, the free count is below
``GC_START`` and it has no victim in progress. It asks the block manager for ``VR_POLICY``. A
response with ``found`` 0 means no closed data superblock exists, and the context asks again
after 256 cycles.

A policy victim must free at least a minimum number of slots, counted as its capacity minus its
valid count. While the free count is above ``RESERVE`` the minimum is one group
(``SLOTS_PER_GROUP``, 48) when a host write was placed since the previous policy victim was
taken, and four groups (192) when none was. At or below ``RESERVE`` it is one slot. A victim that
frees less is given back with ``SBC_RELEASE``. The context then asks again after 256 cycles, and
only once a host write has been placed or the free count has changed, so an idle drive shows no
victim state.

The rule keeps the collector from moving the same data round without end when ``GC_START`` is
more than the free pool can reach, for example because the streams hold their current and next
superblocks and metadata superblocks of the journal are live. A victim's last relocation group
is padded and can take as many slots as a nearly full victim frees, and with the host idle its
barrier and the naming of relocation superblocks each take a metadata group as well. At or
below ``RESERVE`` every victim that frees a slot is collected, because host writes wait there
for a superblock that only collection frees, so collection never waits for a host that waits
for it. A victim that frees nothing is given back there too. Moving it would only shift the
reserve into the relocation stream, so a run of such victims, as after a fill with no
overwrite, could empty the pool until the relocation stream waits for a superblock that no
collection can free. Note that a victim with live slots still waits in state victim while the
pool is empty, or holds only the superblock that placement keeps for the metadata stream, and
the relocation stream has no superblock, because only a truncation of the journal can then
return one. A victim that holds no live slot needs no relocation superblock
and is erased without its slot checks (below).

The maintenance context takes one request from ``i_maint`` at a time and asks
for ``VR_NAMED`` with its superblock. A request for a superblock that is not closed is answered
with ``found`` 0 and the maintenance request is dropped.

A taken victim is in state victim and out of both selection trees. It is not collected at once
in two cases:

* A host victim (stream hot or cold) waits until its close stamp is at or below
  ``i_durable_slow``, the S_low of the last durable journal page. Every host slot of the victim
  then has its mapping change in a durable page.
* A relocation victim waits until every relocation the collector placed before the victim was
  taken has resolved. This keeps a copy whose CAS is still due from being erased under it. The
  other context keeps relocating meanwhile. Its new relocations are not waited for, and they
  either fill the open relocation group or are sealed in it when that context's victim has no
  slot left, which is what lets the older copies in the same group resolve.

Once a victim is eligible (its close stamp durable, or its relocation generation drained) the
collector reads its valid count with ``SBC_READ``. A count of zero is final at that point, and the
victim goes straight to its erase conditions (steps 2 to 4 below) without a summary read, slot
check or seal. By then the block manager has taken every change that maps an LBA into the
victim. A host slot commits before S_low passes the close stamp, and a copy into a relocation
superblock is placed before the superblock closes, so its CAS belongs to the drained generation.
A valid count can stand above the number of entries that point into its superblock (a hidden
poisoned copy) but never below it, and the recount after a rebuild sets every count before the
block runs. A superblock that a rebuild restored closed without summary and that holds no live
slot is thus erased without a ``READ_OOB`` of each of its slots. The count in the victim response
is not used for this, because a just-closed superblock can still have commits outstanding when
it is taken.

Slot checks
~~~~~~~~~~~

The collector reads the summary slots of every die's last wordline into its staging pages and
fetches them over its memory read port. Summary slot k holds the LBAs of pages ``64 k`` to
``64 k + 63`` in the word layout of summary staging (interface specification, DRAM layout). The
staging pages of context c (region pages ``GC_PAGE + 32 c`` to ``GC_PAGE + 32 c + 31``) form a
ring, and each summary read takes the next free ring page r and the handle
``REGION_HANDLE_BASE + GC_PAGE + 32 c + r``. A summary read that completes uncorrectable, or whose
OOB fails its CRC or is not of kind summary, is replaced by an ``READ_OOB`` of every slot it
covers, and a slot whose OOB fails its CRC is treated as holding no LBA. Only slots of kind data
with an LBA below ``MAX_LBA`` are checked. In a superblock closed without summary every data
slot is read with ``READ_OOB``: its summary wordline is erased and fails the CRC. The same
fallback covers a summary slot k at or beyond the die's summary operations (12 per good plane),
which placement never programs, and a staging beat whose memory read fails, whose eight slots
are read with ``READ_OOB``. Beats of pages at or above ``GEO_PAGES - 3`` or of two absent planes
are never fetched, and words of absent planes are never checked.

A ``READ_OOB`` fails when it completes uncorrectable, or completes clean or corrected with an OOB
that fails its CRC and is not all ones. A failed ``READ_OOB`` is issued again for the same slot,
ahead of the scan's next slots, up to ``OOB_RETRIES`` (7) times, so a slot is read at most eight
times. A transient fault that hits 3% of reads thus leaves a slot unread with a chance below
10\ :sup:`-12`. An OOB of all ones is an erased slot and is not read again. When the last read also
fails, the slot is treated as holding no LBA, with no log entry of its own, because a page of a
failed or torn program gives such a slot in every scan of its victim. If an
LBA still maps into that slot, the victim's valid count stays above zero after the recount and
the victim is parked (erase condition 3), so the only copy of that LBA is never erased. The
parked superblock stays out of the free pool until the next FORMAT.

Each checked slot sends a LOOKUP of its LBA. A slot whose entry equals the slot's PPA is live,
and so is a slot whose LOOKUP failed (``success`` 0 after an AXI error other than SLVERR), since
only the CAS can then tell whether the copy is still current. A
live slot is read (``NOP_READ``, class relocation) into a handle from the collector's pool and
offered to placement on the relocation stream with kind data, its LBA, the handle, and the
victim PPA in ``aux``. When placement reports the copy programmed on the stream done port, the
collector sends ``CAS(lba, expected = victim PPA, new = copy PPA)``. A failed CAS means the
host changed the LBA meanwhile, so the copy is dead. Either way the handle returns to the pool.

A relocation read that completes uncorrectable, or whose OOB fails its CRC or names another
LBA, is logged as ``LOG_RELOC_UNCORRECTABLE`` with the LBA and the victim PPA, and the LBA is set
to POISON by ``CAS(lba, expected = victim PPA, new = POISON)``. Its handle returns to the pool.

Many slots are in flight at once. The victim is walked summary slot by summary slot, and within
a slot over every die, so the summary reads of all dies are issued together and their beats are
interleaved. LOOKUPs, relocation reads and CASes of every die overlap, and the relocation stream
is fed at one slot per cycle when the pacing asks for it. When a victim has no slot left to
offer, the collector pulses ``o_seal_reloc`` so that placement seals and pads the open
relocation group and the last copies resolve. While a live slot waits for a free handle and every
handle taken from the pool sits in placement (offered and not yet back on the stream done port),
the collector holds ``o_reloc_starved`` high, and placement seals its open relocation group once
no earlier relocation group is still in flight.

Handle pool
~~~~~~~~~~~

While the block is running the collector takes handles on the allocate port (``i_hal_*``) until
its pool holds ``GC_HANDLES`` (default 256). The pool is private, so the collector never waits on
host buffers. Handles leave the pool only for relocation reads and return once their copy is
resolved. A reset empties the pool, and it fills again from the allocate port once the block runs, so
the front end must offer handles again after every reset.

Erase
~~~~~

A victim is erased only when all of the following hold, checked in this order:

1. Every slot is checked and every relocation resolved, or the count read once the victim was
   eligible was zero.
2. The journal page holding the last record appended by then is durable. The collector asks on
   the journal barrier channel and waits for its answer.
3. The valid count read back with ``SBC_READ`` is zero. A count above zero parks the victim
   (``SBC_PARK``, ``LOG_PARKED``), but only once no valid-count recount is pending or running
   (``i_recount_busy`` low), because a hidden poisoned copy can hold a count above the true
   number of entries until the recount ends. The count is then read again.
4. No host read translated before the erase decision is outstanding. The collector waits for
   ``i_epoch_drained``, pulses ``o_epoch_flip`` and waits for ``i_epoch_drained`` again.

The collector then sends ``SBC_ERASING`` and one ERASE job (class erase) per block of the
victim from its block lists. When every erase completes clean it sends ``SBC_ERASED``, which
puts the superblock in the free pool and adds one to its erase count. An erase that fails is
logged as ``LOG_ERASE_FAIL`` with the block's PPA, and the superblock is retired with
``SBC_RETIRE``. The error handler then makes the failed blocks absent in the block remap and
returns the superblock to the free pool.

Pacing
~~~~~~

A 48-bit counter is cleared when a policy victim is taken. It adds the victim's valid count for
every host write placed (``i_host_placed``) and subtracts ``capacity - valid`` for every slot the
policy context offers to placement, saturating at zero. Host writes are held (``o_host_hold``)
while a policy victim is in progress and

``counter * (GC_START - RESERVE) > valid * capacity * (free - RESERVE)``

with ``free`` the free count, clamped at ``RESERVE``. The products are computed over pipeline
stages, so the hold lags the counter by a few cycles. The window thus shrinks linearly to zero
as the free count falls from ``GC_START`` to ``RESERVE``. The maintenance context is left out of
the counter and offers at most ``MAINT_SHARE``/256 of the relocation slots while the policy
context has slots waiting to be offered.

Sub-modules
~~~~~~~~~~~

Each context has a victim controller and a summary walker with its staging ring. The slot
checks, the relocations and the pacing are shared. ``mft_gc`` holds the job arbiter, the
completion stage, the staging read arbiter and the error log queue, and ``mft_gc_share`` the
other channels that both contexts use.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``mft_gc_victim``
     - Victim request, eligibility waits, erase conditions in order, superblock commands, erase
       count and result, one per context
   * - ``mft_gc_scan``
     - Walk over summary slots and dies: block lists, summary reads into the staging ring,
       interleaved staging fetch, ``READ_OOB`` fallback with its retries and unreadable slots,
       and in erase mode one ERASE job per present block, one per context
   * - ``mft_gc_split``
     - Beat queue, splitting of staging beats into slots, ``READ_OOB`` result queue and the
       merge of both into the slots to check
   * - ``mft_gc_check``
     - LOOKUP and CAS requests on ``XC_GC``, check records, response queues, live decision
   * - ``mft_gc_reloc``
     - Relocation reads, read checks, relocation stream with the maintenance share, copies back,
       CAS and poison queue, resolution counts, relocation generations
   * - ``mft_gc_pool``
     - Handle pool, its fill from the allocate port, and the handle to entry match
   * - ``mft_gc_pace``
     - Pacing counter and the pipelined window test
   * - ``mft_gc_share``
     - Victim and command channels, block list and barrier channels with a queue of requesting
       contexts because their answers come in order, and the read epoch sequence
   * - ``mft_gc_request``
     - One channel with one request outstanding, the policy context first, used for the victim
       and command channels

The summary walk visits summary slot 0 of every die (channel first, then die), then slot 1 of
every die, and so on up to the die's summary count ``(GEO_PAGES + 60) / 64``. For each die and
slot it requests the die's block list and, once a ring page is free, issues the read of that
slot. Slot k of a die with g good planes is the read of wordline page ``k / (4 g)``, good plane
``(k / 4) mod g`` and slot ``k mod 4`` of the last wordline. A die without a good plane is passed
over. A slot at or beyond the die's summary operations takes a ring page without a read and is
treated as a failed read. Each ring page keeps its die, its block list, its summary slot and a
beat cursor.

The fetch pointer visits the ring pages from the oldest to the newest in turn and issues one
beat from each page whose read is done and good, so the beats, and with them the slots to check,
alternate between dies. A page whose read failed becomes one scan item, which a walker issues as
one ``READ_OOB`` per cycle over its pages, good planes and slots. A ring page is freed, oldest
first, once every beat it needs has been issued and returned. The summary reads of the next
slots and dies therefore go out while earlier pages are still being fetched, and only the ring
size (32 pages a context) bounds the summaries in flight. At the reduced geometries of the
top-level tests every die has one summary slot, so the whole victim is read at once.

A staging beat is eight words of one page and two planes. Beats return in any order, so each
fetch takes the lowest free of 16 tags per context, which remembers the beat's ring page, page
and half. When a beat returns, each word with an LBA below ``MAX_LBA`` on a present plane is
marked, and the beat is queued with its die, page and the two blocks. The splitter then passes
one marked word per cycle as a slot to check.

Every response on a valid-only channel has a place reserved before its request goes:

.. list-table::
   :header-rows: 1

   * - Response
     - Place
   * - LOOKUP
     - Check tag (64) taken from a free list, and a response queue of 64
   * - CAS
     - Pool entry of the relocation, and a response queue of ``GC_HANDLES``
   * - Staging beat
     - Beats in flight plus queued stay below the beat queue depth (16 per context)
   * - ``READ_OOB`` completion
     - Reads in flight plus queued results, retries and unreadable slots stay below the result
       queue depth (8 per context). The retry and unreadable slot queues hold 8 each.
   * - Block list
     - One request per context outstanding
   * - Victim, command
     - One request outstanding for both contexts

Scheduler completions are taken every cycle, except an erase failure while the log queue is
full, because each result queue has a place for every job of its kind: a relocation read owns
its pool entry and the offer and failure queues have ``GC_HANDLES`` places.

The LOOKUP decision runs in two stages. The first reads the check record of the tag (context,
LBA, PPA), and reads it again every cycle it is held, so the RAM output always matches it. The
second compares the old entry with the PPA. A dead slot frees its tag at once, and a live slot
waits for a free pool entry. CAS responses have their own queue, so a live slot waiting for an
entry never holds back the CAS that would free one.

A live slot takes a pool entry, whose index names the relocation from then on: its read job
carries the index in ``ctx``, its owner and generation are flops indexed by it, and its LBA is
kept in a RAM of ``GC_HANDLES`` entries for the read check. A good read enters the offer queue of its context,
a failed one the failure queue, which logs it and queues its poison CAS. The copy that placement
returns carries the handle, and a match of the handle against the pool's handles gives the
index of its CAS. The compares are registered as the copy is taken, and the encoder of the match
works in the next cycle. The pool's handles are distinct, because the allocate port never gives a
handle twice while it is held, so at most one entry matches and each bit of the index is an OR
over the matching entries.

.. list-table:: Tables and queues
   :header-rows: 1

   * - Content
     - Size at default
   * - Check records, context, LBA and PPA by check tag
     - RAM, 64 x 65
   * - Handles of the pool, with the handle match
     - flops, 256 x 32
   * - Relocation LBAs by pool index
     - RAM, 256 x 32
   * - Read jobs (index, PPA)
     - RAM FIFO, 256 x 40
   * - Offer queues of both contexts, failure queue (index, LBA, PPA)
     - three RAM FIFOs, 256 x 72
   * - CAS queue (index, LBA, expected, new)
     - RAM FIFO, 256 x 104
   * - Staging beats of each context
     - RAM FIFO, 16 x 296
   * - Staging ring of each context (die, block list, summary slot, cursor, state)
     - flops, 32 x 67
   * - LOOKUP responses, CAS responses, free check tags
     - FIFOs of 64, 256 and 64
   * - ``READ_OOB`` retries (attempt, PPA) and unreadable slots (PPA) of each context
     - FIFOs of 8

.. list-table:: Encodings
   :header-rows: 1

   * - Field
     - Content
   * - Job ``ctx``
     - bits 31:30 kind (0 summary, 1 ``READ_OOB``, 2 relocation read, 3 erase), bit 29 context,
       bits 17:8 the victim of an erase, bits 7:0 staging ring page, pool index or, for
       ``READ_OOB``, the number of earlier reads of the slot
   * - Translation cookie
     - bit 15 CAS, bits 7:0 check tag (LOOKUP) or pool index (CAS)
   * - Memory read tag
     - bit 7 context, bits 3:0 beat tag

A relocation victim waits on a generation bit that every relocation carries from its pool
entry. Two counters hold the unresolved relocations of each generation. The waiting context
flips the generation once the older one has drained, and then waits until the generation it
closed has drained, which covers every relocation placed before it was taken. The relocation
generation thus never holds back the other context.

Both contexts share one read epoch sequence: it flips in a cycle where the old epoch is
drained, and answers every context that was waiting at the flip once the closed epoch has
drained.

The maintenance share is a credit: each policy slot offered adds ``MAINT_SHARE`` (up to 512), a
maintenance slot offered while a policy slot waits needs ``256 - MAINT_SHARE`` and spends it.
While no policy slot waits, maintenance slots go freely, because holding them would keep their
handles from the pool that the policy context needs.

A handle is held for the relocation read, the fill of its group and the group's program, so the
default of 256 keeps about five groups in flight, which the reads on every die of a victim need to
stay busy. The front end must offer at least 48, the data slots of one relocation group. A group
whose victim checks wait for a handle while the open relocation group holds every handle of the
pool is sealed partial on ``o_reloc_starved``, so relocation goes on.

The pacing products are split into 12-bit chunks, each multiplied by the low 6 and the high 5
bits of the 11-bit factor apart, and summed in four stages, so a change of the free count shows
in the hold six cycles later. The pulses of a host write and an offered slot are registered
before the counter, because both come from placement's event choice. The counter is kept as a
25-bit low part and a high part that adds the low part's carry one cycle later, so that no add
spans 48 bits, and the window test reads the counter one cycle late. A host write or an offered
slot thus shows in the hold eight cycles later. For eight cycles after a policy victim is taken the hold stays low while the new
victim's products settle.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``GC_HANDLES``
     - 256
     - Relocation pool, a power of two up to 256
   * - ``CHECK_TAGS``
     - 64
     - LOOKUPs in flight
   * - ``BEAT_DEPTH``
     - 16
     - Staging beats in flight or queued, per context
   * - ``OOB_DEPTH``
     - 8
     - ``READ_OOB`` reads in flight or queued, per context

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/gc``) drives the collector at two channels and two dies per
channel against models of the block manager, the translation engine, the die scheduler with the
NAND contents of five victims, DRAM staging, placement's relocation stream (a copy comes back
only once its group of 12 is full or sealed), read epochs and journal barriers, all with random
readiness and latency and responses in any order. The victims hold pads, dead slots and later
copies of an LBA in the same victim, absent planes and a spare block, and the test plants
uncorrectable and bad-CRC summary slots, failed staging beats, ``READ_OOB`` reads that fail
once, twice (uncorrectable, then a bad CRC) and on every read, uncorrectable relocation reads and
reads naming another LBA, a mapping no slot names (the victim must park after the recount), an
erase failure (the victim must retire) and host overwrites during the checks. One victim holds
no live slot and must be erased without any read of its slots. A maintenance
victim runs beside the policy victims. The test checks each job, request and command as it
happens (summary slot addresses and handles, no fetch beyond the data pages, CAS arguments,
erase only of a victim with no mapping, after a drained epoch and after a barrier that followed
the last CAS, the attempt number of each ``READ_OOB`` and no read of a slot after a good read or
an eighth failed one, no read of a victim before its count is read once it is eligible, no summary read
into a staging page whose summary or beats are still pending) and,
at the end, that every LBA live in a victim maps to its copy, to POISON where its read failed, or
to the host's value. The LBA of the slot that never reads keeps its mapping after exactly eight
reads, and its victim parks. Summary reads of every victim must have been in flight on at least two dies
at once, relocation reads of every policy victim too, and relocation reads on all four dies at
once at least once in the run. The pacing hold must equal the model's window test
whenever that has held still for 20 cycles. A victim given back with ``SBC_RELEASE`` must be the
policy victim of that moment and meet the model's own test of the give-back rule, and it is
offered again later. The rule itself is covered at the top level by ``wear_level`` and
``err_random``, whose quiet points follow a FLUSH with the free count below ``GC_START``.

The relocation stage (``mft_gc_reloc`` with its handle pool) is also proved with SymbiYosys
(``dv/formal/reloc``) at a pool of two entries, bounded at 20 cycles from reset, against
neighbours that answer only entries in the matching state. The proof shows that a read job takes
a free entry with that entry's handle, that each offer, copy CAS and poison CAS belongs to one
entry in the state that allows it, and that an entry not out is offered again. The take of an
entry after its CAS lies beyond the bound, so the same harness also runs on random choices at a
pool of eight entries in ``make formal``, with each rule as a concurrent assertion.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_cfg``, ``i_running``
     - in
     - Configuration, block running
   * - ``o_victim_req_*``, ``i_victim_rsp_*``
     - out, in
     - Victim request (``victim_req_t``, valid/ready) and response (``victim_rsp_t``, valid
       only, one outstanding)
   * - ``o_sb_cmd_*``, ``i_sb_cmd_rsp_*``
     - out, in
     - Superblock command (``sb_cmd_t``, valid/ready) and response (``sb_cmd_rsp_t``, valid
       only, one outstanding)
   * - ``o_blk_req_*``, ``i_blk_rsp_*``
     - out, in
     - Block list request (superblock, die) and response (``die_blocks_t``), the collector's
       own port on the block manager
   * - ``i_free_count``, ``i_recount_busy``
     - in
     - Free superblocks, valid-count recount pending or running
   * - ``o_xreq_*``, ``i_xrsp_*``
     - out, in
     - Translation client ``XC_GC``
   * - ``o_job_*``, ``i_done_*``
     - out, in
     - Scheduler client ``SC_GC``
   * - ``o_mem_rd_req_*``, ``i_mem_rd_rsp_*``
     - out, in
     - Memory read client ``MC_GC``
   * - ``o_stream_slot_*``, ``i_stream_done_*``
     - out, in
     - Relocation slots to placement, their programmed copies back
   * - ``o_seal_reloc``
     - out
     - Pulse that seals the open relocation group
   * - ``o_reloc_starved``
     - out
     - A live slot waits for a handle and every taken handle sits in placement
   * - ``i_hal_*``
     - in
     - Buffer-handle allocate port of the block
   * - ``o_epoch_flip``, ``i_epoch_drained``
     - out, in
     - Read epochs of the hazard table
   * - ``o_jbar_*``, ``i_jbar_done_*``
     - out, in
     - Journal barrier request and its answer, valid/ready both ways, answered in order
   * - ``i_durable_slow``
     - in
     - S_low of the last durable journal page
   * - ``i_host_placed``, ``o_host_hold``
     - in, out
     - One pulse per host write taken by placement, hold of host writes
   * - ``i_maint_*``
     - in
     - Maintenance victims (``maint_req_t``, valid/ready)
   * - ``o_log_*``
     - out
     - Error log source ``SRC_GC`` (codes 0x05, 0x07 and 0x08)
