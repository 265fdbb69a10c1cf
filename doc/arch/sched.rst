mft_sched
---------

The die scheduler keeps one queue per die and class, picks at most one job a cycle for the
channels, tags it, and routes each channel completion back to the client that sent the job. It
is split into three parts: ``mft_sched_queue`` (descriptor RAM and lists), ``mft_sched_issue``
(picker, channel queues and group stream) and ``mft_sched_cpl`` (tag slots, completion checks
and delivery).

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_cfg``
     - in
     - ``mft_cfg_t``
     - ``epoch`` and ``age_limit`` are used
   * - ``i_active``
     - in
     - 1
     - The block has left the idle state
   * - ``i_job_valid``, ``o_job_ready``, ``i_job``
     - in, out, in
     - ``[NUM_SC]``, ``sched_job_t [NUM_SC]``
     - Job ports, indexed by ``sched_client_e``
   * - ``o_done_valid``, ``i_done_ready``, ``o_done``
     - out, in, out
     - ``[NUM_SC]``, ``sched_done_t [NUM_SC]``
     - Completion ports, indexed by ``sched_client_e``
   * - ``o_grp_req_valid``, ``i_grp_req_ready``, ``o_grp_req``
     - out, in, out
     - ``group_t``
     - Group named when its program job is issued
   * - ``i_slot_valid``, ``o_slot_ready``, ``i_slot``
     - in, out, in
     - ``slot_op_t``
     - Slot operations of the named group, ``last`` on the final one
   * - ``o_ch_op_*``, ``i_ch_op_ready``, ``i_ch_cpl_*``, ``o_ch_cpl_ready``
     - 
     - ``ch_op_t [16]``, ``ch_cpl_t [16]``
     - Channel queues of the top
   * - ``o_ev_dropped_cpl``, ``o_ev_erase``
     - out
     - 1
     - Event pulses
   * - ``o_log_valid``, ``i_log_ready``, ``o_log``
     - out, in, out
     - ``log_entry_t``
     - Error log port

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``DESCRIPTORS``
     - 4,096
     - Queued jobs over all dies and classes
   * - ``CLASS_RESERVE``
     - 128
     - Descriptors kept for each class
   * - ``CH_DEPTH``
     - 4
     - Operation queue of each channel
   * - ``DONE_DEPTH``
     - 4
     - Completion queue of each client

Queues
~~~~~~

A job is admitted when its class holds fewer than ``CLASS_RESERVE`` descriptors or the shared
part (``DESCRIPTORS`` less five reserves) has room, so no class can take the reserve of
another. A round-robin arbiter takes one client a cycle. Descriptor indices come from a counter
until every index has been used once, and then from a recycle FIFO (``mft_fifo_ram``, 4,096 by
12 bits) that takes each index back when its job leaves. Nothing has to be cleared after reset.
An accepted job waits in a two-entry buffer with its index, its list (die and class) and the
cycle count at arrival.

Each of the 640 lists (128 dies by 5 classes) is a linked list through four 1R1W RAMs:

.. list-table::
   :header-rows: 1

   * - RAM
     - Size
     - Content
   * - Descriptor
     - 4,096 x 111
     - Client and job
   * - Link
     - 4,096 x 46
     - Next index, arrival cycle and operation of the next job
   * - List
     - 1,024 x 24
     - Head and tail index
   * - Head stamp
     - 1,024 x 32
     - Arrival cycle of the head job

Flops per list hold ``nonempty``, ``aged``, ``busy`` and the head's operation, which is all the
picker needs. One list operation enters a three-stage pipeline each cycle, enqueue and dequeue
taking turns when both wait. Stage A reads the list RAM (an enqueue also writes its descriptor),
stage B has head and tail (an enqueue links the old tail, a dequeue reads descriptor and link at
the head) and stage C writes the list RAM, the head stamp and the flags and frees the index of a
dequeued job. A list is ``busy`` from stage A to stage C and takes no second operation, so the
pipeline needs no forwarding. The flag register is set from stage B, and the picker and the
enqueue side see it together with the list in stage B. A list holds one job exactly when head equals tail. Jobs of one
die and class therefore leave in arrival order, which placement relies on for page order.

Aging
~~~~~

