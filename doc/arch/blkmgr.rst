mft_blkmgr
----------

The block manager owns the superblock table, the free pool, the valid and erase counts, the
selection trees that give garbage collection its victims, the block lists of the superblocks in
use, and the tables that map a block back to its superblock.

Tables
~~~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - Content
     - Size
   * - Superblock table
     - state, stream, no-summary flag, erase count, capacity, close stamp, refresh flag
     - 1,024 x 99 bits
   * - Open stamps
     - sequence head when the superblock was opened
     - 1,024 x 48 bits
   * - Valid increments, valid decrements
     - one count each per superblock, in two sets (live and shadow)
     - four of 1,024 x 24 bits
   * - Reverse spare table
     - used bit and superblock of each (plane, spare index)
     - 16,384 x 11 bits at ``SPARE_SLOTS`` = 32
   * - Spare map
     - used bit of each spare slot, one row per plane
     - 512 x 32 bits at ``SPARE_SLOTS`` = 32
   * - Free pool
     - erased superblocks in push order
     - RAM FIFO of 1,024 x 10 bits
   * - Block lists
     - present bit and block of every plane, one 16-plane remap beat a word
     - 384 x 176 bits at ``LIST_SLOTS`` = 12

The leaf queue (8 x 22 bits), the leaf update queue (4 x 127 bits) and the list slot registers are
flip-flops. The RAMs of the
selection trees are listed with them.

After reset the block clears every table, one address per cycle for the length of the reverse
spare table (16,384 cycles at default). ``o_init_done`` rises when the sweep ends, and every
ready stays low until then.

.. list-table:: Sub-modules
   :header-rows: 1

   * - Module
     - Job
   * - ``mft_blkmgr_table``
     - Superblock table, free pool, allocation, events, victim claims, superblock commands, leaf
       queue and leaf updates, highest erase count
   * - ``mft_blkmgr_lists``
     - List slots, block remap loads on ``MC_BLKMGR``, capacities, block list answers of both
       ports
   * - ``mft_blkmgr_locate``
     - Address to superblock, reverse spare table, open stamps and the superblock info port
   * - ``mft_blkmgr_spares``
     - Spare map, spare queries and claims of the error handler, merged reverse spare table writes
   * - ``mft_blkmgr_counts``
     - Two count sets (``mft_blkmgr_count_set``, each an increment and a decrement RAM with its
       update pipeline), the live choice and the count model
   * - ``mft_blkmgr_recount``
     - Walked window, wanted flag, start, swap and shadow clearing of the recount
   * - ``mft_blkmgr_readout``
     - Readout periods, read claims and registers
   * - ``mft_blkmgr_select``
     - Selection trees

Table operations
~~~~~~~~~~~~~~~~

Every change of the superblock table is an operation of ``mft_blkmgr_table``. An operation reads
the table entry and the live valid count of its superblock in the cycle it is taken and writes
the entry in the next cycle, and one operation can be taken every cycle. An operation on the
superblock that the previous one writes takes the entry from that write. Operations
are taken in this order of priority: placement's open and close events, superblock commands,
victim claims, free pushes of FORMAT, refresh marks of the wear unit, restores of rebuild,
superblocks lost by the error handler, leaf refreshes from the leaf queue, and the refresh sweep after a recount. The count RAMs have one read
port, so the result stream waits in the cycle an
operation is taken.

Each operation that changes the state, capacity, close stamp or erase count sends a leaf update
with the entry it writes and the valid count it read. A live count write pushes its superblock
into the leaf queue, and the two writes of one record go in as one entry. A record that moves a
slot within one superblock leaves its count as it was and pushes nothing. A leaf refresh is an
operation that reads the entry and count and sends the leaf without a write. Because the queue
holds superblock numbers and every leaf is built from the table when it is sent, a leaf can
never carry an older value than one sent before it. The result stream waits while the queue
holds 7 or more of its 8 entries, since one record can be in flight between the decision and its
push. A refresh holds the result stream for its take cycle, so records that change two counts in
two superblocks pass at one per three cycles once the queue is full. Leaf updates leave through a
four-entry queue, and an operation is taken only while that queue has room for it and for the
operation in its write cycle.

Free pool and allocation
~~~~~~~~~~~~~~~~~~~~~~~~

