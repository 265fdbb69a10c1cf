Protocol models
===============

Two Murphi models check the ordering and replay rules of the block before the journal RTL is
written. The protocol model (``dv/murphi/mft_protocol.m``) follows the messages between
placement, the hazard table, the translation engine, garbage collection, the journal, the die
scheduler and NAND, with power cuts and rebuild. The pipeline model
(``dv/murphi/mft_xlate_pipe.m``) follows the translation engine's miss path cycle by cycle.
Both run under ``make model``, outside CI, with the rumur model checker. Each model is
translated to C, compiled with ``cc -O2 -mcx16`` and run with a five-minute limit:

.. code-block:: sh

   rumur dv/murphi/mft_protocol.m --output build/murphi/mft_protocol.c
   cc -O2 -mcx16 -o build/murphi/mft_protocol build/murphi/mft_protocol.c -lpthread
   timeout 300 build/murphi/mft_protocol

A run passes when the verifier prints ``No error found`` and exits with status 0. Deadlock
detection is rumur's default (a state whose only moves lead back to itself is an error). Each
model has a rule that toggles a spare bit once all work is done, so a finished run is not
reported as a deadlock.

Protocol model
--------------

Contents
~~~~~~~~

Every slot is its own group, so sealing a group, taking its sequence number and being
acknowledged happen together. A unit is a host write or deallocate of one LBA. Units keep arrival
order per LBA, take sequence numbers from one counter shared with relocation, and commit in
chain order. A commit changes the mapping table and appends its record to journal staging in one
step.

Placement opens a host or relocation superblock with an open record, and issues a group to the
die queue only once the page holding that record is durable. Groups reach a superblock in seal
order and the NAND model rejects a program of a page that is not erased or out of page order.
A program can fail. A failed host slot is dropped when a later unit of its LBA holds a sequence
number, and is otherwise placed again with a new number while keeping its first number in the
S_low ring. Garbage collection takes one closed superblock as victim, checks every slot against
the mapping table, relocates live slots and commits them by CAS, waits until the page holding
the last record appended by then is durable, and erases the victim only if no entry points into
it.

Journal pages hold two records and a header with page number, generation, S_low, sequence head
and scan set. A page may be sealed after any record, which stands for pages filled by traffic
outside the model. Sealed pages are programmed one group (up to two pages) at a time. A power cut
tears the group in flight so that any subset of its pages lands, tears every data program and
erase in flight, and clears all on-chip and DRAM state. A checkpoint copies the whole table and
the superblock table, records J, and journals its record when the copy is complete.

Rebuild is one step for finding pages, loading the checkpoint, replaying and scanning, because it
only reads NAND. The walk of step 6 is one UPDATE per rule firing, and its records go through
the journal like any other, so a second power cut can land anywhere in it. ENABLE is the end of
rebuild.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - constant
     - value
     - meaning
   * - NLBA
     - 2
     - LBAs
   * - NSB, SLOTS
     - 3, 2
     - data superblocks and one-slot groups in each
   * - NUNIT
     - 2
     - host units in a run (write or deallocate, either LBA)
   * - RPP
     - 2
     - records in a journal page
   * - NPAGE, NJLOC
     - 10, 12
     - journal page numbers and journal page locations on NAND
   * - NCUT
     - 2
     - power cuts in a run
   * - NPFAIL, NMFAIL, NRFAIL
     - 0, 0, 1
     - data program failures, metadata program failures, unreadable slots at rebuild
   * - NVICTIM, NCKPT, NFLUSH
     - 0, 0, 1
     - victims, checkpoint copies and FLUSH commands in a run
   * - RESERVE
     - 1
     - free superblocks that host streams leave to relocation

