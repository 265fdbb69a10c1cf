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

* a DDR model with a 150-cycle read latency, out-of-order responses across IDs, writes and reads
  of one beat in acceptance order whatever their IDs and epochs, random ready backpressure,
  SLVERR injection on chosen addresses, stale responses of an older epoch, loss of its contents
  and of every transaction in flight at a power cut, and a backdoor for checks. Set per case, it
  answers writes after 1 to 600 cycles, lands a write only when it is answered, and holds each
  ready low for 1,250 to 2,500 cycles at random;
* a sequencer and NAND model per channel that stores a token per slot, rejects a program out of
  page order or without an erase, refuses every operation on a factory bad block, models read,
  program and erase times, returns OOB on reads, keeps the data that a relocation read puts in
  one of the block's own handles, injects seeded failures (program fail with a plane mask, erase
  fail, uncorrectable, corrected buckets, OOB corruption), tears the operation in progress at a
  power cut, slows the programs of a chosen die, and can hold the start or the completion of
  chosen jobs to steer a case. Within one epoch a read can pass the programs and erases queued
  for its die. After a reset of the block alone every job of the old epoch on a die starts and
  ends before any job of the new one, also while a case holds it, and a program job whose last
  operation was not taken is dropped unprogrammed. Set per case, it reads the sources of a program
  when the job is taken rather than when it starts;
* a host driver with completion backpressure, a handle allocator and a release checker (no
  handle released twice, before its program, or never);
* a register driver on AXI4-Lite;
* the reference model, which tracks per LBA the acknowledged writes and deallocates in acceptance
  order and decides what every read may return, and follows each relocated copy whose source
  still held the LBA's data;
* a transaction-level FTL with the block's geometry, block remap, streams, hot/cold rule, groups,
  summary wordlines, pads, free pool, ``GC_START``, ``RESERVE``, victim policy and the smallest
  gain of a victim above and at ``RESERVE``, fed with every accepted unit, which gives the reference
  write amplification of the trace.

Before FORMAT the harness writes the block remap, with a row for each spare block at its own
block number that holds the block, or ``0xFFFF`` where the factory marked that spare bad. The
Before FORMAT the harness writes the block remap and sets ``CKPT_INTERVAL`` to 2, so that
checkpoint rounds complete and truncation frees metadata superblocks on the small drives. The
garbage collection tests mark ten factory bad blocks on five planes (2 spares a plane): most are
replaced by spares, one spare is bad itself, and two planes run out of spares, so each is absent
from one superblock (11 and 13).

Three invariants are checked. Every read returns the data of the last write accepted before it,
or DEALLOCATED. At quiet points, once ``STATUS`` bit 6 (recount) is clear, each superblock's
valid count (``SB_SELECT`` and ``SB_VALID``) equals the number of LBAs whose newest data the
channel ports placed in it, directly or by a relocated copy. At every ERASE, the erased block
must not hold the newest programmed version of any LBA, which is mapped now or will be once
earlier versions commit. Older versions are not checked at an ERASE, because a commit is not
seen at the ports.

.. list-table:: Top-level tests, each run on the four shipped builds (``top_default``,
   ``top_nocache``, ``top_nohotcold``, ``top_nord``), built with ``SCAN_ENTRIES`` 131,072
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
     - SLVERR on mapping reads poisons exactly the waiting LBAs until rewrite or deallocate, every
       read of a poisoned LBA is logged, and uncorrectable reads and bad OOB give media errors
       with error log entries
   * - random
     - Random mixes of all commands with hot-LBA rewrite bursts and host backpressure
   * - drops
     - Completions with unknown, retired and other-epoch tags, counted and dropped, and the log
       drained during the run: one stray entry for each injected completion and response, with
       an epoch, channel and source of its own
   * - reset
     - Reset in mid-traffic, stale completions and AXI responses after it, every port used in the
       first cycle after reset, a new epoch, FORMAT and traffic again
   * - xlate_rate
     - Read translation rate with no cache hits and the 150-cycle DRAM model

Garbage collection tests
------------------------

These cases run on their own simulator runs (``<NAME>_REUSE``), so each is reported apart. The
small drive has 2 channels of 2 dies, 12 pages per block and 16 or 28 superblocks of 576 slots,
with the NAND times of the other top-level tests in the corner cases and NAND times of 50 (read),
400 (program) and 300 (erase) cycles in the fill runs.

The write amplification drive has 2 channels of one die, 48 pages per block and 1,000
superblocks of 1,440 slots (30 groups), ``MAX_LBA`` set to the data slots of superblocks 1 and up
divided by 1.07, ``GC_START`` 4, ``RESERVE`` 2, ``PAD_IDLE`` above the run length, and NAND times
of 10 (read), 200 (program) and 200 (erase) cycles. Two things at this drive weigh on write
amplification more than at the full size, and both set its size. The fixed needs of the block
(``RESERVE``, the current and next superblocks of each stream, the metadata chain and parked
victims) are whole superblocks, so the drive keeps about as many superblocks as the full size. The
last relocation group of every victim is padded, so a victim frees a whole number of groups, and
a superblock needs about 30 groups or more. With 1,000 superblocks of 28 groups the reference
model settles near a write amplification of 16 instead of 10.6, and with 144 superblocks near 16
or near 32, as its history decides. The uniform run of ``make test`` uses 144 superblocks of the
same shape, because the fill of 1,000 takes longer than its time limit. The skew drive has 2
channels of 2 dies, 12 pages per block and 64 superblocks at 25% over-provisioning, ``GC_START``
6, ``RESERVE`` 3 and the NAND times of the write amplification drive. The placement wait drive
has 48 superblocks of 576 slots at 25% over-provisioning, ``GC_START`` 6, ``RESERVE`` 3 and the
usual NAND times.

Each of these runs fills the drive, then writes a warm-up of single-LBA overwrites and then the
measured window, at queue depth 32. The fill, the warm-up and the window each end with a FLUSH and
the collector's pause. Write amplification is counted over the window, in the block from
``HOST_SLOTS``, ``RELOC_SLOTS`` and ``PAD_SLOTS`` and in the transaction-level FTL from the same
units. To show that the window is in steady state, the transaction-level FTL then runs alone on
the continuation of the trace for four times the window, and the uniform run fails when its
figure there differs from the window's by more than 1.5%. The uniform run of ``make test``
measures the first window after the fill instead, without a warm-up and without this check. A
write that waits more than 500,000 cycles for its final record ends the run.

The journal's cost is printed as metadata slots per host slot. The metadata slots are every slot
of a program with the metadata stream in its OOB (journal, checkpoint and anchor pages and the
pads of their groups), and the host slots are the host data slots, both counted at the channel
ports over programs that completed clean or corrected. The overwrite runs print it over their
window and ``gc_fill`` over its mixed passes. The requirements give no limit for it, so no case
fails on its value.

