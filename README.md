# Manaslu-FTL

Manaslu-FTL is a hardware flash translation layer for a 16-channel, 128-die enterprise TLC NVMe
SSD, written in SystemVerilog. It maps 4 KiB LBAs to NAND slots through a mapping table in DRAM,
places host writes in open superblocks as one-shot wordline groups, and schedules reads, programs
and erases on per-die queues. Garbage collection copies the live slots of victim superblocks
through the relocation stream and installs each copy by conditional update. An error handler
places the slots of failed programs again and replaces blocks whose erase failed, and a wear unit
offers refresh and wear-leveling victims. It never touches user data: host buffers travel as
buffer handles. The journal writes its pages, checkpoint copies and anchor to NAND, and power-loss
rebuild runs its seven steps at the top, but the block does not yet recover from every power cut
(see Known issues).

```
                 host commands / completions        AXI4-Lite, irq
                          |                               |
                    +-----v------+                  +-----v-----+
                    | mft_intake |                  | mft_regs  |--> configuration to all units
                    +-----+------+                  +-----------+
                          | units
                    +-----v------+   lookup, update   +-----------+   AXI4 256-bit
                    | mft_hazard |<------------------>| mft_xlate |<--> mft_axi <--> DRAM
                    +--+------+--+                    +-----+-----+
               reads   |      | writes, deallocates         | result stream
                       |  +---v-------+  superblocks  +-----v------+  victims   +--------+
                       |  | mft_place |<------------->| mft_blkmgr |<---------->| mft_gc |
                       |  +---+---^---+               +-----^------+            +---+----+
                       |      |   |  relocation slots       | free pool, spares     |
                       |      |   +-------------------------|-----------------------+
                    +--v------v--+                   +------+------+                |
                    | mft_sched  |<------------------| mft_rebuild |                |
                    |            |   erase jobs      +-------------+                |
                    |            |<-------------------------------------------------+
                    +-----+------+   relocation reads, victim erases
                          |
              16 channel operation queues and completions
```

Not drawn: `mft_errh` (program failures from placement, erase failures from the collector,
FORMAT and journal truncation, grown bad and spare entries into the block manager), `mft_wear`
(completion taps from the scheduler, maintenance victims to the collector) and `mft_journal`
(translation results and superblock events in, metadata slots to placement, naming, barriers and
the durable S_low out).

## Features

- Host command port with 128-bit descriptors (READ, WRITE, DEALLOCATE, FLUSH, FUA), validation
  of opcode, tag, count and range, splitting into 4 KiB units, 1,024 tags and completion records.
- Same-LBA hazard table with 16,384 unit records in two-choice hashed buckets and an overflow
  table. It keeps arrival order per LBA, lets a rewrite take its sequence number as soon as the
  earlier write has one, and issues commits in chain order. A unit that starts a new chain goes
  on a fast lane, so the table takes one unit per cycle while sequence reports arrive.
- Translation engine with LOOKUP, UPDATE and CAS, 48 misses in flight with requests merged per
  DRAM beat, a write-hold buffer, SLVERR poisoning and an optional 64K-entry 4-way write-back cache.
  Any other AXI error on a mapping read ends its command with INTERNAL_ERROR, and a failed write
  of a table beat is written again up to three times in a row.
- Placement over four streams (host hot, host cold, relocation, metadata) with 192 group buffers,
  one-shot TLC wordline groups filled stripe by stripe, sequence numbers, OOB with CRC-32C,
  per-die summary wordlines from DRAM staging, padding on FLUSH and idle, the S_low ring and a
  hot/cold classifier by the age of the replaced copy. A full superblock is closed at once,
  whether or not its stream has its next one. At or below `RESERVE` the metadata stream takes its
  next superblock only once its current one is full, and the relocation stream leaves the last
  free superblock to it while it has a data stripe still unplaced.
- Block manager with the superblock table, free pool and reserve, valid and erase counts from
  the translation result stream, block lists loaded from the block remap in DRAM with spares and
  absent planes, the reverse spare table, pipelined selection trees (greedy or cost-benefit with
  round-robin rescoring, and lowest erase count), victim claims and superblock commands for the
  collector, an exact valid-count recount after a poisoned entry, and a register readout.
