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
   * - Layout and equivalence (``make pnr``)
     - Not built. Synthesis and timing run at full size before placement (``make synth``), and no routed
       netlist exists yet.
   * - DMA timing in the reference model
     - The bundle-level model holds the DMA registers, the start checks and the result of a transfer, but no bus
       timing. A test applies a transfer to the model when it sees ``BUSY`` fall, the cycle of a drain end comes
       from the DMA chapter, the contents after a transfer stopped by the soft reset are checked by hand (old or
       new data), and ``dma_traffic_program`` still checks data memory against the copy that ``DmaTraffic``
       keeps.
   * - Cover points of the test plan
     - The design has no covergroups, so the cover points in :doc:`verification` are targeted by named tests
       but not counted. ``make coverage`` measures lines and branches only.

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
   * - Timing at 2.778 ns, slow corner
     - Met before placement. ``make synth`` on commit ``b65c8c6`` gives a worst setup slack of +336.6 ps and a worst
       hold slack of +70.9 ps at the slow corner, and +1,390.7 ps setup and +8.6 ps hold at the fast corner, on ideal
       clocks with wires estimated by fan-out. The layout will add wire and buffer delay to every path, and no routed
       figure exists yet.
   * - Dynamic power in blanking below 10% of active-line power
     - Not measured. ``make power`` records the activity of the reference line program at the 4K60 rate
       (1,000 active cycles and the following 352-cycle ``wfl`` wait) and maps it onto 69,373 of the 69,408
       registers of the synthesized netlist, but OpenSTA's ``report_power`` ends in a crash on the blanking window
       and had given no result after 28 minutes on the active window, so the target fails. Register toggles alone
       fall from 2,408,869 in the active window to 15,792 in blanking, and the clock-gate enables are open 0.2%
       of the blanking cycles against 4.9% of the active ones. These counts are not a power ratio.

Failing tests
-------------

No test is marked ``xfail``.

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
       while ``clk`` is low, and the gated groups take pre-edge values in both simulators. It also warns that
       reads of three-entry arrays in the loop stack and the input unpacker can pass the end of the array;
       the bound checkers assert that those indices stay below 3.
   * - Clock gates that open too often
     - Every gated flop keeps its own enable, so a gate stuck open, or open in extra cycles, changes no value and
       no test can see it. Only the power figure would show it.
   * - Window line width
     - A change of ``LINE_WIDTH`` in the middle of a pass, and widths outside ``LANES`` to ``MAX_LINE``, are not
       tested. A pass with a line width of 0 is the one RTL line that ``make coverage`` does not reach.
   * - Gamma shadow-write wait
     - A shadow write waits at most two cycles after each swap, but a program that swaps every two cycles could
       hold it off for longer. Swaps happen once per frame in practice.
   * - DMA shadow writes and the swap
     - A DMA shadow write counts as taken when it enters the host's write register and reaches the tables up to
       three cycles later. A swap that falls in that window is not tested at the top level.
   * - DMA testbench models
     - The DMA unit testbench models the data-memory port with a fixed latency, trusts ``rlast`` from the slave
       and never sends a short or long burst. System addresses wrap at 4 GB without an error.
   * - Drain end
     - A DMA drain ends one cycle after its last response, because the engine's busy and drain flags are
       registered. The DMA chapter states the cycle.
   * - Mutants
     - ``make mutants-ci`` runs in CI. Row 38 is proved equivalent by eqy (``sat``, induction depth 5), and
       rows 6 and 32 survive under their written waivers, because each changes only a reset value that the
       reference manual leaves undefined.
   * - Coverage figures
     - Verilator counts procedural statements and conditional operators, so continuous assignments are not
       measured. Case items whose body is a ``return`` are never counted by Verilator 5.052 and are excluded
       with that reason.
   * - Synthesis warnings not examined
     - The synthesis log of ``make synth`` holds 99 warnings that a clock edge reaches an asynchronous reset or a
       clock-gate enable through another register (the reset synchronizers, the loop buffer and the fetch unit
       among them), 7 reads that can pass the end of a three-entry array, and 55 register bits removed as
       constant. They have not been gone through one by one.
   * - Power flow size
     - The activity mapping of ``make power`` (``tools/power_activity.py``) is about 400 lines, large for a
       script around standard tools, because it maps RTL register names onto the netlist's flattened names.
