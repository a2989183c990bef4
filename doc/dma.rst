DMA engine
==========

The DMA engine (``fbd_dma``) is one channel that the host programs with a source, a destination, a length and a
direction. It reads programs and tables from system memory through the AXI4 master into the instruction memory,
the data memory or the gamma shadow bank, and it writes data memory out to system memory. Every transfer moves
whole 16-byte beats. The engine is reset by ``system_rst_n`` and is held in its own soft reset by
``CTRL.DMA_RESET``.

Organisation
------------

The engine is built from five parts:

* a control block that takes the command, runs the start checks, records the first error and reports the end
  of the transfer (``fbd_dma``)
* the read side, which issues AR bursts and takes R beats (``fbd_dma_reader``)
* the write side, which issues AW bursts, sends W beats and takes B responses (``fbd_dma_writer``)
* a staging buffer of 64 beats in a 1R1W RAM behind ``fbd_ram_1r1w``, with a four-beat output FIFO
  (``fbd_dma_buffer``)
* the target stage, which holds one access to the instruction memory, the data memory or the shadow bank
  (``fbd_dma_target``)

In directions 0 to 2 the read side fills the buffer and the target stage empties it into the internal memory. In
direction 3 the target stage reads the data memory into the buffer and the write side empties it onto the AXI4
write channels. The buffer never overflows because space is reserved before a request is sent. An AR reserves
its whole burst and a data-memory read reserves one beat, and the space returns when a beat leaves the buffer.

Registers
---------

The channel registers (``DMA_SRC``, ``DMA_DST``, ``DMA_LENGTH``, ``DMA_CTRL``, ``DMA_STATUS`` and
``DMA_ERROR_ADDR`` at 0x080 to 0x094) sit in the host's control page and are listed with their fields in
:doc:`interface`. Address bits [3:0] of ``DMA_SRC`` and ``DMA_DST`` and bits [3:0] of ``DMA_LENGTH`` are ignored,
so a transfer moves ``DMA_LENGTH[20:4]`` beats between beat-aligned addresses.

.. list-table:: Directions
   :header-rows: 1

   * - ``DIRECTION``
     - Source
     - Destination
     - One beat is
   * - 0
     - system memory
     - instruction memory (32 KB), byte address in ``DMA_DST``
     - one bundle
   * - 1
     - system memory
     - data memory (128 KB), byte address in ``DMA_DST``
     - one ``MEM_BEAT`` write request
   * - 2
     - system memory
     - gamma shadow bank (2 KB), byte offset in ``DMA_DST`` with the layout of the host window at 0x50000
     - four 32-bit shadow writes in address order, bits [31:0] of the beat first
   * - 3
     - data memory (128 KB), byte address in ``DMA_SRC``
     - system memory
     - one ``MEM_BEAT`` read request

.. list-table:: ``KIND``
   :header-rows: 1

   * - Value
     - Name
     - Meaning
   * - 0
     - ``NONE``
     - the transfer ended without error
   * - 1
     - ``RESPONSE``
     - an AXI4 ``SLVERR`` or ``DECERR`` response
   * - 2
     - ``HALT``
     - direction 0 while the core is not halted
   * - 3
     - ``RANGE``
     - the internal side runs past the end of its memory, or the system side past 4 GB

Starting a transfer
-------------------

A write of ``DMA_CTRL`` with ``START`` set copies ``DMA_SRC``, ``DMA_DST``, ``DMA_LENGTH`` and ``DIRECTION`` into
the engine. ``BUSY`` rises in the next cycle, and ``DONE``, ``ERROR``, ``ERROR_WRITE``, ``KIND`` and
``DMA_ERROR_ADDR`` are cleared. Later writes of the channel registers do not change the transfer in progress.
``START`` is ignored while ``BUSY`` is set, while ``CTRL.DMA_RESET`` is 1 and while a drain runs.

The start checks are made in the cycle after ``START``, before any traffic, in this order:

1. ``HALT`` when the direction is 0 and the core is not halted in that cycle. The core counts as halted when
   ``STATUS.HALTED`` is 1, ``CTRL.CORE_RESET`` is 0 and no run command is on its way to the core.
   ``DMA_ERROR_ADDR`` stays 0.
