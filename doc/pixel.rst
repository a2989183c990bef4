Pixel slot
==========

The pixel slot applies gamma curves, resamples chroma between 4:4:4 and 4:2:2, and packs or unpacks Y and
CbCr vectors. It reads two vector registers (``va`` and ``vb``) in the issue cycle and writes one (``vd``)
through port P of the vector register file. Its state is four gamma tables held in two banks, the zero value of
each table, and the line state of the chroma filters. The instruction fields are listed in :doc:`spec`,
section Pixel slot. Lane values are 16-bit two's complement, except the gamma input and output, which are
unsigned.

Instructions
------------

.. list-table::
   :header-rows: 1

   * - Opcode
     - Mnemonic
     - Sources
     - Result in ``vd``
     - Latency
   * - 0x01
     - ``gamma``
     - ``va``, table ``t``
     - every lane through table ``t`` of the active bank
     - 6
   * - 0x02
     - ``down``
     - ``va`` Cb, ``vb`` Cr (4:4:4 planar)
     - interleaved co-sited CbCr of the previous word
     - 3
   * - 0x03
     - ``up``
     - ``va`` CbCr (interleaved), component bit
     - planar Cb or Cr of the previous word
     - 3
   * - 0x04, 0x05
     - ``packlo``, ``packhi``
     - ``va`` Y, ``vb`` CbCr
     - pixels 0 to ``LANES/2 - 1`` or ``LANES/2`` to ``LANES - 1`` in Y0 Cb0 Y1 Cr0 order
     - 2
   * - 0x06, 0x07
     - ``unpacky``, ``unpackc``
     - ``va`` low packed half, ``vb`` high packed half
     - the Y vector or the CbCr vector
     - 2

Latencies follow the rule of :doc:`spec`, section Core pipeline. The slot accepts one instruction per cycle,
except that a ``gamma`` keeps it busy in the next issue cycle: a non-NOP pixel-slot instruction in the bundle
that issues directly after a ``gamma`` is ``ILLEGAL``. The rule holds for both values of ``LANES``, and stall
cycles between the two bundles do not lift it. Two pixel-slot results due in one cycle are two writes through
port P and raise ``WRITE_CONFLICT`` on the later instruction (for example a ``packlo`` issued four cycles after
a ``gamma``).

Gamma
-----

Formula
~~~~~~~

Each table ``t`` holds 128 segments, each with an unsigned 16-bit base ``B[s]`` and a signed 16-bit slope
``S[s]``, and one unsigned 16-bit zero value ``Z``. For an unsigned 16-bit input ``x``:

* ``x = 0`` gives ``Z``.
* Otherwise ``p`` is the position of the leading one (0 to 15) and ``m = (x << (15 - p)) mod 2^16`` is the
  input normalised so that the leading one sits in bit 15. The segment is ``s = 8p + m[14:12]`` and the
  fraction is ``f = m[11:0]``.
* The result is ``y = clamp(B[s] + floor((S[s] * f + 2048) / 4096), 0, 65535)``, computed without overflow.

For ``p >= 3`` the index bits are the three bits below the leading one and ``f`` is the remaining ``p - 3`` bits
shifted to the top of 12 bits, so ``y`` equals ``B + floor((S * r + 2^(n-1)) / 2^n)`` with ``n = p - 3`` and
``r = x mod 2^n`` (``y = B`` when ``n = 0``). For ``p < 3`` the index takes the ``p`` bits below the leading one
followed by zeros (``x = 3`` gives ``s = 12``), and ``f = 0``. ``S`` is therefore the rise over the whole
segment, and the rounding is half up.

Host view of the tables
~~~~~~~~~~~~~~~~~~~~~~~

The host and the DMA engine write the shadow bank only. Every write goes to all 16 copies at once.

.. list-table::
   :header-rows: 1

   * - Address
     - Contents
   * - 0x50000 + 512 t + 4 s
     - segment ``s`` of table ``t``: [15:0] ``B[s]``, [31:16] ``S[s]``
   * - control register 0x0c8 + 4 t
     - ``GAMMA_ZERO[t]``: [15:0] ``Z`` of table ``t``

The window and the ``GAMMA_ZERO`` registers are write-only. Reads return 0 with ``OKAY``, and ``wstrb`` is
ignored (every write stores the whole word).

Banks and the swap
~~~~~~~~~~~~~~~~~~

