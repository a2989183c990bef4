Known issues
============

Every item below is a feature not yet built, a missed or unmeasured target, a failing test or a weakness found
by a test or by reading the design. Each has a line and a reason.

Features not in this release
----------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Effect in this release
   * - Lens distortion warp engine with bounded-latency fetch
     - Not built. It is the third block of the requirements, after the temporal denoiser, and this release holds
       no specification, RTL or test of it.
   * - DMA timing in the reference model
     - The bundle-level model holds the DMA registers, the start checks and the result of a transfer, but no bus
       timing. A test applies a transfer to the model when it sees ``BUSY`` fall, the cycle of a drain end comes
       from the DMA chapter, the contents after a transfer stopped by the soft reset are checked by hand (old or
       new data), and ``dma_traffic_program`` still checks data memory against the copy that ``DmaTraffic``
       keeps.
   * - Cover points of the test plan
     - The corner cases of the requirements, the opcodes, the error causes, loop pushes and branch exits are
       counted by ``make coverage`` (see :doc:`verification`). The other items of the cover point table, such as
       the filters through the window, the dot-product bases, the stream formats, DMA bursts and the gated
       register groups, are targeted by the named tests but not counted.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - Reference line program at 3,840 pixels in at most 2,400 cycles
     - Met: 2,314 cycles on every line, seed and pixel pattern, at the 4K60 source rate and under host and DMA
       traffic (``make refline``). The last line of a frame runs the two flush passes of the chroma ring, and its
       ``LINE_CYCLES`` counts them up to the next ``wfl``, as the reference manual specifies. The test times
       that line from the trace instead.
   * - Timing at 2.778 ns at both corners
     - Met at full size by both timers of ``make synth``. Synthesis' own path timer (ideal clocks, a lumped
       wire load per sink scaled by the netlist's area, no wire delay, before any buffering) gives a worst
       setup slack of +36.2 ps for the core, in bits 29 to 31 of the scalar register file behind the ALU's
       register add, and +161.6 ps for the denoiser. OpenSTA on the core's netlist (ideal clocks and reset
       nets, pin loads only, preset and clear arcs, recovery and removal on) gives +507.7 ps setup and
       +31.8 ps hold at the slow corner and +1,429.8 ps and +8.1 ps at the fast corner, and the layouts of both
       blocks meet both corners after extraction (``make pnr``, see the README). The core's margin under
       synthesis' own timer is small against the swing between builds listed under Weaknesses.
   * - Layout of the temporal denoiser (``make pnr``)
     - Met at full size: every net routed, no router violation, and both corners met after extraction (see the
       README). The router had left spacing faults at the pin edge of the motion unit's
       ``fakeregfile_128x64`` row RAM macros whenever the macro placer put an M5 track across their pin
       column. Both layouts now block M5 over that column, as ``syn/README.rst`` describes.
   * - Dynamic power in blanking below 10% of active-line power
     - Not measured. ``make power`` now takes the activity from a run of the synthesized netlist itself
       (``refline_camera_rate``, 300-cycle windows in the active part and in the ``wfl`` wait of one line), and
       OpenSTA annotates every pin of the netlist from it (2,319,615 pin activities on commit ``f91f0c0``), but
       ``report_power`` gave no figure in either of two runs: after about 50 minutes on a heavily loaded machine
       (netlist of commit ``431c1ba``), and after more than 30 minutes at a full core per window on a lightly
       loaded one (commit ``f91f0c0``). The target is therefore missed after two attempts. In the windows of the
       ``431c1ba`` run, 9,594 of the 69,552 clock pins of registers and clock gates were clocked in every cycle
       (the host, output stream, DMA, scalar and fetch units held most of them), and clock-pin toggles in
       blanking were 60% of those in the active window. These clock-pin counts were not taken again on later
       RTL. No change to the RTL has been tried for this target yet.

Failing tests
-------------

