=========
Test plan
=========

Verification has three layers. Unit testbenches check the hardest units and the common modules
against independent models. The top-level harness drives ``mft_top`` through its ports only and
predicts every completion with a transaction-level reference model written from the Interface
specification. Proofs and protocol models cover orderings that simulation reaches rarely. Every
test runs on fixed seeds under ``make test``, with assertions on, random backpressure, a cycle
watchdog and the random initial state of the simulator (``+verilator+rand+reset+2``).

Top-level harness
=================

The harness (``dv/top/harness``) is C++ on Verilator. Its models are:

* a DDR model with a 150-cycle read latency, out-of-order responses across IDs, random ready
  backpressure, SLVERR injection on chosen addresses, stale responses of an older epoch, and a
  backdoor for checks;
* a sequencer and NAND model per channel that stores a token per slot, rejects a program out of
  page order or without an erase, refuses every operation on a factory bad block, models read,
  program and erase times, returns OOB on reads, keeps the data that a relocation read puts in
  one of the block's own handles, injects seeded failures (program fail with a plane mask, erase
  fail, uncorrectable, corrected buckets, OOB corruption), tears the operation in progress at a
  power cut, and can hold the start or the completion of chosen jobs to steer a case;
* a host driver with completion backpressure, a handle allocator and a release checker (no
  handle released twice, before its program, or never);
* a register driver on AXI4-Lite;
* the reference model, which tracks per LBA the acknowledged writes and deallocates in acceptance
  order and decides what every read may return, and follows each relocated copy whose source
  still held the LBA's data;
* a transaction-level FTL with the block's geometry, block remap, streams, hot/cold rule, groups,
  summary wordlines, pads, free pool, ``GC_START``, ``RESERVE`` and victim policy, fed with every
  accepted unit, which gives the reference write amplification of the trace.

Before FORMAT the harness writes the block remap. The garbage collection tests mark ten factory
bad blocks on five planes (2 spares a plane): most are replaced by spares, one spare is bad
itself, and two planes run out of spares, so each is absent from one superblock (11 and 13).

Three invariants are checked. Every read returns the data of the last write accepted before it,
or DEALLOCATED. At quiet points, once ``STATUS`` bit 6 (recount) is clear, each superblock's
valid count (``SB_SELECT`` and ``SB_VALID``) equals the number of LBAs whose newest data the
channel ports placed in it, directly or by a relocated copy. At every ERASE, the erased block
must not hold the newest programmed version of any LBA, which is mapped now or will be once
earlier versions commit. Older versions are not checked at an ERASE, because a commit is not
seen at the ports.

.. list-table:: Top-level tests, each run on the four shipped builds (``top_default``,
   ``top_nocache``, ``top_nohotcold``, ``top_nord``)
   :header-rows: 1

   * - Test
     - What it does
   * - registers
     - Reset values, access rights, locked registers, a write on the first cycle after reset
   * - basic
     - Directed writes, reads, deallocates, FLUSH and FUA at queue depth one and in overlapping
       ranges, including a read and FLUSH right after FORMAT and after a superblock change
   * - errors
     - Unknown opcode, zero count, out-of-range LBA and tag in use, each completing with its error
       and changing nothing
   * - poison
     - SLVERR on mapping reads poisons exactly the waiting LBAs until rewrite or deallocate, and
       uncorrectable reads and bad OOB give media errors with error log entries
   * - random
     - Random mixes of all commands with hot-LBA rewrite bursts and host backpressure
   * - drops
     - Completions with unknown, retired and other-epoch tags, counted and dropped
   * - reset
     - Reset in mid-traffic, stale completions and AXI responses after it, every port used in the
       first cycle after reset, a new epoch, FORMAT and traffic again
   * - xlate_rate
     - Read translation rate with no cache hits and the 150-cycle DRAM model

Garbage collection tests
------------------------

These cases run on their own simulator runs (``<NAME>_REUSE``), so each is reported apart. All
use 2 channels of 2 dies. The small drive has 12 pages per block and 16 or 24 superblocks of 576
slots, with the NAND times of the other top-level tests. The write amplification drive has 24
pages per block, 128 superblocks of 1,344 slots, ``MAX_LBA`` set to the data slots of
superblocks 1 and up divided by 1.07, ``GC_START`` 4, ``RESERVE`` 2, ``PAD_IDLE`` above the run
length, and NAND times of 10 (read), 200 (program) and 200 (erase) cycles. A smaller drive does
not work at 7% over-provisioning: the pad that seals the relocation group at the end of every
victim, and the current and next superblocks of three streams, take more than the spare. The
placement wait drive has 48 superblocks of 576 slots at 25% over-provisioning, ``GC_START`` 6,
``RESERVE`` 3 and the usual NAND times.