One bank is active and the other is the shadow. A ``gamma`` reads the bank that is active in its issue cycle.
Writing ``GAMMA_CTRL.ARM`` = 1 arms a swap. The swap happens at the end of the issue cycle of a ``pop`` whose
group holds the start-of-frame beat, if ``ARM`` was set at the start of that cycle. The swap exchanges the
banks, clears ``ARM`` and sets ``IRQ_STATUS.GAMMA_SWAP``. A ``gamma`` in the pop's bundle or earlier therefore
finishes on the old bank, and a ``gamma`` in any later bundle uses the new one. Each of the ``C`` pops of a
start-of-frame group qualifies, so only the first swaps unless the arm is written again.

A shadow write waits while a ``gamma`` issued before the last swap still reads the bank that became the
shadow. Table reads take place in the cycle after issue (lanes 0 to 15) and the cycle after that (lanes 16 to
31), whether or not the core is stalled, so a shadow write waits only in the two cycles after a swap (one at
``LANES`` = 16) and never on stream back-pressure. Otherwise a shadow write is taken in the cycle it arrives and
is seen by every ``gamma`` that reads its bank afterwards.

A shadow write lands in the bank that is the shadow in the cycle the tables take it. Because the swap exchanges
the banks at the end of its pop's issue cycle ``s``, a write taken in cycle ``s`` or earlier lands in the bank
that becomes active, and a write taken in cycle ``s + 1`` or later lands in the new shadow. A swap never splits,
drops or repeats a write. The four shadow writes of one DMA beat are separate writes, so a swap between them
leaves the earlier words in the bank that becomes active and the later ones in the new shadow. The cycle in
which the tables take a write of the host or of the DMA engine, counted from its handshakes on the host slave
or on the AXI4 master, is given in :doc:`interface`, section Shadow write timing.

Reference tables
~~~~~~~~~~~~~~~~

The table contents are the program's choice. The reference tables, built by ``dv/py/gamma_tables.py``, take a
12-bit linear code ``n`` placed as ``x = 16 n`` and give a 12.3 fixed-point result, so that ``y / 8``
approximates ``4095 * V(n / 4095)`` in 12-bit units. Each segment is fitted over all its 16-bit inputs up to
65520 (minimax line through the chord, then the best quantised base and slope within two and three codes of
it). Table 0 is the BT.709 OETF, table 1 the power ``1/2.4``, table 2 the power ``1/2.2`` and table 3 linear.
Over every 12-bit code, against the curve in double precision:

.. list-table::
   :header-rows: 1

   * - Curve
     - Worst error (12-bit LSB)
     - At code
     - Limit
   * - BT.709 OETF
     - 0.8174
     - 2171
     - 1
   * - ``V = L^(1/2.4)``
     - 0.7015
     - 2301
     - 1

The figures are printed by ``python3 dv/py/gamma_accuracy.py``. An integer 12-bit output would add up to half an
LSB of rounding and exceed the limit in the top octave.

Chroma resampling
-----------------

Line position
~~~~~~~~~~~~~

``down`` and ``up`` work on one line at a time, one vector word per instruction in line order. An instruction
with the line-start bit takes word 0 of a new line, samples ``LINE_WIDTH`` as the line width ``W`` (0 is taken
as 1 and values above ``MAX_LINE`` as ``MAX_LINE``), and resets that filter's state. Each following instruction
of the same filter takes the next word ``k``.
``down`` has one line state for both components and ``up`` one for each component, selected by the component
bit. The result of an instruction taking word ``k`` is word ``k - 1`` of the output line, so the result of a
line-start instruction is word -1 and one more instruction is issued after the last word to get the last
output word. Its source lanes are ignored.

Edges are replicated. The extended input line is ``e(j) = x(min(max(j, 0), W - 1))``, where ``x(j)`` is pixel
``j`` of the line as received, so lanes at or past ``W`` are never used. A ``down`` or ``up`` of a filter that
has had no line start since reset gives an undefined result.

``down``
~~~~~~~~

``down`` takes 4:4:4 Cb in ``va`` and Cr in ``vb`` and gives co-sited 4:2:2 chroma in interleaved order. For
the word ``w = k - 1`` and ``i`` from 0 to ``LANES/2 - 1``, with ``P = LANES * w + 2i``:

* lane ``2i`` is ``filter(Cb, P)`` and lane ``2i + 1`` is ``filter(Cr, P)``,
* ``filter(c, P) = sat((T + R) >> shift)``, with
  ``T = c0 e(P) + c1 (e(P-1) + e(P+1)) + c2 (e(P-2) + e(P+2)) + c3 (e(P-3) + e(P+3))``.

``>>`` is an arithmetic shift, ``R = 2^(shift-1)`` for a shift above zero and 0 otherwise, and ``sat`` clamps to
the signed 16-bit range. The coefficients and the shift are those of ``CHROMA_DOWN`` in the issue cycle. A
filter with fewer taps sets its outer coefficients to zero.

