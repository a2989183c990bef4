Microarchitecture
=================

The block is split into units that meet only at the signals listed here. Signal names follow
``source_destination_meaning``, with ``_e`` on signals that belong to the bundle in the issue stage. Vector-wide
signals are ``LANES * 16`` bits wide, lane 0 in the low bits. Types come from ``fbd_pkg``.

.. code-block:: text

   s_axis -> fbd_stream_in --pop--> +-------------------- fbd_core --------------------+
                                    | fbd_fetch -> fbd_scalar (decode, issue, LSU)     |
                                    |                 |  \                             |
                                    |           fbd_vector <--> fbd_window             |
                                    +---------------------------------------------------+
                                         |push                         | data-memory port
                           fbd_stream_out -> m_axis        fbd_dmem (host and DMA ports too)
   s_axil -> fbd_host (registers, coefficient sets, instruction memory window, irq)
             fbd_dma <-> m_axi (instruction memory and shadow writes through fbd_host, data memory through fbd_dmem)

Resets
------

``fbd_top`` passes ``rst_n`` through ``fbd_reset_sync`` to get ``system_rst_n``. The core reset
``core_rst_n`` is the output of a one-stage synchronizer whose input is the request register
``core_reset_request_n_q``, reset by ``system_rst_n``. The register falls in the cycle after ``CTRL.CORE_RESET`` is
set, and rises once the bit is clear and a registered copy of ``dmem_host_core_idle`` is high. A flop therefore
drives the synchronizer's asynchronous input, with no gate between them. One stage is enough because the request
is already a register of ``clk``, and a second would release the core too late for a host write to instruction
memory in the first cycle after ``rst_n``. ``fbd_dmem`` is reset
by ``system_rst_n`` and learns of the core and DMA soft resets through ``host_dmem_core_reset`` and ``host_dmem_dma_reset``. ``fbd_fetch``, ``fbd_scalar``, ``fbd_vector``, ``fbd_window``, ``fbd_stream_in`` and the
FIFO of ``fbd_stream_out`` use ``core_rst_n``. ``fbd_host`` and the output register of ``fbd_stream_out`` use
``system_rst_n``.

Each synchronizer also drives ``rst_n_data``, a separate copy of its last stage. ``fbd_host`` and
``host_dmem_core_reset`` read the core reset as data from that copy (``core_rst_n_data``), because ``core_rst_n``
drives the reset pins of the whole core domain and is not buffered before placement.

Every flop of the reset network (the synchronizer stages, their copies and the request register) is an
``fbd_reset_flop``. Its synthesis view is the kit's asynchronous flip-flop ``DFFASRHQNx1_ASAP7_75t_R`` placed by
hand with an inverter behind its ``QN`` output. An inferred register would store the complement of its RTL value
in that cell, and the equivalence checker finds no partner in the reference for a register that drives reset
pins. The hand-placed cell stands in the reference and the netlist alike.

Pipeline stages
---------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Fetch
     - Scalar slot
     - Vector slot
     - Window
   * - F1
     - next PC, macro read launched
     -
     -
     -
   * - F2
     - bundle captured into the issue register
     -
     -
     -
   * - E (``_e``)
     -
     - decode, register read, ALU, branch, address, errors, stall
     - decode, operand read, coefficient set read
     - advance accepted, oldest buffer written (first row)
   * - +1
     -
     - port A write (end of E)
     - multiply, or vector ALU result written
     - oldest buffer written (second row)
   * - +2
     -
     -
     - five-product reduction, accumulator read and base select
     - window shifted at the end of this stage, first read of the next word launched
   * - +3
     -
     -
     - accumulate
     - second read of the next word launched, first captured
   * - +4
     -
     -
     - round, shift, saturate, write
     -

The dot product's base (zero, the bias or accumulator ``acc``) is selected in +2 and registered. When the dot
product in +3 writes the accumulator that the one in +2 reads, the +3 sum is forwarded into that register, so
back-to-back accumulation runs at one per cycle. The +3 adder carries only through the 31 bits of the sum, and
the sign of the sum and that carry pick the upper 9 bits from the base, the base plus one or the base minus one.