The model-only cases run the transaction-level FTL alone on the trace, without the block, in a
few seconds. They fill the drive and then print the write amplification of every fortieth of a
pass. On the write amplification drive the figure settles within 0.15 of a pass after the fill.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - What it does
   * - ``top_default_gc``, ``top_nocache_gc``, ``top_nohotcold_gc``, ``top_nord_gc``
     - ``gc_fill``
     - Fill of 6,144 LBAs on 28 superblocks, then three passes of mixed traffic (writes, reads,
       deallocates, FUA and FLUSH) with backpressure and corrected reads, each pass ending with
       the quiet-point checks, then a read of every LBA
   * - ``top_default_flush_meta``
     - ``flush_meta``
     - Fill of 6,144 LBAs on 28 superblocks, then half of ``MAX_LBA`` of single-LBA random
       overwrites at queue depth 32, then as many again with a FLUSH after every four writes.
       Each phase ends with the quiet-point checks and prints the metadata slots per host slot,
       and a read of every LBA ends the case.
   * - ``top_default_wa``
     - ``wa_uniform``
     - Uniform random overwrites on 144 superblocks of the write amplification drive's shape,
       greedy policy, measured over the first 0.05 times ``MAX_LBA`` after the fill, where the
       collector starts. This window is not in steady state. Fails when the block's write
       amplification is more than 3% from the reference model's.
   * - ``top_default_wa_steady`` (``make wa``)
     - ``wa_uniform_steady``
     - The same on the 1,000 superblocks of the write amplification drive, with a warm-up of 0.2
       and a window of 0.1 times ``MAX_LBA``, in steady state, with the steady-state check. By
       the reference model's figure of 10.65 it programs about 5.6 million slots, several hours
       of simulation, so it runs outside ``make test``.
   * - ``top_default_wa_model``
     - ``wa_model``
     - The transaction-level FTL alone on the uniform trace of the write amplification drive, for
       1.7 passes after the fill. Fails when the FTL stops, or when its figure over the steady
       run's window (passes 0.2 to 0.3) differs from that over the next four windows by more
       than 1.5%.
   * - ``top_default_skew_model``
     - ``wa_model_skew``
     - The transaction-level FTL alone on the 80/20 trace of the skew drive, with and without the
       split, for two passes after the fill each. Fails unless the figure with the split is lower
       over passes 0.5 to 1, the window of ``wa_skew``.
   * - ``top_nohotcold_skew``, ``top_default_skew``
     - ``wa_skew``
     - 80% of the writes on 20% of the LBAs, a warm-up and a window of half ``MAX_LBA`` each,
       cost-benefit policy and a hot window of twice ``MAX_LBA``. The default build's run reads the
       figure of the build without the split, which runs first, and fails unless its own is lower.
   * - ``top_default_wait``
     - ``place_wait``
     - Uniform random overwrites, a warm-up of 0.2 and a window of 0.1 times ``MAX_LBA``, with
       ``WL_SPREAD`` 2, so that wear victims run in the window once the wear unit exists (DR-12).
       The wait of a write is from the cycle its descriptor is accepted to the cycle its final
       record is taken, over the writes of the window. Fails above 50,000 cycles, or when the
       collector erased nothing in the warm-up.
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

Error handling and wear tests
-----------------------------

These cases run on the default build unless the test name gives another, each test on its own
simulator run, on the small drive of 16 superblocks (40 for the truncation case). A NAND fault is
injected on a chosen job through the NAND model's hooks, or at random in ``err_random``, and every
expected error log entry is added to the reference model's list, which the quiet-point checks
compare with the log. A fault that the NAND model cannot tie to one job (an erase failure) holds
the start of every other erase until the chosen one completes, and an erase already in the array
on another die fails with it and is expected in the log too.

Power-loss tests
----------------

A power cut is a reset of the block at a chosen cycle together with the loss of everything
outside NAND. Each die's operation in progress is torn, and queued and completed but undelivered
jobs vanish with their completions. A torn program leaves its wordline erased, written, with
OOB that fails its CRC, or uncorrectable, all alike, page by page, or plane by plane within each
page, as the seed chooses. A torn erase leaves the block's old data, uncorrectable pages, or a mix.
Either block refuses every program until it is erased again, so a program into a torn block
fails the test. DRAM loses its contents, and every beat the block reads before writing it
returns noise, all ones, all zeros or a poison pattern, one of them per cut by seed. Host and
relocation buffers are lost too.

After the cut the harness follows the firmware sequence of Modes and reset in the Interface
specification: a new ``EPOCH`` and the geometry and window registers, the factory block remap
written again into DRAM, ``CKPT_INTERVAL``, then REBUILD, a wait for the ready state with
``rebuild done`` in ``STATUS`` and ``IRQ_STATUS``, and ENABLE. The failed state, or a rebuild
longer than 6,000,000 cycles, fails the test. So does a rebuild that reaches the ready state while
a journal program it started, holding mapping deltas or deallocates, is outstanding, because
ENABLE must wait until every record of rebuild is durable.

The power-loss reference keeps, for every LBA, the newest version that a completion made
durable and every version accepted after it. The final record of a FUA write makes its units
durable. A FLUSH makes durable every WRITE and DEALLOCATE unit whose final record was sent before
the FLUSH was accepted. A READ waits for every earlier write and deallocate of its LBA to commit,
so its final record makes durable the newest write of each unit's LBA accepted before it (a
write dropped after a program failure never commits and is passed over). A DEALLOCATE unit is
also durable once the journal page holding its deallocate record can be replayed, and not before,
since its final record only says that it committed. A page can be replayed when it and every page
below it, from the first page of its generation, are on NAND. The harness counts the deallocate
records of each LBA in the pages as they become replayable (below), and the k-th record since
ENABLE marks the k-th deallocate of that LBA accepted since ENABLE. A record more than the
deallocates accepted is an error. After each rebuild, every LBA is read and must return its
durable version, a later deallocate, or a later write whose data went to the channel ports in a
PROGRAM.
Data of another LBA or of no write is foreign, an older version is stale, and DEALLOCATED or
MEDIA_ERROR where neither is allowed is a loss. Each is an error. The version read back becomes
the durable baseline, since rebuild ends only when its own records are durable, and the
reference model takes it over for the checks of later traffic. At quiet points the valid count
of every superblock must equal the mapping entries that point into it (from the slots the sweep
read), a superblock with mapped slots must be open or closed, and the error log must be empty
except for the codes a case injects and the LOG_SCAN_SKIP entries of slots that torn programs left
unreadable.

Every test also checks the journal on NAND. The harness decodes each journal page written whole
on NAND, by a completed or by a torn program (header and records, from the bytes of the region
page it was programmed from), and takes its records once the page can be replayed. The first page
of each new rebuild generation must carry the number of the first page missing on NAND at the
cut, since rebuild indexes every page to the end of the chain (a block reset lets pages of the
old epoch land while rebuild reads, which widens this to the numbers missing at the cut and at
the start of rebuild). A torn program can leave that first page unreadable and land a later page
of the same generation, so the harness takes the start below the first page that lands, across
every page of the generation that a program carried. The harness keeps the newest replayable
checkpoint done and location records per segment. An ERASE of a metadata superblock fails the
test when that superblock holds a journal page at or above the smallest start page J of those
records, or the newest copy of a segment. Pages of an older
rebuild generation at or above the start of a newer one are dead and not counted. A segment
whose copy has not been seen makes this bound looser than the block's own, never tighter.

At every cut the harness also checks the scan set of the last replayable journal page, whose
header rebuild takes, after the torn programs of the cut have landed. Every host
superblock named by a superblock open record in that page or an earlier one, and not erased
since, that holds a host data slot with a trusted OOB from before the previous cut, or was sent
one since that cut, with a sequence number at or above the page's S_low must be one of its eight
places. Numbers that a cut left in no trusted slot are given again after the rebuild.
After each rebuild, every host data slot sent to the channel ports must carry a sequence number
above that of every host data slot with a good OOB on NAND at the cut. Every PROGRAM of any kind
must also carry a number that no slot with a trusted OOB on NAND still holds. The harness keeps
these numbers from FORMAT on, across cuts, and drops a number once its last slot is erased, torn
or made uncorrectable. Numbers left on NAND from before a FORMAT are dropped at the FORMAT,
because the counter starts at 1 again.

Every superblock opened needs a durable journal page that names it, so a case whose traffic has
run 300,000 cycles after FORMAT without any journal page reaching NAND fails at once. Each
directed case counts the rounds in which its cut landed in the phase it names (the hit
conditions below) and fails with a message that says so when fewer did than it asks for.

