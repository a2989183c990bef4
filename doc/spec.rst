Frostburg-DSP reference manual
==============================

Frostburg-DSP is a three-slot VLIW vector processor for per-line pixel work. A 128-bit bundle holds one
instruction for each slot: the scalar slot (branches, loops, address generation, loads and stores, stream
access, control registers), the vector slot (dot products and a vector ALU) and the pixel slot (gamma, chroma
resampling, pack and unpack). Every latency is exposed and fixed. The core never interlocks on register
dependencies. It stalls only on the data-memory port, on stream access and on the two wait instructions.

The ports and registers seen by an integrator are specified in :doc:`interface`. This manual specifies the
programmer's view and the timing that the bundle-level reference model reproduces.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Name
     - Default
     - Legal values
     - Meaning
   * - ``LANES``
     - 32
     - 16, 32
     - 16-bit lanes per vector register
   * - ``WIN_ROWS``
     - 5
     - 3, 5, 7
     - rows of the sliding window
   * - ``MAX_LINE``
     - 4096
     - 2048 to 8192, a multiple of ``LANES``
     - longest line in pixels

Derived values used below: ``H = (WIN_ROWS - 1) / 2`` (halo), ``WIN_COLS = LANES + 2H``,
``VBYTES = 2 * LANES`` (bytes in a vector), ``ROWS_PER_WORD = LANES / 16`` (line-buffer macro rows per vector
word) and ``ADV_INTERVAL = 2 * ROWS_PER_WORD``.

Processor state
---------------

.. list-table::
   :header-rows: 1

   * - State
     - Size
     - Reset value
   * - Scalar registers ``r0`` to ``r15``
     - 32 bits each
     - undefined
   * - Vector registers ``v0`` to ``v31``
     - ``LANES`` lanes of 16 bits
     - undefined
   * - Accumulators ``a0`` to ``a3``
     - ``LANES`` lanes of 40 bits
     - undefined
   * - Window
     - ``WIN_ROWS`` rows of ``2 * LANES + H`` cells of 16 bits
     - undefined
   * - Line buffers
     - ``WIN_ROWS - 1`` lines of ``MAX_LINE / LANES`` words
     - undefined
   * - Loop stack
     - three entries of start, end and count
     - empty
   * - Control registers
     - see :doc:`interface`
     - as listed there

Register ``r0`` is an ordinary register. Lane ``i`` of a vector holds pixel ``LANES * w + i`` of vector word
``w`` of a line. Lane values are 16-bit two's complement wherever an instruction does arithmetic on them.

Core pipeline
-------------

Fetch presents the program counter to the instruction memory (or the loop buffer) in stage F1, the bundle is
captured in F2, and all three slots decode and issue in stage E. A bundle *issues* in the cycle in which it is in
E and the core is not stalled. Every latency in this manual is counted in issue cycles: an instruction issued in
cycle ``t`` with latency ``L`` writes its result at the end of cycle ``t + L - 1``, and the result is read by a
bundle that issues in cycle ``t + L`` or later. A bundle that issues earlier reads the old value. All reads of a
bundle happen in its issue cycle, before any write of that cycle.

A stall freezes the whole core: fetch, decode, every slot pipeline, the window sequencer and every latency
counter, except as stated for the data-memory port below. Cycles spent stalled are not counted by any latency.
Units outside the core (stream FIFOs, host, data memory, DMA) keep running. The stall sources are:

.. list-table::
   :header-rows: 1

   * - Source
     - Class
     - Released when
   * - a data-memory access while the port interval of the previous one runs
     - port
     - the previous interval ends
   * - ``pop`` with its vector not yet assembled
     - stream
     - the vector is assembled
   * - ``push`` with fewer than ``LANES / 8`` free beats in the output FIFO
     - stream
     - the space is there
   * - ``wfl``
     - stream
     - the line threshold is met (see Stream access)
   * - ``wff``
     - stream
     - a start-of-frame beat is at the head of the input

