mft_blkmgr
----------

The block manager owns the superblock table, the free pool, the valid and erase counts, the
selection trees that give garbage collection its victims, and the tables that map a superblock
to its blocks. The sections below up to "Block lists" describe the table and counts as built
for the main path. The sections from "Selection trees" on fix what garbage collection adds.

Tables
~~~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - Content
     - Size
   * - Superblock table
     - state, stream, erase count, capacity, close stamp
     - 1,024 x 97 bits
   * - Open stamps
     - sequence head when the superblock was opened
     - 1,024 x 48 bits
   * - Valid increments, valid decrements
     - one count each per superblock
     - two of 1,024 x 24 bits
   * - Reverse spare table
     - used bit and superblock of each (plane, spare index)
     - 16,384 x 11 bits at ``SPARE_SLOTS`` = 32
   * - Free pool
     - erased superblocks in push order
     - RAM FIFO of 1,024 x 10 bits

After reset the block clears every table, one address per cycle for the length of the reverse
spare table (16,384 cycles at default). ``o_init_done`` rises when the sweep ends, and every
ready stays low until then.

The block is built from four sub-modules around the clearing sweep and the block list responder
of ``mft_blkmgr``.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``mft_blkmgr_table``
     - Superblock table, free pool, allocation, capacity
   * - ``mft_blkmgr_locate``
     - Address to superblock, reverse spare table, open stamps and the superblock info port
   * - ``mft_blkmgr_counts``
     - Valid increment and decrement RAMs with their update pipeline
   * - ``mft_blkmgr_readout``
     - Readout turns and registers

``mft_blkmgr_table`` takes open and close events and free pushes one at a time through its read
and write cycles, and answers allocation requests from the free pool. It tells the readout when
its update holds the table's read port. ``mft_blkmgr_locate`` decodes every translation result
record and info request, performs the reverse spare lookups, and passes each decoded record to
the counts as one valid pulse with the old and new superblock and their mapped flags. It also
writes the open stamp of each open event that the table takes. ``mft_blkmgr_counts`` applies
those records to the two count RAMs and holds the count model. ``mft_blkmgr_readout`` chooses the
RAM of each turn, grants the read only when the owner's update leaves the port idle, and
registers the results.

Free pool and allocation
~~~~~~~~~~~~~~~~~~~~~~~~

``free_push`` appends an erased superblock to the pool, sets its state to free and adds one to
its erase count. An allocation request pops the oldest free superblock into the response
register. A request of a host stream is taken only while the free count is above ``RESERVE``,
and a relocation or metadata request whenever the pool is not empty. ``o_free_count`` gives the
pool level. Open and close events update the table one at a time, each in a read and a write
cycle: open sets state open, the stream, the capacity and the open stamp, and close sets state
closed and the close stamp.

Capacity is the number of data slots of a superblock: good planes times (``GEO_PAGES`` - 3)
times 4, summed over the dies in use.

Valid counts
~~~~~~~~~~~~

A translation result record whose old entry is mapped decrements the count of the old entry's
superblock, and one whose new entry is mapped increments the count of the new entry's
superblock. To take one record per cycle with one read and one write per RAM, the increments and
decrements are kept in two RAMs, and a superblock's valid count is the increment total minus the
decrement total (modulo 2^24). Each RAM is updated by a read in one cycle and a write of the
read value plus one in the next. The write of the previous cycle is not yet visible to the read,
so the update takes the previous write's value when both name the same superblock.

A simulation model of the counts checks that no count falls below zero or rises above the
capacity.

Superblock readout
~~~~~~~~~~~~~~~~~~

The readout registers show the entry named by ``i_sb_select`` for the superblock registers of
the register file. A three-cycle turn visits the superblock table, the increment RAM and the
decrement RAM, and the RAM whose turn it is gets read at the selected address only if its own
update leaves the read port idle in that cycle. Because an update uses its read data only in the
cycle after its own read, a readout read never reaches the value that an update or its
forwarding takes. A readout read in the cycle of a write to the same entry returns the old value
until the next turn. At a quiet point the outputs show the selected superblock at most five
cycles after the select changes. The outputs are zero from reset until the clearing sweep ends.
A simulation check compares the valid count with the count model once seven cycles have passed
without a select change or count write.

Address to superblock
~~~~~~~~~~~~~~~~~~~~~

A mapping entry with page 2,047 (UNMAPPED, POISON) names no superblock. A block below
``GEO_SUPERBLOCKS`` is its own superblock. A block in the top ``SPARE_SLOTS`` blocks of a plane
is a spare, whose superblock comes from the reverse spare table at (plane, 1,023 - block). Any
other block, and an unused spare entry, names no superblock and changes no count. The table has
one read port, shared by the result stream (which goes first) and the superblock info port, so a
record or request that needs it takes one extra cycle per lookup. Entries are written through
``i_spare_wr_*``, which nothing drives yet.