A free push of FORMAT and an ``SBC_ERASED`` command append the superblock to the pool, set its
state to free and add one to its erase count. An allocation request pops the oldest free
superblock, has its block list loaded and then answers. A request of a host stream is taken only
while the free count is above ``RESERVE``, unless it is marked as a re-placement request
(``i_sb_alloc_replace``). A marked request, and a relocation or metadata request, is taken
whenever the pool is not empty. One allocation is in progress at a time. ``o_free_count`` gives
the pool level two cycles after a push is taken. An open event sets state open, the stream, the open
stamp and the capacity of the loaded list, and a close event sets state closed and the close
stamp and releases the list.

A restore of rebuild writes the whole entry of one superblock (``sb_restore_t``: state, stream,
no-summary flag, erase count, capacity and close stamp) and sends its leaf update. A restore with
state free also appends the superblock to the pool, so the pool takes the free superblocks in
restore order. A restore is taken only while the pool has room, may name no superblock 0, and may
not give the states open, victim or erasing. It leaves the open stamp and the valid counts as they
are, since the recount after rebuild sets the counts.

A superblock that the error handler reports on ``i_lost_*`` is set retired (state 7) from any
state, with its refresh flag cleared and every other field kept, and it sends its leaf update.
It is not appended to the pool and is journaled by no record, because its remap names no present
plane and a rebuild restores it retired from that.

Valid counts
~~~~~~~~~~~~

A translation result record whose old entry is mapped decrements the count of the old entry's
superblock, and one whose new entry is mapped increments the count of the new entry's
superblock. To take one record per cycle with one read and one write per RAM, the increments and
decrements are kept in two RAMs, and a superblock's valid count is the increment total minus the
decrement total (modulo 2^24). Each RAM is updated by a read in one cycle and a write of the
read value plus one in the next. The write of the previous cycle is not yet visible to the read,
so the update takes the previous write's value when both name the same superblock. Reads of the
table operations take the same forwarding.

There are two such sets. The live set holds the counts, and the shadow set is used by the
recount. Both sets read every record and write it as the recount decides.

A record of client ``XC_REBUILD`` with ``walk`` low is an UPDATE of power-loss rebuild (steps 4
and 6) and changes no count. The counts are zero after reset and were never set for the loaded
table, so an old entry of such a record may name a superblock whose count is already zero. These
records come only between the REBUILD start and the recount that ends the rebuild, and that
recount sets every count. The record's own client and ``walk`` bit mark this window, so the block
manager needs no signal from rebuild. Records of every other client change the counts as
described above.

A simulation model of each set checks that no count falls below zero or rises above the capacity
of a superblock with every plane present.

Superblock readout
~~~~~~~~~~~~~~~~~~

The readout registers show the entry named by ``i_sb_select`` for the superblock registers of
the register file. The readout works in periods of four cycles. In each period it reads the
superblock table once, and the increment and decrement RAMs of the live set together once, at
the selected address. A read is made in the first cycle of the period in which no count update or
table operation reads that RAM. A read still missing in the last cycle of the period claims that
cycle (``o_claim``): the table takes no operation and the result stream is held at the count
stage, so the ports are free. A new selection makes both reads due again at once. Under any
traffic the outputs show a selection once it has been held for five cycles, and the
assertion ``a_selection_shown`` checks this bound. With the register write before it and the
read data stage of the register file after it, a read issued 7 cycles after the ``SB_SELECT``
write returns the new superblock, within the interface's bound of 8.

Because an update uses its read data only in the cycle after its own read, a readout read never
reaches the value that an update or its forwarding takes. A readout read in the cycle of a write
to the same entry returns the old value until the next period. A claim costs at most one cycle
of table operations and count records in four, and only when no idle cycle came earlier in the
period. The outputs are zero from reset until the clearing sweep ends. A simulation check
compares the valid count with the count model once seven quiet cycles (no count write, table
operation, set clearing or select change) have passed. Note that the leaf refreshes of the last
records and the refresh sweep after a recount are table operations, so a quiet point comes only
after them.

Address to superblock
~~~~~~~~~~~~~~~~~~~~~