Write amplification is counted from the end of the fill (after a FLUSH and the collector's pause)
to the end of the overwrites (after a FLUSH), in the block from ``HOST_SLOTS``, ``RELOC_SLOTS``
and ``PAD_SLOTS`` and in the transaction-level FTL from the same units.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - What it does
   * - ``top_default_gc``, ``top_nocache_gc``, ``top_nohotcold_gc``, ``top_nord_gc``
     - ``gc_fill``
     - Fill of 6,144 LBAs on 24 superblocks, then three passes of mixed traffic (writes, reads,
       deallocates, FUA and FLUSH) with backpressure and corrected reads, each pass ending with
       the quiet-point checks, then a read of every LBA
   * - ``top_default_wa``
     - ``wa_uniform``
     - Fill, then ``MAX_LBA`` uniform random 4 KiB writes at queue depth 32, greedy policy. Fails
       when the block's write amplification is more than 3% from the reference model's.
   * - ``top_nohotcold_skew``, ``top_default_skew``
     - ``wa_skew``
     - The same with 80% of the writes on 20% of the LBAs, cost-benefit policy and a hot window
       of twice ``MAX_LBA``. The default build's run reads the figure of the build without the
       split, which runs first, and fails unless its own is lower.
   * - ``top_default_wait``
     - ``place_wait``
     - Fill, then ``MAX_LBA`` uniform random writes at queue depth 32 with ``WL_SPREAD`` 2, so
       that wear victims run once the wear unit exists. The wait of a write is from the cycle its
       descriptor is accepted to the cycle its final record is taken, over the writes completed
       after the first ERASE that follows the fill. Fails above 50,000 cycles.
   * - ``top_default_corner``
     - ``gc_overwrite``
     - On the 16-superblock drive with the collector busy, a FUA overwrite of an LBA while the
       collector holds its slot: with the victim's summary read held (before the LOOKUP), with
       the relocation read held (between read and program), and with the relocation program's
       completion held (between program and CAS). A hold lasts at most 40,000 cycles, because
       pacing may hold host writes meanwhile, and each step is tried on up to six slots until
       the overwrite completes inside the hold. The first two steps fail the case when no try
       gets inside. The last is only reported, because the held program keeps its die's program
       slot and the host write often waits for it. Each LBA must read its new data.
   * - ``top_default_corner``
     - ``gc_dealloc``
     - A write followed at once by a deallocate and a read of its LBA, 200 times while relocation
       paces host writes, then deallocates of every live LBA of a victim whose summary read is
       held. The emptied victim must be erased, and its LBAs read as deallocated.
   * - ``top_default_corner``
     - ``gc_slow_die``
     - DR-02: a closed superblock is reduced to one live LBA, three host reads of it are held on
       its die, a FUA overwrite empties the superblock and ``GC_START`` is raised. No ERASE of the
       block may be issued while the reads are held, and the reads must return the old data.
   * - ``top_default_grown_bad``
     - ``gc_grown_bad``
     - Relocation reads are held until host writes take the free pool down to ``RESERVE``, then
       one plane of the next relocation program fails. The error handler must re-place the slots and retire the block, the
       failure must be logged, and every LBA must read back.

Unit tests
==========

.. list-table::
   :header-rows: 1

   * - Test
     - Unit and model
   * - ``common_fifo``, ``common_ram``, ``common_rr_arb``, ``common_crc32c``
     - Common modules against a queue model, an array model, a reference arbiter and a separate
       C++ CRC-32C
   * - ``intake``
     - Validation order, splitting, completion records and the running gate
   * - ``hazard``
     - Same-LBA mixes with random program-report order, hot-LBA rewrite bursts, a full bucket that
       stalls and resumes, and full-size occupancy
   * - ``xlate``, ``xlate_nocache``
     - Miss merging, held-beat reads after writes, eviction and write-back, SLVERR and other
       errors, back-to-back requests to one beat, reset, and the translation and commit rates
   * - ``place``
     - Placement and block manager: stripe and page order, sequence numbers, OOB and CRC, acks,
       reports, handle release, FLUSH, summary staging, valid counts, the readout, and host
       writes held by the pacing input
   * - ``blkmgr``
     - Block manager with its selection trees against a remap and superblock model: block lists
       with spares, absent planes, out-of-range entries and SLVERR beats on both ports, claims of
       every kind, every command in legal and illegal states, the reserve, two recount walks with
       interleaved changes, and requests from the first cycle after reset
   * - ``gc``
     - Collector against models of the block manager, translation engine, scheduler with NAND
       contents, staging DRAM, relocation stream, epochs and barriers: a host, a relocation and a
       cold victim and a maintenance victim beside them, summary, staging and relocation read
       faults, host overwrites during the checks, a victim that parks after the recount, a failed
       erase, the erase conditions in order, every live LBA's final mapping and the pacing hold
   * - ``sched``
     - Class priority, aging, per-die limits, tag checks, backpressure and reset in mid-traffic
   * - ``regs``
     - Register map, locks, counters, error log and interrupt
   * - ``rebuild``
     - FORMAT against a model of the block remap: table initialisation, erase order, absent
       planes, spares and their reverse spare table writes, a superblock with no block, free
       pool, erase failures, remap read and table write errors, the wait for the block manager's
       clearing sweep, and the erase rate at full width. The recount walk: LBA order, every LBA
       once, the 64-LBA window with answers held back, the start handshake and reset in a walk.
   * - ``rebuild_power``
     - Rebuild steps 4 to 6 with the translation engine, against a model of the NAND image, the
       journal pages, the page index and the table: journal pages across the index wrap with
       deltas, deallocates and other records, a scan set with a relocation superblock, spares,
       absent planes, pads, summaries, unreadable and CRC-failed slots, out-of-range LBAs, DRAM
       garbage in the scan array, out-of-order completions and responses with backpressure,
       resets during replay and during the scan, UPDATEs held until the journal takes the new
       generation, a second rebuild over the rebuilt table, a slot beyond the array, a page
       without the magic, an uncorrectable page read, an SLVERR on a scan array read, and an empty
       scan set with a single journal page
   * - ``rebuild_states``
     - Superblock states against a model table: snapshot entries of every state, open, close,
       erase and parked records among others, absent planes and superblocks without a plane, the
       restore of every superblock in order with backpressure, and a reset between runs
   * - ``blkmgr_select``, ``blkmgr_select_odd``, ``blkmgr_select_full``
     - Selection trees at 64, 45 and 1,024 leaves against a model that ranks every leaf by brute
       force: random membership with many equal keys, bursts on one leaf and on siblings, removal
       of the root, an empty set, policy and sequence-head changes checked at the rescoring bound,
       the DR-13 case, the clearing after reset and reset in mid-traffic

Proofs and models
=================

``make formal`` runs SymbiYosys on the hazard table (per-LBA commit order equals arrival order, no
read passes an earlier write) and on the translation engine (a CAS writes only if the entry held
the expected value, updates of one entry keep arrival order, one write per beat in flight, no
read of a beat being written). Each job states its depth. ``make model`` runs the two Murphi
models described in Protocol models.

Tests still to write
====================

The tests below wait for units that are not built yet. Each names the case it must show.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - DR-01
     - Long write run with garbage collection and checkpoint rounds, power cut and rebuild, with an
       assertion that no superblock of the anchor chain is erased
   * - DR-03
     - Power cut between a victim's erase and the next journal program, with deallocates
       emptying the victim
   * - DR-04
     - Checkpoint under writes with the cache built in, power cut after truncation
   * - DR-05
     - Power cuts at random cycles around FLUSH completion under random writes
   * - DR-06, SR-3
     - Program failure of a group covered by an outstanding FLUSH, and of a superseded write, then
       a power cut before the re-placed program
   * - DR-07
     - Metadata program failure, power cut and rebuild
   * - DR-10
     - One die held slow so that many host superblocks fill above S_low, then a power cut
   * - DR-12
     - Placement-wait measurement with a wear-leveling victim forced in steady state
   * - DR-14
     - 80/20 write-amplification comparison between the default build and the build without the
       split
   * - DR-13
     - Selection tree unit test against a reference ranking over time
   * - SR-1
     - Power cut during rebuild and again just after it
   * - SR-2
     - Power cut after the first relocation groups of a new relocation superblock
   * - SR-4
     - An uncorrectable page below flushed data in an open superblock, power cut
   * - SR-5
     - Torn metadata group, rebuild, and a second power cut
   * - Targets
     - 200 power cuts at seeded cycles
   * - Corner cases
     - Power cut during a checkpoint

Cover points
============

Coverage joins CI once every unit runs at the top level. These cover points must then be hit:
a bucket overflow into the overflow table, a miss attach to a held beat, a cache eviction of a
dirty line, an SLVERR on a beat with several waiting requests, a FLUSH with an empty ring, a
PAD_IDLE seal, a superblock change in each host stream, the host stream stopped at the reserve,
an aged head promoted in the die scheduler, every completion status, a dropped completion of each
kind, a read retire of each epoch, and a locked register write answered SLVERR.