- Garbage collector with a policy and a maintenance context, summary fetch through DRAM staging
  with an OOB-only fallback (each failed READ_OOB retried up to seven times), slot checks by
  LOOKUP, relocation through a private handle pool and the relocation stream with many slots in
  flight, installation by CAS, poisoning of uncorrectable copies, pacing of host writes by
  free-pool level, and an erase that waits for the journal barrier, a zero valid count and the
  read epoch to drain. Above `RESERVE` a policy
  victim that frees less than one group (four with the host idle) is given back, so a
  `GC_START` that the pool cannot reach pauses collection instead of moving the same data round,
  and at or below it one that frees no slot, so full victims do not drain the reserve.
- Wear unit that offers the collector's maintenance context refresh victims (reads with a high
  corrected bucket, flagged in the superblock table) ahead of wear victims (the lowest erase
  count once the spread exceeds `WL_SPREAD`), and, with `READ_DISTURB`, per-block read counters
  in DRAM behind a 16-beat write-back cache that flag refresh at `RD_LIMIT`. The counters'
  tap holds a completion rather than drop it, and a read of a spare block flags the superblock
  that the reverse spare table names.
- Die scheduler with per-die queues in a 4,096-entry descriptor RAM, class priority with aging,
  per-die limits, and op tags carrying a generation bit and the reset epoch.
- AXI4 manager with per-client quotas, 64 reads and 64 writes outstanding, and epoch-tagged IDs.
  Its channel registers have a reset of their own (`i_axi_rst_n`, low with the DRAM controller's
  port reset and at power-on), so a write with one half taken is finished through a reset of the
  block alone.
- Register file with geometry, windows, policies, 64-bit counters, an error log and an interrupt.
- Error handler: every data slot of a failed program group is placed again in a group of its
  stream sealed at once, with the failed group's S_low holder kept until its units commit. A host
  slot whose LBA already has a later write or deallocate is dropped instead, and its holder,
  handle and FUA completion wait for that later unit to commit. Failed
  planes are left out of placement for the rest of the superblock and marked grown bad in the
  block remap. A block whose erase fails during FORMAT, collection or journal truncation is
  replaced by an erased spare of its plane, or made absent when none is left, and its superblock
  returns to the free pool. A superblock left with no block reads retired and stays out of the
  pool with a log entry. Every remap entry the block writes is sent as a journal event.
- FORMAT: table initialisation, a read of the block remap, erase of every present block,
  reverse spare table fill, free-pool fill and the first anchor record, whose program ends
  FORMAT. The rebuild unit also runs the valid-count recount walk.
- Journal with records in application order in 4 KiB staging pages, page headers with S_low and
  the host scan set, metadata groups one at a time, superblock naming after a durable page,
  barriers and forced pages, checkpoint rounds behind clean walks (a copy at every sealed page
  while the free count is at or below `RESERVE`), snapshots, the anchor and
  truncation of metadata superblocks. The anchor record lists every plane of a chain superblock
  whose block is not its own, so rebuild reads the chain from NAND alone. A failed anchor erase
  or program moves the record to the other anchor block, and with both blocks failed the block
  ends in the failed state.
- Power-loss rebuild in seven steps, run in order by one sequencer that hands the new generation
  to the journal. Replay applies the grown bad block and block retired records over the
  block-remap snapshot, so replaced blocks stay out of use after a rebuild. Replay's own
  UPDATEs are not journaled again, a failed remap read of the reverse spare table rewrite ends
  the rebuild in the failed state, and the sequence restart lies above every metadata and anchor
  number read on NAND.

Build options of `mft_top`: `MAP_CACHE`, `HOT_COLD` and `READ_DISTURB`, each 1 by default, and
`SCAN_ENTRIES`, the rebuild's scan array (16,777,216 entries, 131,072 in the top-level tests). The four
shipped builds are the default and each option set to 0 alone, and every one is linted,
elaborated and tested.

