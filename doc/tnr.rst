Temporal denoiser
=================

The temporal denoiser (``fbd_tnr_top``) is a companion block to the core. It takes the core's 4:2:2 output
stream, estimates the motion of every block of 8 pixels by 4 lines against the previous denoised frame, and
blends each pixel with its motion-compensated reference pixel. The filter is recursive: the reference of frame
n is the output of frame n-1 as written to system memory. The block has its own package (``fbd_tnr_pkg``),
registers and tests, and shares only the RAM, clock-gate, reset-synchronizer, FIFO and AXI4-Lite slave
modules with the core.

The ports and registers are specified in :doc:`tnr_interface` and the unit boundaries in
:doc:`tnr_microarchitecture`.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Tested
     - Meaning
   * - ``MAX_LINE``
     - 4096
     - 2048, 4096, 8192
     - longest line in pixels
   * - ``RANGE_Y``
     - 4
     - 4, 8
     - vertical vector range in lines, a multiple of 4
   * - ``RANGE_X``
     - 64
     - fixed
     - horizontal vector range in pixels

In the rest of this chapter ``K`` is ``RANGE_Y / 4`` and ``S`` is ``RANGE_Y / 2 + 2``, the number of tile rows
held by the cache. The frame size is set by ``WIDTH`` (a multiple of 8 from 64 to ``MAX_LINE``) and ``HEIGHT``
(a multiple of 4 from 16 to 8,192). ``Wb = WIDTH / 8`` and ``Hb = HEIGHT / 4`` are the frame's size in blocks.

Formats
-------

Both streams carry the core's output format. A beat holds four pixels in eight 16-bit containers, from the
least significant: Y0 Cb0 Y1 Cr0 Y2 Cb2 Y3 Cr2. Samples are 10 bits in the low bits of their container. The
upper six bits of every input container and of every reference container read from memory are ignored, and
output containers carry zeros there. ``tlast`` marks
the last beat of a line and ``tuser`` the first beat of a frame.

Inside the block a pixel is a luma sample ``Y[y][x]`` and a chroma sample ``C[y][x]``, where ``C`` is Cb at an
even ``x`` and Cr at an odd ``x``. A line of ``WIDTH`` pixels is ``WIDTH / 4`` beats.

Reference frames lie in system memory in the stream's format. Beat ``b`` of line ``L`` is at byte address
``REF_BASE + L * REF_PITCH + 16 * b``. The motion field holds one 16-bit vector per block, with ``x`` in bits
7:0 and ``y`` in bits 15:8, both two's complement. The vector of block ``(r, b)`` is at byte address
``MV_BASE + r * MV_PITCH + 2 * b``. A motion field row is ``ceil(Wb / 8)`` beats, and the vectors past ``Wb``
in its last beat are written as zero. Every write has all strobes set.

Two reference buffers and two motion field buffers are used alternately. The first frame after a reset or soft
reset writes buffer 0 (``REF_BASE0``, ``MV_BASE0``), the next frame buffer 1, and so on, every frame start
changing buffers whether or not the frame writes. A frame reads the buffer it does not write. A rise of
``CTRL.ENABLE`` does not change the order.

Frames and registers
--------------------

A frame starts when the input accepts a beat with ``tuser`` set while ``CTRL.ENABLE`` is 1. In that cycle the
frame registers (``WIDTH``, ``HEIGHT``, ``OUTPUT_DELAY``, ``PENALTY``, ``BLEND_SHIFT``, the buffer bases and
pitches, and the three tables) are taken as the frame's set. The set holds every register write that took effect
before the cycle of the frame's ``tuser`` handshake, which is every write whose last handshake is 2 or more cycles
before it, and this holds for every register of the set alike. The set travels with the frame: each unit takes it
at its own first block row of the frame, so the last block rows of one frame finish with that frame's set while
the next frame arrives. A register write during a frame therefore affects the next frame.

A frame has a configuration error when any of these holds for its set:

- ``REF_PITCH < 4 * WIDTH``
- ``MV_PITCH < 16 * ceil(Wb / 8)``
- ``REF_BASEk + (HEIGHT - 1) * REF_PITCH + 4 * WIDTH > 2^32`` for k = 0 or 1
- ``MV_BASEk + (Hb - 1) * MV_PITCH + 16 * ceil(Wb / 8) > 2^32`` for k = 0 or 1

Such a frame is passed through unblended with no memory traffic at all, and sets ``STATUS.CONFIG_ERROR``.

