Verification plan
=================

The block is verified against one transaction-level reference model, ``fbd::Model`` in ``dv/model``, written
from the reference manual without reference to the RTL. The model includes the host registers and the DMA channel, whose
transfers it applies to its memories when the test sees a transfer end. The top-level testbench is a C++ harness around the
Verilator model of ``fbd_top``. It loads a program through the host slave, drives the input stream, drains the
output stream, and runs the same program on the reference model. A bound trace probe reports every issued
bundle, its stall class and every register write, so the two are compared bundle by bundle. Expected images come
from NumPy and SciPy in ``dv/py``. Units that are hard to reach from the top have a testbench of their own in
``dv/unit``, with an independent C++ implementation of the manual's rules as the reference.

The same C++ harness is also built with the second simulator named in ``tools/README.rst`` for the default
build, and ``make test`` runs a subset of the top-level tests with it (``simulator_top``).

The synthesized full-size netlist runs the reference line program (``refline_camera_rate``) on the same harness,
built without the probes, so only what the ports show is compared: the output beats, ``CAUSE``, ``ERROR_PC`` and
the final ``LINE_CYCLES`` against the model and the pixels against the NumPy and SciPy image. The same netlist is
also started from unknown register values and must leave reset with every valid, ready and interrupt output
known. ``make netlist-sim`` runs both outside CI, as ``tools/README.rst`` describes.

Every test runs from a random initial state (``+verilator+rand+reset+2`` with a per-test seed), with the bound
checkers in ``dv/sva`` attached and assertions enabled, and under a cycle watchdog whose expiry fails the test.

Comparison
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Compared
   * - issued PCs
     - in order, model against trace
   * - register writes
     - per register file and index, the values in order
   * - port stalls
     - the number of port-stall cycles before each issue
   * - output stream
     - every beat with ``tlast`` and ``tuser``
   * - errors
     - ``CAUSE`` and ``ERROR_PC``
   * - line cycle count
     - ``LINE_CYCLES`` on every line where no stream stall falls between a ``wfl`` release and the next ``wfl``
   * - images
     - pixel by pixel against NumPy and SciPy

Build configurations
--------------------

.. list-table::
   :header-rows: 1

   * - ``LANES``
     - ``WIN_ROWS``
     - ``MAX_LINE``
     - Used by
   * - 32
     - 5
     - 4096
     - lint, elaboration, unit and top-level tests
   * - 16
     - 3
     - 2048
     - lint, unit and top-level tests
   * - 32
     - 7
     - 8192
     - lint, unit and top-level tests

Cover points
------------