Each advance reads word ``k + 1`` of every stored line ahead into hold registers, so the shift always comes
from registers and never from a macro output. The end-of-pass advance reads word 0 for the next pass, before
that pass's mode is known, so a first-line pass reads word 0 once and discards it. At ``LANES`` = 16 each word is
one macro row: the next word is read in E, the oldest buffer is written in +1, the window shifts at the end of
+1, and the next advance may follow two cycles later. ``window_scalar_adv_ready`` is low for the first two
unstalled cycles after reset, while word 0 is read.

Unit ports
----------

Only the signals between units are listed. Every unit also has ``clk`` and its reset.

``fbd_fetch``
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``scalar_fetch_start``
     - in
     - 1
     - start fetching at ``scalar_fetch_start_pc``, clearing the loop stack
   * - ``scalar_fetch_start_pc``
     - in
     - ``PC_BITS``
     -
   * - ``scalar_fetch_stop``
     - in
     - 1
     - discard F1 and F2 and stop fetching until the next start (halt or error)
   * - ``scalar_fetch_stall``
     - in
     - 1
     - freeze (core stall); a launched macro read is still captured
   * - ``scalar_fetch_redirect_e``
     - in
     - 1
     - taken branch (or a loop with count zero) in E
   * - ``scalar_fetch_target_e``
     - in
     - ``PC_BITS``
     - its target
   * - ``scalar_fetch_loop_push_e``
     - in
     - 1
     - ``loop``/``loopr`` with a non-zero count in E, issuing
   * - ``scalar_fetch_loop_end_e``, ``scalar_fetch_loop_count_e``
     - in
     - ``PC_BITS``, 16
     - its end and count; the start is ``fetch_scalar_pc_e + 3``
   * - ``fetch_scalar_loop_fault_e``, ``fetch_scalar_loop_cause_e``
     - out
     - 1, ``cause_e``
     - the push in E is ``LOOP_OVERFLOW`` or ``LOOP_NEST``, checked against the loop stack after this cycle's
       fetch step; a faulting push is not performed
   * - ``fetch_scalar_valid_e``
     - out
     - 1
     - the issue register holds a bundle
   * - ``fetch_scalar_bundle_e``
     - out
     - ``bundle_t``
     -
   * - ``fetch_scalar_pc_e``
     - out
     - ``PC_BITS``
     -
   * - ``fetch_scalar_range_fault_e``
     - out
     - 1
     - the bundle's address is 2048 or above (sequential fetch ran off the end)
   * - ``host_fetch_imem_valid``, ``host_fetch_imem_write``, ``host_fetch_imem_address``,
       ``host_fetch_imem_wdata``
     - in
     - 1, 1, ``PC_BITS``, 128
     - host access to the instruction memory while the core is halted; one cycle per access
   * - ``fetch_host_imem_rvalid``, ``fetch_host_imem_rdata``
     - out
     - 1, 128
     - read data, one cycle after the read

Fetch presents the start PC in the cycle after ``scalar_fetch_start``, so the first bundle reaches E two cycles
later. A start takes effect over a stop in the same cycle, and both act whatever the stall. A redirect or a loop
push takes effect only in a cycle in which fetch advances. ``fetch_scalar_loop_fault_e`` does not depend on the
stall, and ``scalar_fetch_loop_push_e`` must not depend on it. A bundle at 2048 or above reaches E as an all-zero
bundle with the range fault set, and every later sequential address stays flagged. Host accesses while fetch
runs are ignored. The loop buffer is indexed by the low six PC bits and tagged with the innermost body's start
and end, and a new capture, which clears every valid bit, starts when an innermost body of at most 64 bundles
differs from the captured one.

``fbd_scalar``
~~~~~~~~~~~~~~

``fbd_scalar`` holds decode, the scalar register file, the ALU, branch and loop decode, the load-store port,
the write-port scoreboard that detects ``WRITE_CONFLICT``, the error priority, the stall, and the run and halt
sequencer. It issues the vector slot's instruction to ``fbd_vector`` only when the bundle issues and the vector
instruction is a legal non-NOP, so ``fbd_vector`` never decodes errors.