The power-loss cases run on a drive of 2 channels of 2 dies, 12 pages per block (6 for the
truncation cases), 20 superblocks (40), two factory bad blocks replaced by spares, ``MAX_LBA``
2,048 (1,024 for the 200 cuts), ``GC_START`` 6, ``RESERVE`` 3, ``CKPT_INTERVAL`` 2 and NAND times
of 50 (read), 600 (program) and 600 (erase) cycles. Each case is its own run of the build it
names.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - What it does
   * - ``top_default_err_program``
     - ``err_program_ack``
     - The first host program job fails on plane 1, its completion held until every write in it
       has its final record. Expects ``LOG_PROGRAM_FAIL`` with the PPA of the group's first slot,
       every LBA of the group programmed again outside it, its handles released only after that,
       at most one later group of the superblock and die on the failed plane, and every LBA read
       back.
   * - ``top_default_cut_grown_bad_sealed``
     - ``cut_grown_bad_sealed``
     - The same drive and fill as ``err_program_ack``, with the sixth host program job that uses
       plane 1 failing there, so that placement still holds groups sealed for that die and
       superblock. No PROGRAM may reach the failed block until an ERASE of it has been accepted,
       and the quiet-point checks and a read of every LBA follow.
   * - ``top_default_err_program``
     - ``err_program_flush``
     - DR-06 without the power cut. A group of acknowledged writes fails on two planes while a
       FLUSH that covers it is outstanding, and the FLUSH must not complete before the writes are
       programmed again. Then a write covered by a second FLUSH fails only once a later write of
       its LBA is in a program job, whose completion is held for 20,000 cycles. The FLUSH must
       not complete before the later write is programmed, and the LBA reads the later data.
   * - ``top_default_err_erase``
     - ``err_erase_gc``
     - The first collector ERASE after warm-up fails, with every other erase held until its
       completion. Expects ``LOG_ERASE_FAIL`` with the block's PPA, the remap entry in DRAM naming
       a free good spare of the plane (or ``0xFFFF`` without one), a program of that spare within
       1,500,000 cycles of overwrites, and the quiet-point checks. An erase that was already in
       the array on another die fails with it, and its log entry and remap entry are checked the
       same way.
   * - ``top_default_err_erase``
     - ``err_erase_format``
     - The same with the first ERASE of FORMAT. FORMAT must end ready, and a fill and overwrites
       must reach the spare.
   * - ``top_default_err_read``
     - ``err_read``
     - An uncorrectable read and a corrected read (bucket 3) in one READ command. Expects one
       MEDIA_ERROR unit record and final record, the ``0x01`` log entry with LBA and PPA, data for
       the other units, and the data again on a second read without the fault.
   * - ``top_default_refresh``
     - ``wear_refresh``
     - With the free pool far above ``GC_START``, a read of a closed superblock completes corrected
       with bucket 7 and a read of another with bucket 5 (``REFRESH_BUCKET`` 6). The first must be
       erased within 1,000,000 cycles with its live data relocated, the second must not be.
   * - ``top_default_wear``
     - ``wear_level``
     - ``WL_SPREAD`` 2. A superblock of data that is never rewritten must be collected within
       1,000,000 cycles once the erase rounds that the NAND model counts per superblock run more
       than ``WL_SPREAD`` ahead of it under overwrites of the other LBAs.
   * - ``top_default_err_summary``
     - ``err_program_summary``
     - The summary group of the first host superblock to close fails on its first plane. Expects
       ``LOG_PROGRAM_FAIL``, and once the superblock's other LBAs are overwritten, its collection
       with ``READ_OOB`` jobs on it and every LBA read back.
   * - ``top_default_err_meta``
     - ``err_program_meta``
     - ``CKPT_INTERVAL`` 2 and hot rewrites with FLUSH. The first metadata group holding journal
       pages fails on its first plane. Expects ``LOG_PROGRAM_FAIL`` and a later clean program of
       every journal page number of the failed group. A run in which no journal page reaches NAND
       within 300,000 cycles fails.
   * - ``top_default_err_truncation``
     - ``err_erase_truncation``
     - 6 pages, 40 superblocks, ``CKPT_INTERVAL`` 2 and hot rewrites with FLUSH. The first erase of a
       metadata superblock fails. Expects ``LOG_ERASE_FAIL``, the remap entry as in ``err_erase_gc``
       and a journal program afterwards.
   * - ``top_default_err_spares``
     - ``err_spares_out``
     - Collector erases on plane 2 of channel 0, die 1 fail three times. The first two failures
       must each name a free spare in the remap and the third ``0xFFFF``. The superblock that lost
       the plane must be programmed again, never on that plane.
   * - ``top_default_err_bad_spare``
     - ``err_bad_spare``
     - The same on plane 1 of channel 0, die 0, whose spare block 1,023 is factory bad and whose
       other spare replaced a factory bad block at FORMAT. The first failure must write ``0xFFFF``
       with no operation on the bad spare. Anchor block B is on this plane, so erases of
       superblock 0 are not failed.
   * - ``top_default_err_strays``
     - ``err_strays``
     - In a quiet state, an unknown completion, a retired tag, a completion on an unused channel,
       two completions of two channels in one cycle, and an unknown read and write response.
       Expects one entry each with the channel and tag or the ID taken from the ports. After a
       reset, strays of the current epoch in the idle state are counted and not logged.
   * - ``top_default_err_log``
     - ``err_log_overflow``
     - Forty uncorrectable host reads at queue depth one with ``IRQ_ENABLE`` bit 0 set. Expects
       ``LOG_COUNT`` 32 holding the first 32 entries in order, ``LOG_LOST`` 8, ``LOG_ENTRIES`` 40,
       ``o_irq`` high while the log holds an entry and low once it is popped empty, head registers
       of zero, and a new entry taken afterwards with ``LOG_LOST`` unchanged.
   * - ``top_default_read_disturb``, ``top_nord_read_disturb``
     - ``wear_read_disturb``
     - ``RD_LIMIT`` 200 with the free pool far above ``GC_START``. 200 reads of one LBA of a closed
       superblock and 100 of another. With the read counters the first must be erased within
       600,000 cycles with its data relocated and the second must not be. Without them neither
       may be erased, and ``RD_LIMIT`` reads 0.
   * - ``top_default_err_random``, ``top_nocache_err_random``, ``top_nohotcold_err_random``,
       ``top_nord_err_random``
     - ``err_random``
     - After a fill, three rounds of 1,000 mixed commands with seeded faults: program failure of
       any group (1%), erase failure of any erase (1%), corrected reads (5%, buckets 0 to 5, with
       ``REFRESH_BUCKET`` 5), and 0.6% of host reads and 5% of summary reads uncorrectable or,
       for host reads, with bad OOB. The factory bad blocks are those of the collection tests
       without the bad spare. Every failure's log entry is expected, and the quiet-point checks
       run after each round. Relocation and ``READ_OOB`` reads are not failed, because the
       reference model does not follow the poison of a failed relocation.
   * - ``top_default_weak_erase_no_spare``
     - ``weak_erase_no_spare``
     - 16 superblocks and ``GEO_SPARES`` 0. Random overwrites until the first erase outside
       superblock 0, after which every erase of that superblock's blocks fails, then 400,000 cycles
       more. No PROGRAM may reach its blocks after its first erase, ``SB_STATE`` must read retired
       (7) once the block is quiet, every failed erase needs a ``LOG_ERASE_FAIL`` entry naming its
       block, and the superblock exactly one entry of code 0x0E.
   * - ``top_default_weak_read_count``
     - ``weak_read_count``
     - 48 superblocks, ``MAX_LBA`` 18,000 written once, read time 20 cycles. 12,000 single-LBA reads
       at queue depth 64 of LBAs in blocks below 16 (32 beats of read counts), which must run above
       eight completions per 150 cycles, then two passes at queue depth one over one LBA in each
       beat of blocks 16 to 31, so that 64 misses pass through the 16 cache lines. Once the block is
       quiet, the DRAM count of every block below 16 must equal the host reads that completed on
       it, and no count may exceed them.
   * - ``top_default_weak_read_spare``
     - ``weak_read_spare``
     - Factory bad blocks in superblocks 6, 7 and 10, replaced by spares. After a fill of 8,192
       LBAs, ``RD_LIMIT`` 200 and 200 reads of an LBA on the spare of the first closed one. That
       superblock must be erased within 600,000 cycles.
   * - ``top_default_power``, ``top_nocache_power``, ``top_nohotcold_power``, ``top_nord_power``,
       each with its parts ``_2``, ``_3`` and ``_4``
     - ``power_cuts``
     - 200 power cuts a build, run as four parts of 50 cuts with seeds 1 to 4 (part one has no
       suffix), each from its own FORMAT. A cut lands at a seeded random cycle 200 to 15,000
       cycles into mixed traffic (writes with 15% FUA, deallocates, reads, FLUSH) with the
       collector and checkpoints running, and with completion, DRAM and channel backpressure.
       One traffic cut in eight is aimed at an erase and another one in eight at a program. Such
       a cut is placed at a random cycle inside the first job of its kind that starts in the
       array after the random delay, before the job ends. When none starts within 100,000 cycles,
       the cut falls 200 to 15,000 cycles after that window. One rebuild in eight is cut again at
       a random cycle. Every rebuild is followed by a read of every LBA, and every 25th by the
       quiet-point checks. Each part must see a checkpoint record on NAND, a cut during a
       rebuild, a torn program, a torn erase and every DRAM loss pattern. Each part prints its
       cuts, the aimed cuts that found their job, the torn programs, pages and erases, the DRAM
       loss patterns, the LBA reads checked and the losses.
   * - ``top_default_power_ckpt_start``
     - ``power_ckpt_start``
     - A cut within a program time after the journal program that crosses a multiple of
       ``CKPT_INTERVAL`` completes, before the page J is durable. A cut counts when no journal
       page lands between that completion and the cut. Four such cuts in at most twelve.
   * - ``top_default_power_ckpt_walk``
     - ``power_ckpt_walk``
     - A cut within 300 cycles of the first mapping table write after that program, during the
       clean walk. A cut counts when it comes before the copy's checkpoint record can be
       replayed. Four such cuts in at most twelve.
   * - ``top_default_power_ckpt_pages``
     - ``power_ckpt_pages``
     - A cut while a program of checkpoint slots taken straight from the mapping table is in
       the array, which tears it. A cut counts when it tears a program. Four such cuts in at most
       twelve.
   * - ``top_default_power_ckpt_record``
     - ``power_ckpt_record``
     - A cut while the journal program holding a checkpoint done record is in the array, counted
       as above. When the cuts have torn every such program, the case ends with traffic without
       cuts until a checkpoint record is durable (at most 1,000,000 cycles).
   * - ``top_default_power_truncation``
     - ``power_truncation``
     - DR-04: rewrites of 128 hot LBAs (dirty cache lines), FLUSH and checkpoints until a metadata
       superblock is erased, then a cut within 5,000 cycles. Twice.
   * - ``top_default_power_second_cut``
     - ``power_second_cut``
     - SR-1: a cut in traffic within 200 cycles of a host program's completion, so that step 6 of
       the rebuild finds slots that no durable journal page holds and writes a journal page of
       its own, then a cut while rebuild's first journal program is in the array
       (even rounds) or within 200 cycles after it completes (odd rounds), a second rebuild, then
       a FLUSH right after ENABLE together with a read of every LBA that may read more than one
       version, and a cut within 50 cycles of the FLUSH's completion. The reads that complete
       before that cut fix what the second rebuild recovered. Four rounds, each of whose cuts
       must land at the rebuild's first journal program.
   * - ``top_default_power_torn_meta``
     - ``power_torn_meta``
     - SR-5: a cut while a metadata program of two or more journal pages is in the array, every
       slot up to its first journal page left uncorrectable and every later slot written, so a
       later journal page lands past a hole, then a rebuild and a second cut after the first
       journal page of the new generation has landed. The first journal program of each round is
       held for eight program times, so that pages sealed meanwhile go out in one metadata group.
       Four rounds, each of which must leave a page past a hole and a page of the new generation.
   * - ``top_default_power_meta_fail``
     - ``power_meta_fail``
     - DR-07: the program of a metadata group fails on one plane, traffic goes on, and a cut
       follows 20,000 to 80,000 cycles later. Three rounds.
   * - ``top_default_power_unreadable``
     - ``power_unreadable``
     - SR-4: eight LBAs and 48 more written and flushed, then rewritten in that order (one host
       stream, one superblock) and flushed, and a cut within 40 cycles. The page holding the first rewritten slot is then made
       uncorrectable. The 48 LBAs must read their flushed data. The eight, and any other LBA with
       a slot in that page, may read any of their own versions or MEDIA_ERROR. The error log must
       hold a LOG_SCAN_SKIP entry for the page. Three rounds, each with one of the 48 in the same
       block above that page.
   * - ``top_default_power_reloc_open``
     - ``power_reloc_open``
     - SR-2: uniform overwrites with ``GC_START`` 14, and a cut within 300 cycles of the first
       relocation program into each newly opened relocation superblock, then more traffic, in
       which a program into that superblock without an erase fails the test. Three rounds, each
       cut after such a program.
   * - ``top_default_power_slow_die``
     - ``power_slow_die``
     - DR-10: one die programs 40 times slower while writes with 30% FUA run at queue depth 24
       and without FLUSH, until host programs have reached nine superblocks, one more than the
       places of a scan set, then a cut. Three rounds, at least one of whose cuts must find three
       host superblocks with numbers at or above the S_low of the last replayable page.
   * - ``top_default_power_victim_erase``
     - ``power_victim_erase``
     - DR-03: 576 LBAs written and flushed, then deallocated while the collector runs
       (``GC_START`` 14), and a cut between the first ERASE of a superblock that held them and the
       next journal program. Three rounds, each with such an erase.
   * - ``top_default_power_anchor_chain``
     - ``power_anchor_chain``
     - DR-01: uniform traffic at queue depth 16 until three metadata superblocks have been
       erased, a cut, rebuild, and traffic until two more, each erase checked as above.
   * - ``top_default_power_flush_edge``
     - ``power_flush_edge``
     - DR-05: twenty cuts under writes at queue depth 12, alternately within 40 cycles after a
       FLUSH completes and at a random cycle up to 3,000 cycles after it is submitted.
   * - ``top_default_power_drop_ring``
     - ``power_drop_ring``
     - DR-06 and SR-3: a write of one LBA, a FLUSH, and a second write of the LBA whose program is
       held. The first write's program fails on its plane, and a cut follows 60,000 cycles
       later. The FLUSH may complete only if the LBA then survives. Three rounds, each with the
       first program failed and the second write still unprogrammed at the cut.
   * - ``top_default_power_qd1``
     - ``power_qd1``
     - DR-09: at queue depth one, a write, a read of it and a FLUSH, each under a watchdog of
       about 76,000 cycles, from FORMAT until host programs have reached four superblocks, then a
       cut, rebuild and thirty more.
   * - ``top_default_power_reset_stale``
     - ``power_reset_stale``
     - DR-08: a reset of the block alone with NAND jobs and DRAM reads in flight, their
       completions and responses held until REBUILD starts under a new epoch and delivered while
       it runs, then the sweep. A program queued on a die at the reset still programs the data
       that its buffers held then. Three rounds.
   * - ``top_default_power_grown_bad``
     - ``power_grown_bad``
     - Once a block-remap snapshot can be replayed, ``CKPT_INTERVAL`` is set to 0, and the first
       ERASE outside superblock 0 fails (first round) or the first host program fails on its
       first plane (second round). When the journal page holding the block retired or grown bad
       block record can be replayed, a cut follows within 2,000 cycles, then a rebuild and
       traffic until the superblock that held the block is programmed again on its die. No
       PROGRAM may reach the block after the cut, nor an ERASE after an erase failure (a grown bad
       block is still erased with its superblock). After the erase failure a second ERASE on the
       same plane then fails, and its block retired record must name a spare that no superblock
       held at the cut, or none when no such spare is left. A round counts when no block-remap
       snapshot page was sent after the failure. Two rounds.
   * - ``top_default_meta_grown_bad_cut``, ``top_nocache_meta_grown_bad_cut``
     - ``meta_grown_bad_cut``
     - ``CKPT_INTERVAL`` 4. A write of every LBA, then traffic with 20% DEALLOCATE and 12% FLUSH.
       While a checkpoint round whose first copy is durable has not yet sent its block-remap
       snapshot, a journal program fails on the plane of its journal slot, on a block whose
       earlier wordline holds a durable journal page at or above that copy's start page J. Once the
       round's snapshot, programmed with the grown bad mark in the block's entry, can be replayed,
       a cut follows within 2,000 cycles (in the second round after ``CKPT_INTERVAL`` 0 and a
       quiet point), then a second cut within 2,000 cycles of the first FLUSH completion after
       that REBUILD. Each REBUILD must read every journal page on the failed block at or above the
       oldest live J, every flushed LBA must read its flushed version, and no replaced-plane entry
       of an anchor record may carry the grown bad mark. A round counts when the newest anchor
       record before the first cut lists the superblock, no ERASE of the failed block was
       accepted, and a page on it is at or above the oldest live J. Two rounds.
   * - ``top_default_summary_wr_error``, ``top_nocache_summary_wr_error``
     - ``summary_wr_error``
     - Three DRAM writes into summary staging, drawn among its first 2,000 writes, answer SLVERR
       and leave their beat as it was, under uniform random traffic with 4% FLUSH. Traffic goes
       on until the collector has read every summary programmed from a page of a failed write, or
       2,000,000 cycles, and it must have read at least one. The log must then hold one entry of
       code 0x03 from placement per failed write, naming its address, and nothing else. The
       quiet-point checks follow, so a victim with mapped slots fails the case, then a cut within
       5,000 cycles, the read of every LBA and a second quiet point. Because every failed write
       is written again, the NAND model's check that every programmed summary names the LBA of
       each earlier slot of its die stays on.
   * - ``top_default_weak_meta_spare``
     - ``weak_meta_spare``
     - FORMAT erases fail on plane 0 of every die in superblocks 1 and 2 and on one other plane in
       each later superblock, so the metadata superblocks hold spares. A write of every LBA, six
       rounds of 64 overwrites with a FLUSH every 16 commands, a quiet point, a cut and REBUILD.
       At least one journal page must have gone to a spare block.
   * - ``top_default_weak_anchor_program``
     - ``weak_anchor_program``
     - The first anchor program fails on its plane. FORMAT must end ready with
       ``LOG_PROGRAM_FAIL`` and an anchor record readable on NAND, a cut right after it must
       rebuild to an empty namespace, and a later cut after writes must rebuild them.
   * - ``top_default_weak_anchor_erase``
     - ``weak_anchor_erase``
     - The same with every erase of anchor block A failing, and ``LOG_ERASE_FAIL`` expected.
   * - ``top_default_weak_anchor_both``
     - ``weak_anchor_both``
     - Every erase of both anchor blocks fails. FORMAT must end in the failed state with a
       LOG_FATAL entry.
   * - ``top_default_weak_remap_slverr``
     - ``weak_remap_slverr``
     - Superblock 15 holds a spare for a factory bad block on plane 1 of channel 1, die 0. Every
       read of that remap beat answers SLVERR during REBUILD. REBUILD may end failed with a log
       entry. If it ends ready, every LBA must read its flushed version, and the first later erase
       failure on that plane must take the other spare.
   * - ``top_default_weak_ckpt_copies``
     - ``weak_ckpt_copies``
     - Writes at queue depth one, each followed by a FLUSH, until a copy of segment 0 has a durable
       done record. Then five rounds, each cut while the program holding the next done record of
       segment 0 is in the array, with that slot left erased and every other slot of the program
       written, so table page 0 gains a copy newer than the durable record names every round.
       Every rebuild must end ready with every LBA read back and no rebuild error entry, and the
       programs after each cut, rebuild's own included, must carry sequence numbers above every
       readable slot on NAND other than pads and anchor records.
   * - ``top_default_loss_faults``
     - ``loss_faults``
     - ``MAX_LBA`` 1,536 on the drive of the progress tests, ``PAD_IDLE`` 4,096. During a write of
       every LBA and 500 random commands, 1% of programs and erases fail, 1% of non-host reads
       answer UNCORRECTABLE and 5% CORRECTED, and 1% of host reads return an OOB with one bit
       flipped. The faults then stop for a FLUSH, a quiet point, a cut and REBUILD, which must end
       ready. An LBA poisoned by a failed relocation read may read MEDIA_ERROR. Four rounds.
   * - ``top_default_loss_anchor``
     - ``loss_anchor``
     - ``MAX_LBA`` 1,024 on the same drive. Random commands with FLUSH until the third anchor
       record is programmed and a deallocate record has landed in the superblock that only that
       record names. After a quiet point and a cut, every read of that record's slot answers
       UNCORRECTABLE during REBUILD, which must end ready. No record may take the number of a
       record that stays on NAND. Then 300 random commands, a second quiet-point cut and REBUILD.
   * - ``top_default_loss_journal_read``
     - ``loss_journal_read``
     - ``MAX_LBA`` 1,024 on the same drive. Three rounds of 400 random commands, a quiet point and
       a cut, where the first one, two and three READs of journal slots during REBUILD answer
       UNCORRECTABLE and leave their staging pages untouched. REBUILD must end ready with a 0x0A
       entry of source 8, or failed with a LOG_FATAL entry (then FORMAT). After a ready end the
       LBAs are read without judging their versions, and 200 random commands follow. No block may
       be programmed before its erase, no trusted sequence number taken again and no DRAM address
       outside the areas used.
   * - ``top_default_loss_journal_late_read``
     - ``loss_journal_late_read``
     - ``MAX_LBA`` 1,024 on the same drive. Two rounds of 400 random commands, a quiet point and a
       cut. During REBUILD the first journal slot read for the second time (the record pass) in
       round one, and for the third time (replay) in round two, answers UNCORRECTABLE and leaves
       its staging page untouched. REBUILD must end failed with a LOG_FATAL entry of source 8. A
       second cut and a REBUILD without the fault must then end ready with every LBA reading its
       flushed version.
   * - ``top_default_axi_wr_reorder``, ``top_nocache_axi_wr_reorder``
     - ``axi_wr_reorder``
     - 16 superblocks, ``MAX_LBA`` 1,536, ``GC_START`` 8, ``RESERVE`` 4 and NAND times of 200,
       1,500 and 1,000 cycles. The DDR model answers reads and writes after 1 to 600 cycles in any
       order across IDs and lands each write only when it is answered. Each of ``arready``,
       ``awready`` and ``wready`` is high in 40% of cycles, and is held low for 1,250 to 2,500
       cycles from about one cycle in 3,000. The sequencer reads program sources when the job is
       taken. After a write of every LBA in commands of 32, three rounds of 400 random commands at
       64 in flight (40% READ, 50% WRITE of 1 to 16 LBAs with 10% FUA, 8% DEALLOCATE, 2% commands
       that must complete with an error), a FLUSH, a cut, REBUILD and a read of every LBA. When a
       PROGRAM from a region page is taken, every DRAM write to that page taken before must have
       been answered, and no write to it may be taken until the job completes. Pages of the
       mapping table and the block remap are only counted in the run log, because checkpoint
       copies program them as they stand.

