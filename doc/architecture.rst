==================================
Manaslu-FTL microarchitecture
==================================

The block is one clock domain with one synchronous active-low reset. Thirteen units pass
messages over valid/ready channels whose payload types are defined in ``mft_pkg``. A transfer
happens in a cycle where both valid and ready are high, valid never waits for ready, and the
payload is stable while valid is high and ready low. A channel marked "valid only" has no
ready: its receiver must take a transfer every cycle, and the sender bounds what it has
outstanding so that the receiver always has room. A unit's registered valids and readies keep
their value in the first cycle of a reset, so ``mft_top`` gates those of its ports with the reset
input, and every port of the block is quiet for the whole reset.

.. list-table:: Units
   :header-rows: 1

   * - Unit
     - Job
   * - ``mft_intake``
     - Descriptor validation, split into 4 KiB units, host tag table, completion records
   * - ``mft_hazard``
     - Same-LBA ordering table, host commits in chain order, read epochs
   * - ``mft_xlate``
     - LOOKUP, UPDATE, CAS and clean walk, optional write-back cache, 48 misses, write-hold buffer
   * - ``mft_place``
     - Four streams, group buffers, sequence numbers and the S_low ring, OOB and CRC, summaries,
       hot/cold classifier, FLUSH
   * - ``mft_blkmgr``
     - Superblock table, free pool and reserve, valid and erase counts, selection trees,
       bad-block and spare tables
   * - ``mft_gc``
     - Victim processing, summary read and OOB fallback, relocation, pacing
   * - ``mft_wear``
     - Static wear leveling, error-bucket refresh, read-disturb counters
   * - ``mft_journal``
     - Delta log, forced pages, checkpoint rounds, anchor records
   * - ``mft_rebuild``
     - FORMAT and power-loss rebuild
   * - ``mft_sched``
     - Per-die queues, class priority with aging, channel issue, op tags, completion routing
   * - ``mft_errh``
     - Program-fail re-placement, erase-fail retirement, error reporting
   * - ``mft_regs``
     - AXI4-Lite registers, block state, counters, error log, interrupt
   * - ``mft_axi``
     - AXI4 manager: client arbitration, IDs, outstanding limits, response routing

Common modules sit in ``rtl/common``. Every RAM above 4,096 bits is one of the two RAM wrappers.

.. list-table::
   :header-rows: 1

   * - Module
     - Behaviour
   * - ``mft_fifo``
     - Register FIFO of at most 4,096 bits. Flags are registered, so ``o_ready`` and ``o_valid``
       depend on no input of the far side, and a full FIFO takes no push in the cycle it pops.
       The flags are cleared by the first reset edge, so they keep their old value in the first
       cycle of a reset and are low from the second reset cycle to the first cycle after reset.
       A unit that drives a port of the block from them gates it with the reset input. Full rate
       needs a depth of two or more.
   * - ``mft_fifo_ram``
     - The same ports with storage in ``mft_ram_1r1w`` and a two-entry output stage, so
       ``o_data`` comes from a register. An entry reaches ``o_valid`` three cycles after its
       push, and ``o_count`` includes the output stage. Full rate needs a depth of four or more.
       Above 4,096 bits with a power-of-two depth of 512 or more, the storage is
       ``mft_ram_queue_sp`` instead, with the same timing at every port.
   * - ``mft_ram_queue_sp``
     - Storage of ``mft_fifo_ram`` on one ``mft_ram_sp`` of half the depth and twice the width.
       Entries are written and read in address order, two to a word. The newest entries wait in
       an eight-entry register tail until their pair is complete and no read needs the port,
       and a read of an entry still in the tail is served from there. A read of the second
       entry of a word just read from the RAM uses the held read data, so reads need the port
       at most once every two entries and full rate is kept in both directions.
   * - ``mft_ram_sp``
     - One-port RAM without write mask. Read data arrives in the next cycle and holds through
       write and idle cycles. Contents are never reset.
   * - ``mft_ram_1r1w``
     - One read and one write port without write mask. Read data arrives in the next cycle. A
       read of the address written in the same cycle returns the old data. Contents are never
       reset.
   * - ``mft_rr_arb``
     - Round-robin arbiter with a grant combinational from the requests. The search starts after
       the last accepted grant, and ``i_advance`` without a grant changes nothing.
   * - ``mft_crc32c``
     - CRC-32C over ``BYTES`` bytes, byte 0 in bits 7:0, as an XOR network. A caller registers
       the result where timing needs it.

