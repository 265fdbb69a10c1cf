mft_intake
----------

Intake takes host descriptors, checks them, splits valid commands into 4 KiB units for the
hazard table, and builds the completion records. It keeps the host tag table and, for every
command in progress, the number of units that have finished.

The unit is built from three sub-modules. ``mft_intake_check`` captures and validates
descriptors, holds the split, flush and reject queues, the in-use and fresh bits of every tag
and the command table. ``mft_intake_split`` turns each valid command into units.
``mft_intake_done`` admits the completion events, runs the read checks, keeps the progress table
and the completion and log queues, and returns the tag of every final record that the host takes.
The types shared between them are in the package ``mft_intake_pkg``.

Validation
~~~~~~~~~~

A descriptor is taken into a register when ``i_cmd_valid`` and ``o_cmd_ready`` are high, and the
sum of its LBA and count is formed on the way in. In the next cycle it is checked in the order of
the specification: unknown opcode, tag in progress, zero count (not for FLUSH), and
``lba + count`` above ``MAX_LBA`` (33 bits, not for FLUSH). A rejected descriptor goes to the
reject queue, pulses ``o_ev_cmd_error`` and changes no state. A valid command marks its tag in
use and is written to the command table. FLUSH goes to the flush queue and on to placement, every
other command to the split queue.

A tag is in use from the cycle its descriptor is taken until the host takes its final record.
The bit of a tag whose final record is taken in the same cycle as a new descriptor is still seen
as set, so that descriptor is rejected with TAG_IN_USE.

``o_cmd_ready`` is a register. It is high only while ``i_running`` is high and each of the three
queues (eight entries) has room for the descriptor in validation and the one being taken.

Splitting
~~~~~~~~~

The splitter holds the current command and counts its LBA, handle and offset up by one per
unit. It loads the next command in the cycle that it sends the last unit of the current one, so
units leave at one per cycle across commands in acceptance order. A two-entry FIFO drives the
unit port.

Tag table
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - Storage
     - Content
   * - In use
     - 1,024 flops
     - Tag in progress
   * - Fresh
     - 1,024 flops
     - Set at acceptance, makes the progress entry read as zero until its first write
   * - Command table
     - 1,024 x 50 bits RAM
     - Opcode, first LBA, unit count (1 for FLUSH)
   * - Progress table
     - 1,024 x 17 bits RAM
     - Units finished, media error seen

The fresh bit lets the acceptance path and the event path each own one RAM write port.

Completion events
~~~~~~~~~~~~~~~~~

Five sources finish units: rejects, flush done, acks from placement, ``hz_done`` from the hazard
table, and read done from the scheduler. A round-robin arbiter admits one per cycle into a
two-stage pipeline: the first stage reads the command and progress tables, the second adds one
finished unit (forwarding the previous cycle's write), builds the records and writes the progress
back. An event is admitted only when the completion queue has room for two records behind the
event in flight, and a read done only when the log queue has room too, so a host that holds
``i_cpl_ready`` low stalls the sources through their input FIFOs and nothing is dropped.

.. list-table::
   :header-rows: 1

   * - Event
     - Unit record
     - Counts for
   * - ``hz_done`` DEALLOCATED, MEDIA_ERROR or INTERNAL_ERROR
     - Yes, with that status
     - Read unit
   * - ``hz_done`` OK
     - No
     - FUA write or deallocate unit, committed
   * - Ack
     - No
     - Write unit without FUA, acknowledged
   * - Read done, good
     - No
     - Read unit
   * - Read done, bad
     - MEDIA_ERROR, and an error log entry
     - Read unit
   * - Flush done
     - No
     - The FLUSH command

A read done is good when its status is CLEAN or CORRECTED, the CRC-32C over OOB bytes 0 to 11
matches, and the OOB LBA equals the command's first LBA plus the unit offset. The CRC and the
difference ``oob.lba - offset`` are computed at admission, and the second stage compares the CRC
with the OOB's own and the difference with the command table output. A bad read is logged with code 0x01 when uncorrectable and 0x06 otherwise, with the unit's
LBA, the PPA from the read done, and the tag and low offset bits as information. Every read done
also sends the read retire to the hazard table with the context's epoch bit.

When the finished count reaches the command's count, the final record follows the unit record
(if any) in the same cycle. Its status is INTERNAL_ERROR for a READ with an INTERNAL_ERROR unit,
else MEDIA_ERROR for a READ with a media error, and OK otherwise. The progress table keeps one
flag of each kind per command. The completion queue takes two records per cycle and gives one per cycle to the host.
The final record of a valid command frees its tag when the host takes it.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_running``
     - in
     - Block state is running (from the register file)
   * - ``i_cfg``
     - in
     - Configuration, ``max_lba`` is used
   * - ``i_cmd_*``, ``o_cmd_ready``
     - in
     - Host descriptors
   * - ``o_cpl_*``, ``i_cpl_ready``
     - out
     - Completion records
   * - ``o_unit_*``
     - out
     - Units to the hazard table
   * - ``o_flush_*``, ``i_flush_done_*``
     - out, in
     - FLUSH tags to placement and their completion
   * - ``i_ack_*``, ``i_hz_done_*``, ``i_read_done_*``
     - in
     - Unit completions from placement, the hazard table and the scheduler
   * - ``o_read_retire_valid``, ``o_read_retire``
     - out
     - Read retire with the epoch bit, valid only
   * - ``o_log_*``
     - out
     - Error log entries (source ``SRC_INTAKE``)
   * - ``o_ev_cmd_error``
     - out
     - One pulse per rejected descriptor

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/intake``) drives random descriptors with tags from a small pool,
unknown opcodes, zero counts and ranges at ``MAX_LBA``, answers every unit in random order and
delay as the rest of the block would, and injects uncorrectable reads, OOB CRC failures and OOB
that names another LBA. It checks every unit, every record and its order within the command,
the rejection status, the error count, the log entries and the read retires. The host holds
``i_cpl_ready`` low for up to 800 cycles at a time, the running state is left and entered in
mid-traffic, and the block is reset in mid-traffic.