Two cases run on the drive of the progress tests below, with ``MAX_LBA`` 1,024.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - What it does
   * - ``top_default_cut_anchor_move``
     - ``cut_anchor_move``
     - A write of every LBA and 96 overwrites with a FLUSH every 16 commands, a quiet point and a
       cut. The REBUILD's first ERASE of an anchor block fails, and that block fails every later
       erase. A second cut falls 1 to 100 cycles after the clean erase of the other anchor block
       completes, before any anchor program completes. A readable anchor record (magic, CRC and
       trusted OOB) must be on NAND at the second cut, the next REBUILD must end ready, every
       LBA must read its flushed version, and the newest record on NAND must then lie above the
       newest one at the first cut, so that the REBUILD loaded no older record.
   * - ``top_default_cut_reset_anchor``
     - ``cut_reset_anchor``
     - Each die programs in 600 to 1,200 cycles, drawn again at every start. Right after FORMAT
       and ENABLE a WRITE of 4 LBAs, and a reset of the block alone 0 to 20 cycles after the
       sequencer accepts the first anchor program, which completes under the old epoch. REBUILD
       starts 300 cycles after the reset and must end ready. Then a write of every LBA, 96
       overwrites, a quiet point, a cut and REBUILD. At the quiet point and after the last read
       sweep no two trusted slots on NAND may hold one sequence number, no two readable anchor
       records may hold one anchor number with different chains, and every LBA must read its
       flushed version. The run log gives the cycles at which the old record landed and the
       first read of its slot completed.
   * - ``top_default_cut_reset_anchor``
     - ``cut_reset_anchor_held``
     - The same, with the sequencer holding the old anchor program in its die queue, and the jobs
       of the new epoch for that die behind it, until it has taken the REBUILD's read of the
       record's slot or no job has come to that die for 2,000 cycles.