A mapping entry with page 2,047 (UNMAPPED, POISON) names no superblock. A block below
``GEO_SUPERBLOCKS`` is its own superblock. A block in the top ``SPARE_SLOTS`` blocks of a plane
is a spare, whose superblock comes from the reverse spare table at (plane, 1,023 - block). Any
other block, and an unused spare entry, names no superblock and changes no count. FORMAT marks a
factory-bad spare used with superblock 0, which holds no host data, so no mapping entry names it. The table has
one read port, shared by the result stream (which goes first) and the superblock info port, so a
record or request that needs it takes one extra cycle per lookup. FORMAT writes the entries
through ``i_spare_wr_*``.

The superblock info port answers in request order, two cycles after a request is taken without
a lookup: the superblock, its open stamp and whether the address names a superblock.

Selection trees
~~~~~~~~~~~~~~~

``mft_blkmgr_select`` keeps one leaf per superblock and two tournament trees over them. The
victim tree ranks the leaves in the victim set, and the wear tree ranks the leaves in the wear
set. A superblock is in both sets while it is closed or closed without summary, its stream is
hot, cold or relocation, and it is not superblock 0. The block manager sends a leaf update
whenever one of these inputs of a superblock changes: state, valid count, capacity, close stamp
or erase count.

.. list-table:: Ports of ``mft_blkmgr_select``
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_policy``
     - in
     - 0 greedy, 1 cost-benefit
   * - ``i_seq_head``
     - in
     - Sequence head, the clock of the ages
   * - ``i_upd_valid``, ``o_upd_ready``, ``i_upd``
     - in, out, in
     - Leaf update (``select_leaf_t``: superblock, member, valid count, capacity, close stamp,
       erase count), valid/ready
   * - ``o_victim_valid``, ``o_victim_sb``
     - out
     - Root of the victim tree, valid while the victim set is not empty
   * - ``o_wear_valid``, ``o_wear_sb``, ``o_wear_erases``
     - out
     - Root of the wear tree: the member with the lowest erase count, and that count

A leaf holds the last update of its superblock, and every leaf is out of both sets after reset.
The module clears its leaves in its first ``LEAVES`` cycles after reset and keeps
``o_upd_ready`` low until then. It takes at most one update per cycle. After an update is taken
the roots reflect it within ``ROOT_LATENCY`` (16) cycles.

The wear tree returns the member with the lowest erase count. In greedy policy the victim tree
returns the member with the most free slots, its capacity minus its valid count (none when the
valid count is at or above the capacity), so that a superblock with absent planes is not taken
ahead of a fuller one that frees more. In cost-benefit policy it returns the member with the
highest score

``score = L(capacity - valid) + L(age) - L(valid) + 16,384``

where ``age`` is ``i_seq_head`` minus the close stamp (0 when the stamp is ahead), a member
with valid count 0 scores 65,535, and any other member whose valid count is at or above its
capacity scores 0. ``L`` is a base-2 logarithm in 8 fractional bits from a constant table: for
``x`` of 1 or more with its highest one at bit ``e``, ``L(x) = 256 e + T(f)``, where ``f`` is the
six bits below bit ``e`` (missing bits are 0) and ``T(f) = round(256 log2(1 + f / 64))``.
``L(0)`` is 0.
Ties in every tree go to the lowest superblock number.

Scores age while no update arrives, so every cycle that takes no update rescores one leaf in
round-robin order with the current ``i_seq_head`` and policy. A policy change takes effect
through the same rescoring. Once no update has been taken for ``LEAVES + ROOT_LATENCY`` cycles,
the victim root is exactly the best member under the current ``i_seq_head`` and policy, if
``i_seq_head`` and policy held still over that time.

The number of leaves is the parameter ``LEAVES`` (1,024 by default, at least 2), and the
superblock of an update must be below it. The tree has n = ceil(log2 ``LEAVES``) levels above
the leaves. The module takes one item per cycle into one
pipeline: a clear during the sweep, the update taken in that cycle, or else the rescore of the
next leaf. A rescore reads its fields from a per-leaf copy of the update, which every clear and
update writes. Because that read is issued one cycle ahead, a rescore of the leaf written in the
previous cycle takes the fields of that write instead.

.. list-table:: Pipeline of ``mft_blkmgr_select``
   :header-rows: 1

   * - Stage
     - Work
   * - Entry
     - Choice of clear, update or rescore, and the leaf copy write or read
   * - Score 1
     - Age (48-bit subtraction), free slots (capacity - valid), valid count 0, valid count at or
       above capacity
   * - Score 2
     - Leading-one detects of free slots, age and valid count
   * - Score 3
     - Fraction bits and table reads, giving the three values of ``L``
   * - Score 4
     - Score, victim key and wear key
   * - Level 0
     - Leaf keys written, sibling leaf read
   * - Level k
     - Path node compared with its sibling and written, sibling at level k read (k from 1 to
       n - 1)
   * - Root
     - Last compare, written to the root registers