``up``
~~~~~~

``up`` takes interleaved chroma in ``va`` (lane ``2i`` Cb and lane ``2i + 1`` Cr of pixel ``LANES * k + 2i``)
and gives the planar component selected by the component bit (0 Cb, 1 Cr). Sample ``q`` of the component is
the one co-sited with pixel ``2q``, and only samples of pixels below ``W`` are used: ``c(q) = x(min(max(q, 0),
Q - 1))`` with ``Q = ceil(W / 2)``. For the word ``w = k - 1`` and pixel ``P = LANES * w + i``:

* even ``P`` gives ``c(P / 2)``,
* odd ``P`` gives ``sat((u0 (c(q) + c(q+1)) + u1 (c(q-1) + c(q+2)) + R) >> shift)`` with ``q = (P - 1) / 2``.

``sat``, ``R`` and the shift are as for ``down``, with the fields of ``CHROMA_UP`` in the issue cycle.

Pack and unpack
---------------

For ``i`` from 0 to ``LANES/2 - 1`` and ``h = 0`` (``packlo``) or ``LANES/2`` (``packhi``), lane ``2i`` of the
result is ``va[h + i]`` and lane ``2i + 1`` is ``vb[h + i]``. With CbCr in co-sited interleaved order this gives
Y0 Cb0 Y1 Cr0 Y2 Cb2 and so on. ``unpacky`` gives ``va[2i]`` in lane ``i`` and ``vb[2i]`` in lane
``LANES/2 + i``, and ``unpackc`` the same with lanes ``2i + 1``. Unpacking the results of ``packlo`` and
``packhi`` returns the original vectors.

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Core ``csrw``
     - Reset
     - Fields
   * - 0x0c0
     - ``GAMMA_CTRL``
     - RW
     - yes
     - 0
     - [0] ``ARM``: 1 arms a swap at the next start-of-frame pop, 0 cancels it; reads the current arm
   * - 0x0c4
     - ``GAMMA_STATUS``
     - RO
     - no
     - 0
     - [0] ``BANK``: the active bank
   * - 0x0c8 to 0x0d4
     - ``GAMMA_ZERO[t]``
     - WO
     - no
     - undefined
     - [15:0] zero value of table ``t`` in the shadow bank
   * - 0x0e0
     - ``CHROMA_DOWN``
     - RW
     - yes
     - 0
     - [7:0] ``c0``, [14:8] ``c1``, [21:15] ``c2``, [28:22] ``c3`` (``c0`` to ``c3``, each signed), [31:29] ``shift``
   * - 0x0e4
     - ``CHROMA_UP``
     - RW
     - yes
     - 0
     - [7:0] ``u0``, [15:8] ``u1`` (``u0`` and ``u1``, each signed), [19:16] ``shift``

For example a seven-tap half-band filter with gain 128 is ``c0`` = 68, ``c1`` = 44, ``c2`` = 0, ``c3`` = -14,
``shift`` = 7, and the four-tap interpolation (-1, 9, 9, -1) / 16 is ``u0`` = 9, ``u1`` = -1, ``shift`` = 4.

Meeting requests
----------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - ``GAMMA_CTRL`` written in the cycle of a start-of-frame pop
     - the swap happens if ``ARM`` was set before the cycle, and ``ARM`` then takes the written value
   * - host and core write ``GAMMA_CTRL`` in one cycle
     - the core's value is kept
   * - shadow write while a ``gamma`` issued before the last swap reads that bank
     - the write waits until the read is done, at most two cycles
   * - shadow write taken by the tables in the issue cycle of a pop that swaps
     - it goes to the bank that becomes active
   * - shadow write taken by the tables in the cycle after that issue cycle
     - it goes to the new shadow
   * - ``gamma`` in the bundle of a start-of-frame pop that swaps
     - it uses the old bank
   * - pixel-slot instruction in the bundle after a ``gamma``
     - ``ILLEGAL``
   * - two pixel-slot results due in one cycle
     - ``WRITE_CONFLICT``

Resets
------

``rst_n`` makes bank 0 active and clears ``ARM``, and shadow writes are refused in its first cycle after release.
The core soft reset drops the instructions in flight and the chroma line state, and leaves the active bank, the
arm, the tables and the zero values as they are. Shadow writes are taken during a core soft reset.

Implementation
--------------

