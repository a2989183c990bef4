Design review
=============

The architecture was reviewed before design by reviewers who had only the requirements and the plan. Each row
below is a fault they showed with a concrete case, the fix taken into the architecture, and the test or run that
covers it. A second reading of the plan gave rows S1 to S6. Every row is covered today by the tests or runs
named in its last column.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Stream pops, pushes and window advances sat behind the data-memory interval, giving 21 cycles per vector
       and 2,520 per line.
     - critical
     - Only data-memory accesses occupy the port. Pops, pushes and advances issue during its interval.
     - top-level test ``port_interval_streams`` (pop, push and advance inside a load or store interval with no
       stall), scalar testbench, reference line program tests ``refline_3840`` and ``refline_camera_rate``
       (2,314 cycles on every line against the 2,400-cycle target, ``make refline``)
   * - R2
     - A host fetch-and-add on a word of the chroma ring blocked the core's vector store through the
       pending-address table, so a store and a load no longer fitted in 19 cycles.
     - critical
     - Atomics act only in a 4 KB synchronisation window, with separate plain and synchronisation opcodes of
       their own fixed latencies. An opcode on the wrong region is an address error.
     - top-level test ``error_addr_region`` (each opcode on the wrong region), ``dmem_chroma_ring`` (the same
       ``LINE_CYCLES`` on every line under random host traffic including host atomics)
   * - R3
     - Round-robin skipped a request held by the pending-address table, so a host spinning on one word while DMA
       streamed starved the core's vector.
     - critical
     - A request held only by the table keeps its round-robin place, and waiting requests are age-ordered per
       word.
     - arbiter testbench (spin pattern with the DMA port streaming, maximum waits recorded against the bounds),
       bound proof on the arbiter (``make formal``), both Murphi models (``make model``)
   * - R4
     - 32-bit banks made a vector take two bank cycles, 21 cycles per vector.
     - critical
     - 64-bit banks of two 32-bit macros side by side.
     - the bound derivation in the data-memory chapter (``L_LD + L_ST`` = 15 of 19 cycles), top-level test
       ``dmem_chroma_ring`` (a store and a load per word, 15 cycles a word), the reference line program's
       19-cycle loop body (``make refline``)
   * - R5
     - Gamma active and shadow banks shared one macro, so back-to-back gammas starved shadow writes and hung the
       host bus.
     - major
     - Each bank sits in its own macros, and a shadow write waits only for a gamma still reading the old bank.
     - pixel testbench (shadow writes during back-to-back gammas with six swaps, longest wait two cycles),
       top-level tests ``pixel_gamma_swap``, ``pixel_gamma_shadow_writes`` and
       ``pixel_gamma_shadow_writes_after_swap``
   * - R6
     - The loop buffer kept only bundles fetched in the first iteration, so a bundle skipped by a branch then
       played stale on iteration 2.
     - major
     - A valid bit per entry, cleared when capture starts. A miss reads the instruction memory through a path of
       equal latency and fills the entry.
     - top-level test ``loop_first_iteration_branch``, fetch testbench (four loop-buffer refill cases, assertion that no invalid entry issues)
   * - R7
     - A 36-cell window row shifted by 32 could not give a one-word lag, so Y came out two pixels off the grid.
     - critical
     - The window is centred on word ``c - 1`` and each row stores ``2 * LANES + H`` cells.
     - top-level tests ``window_edges`` and ``line_*`` against NumPy and SciPy images, window testbench at widths that are not a multiple of ``LANES``
   * - R8
     - A stall froze the register capturing a macro output, and a later access to the same single-port macro
       replaced the data.
     - major
     - Every launched macro read is captured the next cycle whatever the stall, and no read is launched in a
       stalled cycle.
     - top-level tests ``stall_window_in_flight`` and ``output_backpressure``, fetch and window testbenches with random stalls, capture assertions in the fetch and window checkers
   * - R9
     - A DMA soft reset in the middle of a write burst left ``wvalid`` low before ``wlast``, hanging the system's
       write channel.
     - critical
     - The soft reset starts a drain run by counters that only ``rst_n`` resets.
     - DMA testbench (soft reset in mid-read and mid-write burst, an access in the first cycle after it), AXI4
       master checker, top-level tests ``dma_soft_reset`` and ``dma_reset_first_cycle``
   * - R10
     - A core soft reset with a vector load waiting behind a host atomic left the old request in the arbiter, so
       the first load after release missed its latency.
     - major
     - The core leaves soft reset only when the arbiter holds nothing of it.
     - top-level tests ``dmem_core_reset_atomic``, ``core_reset_traffic`` and ``core_reset_first_access``,
       arbiter testbench (core soft reset with a host atomic on the word of a waiting core load, then a load in
       the first cycle after release)
   * - R11
     - A 4K60 source delivers 32 pixels every 19.4 cycles, and waiting for a whole line needs 184 Kbit of buffer.
     - major
     - ``wfl`` releases at a programmable FIFO threshold, and the line count starts there.
     - top-level tests ``line_3840_camera_rate`` and ``refline_camera_rate`` (4K60 source rate, the same
       ``LINE_CYCLES`` on every line), stream testbench rate case
   * - R12
     - A 12-bit integer gamma output exceeds 1 LSB in the top octave.
     - major
     - The reference tables produce a 12.3 fixed-point output.
     - top-level test ``pixel_gamma_tables`` (every 12-bit code through the four reference tables, bit-exact
       against NumPy and within 1 LSB of the double-precision curves), ``dv/py/gamma_accuracy.py``
   * - S1
     - With ``L_LD`` = 8, load B one bundle after load A stalls on the port while the stall freezes A's latency
       counter, so two results wait in a port built for one.
     - major
     - One counter per access carries the port interval and the latency. It runs during port stalls and
       freezes during stream stalls, and A's result is written before B issues, so B's bundle sees it.
     - top-level test ``dmem_back_to_back``, scalar testbench (two loads back to back with ``L_LD`` = 8)
   * - S2
     - A core soft reset withdrew an offered output beat, and the DMA drain changed an offered W beat.
     - major
     - The output register is reset by ``rst_n`` only and holds its beat until accepted. The DMA drain keeps
       every offered AR, AW and W unchanged until its handshake and zeroes ``wstrb`` from the next beat.
     - top-level tests ``core_reset_traffic`` (beat offered with ``tready`` low through a core soft reset) and
       ``dma_soft_reset`` (W beat offered with ``wready`` low through a DMA soft reset), stream and DMA
       testbenches
   * - S3
     - A dot product and a later vector ALU operation fell due on the vector slot's single write port in the
       same cycle, losing a result silently.
     - major
     - Two writes through one port in one cycle, like two writes to one register, are a ``WRITE_CONFLICT``
       program error detected at issue of the later instruction.
     - top-level test ``error_write_conflict``, scalar testbench (a dot product and a vector ALU operation three cycles later, a pop in the cycle a load ends)
   * - S4
     - A short input line made pops consume the next frame's first beat, or wait forever.
     - major
     - Pops never cross a line end. A short line is padded with zeros and a long line's surplus is discarded up
       to its ``tlast``, each with an error bit.
     - stream testbench (short and long lines, ``tuser`` in the middle of a line), model self-tests
   * - S5
     - A branch in the last bundle of a loop body could not take precedence over a loop-back already fetched.
     - major
     - Delay slots are the next two bundles in fetch order, including any loop-back and its count change, and a
       taken branch does not undo them. The precedence rule was removed.
     - top-level tests ``loop_branch_exit`` and ``branches``, fetch testbench (branch in the last bundle of a body and in the one before it)
   * - S6
     - A gamma issued just before a table swap was stalled half way, and a shadow write then either changed the
       old bank under it or waited for the whole back-pressure.
     - major
     - A gamma issued before the swap finishes its table reads during a stall into a hold register per half, and
       the shadow write is released when those reads are done.
     - pixel testbench (a gamma just before and in the swapping pop, then a long stall while the host rewrites
       the rows it reads), top-level test ``pixel_gamma_backpressure``

