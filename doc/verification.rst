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

The temporal denoiser's synthesized full-size netlist (``MAX_LINE=4096``, ``RANGE_Y=4``) is checked in the same
two ways. Its top-level harness in ``dv/tnr/tb`` drives and reads the ports alone, so it is built around the
netlist unchanged, only without the bound checkers. It runs ``moving_object`` with seed 1, six frames of 192 by
32 pixels in which a textured object moves over a noisy background, with random gaps on ``s_axis``, random
backpressure on ``m_axis`` and random read latency and ready on ``m_axi``. The test is short, stalls all three
streams and blends every frame after the first, so real video passes through every unit. It passes only when
every output beat, every reference and motion field beat left in memory, the reads of each frame and the final
status registers match the reference model.

The denoiser's X-start testbench (``dv/netlist/fbd_tnr_xstart_tb.sv``) keeps ``rst_n`` high at time 0 and
samples the control outputs listed below while every register is still unknown. It fails if none of them is
unknown there, because the run would then not have started from X. It then holds ``rst_n`` low for 16 cycles
with the inputs idle and fails if any of these outputs is unknown in any of the 256 cycles after the release.

.. list-table::
   :header-rows: 1

   * - Interface
     - Control outputs checked
   * - input stream
     - ``s_axis_tready``
   * - output stream
     - ``m_axis_tvalid``
   * - AXI4 master
     - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``
   * - AXI4-Lite slave
     - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid``
   * - interrupt
     - ``irq``

``make tnr-netlist-sim`` runs both outside CI.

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
     - targeted by ``scalar_alu``, ``scalar_random``, ``vector_dot``, ``vector_random``; counted (see below)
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
   * - ``LINE_WIDTH`` of 0, 1 to ``LANES - 1`` and above ``MAX_LINE``, and rewritten between its samples
     - window, stream and pixel units
     - window testbench (rewritten after advance 0), stream testbench (``line widths``, rewritten while lines
       are held), pixel testbench (``chroma_against_scipy`` at ``MAX_LINE`` with the register at 16383)
   * - 1x1, 3x3 and 5x5 filters through the window
     - top-level tests
     - ``window_edges`` (1x1, 3x3, 5x5 and, with seven rows, 7x7)
   * - ``LINE_WIDTH`` of 0, 1, ``LANES - 1``, ``MAX_LINE``, ``MAX_LINE + 1`` and 16,383; a write in the middle of
       a pass and of a line, and one with the start of the next line held
     - top-level tests, model self-test
     - ``line_width_small``, ``line_width_max`` (against NumPy and SciPy as well), ``line_width_change``, on every
       build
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
   * - pop cycles of the zero groups of a short line ended by ``tuser`` in mid-group or at a group boundary, or
       by ``tlast``
     - stream unit, top-level tests
     - stream testbench (``pad timing``), ``stream_pad_after_user``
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
   * - input beat taken one cycle before and in the cycle ``bvalid`` of the core soft reset write rises, and one
       offered in the cycle after
     - top-level tests
     - ``core_reset_input_beat``
   * - ``LINE_CYCLES`` across a run that ends by ``halt``, a host halt, a program error or a core soft reset
       while a line is counted, and the first ``wfl`` of the next run
     - top-level tests, model self-test, host unit
     - ``line_cycles_after_halt``, ``line_cycles_after_host_halt``, ``line_cycles_after_error``,
       ``line_cycles_after_core_reset`` (also at 16 lanes), model self-test ``line_count_across_runs``, host
       testbench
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
   * - swap of a start-of-frame pop before, between and after the shadow writes of a DMA transfer, with the
       bank of every word read back through gammas after this swap and the next
     - top-level tests
     - ``pixel_gamma_dma_swap`` (the swap 0 to 16 cycles after the first of two R beats)
   * - chroma down and up sampling at widths that are not a multiple of 32; pack and unpack
     - pixel testbench, top-level tests
     - ``pixel_chroma``
   * - DMA bursts across 4 KB, four reads outstanding, error responses, soft reset in mid-burst, random delays
       on every channel
     - DMA unit, top-level tests
     - DMA testbench, ``dma_dmem_lengths``, ``dma_error_response``, ``dma_start_checks``, ``dma_soft_reset``,
       ``dma_reset_first_cycle``
   * - DMA system range one beat past 2^32 and ending exactly at 2^32 in every direction, with the largest
       counts that fit and the largest count, and no bus traffic for a refused transfer
     - DMA unit, top-level tests, model self-test
     - ``dma_system_range``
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
   * - every gated clock pulses in exactly the cycles in which its flops load (``test_mode`` low), and in every
       cycle with ``test_mode`` high
     - every unit with clock gates, top-level tests
     - checker assertions on all 144 gates of the default build, in every unit and top-level test;
       ``refline_test_mode`` runs with ``test_mode`` high