A sweep reads one head stamp a cycle (a full pass takes 640 cycles), subtracts it from the cycle
counter in one stage and compares the age with ``cfg.age_limit`` in the next. A head whose age
is at least the limit gets its ``aged`` flag, which stays until the head changes. A head change
during the sweep's three cycles voids the result. A job is thus promoted between
``age_limit`` and ``age_limit`` + 643 cycles after it arrived, counting its time behind other
jobs of its list.

Issue
~~~~~

Every die has five tag slots: slot 0 for a PROGRAM or ERASE and slots 1 to 4 for READ or
READ_OOB. A list head fits when a slot of its kind is free, and a PROGRAM head also needs the
group stream to be idle. For each die the class is chosen among fitting heads: aged heads first,
and within each group the order host read, metadata, host program, relocation, erase. Each
channel picks one die round-robin among those with a fitting head and registers it as its
candidate, provided the channel has room (queued plus pending operations below ``CH_DEPTH``) and
streams no program. In the next cycle the candidates are checked again against current state and
one channel wins round-robin. The winner takes a tag slot, flips the slot's generation bit and
starts its dequeue.

When the dequeued job leaves stage C, its tag ``{cfg.epoch, generation, 0, die, slot}`` is bound
(client, operation and ``ctx`` are written to the tag RAM). A READ, READ_OOB or ERASE becomes one
operation with ``last`` set, pushed into the channel's queue. An ERASE goes out with page and
slot 0, and only a READ carries the handle. A PROGRAM instead names its group on ``grp_req`` and
forwards each slot operation from placement with the job's tag. The channel takes no other job
from the program's pick until the slot with ``last`` has been queued, so the program's operations
reach the sequencer back to back. One program streams at a time.

Completions
~~~~~~~~~~~

``o_ch_cpl_ready`` is ``i_rst_n`` itself, so every channel takes a completion each cycle out of
reset, including the first. A completion is registered and then checked against its channel's 40
slots. It is accepted when its epoch equals ``cfg.epoch``, bit 10 of the index is 0, the index
names this channel, its slot is issued and its generation bit matches. An accepted completion
marks the slot done and writes status, bucket, plane mask and OOB into the channel's result RAM
(64 x 138). Any other completion is dropped. Drops of all channels are summed into a counter that
pulses ``o_ev_dropped_cpl`` once a cycle until it is empty. A completion from before a reset finds
every slot free and is dropped, whatever its epoch.

A dropped completion whose epoch equals ``cfg.epoch`` while ``i_active`` is high is a stray. Each
channel has one stray register (valid bit and tag), loaded in the cycle after the check. A
priority pick takes the lowest channel with a loaded register each cycle and registers a
``LOG_STRAY_CPL`` entry with the channel and tag on ``o_log``. A stray that finds its channel's
register still loaded and not taken in that cycle is counted but not logged.

Delivery picks one done slot a cycle, round-robin within each channel and then over channels,
among slots whose client queue has room. Room is registered from the cycle before and counts a
delivery of that cycle that may still be on its way, so a queue of ``DONE_DEPTH`` entries takes
deliveries only while it holds fewer than ``DONE_DEPTH - 1``. Delivery frees the slot and reads
the result and tag RAMs, and the next cycle pushes a ``sched_done_t`` with the job's ``ctx`` into
the client's queue. A tag slot
is therefore held until the client can take its completion, so the limits of one PROGRAM or ERASE
and four reads per die hold at the sequencer too. ``o_ev_erase`` pulses at that push for an
ERASE whose status is clean (or corrected).

Reset and limits
~~~~~~~~~~~~~~~~

Every flag, counter, slot state and queue pointer is reset. RAM contents are not, and none is
read before it is written. A job whose class field is above 4 is queued as an erase-class job
and flagged by an assertion. The drop counter is 16 bits and saturates.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/unit/sched``) drives all four clients, a placement model that streams 1
to 12 slots per group, and a sequencer model per channel with random latency, random readiness,
completions in any order and injected bad completions (other epoch, unknown index, other
channel, flipped generation and duplicates). Its model identifies the job behind each operation
and checks arrival order per die and class, the per-die limits at the sequencer, program
operations back to back with the job's tag, each completion delivered once to its client with
its ``ctx``, and the drop and erase counts. Directed phases check class priority and aging on one
die whose slots are released one at a time, and that the erase class stops at its share
(3,584 descriptors) while other classes are still admitted. Two resets with new epochs are
applied in mid-traffic.