The reference of frame n is valid when all of these hold:

- frame n-1 started after the last reset, soft reset or rise of ``CTRL.ENABLE``
- frames n-1 and n have the same ``WIDTH``, ``HEIGHT``, ``REF_PITCH``, ``MV_PITCH``, ``REF_BASE0``,
  ``REF_BASE1``, ``MV_BASE0`` and ``MV_BASE1``
- neither frame has a configuration error

A frame without a valid reference reads nothing from memory. It is passed through unblended, its vectors are
all zero, and its output and zero motion field are written as the next frame's reference.
``STATUS.REFERENCE_VALID`` shows the validity of the newest frame.

Processing order
----------------

Block row ``r`` covers lines ``4r`` to ``4r + 3``. Three block rows are in flight, and the stages hand over whole
block rows through the full and free flags of their buffers:

1. The input unit writes block row ``r`` into one of two current buffers.
2. The motion unit estimates the blocks of row ``r`` from left to right, one block every 8 cycles. As each vector
   is decided, the blend unit blends that block into one of two output buffers.
3. The output unit sends row ``r`` as four lines on ``m_axis`` and writes the same lines to memory as the next
   frame's reference, and writes the row's vectors to the motion field.

The fetch unit fills the tile cache ahead of estimation. No stage waits on picture content, and estimation and
blend take exactly 8 cycles per block whatever the vectors are.

Reference tile cache
--------------------

The cache holds ``S`` tile rows. A tile is 8 pixels by 4 lines of luma (320 bits) and the same of chroma. Tile
row ``t`` of a frame holds lines ``4t`` to ``4t + 3`` of the reference, and only rows inside the frame are ever
filled. Tile rows are filled in order across frames into slots used round robin, so the ``g``-th tile row filled
since reset sits in slot ``g mod S``.

Estimation of block row ``r`` reads tile rows ``max(0, r - K)`` to ``min(Hb - 1, r + K)`` and may start only when
all of them are filled. When it finishes, tile row ``r - K`` is released, and at the frame's last block row every
remaining tile row of the frame is released. A slot is filled only after its previous tile row was released,
so the fill never writes a slot that a vector in range can still read, and each reference line is read from
memory once per frame. The next frame's first ``K + 1`` tile rows are filled as soon as slots are free, which is
from the estimation of the frame's last block row on.

A reference line is read only after the write of that line by the previous frame was answered, and a motion
field row only after the write of that row was answered.

Reads clamp to the frame. A window line above the frame reads line 0 and one below it reads line
``HEIGHT - 1``. A luma column outside the frame reads column 0 or ``WIDTH - 1``. Chroma is clamped by pairs, so
that Cb stays Cb: the chroma column ``c`` reads pair ``min(max(floor(c / 2), 0), WIDTH / 2 - 1)``, sample
``c mod 2`` of it.

Motion estimation
-----------------

Estimation uses luma only, with integer vectors. Every candidate is clamped to ``x`` in [-64, 64] and ``y`` in
[-``RANGE_Y``, ``RANGE_Y``] before it is used. The SAD of vector ``v`` for block ``(r, b)``, with ``x0 = 8b`` and
``y0 = 4r``, is

.. code-block:: none

   SAD(v) = sum over i in 0..3, j in 0..7 of
            | Y[y0 + i][x0 + j] - Yref[cy(y0 + v.y + i)][cx(x0 + v.x + j)] |

where ``cy`` and ``cx`` clamp to the frame as above. Each block tries seven candidates in this order:

.. list-table::
   :header-rows: 1

   * - Index
     - Candidate
     - Kind
   * - 0
     - zero vector
     - zero
   * - 1
     - previous frame's vector of block ``(r, b)``
     - temporal
   * - 2
     - previous frame's vector of block ``(r + 1, b)``, or zero in the last block row
     - temporal
   * - 3
     - this frame's vector of block ``(r - 1, b + 1)``, or zero in row 0 and in the last column
     - spatial
   * - 4
     - candidate 3 plus ``U[n mod 16]``
     - update
   * - 5
     - this frame's vector of block ``(r, b - 1)``, or zero in column 0
     - spatial
   * - 6
     - candidate 5 plus ``U[(n + 8) mod 16]``
     - update

