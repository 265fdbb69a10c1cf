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
  page order or without an erase, models read, program and erase times, returns OOB on reads,
  injects seeded failures (program fail with a plane mask, erase fail, uncorrectable, corrected
  buckets, OOB corruption), and tears the operation in progress at a power cut;
* a host driver with completion backpressure, a handle allocator and a release checker (no
  handle released twice, before its program, or never);
* a register driver on AXI4-Lite;
* the reference model, which tracks per LBA the acknowledged writes and deallocates in acceptance
  order and decides what every read may return.

The invariants are checked all the time: every LBA reads its last acknowledged write or reads as
deallocated, each superblock's valid count (read through ``SB_SELECT`` and ``SB_VALID`` at quiet
points) equals the number of LBAs whose newest data the channel ports placed in it, and no ERASE
names a superblock holding such data.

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
       reports, handle release, FLUSH, summary staging, valid counts and the readout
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
   * - DR-02
     - A slow die holds reads of a victim while its last valid slot is removed by UPDATE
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
   * - DR-13
     - Selection tree unit test against a reference ranking over time
   * - DR-14
     - 80/20 write-amplification comparison between the default build and the build without the
       split
   * - SR-1
     - Power cut during rebuild and again just after it
   * - SR-2
     - Power cut after the first relocation groups of a new relocation superblock
   * - SR-4
     - An uncorrectable page below flushed data in an open superblock, power cut
   * - SR-5
     - Torn metadata group, rebuild, and a second power cut
   * - Targets
     - Write amplification within 3% of the reference model, 200 power cuts at seeded cycles,
       placement wait under 50,000 cycles
   * - Corner cases
     - Host overwrite of an LBA being relocated, grown bad block in the relocation destination at
       the reserve, power cut during a checkpoint

Cover points
============

Coverage joins CI once every unit runs at the top level. These cover points must then be hit:
a bucket overflow into the overflow table, a miss attach to a held beat, a cache eviction of a
dirty line, an SLVERR on a beat with several waiting requests, a FLUSH with an empty ring, a
PAD_IDLE seal, a superblock change in each host stream, the host stream stopped at the reserve,
an aged head promoted in the die scheduler, every completion status, a dropped completion of each
kind, a read retire of each epoch, and a locked register write answered SLVERR.
