Temporal denoiser microarchitecture
===================================

The block is split into seven units under ``fbd_tnr_top``. Their ports are fixed by the module headers in
``rtl/tnr`` and their shared types by ``fbd_tnr_pkg``. This chapter gives the rules at each boundary. Signal names
follow ``source_destination_meaning``.

.. code-block:: none

   s_axis -> input --rows--> motion --blocks--> blend --beats--> output -> m_axis
               |  \            |  ^  \                             |  \
               |   arrivals ---|--|---\--------------------------->|   m_axi AW/W/B
               |               v  |    vectors ------------------->|
               |             cache                                 |
               |               ^                                   |
               |             fetch <---- lines answered -----------+
               |               |
            host (s_axil, frame sets, status)        m_axi AR/R

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Holds
   * - Input
     - ``fbd_tnr_input``
     - framing, line repetition and padding, two current buffers of 4 lines
   * - Fetch
     - ``fbd_tnr_fetch``
     - AR and R channels, three assembly strips of 4 lines by 16 beats, fill and vector row counters
   * - Cache
     - ``fbd_tnr_cache``
     - ``S`` tile rows in 2 x ``S`` luma banks and 2 x ``S`` chroma banks, read clamping and shifter
   * - Motion
     - ``fbd_tnr_motion``
     - candidates, SAD and decision, the above and current vector rows, three previous-frame vector rows
   * - Blend
     - ``fbd_tnr_blend``
     - activity, weights, blend of luma and chroma, the frame's tables
   * - Output
     - ``fbd_tnr_output``
     - two output buffers of 4 lines, arrival FIFO, ``m_axis``, AW, W and B channels
   * - Host
     - ``fbd_tnr_host``
     - AXI4-Lite slave, registers, frame set capture and checks, status, interrupt, soft reset

Reset and soft reset
--------------------

The top synchronizes ``rst_n`` through ``fbd_reset_sync`` and drives every unit's ``rst_n`` from it. The host
drives ``units_clear`` of every other unit high from a write of ``CTRL.SOFT_RESET`` as 1 until the bit is 0 and
both ``fetch_host_drain_busy`` and ``output_host_drain_busy`` are low. A unit under ``units_clear`` returns every
control register to its reset value in the next cycle, except the drain counters of the fetch and output units,
which keep counting the outstanding read beats and write beats and responses.

Frame sets
----------

``input_host_frame_start`` pulses in the cycle the input accepts a frame's first beat. In the next cycle the host
copies the registers into ``host_frame_set`` and the tables into ``host_*_weights`` and ``host_sad_factors``,
increments ``host_frame_number`` (0 for the first frame after a reset) and drops ``host_frame_set_ready``. It
computes the configuration checks and ``reference_valid`` in a few pipeline stages and raises
``host_frame_set_ready`` at most eight cycles after the frame start. The set stays until the next frame start.

Each downstream unit keeps its own copy of the fields it uses. It takes the set at its own first block row of a
frame, and only when ``host_frame_set_ready`` is high and ``host_frame_number`` equals the frame number of that row.
The two current buffers and two output buffers bound the frames in flight, so the host's set is never replaced
before every unit has taken it. A checker asserts this.

Input to motion
---------------

The input unit fills the current buffers alternately from buffer 0 after a reset. ``input_motion_row_valid`` is
high while the oldest full buffer holds a complete block row, named by ``input_motion_row_buffer`` and
described by ``input_motion_row_info`` (frame number, block row, first and last row of the frame).
``motion_input_row_release`` frees that buffer. A read of ``motion_input_read_buffer``, ``motion_input_read_line``
and ``motion_input_read_beat`` returns the beat's four pixels on ``input_motion_read_data`` in the next cycle, pixel
0 in bits 19:0 with luma in the low 10 bits and chroma above. The unit only reads a full buffer.

``input_output_line_start`` pulses at every line arrival as defined in :doc:`tnr`. The input starts no line while
``output_input_arrival_space`` is low.

Fetch, cache and motion
-----------------------

Tile rows are counted from reset in ``fetch_motion_fill_count`` (tile rows completely written into the cache) and
``motion_fetch_release_count`` (tile rows released). Both are 16-bit counters compared modulo 2^16. The fetch
writes the ``g``-th tile row into slot ``g mod S`` and starts it only when ``g - release_count < S``. The motion unit
starts block row ``r`` only when the fill count covers tile row ``min(Hb - 1, r + K)`` of its frame. For a frame
without a valid reference or with a configuration error the fetch counts its tile rows as filled without reading,
so the counters stay aligned.

``fetch_motion_slot_error[s]`` is high when the tile row in slot ``s``, or an earlier tile row of the same frame, had
a read error or a write error in the previous frame. The motion unit passes block row ``r`` through when the bit of
tile row ``min(Hb - 1, r + K)`` is high. The previous-frame vector rows follow the same scheme with
``fetch_motion_vector_fill_count``, ``motion_fetch_vector_release_count``, three slots and
``fetch_motion_vector_slot_error``: row ``r`` needs vector rows ``r`` and ``min(Hb - 1, r + 1)``, releases vector row
``r`` when it ends, and is passed through when the error bit of vector row ``min(Hb - 1, r + 1)`` is high. A vector
row arrives as beats of eight vectors on ``fetch_motion_vector_write_*``.

A cache tile holds pixel ``(i, j)`` (line ``i``, column ``j``) in bits ``10 * (8 * i + j)`` upwards. A fill write
carries the slot, tile column, tile row, frame number and both tiles. A read carries the window's left column
``x`` and top line ``y`` (signed, relative to the frame), the chroma window's left column ``chroma_x`` (even), the
block row ``row`` being estimated, the slot ``row_slot`` holding tile row ``row``, and the frame number. For each
window line the cache reads tile row ``t = cy(y + i) / 4`` from slot ``(row_slot + t - row) mod S``. The windows come
out on ``cache_read_luma`` and ``cache_read_chroma`` in the same pixel order, with ``cache_read_valid``, exactly
``CACHE_READ_LATENCY`` (3) cycles after the request. Clamping uses ``motion_cache_width`` and
``motion_cache_height``.

Motion, blend and output
------------------------

The motion unit issues the seven candidate reads of a block in consecutive cycles and one read at the decided
vector for the blend, so a block takes exactly 8 cycles. ``motion_blend_valid`` is high in the cycle the blend read's
windows are on the cache outputs, with ``motion_blend_block`` holding the vector, its SAD, the pass flag, the
output buffer, the block column, the row information and the 32 current pixels (pixel ``(i, j)`` in bits
``20 * (8 * i + j)`` upwards). The blend writes the block as eight beats of four pixels into the output buffer and
pulses ``blend_output_row_done`` after the last beat of a row.

The motion unit uses the output buffers alternately from buffer 0 after a reset, and starts a row only while
``output_motion_buffer_free`` is high for the next one. The decided vectors leave in block order on
``motion_output_vector_*`` with the row's motion field address and whether the frame writes.

The output unit reports the reference lines whose writes were answered in ``output_fetch_line_count`` and the
motion field rows in ``output_fetch_vector_count``, both counted from reset over the frames that write. For each
frame parity it keeps the first tile row (line / 4) and the first vector row with a write error, cleared when it
starts a frame of that parity. The fetch of frame n reads line ``L`` of frame n-1 only when the line count covers it.