These cases check what the block does with blocks that failed and superblocks left with none, on
the drive of the progress tests with ``MAX_LBA`` 1,024 and ``PAD_IDLE`` at its reset value.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - What it does
   * - ``top_default_trunc_grown_bad``, ``top_nocache_trunc_grown_bad``
     - ``trunc_grown_bad``
     - 30 writes of 1 to 8 LBAs and a FLUSH. The next journal program on channel 0 die 1 fails on
       planes 0 and 2, and 700 random commands follow (WRITE with FUA one time in five), with up
       to four host or relocation programs failing on one plane. Writes go on until truncation
       erases that superblock, and then come a FLUSH and a quiet point. Every block that the
       block remap gives a superblock, grown bad blocks included, must be erased whole when the
       superblock reads free (between commands and at the quiet point) and when the sequencer
       accepts the first PROGRAM of a new life of the superblock. A read of every LBA follows.
   * - ``top_default_format_retired``, ``top_nocache_format_retired``
     - ``format_retired``
     - ``GEO_SPARES`` 0, and every block of superblock 5 factory bad. ``SB_STATE`` of superblock 5
       must read retired (7) right after FORMAT, 2,500 cycles later, during a fill and 400
       random commands, at the quiet point and after a cut and REBUILD, and no operation may
       reach one of its blocks. Every LBA must read its flushed version after the REBUILD.
   * - ``top_default_cut_empty_victim``
     - ``cut_empty_victim``
     - ``GEO_SPARES`` 0 and ``GC_START`` 12. Six rounds, each from a new FORMAT: a fill, then
       overwrites of 1 to 4 LBAs while every erase of the first, second or third collected
       superblock fails, a FLUSH, a quiet point and a cut. That superblock must read retired (7)
       with one LOG_SB_LOST entry at the quiet point, each REBUILD must end ready within 400,000
       cycles, the superblock must read retired after it, and every LBA must read its flushed
       version.
   * - ``top_default_format_erase_retired``, ``top_nocache_format_erase_retired``
     - ``format_erase_retired``
     - ``GEO_SPARES`` 0, and every FORMAT erase of superblock 6 fails. Right after FORMAT the
       superblock must read retired (7), every remap entry of its row must be ``0xFFFF``, and the
       log must hold one LOG_ERASE_FAIL entry per failed block and one LOG_SB_LOST entry (source
       error handler, superblock 6). A fill, 500 random commands with FLUSH, a quiet point, a read
       of every LBA, a cut and REBUILD follow. The superblock must read retired throughout and
       after the REBUILD, no PROGRAM or ERASE may reach its blocks, and every LBA must read its
       flushed version.
   * - ``top_default_trunc_erase_retired``, ``top_nocache_trunc_erase_retired``
     - ``trunc_erase_retired``
     - ``GEO_SPARES`` 0. After a fill, random commands run until truncation has erased the first
       metadata superblock that an anchor record drops from the chain, and every erase of it
       fails. The superblock must read retired (7) 20,000 cycles after its last failed erase,
       during 400 more random commands and at the quiet point. The checks of
       ``format_erase_retired`` on the remap row, the log, later operations, the cut and the
       REBUILD follow.
   * - ``top_default_gc_erase_retired``, ``top_nocache_gc_erase_retired``
     - ``gc_erase_retired``
     - ``GEO_SPARES`` 0 and ``GC_START`` 8. After a fill, random commands run until every erase
       of the first policy victim has failed. The victim must read retired (7) 20,000 cycles after
       its last failed erase, during 400 more random commands and at the quiet point, and the
       checks of ``format_erase_retired`` follow. A victim is told by the streams of the slots
       programmed into it since its last erase (host or relocation, never metadata).
   * - ``top_default_rebuild_xlate_stall``, ``top_nocache_rebuild_xlate_stall``
     - ``rebuild_xlate_stall``
     - ``GEO_SPARES`` 0, ``GC_START`` 10 and ``MAX_LBA`` 1,536. A write of every LBA in commands
       of 32, then rounds of 60 random commands at 32 in flight (15% READ, 80% WRITE of 1 to 16
       LBAs with 10% FUA, 2% DEALLOCATE, 3% FLUSH) until every erase of the first policy victim
       has failed, and the remap and log checks of ``format_erase_retired``. Then 2,000 cycles
       without NAND work, a FLUSH, and a cut with nothing outstanding on any port. The REBUILD
       must end ready within 400,000 cycles, and every LBA must read its flushed version. Whether
       the table updates of the replay meet a full translation engine depends on timing, so the
       case runs on seed 2, on which the REBUILD was seen to stop (seeds 1 and 3 to 10 did not).