Temporal denoiser
-----------------

The temporal denoiser's architecture was reviewed the same way, by a reviewer who had the requirements and that
architecture only. Rows T1 to T8 are the faults shown, each with the fix taken into the architecture.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - At ``HEIGHT`` 2,160 the tile row below the frame could only be filled after the last line had left the
       assembly buffer, so it needed a second read of that line or a fill into a slot under estimation.
     - serious
     - Only tile rows inside the frame are filled. Window lines and columns outside the frame clamp on the read
       address and in the shifter, and halves that clamp into one tile share a bank read.
     - top-level tests ``borders`` at ``RANGE_Y`` 4 and 8, ``height_16``, ``memory_traffic`` (every line read
       and written once per frame), cache testbench (windows past every border)
   * - T2
     - A block row's four output lines left 960 cycles apart while input lines arrived 2,666 apart, so the delay
       from input to output line shrank line by line.
     - serious
     - The output unit releases line ``L`` exactly ``OUTPUT_DELAY`` cycles after input line ``L`` arrived, and a
       line not ready then is sent late with a status bit.
     - top-level tests ``throughput_4k60_first_fill`` and ``back_to_back_4k60_first_fill`` (the same delay on every
       line at the specification's value), ``late_line``. At the architecture's estimate of 14,600 cycles the
       release is late (known issue).
   * - T3
     - With a 2 x 4-line assembly buffer and eight reads outstanding the fill kept up only to about 280 cycles of
       read latency.
     - serious
     - Three assembly strips and twelve reads outstanding, ``rready`` always high.
     - top-level tests ``throughput_4k60_first_fill`` (read latency 275 +/- 25 cycles, ``s_axis_tready`` never
       low inside a frame), checker ``assert_reads_outstanding``
   * - T4
     - After a change of size, pitch or base, or after a configuration error, the next frame blended with a
       reference never written in its layout, and overlapping frames took the next frame's registers.
     - serious
     - The reference is valid only after a frame with the same geometry and no configuration error or soft
       reset, and the register set travels with the frame.
     - top-level tests ``size_change``, ``reference_validity``, ``first_frame_after_enable``, ``config_error``,
       ``back_to_back``, top checker ``assert_set_taken_before_replaced``
   * - T5
     - The rows affected by a read error, and the frame affected by a write error, depended on response timing,
       so no bit-exact comparison could hold.
     - serious
     - A read error in tile row ``t`` passes rows from ``t - RANGE_Y / 4`` on, and a write error on line ``L`` acts
       as a read error of that line in the next frame.
     - top-level tests ``read_errors`` and ``write_errors`` at several seeds (first, middle and last tile row and
       motion field row, random latencies), ``memory_errors``
   * - T6
     - Keeping pace at the peak input rate needed 102% of the read channel, and two previous-frame vector rows
       paused estimation between rows.
     - minor
     - The claim was dropped, the sustained rate is bounded by the read channel, and three previous-frame vector
       rows are kept.
     - top-level tests with input beats back to back within lines (``static_noise``, ``wide``, ``random``).
       No sustained-rate figure is measured (known issue).
   * - T7
     - A soft reset in mid-frame cut the output frame, so the frame-size invariant failed.
     - minor
     - The invariant holds for frames that no soft reset cut, and the cut frame ends at the beat on offer.
     - top-level tests ``soft_reset``, ``soft_reset_drain`` (an access and a beat in the first cycle after the
       reset), frame shape checkers
   * - T8
     - With frames back to back, a first fill that started after the last block row's estimation had 6,824
       cycles for 7,680 beats.
     - minor
     - Only rows inside the frame are filled, so two slots are free during the last block row, and the next
       frame's first fill starts as soon as its set is taken.
     - top-level test ``back_to_back_4k60_first_fill`` (no vertical blanking, ``s_axis_tready`` never low). The
       first fill starts at the frame start rather than during the last block row, which the specification's safe
       ``OUTPUT_DELAY`` accounts for.