Counted cover points
--------------------

The corner cases of the requirements and several items of the table above are also written as cover
properties and covergroups (plain crosses only) in cover modules in ``dv/sva``. Each module is bound into its
unit as the checkers are, and all of them are compiled into every top-level build. The gamma, data-memory and
fetch modules are also compiled into the testbenches of those units. ``make coverage`` builds with Verilator's
user coverage and adds up each cover property and each covergroup bin over instances, builds and tests. It
prints one line per point with its hits and fails when a point has none, unless
``dv/coverage/cover_waivers.txt`` names it with a reason. A waived point is also listed in
:doc:`known_issues`. The cover properties of the checkers are counted in the same way. Of the 224 points,
223 are hit and one is waived.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Counted
     - Hits (``make coverage``)
   * - windows at both line ends, width not a multiple of 32
     - ``window_end_cg`` in ``fbd_window_cover``: window shifts at the left end, the partial last word and the
       right end of passes whose width is not a multiple of 32, crossed with the pass mode
     - 9 of 9 bins hit, 18 to 120 each
   * - gamma inputs at segment edges, zero and full scale
     - ``gamma_input_cg`` in ``fbd_gamma_cover``: each input lane of a gamma classed as zero, first or last input
       of a segment, code 4095 (0xfff0) or 0xffff, crossed with the table
     - 20 of 20 bins hit, 8 to 70,139 each
   * -
     - the same covergroup: first and last inputs of a segment crossed with the leading-one position, 4 to 15
     - 24 of 24 bins hit, 409 to 11,113 each
   * - table swap with a gamma in flight
     - cover properties of ``fbd_gamma_cover``: a swap with a gamma in the pop's bundle, with an earlier gamma
       still reading the tables, and with one in its pipeline
     - 22, 33, 68
   * -
     - a gamma on the new bank in the bundle after the swap while the old one reads, and a shadow write held in
       the two cycles after a swap
     - 2, 30
   * - atomic colliding with a vector store in the same bank
     - ``atomic_vector_store_cg`` in ``fbd_dmem_cover``: a host atomic in its load or store phase and a waiting
       vector store of the load-store slot on a shared bank, crossed with test-and-set and fetch-and-add and with
       the request granted first
     - by operation 4 of 4 bins hit, 937 to 2,143 each; by grant 4 of 4 bins hit, 220 to 2,906 each
   * - output back-pressure in the middle of a line
     - ``backpressure_cg`` in ``fbd_stream_out_cover``: ``tready`` low on the first, a middle and the last beat of
       a line, with the core's push held or open, and a middle beat released
     - 6 of 6 bins hit, 19 to 6,661 each; 1,890
   * - loop exit on a taken branch
     - ``branch_exit_cg`` in ``fbd_fetch_cover``: a taken branch that leaves one, two or three loops, and where
       fetch stands in the body (inside it, at a loop-back, at the last iteration)
     - 6 of 6 bins hit, 39 to 2,492 each
   * - loop nesting depth 1, 2 and 3, a fourth push, count 0 and 1
     - ``loop_push_cg`` in ``fbd_fetch_cover``: a push to each level, an overflow and a nesting fault, counts of
       one and more, and ``cover_loop_count_zero`` in ``fbd_scalar_cover``
     - 7 of 7 bins hit, 1,183 to 29,981 each; 6
   * - rst_n in mid-traffic, access in the first cycle after
     - ``cover_system_reset_in_traffic_first_access`` in ``fbd_top_cover``: traffic in the cycle before ``rst_n``,
       then a host or stream access in the first cycle out of reset
     - 12
   * - core soft reset in mid-traffic, access in the first cycle after
     - ``cover_core_reset_in_traffic_first_access``: the core running or stream or load-store traffic as the reset
       begins, then a stream beat, run command or instruction memory access in the first cycle after it
     - 2
   * - DMA soft reset in mid-traffic, start in the first cycle after
     - ``cover_dma_reset_in_traffic_first_start``: a transfer in progress as ``DMA_RESET`` is set, then a
       ``START`` taken in the first cycle after the drain
     - 1
   * - every scalar, vector and pixel opcode issued
     - ``opcode_cg`` in ``fbd_scalar_cover``
     - 74 of 74 bins hit, 6 to 28,563 each
   * - every program error cause raised
     - ``error_cg`` in ``fbd_scalar_cover``, the first error of a run by cause
     - 9 of 10 bins hit, ``BOUND`` waived, 0 to 42 each
   * - checker cover properties
     - nine in the fetch checker and one in the top checker
     - all hit, 54 to 137,213