An out-of-range bundle is decoded like any other, and the range fault then clears every decoded effect. Register
reads and immediates take the fetched bits, which keeps the fault off the register write-back path, and nothing
read for a cleared bundle is kept. The register file selects its write data by port B, because the enable of port A
depends on the address checks and settles late in E. The two ports never name one register in the same cycle,
because the write scoreboard faults that case. The fetch redirect is qualified by the issue alone and not by the
scalar slot's faults, which keeps the address checks off its path. The ``csrw`` write is qualified only by an
eligible bundle (valid, running and not halted by the host) and the absence of a bound violation, and a ``pop`` by
those, its own ready and the write scoreboard, which also keeps the other stalls off both. This is exact, because
``csrw``, branches and loops never raise a scalar fault, a ``csrw`` never stalls, and a ``pop`` stalls only on its
own ready and faults only on a write conflict.

Every add and compare between the register read and a write in E is a parallel-prefix adder, because a ripple of
full adders does not fit the cycle after the read. The ALU has four adders side by side, which add and subtract the
register operand and the sign-extended immediate, so the decoded operation and the operand select only pick a
result. The register difference also serves the branch compare, set-less-than unsigned, min and max. The load-store
port forms the stepped address, both modulo wraps and both region compares as one add each of ``ra`` to an offset
that is prepared from the immediate and the region registers while the register is read. The three shifts share one
right shifter, and a left shift runs on the bit-reversed operand.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``host_scalar_run``, ``host_scalar_halt``
     - in
     - 1
     - run and halt commands (one-cycle pulses)
   * - ``host_scalar_start_pc``
     - in
     - ``PC_BITS``
     -
   * - ``host_scalar_mod_base``, ``host_scalar_mod_size``
     - in
     - 32
     - modulo region
   * - ``scalar_host_csr_raddr``
     - out
     - 12
     - ``csrr`` byte offset, in E
   * - ``host_scalar_csr_rdata``
     - in
     - 32
     - combinational read data
   * - ``scalar_host_csr_write``, ``scalar_host_csr_waddr``, ``scalar_host_csr_wdata``
     - out
     - 1, 12, 32
     - ``csrw`` issuing in E, applied at the end of the cycle, data zero unless a ``csrw`` is in E
   * - ``scalar_host_running``, ``scalar_host_halted``, ``scalar_host_waiting``
     - out
     - 1
     - ``STATUS`` bits; halted is set once every issued instruction has finished
   * - ``scalar_host_pc``
     - out
     - ``PC_BITS``
     - last bundle that issued
   * - ``scalar_host_error``, ``scalar_host_cause``, ``scalar_host_error_pc``
     - out
     - 1, ``cause_e``, ``PC_BITS``
     - one-cycle pulse with the first error of a run
   * - ``scalar_host_halt_event``
     - out
     - 1
     - one-cycle pulse when halted becomes set
   * - ``scalar_host_line_start``, ``scalar_host_line_stop``
     - out
     - 1
     - ``wfl`` released, next ``wfl`` reached E or the core halted
   * - ``scalar_core_stall``
     - out
     - 1
     - freeze of the whole core in this cycle (any stall class)
   * - ``scalar_vector_issue_e``, ``scalar_vector_instr_e``
     - out
     - 1, ``vector_instr_t``
     - legal vector-slot instruction issuing
   * - ``scalar_vector_bcast_e``
     - out
     - 16
     - ``r[fields[3:0]][15:0]`` for ``vbcast``
   * - ``scalar_vector_lsu_raddr_e``
     - out
     - 5
     - vector register read by ``push``, ``adv`` or ``vst`` in E
   * - ``vector_lsu_rdata_e``
     - in
     - vector
     - its data, combinational
   * - ``scalar_vector_lsu_write``, ``scalar_vector_lsu_waddr``, ``scalar_vector_lsu_wdata``
     - out
     - 1, 5, vector
     - port L write (``pop`` at the end of E, ``vld`` at the end of its latency)
   * - ``stream_in_scalar_pop_ready``, ``stream_in_scalar_pop_data``
     - in
     - 1, vector
     - the next component vector is assembled; its data
   * - ``scalar_stream_in_pop_e``
     - out
     - 1
     - ``pop`` issuing (only when ready)
   * - ``stream_in_scalar_wfl_ready``, ``stream_in_scalar_wff_ready``
     - in
     - 1
     - release conditions of ``wfl`` and ``wff``
   * - ``scalar_stream_in_wff_wait``
     - out
     - 1
     - ``wff`` is in E and not yet released (the input discards non-start-of-frame beats at its head)
   * - ``stream_out_scalar_push_ready``
     - in
     - 1
     - the output FIFO has room for a whole vector
   * - ``scalar_stream_out_push_e``, ``scalar_stream_out_flags_e``
     - out
     - 1, 2
     - ``push`` issuing; [0] end of line, [1] start of frame; data is ``vector_lsu_rdata_e``
   * - ``window_scalar_adv_ready``
     - in
     - 1
     - ``ADV_INTERVAL`` has passed since the last advance
   * - ``scalar_window_adv_e``, ``scalar_window_adv_mode_e``
     - out
     - 1, ``adv_mode_e``
     - ``adv`` issuing; data is ``vector_lsu_rdata_e``
   * - ``scalar_dmem_req_valid``, ``scalar_dmem_req``
     - out
     - 1, ``mem_req_t``
     - data-memory request, registered, held until ``dmem_scalar_req_ready``
   * - ``dmem_scalar_req_ready``
     - in
     - 1
     -
   * - ``dmem_scalar_rsp_valid``, ``dmem_scalar_rsp``
     - in
     - 1, ``mem_rsp_t``
     - one response per request (stores too), held in the port until the fixed latency ends
   * - ``scalar_trace_*``
     - out
     -
     - trace, see below