2. ``RANGE`` when the beat-aligned internal address (``DMA_DST`` for directions 0 to 2, ``DMA_SRC`` for 3) plus
   16 times the beat count exceeds the size of that memory. ``DMA_ERROR_ADDR`` is the beat-aligned internal
   address. Otherwise ``RANGE`` when the beat-aligned system address (``DMA_SRC`` for directions 0 to 2,
   ``DMA_DST`` for 3) plus 16 times the beat count exceeds 2\ :sup:`32`, and ``DMA_ERROR_ADDR`` is the
   beat-aligned system address. A range that ends exactly at 2\ :sup:`32` passes, as does one that ends exactly
   at the end of its internal memory.

3. A count of zero beats ends the transfer as done, with no traffic.

A transfer that fails a check, or has no beats, ends two cycles after ``START``.

End of a transfer
-----------------

The engine reports the end with a one-cycle ``dma_host_finish`` pulse and the result. ``BUSY`` is still set in
that cycle and falls in the next, in which the host shows ``DONE`` or ``ERROR``, so software never reads ``BUSY``
clear before the outcome. Exactly one of ``DONE`` and ``ERROR`` is set at the end of every transfer that is not
ended by a soft reset, together with ``IRQ_STATUS[4]`` (``DMA_DONE``) or ``IRQ_STATUS[5]`` (``DMA_ERROR``). A
transfer into the instruction memory, the data memory or the shadow bank is done when its last internal write has
been taken. A transfer out of the data memory is done when its last B response has arrived. While a transfer into
the instruction memory is busy, the host ignores a run command.

System memory bursts
--------------------

Every AR and AW has ID 0, ``arsize``/``awsize`` 4 (16 bytes) and INCR bursts. A transfer is split into bursts
in address order, each as long as possible: at most 16 beats, no more than the beats left, and never across a
4 KB boundary of the system address. A transfer of 40 beats from 0x1000_0fc0 therefore issues bursts of 4, 16,
16 and 4 beats. A transfer never reaches past the top of the 4 GB space, because the start checks refuse it.

The read side keeps at most four read bursts outstanding. A read burst counts as outstanding from the cycle
``arvalid`` rises up to and including the cycle of its last R beat. An AR is offered only when the buffer has room
for every beat of its burst, so the engine never stalls the read data channel.

In direction 3 an AW is offered only when every beat of its burst is in the buffer, so its W beats never wait for
the data memory. W beats of a burst are offered only after its AW has been accepted, in order, with ``wlast`` on
the last and ``wstrb`` all ones. The next AW may be offered and accepted while W beats of earlier bursts are still
being sent. At most four write bursts are outstanding, counted from the cycle ``awvalid`` rises to the B response.

``rready`` and ``bready`` are driven by a flop that ``rst_n`` clears through the reset synchronizer. They are low
while the engine is in reset and high from the third cycle after ``rst_n`` rises (the synchronizer takes two
cycles, the flop one), and they stay high in every later cycle, through soft resets and drains.

AR, AW and W are driven from registers. Once offered, a request or beat is held unchanged until its handshake.

Internal ports
--------------

The target stage holds one access at a time and keeps it offered, unchanged, until it is taken. The instruction
memory and shadow bank writes go to the host, which merges them with its own writes and alternates when both
wait. Instruction memory writes can follow at one beat per cycle. A shadow beat takes four writes.

A data-memory request carries ``MEM_BEAT``, the byte address and, for a write, the beat in ``wdata[127:0]``
(byte ``a`` of the beat in bits ``[8a+7:8a]``, as in :doc:`dmem`). The arbiter holds one DMA request at a time,
and its port is ready again only in the cycle after the response, so the next request is already offered when
ready rises. Write responses are ignored. In direction 3 a read response is written into the buffer.

Error responses
---------------

An ``SLVERR`` or ``DECERR`` on ``rresp`` or ``bresp`` ends the transfer once every outstanding burst has
finished. From the cycle of the error response on, no new AR or AW is offered, and in direction 3 no new
data-memory read is sent. The W beats of every accepted AW are still sent in full, with their data. In
directions 0 to 2 the beat with the error and every later R beat are discarded, and the beats received before it
are still written into the internal memory. The transfer then ends with ``ERROR``, ``KIND`` = ``RESPONSE`` and
``ERROR_STATUS[3]`` set.

.. list-table:: Error address and side
   :header-rows: 1

   * - Error on
     - ``ERROR_WRITE``
     - ``DMA_ERROR_ADDR``
   * - ``rresp``
     - 0
     - system address of the first failing read beat
   * - ``bresp``
     - 1
     - system address of the first beat of the failing write burst

Only the first error of a transfer is recorded. A transfer in directions 0 to 2 can only meet read errors, and
one in direction 3 only write errors.

