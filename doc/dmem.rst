Data memory and arbiter
=======================

The data memory holds 128 KB in eight banks of 2,048 rows by 64 bits. It is shared by three requesters: the
load-store port of the scalar slot, the DMA engine and the host. Every access, including each phase of an atomic,
occupies its banks for one cycle, and the arbiter grants every request that finds its banks free in the same
cycle. Test-and-set and fetch-and-add are split into a load phase and a store phase. A pending-address table holds
back every other access to the word between the two phases, while plain accesses to other words go ahead of the
store phase.

Organisation
------------

Each bank is built from two 32-bit macros side by side (``fakeram7_2048x39``, seven bits unused), behind the
one-port RAM wrapper. The banks are interleaved on address bits [5:3]:

.. list-table:: Address fields
   :header-rows: 1

   * - Bits
     - Meaning
   * - [16:6]
     - row in every bank
   * - [5:3]
     - bank
   * - [2]
     - macro within the bank (0 for bits [31:0] of the bank word, 1 for bits [63:32])
   * - [1:0]
     - byte in the word, ignored by the data memory

.. list-table:: Access footprints
   :header-rows: 1

   * - Size (``mem_size_e``)
     - Alignment
     - Banks used
     - Macros written
   * - ``MEM_WORD`` (32 bits)
     - 4 bytes
     - bank [5:3]
     - the one macro selected by bit [2]
   * - ``MEM_BEAT`` (128 bits)
     - 16 bytes
     - banks ``2 * addr[5:4]`` and ``2 * addr[5:4] + 1``
     - all four
   * - ``MEM_VECTOR`` (``LANES * 16`` bits)
     - ``VBYTES`` (64 at 32 lanes)
     - ``VBYTES / 8`` banks from bank ``addr[5:3]`` rounded down (all eight at 32 lanes)
     - both macros of each bank used

Byte ``a`` of an access sits in bits ``[8a+7:8a]`` of ``wdata`` and ``rdata``.

Because every write covers whole macro rows, no write needs a read-modify-write. A bank serves one access per
cycle even where two word accesses fall in different macros of it. The top 4 KB (``SYNC_BASE`` = 0x1f000 to
0x1ffff, ``SYNC_BYTES`` = 4096) is the synchronisation window. Atomics act only there, so a request that has no
byte in the window can never meet the pending-address table.

Ports
-----

The arbiter has one request port and one response port for each requester. All signals are synchronous to
``clk`` and the block is reset by its ``rst_n`` port, which the top level connects to ``system_rst_n``. Types
come from ``fbd_pkg``. The vector width follows the ``LANES`` parameter.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``scalar_dmem_req_valid``, ``scalar_dmem_req``
     - in
     - 1, ``mem_req_t``
     - load-store port request
   * - ``dmem_scalar_req_ready``
     - out
     - 1
     - the arbiter holds no request of the load-store port
   * - ``dmem_scalar_rsp_valid``, ``dmem_scalar_rsp``
     - out
     - 1, ``mem_rsp_t``
     - load-store port response, valid for one cycle
   * - ``dma_dmem_req_valid``, ``dma_dmem_req``, ``dmem_dma_req_ready``
     - in, in, out
     - 1, ``mem_req_t``, 1
     - DMA request handshake
   * - ``dmem_dma_rsp_valid``, ``dmem_dma_rsp``
     - out
     - 1, ``mem_rsp_t``
     - DMA response
   * - ``host_dmem_req_valid``, ``host_dmem_req``, ``dmem_host_req_ready``
     - in, in, out
     - 1, ``mem_req_t``, 1
     - host request handshake
   * - ``dmem_host_rsp_valid``, ``dmem_host_rsp``
     - out
     - 1, ``mem_rsp_t``
     - host response
   * - ``host_dmem_core_reset``, ``host_dmem_dma_reset``
     - in
     - 1
     - ``CTRL.CORE_RESET`` and ``CTRL.DMA_RESET``, registered
   * - ``dmem_host_core_idle``
     - out
     - 1
     - the arbiter holds no load-store request and no load-store table entry

Requests and responses
----------------------

A request is transferred in a cycle in which valid and ready are both high. Ready is high while the arbiter holds
no request of that requester and the requester is not in reset, so each requester has at most one request inside
the arbiter. Ready falls in the cycle after the transfer and rises again in the cycle after the response. A
requester may hold valid high with ready low. Exactly one response is returned for each request, writes and
atomics included.

