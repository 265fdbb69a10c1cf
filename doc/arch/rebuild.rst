mft_rebuild
-----------

The rebuild unit runs FORMAT. Power-loss rebuild is not built yet. A REBUILD start is answered
with a fatal pulse and a LOG_FATAL entry, so the block enters the failed state.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_cfg``
     - in
     - ``mft_cfg_t``
     - Geometry, ``max_lba``, ``region_base`` and ``table_page``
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
   * - ``o_mem_wr_req_*``, ``i_mem_wr_rsp_*``
     - 
     - ``mem_wr_req_t``, ``mem_wr_rsp_t``
     - Write port of client ``MC_REBUILD``
   * - ``o_job_*``, ``i_done_*``
     - 
     - ``sched_job_t``, ``sched_done_t``
     - Scheduler port of client ``SC_REBUILD``
   * - ``o_free_push_*``
     - out
     - ``sb_t``
     - Erased superblocks into the free pool
   * - ``o_log_*``
     - out
     - ``log_entry_t``
     - Error log port of source ``SRC_REBUILD``

Format
~~~~~~

A format runs three activities side by side. The table writer sends one beat a cycle with all
ones and full strobes from ``region_base + 4096 * table_page`` up, ``(max_lba + 7) / 8`` beats in
all, and counts the write responses. It keeps no limit of its own on outstanding writes (the AXI
manager's quota applies). The erase generator sends one ERASE job a cycle (class erase, page and
slot 0, block equal to the superblock) for superblocks 1 to ``superblocks`` - 1, channel
fastest, then die, then plane, so that consecutive jobs go to different dies and the scheduler
keeps one erase in flight on every die. Each job's ``ctx`` is its PPA.

A 1,024 x 11 RAM counts the finished erases of each superblock and remembers a failure. It is
cleared in the first 1,024 cycles of a format, before any erase is sent. A completion is read in
one cycle and written back in the next, with the value written in the previous cycle forwarded
when both name one superblock. When a superblock's count reaches ``channels * dies * 4`` and no
erase of it failed, the superblock is pushed into a four-entry FIFO towards the free pool.
Completions are taken only while that FIFO has room for two more. ``o_format_done`` pulses when
every table write has its response, every superblock is finished and the FIFO is empty.

Errors
~~~~~~

Erase-failure handling is not built yet. A completion with any status other than clean or
corrected is logged as LOG_ERASE_FAIL with the block's PPA, and its superblock is left out of
the free pool. A write response other than OKAY lets the format run to its end and then
replaces the done pulse with a fatal pulse and a LOG_FATAL entry.