Runs
----

``make test`` runs every unit and top-level test listed in ``dv/tests/lists``, in parallel, and ends with a line
``test: N passed, N failed``. A test whose name is prefixed by ``xfail`` in a list is a known failure. It runs
and is reported, and it is listed in :doc:`known_issues` with its reason. ``make lint`` runs Verilator
``-Wall`` and slang on every build configuration above. ``make elab`` runs the synthesis tool's checks for
latches, combinational loops and undriven or multiply driven nets.

The formal proofs run in ``make formal``, described in the next section.

``make coverage`` builds the unit testbenches and the top-level harness with Verilator's line coverage, runs the
set in ``dv/coverage/tests.txt``, and fails when lines or branches of any unit fall below 90% after the written
exclusions in ``dv/coverage/exclusions.txt``. ``make mutants-ci`` first runs each unit's testbench without a
mutant, then every row of the mutant table against its testbench, and fails on a survivor that has neither a
waiver nor an equivalence proof. CI runs ``make lint elab test coverage mutants-ci formal``.

Every clock gate is checked by the bound checkers of its unit. While ``test_mode`` is low, a gated clock must
pulse in exactly the cycles in which the flops behind it load, as given by those flops' own enable expression
(for the outer operand pair of the vector slot, either of its two load enables), so a gate whose enable is tied
high or that opens in an extra cycle fails an assertion. While ``test_mode`` is high, every gated clock must pulse
in every cycle, which ``refline_test_mode`` checks for all 144 gates of the default build. The check was shown
once on a copy of the RTL by mutant row 47, which ties the enable of the stage 2 product gate of the vector slot
high. ``python3 dv/mutants/run.py --jobs 2 --ids 47`` reported it killed: the vector testbench failed the gate's
``assert_gate_quiet`` in each of its builds.

``make refline`` measures the reference line program. ``make model`` runs the two Murphi models of the arbiter,
and ``make synth``, ``make netlist-sim`` and ``make power`` run synthesis, timing, the netlist tests and power,
all outside CI.
``make pnr``, also outside CI, lays out the smallest build and checks the routed netlist against the RTL with
the equivalence checker. It also runs ``make netlist-sim`` and ``make tnr-netlist-sim``, and fails if either
netlist simulation fails.

Formal proofs
-------------

``make formal`` runs SymbiYosys on every task of every ``.sby`` file in ``dv/formal/sby``, four at a time, and
prints one line per proof with its result, engine and depth. A proof passes only when SymbiYosys reports
``PASS``. An error, a counterexample, an undecided result or the time limit of 600 s per proof fails the run.
Each wrapper (``*_formal.sv``) drives the unit's inputs freely under the assumptions listed below, keeps its own
counters and models in auxiliary state, and states the properties as immediate assertions. Every design is
proved on one clock, with ``fbd_clock_gate`` replaced by an open gate, and with reset in the first cycle only.
Where a proof follows one word through a memory, the RAM is replaced by a model that stores one row chosen by the
solver and returns free data for every other row, and the word is picked at a push to that row. The files that a
wrapper reads are listed in its ``.f`` file. The shadow-write proof cuts the outputs of the AXI4-Lite slave and
the register block inside ``fbd_host``, so the host side of the merge is driven freely.