The specification is in `doc/`: `interface.rst` (ports, formats, registers, ordering),
`architecture.rst` (units and the channels between them), `design_review.rst`, `models.rst`
(protocol models) and `test_plan.rst`. Software sees the block through `include/mft_regs.h`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Read translation, no cache hits, 150-cycle DRAM, default build | 1 per 4 cycles | 1 per 3.23 cycles | `make test` (test `top_default`, case `xlate_rate`) |
| Read translation, build without the cache | 1 per 4 cycles | 1 per 3.24 cycles | `make test` (test `top_nocache`, case `xlate_rate`) |
| Read translation at the unit, default / without cache | 1 per 4 cycles | 1 per 3.30 / 3.28 cycles | `make test` (tests `xlate`, `xlate_nocache`) |
| Commit rate beside it at the unit (DR-15), default / without cache | reported | 0.128 / 0.132 per cycle | `make test` (tests `xlate`, `xlate_nocache`) |
| Hazard table unit rate with one sequence report per write | 1 unit per cycle | 9,216 writes in 9,215 cycles, no stall | `make test` (test `hazard_fill`) |
| Uncommitted random-LBA writes the hazard table holds before it fills | 9,216 (all group-buffer slots) | 11,701 | `make test` (test `hazard_fill`) |
| Fill and three overwrite passes with collection, default build, invariants checked | reported | 16,002 slots relocated, 2,200 block erases | `make test` (test `top_default_gc`) |
| Write amplification, uniform overwrite at 7% over-provisioning, steady state | within 3% of the reference model | not measured on the 1,000-superblock drive: after the fill (done at cycle 18,685,084, 41 minutes) a host write waits past the run's 500,000-cycle watchdog early in the warm-up (cycle 20,358,170) with no NAND job outstanding | `make wa` |
| Reference model alone on the same drive and trace, steady run's window against the next four | one steady state (within 1.5%) | 10.648 against 10.653 (0.05%), and 10.652 over the whole second pass | `make test` (test `top_default_wa_model`) |
| The same over the first 0.05 pass after the fill on 144 superblocks, not steady state | within 3% of the reference model | not measured: a host write waits past the case's 500,000-cycle watchdog early in the window (cycle 3,204,369); in the last full run before the present repairs 20.036 against 5.994 (234.28%) | `make test` (test `top_default_wa`) |
| Write amplification, 80/20 trace, with and without the stream split | lower with the split | missed: 15.285 with the split against 10.869 without (reference model 7.227 and 6.688); both runs end the trace | `make test` (tests `top_default_skew`, `top_nohotcold_skew`) |
| Reference model alone on the same 80/20 trace and drive | lower with the split | missed: 6.884 with the split, 6.386 without over the comparison's window, 6.906 and 6.306 over the second pass | `make test` (test `top_default_skew_model`) |
| Largest host wait for placement in steady state | 50,000 cycles | missed: a host write still waits past the case's 500,000-cycle watchdog early in the warm-up (cycle 1,335,839), with the free pool at or below `RESERVE` and the collector relocating fill victims that free about as much as they take | `make test` (test `top_default_wait`) |
| Power cuts at seeded random cycles, each followed by REBUILD and a read of every LBA | 200 cuts, no flushed write lost, no stale or foreign data | not met: every one of the 16 parts of 50 cuts runs all 50 cuts with no LBA lost, stale or foreign; 12 of the 16 parts pass in the last fresh-clone run of `make ci` (all four of the default build and of the build without read-disturb counters, `top_nocache_power`, and `top_nohotcold_power`, `_2` and `_4`), and `top_nocache_power_2`, `_3` and `_4` and `top_nohotcold_power_3` fail the quiet-point check with a victim holding mapped slots at an empty pool (see Known issues); directed cases that pass through rebuild with no lost, stale or foreign LBA: `top_default_power_qd1`, `_anchor_chain`, `_ckpt_start`, `_ckpt_pages`, `_ckpt_record`, `_drop_ring`, `_grown_bad`, `_meta_fail`, `_reloc_open`, `_reset_stale`, `_slow_die`, `_truncation`, `_unreadable`, `_victim_erase`, `_format_spares`, `_reset_half_write`, and `top_default_weak_meta_spare`, `_anchor_program`, `_anchor_erase`, `_anchor_both`, `_remap_slverr`, `_ckpt_copies` | `make test` (tests `top_default_power`, `top_nocache_power`, `top_nohotcold_power`, `top_nord_power` and their parts `_2`, `_3` and `_4`, 50 cuts each) |
| Worst setup slack, default build, ASAP7 slow corner, 320 MHz, ideal clock | 0 ps or more | missed: -258.3 ps in the last run (journal anchor chain head to its list count), -125.6 ps in the run before it on the same RTL but the hazard table's banked RAMs; -393.7 ps before the timing and RAM changes, and runs on nearly the same RTL differ by up to about 300 ps on one path | `make synth` |
| The same, synthesis estimate with clock tree and placement | 0 ps or more | missed: -97.7 ps in the last run (-32.2 ps in the run before it) | `make synth` |
| Standard cells, flip-flops, macros | reported | 996,804 cells, 208,180 flip-flops and 1,192 macros in the last run, against 936,173, 191,176 and 2,800 before the RAM changes below (per unit below) | `make synth` |
| Units laid out on ASAP7 at 320 MHz, slow and fast corners, every net routed, no router DRC violation | no negative setup or hold slack | met on 7 of 13 units, 6 units not laid out (see Layout) | `make pnr` |
| Routed netlists against their RTL | proved equal | 6 of 7 proved equal, the check of `mft_gc` not finished | `make pnr` |
| Synthesized netlist from unknown values through reset | every control output known | met, on a 936,173-cell netlist of `make synth` | `make gate` |
| Synthesized netlist in a top-level test | passes | not run | |
| Mutants in CI | 30 drawn, at most 2 waived | 64 killed, 4 proved equivalent, 2 waived (70 rows run, 2 rows of the rebuild scan not in the run), in a fresh-clone run of `make ci` in which m055 still survived and was then proved alone | `make mutants` |
| Bounded proofs of `make formal`, from reset | every property proved at its stated depth | hazard ordering with drop queries to depth 23 (71 s of CPU), relocation handle ownership to depth 20 (24 s), translation engine with response accounting to depth 15 (309 s), one-port FIFO store to depth 20 (about 60 s); with both harness runs in the simulator, 6.7 CPU-minutes and 8 minutes at a machine load of about 20 on 8 cores | `make formal` |
| Line and branch coverage of the RTL, in the simulator's line points (one a statement block) and branch points, each source location counted once | 90% of lines and of branches, every cover point of the test plan hit | 98.5% of line points (2,033 of 2,064) and 97.8% of branch points (3,343 of 3,418), all 20 cover points hit, over the unit tests and 16 top-level tests of the default build (`top_default`, `_gc`, `_power_qd1`, `_err_program`, `_err_strays`, `_err_read`, `_err_log`, `_err_meta`, `_err_summary`, `_err_erase`, `_weak_remap_slverr`, `_refresh`, `_read_disturb`, `_wear`, `_grown_bad`, and `_wait`, which alone reaches the host stream at the reserve), without the power parts and the other builds, and before the CRC table functions were excluded (10 missed points in the figures). A coverage build simulates at about half the speed of a plain one in CPU time (`power_qd1` 6,497 against 13,225 cycles per second, `gc_fill` 6,246 against 12,522, each pair side by side at a load of about 20 on 8 cores). `make ci` runs its tests without coverage | `make test COVERAGE=1`, then `make coverage` |
| Top-level simulator speed, default build, in cycles per second of the run's own CPU time | reported | before and after the joined assertions and the scheduler's direct slot indexing, each pair run side by side at a machine load of 11 to 12 on 8 cores: power drive (`power_qd1`, 307,887 cycles) 6,410 before and 7,810 after; collector fill (`gc_fill`, 973,819 cycles) 6,980 before and 8,400 after; first five cuts of a power part (`power_cuts`, seed 1, 962,362 cycles), run apart at a load of about 17: 7,250 before and 8,610 after. Single runs vary by up to a third with the load | simulator of `make build-top_default` run with the arguments of tests `top_default_power_qd1`, `top_default_gc` and `top_default_power` (with `+cuts=5`) |
| Time of `make ci` on 8 cores, from a fresh clone | 10 minutes (aim; half an hour with coverage, proofs and mutants) | missed: 62 minutes (3,729 s) in the last fresh-clone run on 8 cores, which had 23 more top-level tests than the run before it (54 minutes) and preceded the last rebuild and placement repairs | `.ci/run` |