``n = r * Wb + b`` is the block's number in the frame, and the update table ``U`` is, as (x, y) from entry 0:
(1, 0), (-1, 0), (0, 1), (0, -1), (2, 0), (-2, 0), (3, 0), (-3, 0), (0, 2), (0, -2), (1, 1), (-1, -1), (8, 0),
(-8, 0), (1, -1), (-1, 1). Candidates 4 and 6 add the update to the clamped candidate 3 or 5 and are clamped
again. Previous-frame vectors are clamped as read.

The cost of a candidate is its SAD plus the ``PENALTY`` field of its kind. The candidate with the smallest cost
is decided, and a tie goes to the lower index. The decided vector's SAD without the penalty is passed to the
blend. Candidates 5 and 6 depend on the vector of the block to the left, so they are issued last and the
decision latency of the motion unit is at most 7 cycles from the issue of a block's last candidate.

A block row is passed through when the frame has no valid reference or a configuration error, or when an error
rule below applies to it. Its vectors are zero and its pixels are the current pixels.

Blend
-----

For each pixel at ``(x, y) = (x0 + j, y0 + i)`` of a block with decided vector ``v``, the luma reference is
``q = Yref[cy(y + v.y)][cx(x + v.x)]`` and the chroma reference is ``Cref[cy(y + v.y)][cc(x + xe)]``, where
``xe`` is ``v.x`` with bit 0 cleared (rounded towards minus infinity to an even value) and ``cc`` is the pair
clamp above. With ``p`` the current sample, ``d = q - p`` is a signed difference. The blend of one sample is

.. code-block:: none

   A   = (|d[j - s]| + 2 * |d[j]| + |d[j + s]|) >> 2
   w   = TABLE[min(31, A >> ACTIVITY_SHIFT)]
   f   = SAD_FACTOR[min(31, SAD >> SAD_SHIFT)]
   k   = (w * f + 32) >> 6
   out = min(max(p + ((k * d + 32) >> 6), 0), 1023)

where ``s`` is 1 for luma and 2 for chroma, ``d[j - s]`` and ``d[j + s]`` are the differences of the same line of
the block, and a neighbour outside the block's 8 columns takes ``d[j]`` instead. ``TABLE`` is ``LUMA_WEIGHT`` for
luma and ``CHROMA_WEIGHT`` for chroma. The shift of ``k * d + 32`` is arithmetic, so it rounds halves upwards.
A weight of 0 keeps the current sample and 64 takes the reference sample.

Output release
--------------

The arrival of a line is the cycle in which its first beat is accepted on ``s_axis``. A line that the input unit
repeats to complete a frame has an arrival of its own, the cycle in which the repetition of that line begins. The
first beat of output line ``L`` is offered on ``m_axis`` exactly ``OUTPUT_DELAY`` cycles after the arrival of input
line ``L``. A line that is not ready at that cycle, or that waits for the previous line to be accepted, is offered
as soon as it can be and sets ``STATUS.LATE_LINE``. With no late line, the delay from every input line to its
output line is therefore the same for every line, frame and picture.

With input lines arriving every ``P`` cycles, ``m_axis_tready`` held high and the last beat of every read burst at
most ``Lr`` cycles after the handshake of its AR, a safe value is

.. code-block:: none

   OUTPUT_DELAY >= max(3 * P + WIDTH / 4, F) + WIDTH + 64
   F = max(Lr + B, N * (Lr + 80))
   B = (K + 1) * WIDTH + 3 * M
   N = ceil((4 * (K + 1) * M + 3 * ceil(M / 16)) / 12)
   M = ceil(WIDTH / 64)

``F`` bounds the time that the first fill of a frame takes. It starts at the frame start, because only then is the
frame's set known. The fill reads ``B`` beats, ``K + 1`` tile rows and three motion field rows of ``M`` beats each,
in ``N`` rounds of at most twelve bursts of at most 16 beats. The read data channel carries one beat a cycle, which
gives the first term of ``F``, and a round takes at most ``Lr + 80`` cycles, which gives the second. The value is
safe but not always the smallest. At 4K60 (``P`` = 2,666, ``WIDTH`` = 3,840, ``K`` = 1) the first term decides up
to ``Lr`` = 138 and gives 12,862. At ``Lr`` = 300, ``F`` is 15,580 and the safe value is 19,484. The recommended
value at 4K60 is 20,000. A value above ``8 * P - 64`` holds the output buffers long enough to stall estimation and
then the input. With ``RANGE_Y`` 8, ``F`` is 23,180 at ``Lr`` = 300, so the 4K60 rate has no safe value at that
read latency, and it has one up to ``Lr`` = 204.

Flow control
------------