``fbd_vector``
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``scalar_core_stall``
     - in
     - 1
     - freeze
   * - ``scalar_vector_issue_e``, ``scalar_vector_instr_e``, ``scalar_vector_bcast_e``
     - in
     -
     - as above
   * - ``scalar_vector_lsu_raddr_e``, ``vector_lsu_rdata_e``
     - in, out
     - 5, vector
     - load-store read port, combinational
   * - ``scalar_vector_lsu_write``, ``scalar_vector_lsu_waddr``, ``scalar_vector_lsu_wdata``
     - in
     -
     - port L
   * - ``pixel_vector_write``, ``pixel_vector_waddr``, ``pixel_vector_wdata``
     - in
     -
     - port P
   * - ``pixel_vector_raddr_a``, ``pixel_vector_raddr_b``, ``vector_pixel_rdata_a``, ``vector_pixel_rdata_b``
     - in, out
     -
     - pixel-slot read ports, combinational
   * - ``window_vector_cells``
     - in
     - ``WIN_ROWS * WIN_COLS * 16``
     - presented window, cell ``j`` of row ``r`` at bits ``[16 (r WIN_COLS + j) +: 16]``
   * - ``host_vector_coef``
     - in
     - ``COEF_SETS`` x ``coef_set_t``
     - coefficient sets, set ``s`` at ``[s * $bits(coef_set_t) +: $bits(coef_set_t)]``
   * - ``vector_trace_write``, ``vector_trace_waddr``, ``vector_trace_wdata``
     - out
     - 1, 5, vector
     - port V writes

``fbd_window``
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``scalar_core_stall``
     - in
     - 1
     - freeze
   * - ``scalar_window_adv_e``, ``scalar_window_adv_mode_e``, ``vector_lsu_rdata_e``
     - in
     -
     - advance, mode and incoming word
   * - ``host_window_line_width``
     - in
     - 14
     - ``LINE_WIDTH``
   * - ``window_scalar_adv_ready``
     - out
     - 1
     -
   * - ``window_vector_cells``
     - out
     - as above
     -

``fbd_stream_in``
~~~~~~~~~~~~~~~~~

