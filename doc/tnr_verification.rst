Temporal denoiser verification plan
===================================

The temporal denoiser is verified against one frame-level reference model, ``fbd::tnr::Model`` in
``dv/tnr/model``, written from :doc:`tnr` and :doc:`tnr_interface` without reference to the RTL. For each frame it
takes the register set, the frame's input beats, the system memory and an error rule, applies the framing rules,
and returns the output beats, the vectors and SADs of every block, the rows passed through, the status bits and
every burst it reads and writes, with the memory updated. The model's own self-test pins each rule to a
hand-computed case, and a NumPy script recomputes every blended block of the model's output independently.

The top-level testbench in ``dv/tnr/tb`` is a C++ harness around the Verilator model of ``fbd_tnr_top``. It
programs the registers through the AXI4-Lite slave, drives ``s_axis`` with per-test gaps or at a fixed line rate,
takes ``m_axis`` with per-test backpressure, and answers ``m_axi`` from its own memory model with random ready,
a read latency with a random spread, and error responses from the test's error rule. The scoreboard runs the model
one frame at a time and compares every output beat, every memory beat the model holds after each frame, and the
status at the end of the test. Every test runs from a random initial state, with the bound checkers in
``dv/sva`` attached, assertions enabled, and a cycle watchdog that fails a test when no port moves for 100,000
cycles while work is pending.

Comparison
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Compared
   * - output stream
     - every beat with ``tlast`` and ``tuser``, against the model
   * - memory
     - every reference and motion field beat the model wrote, after each frame and at the end
   * - reads
     - each reference line of a reading frame read exactly once, no burst over 16 beats or across 4 KB, at most
       twelve reads outstanding
   * - release
     - the first beat of output line ``L`` offered exactly ``OUTPUT_DELAY`` cycles after the arrival of input line
       ``L``, in the tests that ask for it
   * - input stalls
     - ``s_axis_tready`` never low inside a frame, in the tests that ask for it
   * - status
     - ``STATUS`` against the union of the model's bits, the error address registers against the first error
       response seen on the bus (the order of transfers is free), ``LATE_LINE`` only in the release tests
   * - blend
     - every non-passed block recomputed in NumPy from the previous output frame and the design's vectors, and the
       luma PSNR against the clean sequence

Build configurations
--------------------

.. list-table::
   :header-rows: 1

   * - ``MAX_LINE``
     - ``RANGE_Y``
     - Used by
   * - 4096
     - 4
     - most top-level tests, the targets
   * - 2048
     - 4
     - full-width lines, random traffic, register limits
   * - 8192
     - 4
     - full-width lines, random traffic
   * - 4096
     - 8
     - borders, noise, pans, errors, validity and soft reset at eight lines of range

Top-level tests
---------------

The tests are listed in ``dv/tests/lists/tnr.txt`` and run by ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``static_noise``, ``pan``, ``moving_object``
     - textured scenes with Gaussian noise, a pan of a few pixels a frame, a moving object on a still background
   * - ``borders``
     - content shifted so that the true vectors are at x = +/-64 and y = +/-``RANGE_Y`` next to each frame border
   * - ``width_not_64``, ``height_16``, ``wide``
     - widths of 200 and 328 pixels, ``HEIGHT`` 16, lines of ``MAX_LINE`` pixels
   * - ``first_frame_after_enable``, ``size_change``, ``reference_validity``
     - the frame after an enable, a size, pitch or base change, a configuration error or a soft reset is passed
       through, and the one after it blended
   * - ``back_to_back``, ``line_rate_back_to_back``
     - frames with no gap, the next frame's first fill overlapping the last block row
   * - ``backpressure_mid_line``
     - ``m_axis_tready`` low in the middle of lines
   * - ``memory_errors``, ``read_errors``, ``write_errors``
     - ``SLVERR`` and ``DECERR`` on the first, a middle and the last tile row and motion field row at random
       latencies, with the outcome tied to lines
   * - ``framing_errors``, ``framing_faults``
     - short and long lines, an early frame start, too many lines, stray beats before the first frame
   * - ``registers``, ``register_limits``, ``config_error``, ``buffer_top``
     - every register limit and field with ``wstrb`` merging, refused writes, buffers that pass the top of the 4 GB
       space
   * - ``soft_reset``, ``soft_reset_drain``, ``reset_mid_traffic``, ``reset_under_traffic``
     - a soft reset in mid-frame with reads and writes in flight (drain rules, an access and a beat in the first cycle
       after it), and ``rst_n`` under traffic
   * - ``late_line``
     - an ``OUTPUT_DELAY`` too small for the line rate sets ``LATE_LINE``
   * - ``throughput_4k60_first_fill``, ``back_to_back_4k60_first_fill``
     - 3,840-pixel lines at the 4K60 line period, 32 lines a frame, read latency 275 +/- 25 cycles, the
       specification's ``OUTPUT_DELAY`` of 20,000: exact release on every line and no input stall
   * - ``throughput_4k60``, ``back_to_back_4k60``
     - the same at the architecture's estimate of 14,600, a known failure (see :doc:`known_issues`)
   * - ``memory_traffic``
     - every reference beat and motion field beat read once and written once per frame, under random stalls
   * - ``random``
     - random content, gaps, latencies and backpressure
   * - ``*_psnr``, ``*_psnr_target``
     - NumPy sequences through the design, the independent blend check and the PSNR figures