These are the sizes that ``make model`` runs. Program failures, garbage collection and the
checkpoint make the model too large for five minutes when combined with two power cuts, so they
are left at zero there and checked in separate runs (below) with the same file and the constants
changed. A run ends when its budgets are spent and all work is done. A run that uses up the journal's page
numbers or locations also ends there, so a deadlock after that point is not seen.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - kind
     - check
   * - data
     - while running, every LBA maps to a written slot holding its last committed write, or is
       unmapped after a deallocate
   * - data
     - at ENABLE after every rebuild, every LBA maps to a written slot of its own data whose write
       is no older than the last write acknowledged before the last completed FLUSH, or is
       unmapped by a deallocate no older than that write
   * - ownership
     - no two LBAs map to one slot, no superblock with a mapped slot is erased, no page is
       programmed twice without an erase or out of page order, no rebuild finds two slots with one
       sequence number
   * - order
     - commits of one LBA follow arrival order (guard of the commit), and the data checks above
       hold only if replay applies records in application order
   * - messages
     - a program completion for a unit or relocation that is not waiting, and an erase completion
       for a superblock that is not erasing, are errors
   * - deadlock
     - every state before the end of a run has a move

Left out
~~~~~~~~

Host reads and their erase epoch, the read-disturb and wear paths, the mapping cache and the
clean walk, the summary page and its OOB fallback, uncorrectable relocation reads and poison,
AXI errors, several slots per group, pads, the PAD_IDLE timer, the pacing counter, the scan set
size limit, journal truncation and metadata superblocks, the anchor's alternate blocks (the
anchor write is one step), erase failure and grown bad blocks. The checkpoint has one segment.
An unreadable slot at rebuild loses its own write, and its LBA is then left out of the data
check.

Results
~~~~~~~

The committed model holds every fix below. Each fix has a constant, and setting one to false
gives the design as first written. Times are wall-clock with eight threads and vary with
the load of the machine.

.. list-table::
   :header-rows: 1

   * - run
     - constants changed
     - states
     - time
     - result
   * - committed model (``make model``)
     - none
     - 3,421,892
     - 50 s
     - pass
   * - two cuts, no unreadable slot
     - NRFAIL=0
     - 1,977,680
     - 22 s
     - pass
   * - program failure
     - NCUT=1 NPFAIL=1 NRFAIL=0
     - 4,182,766
     - 45 s
     - pass
   * - unreadable slot, one cut
     - NCUT=1
     - 680,614
     - 8 s
     - pass
   * - garbage collection
     - NCUT=1 NRFAIL=0 NVICTIM=1 NFLUSH=0
     - 13,813,526
     - 171 s
     - pass
   * - garbage collection with FLUSH
     - NCUT=1 NRFAIL=0 NVICTIM=1
     - over 17,000,000
     - over 225 s
     - not completed (stopped)
   * - checkpoint
     - NCUT=1 NRFAIL=0 NCKPT=1
     - 20,725,138
     - 275 s
     - pass
   * - two cuts with program failure
     - NPFAIL=1
     - 32,188,340
     - 518 s (past the limit, run by hand)
     - pass

The garbage collection run without FLUSH still checks that no rebuilt entry points to erased or
foreign data and that no superblock is erased or reprogrammed while in use, but not the FLUSH
guarantee.

The five fixes were each found by a run with the design as first written. The state count is
the number explored up to the error.

.. list-table::
   :header-rows: 1

   * - constants changed
     - states
     - time
     - error
   * - NRFAIL=0 REBUILD_HOLDS_SLOW=false
     - 162,386
     - 2 s
     - rebuilt entry older than a flushed write
   * - NCUT=1 NRFAIL=0 NVICTIM=1 RELOC_OPEN_DURABLE=false
     - 876,545
     - 11 s
     - program of a page that is not erased
   * - NCUT=1 NPFAIL=1 NRFAIL=0 DROP_KEEPS_RING=false
     - 36,840
     - under 1 s
     - flushed write lost after rebuild
   * - NCUT=1 SCAN_SKIPS_FAILED=false
     - 270,431
     - 4 s
     - flushed write lost after rebuild
   * - NRFAIL=0 REBUILD_GENERATION=false
     - 288,751
     - 1 s
     - flushed write lost after rebuild

Counterexamples and fixes
~~~~~~~~~~~~~~~~~~~~~~~~~

Each row below was found with the named constant false and disappears with it true. Each
becomes a directed test of the top-level testbench, with a power cut at the stated point and the
reference model's check of every LBA after rebuild.