When the define ``MFT_ASAP7_MACROS`` is set, as synthesis sets it, a wrapper of more than 4,096
bits is built from the ASAP7 platform macros instead of its array (``mft_ram_sp_asap7`` and
``mft_ram_1r1w_asap7``). The one-port RAM takes ``fakeram7`` macros and the 1R1W RAM
``fakeregfile`` macros with the write mask tied high, of the shape that gives the least total
area with a 2 um placement halo counted around every macro, tiled in width and depth by ``mft_ram_tiles_asap7``, which both wrappers share. Only the
addressed row of tiles is enabled, and the row of a read is registered to select its data. The
one-port path keeps the last read data in a register, because the macro's output is not defined
after a write or an idle cycle. The 1R1W path relies on the register file macro holding its read
data while ``ren_in`` is low, which its library does not state. A 1R1W RAM of 32 bits or less
and 128 entries or more is folded into 64-bit rows of two, four or eight entries, and a write
sets only its own entry through the macro's write mask, so a narrow table takes a fraction of
the register files and keeps both ports. The tests ``common_ram_macros`` and
``common_fifo_macros`` run the RAM and FIFO cases through this path on models of the macros in
``dv/models``.

Channels between units
======================

.. list-table::
   :header-rows: 1

   * - Channel
     - From, to
     - Payload
     - Handshake and rule
   * - unit
     - intake, hazard
     - ``host_unit_t``
     - valid/ready. One unit per cycle in acceptance order.
   * - flush, flush done
     - intake, place / place, intake
     - tag
     - valid/ready both ways
   * - ack
     - place, intake
     - ``unit_done_t``
     - valid/ready. One per non-FUA write unit, when the unit is in a group.
   * - hazard done
     - hazard, intake
     - ``unit_done_t``
     - valid/ready. A committed FUA write or deallocate unit (status OK), or a read unit
       resolved without NAND (DEALLOCATED for UNMAPPED, MEDIA_ERROR for POISON).
   * - read job
     - hazard, sched
     - ``sched_job_t``
     - valid/ready, scheduler client ``SC_HOST``, class host read, ``ctx`` is a ``read_ctx_t``
   * - read done
     - sched, intake
     - ``sched_done_t``
     - valid/ready. Intake checks status, OOB CRC and OOB LBA.
   * - read retire
     - intake, hazard
     - read epoch bit
     - valid only. One per read unit that went to NAND, when its done is taken.
   * - translation request
     - client, xlate
     - ``xlate_req_t``
     - valid/ready, one port per ``xlate_client_e``
   * - translation response
     - xlate, client
     - ``xlate_rsp_t``
     - valid only. A client keeps no more requests outstanding than it has room for responses.
       An UPDATE or CAS responds in the cycle its result record is taken.
   * - translation result
     - xlate, blkmgr and journal
     - ``xlate_result_t``
     - valid/ready, taken once by each receiver, in application order, one record per
       applied change (a failed CAS has none). ``seq_low`` is the low 24 bits of an UPDATE's
       ``expected`` field, 0 for other requests. ``walk`` is set on the walk record of a
       LOOKUP of ``XC_REBUILD`` and on no other record.
   * - place unit
     - hazard, place
     - ``place_unit_t``
     - valid/ready. A write or deallocate whose earlier same-LBA unit already has a sequence
       number.
   * - sequence report
     - place, hazard
     - ``seq_report_t``
     - valid/ready. One per host slot when its group is sealed and one per deallocate when it
       is accepted, with the S_low holder it counts against.
   * - program report
     - place, hazard
     - ``prog_report_t``
     - valid/ready. One per host slot after its group's program succeeded.
   * - waiting units
     - hazard, place
     - level
     - Set while a write or deallocate waits for an earlier same-LBA unit's sequence number.
       Placement then seals its idle partial host groups after 1,024 cycles.
   * - holder release
     - hazard, place
     - ``holder_t``
     - valid/ready. One per committed host unit, naming its S_low holder.
   * - superblock allocate
     - place, blkmgr
     - stream and re-placement mark / ``sb_t``
     - valid/ready request and response. A host stream is answered only while the free count
       is above ``RESERVE``, unless the request is marked as one for re-placed units of a
       failed program. Placement keeps the last free superblock for the metadata stream
       unless that stream has room.
   * - superblock events
     - place, blkmgr and journal
     - open or close, superblock, stream, stamp
     - valid/ready, taken once by each receiver
   * - journal events
     - blkmgr, journal
     - ``jevent_t``
     - valid/ready. One per erase (new count), park and retirement of a superblock, and later
       per grown bad block.
   * - block list
     - place, blkmgr
     - (superblock, die) / ``die_blocks_t``
     - valid/ready request, response valid only, in request order
   * - superblock info
     - place, blkmgr
     - PPA / ``sb_info_t``
     - valid/ready request, response valid only, in request order
   * - superblock naming
     - place, journal / journal, place
     - ``sb_t``
     - valid/ready both ways. Place asks when a superblock of any stream is opened, and sends no
       group of it to sched before the journal answers: for a host or relocation superblock once
       a durable page names it, for a metadata superblock once an anchor record lists it.
       Answered in request order.
   * - free push
     - rebuild and errh, blkmgr
     - ``sb_t``
     - valid/ready. A superblock erased by FORMAT, or retired by the collector and cleared of its
       failed blocks by the error handler, enters the free pool. FORMAT goes first.
   * - victim request, victim response
     - gc, blkmgr / blkmgr, gc
     - ``victim_req_t`` / ``victim_rsp_t``
     - valid/ready request, valid-only response, one outstanding. A claimed victim leaves both
       selection trees.
   * - superblock command
     - gc, blkmgr / blkmgr, gc
     - ``sb_cmd_t`` / ``sb_cmd_rsp_t``
     - valid/ready command, valid-only response, one outstanding. Erased superblocks enter the
       free pool here.
   * - collector block list
     - gc, blkmgr
     - (superblock, die) / ``die_blocks_t``
     - as the block list of place, for claimed victims only
   * - relocation slots, stream done
     - gc, place / place, gc
     - ``stream_slot_t`` / ``stream_done_t``
     - valid/ready both ways. Stream relocation, ``aux`` the victim PPA. A copy comes back once
       its program succeeded.
   * - relocation seal
     - gc, place
     - pulse
     - Seals the open relocation group (``i_seal_req`` of the relocation stream)
   * - handle allocate
     - block port, gc
     - ``handle_t``
     - valid/ready, the collector's private pool, ready only while running
   * - read epoch
     - gc, hazard
     - flip pulse / drained level
     - The collector flips only while the old epoch is drained.
   * - metadata slots, stream done
     - journal, place / place, journal
     - ``stream_slot_t`` / ``stream_done_t``
     - valid/ready both ways. Stream metadata, kind journal, checkpoint or anchor, on a port of
       placement apart from the relocation slots. One metadata group in flight at a time.
   * - metadata seal
     - journal, place
     - pulse
     - Seals the open metadata group (``i_seal_req`` of the metadata stream)
   * - forced pages
     - place, journal
     - ``seq_t``
     - valid/ready, ready once every page with a deallocate or POISON record taken before the
       request is durable
   * - generation start, hold end
     - rebuild, journal
     - ``jgen_t`` / none
     - valid/ready. The start is taken only before the first record. The hold end is answered
       once the page holding the last record before it is durable.
   * - format anchor
     - rebuild, journal / journal, rebuild
     - pulse / pulse
     - Start of the first anchor record once FORMAT's erases and repairs have ended. FORMAT ends
       at the anchor's generation done pulse of that record, or fails at its failure pulse.
   * - journal barrier
     - gc, journal / journal, gc
     - none
     - valid/ready both ways, answered in order once the page holding the last record appended
       before the request is durable
   * - durable S_low
     - journal, gc
     - ``seq_t``
     - S_low of the last durable journal page, the held S_low during a rebuild hold
   * - host pacing
     - place, gc / gc, place
     - pulse / level
     - One pulse per host write taken by placement. While the hold is high placement takes no
       host write (deallocates still go).
   * - maintenance victims
     - wear, gc
     - ``maint_req_t``
     - valid/ready, one refresh or wear victim at a time
   * - read taps
     - sched, wear
     - ``wear_tap_t``
     - valid only, every completion taken on the host and collector done ports
   * - refresh mark
     - wear, blkmgr
     - ``sb_t``
     - valid/ready. Sets the refresh flag of the superblock.
   * - refresh candidates
     - blkmgr, wear
     - ``sb_t``
     - valid only, a superblock that entered the victim set with its refresh flag set
   * - wear root, highest erase count
     - blkmgr, wear
     - valid, ``sb_t``, erase count / erase count
     - levels
   * - program failure
     - place, errh
     - ``prog_fail_t``
     - valid/ready. One per failed group, sent when its completion is taken.
   * - grown bad
     - errh, blkmgr
     - ``grown_bad_t``
     - valid/ready. Planes of one die that placement no longer programs in that superblock.
   * - spare query, spare claim
     - errh, blkmgr
     - plane / found, slot; plane, slot, ``sb_t``
     - valid/ready query with a valid-only answer two cycles after it is taken, valid/ready claim
   * - remap write
     - errh, blkmgr
     - ``remap_wr_t``
     - valid/ready. One block remap entry, written in DRAM before any later list load.
   * - erase failures, retirements
     - sched and gc, errh
     - ``sched_done_t`` / ``sb_t``
     - valid only, copies of the collector's completions and of its ``SBC_RETIRE`` commands as
       they are taken
   * - erase reports
     - rebuild, journal; errh
     - ``erase_report_t``
     - valid/ready, one channel each. Failed erases of FORMAT and truncation, then the
       retirement of their superblock, which the error handler returns to the free pool.
   * - repair busy
     - errh, rebuild
     - 1
     - level, FORMAT ends only while it is low
   * - recount
     - rebuild, blkmgr
     - start / wanted, done
     - valid/ready start, levels and pulses back. The walk itself runs on translation client
       ``XC_REBUILD``.
   * - job
     - client, sched
     - ``sched_job_t``
     - valid/ready, one port per ``sched_client_e``
   * - done
     - sched, client
     - ``sched_done_t``
     - valid/ready, one port per ``sched_client_e``. ``ctx`` and the job's PPA are returned as
       given.
   * - group stream
     - sched, place / place, sched
     - ``group_t`` / ``slot_op_t``
     - valid/ready. Sched names a sealed group when it issues its program, place streams its
       slot operations with ``last`` on the final one.
   * - memory read and write
     - client, axi
     - ``mem_rd_req_t``, ``mem_wr_req_t``
     - valid/ready, one port pair per ``mem_client_e``. Responses ``mem_rd_rsp_t`` and
       ``mem_wr_rsp_t`` are valid only, with the client's tag.
   * - configuration
     - regs, all
     - ``mft_cfg_t``
     - static while the block runs, except policies
   * - events
     - units, regs
     - ``mft_events_t``
     - one pulse per event, each bit driven by exactly one unit
   * - log
     - units, regs
     - ``log_entry_t``
     - valid/ready, one port per ``log_source_e``