.. list-table::
   :header-rows: 1
   :widths: 22 40 16 22

   * - Proof
     - Property
     - Size
     - Engine and depth
   * - ``fifo_order``
     - ``fbd_fifo``: every word leaves at its own turn, unchanged
     - ``DEPTH`` 4, ``WIDTH`` 4
     - abc pdr, unbounded
   * - ``fifo_occupancy``
     - ``fbd_fifo``: the count is pushes less pops, no push when full, no pop when empty
     - ``DEPTH`` 4, ``WIDTH`` 4
     - abc pdr, unbounded
   * - ``dma_buffer_credit_order``
     - staging buffer: credits, held beats and reserved empty slots add up to 64, credits never exceed 64, a push
       never meets a full buffer, every beat leaves at its own turn, unchanged
     - full size (64 beats)
     - k-induction (yices), depth 4
   * - ``dma_reader_bursts``
     - at most four reads outstanding, bursts of at most 16 beats that never cross 4 KB, AR held until
       accepted, idle (and so the end of a drain) exactly when no burst is offered or owes a beat, reservations
       within the credit and equal to the burst, a push only on an R beat
     - full size
     - abc pdr, unbounded
   * - ``dma_writer_address``
     - at most four writes outstanding, bursts of at most 16 beats that never cross 4 KB, AW held until
       accepted
     - full size
     - abc pdr, unbounded
   * - ``dma_writer_buffered``
     - every AW covers beats already pushed into the buffer
     - full size
     - k-induction (yices), depth 4
   * - ``dma_writer_data``
     - W beats only for accepted AWs, held, ``wlast`` on the last beat, strobes all ones or all zero, no pop
       during a discard, idle (and so the end of a drain) only when every accepted AW has sent all its W beats and
       had its B response
     - full size
     - abc pdr, unbounded
   * - ``host_imem_merge``
     - instruction memory port: one grant per cycle, every grant lands in the next cycle once with its own
       address and data, a DMA write and a host access are each taken in the cycle they ask or the next
     - full size
     - abc pdr, unbounded
   * - ``host_gamma_merge``
     - shadow-write register: one write accepted per cycle and only when the register is free, every accepted
       write reaches the table unit once with its own address and data, the host access is done when its own
       write is taken, a writer passed over once is taken at the next cycle the register is free
     - full size
     - abc pdr, unbounded
   * - ``window_read_once_l16``, ``window_read_once_l32``
     - every macro row of every line buffer is read at most once between two ends of pass, and once in every pass
       that is not a first-line pass and covers it
     - ``LANES`` 16 and 32, ``WIN_ROWS`` 3, four words a line
     - abc pdr, unbounded
   * - ``stream_in_order_l16``
     - input FIFO: no write when full, no read when empty, every kept beat read once at its own turn with its
       data, ``tlast`` and ``tuser``
     - ``LANES`` 16 (64 beats)
     - k-induction (yices), depth 4
   * - ``stream_out_order_l16``, ``stream_out_order_l32``
     - output FIFO: no push without room for the whole vector, no load from an empty FIFO, every beat leaves once
       at its own turn with its data, ``tlast`` and ``tuser``, across core soft resets
     - ``LANES`` 16 and 32
     - k-induction (yices), depth 4
   * - ``dmem_ownership_l16``, ``dmem_ownership_l32``
     - nothing touches a word between the two phases of an atomic
     - reduced address space, ``LANES`` 16 and 32
     - abc pdr, unbounded
   * - ``dmem_bound_l16``, ``dmem_bound_l32``
     - every request completes within its bound
     - reduced address space, ``LANES`` 16 and 32
     - abc pdr, unbounded

