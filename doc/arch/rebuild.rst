mft_rebuild
-----------

The rebuild unit runs FORMAT and the walk of the valid-count recount. Power-loss rebuild is not
built yet. A REBUILD start is answered with a fatal pulse and a LOG_FATAL entry, so the block
enters the failed state.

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
     - Rebuild start and done (done is never raised yet)
   * - ``o_fatal``
     - out
     - 1
     - Pulse for the register file's ``i_fatal``
   * - ``o_mem_rd_req_*``, ``i_mem_rd_rsp_*``
     -
     - ``mem_rd_req_t``, ``mem_rd_rsp_t``
     - Read port of client ``MC_REBUILD``, block remap reads
   * - ``o_mem_wr_req_*``, ``i_mem_wr_rsp_*``
     -
     - ``mem_wr_req_t``, ``mem_wr_rsp_t``
     - Write port of client ``MC_REBUILD``, mapping table writes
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
     - Reverse spare table writes, valid only
   * - ``o_recount_start_valid``, ``i_recount_start_ready``, ``i_recount_wanted``
     - out, in, in
     - 1
     - Recount channel of the block manager
   * - ``o_xreq_*``, ``i_xrsp_*``
     -
     - ``xlate_req_t``, ``xlate_rsp_t``
     - Translation client ``XC_REBUILD``
   * - ``o_log_*``
     - out
     - ``log_entry_t``
     - Error log port of source ``SRC_REBUILD``

The unit is ``mft_rebuild`` with two sub-modules. ``mft_rebuild_remap`` reads the block remap and
turns it into erase jobs, reverse spare table writes and one post per superblock.
``mft_rebuild_walk`` sends the lookups of a walk, so that power-loss rebuild can use it as its
last step.

Format
~~~~~~

A format runs three activities side by side. The table writer sends one beat a cycle with all
ones and full strobes from ``region_base + 4096 * table_page`` up, ``(max_lba + 7) / 8`` beats in
all, and counts the write responses. It keeps no limit of its own on outstanding writes (the AXI
manager's quota applies). The remap reader and the plane walk send the erase jobs, and a count
RAM records when each superblock is finished.

The remap reader reads, for superblocks 1 to ``superblocks`` - 1 in order, the beats of the block
remap that hold the planes in use: for each channel in use the beat at byte
``1024 n + 64 channel`` from ``region_base + 4096 * remap_page``, and the beat after it when more
than four dies are in use. A beat holds the sixteen entries of four dies. The beats go into a
buffer of two superblocks (64 beats in a 1R1W RAM), addressed by the read tag, and reading runs at
most one superblock ahead of the plane walk. The AXI manager's read quota bounds the reads
outstanding.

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
the count is zero. A finished superblock with at least one present block and no failed erase is
pushed into a four-entry FIFO towards the free pool. A superblock with no present block is
finished at its post and never pushed. Posts and completions are taken only while that FIFO has
room for two more. ``o_format_done`` pulses when every table write has its response, every
superblock is finished and the FIFO is empty.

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

Errors
~~~~~~

Erase-failure handling is not built yet. A completion with any status other than clean or
corrected is logged as LOG_ERASE_FAIL with the block's PPA, and its superblock is left out of
the free pool. A write response other than OKAY, or a remap read answered other than OKAY, lets
the format run to its end and then replaces the done pulse with a fatal pulse and a LOG_FATAL
entry. The beat of a failed remap read is taken as all planes absent, so no block it names is
erased.
