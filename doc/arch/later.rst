Units of later releases
-----------------------

Power-loss rebuild is specified here and is built only in part. The journal (``mft_journal`` with
its checkpoint and anchor sub-modules) is connected at the top and writes its pages, checkpoint
copies and anchor records to NAND, but rebuild hands it no new generation and no hold yet, so it
always starts from FORMAT. A REBUILD start is answered with a fatal pulse.

Of the rebuild steps below, step 1 (``mft_rebuild_anchor``), step 2 and the record pass of step 3
(``mft_rebuild_meta``, ``mft_rebuild_records``, described with the checkpoint sub-modules), steps 4
to 6 (``mft_rebuild_power``) and the superblock states of step 7 (``mft_rebuild_states``) are built
with unit tests of their own. The segment load of step 3, the sequencing of the steps inside
``mft_rebuild``, the hand-over of the new generation to the journal and the connection at the top
are not built.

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
