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