.. list-table:: Latencies
   :header-rows: 1

   * - Operation
     - Latency
     - Issue rule
   * - scalar ALU, ``li``, ``lui``, ``csrr``, post-increment address update
     - 1
     - every cycle
   * - ``csrw``
     - 1 (seen by the next bundle's reads and dot products)
     - every cycle
   * - taken branch, ``j``
     - two delay slots
     - every cycle
   * - ``loop``, ``loopr``
     - two delay slots before the body
     - every cycle
   * - ``pop``
     - 1
     - stalls until assembled
   * - plain load ``lw``, ``vld``
     - ``L_LD`` = 8
     - port
   * - plain store ``sw``, ``vst``
     - ``L_ST`` = 7 (port interval)
     - port
   * - synchronisation load ``lws``
     - ``L_LDS`` = 18
     - port
   * - synchronisation store ``sws``
     - ``L_STS`` = 17 (port interval)
     - port
   * - ``tas``, ``faa``
     - ``L_AT`` = 20
     - port
   * - window advance ``adv``
     - ``1 + ROWS_PER_WORD`` (3 at 32 lanes)
     - at least ``ADV_INTERVAL`` issue cycles after the previous ``adv``
   * - vector ALU
     - 2
     - every cycle
   * - dot product, vector result
     - 5
     - every cycle
   * - dot product, accumulator result
     - 1 (a dot product issued in the next cycle may accumulate onto it)
     - every cycle
   * - ``gamma``
     - 6
     - a non-NOP pixel-slot instruction in the next bundle that issues is ``ILLEGAL``
   * - ``down``, ``up``
     - 3
     - every cycle
   * - ``packlo``, ``packhi``, ``unpacky``, ``unpackc``
     - 2
     - every cycle

The five data-memory latencies are parameters of ``fbd_pkg``, each at or above the worst-case latency derived for
its access in :doc:`dmem`.

Data-memory port
~~~~~~~~~~~~~~~~

Loads, stores, ``tas`` and ``faa`` occupy the load-store port for their fixed latency ``L``. One counter per
access carries both the port interval and the latency: it starts at ``L`` in the issue cycle and counts every cycle
in which the core either advances or is stalled on the port, and it freezes during stream stalls. A load's data
is written when the counter ends, which is at the end of cycle ``t + L - 1`` when nothing stalls. A data-memory
access that reaches issue while the previous access's counter runs stalls the core (port class) until that
counter ends, and it then issues in the next cycle, so its bundle sees the previous load's result. Stream pops,
pushes and window advances do not use the port and issue during its interval. Data that the memory returns early
is held in the port. A response that has not arrived when the counter ends is a ``BOUND`` error.

The data memory is specified in :doc:`dmem`. Its arbiter answers every access within the bound derived there,
so a program never meets ``BOUND`` on this design. The error remains the port's check of that contract.

Write ports and conflicts
~~~~~~~~~~~~~~~~~~~~~~~~~

The scalar register file has two write ports: port A for results of the issue stage (ALU, ``li``, ``lui``,
``csrr``, address updates) and port B for data-memory returns (``lw``, ``lws``, ``tas``, ``faa``). The vector
register file has three: port L for the load-store port (``vld``, ``pop``), port V for the vector slot and port P
for the pixel slot. A register write conflict is either two writes through one port in one cycle, or two writes
to one register in one cycle through different ports. It is detected when the later of the two instructions
issues. That instruction is the faulting instruction, its bundle is the faulting bundle, and the error
``WRITE_CONFLICT`` is raised. Where both belong to one bundle, the faulting instruction is the pixel slot's, then
the vector slot's, so the scalar slot's write is kept over the vector slot's and the vector slot's over the pixel
slot's. A load with post-increment writes its address register through port A and its data through port B, and
these two never conflict with each other even when they name one register, because they happen in different
cycles. For the check, a pending load's write is placed in the cycle in which its counter would end if the core
stalled no further, so a conflict is raised for every real collision, and also where a later port stall would
have separated the two writes.

Errors
~~~~~~

A program error makes the faulting instruction take no effect at all (no register or memory write, no
request, no stream or window operation). The other instructions of the faulting bundle complete, except those
that fail a check of their own. A bundle stalls on its scalar instruction before any check, and its errors are
checked in the cycle in which it issues (a misaligned ``lw`` first waits for the port). No later bundle
issues: the bundles already fetched are discarded, instructions issued earlier finish their writes, and the core
halts with the cause in ``CAUSE`` and the faulting bundle's PC in ``ERROR_PC``. Only the first error of a run is
recorded. A bound violation is raised in the last cycle of the access's latency when no response has arrived.
The bundle in issue in that cycle does not issue, no later bundle issues, and the PC recorded is that of the
bundle holding the access. A bundle at an address past the end of instruction memory is not decoded and raises
``FETCH_RANGE`` alone, with ``ERROR_PC`` holding the address modulo 2048.

.. list-table:: Error causes
   :header-rows: 1

   * - Code
     - Name
     - Raised by
   * - 0
     - ``NONE``
     - no error since the last run command
   * - 1
     - ``ILLEGAL``
     - an undefined opcode, a reserved field value listed below, or a pixel-slot instruction in the bundle
       that issues directly after a ``gamma``
   * - 2
     - ``LOOP_OVERFLOW``
     - ``loop`` or ``loopr`` with a non-zero count when three loops are active
   * - 3
     - ``LOOP_NEST``
     - a loop body that is empty, or that does not end before the enclosing body ends
   * - 4
     - ``MISALIGNED``
     - a word access not on a 4-byte boundary, a vector access not on a ``VBYTES`` boundary
   * - 5
     - ``ADDR_RANGE``
     - a data-memory address at or above 128 KB
   * - 6
     - ``ADDR_REGION``
     - a plain access in the synchronisation window or a synchronisation access outside it
   * - 7
     - ``ADV_INTERVAL``
     - ``adv`` issued fewer than ``ADV_INTERVAL`` issue cycles after the previous ``adv``
   * - 8
     - ``WRITE_CONFLICT``
     - see Write ports and conflicts
   * - 9
     - ``FETCH_RANGE``
     - a bundle at an address past the end of instruction memory reaches issue
   * - 10
     - ``BOUND``
     - a data-memory response missing when its fixed latency ends

The checks run in the order of the table's codes, and the first that applies is recorded.

Bundle format
-------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Slot
   * - [127:80]
     - scalar slot, 48 bits
   * - [79:32]
     - vector slot, 48 bits
   * - [31:0]
     - pixel slot, 32 bits

An all-zero slot field is a NOP in every slot, so the all-zero bundle does nothing. Opcode 0 is a NOP in every
slot, whatever its other bits. Field bits that an
instruction does not use are ignored. In the tables below, bit positions are within the slot.

Scalar slot
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Use
   * - [47:42]
     - ``op``
     - opcode
   * - [41:37]
     - ``rd``
     - scalar destination (``rd[4]`` must be 0, else ``ILLEGAL``) or vector register
   * - [36:33]
     - ``ra``
     - first scalar source, base address
   * - [32:29]
     - ``rb``
     - second scalar source, store data, addend
   * - [28:27]
     - ``amode``
     - address mode: 0 offset, 1 post-increment, 2 post-increment modulo, 3 ``ILLEGAL``
   * - [26:16]
     - ``target``
     - branch target or loop end, a bundle address
   * - [15:0]
     - ``imm``
     - immediate

``sext(imm)`` is the immediate sign-extended to 32 bits and ``zext(imm)`` zero-extended.

.. list-table:: Scalar instructions
   :header-rows: 1

   * - Opcode
     - Mnemonic
     - Operation
   * - 0x00
     - ``nop``
     -
   * - 0x01 to 0x0c
     - ``add sub and or xor sll srl sra slt sltu min max``
     - ``rd = ra op rb``; shifts use ``rb[4:0]``; ``slt`` and ``min``, ``max`` are signed, ``sltu`` unsigned;
       comparisons give 1 or 0
   * - 0x10
     - ``addi``
     - ``rd = ra + sext(imm)``
   * - 0x11 to 0x13
     - ``andi ori xori``
     - ``rd = ra op zext(imm)``
   * - 0x14 to 0x16
     - ``slli srli srai``
     - ``rd = ra shift imm[4:0]``
   * - 0x17
     - ``slti``
     - ``rd = (ra < sext(imm))`` signed
   * - 0x18
     - ``li``
     - ``rd = sext(imm)``
   * - 0x19
     - ``lui``
     - ``rd = imm << 16``
   * - 0x1c
     - ``csrr``
     - ``rd = CSR[imm[9:0] * 4]``
   * - 0x1d
     - ``csrw``
     - ``CSR[imm[9:0] * 4] = ra`` where the core may write that register, else no effect
   * - 0x20 to 0x25
     - ``beq bne blt bge bltu bgeu``
     - branch to ``target`` if ``ra cond rb`` (``blt``, ``bge`` signed)
   * - 0x26
     - ``j``
     - branch to ``target``
   * - 0x28
     - ``loop``
     - loop with count ``imm``, body from this PC + 3 to ``target``
   * - 0x29
     - ``loopr``
     - loop with count ``ra[15:0]``, body from this PC + 3 to ``target``
   * - 0x2a
     - ``halt``
     - halt after this bundle
   * - 0x2b
     - ``wfl``
     - wait for line
   * - 0x2c
     - ``wff``
     - wait for frame
   * - 0x2d
     - ``pop``
     - ``v[rd]`` = next component vector of the input stream
   * - 0x2e
     - ``push``
     - write ``v[rd]`` to the output stream; ``imm[0]`` end of line, ``imm[1]`` start of frame
   * - 0x2f
     - ``adv``
     - advance the window with ``v[rd]``; ``imm[1:0]`` mode: 0 normal, 1 first line, 2 flush, 3 ``ILLEGAL``
   * - 0x30
     - ``lw``
     - ``rd`` = word at the address, plain region
   * - 0x31
     - ``sw``
     - word at the address = ``rb``, plain region
   * - 0x32
     - ``vld``
     - ``v[rd]`` = vector at the address, plain region
   * - 0x33
     - ``vst``
     - vector at the address = ``v[rd]``, plain region
   * - 0x34
     - ``lws``
     - ``rd`` = word at the address, synchronisation window
   * - 0x35
     - ``sws``
     - word at the address = ``rb``, synchronisation window
   * - 0x36
     - ``tas``
     - ``rd`` = old word, word = 1, synchronisation window
   * - 0x37
     - ``faa``
     - ``rd`` = old word, word = old + ``rb``, synchronisation window

Any other opcode is ``ILLEGAL``. Arithmetic wraps modulo 2\ :sup:`32`.

Address generation
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - ``amode``
     - Address
     - Update of ``ra`` (port A, latency 1)
   * - 0 offset
     - ``ra + sext(imm)``
     - none
   * - 1 post-increment
     - ``ra``
     - ``ra + sext(imm)``
   * - 2 post-increment modulo
     - ``ra``
     - ``n = ra + sext(imm)``; if ``n >= MOD_BASE + MOD_SIZE`` then ``n - MOD_SIZE``; else if ``n < MOD_BASE``
       then ``n + MOD_SIZE``; else ``n``

``tas`` and ``faa`` always take their address from ``ra + sext(imm)``, ignore ``amode`` and never update
``ra``. The modulo comparisons are signed 32-bit comparisons. The
modulo update assumes ``|sext(imm)| < MOD_SIZE`` and ``ra`` inside the region, and gives an undefined value
otherwise. The address checks (alignment, range, region) apply to the address before the update, and a
faulting access does not update ``ra``.

Vector slot
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [47:43]
     - ``op``
   * - [42:38]
     - ``vd``
   * - [37:33]
     - ``va``
   * - [32:28]
     - ``vb``
   * - [27:23]
     - ``vc``
   * - [22:0]
     - ``fields``, below

.. list-table:: Dot-product fields
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [22:19]
     - ``set``
     - coefficient set
   * - [18]
     - ``terms5``
     - 0 three terms, 1 five terms
   * - [17:16]
     - ``base``
     - 0 zero, 1 the set's bias, 2 accumulator ``acc``, 3 ``ILLEGAL``
   * - [15:14]
     - ``acc``
     - accumulator index
   * - [13]
     - ``acc_write``
     - write the sum to accumulator ``acc``
   * - [12]
     - ``write_back``
     - write the rounded result to ``vd``
   * - [11:8]
     - ``row``
     - ``doth``: window row, 0 to ``WIN_ROWS - 1``; ``dotv``: signed offset of the centre term from row ``H``
   * - [7:4]
     - ``column``
     - signed column offset of the centre term
   * - [3:0]
     -
     - ignored

.. list-table:: Vector instructions
   :header-rows: 1

   * - Opcode
     - Mnemonic
     - Lane ``i`` of the result
   * - 0x01
     - ``doth``
     - dot product of the terms ``W[row][H + i + column + t - m]``, ``t = 0 .. n-1``
   * - 0x02
     - ``dotv``
     - dot product of the terms ``W[H + row + t - m][H + i + column]``
   * - 0x03
     - ``dotr``
     - dot product of the terms ``va[i]``, ``vb[i]``, ``vc[i]`` (three terms only; ``terms5`` = 1 is ``ILLEGAL``)
   * - 0x04, 0x05
     - ``vadd``, ``vsub``
     - ``va[i] +- vb[i]`` modulo 2\ :sup:`16`
   * - 0x06, 0x07
     - ``vmin``, ``vmax``
     - signed minimum, maximum of ``va[i]`` and ``vb[i]``
   * - 0x08 to 0x0a
     - ``vand``, ``vor``, ``vxor``
     - bitwise
   * - 0x0b to 0x0d
     - ``vshl``, ``vsra``, ``vsrl``
     - ``va[i]`` shifted by ``fields[3:0]``
   * - 0x0e
     - ``vsel``
     - ``vc[i] != 0 ? va[i] : vb[i]``
   * - 0x0f
     - ``vmov``
     - ``va[i]``
   * - 0x10
     - ``vbcast``
     - ``r[fields[3:0]][15:0]``
   * - 0x11
     - ``vbcasti``
     - ``fields[15:0]``
   * - 0x12
     - ``vslide``
     - lane ``i + k`` of the concatenation ``va, vb`` (``va`` lanes first), ``k = fields[5:0]``; ``k > LANES`` is
       ``ILLEGAL``
   * - 0x13, 0x14
     - ``vadds``, ``vsubs``
     - ``va[i] +- vb[i]`` saturated to the signed 16-bit range

Any other opcode is ``ILLEGAL``. ``n`` is 3 or 5 and ``m = (n - 1) / 2``. ``W[r][j]`` is cell ``j`` of window
row ``r`` as presented (see Sliding window). A ``doth`` or ``dotv`` whose terms would leave the window
(``row`` out of range, or ``|column| + m > H`` for ``doth``, ``|column| > H`` or a row outside ``0 .. WIN_ROWS-1``
for ``dotv``) is ``ILLEGAL``.

A dot product computes, per lane, the sum of ``c[t] * x[t]`` over its terms, where ``x[t]`` is the 16-bit
signed term and ``c[t]`` the 12-bit signed coefficient ``t`` of the set (``c0`` to ``c2`` for three terms).
The base (zero, the 32-bit signed bias sign-extended, or accumulator ``acc``) is added, and the 40-bit sum
``s`` wraps modulo 2\ :sup:`40`. With ``acc_write`` the sum is written to accumulator ``acc``. With
``write_back`` the result ``y = clamp((s + r) >> shift, sat_lo, sat_hi)`` is written to ``vd``, where ``>>`` is
an arithmetic shift done without overflow, ``r = 2^(shift-1)`` for a shift above zero and 0 otherwise (round
half up), and ``clamp(v, lo, hi) = min(max(v, lo), hi)``. The coefficient set is read in the issue cycle, so a
``csrw`` to a set is seen by dot products issued from the next bundle on. A dot product with neither
``acc_write`` nor ``write_back`` has no effect. A dot product that reads accumulator ``acc`` reads the sum of
the last dot product issued before it that wrote ``acc``.

Pixel slot
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [31:27]
     - ``op``: 0x01 ``gamma``, 0x02 ``down``, 0x03 ``up``, 0x04 ``packlo``, 0x05 ``packhi``, 0x06 ``unpacky``,
       0x07 ``unpackc``
   * - [26:22]
     - ``vd``
   * - [21:17]
     - ``va``
   * - [16:12]
     - ``vb``
   * - [11:10]
     - gamma table
   * - [9]
     - line start (resets the chroma filter state)
   * - [8]
     - component for ``up`` (0 Cb, 1 Cr)
   * - [7:0]
     - ignored

The pixel-slot instructions are specified in :doc:`pixel`. Pixel opcodes 0x08 to 0x1f are ``ILLEGAL``.

Fetch and loops
---------------

A taken branch issued in cycle ``t`` lets the next two bundles in fetch order issue (the delay slots) and then
fetch continues at the target. The delay slots are whatever fetch presents next, including a loop-back and the
count change that goes with it, and a taken branch never undoes them. A branch in a delay slot is allowed and
redirects after its own two delay slots.

``loop`` and ``loopr`` at address ``p`` have two delay slots, ``p + 1`` and ``p + 2``. With a count of zero the
instruction acts as a taken branch to ``target + 1`` (to address 0 when ``target`` is 2047). With a non-zero count it pushes the entry (start
``p + 3``, end ``target``, count) onto the loop stack. The body must be at least one bundle (``target >= p + 3``)
and, where a loop is already active, must end before the enclosing body ends (``target < end`` of the
enclosing entry), else ``LOOP_NEST``. A fourth active loop is ``LOOP_OVERFLOW``. Both checks apply only to a
non-zero count, and a loop with a count of zero raises neither.

Whenever fetch presents address ``f`` and the loop stack is not empty with ``f`` equal to the innermost end:
if the innermost count is above one, the count is decremented and the next fetch address is the innermost start;
otherwise the entry is popped and fetch goes on at ``f + 1``. A loop therefore costs no cycle. When a taken branch
redirects fetch, every entry whose body (start to end inclusive) does not contain the target is popped, from the
innermost outward, stopping at the first entry whose body contains the target. The effect of the branch comes
after any loop-back or pop done while fetching its delay slots.

Fetch reads bundles from the instruction memory, or from the 64-entry loop buffer while the innermost loop's
body has at most 64 bundles. Which of the two supplies a bundle never changes the cycle count. A bundle at address
2048 or above (fetch running past the end) raises ``FETCH_RANGE`` when it reaches issue.

Run, halt and the program counter
---------------------------------

After ``rst_n`` or a core soft reset the core is halted. Writing ``CTRL.RUN`` while the core is halted and not in
reset clears ``CAUSE``, empties the loop stack and starts fetch at ``START_PC``. The bundle at ``START_PC`` issues
3 cycles after ``bvalid`` of the run command rises. The core halts on ``halt``, on a program error, or when the
host writes ``CTRL.HALT``. On a host halt no further bundle issues, and a bundle stalled in issue is abandoned
without effect. In every case the instructions already issued complete their writes, and then ``STATUS.HALTED`` and
``IRQ_STATUS.HALTED`` are set. ``PC`` holds the address of the last bundle that issued. The faulting bundle of a
program error counts as issued, so after ``FETCH_RANGE`` ``PC`` holds its address modulo 2048.

Stream access
-------------

Input pixels arrive as 16-bit containers, eight to a 128-bit beat, container ``k`` of a beat in bits
``[16k+15:16k]``. A pixel has ``C`` components (``IN_FORMAT``, 1 to 4) in consecutive containers. Every line
starts on a new beat and holds ``LINE_WIDTH`` pixels, ``ceil(LINE_WIDTH * C / 8)`` beats. The input unit splits
a line into groups of ``LANES`` pixels (``LANES * C / 8`` beats, fewer in the last group of a line whose width is
not a multiple of ``LANES``). A ``pop`` returns component vector ``k`` of the current group, with lane ``i``
holding component ``k`` of pixel ``i`` of the group and lanes past the end of the line holding 0. The pops of a
group return components 0, 1, ..., ``C - 1`` in order, and the pop of component ``C - 1`` consumes the group.
Pops never cross the end of a line into the next.

A line that ends with ``tlast`` before its width is a short line: its missing containers read as 0 and
``ERROR_STATUS.LINE_SHORT`` is set. A line that reaches its width without ``tlast`` on its last beat is a long
line: ``ERROR_STATUS.LINE_LONG`` is set and the following beats up to and including the next ``tlast`` are
discarded. A beat with ``tuser[0]`` that is not the first beat of a line ends the current line as a short line
and starts a new line, and a beat with ``tuser[0]`` is never discarded as a long line's surplus. Discarded beats
are dropped at the input and never held, so they count neither towards ``WFL_THRESHOLD`` nor as a held ``tlast``
beat. These errors do not halt the core. ``IN_FORMAT`` must not change while beats of a line are held.

``LINE_WIDTH`` can be written at any time. Every unit that uses it samples it once per line, with 0 taken as 1
and values above ``MAX_LINE`` taken as ``MAX_LINE``, and uses the sampled width up to its next sample:

* the input unit in the cycle of the handshake of each line's first beat, which is a beat with ``tuser[0]`` or
  the first beat kept after reset or after the end of the previous line, so that every beat of a line is framed
  and split into groups with the width sampled at its first beat
* the window at advance 0 of each pass
* ``down`` and ``up`` at an instruction with the line-start bit

A sample sees a write that has taken effect in an earlier cycle. A width from 1 to ``LANES - 1`` is one partial
word and one group, and the register reads back the value written.

``wfl`` releases when the input holds at least ``WFL_THRESHOLD`` beats that have not been consumed by pops, or
holds a beat with ``tlast`` that has not been consumed. A waiting ``wfl`` issues in the cycle after the handshake
of the beat that meets its condition. At most ``64 + 3 * LANES * C / 8`` unconsumed beats are held (64 in the input
FIFO and three groups), so a threshold above that releases only on ``tlast``. ``wff`` releases when the oldest
unconsumed beat has ``tuser[0]`` set, and while the oldest unconsumed beat does not, it discards it. The zero
groups that pad a short line ahead of the start-of-frame beat are discarded with it. After ``wff`` releases, the
next pop returns component 0 of the frame's first group. Each release of ``wfl`` starts the line cycle count and
sets ``IRQ_STATUS.LINE``. The count stops in the first cycle in which the next ``wfl`` is in the issue stage, and
``LINE_CYCLES`` then holds the number of cycles from the release cycle (the issue cycle of the releasing ``wfl``)
to that cycle. A halt before the next ``wfl`` leaves ``LINE_CYCLES`` unchanged, as does the first ``wfl`` of a run.

``push`` writes ``v[rd]`` as ``LANES / 8`` beats, lane 0 first. With the end-of-line flag it writes only the first
``ceil(r / 8)`` beats, where ``r = ((OUT_WIDTH - 1) mod LANES) + 1``, and the last of them carries ``tlast``.
With the start-of-frame flag the first beat carries ``tuser[0]``. ``OUT_WIDTH`` counts 16-bit containers.

Sliding window
--------------

The window has ``WIN_ROWS`` rows. Row ``WIN_ROWS - 1`` is the incoming line, and rows 0 to ``WIN_ROWS - 2`` are
the stored lines, oldest first. A row holds ``2 * LANES + H`` cells covering words ``c - 2`` (its last ``H``
cells only), ``c - 1`` and ``c``, where ``c`` is the word of the last advance, and presents cells 0 to
``WIN_COLS - 1``. Cell ``j`` of the presented window is therefore pixel ``LANES * (c - 1) + j - H``, so lane ``i``
of a centred product is pixel ``LANES * (c - 1) + i``.

A pass over a line of ``N = ceil(LINE_WIDTH / LANES)`` words is ``N + 1`` advances, with ``LINE_WIDTH`` as
sampled at advance 0 of the pass (see Stream access). Advance ``k`` (``k`` from 0 to
``N - 1``) takes the incoming word ``k`` and, per row, shifts the row by ``LANES`` cells and appends that row's
word ``k``. For the incoming row that word is the source register, and for a stored row it is word ``k`` of that
line, read from its line buffer once in the pass. The incoming word is written into the oldest line's buffer at
word ``k``. Advance ``N`` reads and writes nothing and appends, in every row, ``LANES`` copies of that row's last
pixel. After advance ``N`` the buffer that was written becomes the newest stored line and the other lines move up
one row. Border rules:

* Left end: at advance 1, the ``H`` cells before pixel 0 take the value of pixel 0 of the same row.
* Right end: in every row, cells for pixels at ``LINE_WIDTH`` or above (unused lanes of a partial last word and
  all of advance ``N``) take the value of the row's pixel ``LINE_WIDTH - 1``.

The mode of a pass is the mode of its advance 0, and the mode fields of its other advances are ignored (mode 3
is ``ILLEGAL`` on every advance):

* normal: as above.
* first line: nothing is read, every stored row presents the incoming word, and the incoming word is written into
  every line buffer. The frame's first line is thereby replicated upward.
* flush: the source register is ignored and the incoming word is word ``k`` of the newest stored line, so the
  frame's last line is replicated downward by as many flush passes as the window has halo rows.

A dot product issued ``1 + ROWS_PER_WORD`` cycles or more after an ``adv`` sees the window after that advance,
and one issued earlier sees it before. An ``adv`` less than ``ADV_INTERVAL`` issue cycles after the previous one is
``ADV_INTERVAL`` (the oldest line's buffer reads both macro rows of the word and then writes them).

Control register access from the core
-------------------------------------

``csrr`` reads any register of the control page (byte offsets 0x000 to 0xfff) as the host would, without the
side effects of host reads. ``csrw`` writes ``SCRATCH``, ``OUT_WIDTH``, ``MOD_BASE``, ``MOD_SIZE``,
``WFL_THRESHOLD``, ``GAMMA_CTRL``, ``CHROMA_DOWN``, ``CHROMA_UP`` and the coefficient sets, and has no effect on
any other offset. Where the host and the core
write one register in the same cycle, the core's value is kept and the host's write is lost.