In the cases named ``weak_`` and ``loss_``, power is cut only at a quiet point after a FLUSH, or at queue
depth one with a FLUSH after every write, so after REBUILD every LBA must read exactly its
flushed version, or the version of the one write in flight at the cut.

The five counterexamples of the protocol model (Protocol models, Counterexamples and fixes)
are the cases ``power_second_cut`` (REBUILD_HOLDS_SLOW), ``power_reloc_open``
(RELOC_OPEN_DURABLE), ``power_drop_ring`` (DROP_KEEPS_RING), ``power_unreadable``
(SCAN_SKIPS_FAILED) and ``power_torn_meta`` (REBUILD_GENERATION).

Progress tests
--------------

These cases check that the block keeps answering commands on small drives and under faults that
leave few resources. Unless a row says otherwise, the drive has 2 channels of 2 dies, 16
superblocks of 12 pages, ``GEO_SPARES`` 2, ``MAX_LBA`` 2,048, NAND times of 40 (read), 200
(program) and 150 (erase) cycles, DRAM latency of 10 to 60 cycles, ``CKPT_INTERVAL`` 4 and every
other policy register at its reset value. Traffic keeps at most 32 commands in flight. A case
fails when no final record and no NAND job is seen for the quiet limit of its row while commands
are in progress, and then reports every superblock's state, a superblock whose pages are all
programmed while it reads open, any parked superblock, and ``STATUS`` bit 6. Each case ends with
the quiet-point checks and a read of every LBA.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - What it does
   * - ``top_default_close_full``, ``top_nocache_close_full``
     - ``close_full``
     - 2 channels of one die, 12 superblocks, ``MAX_LBA`` 1,024, ``CKPT_INTERVAL`` 64. 600 random
       commands: 35 parts READ, 45 WRITE of 1 to 8 LBAs (one in ten with FUA), 8 DEALLOCATE and
       4 FLUSH. Quiet limit 50,000 cycles. A full host superblock must close although the free
       count is at ``RESERVE``.
   * - ``top_default_small_pool``
     - ``small_pool``
     - The front end offers 48 handles on the allocate port in all, the least it may offer. A fill, then random
       overwrites of 1 to 4 LBAs until two victims have been relocated and erased, at most eight
       times ``MAX_LBA`` LBAs. Quiet limit 100,000 cycles.
   * - ``top_default_oob_fail``
     - ``oob_fail``
     - Every summary read of a victim answers UNCORRECTABLE, 3% of ``READ_OOB`` jobs answer
       UNCORRECTABLE and 5% of relocation reads CORRECTED (bucket 1). A fill, then random overwrites
       of four times ``MAX_LBA`` LBAs. Quiet limit 50,000 cycles. No superblock may be parked and
       no entry of code 0x07 may be logged.
   * - ``top_default_recount_slverr``, ``top_nocache_recount_slverr``
     - ``recount_slverr``
     - LBAs 0 to 1,023 written and flushed. A READ of LBAs 1,024 to 1,031 meets SLVERR on its
       mapping beat. The next read of that beat and the first two reads of the unmapped beats above
       it answer SLVERR too, while 100 random commands run below LBA 1,032. ``STATUS`` bit 6 must
       clear within 200,000 cycles, and the entries of code 0x02 must name every LBA of the first
       beat and no LBA outside the failed beats. The LBAs of the walk's failed beats are then
       written afresh.
   * - ``top_default_one_die_names``
     - ``one_die_names``
     - One channel of one die, 8 superblocks of 6 pages, ``MAX_LBA`` 256, ``CKPT_INTERVAL`` 64.
       16 rounds of one WRITE of 1 to 4 LBAs followed by a FLUSH. Quiet limit 50,000 cycles.
   * - ``top_default_rewrite_idle``
     - ``port_rewrite_idle``
     - ``MAX_LBA`` 1,024 and ``PAD_IDLE`` 0x7FFF_FFFF. Three rounds, each a WRITE of one LBA
       followed at once by a WRITE, a DEALLOCATE and a WRITE of the same LBA in turn, then three
       WRITEs of one LBA in one burst. With no further command, each round must complete within
       20,000 cycles and the burst within 60,000. A FLUSH and a READ of the last LBA follow.

Unit tests
==========