Signals ``s_axis_*`` as at the top, ``host_stream_in_components`` (3), ``host_stream_in_line_width`` (14),
``host_stream_in_wfl_threshold`` (7), ``scalar_stream_in_pop_e``, ``scalar_stream_in_wff_wait``, and out
``stream_in_scalar_pop_ready``, ``stream_in_scalar_pop_data``, ``stream_in_scalar_pop_frame_start`` (the popped
group holds the start-of-frame beat, for the pixel slot), ``stream_in_scalar_wfl_ready``,
``stream_in_scalar_wff_ready``, ``stream_in_host_line_short``, ``stream_in_host_line_long`` (one-cycle pulses)
and ``stream_in_host_fifo_count`` (7). ``pop_ready`` never depends on ``pop_e`` in the same cycle.

The input unit keeps a ring of three group entries (one assembling, two complete) holding raw beats, and reorders
the components at the pop port. The error pulses come in the cycle after the offending beat's handshake, and a
group can be popped three cycles after its last beat's handshake. ``s_axis_tready`` is registered and rises one
cycle after the reset is released. The group ring is 6 Kbit of flops at 32 lanes rather than a macro behind the
RAM wrapper, because a pop reads a whole component vector spread over every beat of a group in one cycle.
The line width sampled at a line's first beat is kept beside that beat's FIFO entry, and the unpacker takes it
from the FIFO head when it starts the line, so the framing at the input and the grouping agree for every line
held.

``fbd_stream_out``
~~~~~~~~~~~~~~~~~~

Signals ``m_axis_*`` as at the top, ``core_rst_n`` for the FIFO besides ``rst_n`` for the output register,
``scalar_stream_out_push_e``, ``scalar_stream_out_flags_e``, ``vector_lsu_rdata_e``, ``host_stream_out_width``
(16), and out ``stream_out_scalar_push_ready`` and ``stream_out_host_fifo_count`` (5). The FIFO holds 16 beats,
and a push writes all of its beats in one cycle.

``fbd_pixel``
~~~~~~~~~~~~~

The pixel slot's ports are listed in :doc:`pixel`, section Implementation. ``fbd_scalar`` drives
``scalar_pixel_issue_e`` and ``scalar_pixel_instr_e`` for a legal, non-faulting, issuing pixel instruction,
``scalar_pixel_pop_frame_start_e`` for an issuing pop whose group holds the start-of-frame beat, and raises
``ILLEGAL`` for a pixel instruction while ``pixel_scalar_busy`` is high. The write scoreboard keeps a schedule for
port P, where results land 5 cycles after issue for ``gamma``, 2 for ``down`` and ``up`` and 1 for pack and
unpack. A pixel instruction conflicts with its own bundle's vector-slot write only where that write happens, so a
faulting vector instruction does not block it. ``fbd_host`` merges host and core writes of ``GAMMA_CTRL`` (a host
write with ``wstrb[0]`` low sends no arm write) and holds a shadow write until ``pixel_host_gamma_ready``.

``fbd_host``
~~~~~~~~~~~~

