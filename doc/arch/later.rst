Units of later releases
-----------------------

Power-loss rebuild is specified here. The journal (``mft_journal`` with
its checkpoint and anchor sub-modules) is connected at the top and writes its pages, checkpoint
copies and anchor records to NAND, and the rebuild unit hands it the new generation and the hold.

Of the rebuild steps below, step 1 (``mft_rebuild_anchor``), step 2 and the record pass of step 3
(``mft_rebuild_meta``, ``mft_rebuild_records``, described with the checkpoint sub-modules), steps 4
to 6 (``mft_rebuild_power``) and the superblock states of step 7 (``mft_rebuild_states``) are built
with unit tests of their own, and so is the segment load of step 3 (``mft_rebuild_load``).
``mft_rebuild_seq`` runs them in order and hands the new generation to the journal (Power-loss
rebuild in the rebuild unit's section).

Replay is to write each grown bad block and block retired record into the block remap, over the
block-remap snapshot, but ``mft_rebuild_power`` passes over these records today, and
``mft_rebuild_states`` passes over the whole-superblock retirement, after which the error handler
has always returned the superblock to the pool with one more erase. The chain read of step 2
comes before replay and before the snapshot load, so it takes the blocks of the chain superblocks
from the replaced-plane list of the anchor record instead (Anchor in the interface specification).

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
* The new generation is one above the newest generation the anchor record lists. The anchor
  records it before the journal takes the generation start, and the journal takes the start
  before any record of steps 4 and 6.
* The sequence restart is loaded into placement when the scan has ended, and the superblock
  states are restored before step 6, so no metadata group of the new generation takes a number at
  or below one found on NAND, and the pages of step 6's records find a free superblock.
* With no journal page from J on, there is nothing to replay or scan: the recovered S_low and the
  restart are 1 and the scan set is empty.
* A step that reports an error does not stop the rebuild. Only a missing anchor record ends it in
  the failed state.