The victim key is 2^24 - 1 minus the free slots in greedy policy and 65,535 minus the score in
cost-benefit policy, so both trees keep the lower key. Each level stage writes the node on the path of its
leaf and reads the sibling node, and the next stage compares the two. Every node is thus
recomputed from both stored children, so updates in flight on a shared path need no forwarding
and the root is exact once the last of them leaves the pipeline. A clear writes empty nodes up
to the root. The leaf copies and every level sit behind the 1R1W RAM wrapper, so only those of
more than 4,096 bits become RAMs. At 1,024 leaves these are the leaf copies (117 bits a leaf),
the leaf keys (45 bits) and levels 1 to 4 (66 bits a node). An update taken at clock edge t reaches the root registers at
edge t + 5 + n (t + 15 at 1,024 leaves). The roots show no member from reset until
an update reaches them after the sweep.

Refresh flags
~~~~~~~~~~~~~

A refresh mark from the wear unit sets the refresh flag of its superblock unless the superblock
is free or retired. A free push and ``SBC_ERASED`` clear it. A table write that leaves the
superblock in the victim set with the flag set, where before the write it was out of the set or
unflagged, pulses ``o_refresh_valid`` with the superblock in the cycle after its write. A mark
sends no leaf update.

Victims and superblock commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The collector claims a victim on the victim request channel. ``VR_POLICY`` claims the victim
root, ``VR_WEAR`` the wear root and ``VR_NAMED`` the superblock it names. The claim succeeds when
the superblock is in the victim set at the time the table is read, since a root can lag the
table, and a root that shows no member fails the claim. A successful claim sets the state to
victim, keeps whether the superblock was closed without summary, takes the leaf out of both
sets, loads the block list, and then answers with ``found`` 1, the stream, the valid count read
with the table, the capacity of the loaded list and the close stamp. Otherwise the answer has
``found`` 0 and comes two cycles after the request is taken. One request is answered at a time,
in order.

.. list-table:: Superblock commands
   :header-rows: 1

   * - Command
     - From state
     - Action
   * - ``SBC_READ``
     - any
     - Answers the valid count and erase count, no change
   * - ``SBC_ERASING``
     - victim
     - State erasing
   * - ``SBC_ERASED``
     - erasing
     - State free, erase count plus one, pushed into the free pool, list released
   * - ``SBC_PARK``
     - victim
     - State parked, list released. A parked superblock stays out of both sets and the pool.
   * - ``SBC_RETIRE``
     - victim, erasing
     - State reserved (retired), list released, out of both sets and the pool
   * - ``SBC_RELEASE``
     - victim
     - Back to closed (or closed without summary) and into both sets, list released

A command on a superblock in any other state changes nothing. Every command is answered once on
the valid-only response, two cycles after it is taken, with the superblock's valid count and
erase count after the command. ``o_erase_max`` gives the highest erase count written to the
table since reset, for the wear unit's spread check.

A command that changes the state with ``SBC_ERASED``, ``SBC_PARK`` or ``SBC_RETIRE`` also sends
one journal event (``jevent_t``) in its write cycle: an erase record with the new erase count, a
parked record, or a retired record with plane ``0x1FF`` and the superblock in the block field,
which names every block of the superblock. The events leave through a queue of two, and a
command is taken only while that queue is empty, so an event always finds room.

Every remap entry write answered OKAY also sends one journal event, built when the write is
taken: a grown bad block record (superblock, plane, block) for an entry of ``0x8000`` plus a
block, and otherwise a block retired record with the superblock, the plane and the spare block,
or with its no-spare flag set for ``0xFFFF``. The event waits in a register of its own, and a
remap write is taken only while that register is empty. The two sources share ``o_jevent_*``
with the table's events first, and the choice is held while the chosen event waits.

