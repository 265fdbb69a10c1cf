=======================================
Manaslu-FTL interface specification
=======================================

Manaslu-FTL maps 4 KiB logical blocks (LBAs) of an NVMe namespace to 4 KiB slots on NAND.
The block never touches user data. Host buffers arrive and leave as 32-bit buffer handles, the
mapping table lives in DRAM behind an AXI4 manager port, and NAND is reached through sixteen
per-channel operation queues whose sequencers own ONFI timing and LDPC. Firmware sets policy
and geometry registers over AXI4-Lite and reads counters and an error log.

This document specifies everything seen at the ports of ``mft_top`` and in its registers. The
type names in the tables are those of the package ``mft_pkg``, whose field order and widths are
normative. Bit 0 is the least significant bit of every field.

Clock, reset and build options
==============================

The block has one clock, ``i_clk`` (320 MHz in the reference flow), and two synchronous
active-low resets. ``i_rst_n`` resets the block. ``i_axi_rst_n`` resets only the address and
write data channels of the AXI4 manager. It must be low whenever the DRAM controller's port is
reset, and at power-on, and it may be low only while ``i_rst_n`` is low. Every input is sampled
and every output is driven on the rising edge of ``i_clk``. A reset input low at one rising edge
of ``i_clk`` performs its reset.

.. list-table:: Build parameters of ``mft_top``
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``MAP_CACHE``
     - 1
     - 64K-entry 4-way write-back mapping cache. With 0 every translation goes to DRAM.
   * - ``HOT_COLD``
     - 1
     - Host writes are split into a hot and a cold stream. With 0 both share the hot stream.
   * - ``READ_DISTURB``
     - 1
     - Per-block read counters that flag refresh at ``RD_LIMIT``.
   * - ``SCAN_ENTRIES``
     - 16,777,216
     - Entries of the rebuild's scan array (8 bytes each, a power of two). A rebuild clears the
       array from entry 0 up to the highest entry it writes, and a scanned host slot whose
       sequence number lies this far above S_low or more (2^23 above it when ``SCAN_ENTRIES`` is
       larger) ends the rebuild with an error. The segment load keeps its tables in the array
       from page 104 of the rebuild area, so ``SCAN_ENTRIES / 512`` must be at least 152 +
       ``ceil((260 + ceil(MAX_LBA / 1024)) / 128)``, and the rest above them holds one 32-byte
       beat for each trusted checkpoint slot of the metadata chain. The top-level tests build
       with 131,072.

The four shipped builds are the default and each option set to 0 alone, all with the default
``SCAN_ENTRIES``. The options change
no port, register address or encoding. A register of a left-out feature reads 0 and ignores
writes.

Ports
=====

.. list-table:: Host command and completion
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_cmd_valid``
     - in
     - 1
     - Descriptor valid
   * - ``o_cmd_ready``
     - out
     - 1
     - Descriptor accepted when both are high. Low outside the running state.
   * - ``i_cmd``
     - in
     - 128
     - ``host_desc_t``
   * - ``o_cpl_valid``
     - out
     - 1
     - Completion record valid
   * - ``i_cpl_ready``
     - in
     - 1
     - Record taken when both are high. The host may hold it low for any time.
   * - ``o_cpl``
     - out
     - 32
     - ``host_cpl_t``

.. list-table:: Buffer handles
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_hal_valid``
     - in
     - 1
     - The front end offers a free buffer handle
   * - ``o_hal_ready``
     - out
     - 1
     - The block takes the offered handle. Low outside the running state.
   * - ``i_hal_handle``
     - in
     - 32
     - Offered handle
   * - ``o_hfree_valid``
     - out
     - 1
     - A host write handle is released
   * - ``i_hfree_ready``
     - in
     - 1
     - Release taken
   * - ``o_hfree_handle``
     - out
     - 32
     - Released handle

.. list-table:: AXI4 manager (DRAM)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_axi_rst_n``
     - in
     - 1
     - Reset of the AR, AW and W channels, low while the DRAM controller's port is reset
   * - ``o_axi_ar*``
     - out
     - 
     - ``arvalid``, ``araddr`` (40), ``arid`` (10), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2)
   * - ``i_axi_arready``
     - in
     - 1
     -
   * - ``i_axi_r*``
     - in
     -
     - ``rvalid``, ``rdata`` (256), ``rid`` (10), ``rresp`` (2), ``rlast``
   * - ``o_axi_rready``
     - out
     - 1
     - High whenever the block is out of reset
   * - ``o_axi_aw*``
     - out
     -
     - ``awvalid``, ``awaddr`` (40), ``awid`` (10), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2)
   * - ``i_axi_awready``
     - in
     - 1
     -
   * - ``o_axi_w*``
     - out
     -
     - ``wvalid``, ``wdata`` (256), ``wstrb`` (32), ``wlast``
   * - ``i_axi_wready``
     - in
     - 1
     -
   * - ``i_axi_b*``
     - in
     -
     - ``bvalid``, ``bid`` (10), ``bresp`` (2)
   * - ``o_axi_bready``
     - out
     - 1
     - High whenever the block is out of reset

Every transaction is a single 32-byte beat: ``arlen`` and ``awlen`` are 0, ``arsize`` and
``awsize`` are 5, the burst is INCR and addresses are 32-byte aligned. ``awvalid`` and the
matching ``wvalid`` may be raised in any order, and W beats follow AW order. The ID is
``{epoch, slot}``: bits 9 to 6 hold the reset epoch (register ``EPOCH``) and bits 5 to 0 an
outstanding-transaction slot. At most 64 reads and 64 writes are outstanding. Responses may
return in any order across IDs.

.. list-table:: NAND channel queues, for each channel c in 0 to 15
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_ch_op_valid[c]``
     - out
     - 1
     - Operation valid
   * - ``i_ch_op_ready[c]``
     - in
     - 1
     - Operation taken by channel c's sequencer
   * - ``o_ch_op[c]``
     - out
     - 212
     - ``ch_op_t``
   * - ``i_ch_cpl_valid[c]``
     - in
     - 1
     - Completion valid
   * - ``o_ch_cpl_ready[c]``
     - out
     - 1
     - High whenever the block is out of reset
   * - ``i_ch_cpl[c]``
     - in
     - 154
     - ``ch_cpl_t``

The channel ports are packed arrays indexed by channel (``o_ch_op`` is 16 x 212 bits with
channel 0 in the low bits).

.. list-table:: Registers and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_axil_aw*``, ``i_axil_w*``, ``o_axil_b*``, ``i_axil_ar*``, ``o_axil_r*``
     -
     -
     - AXI4-Lite subordinate, 12-bit address, 32-bit data, ``wstrb`` honoured per byte, no ``prot``
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero

Formats
=======

Host descriptor
---------------

