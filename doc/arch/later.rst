Units of later releases
-----------------------

The units below are specified here and are not built yet. The known-issues list in the README
names them. Until they exist, the top stands in for their channels: no maintenance victim is
offered, and a program failure holds its group. The journal core (see mft_journal) is built, and
its checkpoint and anchor sub-modules are not.

mft_wear
~~~~~~~~

Static wear leveling picks the closed superblock with the lowest erase count (a second tree)
when the spread between the highest and lowest erase counts exceeds ``WL_SPREAD``. A read that
completes with a corrected bucket at or above ``REFRESH_BUCKET`` sets its superblock's refresh
flag. With ``READ_DISTURB`` built in, a small on-chip write-back cache of per-block read counters
in DRAM flags refresh when a block reaches ``RD_LIMIT`` reads.

Journal checkpoints
~~~~~~~~~~~~~~~~~~~

Checkpoints copy table segments round-robin, one segment every ``CKPT_INTERVAL`` journal pages.
A copy records J, the next journal page, runs the translation engine's clean walk for the
segment, waits for responses to every table write issued before the walk ended, and programs the
table pages from DRAM through region handles. Its completion record is journaled when all its
pages are programmed. Each round also snapshots the superblock and bad-block tables. Journal
pages older than the oldest live J, and metadata superblocks holding only such pages, are erased
without relocation. The anchor, in two blocks of superblock 0 used alternately, is programmed
whenever the chain of live metadata superblocks changes and before a page is written to a newly
opened metadata superblock. It also records each new rebuild generation and its first page
number before any page of that generation is written.

mft_rebuild
~~~~~~~~~~~

Rebuild runs after reset when started by register:

1. Find the newest anchor record, the metadata chain and the current rebuild generation.
2. Read every metadata superblock of the chain plane by plane to the end of its blocks,
   skipping pages that fail, and index journal and checkpoint pages by page number in a DRAM
   array. A page of an older generation at or above the page number where a newer generation
   starts is ignored. Collect the newest complete copy of each segment.
3. Load the segments and set never-copied segments to UNMAPPED.
4. Replay journal pages in page-number order from the oldest J to the first missing number.
   Deallocate records at or above the last page's S_low also go into the array of step 5.
5. Scan every superblock of the last durable page's scan set with OOB-only reads, plane by plane
   to the end of the block, skipping pages that fail. Each trusted host slot with a sequence
   number at or above that page's S_low is written into a DRAM array indexed by its sequence
   number minus S_low.
6. Walk the array in order and apply each write or deallocate with UPDATE.
7. Recompute valid counts with a table walk, rebuild superblock states from the snapshot and the
   events, and mark open superblocks closed without summary.

The rebuild starts a new generation and writes the anchor before its first journal page. Every
journal page written until all step-6 records are durable carries the recovered S_low and scan
set in its header, so a second power cut during or just after rebuild finds the old superblocks
again. Only then do S_low and the scan set advance and ``ENABLE`` become possible.

The protocol model (see Protocol models) settled the rest of the rebuild's choices:

* The sequence counter restarts at the larger of the last durable page's sequence head and one
  above the highest sequence number the scan found.
* New journal pages start at the first missing page number, under a new generation. The anchor
  keeps every generation back to the oldest live J, and replay takes a page only if it belongs to
  the newest generation that starts at or below its number.
* Rebuild loads only a checkpoint copy named by a checkpoint record in the replayed journal.
* A superblock with a durable open record comes back closed without summary. One without a
  durable open record comes back free, which is safe because no group of it was programmed.
* A write whose only copy sits in an unreadable slot is lost, and its LBA returns the previous
  copy. The scan logs every unreadable page it skips.

mft_errh
~~~~~~~~

A program failure places the group's data and metadata slots again, with new sequence numbers,
in a group of the same stream that is sealed at once. A host slot whose LBA already has a later
unit holding a sequence number is dropped instead, and its command completes when that later
unit commits. The failed group keeps its place in the S_low ring until every slot it held has
committed or been dropped, and a dropped slot keeps that place until the later unit that replaces
it has committed (following the chain if that unit fails too), so a FLUSH never completes while
the data it covers is only in a failed group. Pads are dropped. Failed planes are marked grown
bad for the rest of the superblock, and their blocks are retired at its next erase.

An erase failure retires the block and replaces it from the plane's spares, and the spare is
erased. With no spare left, the plane is absent from that superblock. An uncorrectable host
read completes with a media error and is logged.