Signals ``s_axil_*`` and ``irq`` are as at the top. ``fbd_host`` uses ``system_rst_n`` and holds the AXI4-Lite
slave (``fbd_axil_slave``), the control registers (``fbd_host_regs``, with the control and status registers in
``fbd_host_ctrl_regs`` and the DMA channel registers in ``fbd_host_dma_regs``), the instruction memory window
(``fbd_host_imem``) and the data-memory window (``fbd_host_dmem``). A register write is captured in one cycle and
written in the next, and every shadow write, from the host or the DMA engine, passes through one register in
``fbd_host`` before the gamma tables.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``core_rst_n``
     - in
     - 1
     - core reset, for ``STATUS.CORE_RESET`` and the run and instruction memory checks
   * - ``host_core_reset``, ``host_dma_reset``
     - out
     - 1, 1
     - ``CTRL.CORE_RESET`` and ``CTRL.DMA_RESET``
   * - ``host_scalar_run``, ``host_scalar_halt``
     - out
     - 1, 1
     - one-cycle commands in the cycle ``bvalid`` rises, run only while ``scalar_host_halted`` is set,
       ``core_rst_n`` is high and no DMA transfer into instruction memory is busy
   * - ``host_scalar_start_pc``, ``host_scalar_mod_base``, ``host_scalar_mod_size``
     - out
     - ``PC_BITS``, 32, 32
     - ``START_PC``, ``MOD_BASE`` and ``MOD_SIZE``
   * - ``scalar_host_csr_raddr``, ``host_scalar_csr_rdata``
     - in, out
     - 12, 32
     - ``csrr`` read, data in the same cycle
   * - ``scalar_host_csr_write``, ``scalar_host_csr_waddr``, ``scalar_host_csr_wdata``
     - in
     - 1, 12, 32
     - ``csrw`` write
   * - ``scalar_host_running``, ``scalar_host_halted``, ``scalar_host_waiting``, ``scalar_host_pc``
     - in
     - 1, 1, 1, ``PC_BITS``
     - ``STATUS`` bits and ``PC``
   * - ``scalar_host_error``, ``scalar_host_cause``, ``scalar_host_error_pc``
     - in
     - 1, ``cause_e``, ``PC_BITS``
     - program error, recorded in ``CAUSE`` and ``ERROR_PC``
   * - ``scalar_host_halt_event``, ``scalar_host_line_start``, ``scalar_host_line_stop``
     - in
     - 1, 1, 1
     - events for ``IRQ_STATUS`` and ``LINE_CYCLES``
   * - ``host_vector_coef``
     - out
     - ``COEF_SETS`` ``coef_set_t``
     - coefficient sets
   * - ``host_window_line_width``, ``host_stream_in_components``, ``host_stream_in_line_width``,
       ``host_stream_in_wfl_threshold``, ``host_stream_out_width``
     - out
     - 14, 3, 14, 7, 16
     - ``LINE_WIDTH``, ``IN_FORMAT``, ``LINE_WIDTH``, ``WFL_THRESHOLD`` and ``OUT_WIDTH``
   * - ``stream_in_host_line_short``, ``stream_in_host_line_long``, ``stream_in_host_fifo_count``,
       ``stream_out_host_fifo_count``
     - in
     - 1, 1, 7, 5
     - line length errors and ``STREAM_STATUS``
   * - ``host_fetch_imem_valid``, ``host_fetch_imem_write``, ``host_fetch_imem_address``,
       ``host_fetch_imem_wdata``
     - out
     - 1, 1, ``PC_BITS``, ``BUNDLE_BITS``
     - one instruction memory access per cycle from flops, of the host or the DMA engine
   * - ``fetch_host_imem_rvalid``, ``fetch_host_imem_rdata``
     - in
     - 1, ``BUNDLE_BITS``
     - read data, one cycle after the read
   * - ``host_pixel_gamma_write``, ``host_pixel_gamma_address``, ``host_pixel_gamma_wdata``
     - out
     - 1, 10, 32
     - shadow write register, held until ``pixel_host_gamma_ready``
   * - ``host_pixel_gamma_zero_wdata``
     - out
     - 16
     - zero value register, loaded with the host's zero-value writes only
   * - ``pixel_host_gamma_ready``
     - in
     - 1
     - the shadow write is taken in this cycle
   * - ``host_pixel_gamma_arm_write``, ``host_pixel_gamma_arm``, ``pixel_host_gamma_armed``,
       ``pixel_host_gamma_bank``, ``pixel_host_gamma_swap``, ``host_pixel_chroma_down``,
       ``host_pixel_chroma_up``, ``host_pixel_line_width``
     - out, in
     - as in :doc:`pixel`
     - ``GAMMA_CTRL``, ``GAMMA_STATUS`` and the chroma registers
   * - ``host_dmem_req_valid``, ``host_dmem_req``, ``dmem_host_req_ready``, ``dmem_host_rsp_valid``,
       ``dmem_host_rsp``
     - out, in
     - 1, ``mem_req_t``, 1, 1, ``mem_rsp_t``
     - data-memory window and atomic aliases, one word request at a time
   * - ``host_dma_start``, ``host_dma_command``
     - out
     - 1, ``dma_command_t``
     - start pulse in the cycle ``bvalid`` of the ``DMA_CTRL`` write rises, with the channel registers
   * - ``host_dma_core_halted``
     - out
     - 1
     - ``STATUS.HALTED`` with the core out of its soft reset and no run pulse
   * - ``dma_host_busy``, ``dma_host_draining``
     - in
     - 1, 1
     - ``DMA_STATUS.BUSY`` and ``STATUS[3]``
   * - ``dma_host_finish``, ``dma_host_result``
     - in
     - 1, ``dma_result_t``
     - end of a transfer, captured into ``DMA_STATUS`` and ``DMA_ERROR_ADDR``
   * - ``dma_host_imem_write``, ``dma_host_imem_address``, ``dma_host_imem_wdata``, ``host_dma_imem_ready``
     - in, out
     - 1, ``PC_BITS``, ``BUNDLE_BITS``, 1
     - DMA bundle write, taken in a cycle with both high and refused for at most one cycle
   * - ``dma_host_gamma_write``, ``dma_host_gamma_address``, ``dma_host_gamma_wdata``, ``host_dma_gamma_ready``
     - in, out
     - 1, 9, 32, 1
     - DMA shadow write, taken into the shadow write register in a cycle with both high