Block remap and block lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block of superblock n on plane p is the 16-bit entry at byte ``2 (512 n + p)`` of the block
remap in DRAM (interface specification, DRAM layout), where p is ``4 {channel, die} + plane``.
The entry is n for a good block, a spare block number for a replaced block, and ``0xFFFF`` for a
plane that is absent from the superblock. FORMAT reads the remap, erases only present blocks,
and writes one reverse spare table entry for each entry that names a spare. The block manager
keeps the block lists of every superblock that is allocated to a stream or claimed as a victim
on chip, loaded before the allocation or claim is answered. Capacity is present planes times
(``GEO_PAGES`` - 3) times 4, summed over the dies in use.

A block list request names a superblock and a die. Placement may name only a superblock that
was allocated to it and not yet closed, and the collector only its claimed victims. The answer
comes in request order, at most four cycles after the request is taken, with the block of each
plane and a plane mask of the present planes. The collector has its own request port.

Two channels of the error handler change the lists. A grown bad mark sets a grown bad bit on the
planes of one die in the loaded list of its superblock, and placement's answers leave those planes
out while the collector's keep them (see ``mft_errh``). A remap entry write goes to DRAM as one
beat with a two-byte strobe, one at a time, and no list load starts until its response has come
back. Its journal event is sent once the response is OKAY.

``mft_blkmgr_lists`` keeps ``LIST_SLOTS`` lists. A slot is taken when an allocation or a claim
loads a list and given back when the superblock is closed (placement) or when ``SBC_ERASED``,
``SBC_PARK``, ``SBC_RETIRE`` or ``SBC_RELEASE`` changes a victim. Four streams with a current
and a next superblock and two collector contexts need ten, so two spare slots cover a close
event that is still queued when the stream's next allocation arrives. A load waits for a free
slot.

One list is loaded at a time. The loader reads the remap beats of the superblock that hold a
channel in use and at least one die in use (beat k holds dies 4 k to 4 k + 3), up to the client's
eight outstanding reads, with the beat number as tag, and writes each beat into the list RAM as
it returns. An entry is present when its bits 15:10 are zero. An entry with bits 15:10 of ``100000`` is a
grown bad block: present in the collector's answers and in none of placement's, and left out of
the capacity. ``0xFFFF`` and any other entry above the block range are absent. A beat that returns SLVERR or DECERR counts as absent on all
its planes, so no program or erase is sent to a block the remap did not name. The capacity is
computed from the count of present planes in dies in use after the last beat.

A request of either port goes through four stages: take, slot match, list RAM read, and die
select with the present mask, so it is answered four cycles after it is taken. The two ports
alternate when both ask in one cycle, and each is otherwise ready in every cycle after the
clearing sweep. The mask also clears planes of dies not in use. A request for a superblock
without a loaded list is answered with no plane present and fails an assertion.

Valid-count recount
~~~~~~~~~~~~~~~~~~~

An SLVERR on a mapping read hides the entry that was there, so the superblock that held the
previous copy keeps counting it. The translation result record of such a change has
``poisoned`` set. Every poisoned record, except a walk record (below), marks a recount as
wanted, and ``o_recount_busy`` is high while a recount is wanted or running. The register file
shows it as ``STATUS.RECOUNT``.

The rebuild unit runs the recount as a walk: it sends a LOOKUP for every LBA below ``MAX_LBA``,
in LBA order, on translation client ``XC_REBUILD``, and never sends LBA ``x`` while the lowest
LBA whose LOOKUP has not responded is ``x - 64`` or lower. A LOOKUP of client ``XC_REBUILD``
puts a walk record (LBA, old entry = new entry = the entry, client ``XC_REBUILD``, ``walk``
set) on the result stream in application order. A record is a walk record only by its ``walk``
bit. When the LOOKUP's table read answered SLVERR, the walk record has ``poisoned`` set and both
entries are ``ENTRY_POISON``. It marks its LBA walked like any other walk record and counts in no
superblock, because a poisoned entry points into none. The block manager keeps a second set of counts,
the shadow, which is clear when the walk starts. A walk record adds one to the shadow count of
its entry's superblock and marks its LBA walked in a 64-bit window above the lowest LBA not yet
walked. Every other record updates the live counts as before, and the shadow counts only when
its LBA is already walked. When every LBA is walked, the shadow becomes the live set. No entry
can change between its walk record and a later record in a way the shadow misses, because both
travel in application order, so the recount ends with every count exactly equal to the number of
entries that point into its superblock. A walk record is no change, so it leaves the live counts
as they were.

