mft_regs
--------

The register file is the AXI4-Lite subordinate, the owner of the block state, the event
counters and the error log. Every register and counter sits in flops.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_axil_*``, ``o_axil_*``, ``o_irq``
     -
     -
     - AXI4-Lite port and interrupt of the top
   * - ``o_cfg``
     - out
     - ``mft_cfg_t``
     - Configuration of every unit
   * - ``o_state``
     - out
     - ``blk_state_e``
     - Block state
   * - ``o_running``
     - out
     - 1
     - State is running (host command and handle ports may raise ready)
   * - ``o_format_start``, ``o_rebuild_start``
     - out
     - 1
     - One-cycle pulse when a start is accepted
   * - ``i_format_done``, ``i_rebuild_done``
     - in
     - 1
     - One-cycle pulse at the end of a format or rebuild
   * - ``i_fatal``
     - in
     - 1
     - Pulse from any unit that cannot continue
   * - ``i_recount_busy``
     - in
     - 1
     - Valid-count recount wanted or running, shown as ``STATUS`` bit 6
   * - ``i_events``
     - in
     - ``mft_events_t``
     - Event pulses, each bit at most once a cycle
   * - ``i_log_valid``, ``o_log_ready``, ``i_log``
     - in, out, in
     - ``[NUM_LOG_SOURCES]``, ``log_entry_t [NUM_LOG_SOURCES]``
     - Error log ports, indexed by ``log_source_e``

The parameters ``HOT_COLD`` and ``READ_DISTURB`` follow the build options of the top. With either
one at 0 its registers (``HOT_WINDOW_LO`` and ``HOT_WINDOW_HI``, or ``RD_LIMIT`` and
``WEAR_PAGE``) read 0 and ignore writes.

Bus
~~~

A write is taken when AW and W are both valid and no write response is waiting, so
``awready`` and ``wready`` rise together. A read is taken whenever no read response is waiting.
Both readies are gated by ``i_rst_n`` only, so an access offered in the first cycle after reset is
taken in that cycle. Responses are registered and held until accepted. Byte strobes merge each
written byte into the old value, and only the field bits of a register are stored. A write to
``LOG_POP`` pops the oldest entry whatever its strobes.

A write is answered SLVERR and has no effect when it targets ``EPOCH``, a geometry register,
``MAX_LBA`` or a window register while ``CONTROL.ENABLE`` is set or a format or rebuild runs, when
it sets FORMAT or REBUILD outside the idle state, or when it sets both at once. In the last two
cases ``ENABLE`` is not written either.

Block state
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Left by
     - To
   * - idle
     - accepted FORMAT or REBUILD
     - formatting or rebuilding
   * - formatting
     - ``i_format_done``
     - ready, ``format done`` set
   * - rebuilding
     - ``i_rebuild_done``
     - ready, ``rebuild done`` set
   * - ready
     - ``CONTROL.ENABLE`` set
     - running
   * - running
     - ``CONTROL.ENABLE`` cleared
     - ready
   * - any
     - ``i_fatal``
     - failed, ``fatal error`` set

``ENABLE`` is an ordinary bit and may be set before the ready state, which is then passed
through in one cycle. The failed state is left only by reset. ``o_state`` also tells the
scheduler and the AXI manager whether the block has left the idle state, since only then do they
log a stray completion or response.

Counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~

The ten counters are 64-bit incrementers. The eight event counters add their pulse,
``LOG_ENTRIES`` adds every entry offered on the log ports in the cycle (kept or lost) and
``LOG_LOST`` the entries that found no room. The increments are registered before the add, so a
counter shows an event two cycles after its pulse. A read of a low word returns the low word and
copies the high word of the same cycle into that counter's own latch, which every read of the
high word returns.

``IRQ_STATUS`` bit 0 is the level "log not empty". Bits 1 to 3 are set by the end of a format, the
end of a rebuild and a fatal pulse, and cleared by writing 1. ``o_irq`` is registered from
``IRQ_STATUS & IRQ_ENABLE``.

Error log
~~~~~~~~~

Every log port is ready whenever the block is out of reset, so a source never waits. The twelve
ports are registered, and in the next cycle the valid entries are written in source order at
consecutive places of a 32-entry circular buffer of ``log_entry_t``. Entries beyond the free room
are dropped and counted in ``LOG_LOST``. ``LOG_HEAD0`` to ``LOG_HEAD2`` show the oldest entry and
read 0 when the log is empty.

Every unit makes at most one entry a cycle on its own port. The hazard table logs each host read
answered MEDIA_ERROR because of a POISON entry, the scheduler and the AXI manager log the stray
completions and responses of the current epoch that they drop, and every memory client logs its
own AXI errors. The block manager logs a failed remap beat and the wear unit a failed
read-counter beat, both as ``LOG_AXI_ERROR`` with the address. The interface specification's
Error log section gives the codes, sources and fields.