.. list-table::
   :header-rows: 1

   * - Test
     - Unit and model
   * - ``common_fifo``, ``common_ram``, ``common_rr_arb``, ``common_crc32c``
     - Common modules against a queue model, an array model, a reference arbiter and a separate
       C++ CRC-32C. The FIFO cases include two of 512 and 1,024 entries in the one-port RAM,
       with a full-rate phase and resets in mid-traffic
   * - ``common_ram_macros``, ``common_fifo_macros``
     - The RAM and FIFO cases on the synthesis path of the RAM wrappers, with models of the
       ASAP7 macros, including a folded 1R1W RAM
   * - ``intake``
     - Validation order, splitting, completion records and the running gate
   * - ``hazard``
     - Same-LBA mixes with random program-report order, hot-LBA rewrite bursts, a full bucket that
       stalls and resumes, full-size occupancy, and program failures of one write in eight whose
       drop answers are checked against the chain, with the holder, handle and completion
       of a dropped write only after the unit behind it has committed, and reads of poisoned
       entries, each with one log entry of its LBA
   * - ``hazard_ram``
     - One banked record RAM of the hazard table against an array model, driven as the LBA table
       drives it, with reads and writes that meet in one sub-bank and on one address, and holds
   * - ``axi``
     - AXI manager with every client busy against a DDR model that answers out of order with
       random readies and error responses. Every client answer is checked by tag, response and
       data. Stray R and B beats of the current and an older epoch are sent on slots with nothing
       outstanding, half of them on the lowest free slot, so that many meet a request of their ID
       granted or offered in the same cycle. Each stray must be dropped and counted, and logged
       with its ID and response only in the active state
   * - ``xlate``, ``xlate_nocache``
     - Miss merging, held-beat reads after writes, eviction and write-back, SLVERR and other
       errors, back-to-back requests to one beat, walks sent in back-to-back pairs, reset, and
       the translation and commit rates, with no stray entry from the AXI manager for the
       old-epoch responses after a reset
   * - ``xlate_slots_full``, ``xlate_nocache_slots_full``
     - Table writes that answer after 1,000 cycles, so that every slot is held while a miss
       waits in the decision stage and, with the cache, every slot's fill is queued behind it.
       Each request must be answered with the model's value
   * - ``place``
     - Placement, block manager and error handler: stripe and page order, sequence numbers, OOB
       and CRC, acks, reports, handle release, FLUSH, summary staging, valid counts, the readout,
       host writes held by the pacing input, and program failures on random planes of one group
       in five: every write that the hazard model does not drop (three in ten are) re-placed in
       its stream with a new number and never beside a new write, a dropped write's handle
       released and never placed again, S_low never above an uncommitted unit, a FLUSH that waits on a failed write, one log
       entry and one grown bad mark per failure, failed planes left out of every group of their
       die and block streamed after the failed completion, the writes of groups sealed before it
       on the failed planes placed again, dies without a good plane passed over, no group but an
       anchor programmed before its superblock is named, a metadata superblock filled one slot a group and closed
       with no summary group, a failed last data group of a hot superblock filled at ``RESERVE``
       whose units and the FLUSH behind them finish only through one marked allocation from the
       reserve, and (``place_meta_fail``) failed metadata groups whose
       anchor slots come back failed and whose journal slots come back from a second program
   * - ``place_summary_wr_error``
     - The ``place`` bench with four summary staging writes of its second phase answered SLVERR
       (the first three times in a row) and left out of DRAM. Each failed write must make one log
       entry of code 0x03 from placement with its address, every programmed summary must hold the
       LBAs of its slots, and at least one of them must hold a beat whose write failed
   * - ``blkmgr``
     - Block manager with its selection trees against a remap and superblock model: block lists
       with spares, absent planes, out-of-range entries and SLVERR beats on both ports, claims of
       every kind, every command in legal and illegal states, the reserve, two recount walks with
       interleaved changes, snapshot reads beside the readout, remap entry writes of every kind
       with the beat and strobe of each and a journal event for each write answered OKAY and none
       for one answered SLVERR, and requests from the first cycle after reset
       interleaved changes, rebuild UPDATEs over an uncounted loaded table (replayed deltas,
       deallocates of UNMAPPED LBAs and real changes) followed by their recount, and requests from
       the first cycle after reset
   * - ``errh``
     - Error handler with the block manager against a model of the block remap in DRAM, whose
       writes become visible only at their response, of the spares of every plane and of the free
       pool order: erase failures on random blocks of 60 victims at three spares a plane, factory
       spares written back to back on one plane, spare erases that fail one time in four and are
       logged, each failed block replaced by the expected spare or absent in DRAM and in the next
       lists of its superblock, grown bad entries kept in the collector's lists only, every
       retired superblock back in the pool, and in the second half one superblock cycling alone
       so that its list load follows its remap writes at once. Failures and retirements of FORMAT
       and of truncation on their report channels with back-pressure, the busy level until the
       retired superblock is in the pool, and a journal event for every remap write with the
       entry of the model. Once the spares are gone, a truncation and a FORMAT report fail every
       erase of a superblock, and every superblock left with no block must read retired (7)
   * - ``gc``
     - Collector against models of the block manager, translation engine, scheduler with NAND
       contents, staging DRAM, relocation stream, epochs and barriers: a host, a relocation and a
       cold victim and a maintenance victim beside them, summary, staging and relocation read
       faults, ``READ_OOB`` faults that a retry clears and one that never clears, host overwrites during the checks, a victim that parks after the recount, a victim
       with no live slot erased without a read, a failed erase, the erase conditions in order,
       every live LBA's final mapping and the pacing hold
   * - ``gc_small_pool``
     - The ``gc`` case with 3 handles offered on the allocate port: relocation groups sealed
       partial on ``o_reloc_starved``, and no handle outside the relocation stream while it is
       high
   * - ``wear``
     - Wear unit against models of the block manager, the maintenance context and DRAM: refresh
       offers in report order and ahead of wear, wear offers only for a due root and within the
       hold when one is due, no offer while stopped, a mark for every high-bucket read, marks past
       the read limit, every read count in DRAM after evictions, fill and write-back errors and
       their log entries, no fill of a beat under write-back, and two resets in mid-traffic
   * - ``gc_pace``
     - Pacing counter and hold against a cycle model, with victims up to the full 24-bit slot
       count so that the counter carries into and borrows from its high part, saturation at zero,
       free count changes and a reset in mid-traffic
   * - ``sched``
     - Class priority, aging, per-die limits, tag checks, backpressure and reset in mid-traffic,
       and a log entry with the channel and tag of every injected completion of the current
       epoch, except one that follows another on its channel within 20 cycles
   * - ``journal_ckpt``, ``journal_anchor``, ``place_anchor``, ``rebuild_anchor``,
       ``rebuild_meta``, ``rebuild_records``, ``rebuild_load``
     - Checkpoint rounds, anchor records, truncation, anchor groups in placement and the
       rebuild's anchor search, metadata chain read, record pass and segment load, each against a model of its own (see the checkpoint and anchor
       sub-modules of the journal). The chain read and the record pass also check the lost page
       flag against the unreadable journal pages of each image, and the chain read reads grown bad
       blocks, one of them holding the first live pages before a program failure and erased
       pages after it
   * - ``regs``
     - Register map, locks, counters, error log and interrupt
   * - ``rebuild``
     - FORMAT against a model of the block remap: table initialisation, erase order, absent
       planes, spares and their reverse spare table writes, the rows of the spare blocks with a
       quarter of the spares factory bad and each bad one written as used, a superblock with no
       block, free
       pool, erase failures each reported in completion order with its superblock retired after
       its last failure and never pushed, no done while the error handler is busy, remap read
       and table write errors, the wait for the block manager's
       clearing sweep, and the erase rate at full width. The anchor record of FORMAT: started once,
       only after every table write, erase and repair has ended, never after a remap read or table
       write error, a generation done pulse before the start ignored, done only after the
       anchor's pulse, and the anchor's failure pulse ending FORMAT in a fatal error. The recount walk: LBA order, every LBA
       once, the 64-LBA window with answers held back, the start handshake and reset in a walk.
   * - ``rebuild_power``
     - Rebuild steps 4 to 6 with the translation engine, against a model of the NAND image, the
       journal pages, the page index and the table: journal pages across the index wrap with deltas,
       deallocates and other records, superblock, grown bad block and block retired records on the
       event port in journal order, a scan set with a relocation superblock, spares, grown bad
       blocks read by the scan, absent planes, pads, summaries, unreadable and CRC-failed slots,
       out-of-range LBAs, DRAM garbage in the scan array, out-of-order completions and responses
       with backpressure, resets during replay and during the scan, UPDATEs held until the journal
       takes the new generation, a second rebuild over the rebuilt table, a slot beyond the array, a
       page without the magic, an uncorrectable page read (the lost flag raised, no record of that
       page or a later one applied and nothing scanned), an SLVERR on a scan array read, records
       past ``MAX_LBA`` or the last superblock passed over with the error flag while every table
       access of the translation engine stays in the table, and an empty scan set with a single
       journal page
   * - ``rebuild_seq``
     - A whole rebuild at ``mft_rebuild``'s ports with the translation engine, against a model of
       two anchor records, the newer listing the replaced planes of the chain superblock, a
       metadata chain of journal pages across the index wrap, a scan set with spares, absent planes
       and unreadable and CRC-failed slots: the anchor lists and the new generation handed to the
       journal's anchor, the generation start only after the anchor holds it and with the recovered
       S_low and scan set, the checkpoint restart with it, no UPDATE before it, the sequence restart
       after every replay UPDATE, above a torn metadata page and before the restores, every restore
       in order against the model's superblock states and capacities, with a whole-superblock
       retirement and every superblock without a plane outside the chain restored as retired, no
       UPDATE during the restores, the hold end after the last UPDATE, the recount, one done pulse
       after all of them, the table against the model, grown bad block and block retired records
       replayed into the whole block remap in DRAM, the reverse spare table write of each replayed
       spare while the error handler is held, grown bad blocks of the scan set read by the scan, a
       reset in the chain read, backpressure on every port, an SLVERR on a scan array read logged as
       a rebuild error of steps 4 to 6, an SLVERR on a replayed remap entry write logged as an error
       of step 4, an SLVERR on a remap read of the reverse spare table rewrite ending the rebuild in
       the failed state, no page since J, and no anchor record (failed state and LOG_FATAL)
   * - ``rebuild_states``
     - Superblock states against a model table: snapshot entries of every state, open, close,
       erase and parked records among others, chain records followed by erase and other records
       of their superblocks, block retired records of one plane and of the whole superblock, absent
       planes, grown bad planes left out of the capacity and superblocks without a plane, the erase
       count of FORMAT on every superblock found in neither, the restore of every superblock in
       order with backpressure, and a reset between runs
   * - ``blkmgr_select``, ``blkmgr_select_odd``, ``blkmgr_select_full``
     - Selection trees at 64, 45 and 1,024 leaves against a model that ranks every leaf by brute
       force: random membership with many equal keys, bursts on one leaf and on siblings, removal
       of the root, an empty set, policy and sequence-head changes checked at the rescoring bound,
       the DR-13 case, the clearing after reset and reset in mid-traffic