Unit testbenches
----------------

The tile cache and the motion unit have testbenches of their own in ``dv/tnr/unit``. The cache testbench fills
tile rows in the fetch's round-robin order and compares every window read, back to back, with a C++ reference of
the clamping rules, at all four borders and at the range limits. The motion testbench surrounds the unit with C++
models of the input buffers, the cache, the fill counters and the output buffers, and compares every cache read,
decided vector, SAD and blend block with a C++ reference of the candidate list, clamping, penalties and tie rule,
including pass-through by every cause and the 8-cycle cadence.

Checkers
--------

Every unit has a bound checker (``dv/sva/fbd_tnr_*_checker.sv``), and the top has two more for the buses. They
hold the handshake rules of every port, the FIFO and buffer occupancies, and the invariants of the architecture:
the fill never writes a slot that a read can still use, every read finds its slots holding the expected tile rows
of the expected frame, at most twelve reads are outstanding, no burst is longer than 16 beats or crosses 4 KB,
every accepted AW gets exactly its beats also through a soft reset, every output frame has ``HEIGHT`` lines of
``WIDTH / 4`` beats, the host's frame set is not replaced before every unit has taken it, and an idle motion unit
opens no datapath clock gate.
Coverage
--------

``make coverage`` runs the denoiser's top-level tests at all four build configurations, the cache testbench at
two and the motion testbench at three, together with the core's set, all built with Verilator's line and user
coverage. The run list is ``dv/coverage/tests.txt``. It holds every test of ``dv/tests/lists/tnr.txt`` except the
NumPy sequence tests and the 4K60 runs, which reach no point that the other tests miss. Two of the motion runs
have ``test_mode`` high, and the cache testbench raises it for about one block row in five.

The top-level harness and the motion testbench do not write coverage data themselves. Their coverage builds get
``dv/coverage/fbd_coverage_write.sv``, a module bound into ``fbd_tnr_top`` and ``fbd_tnr_motion`` whose final
block writes the counters of its own model. The motion testbench also gets ``fbd_tnr_motion_cover``, which every
top-level build already holds. The write module is not part of any normal build, and no makefile or script of the
denoiser is changed for coverage.

Every unit must reach 90% of its lines and of its branches after the exclusions in
``dv/coverage/exclusions.txt``. In the last run every denoiser unit reached all of its remaining lines and
branches, as the table below shows. The denoiser's exclusions are of three kinds:

- an ``if`` whose body is a ``return``, which Verilator 5.052 never counts (the clamps of the cache request and
  of the candidate vectors, the neighbour column and the result clamp of the blend)
- the ``default`` of a case whose state register only ever holds the listed values
- the implicit ``else`` of a flop behind a clock gate with the same enable, in the units that run only in the
  top-level harness, which holds ``test_mode`` low

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - input
     - 170/170 (100%)
     - 78/78 (100%)
   * - fetch
     - 359/359 (100%)
     - 168/168 (100%)
   * - cache
     - 77/77 (100%)
     - 22/22 (100%)
   * - motion
     - 417/417 (100%)
     - 170/170 (100%)
   * - blend
     - 206/206 (100%)
     - 30/30 (100%)
   * - output
     - 380/380 (100%)
     - 128/128 (100%)
   * - host
     - 329/329 (100%)
     - 123/123 (100%)

Cover points
~~~~~~~~~~~~

The corner cases of the block are cover properties in five modules bound as the checkers are:
``fbd_tnr_top_cover`` at the ports and unit boundaries of ``fbd_tnr_top``, and ``fbd_tnr_input_cover``,
``fbd_tnr_fetch_cover``, ``fbd_tnr_cache_cover`` and ``fbd_tnr_motion_cover`` in their units. All five are in
``dv/sva/tnr_checkers.f``. ``make coverage`` adds up each point over instances, builds and tests, and fails on a
point with no hit that ``dv/coverage/cover_waivers.txt`` does not name. In the last run all 50 points of the
denoiser were hit, none is waived, and the two cover properties of its checkers were hit 219 and 499 times. The
hits below are listed in the order of the properties.

