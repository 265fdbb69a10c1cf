mft_blkmgr
----------

The block manager owns the superblock table, the free pool and the valid counts. In this
version every plane of every superblock is good, so superblock n uses block n on every plane.
Selection trees, bad-block replacement and erase-count policies come with garbage collection.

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