The superblock info port answers in request order, two cycles after a request is taken without
a lookup: the superblock, its open stamp and whether the address names a superblock.

Block lists
~~~~~~~~~~~

A block list request for (superblock, die) is answered in the next cycle with every plane good
and block number equal to the superblock.

Ports
~~~~~

Besides the channels of the unit list, ``mft_blkmgr`` has these ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_sb_event_close``, ``_sb``, ``_stream``, ``_stamp``
     - in
     - Superblock event fields
   * - ``i_blk_req_sb``, ``i_blk_req_die``
     - in
     - Block list request fields
   * - ``i_spare_wr_valid``, ``_plane``, ``_index``, ``_used``, ``_sb``
     - in
     - Reverse spare table write, valid only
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
returns the member with the lowest valid count. In cost-benefit policy it returns the member
with the highest score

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

The victim key is the valid count in greedy policy and 65,535 minus the score in cost-benefit
policy, so both trees keep the lower key. Each level stage writes the node on the path of its
leaf and reads the sibling node, and the next stage compares the two. Every node is thus
recomputed from both stored children, so updates in flight on a shared path need no forwarding
and the root is exact once the last of them leaves the pipeline. A clear writes empty nodes up
to the root. A level that holds more than 4,096 bits is kept in a 1R1W RAM, and smaller levels in
registers. At 1,024 leaves the leaf copies (117 bits a leaf), the leaf keys (45 bits) and levels
1 to 4 (66 bits a node) are RAMs. An update taken at clock edge t reaches the root registers at
edge t + 5 + n (t + 15 at 1,024 leaves). The roots show no member from reset until
an update reaches them after the sweep.

Victims and superblock commands
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The collector claims a victim on the victim request channel. ``VR_POLICY`` claims the victim
root, ``VR_WEAR`` the wear root and ``VR_NAMED`` the superblock it names. The claim succeeds when
the superblock is in the victim set at the time the table is read, since a root can lag the
table. A successful claim sets the state to victim, takes the leaf out of both sets, and
answers with ``found`` 1, the stream, valid count, capacity and close stamp. Otherwise the
answer has ``found`` 0. One request is answered at a time, in order.

.. list-table:: Superblock commands
   :header-rows: 1

   * - Command
     - Action
   * - ``SBC_READ``
     - Answers the valid count and erase count, no change
   * - ``SBC_ERASING``
     - State erasing
   * - ``SBC_ERASED``
     - State free, erase count plus one, pushed into the free pool
   * - ``SBC_PARK``
     - State parked. A parked superblock stays out of both sets and the pool.
   * - ``SBC_RETIRE``
     - State reserved (retired), out of both sets and the pool
   * - ``SBC_RELEASE``
     - A victim goes back to closed (or closed without summary) and rejoins both sets

Every command is answered once on the valid-only response with the superblock's valid count and
erase count after the command. ``o_erase_max`` gives the highest erase count of any superblock,
for the wear unit's spread check.

Block remap and block lists
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block of superblock n on plane p is the 16-bit entry at byte ``2 (512 n + p)`` of the block
remap in DRAM (interface specification, DRAM layout), where p is ``4 {channel, die} + plane``.
The entry is n for a good block, a spare block number for a replaced block, and ``0xFFFF`` for a
plane that is absent from the superblock. FORMAT reads the remap, erases only present blocks,
and writes one reverse spare table entry for each entry that names a spare. The block manager
reads the remap on its memory client ``MC_BLKMGR`` and keeps the block lists of every superblock
that is allocated to a stream or claimed as a victim on chip, loaded before the allocation or
claim is answered. Capacity is computed from the loaded list: present planes times
(``GEO_PAGES`` - 3) times 4, summed over the dies in use.

A block list request names a superblock and a die. Placement may name only a superblock that
was allocated to it and not yet closed, and the collector only its claimed victims. The answer
comes in request order, at most four cycles after the request is taken, with the block of each
plane and a plane mask of the present planes. The collector has its own request port.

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
puts a walk record (LBA, old entry = new entry = the entry, client ``XC_REBUILD``) on the result
stream in application order. The block manager keeps a second set of counts, the shadow, which
the walk start clears. A walk record adds one to the shadow count of its entry's superblock and
marks its LBA walked in a 64-bit window above the lowest LBA not yet walked. Every other record
updates the live counts as before, and the shadow counts only when its LBA is already walked.
When every LBA is walked, the shadow becomes the live set. No entry can change between its
walk record and a later record in a way the shadow misses, because both travel in application
order, so the recount ends with every count exactly equal to the number of entries that point
into its superblock. A walk record is no change, so it leaves the live counts as they were.

.. list-table:: Recount channel, rebuild to blkmgr
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``i_recount_start_valid``, ``o_recount_start_ready``
     - Start of a walk. Ready once the shadow is cleared. Clears the wanted flag.
   * - ``o_recount_wanted``
     - A recount is wanted and none runs
   * - ``o_recount_done``
     - Pulse when the shadow has become live