Proofs and models
=================

``make formal`` runs one SymbiYosys job per folder of ``dv/formal`` and is part of ``make ci``.
Every job is a bounded proof from reset, in which each input is free within the protocol of the
unit's neighbours. A proof that ends undecided or runs past its limit fails. The harness of each job
also runs on random choices in the simulator of the formal flow, where each property is a
concurrent assertion, and that run fails on a broken property or on a reachability mark that was
never hit.

.. list-table::
   :header-rows: 1

   * - Job
     - Size
     - Properties
     - Depth
     - Simulation run
   * - ``hazard``
     - Two records, one bucket per bank, one overflow entry, two LBAs, three arrivals
     - The UPDATEs of an LBA follow arrival order, with a dropped unit taking its place in that
       order, and each waits for the response of the one before it and for its own program
       report. No LOOKUP passes an unsettled write or deallocate. No unit reaches placement
       before every earlier unit of its LBA has its sequence number or translation. A drop
       answer is given only when the next arrival of the LBA is a write or deallocate, and a
       dropped handle is released once, after a later unit of its LBA has committed. The first
       drop answer is reached at cycle 20, and a released handle only past cycle 25, so the last
       rule is checked in simulation only.
     - 23
     - ``hazard_order_tb``: 3,000 episodes at four records and five arrivals, with drop queries
   * - ``reloc``
     - Collector relocation stage at a pool of two entries
     - A read job takes a free entry with that entry's handle and the oldest live slot. An offer
       names exactly one entry, whose read was good. A copy CAS carries the programmed address and
       a poison CAS follows a failed read, each once for an entry in that state. The entries
       out never exceed those loaded, and a free entry is offered again once returns settle. The
       take of an entry after its CAS lies past cycle 20, so reuse is checked in simulation only.
     - 20
     - ``reloc_tb``: 400 episodes at a pool of eight entries
   * - ``xlate``
     - Translation engine without the cache, 2 miss entries, 2 further slots, 4 pool entries,
       three clients over two beats
     - A CAS writes only if the entry held the expected value. Changes of one entry keep arrival
       order and chain one onto the next. One write per beat is in flight, and no beat is read
       while it is written. Every response answers a request of its client that is still owed
       one, once, and the engine never reads as idle while a response is owed.
     - 15
     - none yet
   * - ``ram_queue``
     - One-port store of the deep FIFOs at 16 entries of 5 bits
     - Any in-order pattern of writes and reads returns every entry's own data in the cycle after
       its read.
     - 20
     - none

``make model`` runs the two Murphi models described in Protocol models.

Coverage
========

Line and branch coverage is collected by the test builds themselves, so no test runs twice.
``make test COVERAGE=1`` builds every simulator with Verilator's line and user coverage and the
exclusion file ``dv/coverage/exclusions.vlt``, and each run writes ``coverage.dat`` into its own
test folder. ``make coverage`` then merges every ``coverage.dat`` under ``build/test`` and reports
line and branch coverage of the RTL as a whole, of each file list of ``rtl/`` and of
``mft_top.sv``. A line is a statement block, and a branch is one arm of an ``if`` or one item of
a ``case``, as Verilator counts them. Testbench files are not counted. The instance path is
dropped from every line and branch point before the runs are summed, and so is the suffix that
Verilator gives a module for each set of parameters, because a unit test and a top-level run
name different paths and parameters for the same source line. A source line therefore counts
once however many instances and builds contain it. Annotated sources, with every
missed point marked, are written to ``build/coverage/annotate``.

The target fails when the whole design is below 90% of its lines or of its branches, when a
cover point below is missed, or when no run left coverage data. The per-unit figures are
reported without a limit. Every exclusion stands in ``dv/coverage/exclusions.vlt`` as a
``coverage_off`` directive with its reason, and only code that no shipped build can reach may be
excluded.

Cover points
------------

The cover points are concurrent ``cover`` properties in small modules that
``dv/coverage/mft_cover_binds.sv`` binds into the design, in the top-level builds and in every
unit test build that compiles ``mft_pkg``. Each is reported hit or missed under its instance and
label, summed over the runs. A completion counts under the status that the scheduler accepted it
with.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Event
   * - ``cp_hazard.c_overflow``
     - A unit enters the hazard table's overflow table because both buckets are full
   * - ``cp_xlate_decide.c_attach``
     - A request attaches to a beat that an earlier miss holds
   * - ``cp_xlate_decide.c_displace``
     - A queued fill takes the decision register from a front item that waits for a free slot
   * - ``cp_xlate_exec.c_dirty_evict``
     - A cache fill evicts a dirty line
   * - ``cp_xlate_exec.c_slverr_waiters``
     - An SLVERR beat is replayed to a second waiting request
   * - ``cp_place_flush.c_flush_empty_ring``
     - A FLUSH is taken while the S_low ring is empty
   * - ``cp_place_core.c_pad_idle``
     - A host group is sealed after ``PAD_IDLE`` idle cycles
   * - ``cp_place_super.c_switch_hot``, ``c_switch_cold``
     - The hot and the cold host stream each move to their next superblock
   * - ``cp_place_super.c_host_at_reserve``
     - A host stream needs its first or its next superblock while the free pool is at or below
       ``RESERVE``
   * - ``cp_place_super.c_replace_at_reserve``
     - A host stream asks for a superblock for re-placed units while the free pool is at or below
       ``RESERVE``
   * - ``cp_sched_queue.c_aged_promoted``
     - A queue head of a class after host reads is marked aged
   * - ``cp_sched_cpl.c_status_clean``, ``_corrected``, ``_uncorrectable``, ``_program_fail``,
       ``_erase_fail``
     - A completion of each status is accepted
   * - ``cp_sched_cpl.c_drop_old_epoch``, ``c_drop_current_epoch``
     - A completion is dropped for an earlier epoch, and for an unknown or retired tag of the
       current epoch
   * - ``cp_intake_done.c_retire_epoch0``, ``c_retire_epoch1``
     - A read retires in each read epoch
   * - ``cp_regs.c_locked_write``
     - A write to a locked register is answered SLVERR