.. list-table:: Request types
   :header-rows: 1

   * - Requester
     - Operations and sizes
     - Region
   * - load-store port
     - ``lw``, ``sw``, ``vld``, ``vst`` (read and write of a word or vector)
     - outside the window
   * - load-store port
     - ``lws``, ``sws`` (read and write of a word)
     - inside the window
   * - load-store port
     - ``tas``, ``faa`` (``MEM_TAS``, ``MEM_FAA`` on a word)
     - inside the window
   * - DMA
     - read and write of a beat
     - anywhere
   * - host
     - read and write of a word
     - anywhere
   * - host
     - ``MEM_TAS``, ``MEM_FAA`` on a word, from the alias windows
     - inside the window

The requesters check alignment and region before they send, so the arbiter never sees an illegal request. Write
data sits in ``wdata[31:0]`` for a word, ``wdata[127:0]`` for a beat and the whole field for a vector. The
fetch-and-add addend is ``wdata[31:0]`` (the core's second scalar source, or ``HOST_FAA_ADDEND`` for the host).
A read response carries the data in the same bit positions. An atomic returns the old word in ``rdata[31:0]``.
Test-and-set writes 1 and fetch-and-add writes the sum modulo 2\ :sup:`32`. The response to a write carries no
data and its ``rdata`` is ignored.

Arbiter pipeline
----------------

A request passes through four stages. Latency is counted from the transfer cycle to the response cycle, both
included.

.. list-table:: Stages
   :header-rows: 1

   * - Stage
     - Cycle
     - Work
   * - R
     - transfer
     - the request is written into its request register at the end of the cycle
   * - G
     - one or more
     - arbitration. A granted access drives its bank macros, which sample at the end of the cycle, so a write
       takes effect there.
   * - A
     - reads only
     - the macro output is captured into the bank hold register at the end of the cycle
   * - P
     - response
     - the response is valid, built from the hold register (reads) or with no data (writes)

Without contention a read takes four cycles (R, G, A, P) and a write three (R, G, P). An atomic uses two grants:

.. code-block:: text

   cycle        0   1   2   3   4   5
   read         R   G   A   P
   write        R   G   P
   atomic       R   G   A   M   G   P
                    load        store

The load phase is granted in cycle ``x`` and its word is entered in the pending-address table at the end of that
cycle. The old word is captured in ``x + 1``, the new value is formed and registered in ``x + 2`` (M), and the
store phase is a candidate from ``x + 3``. The store phase writes the new value when it is granted, its table
entry is cleared at the end of that grant cycle, and the response with the old word follows in the next cycle.
An access granted after the store phase therefore finds the new value in the macro. The hold register captures
every launched read, whatever happens to the requester.

Arbiter state
-------------

.. list-table::
   :header-rows: 1

   * - State
     - Size
     - Meaning
   * - request registers
     - one per requester
     - a request from its transfer until it is granted (for an atomic, until its load phase is granted)
   * - age matrix
     - four bits, one for each of the load-store port and the host against each other requester
     - for each pair of waiting requests, whether one was transferred strictly before the other (neither, when
       both came in one cycle)
   * - round-robin pointer
     - two bits
     - the requester that comes first in the round-robin order (load-store, DMA, host, cyclic)
   * - pending-address table
     - two entries (load-store port, host), each a valid bit
     - the word of an atomic between its load-phase grant and its store-phase grant. The word itself is read
       from the requester's request register, which keeps it until the requester's next transfer.
   * - request pairs
     - three bits for each ordered pair of requesters
     - whether the two requests share a bank, whether the first one's footprint covers the second one's word,
       and whether it covers the second one's word index in the window. The bits are registered in the cycle in
       which either request is transferred, so the grants start from flops.
   * - store-phase registers
     - one per atomic-capable requester
     - stage, old word, new word and the promoted bit
   * - load order
     - one bit
     - which of two atomics in flight had its load phase granted first

Grant rules
-----------

Each cycle the G stage considers the waiting requests and the store phases that are candidates, in this order,
and grants every candidate whose banks have not been taken by a grant earlier in the order:

1. promoted store phases, the older load phase first
2. waiting requests in round-robin order from the pointer
3. store phases not yet promoted, the older load phase first

A waiting request is not granted while any word it overlaps is in the pending-address table, from any requester
and for any width. An atomic's load phase is also not granted while an older waiting request overlaps its word,
so a requester that spins on a word cannot take it again ahead of a request that was already waiting for it.
Plain and synchronisation reads and writes are not held back by age.

A store phase that is a candidate and finds its bank taken has been passed, and it is promoted from the next
cycle on. A promoted store phase is granted before any waiting request. Two promoted store phases in one bank
are granted in the order of their load phases, so a store phase waits at most one cycle after it is first
passed.

After the grants, if at least one waiting request was granted, the pointer moves to the first requester after
the last one granted (in the current order) whose request was left waiting. When none was left waiting it moves
to the requester after the last one granted. When no waiting request was granted, the pointer stays. A granted
requester is thus never placed ahead of one left waiting. A request held back by the table keeps its place,
because the requester that owns the entry has no request waiting and cannot be granted past it.

Atomics
-------

The split of atomics follows Section IV of *The Split-Phase Synchronisation Technique: Reducing the Pessimism
in the WCET Analysis of Parallelised Hard Real-Time Programs*. Atomics act only on 32-bit words of the
synchronisation window. The table has one entry for each
atomic-capable requester, and an entry lives no longer than its requester's request, so it never needs a second
one. Any access that overlaps a word in the table waits until the entry is cleared, so nothing reads or writes
the word between the two phases. Two atomics in flight always act on different words, because the second one's
load phase is held back by the first one's entry.

Order of completion
-------------------

A request from one requester is never reordered against that requester's other requests, because only one is
inside at a time. Requests of different requesters that overlap one word use the same bank, are never granted in
one cycle, and take effect in grant order. The table below gives the outcome for every pair of request types
that can meet on one word. Reads and writes of any width and any requester behave alike.

.. list-table::
   :header-rows: 1

   * - First
     - Second
     - Outcome
   * - read
     - read
     - The order is free. Both return the same value unless a write is granted between them.
   * - read
     - write
     - The order is free (round robin). The read returns the old value if it is granted first, else the new
       one.
   * - write
     - write
     - The order is free. The word keeps the value of the write granted last.
   * - atomic, load phase granted
     - read
     - The read waits until the store phase is granted and returns the atomic's new value.
   * - atomic, load phase granted
     - write
     - The write waits until the store phase is granted, and its value replaces the atomic's new value.
   * - atomic, load phase granted
     - atomic
     - The second waits until the first's store phase is granted and returns the first's new value.
   * - read or write, granted
     - atomic
     - The atomic returns the value left by the read or write.
   * - any request, waiting
     - atomic, transferred later
     - The atomic's load phase is not granted before the older request.

When an atomic's store phase is granted, every request held back by its entry is free to compete in the next
cycle. Among them the order is round robin, except that an atomic waits for every older request on its word.

Requester reset
---------------

The host resets the core and the DMA engine through ``CTRL.CORE_RESET`` and ``CTRL.DMA_RESET``. The data memory,
the arbiter and the host port are reset by ``rst_n`` only, which clears every request register, the table, the
store phases and the pointer. Memory contents are not reset.

While a requester is in reset its ready is low. A request of that requester that is already inside is finished,
both phases of an atomic included, and its response is dropped: the response valid of that requester stays low.
The core leaves reset only when ``dmem_host_core_idle`` is high, so its first access after reset finds its
request register free and meets its bound. The DMA engine stops sending requests while it drains, and a request
it has inside completes within its own bound.

Worst-case latency
------------------

The bounds are derived by the method of Section V of the same paper. A request waits for the request in
service, then for one request from each other requester, then for its own service, and the bus cycle each way is
added. Requests that have no byte in the window follow the paper's first case, because nothing but one-cycle bank
conflicts can delay them. Requests with a byte in the window and atomics follow its second case, in which the requests ahead
are atomics on the same word.

This arbiter's service times are these. A plain access holds its banks for its grant cycle only, so it delays a
competitor by one cycle. An atomic holds its word from its load-phase grant ``x`` to its store-phase grant, which
falls at ``x + 3`` or, when passed, at ``x + 4``, so it delays a competitor on the same word by at most five
cycles. A request's own service is two cycles for a read (G and A), one for a write (G) and five for an atomic
(load-phase grant to store-phase grant). The transfer cycle R and the response cycle P are the bus cycles. The
DMA engine issues no atomics, so it delays a synchronisation access by one cycle.

.. list-table:: Derivation (cycles, transfer to response)
   :header-rows: 1

   * - Request
     - Bus in
     - In service
     - Other requesters
     - Own service
     - Bus out
     - Bound
   * - any plain read
     - 1
     - 1
     - 1 + 1
     - 2
     - 1
     - 7
   * - any plain write
     - 1
     - 1
     - 1 + 1
     - 1
     - 1
     - 6
   * - load-store or host word read in the window
     - 1
     - 5
     - 5 + 1
     - 2
     - 1
     - 15
   * - load-store or host word write in the window
     - 1
     - 5
     - 5 + 1
     - 1
     - 1
     - 14
   * - load-store or host atomic
     - 1
     - 5
     - 5 + 1
     - 5
     - 1
     - 18
   * - DMA beat read in the window
     - 1
     - 5
     - 5 + 5
     - 2
     - 1
     - 19
   * - DMA beat write in the window
     - 1
     - 5
     - 5 + 5
     - 1
     - 1
     - 18

The load-store port registers its request, so the request reaches R one cycle after the access issues. A load's
data must be written at the end of cycle ``t + L - 1``, hence each fixed latency must be at least the bound plus
one.

.. list-table:: Load-store port latencies
   :header-rows: 1

   * - Parameter
     - Arbiter bound
     - Minimum latency
     - ``fbd_pkg``
   * - ``L_LD``
     - 7
     - 8
     - 8
   * - ``L_ST``
     - 6
     - 7
     - 7
   * - ``L_LDS``
     - 15
     - 16
     - 18
   * - ``L_STS``
     - 14
     - 15
     - 17
   * - ``L_AT``
     - 18
     - 19
     - 20

The package figures are at or above the derived bounds, so they stand. The loop body of the reference line
program issues one plain store and one plain load per vector, which occupy the port for ``L_LD + L_ST`` = 15 of
its 19 cycles.

The bound checker asserts, for every request of every requester, that the response comes no later than the
bound in the derivation table. DMA and host latencies are measured at the arbiter ports. The delay of the AXI
interfaces in front of them is not part of these figures.

Model checking
--------------

The arbiter protocol is checked by two Murphi models in ``dv/formal/murphi``, run by ``make model``, which is not
part of CI. Both use the smallest memory in which requests collide: two banks, two words (``W0``, ``W1``) in one
row of the window in bank 0, one plain word in bank 0 and one in bank 1, and the three requesters. A vector
covers the plain words of both banks and a beat covers every word of one row in one bank. Only the two window
words carry data, one bit each. Fetch-and-add adds one modulo two, test-and-set writes one, the host writes one
and the other requesters write zero, so consecutive writes to a word differ.

.. list-table:: Models
   :header-rows: 1
   :widths: 18 41 41

   * - Model
     - Describes
     - Checks
   * - ``dmem_protocol.m``
     - Requests go straight into the request registers through the handshake. Responses and load data travel
       as messages. Arbitration rounds, the return of load data, the forming of the new value, responses and
       requester resets happen in any order.
     - An unexpected message is an error: a response to a requester with nothing outstanding, a response with
       another request's tag or type, load data for an atomic that is not loading, and a core request while
       its previous one is inside. Also ownership, data, age order, deadlock, that every requester can always
       still get its response, and limits on how often a request that is free to go is passed.
   * - ``dmem_pipeline.m``
     - The arbiter cycle by cycle, with request registers, table, store phases, promotion, load order,
       round-robin pointer and the core's soft reset. The inputs of all three requesters are chosen freely
       every cycle.
     - Ownership, data, that the table matches the atomics in flight, that the core never sends while its
       previous request is inside, and a counter for every request in the arbiter, asserted every cycle
       against the bound of its type, which also catches deadlock.

Ownership means that no request is granted on a word that another atomic holds between its phases. Data means
that every read and every load phase finds the value last written in grant order, and that each store phase
writes the value computed from its own load phase. Because the message model gives no time to the phases, it
also covers any latency of the modify step. In it a request that is free to go (neither held by the table nor
by age) is passed at most four times when it comes from the load-store port or the host and six times when it
comes from the DMA engine, that is by the store phases already in service and by one request of each other
requester, an atomic counting twice. A store phase is passed at most twice.

Both models are translated by rumur 2025.02.02, compiled with ``-O2 -mcx16`` and run with two verifier
threads. ``make model`` fails when either model reports an error, does not build or runs past five minutes.

.. list-table:: Results of ``make model``
   :header-rows: 1

   * - Model
     - States
     - Time
     - Result
   * - ``dmem_protocol.m``
     - 711,600
     - 104 s
     - no error
   * - ``dmem_pipeline.m``
     - 2,829,742
     - 31 s
     - no error

The pipeline model was also run with each bound lowered until it failed, which gives the worst case that the
model reaches. The method of the paper counts the request in service on top of one request from each other
requester. Because a requester has only one request inside the arbiter, the request in service is one of those,
so every bound carries the margin of one service time: one cycle for plain accesses and about one atomic for
window accesses.

.. list-table:: Worst cases reached in the pipeline model
   :header-rows: 1

   * - Request
     - Bound
     - Reached
   * - plain read
     - 7
     - 6
   * - plain write
     - 6
     - 5
   * - word read in the window
     - 15
     - 9
   * - word write in the window
     - 14
     - 8
   * - atomic
     - 18
     - 12
   * - DMA beat read in the window
     - 19
     - 13
   * - DMA beat write in the window
     - 18
     - 12

Each rule of the arbiter was also removed in turn from a copy of the models to see which check catches it:

.. list-table:: Rules removed
   :header-rows: 1

   * - Rule removed
     - Pipeline model
     - Message model
   * - hold by the pending-address table
     - access between an atomic's phases
     - not run
   * - age order of load phases
     - passes
     - an atomic takes a word ahead of an older waiting request
   * - promotion of passed store phases
     - passes
     - a store phase passed more than twice
   * - the pointer keeps waiting requests ahead of granted ones (pointer after the last grant instead)
     - passes
     - passes
   * - age order and the pointer rule together
     - a DMA beat past its bound (spin on two words of its row)
     - not run
   * - the core waits for ``dmem_host_core_idle``
     - core request while its previous one is inside
     - core request while its previous one is inside

In the pipeline model age order and the pointer rule each suffice to bound every request, and promotion is not
needed for the bounds, because a requester holds one request and needs at least three cycles between grants.
All three rules are kept. The message model, in which the phases take any time, fails without promotion (a
store phase is passed again and again) and, on its direct check of that order, without age order.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

Both models were cut down to finish within five minutes. Both leave out banks 2 to 7, every row but one plain
row and one window row, data of plain words, data values beyond one bit, the core's fixed interval between
accesses (the core sends again as soon as its response arrives) and the AXI interfaces of the DMA engine and the
host.

.. list-table::
   :header-rows: 1

   * - Model
     - Requests it contains
     - Also left out
   * - ``dmem_protocol.m``
     - Load-store port: vector read, ``sws``, ``tas`` on ``W0`` and ``faa`` on ``W1``. DMA: beat reads of the
       window row and of the plain row of bank 0. Host: read, write and test-and-set on ``W0`` and
       fetch-and-add on ``W1``. Core and DMA soft resets.
     - vector writes, plain word accesses of the core and the host, ``lws``, DMA writes, test-and-set on
       ``W1``
   * - ``dmem_pipeline.m``
     - Load-store port: vector read and write, ``lws``, ``sws``, ``tas`` and ``faa`` on ``W0``, ``faa`` on
       ``W1``. DMA: beat reads and writes of the window row and of the plain row of bank 1. Host: read and write
       of ``W0``, read of the plain word of bank 0, test-and-set on ``W0`` and fetch-and-add on both words.
       Core soft reset.
     - plain word accesses of the core, host writes of plain words, DMA beats in the plain row of bank 0,
       test-and-set on ``W1``, DMA soft reset (which only stops DMA requests, as an idle DMA engine does)

Decisions
~~~~~~~~~

These points were open in the architecture and are fixed here:

* A write responds in the cycle after its grant, a read two cycles after it, and an atomic in the cycle after
  its store phase, so a requester's register is free again when its response arrives.
* The table entry is cleared at the end of the store phase's grant cycle, not when the response is sent.
* Promoted store phases are ordered among themselves by the age of their load phases. The message model found
  that two store phases can be promoted in one round when their modify steps finish together, and that the
  younger one is then passed a second time. In the cycle-level arbiter they are one cycle apart, so the younger
  waits one cycle (case "two store phases in one bank").
* After a cycle with grants the pointer moves to the first request left waiting after the last one granted. The
  first version moved it to the first request left waiting in the current order, which keeps a granted
  requester ahead of a waiting one when the request in front of both is held back. The message model found a
  host write passed four times, twice by the DMA engine, while an atomic of the load-store port was held back
  by age order. The cycle-level arbiter cannot reach that state (a check for it in the pipeline model never
  fired), so it has no directed case.
* The limit on passes in the message model counts both phases of an atomic and every store phase in service.
  A limit of one pass per other requester failed there: a DMA read was passed by two store phases in service
  and by the load and store phases of new atomics from both other requesters.
* A bank serves one access per cycle even when two word accesses fall in its two macros.
* The arbiter learns of requester resets from ``host_dmem_core_reset`` and ``host_dmem_dma_reset`` and reports
  ``dmem_host_core_idle`` for the release of the core's soft reset.

Cases from model checking
-------------------------

Each case starts from ``rst_n`` with the pointer at the load-store port. ``W0`` and ``W1`` are two words in one
window row of bank 0 (for example 0x1f000 and 0x1f004), and the window beat is the beat that covers both.
Cycle 0 is the cycle of the first transfer, and every request named in a cycle is transferred in that cycle with
ready high. Latencies count the transfer and response cycles. The name of each case says which run produced the
counterexample. The request sequences follow the counterexample traces, shortened where other requests played
no part, and the case from the message model is recast in cycles. The expected outcomes were worked out by hand
from the rules above.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Case
     - Request sequence
     - Expected outcome
   * - atomic against atomic on one word (table removed)
     - Cycle 0: load-store ``faa`` on ``W0``. Cycle 1: host fetch-and-add on ``W0``.
     - Load-store load phase granted in cycle 1 and store phase in cycle 4, response in cycle 5 with the
       initial value. The host load phase is held in cycles 2 to 4 and granted in cycle 5. The host response
       comes in cycle 9 with the load-store port's new value, and ``W0`` ends as the initial value plus both
       addends.
   * - core reset with a request inside (early release)
     - Cycle 0: load-store vector read. ``host_dmem_core_reset`` high from cycle 2. Load-store vector read in the
       first cycle after the reset is released.
     - No load-store response in cycle 3. ``dmem_host_core_idle`` is low in cycles 1 to 3 and high from cycle 4,
       so the reset is released in cycle 4 at the earliest. The new request is transferred in the cycle it is
       presented.
   * - spin on two words of a row (age order and pointer rule removed)
     - Cycle 0: load-store ``tas`` on ``W0`` and DMA write of the window beat. Cycle 3: host fetch-and-add on
       ``W1``. Each of the two then sends the same atomic again in the cycle after each of its responses.
     - Load-store load phase in cycle 1 and store phase in cycle 4. The host load phase is held back by age in
       cycles 4 and 5. The DMA write is granted in cycle 5 and responds in cycle 6. The host load phase is
       granted in cycle 6 and returns the value the DMA wrote to ``W1``.
   * - two store phases in one bank, both passed (message model, promoted store phases)
     - Cycle 0: load-store ``faa`` on ``W0`` and host fetch-and-add on ``W1``. Cycle 3: DMA read of a beat in
       the plain region of bank 0.
     - Load phases granted in cycles 1 (load-store) and 2 (host). The DMA read is granted in cycle 4 ahead of
       the load-store store phase, which is promoted and granted in cycle 5. The host store phase is passed in
       cycle 5 and granted in cycle 6. Responses: DMA and load-store in cycle 6, host in cycle 7, each atomic
       returning its word's initial value.
   * - three plain reads in one bank (plain read bound lowered)
     - Cycle 0: load-store vector read, DMA read of the window beat, host read of a plain word in bank 0.
     - Granted in cycles 1, 2 and 3 in that order, responses in cycles 3, 4 and 5. The host read takes six
       cycles, the worst case reached for a plain read.
   * - window read behind an atomic (window read bound lowered)
     - Cycle 0: load-store ``tas`` on ``W0``, DMA read of the window beat, host read of ``W0``.
     - Load phase in cycle 1, store phase in cycle 4, load-store response in cycle 5. The DMA read is held in
       cycles 2 to 4 and granted in cycle 5, the host read is granted in cycle 6 and responds in cycle 8
       (nine cycles) with the value 1. The DMA read also returns 1 in ``W0``.