The window is indexed by the low six bits of the LBA, and an LBA is walked when it is below the
window base, or below the base plus 64 with its bit set. The base moves past up to four walked LBAs
a cycle. When the result stream was held, a walk record can arrive while its bit still marks the LBA
64 below it, which is walked but not yet passed by the base. Such a record waits at the count stage
until the base has moved past that LBA. Once the base reaches ``MAX_LBA``, the result stream waits
until both sets have written their last record, the live choice flips, ``o_recount_done`` pulses,
the new shadow (the old live set) is cleared in 1,024 cycles, and every superblock below
``GEO_SUPERBLOCKS`` gets a leaf refresh. The start is ready while no walk runs and the shadow is
clear, so the shadow is cleared after each swap rather than at the start. A poisoned record taken
during a walk marks a new recount as wanted, because the shadow may already have counted the hidden
entry.

.. list-table:: Recount channel, rebuild to blkmgr
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``i_recount_start_valid``, ``o_recount_start_ready``
     - Start of a walk. Ready while no walk runs and the shadow is clear. Clears the wanted flag.
   * - ``o_recount_wanted``
     - A recount is wanted and none runs
   * - ``o_recount_done``
     - Pulse when the shadow has become live

Ports
~~~~~

Besides the channels of the unit list, ``mft_blkmgr`` has these ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_sb_alloc_replace``
     - in
     - Marks an allocation request of a host stream as one for re-placed units
   * - ``i_sb_event_close``, ``_sb``, ``_stream``, ``_stamp``
     - in
     - Superblock event fields
   * - ``i_blk_req_sb``, ``i_blk_req_die``
     - in
     - Block list request fields of placement
   * - ``i_gc_blk_req_*``, ``o_gc_blk_rsp_*``
     - in, out
     - Block list request and answer of the collector
   * - ``i_victim_req_*``, ``o_victim_rsp_*``
     - in, out
     - Victim request (``victim_req_t``) and answer (``victim_rsp_t``)
   * - ``i_sb_cmd_*``, ``o_sb_cmd_rsp_*``
     - in, out
     - Superblock command (``sb_cmd_t``) and answer (``sb_cmd_rsp_t``)
   * - ``o_jevent_*``
     - out
     - Journal events (``jevent_t``), valid/ready
   * - ``o_erase_max``
     - out
     - Highest erase count
   * - ``o_wear_valid``, ``o_wear_sb``, ``o_wear_erases``
     - out
     - Root of the wear tree
   * - ``i_mark_valid``, ``o_mark_ready``, ``i_mark_sb``
     - in, out, in
     - Refresh mark of the wear unit
   * - ``o_refresh_valid``, ``o_refresh_sb``
     - out
     - Refresh candidate, valid only
   * - ``i_seq_head``
     - in
     - Sequence head, for the ages of the selection trees
   * - ``o_mem_rd_req_*``, ``i_mem_rd_rsp_*``
     - out, in
     - Memory read client ``MC_BLKMGR``
   * - ``i_spare_wr_valid``, ``_plane``, ``_index``, ``_used``, ``_sb``
     - in
     - Reverse spare table write, valid only
   * - ``i_restore_valid``, ``o_restore_ready``, ``i_restore``
     - in, out, in
     - Superblock entry restored by rebuild (``sb_restore_t``), valid/ready
   * - ``i_lost_valid``, ``o_lost_ready``, ``i_lost_sb``
     - in, out, in
     - Superblock left with no block by the error handler, set retired, valid/ready
   * - ``o_free_count``
     - out
     - Superblocks in the free pool
   * - ``o_init_done``
     - out
     - Table clearing after reset has ended
   * - ``i_sb_select``
     - in
     - Superblock shown by the readout
   * - ``o_sb_valid``, ``o_sb_erases``, ``o_sb_state``, ``o_sb_stream``
     - out
     - Valid count (17 bits), erase count, state and last opened stream of the selected superblock
   * - ``i_snap_req_*``, ``o_snap_rsp_*``
     - in, out
     - Superblock table reads of the checkpoint snapshot: request (superblock) valid/ready, answer
       (``sb_snapshot_t``) valid only, one cycle after the request is taken, in order. A request
       is taken only in a cycle in which neither a table operation nor the readout reads the table
       and the superblock info port does not read the open stamps. An entry written in that cycle
       is answered as it was before the write.