.. list-table::
   :header-rows: 1

   * - case
     - constant
     - counterexample
     - fix
     - test
   * - second power cut during rebuild
     - REBUILD_HOLDS_SLOW
     - two acknowledged writes of LBA 0 (numbers 1, 2) are programmed, and power is cut before
       their commits. Rebuild scans both and applies them in step 6. The first UPDATE lands in a
       new page whose header has S_low 3 and an empty scan set, and that page becomes durable.
       A FLUSH after ENABLE completes at once. A second cut leaves LBA 0 mapped to write 1
     - while rebuild runs, every new page header carries the recovered S_low and scan set. They
       advance, and ENABLE is given, only when the page holding the last step-6 record is
       durable
     - cut during step 6 of rebuild, after its first journal program
   * - relocation superblock reused without erase
     - RELOC_OPEN_DURABLE
     - relocation opens superblock 1 and programs its first slot before the page with the open
       record is durable. After a power cut the superblock is free in the rebuilt table, and the
       next relocation programs its first page again without an erase
     - no group of a relocation superblock goes to the die scheduler before a durable journal
       page names that superblock, as for host superblocks
     - cut after the first relocation program into a newly opened relocation superblock
   * - FLUSH passes a dropped write
     - DROP_KEEPS_RING
     - write 1 of LBA 1 (number 1) is acknowledged, FLUSH records head 2, and write 2 of LBA 1
       takes number 2. Write 1's program fails and it is dropped, which empties the ring below
       2, so FLUSH completes while write 2 is still unprogrammed. A cut leaves LBA 1 unmapped
     - a dropped slot keeps its ring place until a later unit of its LBA has committed
     - program failure of a superseded write covered by an outstanding FLUSH, then a cut before
       the later write's program
   * - unreadable page ends the scan
     - SCAN_SKIPS_FAILED
     - writes of LBA 0 and LBA 1 sit in slots 0 and 1 of one host superblock, both committed but
       with records not yet durable, and FLUSH completes. At rebuild slot 0 is unreadable, the
       scan stops, and LBA 1's flushed write is lost
     - the scan skips unreadable and unwritten pages and reads each plane to the end of its
       block
     - injected uncorrectable OOB read on an early page of a scanned superblock
   * - pages of a torn metadata group
     - REBUILD_GENERATION
     - pages 1 and 2 are programmed as one group and torn, so only page 2 lands. Rebuild ends the
       log at page 0 and writes a new page 1. A second cut makes the next rebuild replay the new
       page 1 and the old page 2, whose S_low and empty scan set hide a flushed write of LBA 1
     - each page header carries a rebuild generation. Before its first new page, rebuild records
       the new generation with its starting page number in the anchor. Replay takes a page only
       if its generation is the newest one that starts at or below its number
     - cut during a two-page journal program, rebuild, cut again after the first new page

Decisions for the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model's writer had to decide the following, and the specification must state them.

* Rebuild holds the recovered S_low and scan set in every page header it writes until the page
  holding its last step-6 record is durable, and ENABLE waits for that page.
* The sequence counter restarts after rebuild at the larger of the last durable page's head and
  one above the highest sequence number found by the scan.
* New journal pages after rebuild are numbered from the first missing number, with a new
  generation recorded in the anchor first. The anchor keeps the starting page of every
  generation back to the oldest live J.
* Rebuild takes the checkpoint copy named by the newest checkpoint record in the replayed
  journal, never a copy that has no durable record.
* A relocation superblock, like a host superblock, receives no program before a durable page
  names it.
* A dropped host slot keeps its S_low ring place until a later unit of its LBA commits. If that
  unit is dropped too, the place passes to the next one.
* A failed and re-placed host slot keeps its first sequence number in the ring until it commits.
* The rebuild scan reads every page of every block in the scan set. An unreadable or unwritten
  page is skipped, and the write in an unreadable slot is lost, so its LBA returns its previous
  copy.
* A superblock whose open record is durable but whose erase record is not comes back closed
  without summary, and a superblock with no durable open record comes back free. The second is
  safe only because of the rule on relocation superblocks above.