A profile of the power drive, in a build that names its functions by module, put about 30% of the
simulator's time in the check, made once for
every concurrent assertion on every cycle, that the assertion is enabled. The top level then
carried about 4,400 concurrent assertions, about 1,400 of them in the round-robin arbiters (one
fairness check for each requester) and about 1,500 in the FIFOs. These checks are now written as
a few properties over packed vectors with the same meaning, which leaves about 1,700 in all.
The testbench takes about 3% of the time. The design is simulated at its full size (16 channels,
128 dies, 640 scheduler tag slots) whatever geometry a test programs.

Link-time optimization, which could inline the enable check, made the power drive slower (over
66 s of CPU time against 40.5 s for the same run beside it). With `-O2` for the generated code,
one of its two compile units took over 7.5 minutes of CPU time, against about 4 minutes for the
whole `-O1` build, so it was stopped unmeasured. Simulator threads were not measured again,
because `make -j` already keeps every core busy with tests. The build keeps one thread and `-O1`.

Most simulated cycles of a power part go to rebuild. In the first 12 cuts of seed 2 (2,356,215
cycles) they were split as follows.

| Phase | Cycles | Share |
| --- | ---: | ---: |
| Rebuild after each cut (about 158,000 each) | 1,893,811 | 80% |
| Quiet point after the last cut | 215,516 | 9% |
| Read sweeps | 96,097 | 4% |
| Traffic up to each cut | 85,780 | 4% |
| Bring-up and FORMAT | 65,011 | 3% |