.. list-table:: ``host_desc_t`` (128 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``opcode``
     - 0 READ, 1 WRITE, 2 DEALLOCATE, 3 FLUSH. Every other value is unknown.
   * - 4
     - ``fua``
     - Force unit access, meaningful for WRITE only
   * - 7:5
     - reserved
     - Ignored
   * - 17:8
     - ``tag``
     - Command tag, 0 to 1,023
   * - 31:18
     - reserved
     - Ignored
   * - 63:32
     - ``lba``
     - First LBA in 4 KiB units
   * - 79:64
     - ``count``
     - Number of LBAs, 1 to 65,535. Zero is an error.
   * - 95:80
     - reserved
     - Ignored
   * - 127:96
     - ``handle``
     - Buffer handle of the first LBA. Unit i uses ``handle + i`` (modulo 2^32).

FLUSH ignores ``lba``, ``count``, ``handle`` and ``fua``. DEALLOCATE ignores ``handle`` and
``fua``. READ ignores ``fua``.

Completion record
-----------------

.. list-table:: ``host_cpl_t`` (32 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 9:0
     - ``tag``
     - Tag of the command
   * - 25:10
     - ``offset``
     - Unit offset within the command for a unit record, 0 in a final record
   * - 26
     - reserved
     - 0
   * - 30:27
     - ``status``
     - ``host_status_e``
   * - 31
     - ``final_record``
     - 1 for the last record of the command

.. list-table:: Completion status
   :header-rows: 1

   * - Code
     - Name
     - Used in
   * - 0
     - OK
     - Final record of a successful command
   * - 1
     - DEALLOCATED
     - Unit record of a read unit whose LBA is unmapped
   * - 2
     - MEDIA_ERROR
     - Unit record of a read unit that could not be read, and the final record of its command
       unless another unit of it ended INTERNAL_ERROR
   * - 3
     - BAD_OPCODE
     - Final record of a rejected descriptor
   * - 4
     - BAD_COUNT
     - Final record of a rejected descriptor
   * - 5
     - BAD_RANGE
     - Final record of a rejected descriptor
   * - 6
     - TAG_IN_USE
     - Final record of a rejected descriptor
   * - 7
     - INTERNAL_ERROR
     - Unit record of a read unit whose mapping read answered an AXI error other than SLVERR,
       and the final record of its command

Physical address and mapping entry
----------------------------------

.. list-table:: ``ppa_t`` (32 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 31:28
     - channel
   * - 27:25
     - die
   * - 24:23
     - plane
   * - 22:13
     - block
   * - 12:2
     - page
   * - 1:0
     - 4 KiB slot within the 16 KiB page

A mapping entry is a ``ppa_t``. Pages per block is at most 2,046, so page 2,047 never names
data and marks special entries: UNMAPPED is ``0xFFFF_FFFF`` (also the formatted value) and
POISON is ``0xFFFF_FFFE``. LBAs at or above ``0xF000_0000`` never name data, and ``MAX_LBA``
cannot exceed that value.

Out-of-band metadata
--------------------

Every slot carries 16 bytes of OOB, ``oob_t``, little-endian (byte 0 is bits 7:0).

.. list-table:: ``oob_t`` (128 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``lba``
     - LBA of a data slot, the tag of a checkpoint slot, the anchor number of an anchor slot.
       ``0xFFFF_FFFF`` in a pad, summary or journal slot.
   * - 79:32
     - ``seq``
     - Sequence number of the slot
   * - 81:80
     - ``stream``
     - 0 host hot, 1 host cold, 2 relocation, 3 metadata
   * - 84:82
     - ``kind``
     - 0 data, 1 pad, 2 summary, 3 journal, 4 checkpoint, 5 anchor
   * - 95:85
     - reserved
     - 0
   * - 127:96
     - ``crc``
     - CRC-32C of bytes 0 to 11

The CRC is CRC-32C (Castagnoli, reflected polynomial ``0x82F63B78``, initial value
``0xFFFF_FFFF``, final XOR ``0xFFFF_FFFF``) over bytes 0 to 11 in byte order. Its check value
over ASCII ``123456789`` is ``0xE306_9283``. An OOB whose CRC does not match is never trusted:
the slot is treated as unwritten by every reader. Erased NAND reads as all ones, which fails the
CRC.

Channel operation and completion
--------------------------------

.. list-table:: ``ch_op_t`` (212 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``tag``
     - ``op_tag_t``: bits 15:12 the reset epoch, bit 11 a generation bit, 10:0 an index
   * - 16
     - ``pad``
     - PROGRAM only: the slot is padding, the sequencer programs filler and ignores ``handle``
   * - 17
     - ``last``
     - Last operation of a job
   * - 145:18
     - ``oob``
     - PROGRAM only: the OOB to program with the slot
   * - 177:146
     - ``handle``
     - READ: destination buffer. PROGRAM: source buffer, which the sequencer may read at any
       time from taking the operation until it completes the job; the block changes no byte of it
       in that time, except in the table and block-remap pages of a checkpoint copy (Checkpoint
       copies). Otherwise 0.
   * - 209:178
     - ``ppa``
     - Slot address. ERASE: the block, with page and slot 0.
   * - 211:210
     - ``op``
     - 0 READ, 1 READ_OOB, 2 PROGRAM, 3 ERASE

A READ or READ_OOB job is one operation with ``last`` set. A program job is one die's one-shot
wordline: one PROGRAM operation per slot over the die's good planes, ordered by page, then plane,
then slot, all with the same ``tag``, ``last`` set on the final one, and no other operation of
that channel in between. An ERASE job is one operation with ``last`` set and erases one block.
Every job is completed exactly once by the sequencer, with the job's tag.

.. list-table:: ``ch_cpl_t`` (154 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 127:0
     - ``oob``
     - READ and READ_OOB: the OOB of the slot as read. Otherwise ignored.
   * - 131:128
     - ``plane_mask``
     - PROGRAM_FAIL: the planes that failed. ERASE_FAIL: bit of the erased plane.
   * - 134:132
     - ``bucket``
     - CORRECTED: corrected-error bucket 0 (few) to 7 (near the limit)
   * - 137:135
     - ``status``
     - 0 clean, 1 corrected, 2 uncorrectable, 3 program fail, 4 erase fail
   * - 153:138
     - ``tag``
     - Tag of the completed job

A completion whose tag carries another epoch, names no outstanding job, or repeats a retired
generation is dropped and counted in ``DROPPED_CPL``.

The block holds at most one PROGRAM or ERASE job and at most four READ or READ_OOB jobs
outstanding per die. It programs every block in page order, programs a block only after it has
been erased, never erases a block while a read of it is outstanding, and never erases a
superblock that holds a valid mapping. The sequencer may complete the jobs of one die in any
order, and may run them in any order except across a reset (Modes and reset). A program that reports PROGRAM_FAIL leaves the slots of the failed planes untrusted.

Host commands
=============

Validation
----------

A descriptor is accepted in one cycle when ``i_cmd_valid`` and ``o_cmd_ready`` are high. It is
checked in this order, and the first failing check completes it at once with one final record
carrying its tag and the error, after which nothing in the block has changed:

1. ``opcode`` is not READ, WRITE, DEALLOCATE or FLUSH: BAD_OPCODE.
2. ``tag`` belongs to a command in progress: TAG_IN_USE. The command in progress is not
   affected.
3. ``count`` is 0 (not checked for FLUSH): BAD_COUNT.
4. ``lba + count`` exceeds ``MAX_LBA``, computed without overflow (not checked for FLUSH):
   BAD_RANGE.

Rejected descriptors are counted in ``CMD_ERRORS``. A tag is in progress from the cycle its
descriptor is accepted until its final record is taken by the host, so a descriptor accepted in
the cycle its tag's final record is taken is rejected with TAG_IN_USE. A rejected descriptor
never puts its tag in progress.

Splitting and completion
------------------------

A valid command is split into units (``lba + i``, ``handle + i``) for i from 0 to count - 1, at
up to one unit per cycle across all commands. Records of one command leave in this form:

* READ: one unit record for each unit whose LBA is unmapped (DEALLOCATED) or unreadable
  (MEDIA_ERROR), in any order, then the final record. The final status is MEDIA_ERROR when any
  unit had a media error and OK otherwise. Units that read clean or corrected have no record:
  their data is in the unit's buffer when the final record is sent.
* WRITE without FUA: the final record OK when every unit is acknowledged. A unit is acknowledged
  when placement has put it into a group and holds its handle.
* WRITE with FUA: the final record OK when every unit is committed. FUA does not seal a unit's
  group, so the record waits until that group has been filled, or sealed by FLUSH or
  ``PAD_IDLE``, and programmed.
* DEALLOCATE: the final record OK when every unit is committed.
* FLUSH: the final record OK as described under Flush.

A unit is committed when its slot has been programmed (writes), its mapping entry has been
changed, and its journal record has entered journal staging. A committed write survives a power
cut from then on, because rebuild finds its slot on NAND. A committed deallocate survives a power
cut only once the journal page holding its record has been programmed, which a later FLUSH
ensures. Records of different commands may interleave in any order.

A read unit waits for every earlier write or deallocate of its LBA to commit, so it always
returns the newest data accepted before it. A partially filled host group is sealed and padded
after ``PAD_IDLE`` cycles without a new slot, so such a read never waits without bound.

A write or deallocate unit waits to be placed until every earlier write or deallocate of its LBA
has a sequence number, which a write takes when its group is sealed. While any unit waits this
way and no host unit is offered to placement, the partial host groups are sealed and padded as
if ``PAD_IDLE`` were 1,024 whenever it is larger, once each of them has gone that long without a
new slot. The later unit is therefore placed even when no further command arrives.

Handles
-------

The block takes buffer handles for its relocation pool on the allocate port (``i_hal_*``) when
enabled. The front end must offer at least 48 of them, the data slots of one relocation group,
and the block keeps up to 256. A one-shot group programs all of its slots at once and the block
holds no data, so every data slot of a relocation group needs a handle. With fewer than 48 every
relocation group is padded, relocation can take more space than it frees, and the block may stop.
A host write's handle belongs to the block from the acceptance of the WRITE descriptor
until the block releases it on ``o_hfree_*``, which happens exactly once per write unit, after
its slot has been programmed successfully, or, when a failed program of it is dropped because a
later write or deallocate of its LBA follows it, after that later unit has committed (see Error
handling seen at the ports). The front end must not reuse the buffer before then.
A read unit's handle is written by the sequencer and is the host's again at the final record.

Flush
-----

FLUSH covers every WRITE and DEALLOCATE whose final record was sent before the FLUSH descriptor
was accepted. Its final record is sent when all of them are durable: every open host group has
been sealed and padded, the lowest sequence number still held by an uncommitted host unit
(S_low) has reached the sequence head recorded when the FLUSH was accepted, and any journal page
holding a deallocate or poison record of the covered commands has been programmed. Commands in
progress alongside the FLUSH may or may not be covered: that order is free. Writes accepted after
a FLUSH are not held back by it.

Error handling seen at the ports
--------------------------------

.. list-table::
   :header-rows: 1

   * - Event
     - Result
   * - Descriptor fails validation
     - Final record with the error, nothing changed, ``CMD_ERRORS`` counted
   * - READ of an unmapped LBA
     - Unit record DEALLOCATED
   * - READ of a poisoned LBA
     - Unit record MEDIA_ERROR, final record MEDIA_ERROR, error log entry
   * - READ completing UNCORRECTABLE, or with an OOB that fails its CRC or names another LBA
     - Unit record MEDIA_ERROR, final record MEDIA_ERROR, error log entry
   * - AXI SLVERR on the read of a mapping beat
     - Every LBA whose request waited on that beat is poisoned: LOOKUP returns POISON, an UPDATE
       writes its new value, a relocation CAS fails, and the entry is written with POISON (or the
       update's value). An error log entry is made per poisoned LBA. The poison stays until the
       LBA is rewritten or deallocated. Where the failed read hid the entry's previous value,
       the superblock of the previous copy keeps counting it in its valid count until garbage
       collection checks that superblock slot by slot.
   * - AXI DECERR (or EXOKAY) on the read of a mapping beat
     - One error log entry (code 0x03) for the read. A host read unit that waited on the beat gets
       unit record INTERNAL_ERROR, its command ends INTERNAL_ERROR, and no 0x0B entry is made. A
       commit or another UPDATE writes its new value and the valid counts are recounted, as after
       SLVERR. A relocation CAS fails and changes nothing. No entry is poisoned.
   * - AXI error response on the write of a mapping beat
     - Error log entry (code 0x03) per failed write. The beat is written again, up to 3 times in a
       row, so a commit that has been answered always reaches DRAM unless 4 writes of its beat fail
       in a row. Only then are its changed entries undefined in DRAM.
   * - AXI error response on a journal staging write
     - Error log entry (code 0x03) per failed write. The beat is written again, up to 3 times in a
       row. The page is programmed only after every write of it has been answered OKAY, unless 4
       writes of one beat fail in a row, in which case that beat of the page is undefined.
   * - AXI error response on a summary staging write
     - Error log entry (code 0x03) per failed write. The beat is written again, up to 3 times in a
       row. The summary wordline is programmed only after every write of it has been answered
       OKAY, unless 4 writes of one beat fail in a row, in which case the LBAs of that beat in the
       summary are undefined.
   * - Other AXI error responses
     - Error log entry, and the operation behind it fails with its own status
   * - Program failure
     - Handled inside the block (Error handler). Every acknowledged write still reads back, or is
       superseded by the later write or deallocate of its LBA that follows it, in which case its
       handle is released and its command completes when that later unit commits. Units placed
       again can take a superblock from the reserve (``RESERVE``). The failed planes are never
       programmed again before their blocks are erased. A group of that die and superblock sealed
       before the failure is programmed without them, or not at all when it keeps no plane, and
       its units on those planes are placed again with no log entry of their own. Its remaining
       operations take consecutive numbers from its base, and the numbers of the left-out ones
       stay unused.
   * - Erase failure
     - Error log entry. The block is retired and replaced from the plane's spares, or left out of
       its superblock when the plane has none left, in FORMAT, garbage collection and journal
       truncation alike, and the superblock returns to the free pool. A superblock left with no
       block reads retired (``SB_STATE`` 7) and stays out of the free pool until the next FORMAT,
       with one error log entry (code 0x0E), and a rebuild restores it retired.
   * - ``READ_OOB`` of a victim's slot completing UNCORRECTABLE, or with an OOB that fails its
       CRC and is not all ones
     - The slot is read again, up to eight reads in all. When every read fails, the slot is taken
       as unwritten, with no log entry of its own. If an LBA still maps into it, the superblock is
       parked (0x07) and stays out of the free pool until the next FORMAT.
   * - Channel completion with an unknown, retired or other-epoch tag
     - Dropped, ``DROPPED_CPL`` counted, error log entry when its epoch is current (Error log)
   * - AXI response with an other-epoch or unused ID
     - Dropped, ``DROPPED_AXI`` counted, error log entry when its epoch is current (Error log)

Ordering where requests meet
============================

.. list-table::
   :header-rows: 1

   * - Where
     - Requests
     - Outcome
   * - One LBA
     - Units of READ, WRITE and DEALLOCATE
     - Applied in acceptance order. A read returns the data of the last write accepted before it,
       or DEALLOCATED if a deallocate was the last. A write or deallocate accepted after a read
       does not change what that read returns.
   * - One LBA
     - Two writes, or a write and a deallocate
     - The later one in acceptance order is what every later read returns, and what survives a
       power cut once both are committed or flushed
   * - One LBA
     - A host write or deallocate and a relocation of the same LBA
     - The host's change always wins. A relocation copies only a slot that still holds the
       current mapping and installs its copy by conditional update, which fails if the host
       changed the entry meanwhile.
   * - One LBA
     - Units of one command
     - A command may name an LBA once only, so no order arises within a command
   * - One command
     - Units of the command
     - Completion order of units within a command is free. The final record is always last.
   * - Different LBAs
     - Any units
     - Order is free
   * - FLUSH and concurrent commands
     - Commands whose final record was not sent before the FLUSH was accepted
     - Order is free (they may or may not be covered)
   * - One DRAM beat
     - Reads and writes of the mapping table
     - At most one write of a beat is outstanding, and no read of a beat is issued while a write
       of it is outstanding
   * - One die
     - Reads, programs and erases
     - At most one program or erase and four reads outstanding, blocks programmed in page
       order, class priority with aging inside the block, completion order free
   * - One block
     - Erase and reads
     - An erase is issued only when no read translated to that block before the erase decision
       is outstanding, and only when its superblock holds no valid mapping
   * - One handle
     - Release
     - Exactly once per write unit, after its program succeeded or when its failed program is
       dropped
   * - One tag
     - Descriptors
     - One command at a time. A second descriptor with a tag in progress is rejected.

Placement on NAND
=================

A superblock n (1 to ``GEO_SUPERBLOCKS`` - 1) is block n of every plane, with a bad block
replaced by a spare from the top ``GEO_SPARES`` blocks of the same plane. Superblock 0 holds the
anchor and never holds host data. Geometry registers limit the channels (``GEO_CHANNELS``), dies
per channel (``GEO_DIES``) and pages per block (``GEO_PAGES``, a multiple of 3) in use.

A group is one die's one-shot TLC wordline over that die's good planes: three consecutive pages
(``3w`` to ``3w + 2``), up to 4 planes and 4 slots each, 48 slots. Within a superblock, groups are
filled stripe by stripe (wordline ``w`` of every die before wordline ``w + 1``), and within a
stripe die by die with the channel changing fastest, so every block is programmed in page order.
The last wordline of each die's blocks holds that die's summary, the LBA of every earlier slot
(``0xFFFF_FFFF`` for pad slots), programmed from DRAM summary staging with slot kind summary. In a
metadata superblock the last wordline is never programmed. A superblock is closed (``SB_STATE``
reads closed) once its last group has been placed, whether or not its stream has been given its
next superblock, so a full host superblock can be collected while the free count is at
``RESERVE``.

Sequence numbers come from one 48-bit counter shared by all streams, starting at 1 after FORMAT. A
group's slots take consecutive numbers when it is sealed, in the order of their operations. A
deallocate takes the next number when it becomes eligible. Per LBA, sequence numbers follow
acceptance order. After a REBUILD the counter restarts above every sequence number in a trusted OOB
that the rebuild read on NAND (anchor slots, every slot of the metadata chain, including the groups
of torn journal pages after the last durable page, and the scanned slots), and at or above the
sequence head of the last durable journal page. The 11 pads of an anchor group carry the 11 numbers
after that of its record slot. Every trusted anchor or pad slot that the rebuild reads in the anchor
blocks counts as read together with the 11 numbers after its own, so a pad that a torn record
program left readable counts even when its record slot is not trusted. The anchor record and the
journal pages that the rebuild writes before the restart are programmed before the scan, so they
take numbers from a floor instead. The floor is one above every number in a trusted anchor or
metadata chain OOB, and at least the S_low of the last durable journal page plus the scan window
(``SCAN_ENTRIES``, or 2^23 when that is larger). A host slot of the scan set at or above that bound
already ends the rebuild with an error. The restart lies above the numbers taken from the floor too.
The rebuild reads no slot of an open relocation superblock, so its numbers stay below the restart
only while they lie below the floor.

DRAM layout
===========

The block owns a DRAM region at ``REGION_BASE`` (4 KiB aligned). Region page p (4 KiB) is at
byte address ``REGION_BASE + 4096 p`` and is named to the sequencers by the handle
``REGION_HANDLE_BASE + p``. The register-set page offsets place these areas:

.. list-table::
   :header-rows: 1

   * - Area
     - Start page
     - Content
   * - Mapping table
     - ``TABLE_PAGE``
     - Entry of LBA l at byte ``4 l`` (little-endian), 1,024 entries a page
   * - Summary staging
     - ``SUMMARY_PAGE``
     - For stream s and die d (``{channel, die}``): 32 pages at ``((4 d + s) * 32)``. The LBA of
       slot (page, plane, slot) is the 32-bit word at byte ``4 (16 page + 4 plane + slot)``.
   * - Journal staging
     - ``JOURNAL_PAGE``
     - Ring of 256 journal pages, then four pages of superblock-table snapshot and one anchor
       page (261 pages)
   * - Rebuild arrays
     - ``REBUILD_PAGE``
     - Journal page index of rebuild (64 pages), eight replay buffers, then the scan array of
       rebuild (8 bytes an entry, ``SCAN_ENTRIES`` entries)
   * - Block remap
     - ``REMAP_PAGE``
     - 16-bit block number of each (superblock, plane) at byte ``2 (512 superblock + plane)``,
       with the rows of the spare blocks up to row 1,023 (256 pages) when ``GEO_SPARES`` is not 0
   * - Garbage collection staging
     - ``GC_PAGE``
     - 64 pages: the summaries of the victim dies being checked, 32 pages for each of the two
       collector contexts
   * - Read counters
     - ``WEAR_PAGE``
     - 512 pages, with ``READ_DISTURB`` only. The 32-bit read count of block b on plane p
       (``4 {channel, die} + plane``) at byte ``4 (1024 p + b)``.

Firmware must keep the areas disjoint. The block never reads or writes DRAM outside them.
Before FORMAT, firmware writes the block remap: the block of superblock n on each plane is n,
unless the factory marked that block bad, in which case the entry names a spare block of the
same plane, or ``0xFFFF`` when none is left. The remap also has a row for every spare block at
its own block number (rows 1,024 - ``GEO_SPARES`` to 1,023), whose entry on each plane is the
block number when that spare is good and ``0xFFFF`` when the factory marked it bad. FORMAT takes
any entry other than ``0xFFFF`` there as a good spare, and never hands out a bad one.
``GEO_SUPERBLOCKS`` must not exceed 1,024 - ``GEO_SPARES``. With ``READ_DISTURB`` built in, firmware also
writes zeros to the read counters before FORMAT and before REBUILD, since a power cut leaves them
undefined.

The block then writes single entries itself: ``0x8000`` plus the block for a block whose program
failed (grown bad, still read and erased with its superblock but never programmed again, and
skipped by FORMAT), and for a block whose erase failed (during FORMAT, garbage collection or
journal truncation) the spare block that replaces it, or ``0xFFFF`` when the plane has no spare
left. Each such entry is also journaled (Journal formats). The block keeps its own record of the
spares it has used since reset, so firmware must not change the remap while the block runs.

Journal formats
===============

A journal page holds a 64-byte header and 504 eight-byte records. The header holds, in 64-bit
words: a magic value ``0x4D46_544A_4E4C_0001`` ("MFTJNL", version 1), the page number (bits
31:0) and rebuild generation (bits 63:32), the sequence base, S_low at seal, the sequence head at
seal, the record count, and the scan set in two words (eight 16-bit places, each bit 15 valid and
bits 9:0 a superblock). The sequence base is S_low when the page was opened.

.. list-table:: Journal records (64 bits)
   :header-rows: 1

   * - Bits 63:60
     - Record
     - Fields
   * - 0 to 14
     - Mapping delta
     - 63:32 LBA, 31:0 new entry
   * - 15
     - Escape
     - 59:56 type, 55:0 payload

.. list-table:: Escape types
   :header-rows: 1

   * - Type
     - Record
     - Payload
   * - 0
     - Deallocate
     - 55:32 sequence number minus the page's sequence base, 31:0 LBA
   * - 1
     - Superblock open
     - 55:46 superblock, 45:44 stream, 23:0 open stamp minus the sequence base
   * - 2
     - Superblock close
     - 9:0 superblock
   * - 3
     - Superblock erase
     - 29:20 superblock, 19:0 new erase count
   * - 4
     - Grown bad block
     - 29:20 superblock, 18:10 plane, 9:0 block. The remap entry of the superblock on that plane
       is now ``0x8000`` plus the block.
   * - 5
     - Block retired
     - 29:20 superblock, 19 no spare left, 18:10 plane, 9:0 the spare block that now stands in
       the remap entry of the superblock on that plane (0 when bit 19 is set and the entry is
       ``0xFFFF``). Plane ``0x1FF`` retires the whole superblock, named in 29:20 and 9:0.
   * - 6
     - Superblock parked
     - 9:0 superblock
   * - 7
     - Checkpoint done
     - 47:32 segment (``0xFFFE`` and ``0xFFFF`` for the snapshots), 31:0 start page J. The next
       record is type 8.
   * - 8
     - Checkpoint location
     - 31:0 PPA of the copy's first page (Checkpoint copies)
   * - 9
     - Format
     - 31:0 rebuild generation

A record whose offset from the sequence base would not fit its field goes to a new page.

Records 4 and 5 of one plane are appended in the order of the remap writes they follow, each
once its write has been answered OKAY, so replaying them in journal order over the block-remap
snapshot gives the remap as it stood at the last durable page. The whole-superblock retirement
comes from ``SBC_RETIRE`` and may come before or after the block records of the failures that
caused it.

Checkpoint copies
-----------------

A table segment is 64 table pages: segment s holds the entries of LBAs ``65536 s`` to
``65536 s + 65535``, in table pages ``64 s`` to ``64 s + 63``. The last segment ends with the last
table page that holds an entry below ``MAX_LBA``, so there are ``ceil(MAX_LBA / 65536)`` segments,
at most 61,440, and segment numbers ``0xFFFE`` and ``0xFFFF`` never name table pages.

A copy of a segment writes each of its table pages into one metadata slot of kind checkpoint,
straight from the mapping table in DRAM (handle ``REGION_HANDLE_BASE + TABLE_PAGE + page``).
The slot holds the 4 KiB table page as it stands in DRAM. The block goes on updating the table
while the copy's programs run, so each entry of the slot is the one that stood in DRAM at some
time between the take of its operation and the end of its job, and replay from the round's J sets
the same table either way. The slot's OOB ``lba`` field holds the slot's tag:

.. list-table:: Checkpoint slot tag (OOB ``lba``)
   :header-rows: 1

   * - Bits 31:28
     - Content
     - Bits 27:0
   * - 0
     - Table page
     - Table page number (entry of LBA l is in page l / 1024)
   * - 1
     - Superblock-table snapshot page
     - Snapshot page, 0 to 3
   * - 2
     - Block-remap snapshot page
     - Remap page, 0 to ``ceil(GEO_SUPERBLOCKS / 4)`` - 1

Metadata slots are placed in one order, the placement order: the metadata superblocks in chain
order (Anchor), then within a superblock by wordline, then die (channel fastest, as every stream
fills a stripe), then operation (page, plane, slot). A copy sends its pages in tag order, but
pages of a copy can be placed between journal pages, in several groups and superblocks, and a
page whose program failed is placed again later. The location record names the PPA of the copy's
slot that comes first in placement order, which is the first slot of the copy to complete. For
each tag of the copy, the copy's page is the first trusted checkpoint slot with that tag at or
after the named PPA in placement order. No slot of an older copy lies there, because a copy starts
only after the copy before it has completed, and no later copy of the same segment comes before
the copy's own slot.

The done record of a copy is appended only when every page of the copy has been programmed, and
the location record follows it in the same page. Every record appended before the done record
covers every change that the copy's pages may hold, so a durable done record makes its copy
usable. A copy without a durable done record is never loaded.

Checkpoint rounds
-----------------

A copy records J, the number of the journal page open in staging when it starts. Every change
applied before then is in a page below J, so replay from J onwards on top of the copy gives the
table. Copies run one at a time. A copy starts once ``CKPT_INTERVAL`` journal pages have been
sealed since the previous copy started and that copy has completed. While the free count is at
or below ``RESERVE`` one sealed page is enough. ``CKPT_INTERVAL`` = 0 stops checkpoints.

The first round after a rebuild is the exception. While the free count is at or below
``RESERVE``, its copies start without a sealed page, each once the one before it has completed.
The journal page that holds its last record is sealed at once, whatever the free count. The
loaded metadata superblocks that are kept until the oldest live J reaches the first page of the
new generation (Truncation) wait for that round. Every power cut adds a metadata superblock to
the chain, and with cuts closer together than a paced round the chain would otherwise grow
without bound.

The shorter interval bounds the metadata chain. Truncation frees a metadata superblock only once
the oldest live J has passed its pages, which takes two rounds of copies. A FLUSH seals a journal
page into a padded metadata group, so with ``CKPT_INTERVAL`` at its reset value two rounds can
take more metadata superblocks than a small drive has.

A round copies segments 0 to n - 1 in order, then writes the superblock-table snapshot (segment
``0xFFFF``), then the block-remap snapshot (segment ``0xFFFE``), and the next round starts again at
segment 0. The oldest live J is the J of the first copy of the last completed round. Until a round
has completed after FORMAT it is 0, the first page of the format. After a rebuild it is the J
that rebuild replayed from, until the first round after the rebuild has completed. That J is the
one of the newest anchor record, which can lag the newest round on NAND. When the journal pages
that the rebuild replayed hold the block-remap snapshot pair of a round whose first copy also has
its pair there, the oldest live J rises to the J of the newest such round once every journal
record that the rebuild adds is durable and the durable S_low has reached the rebuild's sequence
floor (Sequence numbers). Every copy that a later rebuild loads was made in that round or after
it, and every deallocate of an earlier page then lies below the S_low that a later rebuild
recovers. Journal pages below the oldest live J are no longer needed.

Snapshots
---------

The superblock-table snapshot holds a 16-byte entry for superblock n at byte ``16 n`` of its four
pages (256 entries a page, pages beyond ``ceil(GEO_SUPERBLOCKS / 256)`` are not written). It is
built in the snapshot pages of journal staging and programmed from there.

.. list-table:: Superblock-table snapshot entry (128 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 2:0
     - State (encoding of ``SB_STATE``)
   * - 4:3
     - Stream
   * - 5
     - Closed without summary
   * - 25:6
     - Erase count
   * - 31:26
     - Reserved, 0
   * - 79:32
     - Open stamp
   * - 127:80
     - Close stamp

Valid counts and capacities are not kept, because rebuild recounts them from the table and the
block remap. The block-remap snapshot is the block remap itself, programmed page by page straight
from the remap area (1 KiB per superblock, four superblocks a page). Entries are read over the
time the snapshot takes, after its J. A superblock event or remap change applied after J may or
may not be in the snapshot, and replay of the events from J sets the same state either way.

Anchor
------

The anchor names the live metadata superblocks and the rebuild generations. It lives in two
blocks of superblock 0: block A on plane 0 and block B on plane 1 of channel 0, die 0, as the
block remap names them for superblock 0 (so a factory-bad block is replaced by a spare). The
remap must name both. An anchor record is one metadata group of one plane: wordline w of the
block (pages ``3w`` to ``3w + 2``), with the record in slot 0 of page ``3w`` and pads in the other
11 slots. Its OOB has stream metadata, kind anchor and the anchor number in ``lba``.

Records go to the wordlines of one block in order. The first record after FORMAT is written by
FORMAT itself, after its last erase and replacement. It erases block A, goes to its wordline 0,
and lists generation 0 with first page 0, oldest live J 0 and an empty chain. When the block in
use is full (``GEO_PAGES / 3`` records), and for the first record after a rebuild, the other block
is erased and written from wordline 0, so the newest record of the old block stands until the new
block holds one. Each record takes the next anchor number, starting at 1 after FORMAT and at one
above the newest record after a rebuild.

Rebuild reads slot 0 of every page of both blocks, also of a block whose remap entry carries the
grown bad mark, and finds the newest record among the slots of
pages ``3w``. It is the trusted anchor slot with the highest anchor number whose page has the magic
and a good CRC. A torn or failed record is skipped, and the next lower one stands. A rebuild from
the record of FORMAT finds no journal page, so afterwards every LBA reads as deallocated and every
superblock other than superblock 0 that has a block is free. A REBUILD that finds no record at all
ends in the failed state, because the drive was never formatted or power was cut before FORMAT
ended.

.. list-table:: Anchor page (little-endian 64-bit words)
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - Magic ``0x4D46_5441_4E43_0002`` ("MFTANC", version 2)
   * - 1
     - 31:0 anchor number
   * - 2
     - 31:0 current rebuild generation, 38:32 generations listed (1 to 64), 55:48 chain length
       (0 to 64)
   * - 3
     - 31:0 oldest live J, 41:32 replaced planes listed (0 to 848)
   * - 4 to 67
     - Generation list, oldest first: 63:32 generation, 31:0 first page number. Unused entries 0.
   * - 68 to 83
     - Chain, oldest first, four 16-bit places a word (place k in bits ``16 (k mod 4) + 15 :
       16 (k mod 4)`` of word ``68 + k / 4``): bit 15 valid, bits 9:0 superblock
   * - 84 to 507
     - Replaced-plane list, two 32-bit entries a word (entry k in bits ``32 (k mod 2) + 31 :
       32 (k mod 2)`` of word ``84 + k / 2``). Unused entries 0.
   * - 508
     - 31:0 CRC-32C of bytes 0 to 4063, 63:32 zero
   * - 509 to 511
     - 0

.. list-table:: Replaced-plane entry (32 bits)
   :header-rows: 1

   * - Bits
     - Field
   * - 31
     - Valid, 1
   * - 30:25
     - Chain place (0 is the oldest superblock of the chain)
   * - 24:16
     - Plane (``4 {channel, die} + plane``, as in the block remap)
   * - 15:0
     - Block, or ``0xFFFF`` when the plane has no block

The generation list holds every generation whose pages can still be replayed: the newest
generation whose first page is at or below the oldest live J, and every later one. A page of
generation g with number p is replayed only if g is the newest listed generation whose first page
is at or below p. The chain lists every metadata superblock that may hold a page at or above the
oldest live J, in the order they were opened.

A new rebuild generation whose first page equals that of the newest listed generation takes that
generation's place, because the older one then covers no page and its pages from that number on
are not replayed either way. Otherwise a new generation while all 64 places hold live generations
is refused: no record is written, and the rebuild ends in the failed state with a LOG_FATAL entry.
This takes 64 rebuilds in a row, each after at least one durable journal page of its own, with no
checkpoint round completed in between.

A record is programmed whenever the chain or the generation list changes: before any page goes
to a newly opened metadata superblock, before a truncated superblock is erased, and before the
first page of a new rebuild generation. Each of these waits until the record's program has
completed.

An anchor block whose erase or record program fails is not used again until the next FORMAT or
REBUILD. The journal logs the erase failure (LOG_ERASE_FAIL, superblock 0), and the error handler
takes the program failure as it takes that of any other group (LOG_PROGRAM_FAIL and a grown bad
entry of superblock 0 on that plane). The record is then written with the same anchor number to
the other block, which is erased first and written from wordline 0. While one block has failed,
the block in use is erased again and written from wordline 0 when it is full. A block whose remap
entry carries the grown bad mark (``0x8000`` plus the block) counts as failed from the start.
Outside FORMAT the block that is erased may hold the newest record, and until the new record has
been programmed no record is on NAND, so a power cut in that time makes the next REBUILD end in the
failed state. When both anchor blocks have failed, the journal logs LOG_FATAL and the block enters
the failed state.

The replaced-plane list lets rebuild find every block of the chain without the block remap that
the block wrote since FORMAT. For every superblock of the chain, oldest first and in plane order,
it holds one entry for each plane of a channel and die in use whose remap entry does not name the
superblock's own block. A grown bad entry (``0x8000`` plus the block) counts as its block and is
listed as the block alone, and ``0xFFFF`` is always listed. The entries of a superblock are taken
from the block remap when the superblock is added to the chain. They stay true while it is in the
chain, because a spare replaces a block only after a failed erase, and a chain superblock is
erased only once truncation has removed it. A program failure keeps the block number.

A metadata superblock opened by placement is added to the chain only while the chain holds fewer
than 64 superblocks and the list holds at most 848 - ``4 GEO_CHANNELS GEO_DIES`` entries, so its
entries always fit. Until then it is not named, and placement programs no page into it. Note that
truncation needs two superblocks in the chain, so at 512 planes in use a chain superblock with
more than 336 listed planes holds the next open until truncation can never free it.

Truncation
----------

A metadata superblock is truncated when it is not the newest of the chain and every metadata slot
programmed into it completed while the open journal page number was below the oldest live J.
For a superblock of the chain loaded by a rebuild, those completions are not known. When it lies
in the chain before the superblock that holds the location slot of the first copy of the newest
round found by the rebuild (Checkpoint rounds), it holds no slot of a copy that a later rebuild
loads, and it is truncated when the oldest live J is above every journal page of it that the
rebuild indexed below the first page of the new generation (at once when it holds none). Every
other loaded superblock is kept until the oldest live J has reached the first page of the new
generation, or one above the J that rebuild replayed from when that page equals it. A location
slot on a spare block names no superblock, so then every loaded superblock is kept that way. No
superblock is truncated while a REBUILD runs, from its read of the anchor record until every
journal record that it adds is durable.
Only the oldest superblock of the chain is truncated, and only one at a time. A record without
it is programmed first, then its blocks are erased and it returns to the free pool. Truncation
never relocates, and metadata superblocks never enter the collector's selection trees. A
superblock that the chain of the newest record does not list but that was last opened by the
metadata stream may hold pages after a power cut during its truncation. REBUILD therefore
restores it closed without summary (``SB_STATE`` 3) with no valid slot, and the collector erases
it before it is used again.

Registers
=========

All registers are 32 bits wide at 4-byte aligned addresses. Reads of unlisted addresses return
0 with OKAY. Writes to read-only or unlisted addresses are ignored with OKAY. A write to a
register marked "locked" while ``CONTROL.ENABLE`` is set or a format or rebuild runs is ignored
and answered SLVERR. Counters are 64 bits in two words: reading the low word latches the high
word, which the next read of the high word returns. Every register and counter returns to its
reset value on reset.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D46_544C
     - "MFTL"
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     -
   * - 0x008
     - CONTROL
     - RW
     - 0
     - 0 ENABLE. 1 FORMAT, 2 REBUILD: write 1 to start, read as 0. A start outside the idle
       state is ignored and answered SLVERR.
   * - 0x00C
     - STATUS
     - RO
     - 0
     - 2:0 state (0 idle, 1 formatting, 2 rebuilding, 3 ready, 4 running, 5 failed), 3 format
       done, 4 rebuild done, 5 fatal error, 6 valid-count recount wanted or running
   * - 0x010
     - EPOCH
     - RW locked
     - 0
     - 3:0 reset epoch carried in channel op tags and AXI IDs
   * - 0x014
     - IRQ_STATUS
     - RO/W1C
     - 0
     - 0 error log not empty (level, read-only), 1 format done, 2 rebuild done, 3 fatal (write 1
       to clear)
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0
     - 3:0 enable of each IRQ_STATUS bit
   * - 0x020
     - GEO_CHANNELS
     - RW locked
     - 16
     - 4:0 channels in use, 1 to 16
   * - 0x024
     - GEO_DIES
     - RW locked
     - 8
     - 3:0 dies per channel in use, 1 to 8
   * - 0x028
     - GEO_SUPERBLOCKS
     - RW locked
     - 1000
     - 10:0 superblocks in use including superblock 0, at most 1,024 minus ``GEO_SPARES``
   * - 0x02C
     - GEO_SPARES
     - RW locked
     - 24
     - 9:0 spare blocks at the top of each plane
   * - 0x030
     - GEO_PAGES
     - RW locked
     - 1536
     - 10:0 pages per block, a multiple of 3, 6 to 2,046
   * - 0x034
     - MAX_LBA
     - RW locked
     - 0
     - 31:0 number of LBAs exported, at most ``0xF000_0000``
   * - 0x040
     - REGION_BASE_LO
     - RW locked
     - 0
     - 31:12 bits 31:12 of the region base
   * - 0x044
     - REGION_BASE_HI
     - RW locked
     - 0
     - 7:0 bits 39:32 of the region base
   * - 0x048
     - REGION_HANDLE_BASE
     - RW locked
     - 0
     - 31:0 handle of region page 0
   * - 0x04C
     - TABLE_PAGE
     - RW locked
     - 0
     - 31:0 region page of the mapping table
   * - 0x050
     - SUMMARY_PAGE
     - RW locked
     - 0
     - 31:0 region page of summary staging
   * - 0x054
     - JOURNAL_PAGE
     - RW locked
     - 0
     - 31:0 region page of journal staging
   * - 0x058
     - REBUILD_PAGE
     - RW locked
     - 0
     - 31:0 region page of the rebuild arrays
   * - 0x05C
     - REMAP_PAGE
     - RW locked
     - 0
     - 31:0 region page of the block remap
   * - 0x060
     - SB_SELECT
     - RW
     - 0
     - 9:0 superblock shown by SB_VALID, SB_ERASES and SB_STATE
   * - 0x064
     - SB_VALID
     - RO
     - 0
     - 16:0 valid count of the selected superblock
   * - 0x068
     - SB_ERASES
     - RO
     - 0
     - 19:0 erase count of the selected superblock
   * - 0x06C
     - SB_STATE
     - RO
     - 0
     - 2:0 state (0 free, 1 open, 2 closed, 3 closed without summary, 4 victim, 5 erasing,
       6 parked, 7 retired), 5:4 stream of an open or closed superblock
   * - 0x070
     - GC_PAGE
     - RW locked
     - 0
     - 31:0 region page of garbage collection staging
   * - 0x074
     - WEAR_PAGE
     - RW locked
     - 0
     - 31:0 region page of the read counters
   * - 0x080
     - GC_POLICY
     - RW
     - 0
     - 0 greedy, 1 cost-benefit
   * - 0x084
     - GC_START
     - RW
     - 8
     - 10:0 free superblocks below which garbage collection runs. Above ``RESERVE`` a policy
       victim that frees fewer than 48 slots (capacity minus valid count), or fewer than 192 with
       no host write placed since the previous policy victim was taken, is not collected, and at
       or below ``RESERVE`` one that frees no slot
   * - 0x088
     - RESERVE
     - RW
     - 4
     - 10:0 free superblocks kept for relocation, metadata and the re-placement of failed
       programs. A host stream opens a superblock only while the free count is above it, or
       when units of a failed program wait to be placed again on that stream and its current
       superblock is full (or it has none). The metadata stream opens one whenever the pool is
       not empty. The relocation stream, and a host stream in the re-placement case, open one
       whenever the pool is not empty too, except that they take the last free superblock only
       while the metadata stream holds a superblock with a data stripe still unplaced. At or
       below ``RESERVE`` the metadata stream takes its next superblock only once its current one
       is full. Metadata superblocks return to the pool only by truncation, or
       through the collector after a power cut during their truncation (Truncation).
   * - 0x08C
     - PAD_IDLE
     - RW
     - 4096
     - 31:0 cycles without a new slot after which a partial host group is sealed. The group is
       sealed ``PAD_IDLE`` + 2 cycles after its last slot, so 0 seals it two cycles after
   * - 0x090
     - HOT_WINDOW_LO
     - RW
     - 0x0001_0000
     - 31:0 bits 31:0 of the hot window in sequence numbers
   * - 0x094
     - HOT_WINDOW_HI
     - RW
     - 0
     - 15:0 bits 47:32 of the hot window
   * - 0x098
     - WL_SPREAD
     - RW
     - 1000
     - 15:0 static wear leveling runs while the erase-count spread exceeds this value
   * - 0x09C
     - REFRESH_BUCKET
     - RW
     - 6
     - 2:0 corrected bucket at or above which a superblock is refreshed
   * - 0x0A0
     - RD_LIMIT
     - RW
     - 100000
     - 31:0 reads of one block that flag it for refresh
   * - 0x0A4
     - CKPT_INTERVAL
     - RW
     - 64
     - 15:0 journal pages between checkpoint segment copies while the free count is above
       ``RESERVE``
   * - 0x0A8
     - AGE_LIMIT
     - RW
     - 65536
     - 31:0 cycles after which a queued NAND job is promoted
   * - 0x0AC
     - MAINT_SHARE
     - RW
     - 64
     - 7:0 share of relocation slots, in 256ths, for wear and refresh victims
   * - 0x100
     - HOST_SLOTS
     - RO
     - 0
     - Host data slots programmed (64-bit counter)
   * - 0x108
     - RELOC_SLOTS
     - RO
     - 0
     - Relocated slots programmed
   * - 0x110
     - PAD_SLOTS
     - RO
     - 0
     - Pad slots programmed
   * - 0x118
     - META_SLOTS
     - RO
     - 0
     - Summary and metadata slots programmed
   * - 0x120
     - ERASES
     - RO
     - 0
     - Blocks erased
   * - 0x128
     - CMD_ERRORS
     - RO
     - 0
     - Descriptors rejected
   * - 0x130
     - DROPPED_CPL
     - RO
     - 0
     - Channel completions dropped
   * - 0x138
     - DROPPED_AXI
     - RO
     - 0
     - AXI responses dropped
   * - 0x140
     - LOG_ENTRIES
     - RO
     - 0
     - Error log entries made
   * - 0x148
     - LOG_LOST
     - RO
     - 0
     - Error log entries lost to a full log
   * - 0x200
     - LOG_COUNT
     - RO
     - 0
     - 5:0 entries in the error log (depth 32)
   * - 0x204
     - LOG_HEAD0
     - RO
     - 0
     - Oldest entry: 7:0 code, 11:8 source unit, 31:12 information
   * - 0x208
     - LOG_HEAD1
     - RO
     - 0
     - Oldest entry: LBA
   * - 0x20C
     - LOG_HEAD2
     - RO
     - 0
     - Oldest entry: PPA
   * - 0x210
     - LOG_POP
     - WO
     -
     - Any write removes the oldest entry

The superblock registers read the superblock table at most 8 cycles after ``SB_SELECT`` is
written, and are meant for firmware diagnostics and the testbench's valid-count check at quiet
points. An SLVERR that poisons a mapped entry, or any failed mapping read under an UPDATE, hides
the superblock of its previous copy, whose count then runs one above the entries that point into
it. The block recounts every valid count
with a walk of the mapping table after such an event, and ``STATUS`` bit 6 is set until the
recount has ended. Once it is clear, every valid count equals the number of mapping entries that
point into its superblock. Write amplification is ``(HOST_SLOTS + RELOC_SLOTS + PAD_SLOTS) / HOST_SLOTS``.

Error log
---------

The error log shows its oldest entry in ``LOG_HEAD0`` to ``LOG_HEAD2``. An entry that finds the
log full is lost and counted in ``LOG_LOST``, and ``LOG_ENTRIES`` counts every entry made, kept or
lost. Entries made in one cycle by several units are kept in the order of their source numbers.

.. list-table:: Error log codes
   :header-rows: 1

   * - Code
     - Event
     - LBA, PPA
   * - 0x01
     - Uncorrectable host read
     - LBA, PPA
   * - 0x02
     - LBA poisoned by SLVERR on a mapping read
     - LBA, 0
   * - 0x03
     - Other AXI error
     - 0, address bits 31:0
   * - 0x04
     - Program failure
     - 0, PPA of the group's first slot
   * - 0x05
     - Erase failure
     - 0, PPA of the block
   * - 0x06
     - OOB failed its CRC or named another LBA on a host read
     - LBA, PPA
   * - 0x07
     - Superblock parked with valid data
     - 0, superblock in bits 9:0
   * - 0x08
     - Uncorrectable relocation read
     - LBA, PPA
   * - 0x09
     - Slot skipped by the rebuild scan because it could not be read
     - 0, PPA
   * - 0x0A
     - Rebuild ended with errors (a step saw a failed read, a bad page or an AXI error). A slot
       skipped by the scan is reported by its 0x09 entry only and sets no bit of the mask.
     - Mask of the steps that saw one (bit n for step n), 0
   * - 0x0B
     - Host read unit answered MEDIA_ERROR because its mapping entry is POISON
     - LBA, 0
   * - 0x0C
     - Stray channel completion: dropped although its epoch is current
     - 0, channel in bits 19:16 and the completion's tag in bits 15:0
   * - 0x0D
     - Stray AXI response: dropped although its epoch is current
     - 0, ID in bits 9:0
   * - 0x0E
     - Superblock left with no block by its erase failures, kept out of the free pool
     - 0, 0
   * - 0x80
     - Fatal error
     - 0, 0

The information field of ``LOG_HEAD0`` holds the values below and is 0 in every other entry.

.. list-table:: Error log information field
   :header-rows: 1

   * - Code
     - Source
     - Bits 31:12 of ``LOG_HEAD0``
   * - 0x01, 0x06
     - Command intake
     - 19:10 command tag, 9:0 bits 9:0 of the unit offset
   * - 0x02
     - Translation engine
     - 2:0 translation client of the request that waited on the beat
   * - 0x03
     - Translation engine
     - 2 set for a write, 1:0 the response
   * - 0x03
     - Journal and checkpoint
     - 6:0 bits 6:0 of the journal staging page whose write failed
   * - 0x04
     - Error handler
     - 7:0 placement group of the failed program
   * - 0x05
     - Error handler, journal and checkpoint
     - 9:0 superblock of the block
   * - 0x0E
     - Error handler
     - 9:0 superblock
   * - 0x0D
     - AXI manager
     - 2 set for a B response, 1:0 the response

The source field names the unit that made the entry:

.. list-table:: Error log sources
   :header-rows: 1

   * - Source
     - Unit
     - Codes
   * - 0
     - Command intake
     - 0x01, 0x06
   * - 1
     - Hazard table
     - 0x0B
   * - 2
     - Translation engine
     - 0x02, 0x03
   * - 3
     - Placement
     - 0x03
   * - 4
     - Block manager
     - 0x03
   * - 5
     - Garbage collection
     - 0x05, 0x07, 0x08
   * - 6
     - Wear and refresh
     - 0x03
   * - 7
     - Journal and checkpoint
     - 0x03, 0x05, 0x80
   * - 8
     - Format and rebuild
     - 0x05, 0x09, 0x0A, 0x80
   * - 9
     - Die scheduler
     - 0x0C
   * - 10
     - Error handler
     - 0x04, 0x05, 0x0E
   * - 11
     - AXI manager
     - 0x0D

A read of a poisoned LBA is logged at every read until the LBA is rewritten or deallocated, and
the read whose mapping beat answered SLVERR gets this entry beside the 0x02 entry of the poison
itself.

Completions and responses that carry another epoch, and every one that arrives while the block is
in the idle state, are left over from before a reset and are only counted. A stray completion or
response of the current epoch outside the idle state points at a fault of the sequencer or the
DRAM controller, so it is also logged. The scheduler holds one such entry per channel and the
AXI manager one for R and one for B, each until the log takes it (one entry a cycle, lowest
channel first, R before B). A second stray of a channel whose entry still waits is counted but not
logged.

Modes and reset
===============

Reset loses all on-chip state and is treated as a power cut. While ``i_rst_n`` is low every
valid and ready output is low, with one exception for a reset of the block alone. While
``i_axi_rst_n`` stays high, a transfer that the block granted on AR, AW or W before the reset
is offered, or stays offered, with the same payload and ID until the DRAM controller takes it, and no other
transfer is offered on that channel before then. AXI4 pairs W beats with addresses in order, so
a write whose address or data alone was taken before the reset is completed with its own data
and address, and every later write lands at its own address. While ``i_axi_rst_n`` is low,
``o_axi_arvalid``, ``o_axi_awvalid`` and ``o_axi_wvalid`` are low and nothing is held. From the
first cycle after reset ends, the AXI4-Lite port, the
channel completion ports and the AXI R and B channels accept transfers, and ``o_axi_rready``,
``o_axi_bready`` and every ``o_ch_cpl_ready`` stay high until the next reset. The host command
port and the handle allocate port raise ready only in the running state.

After reset the block is idle. Firmware writes the geometry, windows and a new ``EPOCH``, then
starts FORMAT (a new, empty namespace) or REBUILD (recovery after a power cut). Either can start
only in the idle state, so exactly one of them runs after each reset. FORMAT writes
UNMAPPED to every table entry below ``MAX_LBA``, erases every block that the block remap names
for superblocks 1 to ``GEO_SUPERBLOCKS`` - 1, replaces every block whose erase failed as the
error handler does (Error handler), fills the free pool with the superblocks that have at least
one block, sets every superblock without a block retired (``SB_STATE`` 7), and then writes the
first anchor record (Anchor). It ends in the ready state with
``format done`` set once every replacement is written and that record has been programmed, so a
REBUILD after a power cut at any later point finds the record. FORMAT ends in the failed state
with a LOG_FATAL entry when the block remap does not name both anchor blocks, or when neither
anchor block can be erased and programmed (Anchor).

REBUILD reads the block remap to find the blocks of the anchor, the metadata chain and the scan
set, and DRAM holds nothing useful after a power cut. Before REBUILD, firmware must therefore
write the factory block remap again, as before FORMAT, and then the geometry and region
registers as before, a new ``EPOCH`` and ``CKPT_INTERVAL``. Blocks replaced since FORMAT are known
only to the block. Rebuild reads the anchor blocks through the remap that firmware wrote. It then
writes the replaced-plane entries of the newest anchor record over the rows of the chain
superblocks (Anchor), and reads the chain superblocks and the checkpoint copies in them through
that remap, so each chain superblock is read at the blocks it had when it was opened. It then
writes the block-remap snapshot of the newest checkpoint round whose records are durable over the
remap area, and applies every grown bad block and block retired record of the journal from the
oldest live J on, so that the remap holds every entry the block had written up to the last
durable journal page. The scan of the open superblocks, the capacities and everything after
REBUILD use this remap. REBUILD ends in the ready state with ``rebuild done`` set and
``IRQ_STATUS`` bit 2 raised, or in the failed state with a LOG_FATAL entry. It ends in the
failed state when no anchor record is found, when the first page of a checkpoint copy that a
durable record names cannot be read, because the copy's other pages can then not be told from
other copies of the same pages, and when a read of the loaded block remap is answered other than
OKAY while the reverse spare table is written from it, because a spare named in that beat would
have no reverse entry and could be claimed twice.

REBUILD also ends in the failed state when a journal page cannot be read (a READ answered other
than clean or corrected) although its slot holds a trusted metadata OOB of kind journal. This
holds for every read of such a page, in the index of the metadata chain, in the pass over its
records and in the replay. The page may hold records of writes that were acknowledged as durable,
and a later page may name superblocks that already hold data, so the replay can neither end at it
as at a torn page nor pass over it. The buffer of a failed read is never parsed, and no slot is
scanned after such a failure. When the failure comes in the replay, the anchor record of the new
generation has already been written, and a later REBUILD reads the same pages again.

A journal record is not applied when it would address DRAM outside the mapping table or the block
remap: a mapping delta or deallocate whose LBA is at or above ``MAX_LBA``, and a grown bad block
or block retired record whose superblock is at or above ``GEO_SUPERBLOCKS``. Replay goes on with
the next record, and the rebuild reports the page as a bad page (error log code 0x0A, mask bit
4).

Setting ``ENABLE`` in the ready state enters the running state. Clearing ``ENABLE`` in the
running state stops the host port from accepting descriptors, lets commands in progress finish,
and returns to the ready state.

Channel completions and AXI responses of operations issued before a reset carry the old epoch
in their tag or ID and are dropped and counted once firmware has set a new epoch. This includes
the responses of transfers held through the reset.

After a reset of the block alone the DRAM controller and the sequencers may go on with work
issued before it, also while FORMAT or REBUILD runs, and the block keeps no count of that work.
Two rules of the neighbours keep it from mixing with the new work. The DRAM controller lets a
read or write of a beat see every write of that beat whose address and data it took earlier,
whatever the IDs. A sequencer starts no job of a die while a job of another epoch that it took
for the same die has not ended, so every NAND operation after the reset finds the outcome of the
older jobs on its die. A program job whose last operation was not taken before the reset is never completed: the
sequencer drops it when an operation with another tag arrives on that channel, and programs none
of its slots.

Test conditions
===============

The targets are measured with a DRAM model whose read data returns 150 cycles after the
address is accepted, and with the reduced geometry and NAND times that the README states beside
each result.