``fbd_dma``
~~~~~~~~~~~

The DMA engine is described in :doc:`dma`. It uses ``system_rst_n``, and signals ``m_axi_*`` are as at the
top. Every output toward the host and the data memory is held unchanged while its valid is high and its ready
low.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``host_dma_start``
     - in
     - 1
     - one-cycle pulse of a ``DMA_CTRL`` write with ``START`` set
   * - ``host_dma_command``
     - in
     - ``dma_command_t``
     - ``DMA_SRC``, ``DMA_DST``, ``DMA_LENGTH`` and ``DIRECTION``, valid with ``host_dma_start``
   * - ``host_dma_reset``
     - in
     - 1
     - ``CTRL.DMA_RESET``
   * - ``host_dma_core_halted``
     - in
     - 1
     - ``STATUS.HALTED`` with the core out of its soft reset and no run pulse
   * - ``dma_host_busy``
     - out
     - 1
     - ``DMA_STATUS.BUSY``, from the cycle after an accepted start to the cycle after the finish pulse or the
       end of the drain
   * - ``dma_host_draining``
     - out
     - 1
     - a soft reset drain runs, shown in ``STATUS[3]``
   * - ``dma_host_finish``, ``dma_host_result``
     - out
     - 1, ``dma_result_t``
     - one-cycle pulse at the end of a transfer, never after a drain, with the outcome (kind ``NONE`` means done)
   * - ``dma_host_imem_write``, ``dma_host_imem_address``, ``dma_host_imem_wdata``
     - out
     - 1, ``PC_BITS``, ``BUNDLE_BITS``
     - instruction memory write of one bundle
   * - ``host_dma_imem_ready``
     - in
     - 1
     - the write is taken in this cycle
   * - ``dma_host_gamma_write``, ``dma_host_gamma_address``, ``dma_host_gamma_wdata``
     - out
     - 1, 9, 32
     - shadow bank write, address ``{table, segment}`` as in the pixel slot's host port
   * - ``host_dma_gamma_ready``
     - in
     - 1
     - the write is taken in this cycle
   * - ``dma_dmem_req_valid``, ``dma_dmem_req``
     - out
     - 1, ``mem_req_t``
     - ``MEM_BEAT`` read or write request to the arbiter's DMA port
   * - ``dmem_dma_req_ready``
     - in
     - 1
     - the arbiter holds no DMA request and the DMA engine is not in its soft reset
   * - ``dmem_dma_rsp_valid``, ``dmem_dma_rsp``
     - in
     - 1, ``mem_rsp_t``
     - response, read data in ``rdata[127:0]``

Clock gating
------------

