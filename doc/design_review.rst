=============
Design review
=============

The plan was reviewed before design work by reviewers who took no part in it and had only the
requirements and the plan. Each row gives a case that broke the plan, its severity, the fix now
in the specification, and the test or run that covers it. A covering test that does not exist
yet is marked "not yet written", with the unit it waits for. A covering test that exists but does
not pass yet says so, and its reason stands in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 6 38 12 26 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-01
     - A closed metadata superblock has no mapped slots, so its valid count of 0 makes it the
       first victim. It is erased while the anchor chain still lists it.
     - Data loss
     - Metadata superblocks and superblock 0 never enter the selection trees and are reclaimed
       only by journal truncation.
     - Top-level test ``top_default_power_anchor_chain`` (case ``power_anchor_chain``), with the
       check of every metadata superblock erase against the durable checkpoint records that all
       power-loss tests run.
   * - DR-02
     - A read translated to a victim waits on a busy die while a deallocate empties the victim,
       and the erase overtakes the read.
     - Corruption
     - The erase decision flips the read epoch and waits until the old epoch's reads are done.
     - Case ``gc_slow_die`` of the top-level test ``top_default_corner``: host reads of a victim's
       last live slot held on its die while a FUA overwrite empties it.
   * - DR-03
     - A deallocate that empties a victim sits in an unsealed journal page. The victim is erased
       and power is cut, so rebuild maps the LBA into erased blocks.
     - Corruption after power loss
     - The erase waits until the page holding the last record appended by then is durable,
       forcing it.
     - Top-level test ``top_default_power_victim_erase`` (case ``power_victim_erase``): power cut
       between the erase of a victim emptied by deallocates and the next journal program. Does not
       pass yet.
   * - DR-04
     - A checkpoint copy records J before its clean walk writes back a dirty line, so the copy
       holds the old entry once the covering journal page is truncated.
     - Data loss after power loss
     - The copy waits for responses to every table write issued before the walk ended.
     - Top-level test ``top_default_power_truncation`` (case ``power_truncation``): checkpoints
       under hot rewrites with the cache, power cut after truncation.
   * - DR-05
     - A unit counted as committed before its delta reaches staging lets a page header's S_low
       pass a record that lands in a later page.
     - Flushed write lost
     - A unit commits only when its record has entered journal staging.
     - Top-level test ``top_default_power_flush_edge`` (case ``power_flush_edge``): power cuts
       around FLUSH completion, and the 200 cuts of ``top_default_power``, ``top_nocache_power``,
       ``top_nohotcold_power`` and ``top_nord_power`` (case ``power_cuts``). None of these passes
       yet.
   * - DR-06
     - A failed group's numbers are retired, S_low passes the flush head and FLUSH completes
       before the re-placed slots are programmed.
     - Flushed write lost, or hang
     - The failed group keeps its ring place until every slot has committed or been dropped, and
       re-placed slots go into a group sealed at once.
     - Unit test ``place``: program failures on random planes under FLUSH, with S_low checked
       against every uncommitted unit, which passes. Top-level test ``top_default_power_drop_ring``
       (case ``power_drop_ring``): program failure under an outstanding FLUSH, then power cut.
   * - DR-07
     - A metadata program failure leaves a hole in the journal pages, and rebuild stops at the
       first unwritten page of the failed plane.
     - Data loss
     - Rebuild reads each metadata superblock to its written end and indexes pages by number.
     - Top-level test ``top_default_power_meta_fail`` (case ``power_meta_fail``): metadata
       program failure, power cut, rebuild, with the check that the first journal page of the new
       generation is the first page missing on NAND.
   * - DR-08
     - A completion or AXI response from before a reset matches a new request with the same tag
       or ID.
     - Corruption or hang
     - Op tags and AXI IDs carry a reset epoch, and other-epoch responses are dropped and counted.
       Completion and response channels are ready whenever out of reset.
     - Unit test ``sched`` (other-epoch, unknown, retired and duplicate tags), and the cases
       ``drops`` and ``reset`` of the top-level tests ``top_*`` (stale completions and AXI
       responses after a reset, then FORMAT), which pass. Top-level test
       ``top_default_power_reset_stale`` (case ``power_reset_stale``): a block reset with NAND
       jobs and DRAM reads in flight, whose responses arrive under the new epoch during rebuild.
       It does not pass yet.
   * - DR-09
     - The first group of a new host superblock waits for a durable page naming it, while that
       page seals only when full.
     - Hang
     - Any wait on a durable page forces it, and the next host superblock is taken a stripe early.
     - Case ``basic`` of the top-level tests: write, then read and FLUSH right after FORMAT,
       under the cycle watchdog. Top-level test ``top_default_power_qd1`` (case ``power_qd1``):
       the same at queue depth one across four host superblocks and after a rebuild. Unit test
       ``journal``: every naming, barrier and forced page is answered under sparse traffic only
       because the page it waits for is sealed on demand.
   * - DR-10
     - A slow last group of one superblock while two more fill above S_low needs more scan-set
       places than the plan allowed.
     - Flushed write lost
     - Eight places, and a host stream waits to open a superblock while all are taken.
     - Unit test ``journal`` (phase with S_low held): host namings wait while all eight places
       are taken, and no page drops a superblock before S_low passes its close stamp. Top-level
       test ``top_default_power_slow_die`` (case ``power_slow_die``): one die held slow, nine host
       superblocks programmed past it, power cut, with the check of the last replayable journal
       page's scan set that every power-loss test makes at a cut.
   * - DR-11
     - A rewrite of a hot LBA waits for the earlier write's program and commit.
     - Placement wait target missed
     - A later unit takes its sequence number once the earlier one has one, and commits after it.
     - Unit test ``hazard`` (hot-LBA rewrite bursts) and case ``random`` of the top-level tests.
       The placement wait is measured by ``top_default_wait``.
   * - DR-12
     - A fully valid wear victim adds its whole capacity to pacing per host slot.
     - Placement wait missed, or hang
     - A separate maintenance context outside pacing, limited to ``MAINT_SHARE``.
     - Top-level test ``top_default_wait`` (case ``place_wait``), which sets ``WL_SPREAD`` to 2 in
       steady state, so that wear victims run beside the policy victims.
   * - DR-13
     - Cost-benefit leaves keep the age they had at their last change.
     - Write amplification
     - Idle tree slots rescore one leaf each, round-robin.
     - Unit tests ``blkmgr_select``, ``blkmgr_select_odd`` and ``blkmgr_select_full``: after the
       sequence head jumps, an old superblock with few valid slots must overtake a new one with
       many once no update has been taken for ``LEAVES + ROOT_LATENCY`` cycles.
   * - DR-14
     - A hashed hot/cold bitmap sees almost no recurrence at full capacity.
     - Hot/cold target missed at product size
     - Classify by the open stamp of the superblock holding the replaced copy.
     - Top-level tests ``top_nohotcold_skew`` and ``top_default_skew`` (case ``wa_skew``): the
       80/20 trace must give a lower write amplification in the default build.
   * - DR-15
     - Miss entries held until the write response carry too few commits per cycle.
     - Budget unreachable
     - Miss entries free on data return, changed beats wait in the write-hold buffer.
     - Unit tests ``xlate`` and ``xlate_nocache``, which measure the commit rate beside the
       read-translation figure.
   * - SR-1
     - Rebuild's recovered writes are journaled in pages whose header S_low and scan set no
       longer reach the old superblocks. A second power cut then loses flushed writes.
     - Flushed write lost
     - Pages written until every recovered write is durable carry the recovered S_low and scan
       set, and ``ENABLE`` waits for that point.
     - Top-level test ``top_default_power_second_cut`` (case ``power_second_cut``): power cut
       during rebuild's first journal program and just after a FLUSH that follows ENABLE. Does not
       pass yet.
   * - SR-2
     - A relocation superblock programmed before its open record is durable is taken as free
       after a power cut and programmed again without an erase.
     - Data loss
     - Relocation superblocks are named by a durable page before their first program, like host
       superblocks.
     - Top-level test ``top_default_power_reloc_open`` (case ``power_reloc_open``): power cut
       after the first relocation group of a new relocation superblock. Does not pass yet.
   * - SR-3
     - A failed write dropped because a later write holds a number leaves the S_low ring, and
       FLUSH completes before the later write is on NAND.
     - Flushed write lost
     - A dropped slot keeps its ring place until the unit that replaces it has committed.
     - Top-level test ``top_default_power_drop_ring`` (case ``power_drop_ring``): program failure
       of a superseded write under FLUSH, then power cut.
   * - SR-4
     - The recovery scan stops at the first unreadable page and misses later flushed writes.
     - Flushed write lost
     - The scan reads each plane to the end of its block and skips pages that fail.
     - Unit test ``rebuild_power`` (unreadable slots below later writes of the scan set, every slot
       read to the end of its block), which passes. Top-level test
       ``top_default_power_unreadable`` (case ``power_unreadable``): uncorrectable page below
       flushed data in its block, power cut, and a LOG_SCAN_SKIP entry for that page.
   * - SR-5
     - A torn metadata group leaves readable pages past a hole, and a restarted numbering mixes
       old and new pages at the next rebuild.
     - Corruption after power loss
     - Page headers carry a rebuild generation whose start page the anchor records, and replay
       ignores older-generation pages from that number on.
     - Top-level test ``top_default_power_torn_meta`` (case ``power_torn_meta``): torn metadata
       group, rebuild, second power cut. Does not pass yet.
   * - SR-6
     - With 2,048 four-way buckets and about 6,000 uncommitted writes, one bucket fills and intake
       stalls for a program time.
     - Placement wait target missed
     - 16,384 unit records, two-choice buckets and a small overflow table.
     - Unit test ``hazard_fill``: at default sizes the table holds 11,701 uncommitted writes
       with random LBAs before it fills, above the 9,216 group-buffer slots, and takes the first
       9,216 in as many cycles while one sequence report arrives per write. Unit tests ``hazard``
       (a full bucket stalls intake and resumes) and ``hazard_full`` (default sizes).

Rows SR-1 to SR-6 come from a second reading of the plan. Each was worked through the plan and
held there.