A rebuild of `top_default_power_qd1` now takes 46,560 cycles, against 69,632 before (measured
with temporary prints, not committed). The chain read clears the journal page index while it visits
the chain (29,983 to 19,874 cycles), the record pass and replay read a page only up to its last
record (9,533 to 4,736 for the record pass and segment load), the superblock states count present
planes during the scan (3,574 to 60 after it), and steps 4 to 6 start while the anchor record is
written. The chain read and the scan are now bound by NAND read time, and the recount walk by the
block manager's 64-LBA window (about 2.6 cycles an LBA). The longest rebuild of the first five
cuts of `top_default_power` fell from 120,411 to 77,872 cycles.

Each rebuild cleared the whole scan array at one beat a cycle, SCAN_ENTRIES / 4 beats (32,768 in
the top-level test build). It now clears the array in steps of 256 beats only as far as the
entries of that rebuild reach, which brought the rebuild of the 50-cut part with seed 2 from
128,986 to 98,104 cycles a cut on average (longest 158,624 and 122,162), measured with the
phase line of test `top_default_power_2` (the cuts differ after the first, because the timing
moves). A part of 50 cuts runs about 6 to 10 million cycles, so at 8,000 to 11,000 cycles per
second it needs 10 to 20 minutes of one core.

The top-level figures use the reduced geometry of the top-level harness (2 channels of 2 dies,
12 pages per block, 16 superblocks, 2 spares, MAX_LBA 262,144 for the translation case) and its
NAND times (read 200, program 1,500, erase 1,000 cycles). The collector's fill runs use 28
superblocks and NAND times of 50, 400 and 300 cycles, the uniform write-amplification runs 2
channels of one die and 48 pages per block, with 1,000 superblocks in `make wa` and 144 in `make
test`, the skew runs 64 superblocks at 25%
over-provisioning and the placement-wait run 48 superblocks, as the test plan states. The
power-loss runs use 20 superblocks, MAX_LBA 1,024 and NAND times of 50, 600 and 600 cycles. The
80/20 figures were taken after greedy changed to the most free slots and before the journal was
connected. The synthesis figures are those of the whole design as it stands, but the tool's
result moves from run to run: between two runs whose RTL differed only in the collector's handle
pool and the rebuild's read stage, the worst paths into the journal and the scheduler moved by
155 ps and 112 ps.