Every datapath register group that shares one enable is clocked through its own ``fbd_clock_gate``, whose enable
is the group's flop enable. The flops keep that enable in their own logic as well, so a gate only stops the clock
and never changes a value. Valid bits, sequencer state, counters and groups of a few bits stay on ``clk``. While the
core waits in ``wfl`` or ``wff``, or is halted, no slot issues, so every gate of the three slots, the vector
register file and the window is closed. The input ring and the data-memory ports are clocked only for the beats and
requests that arrive. The ``test_enable`` pin of every gate is driven by the top-level input ``test_mode``, which
every module on the way passes down. The block has no scan. Gate instances are named ``u_clock_gate_<group>``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Gated group
     - Gates at the default size
     - Enable
   * - ``fbd_vector``
     - operand registers (outer pair, ``va``, ``vb``, ``vc``)
     - 4
     - operand load of that term in the issuing bundle
   * - ``fbd_vector``
     - stage 1 coefficient and control, ALU control
     - 2
     - a dot product or vector ALU instruction issues
   * - ``fbd_vector``
     - products (stage 2), reduction (stage 3), rounding (stage 4)
     - 3
     - the stage loads
   * - ``fbd_vector``
     - accumulators, one gate each
     - 4
     - the accumulator is written
   * - ``fbd_vrf``
     - vector registers, one gate each
     - 32
     - any write port names the register
   * - ``fbd_window``
     - hold entries, incoming row register, window row cells
     - 2 + 1 + ``WIN_ROWS``
     - hold capture of that entry, an accepted advance that writes a new row, a window shift
   * - ``fbd_scalar_regfile``
     - scalar registers, one gate each
     - 16
     - either write port selects the register
   * - ``fbd_gamma``
     - issue registers, hold points and rows, product, result
     - 11
     - a ``gamma`` issues, the read or capture of that hold entry and half, the multiply stage, the add stage
   * - ``fbd_chroma_down``
     - filter state and coefficients, product and sum
     - 2
     - a ``down`` issues, the multiply stage advances
   * - ``fbd_chroma_up``
     - filter state per component, issue registers, product and sum
     - 4
     - an ``up`` of that component issues, an ``up`` issues, the multiply stage advances
   * - ``fbd_pixel``
     - pack result
     - 1
     - a pack issues
   * - ``fbd_unpacker``
     - input group ring, one gate per beat slot
     - 48
     - the beat is captured into that slot
   * - ``fbd_dmem_port`` (three ports)
     - request, data and old word of each port
     - 9
     - the request is taken, the data is loaded or the atomic's modify step runs

The bound checkers assert for every group that it does not change while its enable is low and that it takes its
next value when the enable is high. A gate whose enable were stuck high, or open on extra cycles, would not change
any value, so only a power measurement can see it.

Trace
-----

``fbd_top`` carries the following nets for the testbench, which reads them through a bound module. They are
driven from ``fbd_scalar`` and ``fbd_vector`` and are removed by synthesis because nothing uses them.

.. list-table::
   :header-rows: 1

   * - Net
     - Width
     - Meaning
   * - ``trace_issue``
     - 1
     - a bundle issues in this cycle
   * - ``trace_pc``
     - ``PC_BITS``
     - its address
   * - ``trace_stall``
     - ``stall_e``
     - why no bundle issues in this cycle (``STALL_IDLE`` when E is empty or the core is halted)
   * - ``trace_srf_write_a``, ``trace_srf_index_a``, ``trace_srf_data_a``
     - 1, 4, 32
     - scalar port A write at the end of this cycle
   * - ``trace_srf_write_b``, ``trace_srf_index_b``, ``trace_srf_data_b``
     - 1, 4, 32
     - scalar port B write
   * - ``trace_vrf_write_l``, ``trace_vrf_index_l``, ``trace_vrf_data_l``
     - 1, 5, vector
     - vector port L write
   * - ``trace_vrf_write_v``, ``trace_vrf_index_v``, ``trace_vrf_data_v``
     - 1, 5, vector
     - vector port V write
   * - ``trace_vrf_write_p``, ``trace_vrf_index_p``, ``trace_vrf_data_p``
     - 1, 5, vector
     - vector port P write
   * - ``trace_error``, ``trace_cause``
     - 1, ``cause_e``
     - a program error is raised in this cycle