* A FLUSH covers the units acknowledged before it was accepted. A write is acknowledged when it
  takes its sequence number, and a deallocate when it commits.

Pipeline model
--------------

Contents
~~~~~~~~

The model has no mapping cache, so every request takes the miss path. Each rule firing is one
clock. In a clock one request may enter, and one DRAM event may happen (read data returns for a
miss entry, a write lands in DRAM, or a write response returns). Reads are answered with the DRAM
contents at the time the data returns, so a read issued after a write to the same beat can pass
it, as AXI allows.

Stage 1 compares the request's beat with the miss entries and the write-hold buffer as they stand
at the clock edge. Stage 2 acts on that result. A held beat serves the request from the buffer,
and a changed beat is marked to be written again. A beat with a miss entry takes the request on
its list, and stage 2 stalls when the list is full. Otherwise stage 2 allocates a miss entry,
stalling when none is free. A miss entry whose data has returned applies one attached request
per clock, in order, and emits its result. When its list is empty it frees itself, moving a
changed beat into the write-hold buffer and issuing its write, and it waits while the buffer is
full. A held beat keeps one write in flight. When the response returns, a beat changed in the
meantime is written again, and otherwise the entry is freed.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - constant
     - value
     - meaning
   * - NBEAT, EPB
     - 2, 2
     - DRAM beats and entries in a beat (three entries are used, two sharing beat 0)
   * - NVAL
     - 2
     - values an entry can take
   * - NMISS, NHOLD, NATT
     - 2, 1, 2
     - miss entries, write-hold entries, requests attached to one miss entry
   * - NREQ
     - 3
     - requests in a run (LOOKUP, UPDATE or CAS with any operands)

Properties
~~~~~~~~~~

Every request's result is compared with a reference that applies requests in arrival order. The
results of one entry must come out in arrival order, exactly once. At the end of a run DRAM must
equal the reference. A beat may have at most one miss entry, and never both a miss entry and a
write-hold entry. Stage 2 must never use a miss or write-hold entry that has been freed. Every
state before the end of a run must have a move.

Left out
~~~~~~~~

The mapping cache and its write-back buffer, the clean walk and checkpoint fence, SLVERR and
poison, the result stream's consumers, AXI IDs and quotas, and byte strobes (a write carries the
whole beat from the buffer, which is equal to what strobes would give because no other client
writes the table).

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - run
     - constants changed
     - states
     - time
     - result
   * - committed model (``make model``)
     - none
     - 170,704
     - 11 s
     - pass
   * - four requests
     - NREQ=4
     - 3,084,478
     - 162 s
     - pass
   * - compare in stage 1 only
     - S2_RECHECK=false
     - 7,898
     - under 1 s
     - two miss entries for one beat

Counterexample
~~~~~~~~~~~~~~

With S2_RECHECK false, a CAS of entry 1 and a LOOKUP of entry 0 (both in beat 0) enter on
consecutive clocks. The LOOKUP's stage-1 compare happens before the CAS allocates its miss entry,
so the LOOKUP allocates a second miss entry for beat 0. The two entries then apply their changes
to separate copies of the beat, and the later write loses the earlier change. The same stale
compare lets a request allocate a miss for a beat that moved into the write-hold buffer in the
clock between, whose read can return DRAM contents from before the write. The test is a
translation engine unit test with back-to-back requests to one beat, with read data returning on
the same clock as the second request, and with a request to a beat whose write is still in
flight.

Decisions for the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* Stage 2 compares again against the miss entries and write-hold entries changed in the
  previous clock (a forward from the allocate, free and move paths), so no request acts on a
  stale stage-1 result.
* A miss entry is not freed in a clock in which stage 2 attaches a request to it.
* A held beat has one write in flight. A change made while it is in flight is written after the
  response returns, and the entry is freed only on the response of a write that carries its
  latest data.
* A miss entry whose beat changed waits for a free write-hold entry before it frees, and stage 2
  keeps attaching to it meanwhile.
* Stage 2 stalls when a miss entry's list is full or no miss entry is free, and stage 1 stalls
  behind it.