Backpressure runs backwards one stage at a time. With ``m_axis_tready`` low and both output buffers full,
blending stops, then estimation, and ``s_axis_tready`` falls when both current buffers are full. ``s_axis_tready``
is also low while ``CTRL.ENABLE`` is 0 between frames, during a soft reset, while the input unit repeats lines,
and in the first cycle after ``rst_n`` is released. A beat with ``tuser`` that arrives before the frame in progress
has ``HEIGHT`` lines is held with ``s_axis_tready`` low until the frame is completed, so ``s_axis_tready`` can
depend on ``s_axis_tuser`` in the same cycle.

The AXI4 master uses ID 0 for every transfer and ``INCR`` bursts with ``ARSIZE`` and ``AWSIZE`` of 4. A reference
line or motion field row is read and written as bursts of 16 beats at its start address plus multiples of 256 bytes,
the last burst shorter where the line or row ends. Bases and pitches are multiples of 256 bytes, so no burst crosses
a 4 KB boundary. At most twelve reads are outstanding and ``rready`` is always high. The
order of reference, motion field and write transfers on the bus is free.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - read response ``SLVERR`` or ``DECERR`` on a reference line of tile row ``t``
     - block rows from ``max(0, t - K)`` to the end of the frame are passed through, ``STATUS.READ_ERROR`` is set
       and ``READ_ERROR_ADDRESS`` takes the burst's address if the bit was clear
   * - read response error on motion field row ``q``
     - block rows from ``max(0, q - 1)`` on are passed through, with the same status
   * - write response error on reference line ``L`` or motion field row ``q``
     - ``STATUS.WRITE_ERROR`` is set and ``WRITE_ERROR_ADDRESS`` takes the burst's address if the bit was clear.
       The next frame passes rows through as if line ``L`` or row ``q`` had a read error, without setting
       ``STATUS.READ_ERROR``
   * - line shorter than ``WIDTH`` (``tlast`` early)
     - padded to ``WIDTH`` by repeating its last pixel (``Y3`` for luma, ``Cb2`` and ``Cr2`` for chroma),
       ``STATUS.LINE_ERROR``
   * - line longer than ``WIDTH`` (no ``tlast`` on beat ``WIDTH / 4 - 1``)
     - the line ends with that beat, later beats are dropped up to and including ``tlast``, ``STATUS.LINE_ERROR``.
       On the last line of a frame these surplus beats set ``LINE_ERROR`` only, not ``FRAME_ERROR``
   * - frame start before ``HEIGHT`` lines
     - a line in progress is padded as above (``STATUS.LINE_ERROR``), then the frame is completed by repeating its
       last line, so every output frame is ``WIDTH`` x ``HEIGHT``, ``STATUS.FRAME_ERROR``
   * - beats between the last line of a frame and the next frame start, or before the first frame start
     - dropped, ``STATUS.FRAME_ERROR``
   * - register write out of range
     - refused with ``SLVERR``, the register keeps its value
   * - configuration error
     - the frame is passed through with no memory traffic, ``STATUS.CONFIG_ERROR``

The reference reads continue after a read error, so every line is still read once. The outcome depends on the
line or row, not on when the response arrives.

Resets
------

``rst_n`` resets the whole block asynchronously and is released through the reset synchronizer, so the block
leaves reset two cycles after ``rst_n`` rises. No channel is ready in the first cycle after that.

Writing ``CTRL.SOFT_RESET`` as 1 resets everything but the host registers. While it is set ``s_axis_tready`` is
low, no new AR or AW is issued, read data is accepted and discarded, every accepted AW gets its remaining W beats
with ``wstrb`` zero, and write responses are accepted. ``s_axis_tready`` is low from the cycle in which ``bvalid``
of the setting write rises, and no new AR or AW is offered from the cycle after it. AR and AW are driven from
registers, so one that rises in the cycle ``bvalid`` rises was decided before and is drained like the others. A
beat already offered on ``m_axis`` is held until it is accepted. The block leaves the soft reset in the cycle after
``CTRL.SOFT_RESET`` is 0 and every outstanding read beat and write response has arrived. ``STATUS.RESET_ACTIVE`` is
1 until then. The soft reset marks the reference invalid and clears the frame-select bit. A frame cut by a soft
reset ends at the beat on offer, and the next frame starts with ``tuser`` as usual.

Clearing ``CTRL.ENABLE`` takes effect between frames: a frame in progress completes, and no new frame starts.