DMA soft reset
--------------

``CTRL.DMA_RESET`` stops the transfer and starts a drain that keeps the AXI4 bus and the data-memory port
consistent. The counters that run the drain (read bursts outstanding, W beats owed to accepted AWs and write
bursts awaiting B) are reset by ``rst_n`` only. The host applies a ``CTRL`` write in the cycle before it raises
``bvalid``, and the engine sees the new value of ``CTRL.DMA_RESET`` from the cycle in which ``bvalid`` rises. AR,
AW and the internal requests are driven from registers, so one of them that rises in the first cycle in which the
bit is seen was decided in the cycle before and is drained like any other. From the cycle after the bit is first
seen, no new AR or AW is offered, and no new data-memory request, instruction memory write or shadow write. From
the cycle the bit is seen:

* ``rready`` and ``bready`` stay high and the data and responses are discarded
* every AR, AW and W already offered stays unchanged until its handshake
* the remaining W beats of every accepted AW follow with ``wstrb`` zero from the next beat on, with ``wlast`` in
  place
* an internal access already offered stays offered until it is taken, and a data-memory response is dropped
* the staging buffer is emptied

While the bit is 1 the arbiter holds the DMA port's ready low, so a data-memory request offered at that time is
taken only after the bit is cleared. The drain is complete in the first cycle in which the engine sees
``CTRL.DMA_RESET`` at 0, no read or write burst is outstanding, no W beat is owed and no internal access is offered
or inside the arbiter. The engine registers this condition, and the drain ends in the next cycle. ``STATUS[3]``
and ``BUSY`` read 1 up to the cycle in which the drain is complete and fall in the cycle in which it ends. A
``START`` write that takes effect in that cycle or later is accepted, and one that takes effect earlier is
ignored. The transfer that was stopped ends with neither ``DONE`` nor ``ERROR``.

.. list-table:: End of a drain held by its last R beat in cycle t, with ``CTRL.DMA_RESET`` already 0
   :header-rows: 1

   * - Cycle
     - Read bursts outstanding
     - ``STATUS[3]`` and ``BUSY``
     - ``START`` write taking effect in this cycle
   * - t
     - 1
     - 1
     - ignored
   * - t+1
     - 0 (drain complete)
     - 1
     - ignored
   * - t+2
     - 0 (drain ended)
     - 0
     - accepted

When nothing is left outstanding, the write that clears ``CTRL.DMA_RESET`` decides the end. The engine sees the
bit at 0 in the cycle in which ``bvalid`` rises, and ``STATUS[3]`` reads 0 from the next cycle.

A transfer whose finish pulse falls in the first cycle of ``CTRL.DMA_RESET`` had already ended, and its outcome
is reported.

Implementation notes
--------------------

Both range compares are made on the command as it is copied in the ``START`` cycle, and their results are
registered with it, so the check cycle only selects between flops. The system compare adds the low 17 bits of the
beat address to the count and checks that the upper 11 are all ones, because a count below 2\ :sup:`17` beats
can pass 2\ :sup:`32` only from the last 2\ :sup:`17` beats of the space. The AR
and AW paths compute the next burst length from the low eight bits of the beat address and the beats left, and the
address and count updates are the only wide adds on them.

The end of a drain is registered to keep a timing path short. The host decides a ``START`` write from ``BUSY`` and
the drain flag, and a drain flag that fell in the cycle the drain is complete would put the idle terms of the read
side, the write side and the target stage on the host's register write path. This costs one cycle at the end of
every drain.

The staging buffer maps to two ``fakeregfile_64x64`` macros. Each launched RAM read is captured in the next cycle
into the output FIFO, which always has room for it. A clear of the buffer discards a read still in flight, and the
FIFO shows no beat while the clear is asserted, because the FIFO must see no push or pop in a cycle of its clear.

The unit's ports are listed in :doc:`microarchitecture`, section ``fbd_dma``.

Verification
------------

The unit testbench in ``dv/unit/dma`` is a C++ harness around the Verilator model of ``fbd_dma``, with the
bound AXI4 master checker, the DMA checker and the FIFO checker. Its models are:

* a system-memory AXI4 slave with random ready and valid delays on every channel, ``SLVERR`` and ``DECERR``
  injected on chosen read beats and write bursts, and protocol checks on every burst (shape, 4 KB boundary,
  ``wlast`` position, W only after its AW, reads outstanding). A write burst answered with an error is not
  written.
* the data-memory port with random ready, responses in the third cycle of a write and the fourth of a read,
  counting the transfer cycle, and ready and responses suppressed during the soft reset, as in the arbiter
