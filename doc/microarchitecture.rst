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

Resets
------

``fbd_top`` passes ``rst_n`` through ``fbd_reset_sync`` to get ``system_rst_n``. The core reset
``core_rst_n`` is the output of a second synchronizer whose input is ``system_rst_n`` and not
``CTRL.CORE_RESET``, held low after ``CTRL.CORE_RESET`` clears until a registered copy of ``dmem_host_core_idle`` is high, so that
only flops drive the synchronizer's asynchronous input. ``fbd_dmem`` is reset by ``system_rst_n`` and learns of the core and DMA soft resets
through ``host_dmem_core_reset`` and ``host_dmem_dma_reset``. ``fbd_fetch``, ``fbd_scalar``, ``fbd_vector``, ``fbd_window``, ``fbd_stream_in`` and the
FIFO of ``fbd_stream_out`` use ``core_rst_n``. ``fbd_host`` and the output register of ``fbd_stream_out`` use
``system_rst_n``.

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
back-to-back accumulation runs at one per cycle.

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
     - ``csrw`` issuing in E, applied at the end of the cycle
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

Signals ``s_axil_*`` and ``irq`` as at the top. Out: ``host_core_reset`` (``CTRL.CORE_RESET``),
``host_scalar_run``, ``host_scalar_halt``, ``host_scalar_start_pc``, ``host_scalar_mod_base``,
``host_scalar_mod_size``, ``host_scalar_csr_rdata``, ``host_vector_coef``, ``host_window_line_width``,
``host_stream_in_components``, ``host_stream_in_line_width``, ``host_stream_in_wfl_threshold``,
``host_stream_out_width``, and the instruction memory access ``host_fetch_imem_*``. In: ``core_rst_n`` (to
report the reset in progress), the ``scalar_host_*`` status and CSR signals, ``stream_in_host_*``,
``stream_out_host_fifo_count`` and ``fetch_host_imem_*``. Toward the data memory: out ``host_dma_reset``
(``CTRL.DMA_RESET``), ``host_dmem_req_valid`` and ``host_dmem_req``, in ``dmem_host_req_ready``,
``dmem_host_rsp_valid`` and ``dmem_host_rsp``. The data-memory window logic sits in ``fbd_host_dmem``. ``host_scalar_run`` is only pulsed while
``scalar_host_halted`` is set and ``core_rst_n`` is high.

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