.. list-table::
   :header-rows: 1

   * - Corner case
     - Cover properties
     - Hits
   * - vectors at the four borders
     - ``cover_border_left``, ``_right``, ``_top``, ``_bottom`` in ``fbd_tnr_motion_cover``: a blended block in the
       first or last column or block row whose decided vector points out of the frame
     - 243, 2255, 1216 and 8670
   * - vectors at the range limits
     - ``cover_range_x_positive``, ``_x_negative``, ``_y_positive``, ``_y_negative``: a decided vector with x = +/-64
       or y = +/-``RANGE_Y``
     - 11, 6, 276 and 1499
   * - windows that clamp
     - ``cover_clamp_left``, ``_right``, ``_top``, ``_bottom`` in ``fbd_tnr_cache_cover``: a window read that reaches
       past each border
     - 1270, 7728, 4923 and 35767
   * - two halves sharing a tile
     - ``cover_halves_share_column_tile``, ``cover_halves_share_row_tile``: an unaligned window whose two halves
       clamp into the border tile
     - 8872 and 40318
   * - each candidate kind winning, ties
     - ``cover_winner_zero``, ``_temporal``, ``_spatial``, ``_update``: the decided candidate by kind, and
       ``cover_tie``: a decision at a cost shared by a candidate with another vector
     - 9732, 29664, 41290, 3854 and 77
   * - pass-through rows by cause
     - ``cover_pass_invalid_reference``, ``_config_error``, ``_tile_error``, ``_vector_error`` in
       ``fbd_tnr_motion_cover``, each with the other causes absent. ``fbd_tnr_fetch_cover`` tells the origin of a
       row's error: a read error of a tile row or a motion field row, or a write error of the previous frame on
       either
     - 741, 68, 405, 209, 544, 52, 199 and 87
   * - framing errors
     - ``cover_short_line``, ``cover_long_line``, ``cover_long_line_surplus_dropped``,
       ``cover_early_frame_start_mid_line``, ``cover_early_frame_start_between_lines``, ``cover_stray_beat`` in
       ``fbd_tnr_input_cover``
     - 15, 7, 237, 5, 5 and 8630
   * - late line
     - ``cover_late_line`` in ``fbd_tnr_top_cover``
     - 14488
   * - backpressure
     - ``cover_backpressure_mid_line_released``: ``m_axis_tready`` low on a middle beat, then high.
       ``cover_line_start_held`` and ``cover_held_while_repeating`` in ``fbd_tnr_input_cover``: ``s_axis`` held
       inside a frame
     - 34677, 540051 and 8904
   * - soft reset in mid-traffic
     - ``cover_soft_reset_reads_in_flight``, ``cover_soft_reset_w_beats_owed``,
       ``cover_soft_reset_zero_strobe_beat``: ``units_clear`` with reads outstanding or W beats owed, counted at the
       ports, and a W beat sent with ``wstrb`` zero
     - 696, 219 and 173
   * - frame starts
     - ``cover_first_frame_after_reset``, ``cover_first_frame_after_enable`` (a rise of ``CTRL.ENABLE`` after an
       earlier frame), ``cover_width_not_multiple_of_64``, ``cover_height_16``
     - 59, 9, 92 and 81
   * - back-to-back frames
     - ``cover_back_to_back_fill``: a fill of the next frame in the same cycle as a window read of the previous one
     - 1472
   * - memory transfers
     - ``cover_twelve_reads_outstanding``, ``cover_short_read_burst``, ``cover_short_write_burst``: twelve reads in
       flight, and bursts shorter than 16 beats
     - 327365, 5279 and 6331

Formal proofs
-------------

``make formal`` runs the denoiser's SymbiYosys proofs with the core's, from ``dv/formal/sby``. Each property is
also written as concurrent SVA in a bound checker, or listed below where it is not yet.

.. list-table::
   :header-rows: 1

   * - Proof
     - Engine and depth
     - Size
     - Property
   * - ``tnr_fetch:bus``
     - smtbmc, unbounded
     - ``MAX_LINE`` 128, ``RANGE_Y`` 4
     - no new AR during a soft reset, the drain count equals the beats still owed, ``rready`` always high
   * - ``tnr_fetch:count``
     - smtbmc, unbounded
     - as above, no soft reset
     - at most twelve reads outstanding, one tag per burst, every beat routed by a tag
   * - ``tnr_fetch:count_reset``
     - smtbmc, bounded at depth 10
     - as above, with soft resets
     - the same rules through soft resets
   * - ``tnr_fetch:address``
     - smtbmc, unbounded
     - widths 64 to 128, heights 16 to 32
     - AR held until taken, at most 16 beats, no 4 KB crossing, ID, size and burst type
   * - ``tnr_fetch:route``
     - smtbmc, bounded at depth 14
     - widths 8 to 128, height 16
     - every tile beat goes to a busy strip on the line it expects, vector beats to slots 0 to 2
   * - ``tnr_cache:ports``
     - abc pdr, unbounded
     - ``MAX_LINE`` 64, ``RANGE_Y`` 4
     - read latency exactly 3, no bank read and written in one cycle
   * - ``tnr_output:write``
     - smtbmc, bounded at depth 18
     - write path alone, ``MAX_LINE`` 128
     - every W beat follows an accepted AW, ``wlast`` on the last beat, every accepted AW gets all its beats also
       through a soft reset

Not proved: the fill's slot rule and tile-row order (the first tile write lies beyond the depth that bounded
checking reached), the cache's read data (neither engine decided it), and the output frame's shape. These hold as
assertions in simulation only (``assert_fill_slot_released``, ``assert_read_slot_tags``,
``assert_frame_has_shape``). The fetch's drain count, beat index and strip routing, and the cache's read data, are
proved or tried in the wrappers but have no concurrent assertion in the checkers yet.
