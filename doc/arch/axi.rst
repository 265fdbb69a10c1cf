mft_axi
-------

The AXI4 manager carries single-beat reads and writes of the memory clients to the DRAM port.
The read ports are indexed by ``mem_rd_client_e`` and the write ports by ``mem_wr_client_e``, and
responses come back on valid-only ports with the client's tag. Placement only writes (summary
staging) and the collector only reads (its staging pages), so neither has a port of the other
kind.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``READ_SLOTS``, ``WRITE_SLOTS``
     - 64, 64
     - Outstanding reads and writes
   * - ``READ_QUOTA``
     - xlate 48, rebuild 32, journal 8, gc 16, wear 8, blkmgr 8
     - Outstanding reads per client
   * - ``WRITE_QUOTA``
     - xlate 48, place 8, rebuild 32, journal 16, wear 4, blkmgr 4
     - Outstanding writes per client

A client is eligible while its count is below its quota, and a round-robin arbiter grants one
eligible read and one eligible write per cycle when a slot is free and the address stage can
take it. The first free slot is found one cycle ahead from a busy bitmap. A slot stores the
client and the tag. The ID is ``{EPOCH, slot}``.

A read goes into one AR register. A write loads the AW and W registers together, and each
drops its valid on its own handshake, so a subordinate that waits for both before accepting
either still makes progress, and W beats follow AW order because a new pair is loaded only when
both have gone. ``o_axi_rready`` and ``o_axi_bready`` follow ``i_rst_n``, so they are high from
the first cycle after reset.

The AR, AW and W valid registers and their payloads, including the ID formed when the request
was granted, are reset by ``i_axi_rst_n`` alone, and the valid outputs are low while it is low.
A reset of the block alone therefore leaves a transfer offered until the subordinate takes it,
and a write with one half taken is finished with the address and data it was granted with.
Requests are granted only while ``i_rst_n`` is high, and a new write still needs both registers
free, so nothing new is offered before the held transfers have gone. The busy bitmaps are reset
by ``i_rst_n``, so the responses of held transfers find no outstanding slot and are dropped.

R and B beats are registered and then matched. A response whose epoch differs from ``EPOCH``,
or whose slot is not outstanding, is dropped and pulses ``o_ev_dropped_axi``. A slot turns busy
when it is granted, a cycle before its address is offered, so the ID of a beat is also compared
in the cycle it is transferred with the first free slot and with the request still held in the
AR register (the AW or W register for a B beat). A beat that matches either is marked early and
dropped, because the subordinate had not taken that request when it sent the beat. A read and a
write dropped in the same cycle give two pulses in consecutive cycles. Otherwise the response goes
to its client with the stored tag, and the slot and the client's count are released.

The module does not log error responses, since each client logs the errors that affect it. It
logs the responses it drops as strays when their epoch equals ``EPOCH`` and ``i_active`` shows
that the block has left the idle state. The R and B channels each have one stray register,
loaded in the cycle after the match, and a ``LOG_STRAY_AXI`` entry is registered from the R
register first and from the B register when R holds none. A stray that finds its register still
loaded and not taken in that cycle is counted but not logged.