Worst path into each unit from the last run of `make synth` (ideal clock, slack in ps):

| Unit | Slack | Path |
|---|---|---|
| `mft_journal` | -258.3 | anchor chain head to its list count |
| `mft_xlate` | -139.2 | front fill slot to the slot candidate |
| `mft_rebuild` | -54.7 | scan sequence floor to the scan index |
| `mft_blkmgr` | +35.6 | journal sequence head to the score age difference |
| `mft_sched` | +76.5 | rebuild phase to the queue count |
| `mft_intake` | +78.9 | completion event to the completion records |
| `mft_regs` | +82.5 | counter to counter |
| `mft_place` | +99.0 | classifier stamp to the age |
| `mft_wear` | +111.7 | counter line valid to the write-back request |
| `mft_gc` | +121.0 | AXI read ID to the scan item queue |
| `mft_hazard` | +199.4 | table event to the free list store |
| `mft_axi` | +288.5 | rebuild scan FIFO to the write slot |
| `mft_errh` | +741.9 | event head to the event RAM |

Flip-flops and macros per unit from the last run of `make synth`, counted by instance name, beside
the figures of the run before the deep FIFOs moved to one-port SRAM, the
narrow 1R1W RAMs were folded into register-file rows and the hazard table's RAMs were banked. The
netlist is flat, and 788,624 of its 996,804 cells are combinational cells without a unit name, so
each of those is counted in the unit of the nearest named register or macro in its fan-out (a
breadth-first walk back from every named cell), which makes the cell split approximate. Cells
that reach no named cell, such as those that drive only the block's outputs, are not attributed. RF marks a `fakeregfile` macro (1R1W) and SRAM a
`fakeram7` macro (one port).

| Unit | Cells | Flops before | Flops | Macros before | Macros |
|---|---:|---:|---:|---|---|
| `mft_hazard` | 89,456 | 10,522 | 22,712 | 1,280 RF 128x64 | 64 SRAM 2048x39, 16 SRAM 256x256 |
| `mft_place` | 103,103 | 21,577 | 21,571 | 438 RF 128x64, 2 RF 64x64, 96 RF 32x46 | 380 RF 128x64, 2 RF 64x64 |
| `mft_xlate` | 105,002 | 16,708 | 16,706 | 294 RF 128x64 | 294 RF 128x64 |
| `mft_sched` | 126,985 | 27,141 | 28,060 | 160 RF 128x64, 96 RF 32x46 | 120 RF 128x64, 48 RF 64x64, 1 SRAM 2048x39 |
| `mft_blkmgr` | 39,207 | 8,545 | 8,671 | 246 RF 128x64, 4 RF 32x46 | 122 RF 128x64, 2 RF 64x64, 2 SRAM 256x32 |
| `mft_rebuild` | 133,704 | 29,840 | 32,402 | 48 RF 128x64, 8 RF 64x64, 36 RF 32x46 | 24 RF 128x64, 8 RF 64x64, 36 RF 32x46, 1 SRAM 256x256, 6 SRAM 256x32 |
| `mft_gc` | 139,050 | 31,222 | 31,223 | 20 RF 128x64, 18 RF 32x46 | 19 RF 128x64, 2 RF 64x64, 14 RF 32x46 |
| `mft_intake` | 20,385 | 4,789 | 4,790 | 16 RF 128x64 | 12 RF 128x64 |
| `mft_journal` | 106,100 | 21,907 | 22,453 | 14 RF 128x64 | 6 RF 128x64, 3 SRAM 256x32 |
| `mft_wear` | 39,331 | 10,100 | 10,344 | 16 RF 128x64 | 4 SRAM 256x32 |
| `mft_errh` | 10,017 | 1,385 | 1,782 | 8 RF 128x64 | 6 SRAM 256x32 |
| `mft_regs` | 29,252 | 5,099 | 5,103 | none | none |
| `mft_axi` | 13,249 | 2,341 | 2,341 | none | none |
| Top level and stray names | 80 | 0 | 22 | none | none |
| Not attributed | 41,883 | | | | |
| Total | 996,804 | 191,176 | 208,180 | 2,800 | 1,192 |