The status column says what the current test suite does.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Cover point
     - Where
     - Status
   * - every scalar and vector opcode issued
     - top-level tests
     - targeted by ``scalar_alu``, ``scalar_random``, ``vector_dot``, ``vector_random``; not counted
   * - every program error cause raised, and two in one bundle (priority)
     - top-level tests, scalar unit
     - every cause by an ``error_*`` test; priority in the scalar testbench
   * - loop nesting depth 1, 2, 3 and a fourth push; count 0 and 1
     - top-level tests, fetch unit
     - ``loops_nested``, ``error_loop_overflow``, fetch testbench
   * - taken branch in the last bundle of a body and the one before it; branch out of a body
     - top-level tests, fetch unit
     - ``loop_branch_exit``, ``branches``, fetch testbench
   * - loop-buffer miss refilled after a first-iteration branch (R6)
     - fetch unit, top-level tests
     - ``loop_first_iteration_branch``, fetch testbench
   * - stall with instruction-memory, loop-buffer and line-buffer reads in flight (R8)
     - fetch and window units, top-level tests
     - ``stall_window_in_flight``, ``output_backpressure``, fetch and window testbenches
   * - window pass of each mode; line width not a multiple of ``LANES``; width equal to ``LANES``; partial last
       word of one lane
     - window unit, top-level tests
     - window testbench, ``window_edges``
   * - 1x1, 3x3 and 5x5 filters through the window
     - top-level tests
     - ``window_edges`` (1x1, 3x3, 5x5 and, with seven rows, 7x7)
   * - dot product with each base, with and without write-back, saturation at both bounds, shift 0
     - vector unit, top-level tests
     - vector testbench, ``vector_dot``
   * - write conflict through one port and through two ports
     - scalar unit, top-level tests
     - ``error_write_conflict``, scalar testbench
   * - pop, push and advance inside a data-memory interval (R1)
     - top-level tests
     - ``port_interval_streams``
   * - two data-memory accesses back to back (S1)
     - scalar unit, top-level tests
     - ``dmem_back_to_back``, scalar testbench
   * - input with 1 to 4 components; short line, long line, ``tuser`` in the middle of a line
     - stream unit, top-level tests
     - stream testbench; at the top level only the line tests (3 components)
   * - ``wfl`` released by the threshold and by ``tlast``; ``wff`` discarding beats
     - stream unit, top-level tests
     - stream testbench, ``line_3840_camera_rate``
   * - output back-pressure in the middle of a line
     - top-level tests
     - ``output_backpressure``
   * - core soft reset with an output beat offered and ``tready`` low (S2); access in the first cycle after
       each reset
     - top-level tests, stream unit
     - ``reset_first_access``, ``reset_stream_first_cycle``, ``core_reset_first_access``,
       ``core_reset_first_cycle``, ``core_reset_traffic``, ``reset_mid_traffic``
   * - every control register read and written, unmapped access, instruction memory access while running
     - host unit, top-level tests
     - host testbench, ``register_access``, ``imem_window``
   * - main-path line program over whole frames at 2,048, 3,840, 4,096 and 8,192 pixels and a width not a
       multiple of 32
     - top-level tests
     - ``line_2048``, ``line_3840_camera_rate``, ``line_4096``, ``line_8192``, ``line_odd_width``
   * - arbiter: spin pattern of R3, atomic against a vector store in one bank, every request type near its
       bound
     - arbiter testbench, formal proofs, Murphi models
     - maximum waits printed against the bounds by ``unit_dmem``; the atomic and DMA window worst cases of the
       pipeline model were not reached by random traffic
   * - loads, stores and atomics from programs under host traffic; the chroma ring in data memory
     - top-level tests
     - ``dmem_access_random``, ``dmem_chroma_ring``
   * - gamma at segment edges, zero and full scale; swap with a gamma in flight; shadow writes during
       back-to-back gammas
     - pixel testbench, top-level tests
     - ``pixel_gamma_tables``, ``pixel_gamma_swap``, ``pixel_gamma_backpressure``, ``pixel_gamma_shadow_writes``
       (writes that race the first swap) and ``pixel_gamma_shadow_writes_after_swap``
   * - chroma down and up sampling at widths that are not a multiple of 32; pack and unpack
     - pixel testbench, top-level tests
     - ``pixel_chroma``
   * - DMA bursts across 4 KB, four reads outstanding, error responses, soft reset in mid-burst, random delays
       on every channel
     - DMA unit, top-level tests
     - DMA testbench, ``dma_dmem_lengths``, ``dma_error_response``, ``dma_start_checks``, ``dma_soft_reset``,
       ``dma_reset_first_cycle``
   * - program and gamma tables loaded by DMA, then a line program
     - top-level tests
     - ``dma_program_tables``
   * - reference line program over whole frames with borders, at the 4K60 source rate, under host and DMA traffic
     - top-level tests
     - ``refline_3840``, ``refline_camera_rate``, ``refline_small``, ``refline_max_width``,
       ``refline_dma_traffic``
   * - a gated register group never changes with its enable low, and takes its value with it high
     - every unit with clock gates
     - checker assertions per gate, in every unit and top-level test

Runs
----

``make test`` runs every unit and top-level test listed in ``dv/tests/lists``, in parallel, and ends with a line
``test: N passed, N failed``. A test whose name is prefixed by ``xfail`` in a list is a known failure. It runs
and is reported, and it is listed in :doc:`known_issues` with its reason. ``make lint`` runs Verilator
``-Wall`` and slang on every build configuration above. ``make elab`` runs the synthesis tool's checks for
latches, combinational loops and undriven or multiply driven nets.

The split-phase arbiter's ownership and bound proofs (``formal_dmem``) run as part of ``make test``, on one clock
with the clock gates held open, and the same properties run as concurrent assertions in the arbiter testbench
under both simulators (``unit_dmem``, ``simulator_dmem``).

``make coverage`` builds the unit testbenches and the top-level harness with Verilator's line coverage, runs the
set in ``dv/coverage/tests.txt``, and fails when lines or branches of any unit fall below 90% after the written
exclusions in ``dv/coverage/exclusions.txt``. ``make mutants-ci`` first runs each unit's testbench without a
mutant, then every row of the mutant table against its testbench, and fails on a survivor that has neither a
waiver nor an equivalence proof. CI runs ``make lint elab test coverage mutants-ci``.

``make refline`` measures the reference line program. ``make model`` runs the two Murphi models of the arbiter,
and ``make synth``, ``make netlist-sim`` and ``make power`` run synthesis, timing, the netlist tests and power,
all outside CI.