No test of the core is marked ``xfail``. The temporal denoiser's two, ``throughput_4k60`` and
``back_to_back_4k60``, stand in its section below.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
   * - Input group ring in flops
     - The input unit keeps three groups (6 Kbit at 32 lanes) in flops rather than behind the RAM wrapper,
       because a pop reads a whole component vector spread across every beat of a group in one cycle.
   * - Conservative write-conflict check
     - A pending load's write is placed where it would land without further stalls, so a port stall between
       two instructions can raise ``WRITE_CONFLICT`` where the writes would in fact land in different cycles.
       This is the specified rule.
   * - Unit reference models
     - The unit testbenches of fetch, scalar, vector, window, stream, host, pixel and DMA compare against C++
       implementations of the manual written by the unit's designer. The independent checks are the top-level
       tests against the bundle-level model and NumPy, the system-memory model, and the arbiter testbench.
   * - Elaboration warnings
     - The synthesis tool's elaboration treats the clock-gate wrapper as a black box, so it reports every gated
       group as clocked by a net that reads registers of the same edge (SV-258). The wrapper latches its enable
       while ``clk`` is low, and the gated groups take pre-edge values in both simulators. In the 16-lane and
       seven-row builds it also warns that three reads in ``fbd_window.sv`` can pass the end of an array
       (``incoming_q`` at 16 lanes, ``hold_q`` and ``hold_word`` at seven rows). At 16 lanes the part
       select is constant 0. At seven rows the buffer index wraps at 5, but no bound checker asserts that.
   * - Clock gates that open too often
     - Every gated flop keeps its own enable, so a gate stuck open, or open in extra cycles, changes no value.
       The bound checkers compare each gated clock with the load enable of its flops while ``test_mode`` is low,
       so such a gate fails the unit and top-level tests of its unit. The check runs on the RTL only, and in
       the synthesized netlist nothing checks the gates.
   * - Line width
     - The input unit, the window and the chroma filters each sample ``LINE_WIDTH`` once per line with the same
       clamping, as the reference manual states in Stream access, so a width of 0, a width above ``MAX_LINE`` and
       a write in the middle of a pass or of a held line have a stated outcome. The input unit keeps the width
       sampled at each held line start in flops (64 entries of 14 bits). A pass with a line width of 0 was the one
       RTL line that ``make coverage`` did not reach. The window testbench now runs such passes, and ``make
       coverage`` has not been run again since. At the top level ``line_width_small``, ``line_width_max`` and
       ``line_width_change`` test the window and the input unit on every build. The reference model samples a
       line's width when the test feeds it the line's first beat, so a test must feed the model in the order in
       which beats and host writes reach the block.
   * - Gamma shadow-write wait
     - A shadow write waits at most two cycles after each swap, but a program that swaps every two cycles could
       hold it off for longer. Swaps happen once per frame in practice.
   * - DMA shadow writes and the swap
     - A DMA shadow write counts as taken when it enters the host's write register and reaches the tables one to
       three cycles later. The bank it lands in follows the cycle the tables take it, and that cycle is stated
       from the R handshake in :doc:`interface`, section Shadow write timing. The DMA unit testbench checks the
       delay from the R handshake to the host, and the host testbench that the write is in the shadow write
       register in the next cycle. At the top level ``pixel_gamma_dma_swap`` places the swap 0 to 16 cycles after
       the first of two R beats, with no other traffic, and checks the bank of every word through gammas. No test
       places a host shadow write or a gamma wait among the words of a DMA transfer.
   * - DMA testbench models
     - The DMA unit testbench models the data-memory port with a fixed latency, trusts ``rlast`` from the slave
       and never sends a short or long burst. A transfer whose system range passes 4 GB is refused with
       ``RANGE`` before any traffic, which ``dma_system_range`` tests at the top level.
   * - Drain end
     - A DMA drain ends one cycle after its last response, because the engine's busy and drain flags are
       registered. The DMA chapter states the cycle.
   * - Mutants
     - ``make mutants-ci`` runs in CI on 58 rows, of which 53 are killed. Rows 38, 53 and 56 are proved
       equivalent by eqy (``sat``, induction depth 5), and rows 6 and 32 survive under their written waivers,
       because each changes only a reset value that the reference manual leaves undefined.
   * - Waived cover point
     - The ``BOUND`` bin of the error-cause covergroup is never hit, because the arbiter answers every access
       within its bound and no program can raise ``BOUND`` on this design. ``error_bound`` checks that no
       access ends in it. The point is waived in ``dv/coverage/cover_waivers.txt``.
   * - Cover points and the test list
     - A cover point counts hits from every run of ``make coverage``, so a point that only one test reaches
       (the DMA soft reset in traffic followed by a start in the first cycle after it, reached only by
       ``dma_reset_first_cycle``) is lost if that test leaves the list. The cover modules see the design from
       inside, so a renamed internal signal breaks their bind.
   * - Coverage figures
     - Verilator counts procedural statements and conditional operators, so continuous assignments are not
       measured. Case items whose body is a ``return`` are never counted by Verilator 5.052 and are excluded
       with that reason.
   * - Constant data-memory port bits
     - The port module serves all three requesters, and the DMA port issues only aligned 16-byte reads and
       writes, so synthesis removes its size, the atomic bit of its operation, its word offset and its
       footprint bits as constants, with some footprint bits of the host and load-store ports
       (``make synth_netlist``).
   * - Constant arbiter table entry
     - The DMA port issues no atomics, so its pending-address table entry in the arbiter is never valid and
       synthesis removes it as constant.
   * - Constant DMA address bits
     - Bursts and the error address are 16-byte aligned, so the low four bits of ``m_axi_araddr``,
       ``m_axi_awaddr`` and the stored error address are removed as constant.
   * - Constant host response bits
     - The host slave answers ``OKAY`` or ``SLVERR`` only, so bit 0 of ``bresp`` and ``rresp`` is removed as
       constant.
   * - Constant load-store size bit
     - The load-store unit issues words and vectors only, so the low size bit of its request is removed as
       constant.
   * - Constant input line-width bit
     - The input stream unit stores the line width with each FIFO entry after clamping it to ``MAX_LINE``, so at
       ``MAX_LINE=4096`` the top bit of every stored width is removed as constant (64 bits at full size).
   * - Assumptions of the formal proofs
     - The staging buffer proof assumes that the reader and the target stage push only into reserved slots, and
       the reader and writer proofs assume that a command reaches them only when idle. No proof covers these, and
       they are checked only as assertions in the unit and top-level tests (``fbd_dma_buffer_checker``,
       ``fbd_dma_reader_checker``, ``fbd_dma_writer_checker``).
   * - Faults seen only as undecided proofs
     - Planted faults in the staging buffer's credits and read launch, the writer's buffered-beat check and the
       input FIFO's ready flag make their k-induction proofs end undecided, not with a counterexample within the
       induction depth. ``make formal`` fails on them, but gives no trace to debug from.
   * - Synthesis' own timer between builds
     - The worst slack of one unit moves by 100 ps or more between builds whose RTL differs only in other
       units. Over the third round the figure went from +57.6 ps to -162.0 ps when six reset flops became
       instances of the reset flop wrapper, and earlier builds left one gate driving 43 gamma table macro pins
       with no buffer (down to -1,086 ps on those pins). The timer works on the netlist before any buffering,
       so its figure for one path is known to within that swing only. Synthesis optimizes against its own layout estimate, which
       times wires by placement, and builds the prefix adders as ripples wherever that estimate shows time. A
       build with the ALU's register add split into a carry-select form raised the scalar slot to +160.6 ps,
       but moved the unchanged DMA credit path (``u_dma/u_buffer.credit``) from +210.7 ps to -10.6 ps, so that
       change was not taken.
   * - Reset assertion before placement
     - Before placement the synchronized reset nets are taken as ideal: the cell that drives each net gets no
       delay and no transition, because the nets are not buffered yet. The core reset assertion figure of ``make
       synth`` therefore leaves out the reset tree. The layout's final report times the buffered tree.
   * - Timing exceptions in scripts
     - The false paths that come with the preset and clear arcs (paths launched at a synchronizer's clock on
       which its reset net falls, and paths through a released asynchronous pin) name netlist cells and the
       library's pin names (``RESETN``, ``SETN``), so they are set in the timing scripts and the layout's step
       scripts rather than in ``syn/fbd_top.sdc``. The layout writes them into its later constraint files.
   * - Hand-built adders in the scalar slot
     - The scalar slot's adds and compares use a parallel-prefix adder written out in ``fbd_scalar_pkg``,
       because the synthesis tool in use builds the ``+`` operator there as a ripple of full adders. Another
       tool may not need it.
   * - Reset flops placed by hand
     - The stages of both reset synchronizers, the synchronizer's data copy and the core reset request
       register are instances of ``fbd_reset_flop``, whose synthesis view is the kit's ``DFFASRHQNx1`` with
       an inverter behind its ``QN``. Every asynchronous flip-flop of the kit stores the complement of its
       ``D`` input, and the equivalence checker finds no partner for an inferred register of that kind that
       drives clear pins. The wrapper's two views are proved equal before each block's equivalence check
       (``make pnr``), in one direction only. A new register that drives reset pins must use the wrapper, and
       another kit needs a synthesis view of its own.
   * - Equivalence job settings
     - The routed netlists are proved against the RTL with registers free rather than paired, in one direction
       (each power-up of the netlist acts as one of the RTL), against a word-level reference, and with an
       unknown value of the reference free to take any value where its findings name one (reads past the end of
       an array, such as the denoiser's 24-entry assembly RAM). Without that last setting the core's
       synthesized netlist still passed, and the denoiser's ended undecided after 1,008 s. The checker's pass line states that its control rule is a best-effort
       guard and gives no clock-crossing sign-off.
   * - Limit repair after detailed routing
     - The repairs of global routing work on estimated wires and leave some nets over the slew limit after
       extraction (about 40 on the core's estimate), and hold paths from macro outputs up to about 30 ps below
       their estimate. The layout's own step after detailed routing repairs both on extracted wires for up to
       three rounds. A floorplan that needs more rounds ends with the violators or the hold miss in the final
       report, which fails.
   * - Hold buffers
     - The clock tree's insertion delay of about 600 ps against a minimum input delay of 139 ps makes every
       path from an input port a hold path, and the layouts insert about 15,000 hold buffers in the core and
       more in the denoiser.
   * - Netlist test checks the ports only
     - On the synthesized netlist, ``refline_camera_rate`` compares the output beats, ``CAUSE``, ``ERROR_PC``, the
       final ``LINE_CYCLES`` and the pixels, but not the issued bundles, register writes, load latencies,
       per-line cycle counts or data-memory waits, because the probes that report them are not in the netlist.
       Only that one test runs on the netlist. The RAM macro models hold their read data between reads, where
       the wrappers' RTL models give x.
   * - Netlist simulation in Verilator
     - Verilator 5.052 was stopped by the kernel's out-of-memory handler at 7 GB, 12 minutes into elaborating
       the full-size netlist of commit ``431c1ba`` on the shared machine, so ``make netlist-sim`` builds the
       harness with the second simulator's Verilator-compatible front end instead.

Temporal denoiser
-----------------

Every unit of the temporal denoiser is built and tested at its top level. The items below are its missed
figures, failing tests and weaknesses.

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
   * - Release at the architecture's output delay
     - At the architecture's estimate of 14,600 cycles for ``OUTPUT_DELAY`` at 4K60, with a read latency of
       275 +/- 25 cycles, lines leave 14,600 to 19,361 cycles after their input lines and ``LATE_LINE`` is set
       (``make tnr-targets``, tests ``throughput_4k60`` and ``back_to_back_4k60``, both marked ``xfail``). The
       first fill of a frame starts at the frame start, when its set is known, and the specification bounds it by
       15,580 cycles at a read latency of 300 cycles. The specification's safe value of 19,484 includes that
       fill, and at its recommended 20,000 cycles every line leaves exactly 20,000 cycles after its input line
       with no late line and no input stall
       (``throughput_4k60_first_fill``, ``back_to_back_4k60_first_fill``). The first fill was not moved ahead of
       the frame start, because the frame's read buffer and validity are known only then.
   * - Eight lines of range at 4K60
     - With ``RANGE_Y`` 8 the first fill is 12 lines. At a read latency of 300 cycles the specification's bound
       on it is 23,180 cycles and its safe value 27,084, above the 21,264 that the output buffers allow at the
       4K60 line period, so that build has a safe ``OUTPUT_DELAY`` at 4K60 only up to a read latency of 204
       cycles. It is tested at reduced rates only.
   * - Bound on the first fill
     - The specification's bound on the first fill was checked against measured smallest safe values at
       ``RANGE_Y`` 4 only (``WIDTH`` 64 to 4,096, read latencies of 16 to 516 cycles), where it held in every
       case. No make target measures it. At ``RANGE_Y`` 8 it rests on the same issue rules of the fetch unit and
       has not been measured.
   * - Sustained input rate
     - The input bursts at one beat a cycle within lines in many tests, but no figure of the sustained rate
       against read latency is measured.
   * - Cut frame at a soft reset
     - The tests check the drain rules, the held ``m_axis`` beat and the accesses right after a soft reset, but not
       that the cut frame ends exactly at the beat on offer.
   * - Response errors during a drain
     - No test injects an error response while a soft reset drains the bus, and the specification does not state
       the outcome.
   * - Full-height frames
     - Frames in the tests have at most 64 lines, apart from short runs of the cache testbench, so the
       one-read-per-line rule is checked at reduced heights only.
   * - Test mode in the top-level tests
     - The top-level harness holds ``test_mode`` low. The unit testbenches of the cache and motion unit raise it,
       and the other units' gated flops are covered under written exclusions.
   * - Independent checks
     - The NumPy blend check was written by the author of the reference model, from the specification. The blend,
       host, input, output and fetch units have no testbench of their own and are checked at the top level.
   * - Elaboration warning in the RAM wrapper
     - The fetch unit's 24-entry assembly RAM gives one warning that a read can pass the end of the wrapper's
       array (``fbd_ram_1r1w.sv``), because 24 entries are not a power of two. No checker asserts that the
       address stays below 24.