Most of the remaining register files hold tables that are read and written in the same cycle:
the slot tables of placement (288), the mapping cache (288) and the scheduler's descriptor and
link RAMs (96). Each needs a banking or time-sharing scheme of its own unit before it can move to
one-port SRAM.

The hazard table's static and state records, links and buckets sit in eight one-port sub-banks
each, with a small write buffer per RAM for the reads and writes of one cycle that meet in one
sub-bank. This took the unit from 688 macros to 80 at its full rate, but added 11,494 flip-flops
and about 52,000 cells. The write buffers hold 5,862 of the new flip-flops. Another 5,544 are
the registers in which the one-port wrapper keeps each sub-bank's last read, which the hazard
table never uses, because it takes every read in the cycle after it.

Large RAMs map to the ASAP7 register-file and SRAM macros through the RAM wrappers, and the macro
libraries exist only at the typical corner, so macro timing is not at the slow corner.

### Layout

The whole block is far past what one layout run takes (about a million cells in `make synth`), so `make
pnr` lays it out unit by unit, one unit at a time. Each unit is synthesized alone from the file
list in `syn/`, with the parameters that the top gives it in the default build, and laid out by
the stock OpenROAD-flow-scripts flow on ASAP7 from the one config in `pnr/config.mk` and the
block's constraints in `syn/mft_top.sdc`. Every port of a unit therefore gets the block's port
budgets (input and output delays of 30% of the period at most and 5% at least), and the clock is
320 MHz with 50 ps of uncertainty. Timing is signed off at the slow corner WC (SS, 0.63 V,
100 °C) and the fast corner BC (FF, 0.77 V, 25 °C). The router's DRC count is that of the last
detailed-routing pass, and a net counts as routed when it has wire. Each routed netlist is proved
equal to the unit's RTL, with the RAM macros compared at their pins. `pnr/check_reports.py` reads
the reports of each unit and fails on a missing value, a negative slack, a DRC violation, an
unrouted net or a netlist that was not proved equal.

The layouts below were made from the RTL as it stood before the timing, journal and collector changes
that are now in the design, and have not been repeated on it.

Cells are the routed unit's standard cells without fill and tap cells, and the area is that of
the standard cells and macros. Slacks are in ps.

| Unit | Cells | Macros | Area (um²) | Setup WC | Setup BC | Hold WC | Hold BC | DRC | Unrouted | Equivalence |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|
| `mft_axi` | 18,578 | 0 | 2,112 | +692.2 | +971.1 | +32.1 | +17.9 | 0 | 0 | equivalent |
| `mft_errh` | 12,087 | 8 | 3,639 | +984.5 | +1096.0 | +69.9 | +11.8 | 0 | 0 | equivalent |
| `mft_intake` | 32,947 | 16 | 8,481 | +301.3 | +743.2 | +50.4 | +11.2 | 0 | 0 | equivalent |
| `mft_regs` | 56,718 | 0 | 7,175 | +656.4 | +987.2 | +43.3 | +18.6 | 0 | 0 | equivalent |
| `mft_wear` | 67,660 | 16 | 12,746 | +445.3 | +1392.2 | +83.6 | +13.4 | 0 | 0 | equivalent |
| `mft_journal` | 185,390 | 14 | 25,709 | +142.4 | +739.4 | +40.5 | +12.7 | 0 | 0 | equivalent |
| `mft_gc` | 244,673 | 38 | 36,271 | +44.9 | +1041.4 | +31.9 | +3.0 | 0 | 0 | not finished |