Ownership of shared state
=========================

Each piece of state has one owner, and others reach it only through the channels above.

.. list-table::
   :header-rows: 1

   * - State
     - Owner
   * - Host tag table, per-command unit counts
     - intake
   * - Per-LBA chains, read epoch counters
     - hazard
   * - Mapping table, cache, miss entries, write-hold buffer
     - xlate
   * - Open superblocks, cursors, group buffers, sequence counter, S_low ring, failed groups
       waiting for re-placement
     - place
   * - Superblock table with its refresh flags, free pool, valid and erase counts, selection
       trees, block lists and their grown bad bits, reverse spare table, spare map, recount
       shadow counts
     - blkmgr
   * - Erase-failure and retirement queue, spare repair in progress
     - errh
   * - Victim contexts, relocation handle pool, pacing counter
     - gc
   * - Refresh candidate queue, read-counter cache and write-back slots
     - wear
   * - Descriptor RAM, die queues, op tags
     - sched
   * - AXI outstanding slots
     - axi
   * - Journal pages, scan set, metadata group in flight
     - journal
   * - Registers, counters, error log
     - regs

Units
=====

.. include:: arch/intake.rst
.. include:: arch/hazard.rst
.. include:: arch/xlate.rst
.. include:: arch/axi.rst
.. include:: arch/place.rst
.. include:: arch/blkmgr.rst
.. include:: arch/gc.rst
.. include:: arch/sched.rst
.. include:: arch/regs.rst
.. include:: arch/journal.rst
.. include:: arch/journal_ckpt.rst
.. include:: arch/rebuild.rst
.. include:: arch/wear.rst
.. include:: arch/errh.rst
.. include:: arch/later.rst