* the instruction memory and shadow bank ports with random ready

Expected memory contents, results and burst lists come from a reference model of the transfer in the harness.
After every transfer the whole instruction memory, data memory and shadow bank are compared with the model, and
every system-memory beat written is checked to lie within the transfer. After a write error the bursts before the
failing one must be written, the failing one must not, and each later burst may only be written whole.

.. list-table:: Tests of ``unit_dma``
   :header-rows: 1

   * - Test
     - Cases
   * - lengths in every direction
     - 0, 1, 15, 16, 17 and 100 beats in each direction
   * - long transfers
     - the whole instruction memory, data memory and shadow bank, and the whole data memory out, then 700 beats
       each way with random delays
   * - 4 KB crossings
     - starts at 16, 32, 64, 240 and 256 bytes below a boundary, every direction, and a start 64 bytes below
       the top of the address space, which is refused with ``RANGE``
   * - four reads outstanding
     - slow R channel, the maximum outstanding must reach four
   * - read error responses
     - errors at beats 0, 5 (with a second at 9), 15, 16, 47 and 99 in directions 0 to 2
   * - write error responses
     - errors on bursts 0, 1, 3 and 6 in direction 3
   * - start while busy
     - a second ``START`` during a transfer is ignored
   * - halt and range checks
     - ``HALT`` with the core running, ``RANGE`` one beat past each memory and exact fits, a zero count, ignored
       low bits
   * - system range checks
     - in every direction, four beats ending at 2\ :sup:`32` and one beat past it, ignored low bits at the top,
       one and two beats and a zero count from 0xffff_fff0, and a range failing on both sides (internal address
       reported), then the whole data memory and the whole instruction memory ending at 2\ :sup:`32` and one
       beat past it, and 131,071 beats failing on the internal side alone and on both sides
   * - shadow write timing
     - direction 2 with 1, 3 and 20 beats and every port ready, each shadow write taken by the host in the
       fourth cycle after its R beat or in the cycle after the previous word, whichever is later
   * - soft reset in mid-burst
     - reset held 1 and 12 cycles with a read burst half received or a write burst half sent and a data-memory
       request inside, then a transfer started in the first cycle after the drain
   * - soft reset idle and at start
     - reset while idle, and in the check cycle of a transfer
   * - random seeds 1 to 4
     - 150 transfers each, random direction, length, addresses near 4 KB boundaries, delays and errors
   * - random with resets, seeds 5 to 8
     - as above, with a soft reset at a random cycle of one transfer in five
   * - soft reset in a slow write
     - direction 3, 128 beats with ``wready`` in one cycle of four, reset 1 to 4 cycles after the 17th to 30th W
       beat is taken (56 placements), each followed by a direction-3 transfer of 17 beats

.. list-table:: Results of ``make test`` (``unit_dma``)
   :header-rows: 1

   * - Measure
     - Result
   * - tests passed
     - 21 of 21
   * - maximum read bursts outstanding seen
     - 4 (limit 4)

The wiring through ``fbd_host`` and ``fbd_top`` is exercised by the top-level tests, which program the channel
through the host's AXI4-Lite port against a system-memory model on the AXI4 master port. Register values, status
bits and memory contents after each transfer are compared with the bundle-level model.

.. list-table:: Top-level DMA tests
   :header-rows: 1

   * - Test
     - Cases
   * - ``dma_program_tables``
     - program and gamma tables loaded with the core halted, then a frame through the line program
   * - ``dma_dmem_lengths``
     - 1, 16, 17 and 40 beats into and out of the data memory, the last across 4 KB boundaries
   * - ``dma_error_response``
     - ``SLVERR`` on a read beat and ``DECERR`` on a write burst, then a clean transfer
   * - ``dma_start_checks``
     - ``START`` while busy, ``HALT``, ``RANGE``, zero beats, and a run command during a program load
   * - ``dma_soft_reset``
     - ``CTRL.DMA_RESET`` written after the 17th to 30th beat of a 128-beat transfer each way, a ``START``
       during the drain that must be ignored, then a transfer that must run in full
   * - ``dma_reset_first_cycle``
     - a ``START`` write taking effect 0 to 3 cycles after the last R beat of a drain
   * - ``dma_traffic_program``
     - random transfers beside a program of loads, stores and atomics, with the cycle count of the run unchanged
   * - ``refline_dma_traffic``
     - the reference line program with DMA transfers into the data memory running beside it