The clock uncertainty of 50 ps applies to hold as well, so nearly every register-to-register
path without logic needs hold buffers at the fast corner. In the larger units the flow's own hold
repair stops at its limit of buffers (20% of the instances), so `pnr/hold.tcl` runs a second hold
repair after clock tree synthesis with a limit of 60%. The rows of `mft_journal` and `mft_gc`
were laid out with it, the others before it was added. Without it, `mft_journal` stopped after
29,796 hold buffers and missed hold at BC by 7.3 ps and setup at WC by 43.6 ps, because the hold
buffers took setup slack, and `mft_gc` missed hold by 16.1 ps at BC after 38,582 hold buffers.
The equivalence check of `mft_gc` had not ended when the run was stopped (30 minutes on the
layout without the second repair, 10 minutes on the layout above).

These units were not laid out, for lack of time in the run, largest last as planned:
`mft_rebuild` (92 register-file macros), `mft_blkmgr` (250), `mft_sched` (256), `mft_xlate`
(294), `mft_place` (536) and `mft_hazard` (1,280). `PNR_UNITS` names the units that
`make pnr` runs, by default those laid out above.

Paths into and out of the register-file macros are timed with the same typical-corner macro
figures at both corners. The 128x64 register file's abstract places its M4 supply rectangles
24 nm from the corners of the signal pins beside them, where its two siblings leave 72 nm, and no
wire onto such a pin meets the M4 corner spacing. Layout reads a copy of that abstract with the
siblings' spacing (the supply rectangles start at 0.096 um).

`make gate` runs a netlist of `make synth` from unknown values in the four-state simulator, with
the ASAP7 cell models and the macro models of `dv/models`. It holds reset for 16 cycles with every
input idle and known and checks that every valid and ready output is low after the first clock
edge in reset, that every valid, ready and interrupt output is known in each of the 200 cycles
after it, and that `o_axi_rready`, `o_axi_bready` and every `o_ch_cpl_ready` are high from the
second clock edge after reset ends. The same testbench without reset shows unknown outputs and fails.

## Building and testing

The test command is `make ci`, which runs `make lint`, `make test` and `make elab` in order with `make formal` beside
them, then `make mutants`:

- `make lint`: Verilator `-Wall` and slang on each shipped build, with the waivers and their
  reasons in `rtl/lint_waivers.vlt`.
- `make test`: every unit and top-level test, on fixed seeds. It ends with a line
  `N passed, N failed`. A test in the known-issues list runs, and its failure is waived only when every
  failure line of its log matches a failure that its line names (see `dv/README.rst`).
  The longest runs start first, and each build's 200 power cuts run as four tests of 50 cuts
  with seeds 1 to 4 (`top_<build>_power`, `_power_2`, `_power_3` and `_power_4`), so that
  `make -j` spreads them over the cores.
- `make elab`: the synthesis tool's lint of the whole design on each shipped build, refusing
  latches, combinational loops and undriven or multiply driven nets.
- `make formal`: the SymbiYosys proofs in `dv/formal`, each bounded at the depth given in the
  table above, and a random run of each proof harness that has a simulation file list, with its
  properties as concurrent assertions.
- `make mutants`: one-line RTL faults from `dv/mutants/mutants.tsv`, each planted in a copy of
  the RTL and run against the test named in its row.

Outside CI, `make test COVERAGE=1` builds every test with line, branch and cover-point coverage and
`make coverage` merges and reports it (`dv/coverage`), `make model` runs the Murphi
models in `dv/murphi`, `make wa` the steady-state write-amplification run in `dv/measure`, and
`make synth` synthesizes the full-size default build with the
constraints in `syn/` and prints the slack table above. `make pnr` lays out the units named in
`PNR_UNITS` (see Layout above), and `make gate` runs the netlist of `make synth` through reset. `.ci/run` installs what the targets need and calls `make ci`. The tools
used for synthesis, simulation and equivalence, and which step runs on which tool, are listed in
`tools/README.rst`. `dv/README.rst` describes how tests are added.

## Known issues

The known-issues list is `dv/known_issues.txt`: features not built yet, missed targets and
failing tests, a line and a reason each, and for each failing test the failures it is known for.

Two listed tests are regressions from a passing state. `top_default_power_2` and
`top_nocache_power` passed all 50 cuts before the shorter rebuild, and now run all 50 cuts with no
LBA lost, stale or foreign but fail the quiet-point check with a victim holding mapped slots.