The instruction memory port and the shadow-write register are shared by the host and the DMA engine, which take
turns. A writer waiting for the instruction memory port is taken at most one cycle after it first asks. A writer
waiting for the shadow-write register is taken at most one cycle after the first cycle in which the register was
free and it asked, so it waits at most one write of the other plus the cycles in which the table unit holds the
register.

The window is proved at the smallest sizes where its read schedule can go wrong. At 16 lanes a word is one
macro row and the read of the next word goes first. At 32 lanes a word is two macro rows and the writes go first.
A line of four words has a first, a middle and a last word, and the line width is free, so the last word may be
partial. Every line buffer is read at one address in one cycle, so three window rows (two buffers) show every
read that five or seven rows show.

The proofs assume what the neighbouring units guarantee:

* the staging buffer is given at most 16 reserved beats at a time, within its credit, and a push only into a
  reserved slot (the reader proof covers the credit on the read side, and ``fbd_dma_buffer_checker`` checks all
  three in simulation)
* the DMA reader and writer are given a command only when idle and not enabled, and see AXI4 responses only for
  accepted bursts, with ``rlast`` on the last beat and B only after the last W beat
* the writer is offered a buffered beat only when one has been pushed, and no more pushes than the command's
  beats
* the host holds an instruction memory or shadow access unchanged until it is done, and the DMA engine holds its
  write until it is taken
* the stream core pushes only when the output FIFO is ready and never in its own reset
* the window sees an advance only when it is ready, and a pass never starts in the reserved mode

The same properties are written as concurrent assertions in the bound checkers, so that they also hold in every
unit and top-level test. The checkers follow every word with a shadow copy instead of one picked word, and check
the assumptions on neighbouring units as assertions.

.. list-table::
   :header-rows: 1

   * - Proofs
     - Checker
   * - ``fifo_*``
     - ``fbd_fifo_checker``
   * - ``dma_buffer_*``
     - ``fbd_dma_buffer_checker``
   * - ``dma_reader_*``
     - ``fbd_dma_reader_checker``
   * - ``dma_writer_*``
     - ``fbd_dma_writer_checker``
   * - ``host_imem_merge``
     - ``fbd_host_imem_checker``
   * - ``host_gamma_merge``
     - ``fbd_host_gamma_checker``
   * - ``window_*``
     - ``fbd_window_checker``
   * - ``stream_in_*``
     - ``fbd_stream_in_fifo_checker``
   * - ``stream_out_*``
     - ``fbd_axis_checker``, ``fbd_stream_out_checker``
   * - ``dmem_*``
     - ``fbd_dmem_checker``

The run of ``make formal`` below proved all 18 tasks and took 514 s of wall time with four proofs at a time, on
a machine shared with other jobs (load average near 40 on eight cores). The times are wall times under that load.

.. list-table:: Results of ``make formal``
   :header-rows: 1

   * - Proof
     - Result
     - Time (s)
   * - ``fifo_order``
     - proved
     - 13
   * - ``fifo_occupancy``
     - proved
     - 10
   * - ``dma_buffer_credit_order``
     - proved
     - 102
   * - ``dma_reader_bursts``
     - proved
     - 23
   * - ``dma_writer_address``
     - proved
     - 15
   * - ``dma_writer_buffered``
     - proved
     - 10
   * - ``dma_writer_data``
     - proved
     - 246
   * - ``host_imem_merge``
     - proved
     - 40
   * - ``host_gamma_merge``
     - proved
     - 217
   * - ``window_read_once_l16``
     - proved
     - 14
   * - ``window_read_once_l32``
     - proved
     - 26
   * - ``stream_in_order_l16``
     - proved
     - 36
   * - ``stream_out_order_l16``
     - proved
     - 107
   * - ``stream_out_order_l32``
     - proved
     - 172
   * - ``dmem_ownership_l16``
     - proved
     - 92
   * - ``dmem_ownership_l32``
     - proved
     - 84
   * - ``dmem_bound_l16``
     - proved
     - 215
   * - ``dmem_bound_l32``
     - proved
     - 298
