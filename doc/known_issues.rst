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
   * - DMA engine (``fbd_dma``)
     - The AXI4 master is held idle and the data memory's DMA port is tied off. ``CTRL.DMA_RESET`` is stored
       and passed to the data memory only, and the DMA registers are unmapped. Programs and tables are loaded by
       the host.
   * - Reference line program
     - The requirements' reference program (gamma, matrix, 5x5 filter, 4:2:2 with the chroma delayed two lines
       through a ring in data memory) is not written yet. Its parts run in separate top-level programs:
       ``line_gamma_422`` without the ring and ``dmem_chroma_ring`` with it.
   * - Coverage, mutants and power in CI, layout and equivalence
     - Not in CI. ``make mutants`` exists and runs outside CI, because the whole table takes 10 to 20 minutes.
       Line and branch coverage has only been measured on single units during development, and ``make pnr``
       does not exist yet.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - Reference line program at 3,840 pixels in at most 2,400 cycles
     - Not measured, because the full reference program is not written yet. The main-path program
       ``line_gamma_422`` (gamma, matrix, 5x5 filter, 4:2:2 with the chroma held in registers, no data memory)
       runs a 3,840-pixel line in 1,489 cycles, measured by ``dv/tests/top/run_top.sh l32r5m4096
       line_gamma_422_3840 1``.
   * - Dynamic power in blanking below 10% of active-line power
     - Not measured.
   * - Timing at 2.778 ns, slow corner
     - Missed. ``make synth`` gives a worst setup slack of -1,170.9 ps at the slow corner (OpenSTA on the netlist,
       ideal clocks, no wires). Every failing path starts in the host slave: its held write address reaches the
       address pins of the 64 gamma table macros through the shadow-write port (323 endpoints), and its write
       data reaches the coefficient registers through the register decode (811 endpoints, -226.3 ps). The fix
       is to register the shadow write and the register write in the host before their fan-out. A first attempt
       registered the shadow write and passed the five top-level gamma and register tests run on it, but broke the host testbench's cycle model,
       and was withdrawn. The fast corner meets setup (+1,091.4 ps) and hold (+7.5 ps), and every unit inside
       the core meets the slow corner (vector slot +383.6 ps).

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``top_*_pixel_gamma_shadow_writes`` (marked ``xfail``)
     - The test posts shadow-bank writes from the host while the program starts, and two of them are taken a
       few cycles before the first start-of-frame swap. By the pixel chapter they land in the bank that becomes
       active, which the design does, but the test's reference applies every write after the swap. The test
       must wait for ``GAMMA_STATUS.BANK`` (or ``IRQ_STATUS.GAMMA_SWAP``) before posting its writes.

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
     - The unit testbenches of fetch, scalar, vector, window, stream, host and pixel compare against C++
       implementations of the manual written by the unit's designer. The independent checks are the top-level
       tests against the bundle-level model and the arbiter testbench.
   * - Elaboration warnings
     - The synthesis tool's elaboration warns that reads of three-entry arrays in the loop stack and the input
       unpacker can pass the end of the array. The indices never reach 3 by construction, which is not
       asserted.
   * - Window line width
     - A change of ``LINE_WIDTH`` in the middle of a pass, and widths outside ``LANES`` to ``MAX_LINE``, are not
       tested.
   * - Gamma shadow-write wait
     - A shadow write waits at most two cycles after each swap, but a program that swaps every two cycles could
       hold it off for longer. Swaps happen once per frame in practice.
   * - Top-level host and DMA traffic
     - Random host traffic runs only in the data-memory tests, and it never shares a word with the program. No
       DMA traffic exists. The R10 test covers a core load held behind host atomics, but never a host request
       inside the arbiter in the cycle the reset starts.
   * - Mutants
     - ``make mutants`` is not in CI, because the table takes about 12 minutes with 4 in parallel. On the
       current design it prints ``mutants: 29 killed, 1 survived, 0 not run`` and passes, row 6 surviving under
       its written waiver (a reset value of a hold register that the specification leaves undefined). The
       pixel slot and the data memory have no rows yet.
   * - Formal properties in the second simulator
     - The arbiter's ownership and bound properties run as concurrent SVA in Verilator through the arbiter
       testbenches and are proved by SymbiYosys, but have not been run in the second simulator.
   * - Core reset release gate
     - The core reset synchronizer's asynchronous input is ``system_rst_n``, ``CTRL.CORE_RESET`` and
       ``core_rst_n`` or the registered data-memory idle flag, all flop outputs combined in gates. It cannot
       glitch because the idle flag never falls in the cycle ``core_rst_n`` rises (the core is halted then), but
       nothing asserts that.
   * - ``fbd_fifo`` clear
     - A push or pop in the cycle of a synchronous clear is dropped.