``fbd_pixel`` holds ``fbd_gamma_tables``, ``fbd_gamma``, ``fbd_chroma_down``, ``fbd_chroma_up`` and the pack
logic. It adds these ports to those of :doc:`microarchitecture` (``pixel_vector_raddr_a``,
``pixel_vector_raddr_b``, ``vector_pixel_rdata_a``, ``vector_pixel_rdata_b``, ``pixel_vector_write``,
``pixel_vector_waddr``, ``pixel_vector_wdata``):

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``rst_n``, ``system_rst_n``
     - in
     - 1
     - core reset (pipelines, chroma state) and system reset (bank, arm, write port)
   * - ``scalar_core_stall``
     - in
     - 1
     - freeze
   * - ``scalar_pixel_issue_e``, ``scalar_pixel_instr_e``
     - in
     - 1, ``pixel_instr_t``
     - legal non-NOP pixel-slot instruction issuing
   * - ``scalar_pixel_pop_frame_start_e``
     - in
     - 1
     - a ``pop`` issuing whose group holds the start-of-frame beat
   * - ``pixel_scalar_busy``
     - out
     - 1
     - the bundle in E would be the one after a ``gamma``
   * - ``host_pixel_gamma_write``, ``host_pixel_gamma_address``, ``host_pixel_gamma_wdata``
     - in
     - 1, 10, 32
     - shadow write, held until ready; address [9] selects ``GAMMA_ZERO[address[1:0]]``, else
       ``{t, s}`` in [8:0]
   * - ``host_pixel_gamma_zero_wdata``
     - in
     - 16
     - the zero value of a shadow write with address [9] set, from a register of its own, because
       ``host_pixel_gamma_wdata`` also drives the data pins of every table macro
   * - ``pixel_host_gamma_ready``
     - out
     - 1
     - the shadow write is taken in this cycle
   * - ``host_pixel_gamma_arm_write``, ``host_pixel_gamma_arm``
     - in
     - 1, 1
     - ``GAMMA_CTRL`` write after the host and core writes are merged
   * - ``pixel_host_gamma_armed``, ``pixel_host_gamma_bank``
     - out
     - 1, 1
     - ``GAMMA_CTRL.ARM`` and ``GAMMA_STATUS.BANK``
   * - ``pixel_host_gamma_swap``
     - out
     - 1
     - one-cycle pulse in the cycle after a swap
   * - ``host_pixel_chroma_down``, ``host_pixel_chroma_up``, ``host_pixel_line_width``
     - in
     - 32, 20, 14
     - ``CHROMA_DOWN``, ``CHROMA_UP`` [19:0] and ``LINE_WIDTH``
   * - ``pixel_trace_write``, ``pixel_trace_waddr``, ``pixel_trace_wdata``
     - out
     - 1, 5, vector
     - port P writes

Each of the 16 table copies has one ``fbd_ram_sp`` of 512 x 32 bits per bank (row ``128 t + s``), which the
wrapper maps to two ``fakeram7_256x32`` macros, 64 macros in all. Copy ``i`` serves lane ``i`` and, at 32
lanes, lane ``16 + i``. Every read launched is captured into a hold register in the next cycle. The two hold
entries alternate between successive gammas, so the rows of a gamma frozen by a stall survive the reads of the
next one. Every lane of the operand is normalised at once, and the read half then picks one address and point
per copy. The hold entry and half that the multiply reads are decoded from the stage behind it and registered
one cycle ahead.

.. list-table:: Gamma pipeline
   :header-rows: 1

   * - Cycle
     - Lanes 0 to 15
     - Lanes 16 to 31
   * - issue
     - operand, bank and table captured
     -
   * - next clock
     - index and macro address, read launched
     -
   * - second clock
     - row captured
     - index and macro address, read launched
   * - third clock
     -
     - row captured
   * - issue + 3
     - slope multiply
     -
   * - issue + 4
     - add and clamp, held
     - slope multiply
   * - issue + 5
     - written
     - add and clamp, written

Clock rows run whether or not the core stalls. Issue rows count issue cycles. ``down`` and ``up`` capture the
replicated word in the issue cycle, form the pre-added pairs and products in the next and the rounded,
shifted and saturated sum in the third. The product cycle writes each coefficient times each of its samples as
one row per coefficient bit, without pre-adding the pairs, with the sign bit of each row inverted rather than
extended. It reduces the rows of a result and one correction row to a carry-save pair in a tree of 3:2
compressors and registers the pair as generate and propagate bits. The correction row holds ``R`` and the
constants that the inverted sign bits leave out. It depends only on the coefficients and the shift, so it is
summed from ``CHROMA_DOWN`` or ``CHROMA_UP`` and registered with them in the issue cycle. The sum cycle resolves
the pair with a parallel-prefix carry network, and clamps when bits 15 and up of the shifted sum are not all
equal. Pack and unpack register the interleaved vector in the issue cycle. Every datapath register is enabled only by an
instruction in its stage, so an empty slot toggles none of them.
