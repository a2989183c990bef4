Temporal denoiser interface
===========================

The temporal denoiser has one clock and five interfaces: AXI4-Stream in and out, an AXI4 master for system
memory, an AXI4-Lite slave for the host, and an interrupt. Every signal is synchronous to the rising edge of
``clk``. The processing behind these ports is specified in :doc:`tnr`.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, 360 MHz target
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released through the reset synchronizer
   * - ``test_mode``
     - in
     - 1
     - opens every clock gate, held low in functional mode
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - input stream handshake
   * - ``s_axis_tdata``
     - in
     - 128
     - four pixels in eight 16-bit containers
   * - ``s_axis_tlast``, ``s_axis_tuser``
     - in
     - 1
     - last beat of a line, first beat of a frame
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - output stream handshake
   * - ``m_axis_tdata``
     - out
     - 128
     - four pixels in eight 16-bit containers
   * - ``m_axis_tlast``, ``m_axis_tuser``
     - out
     - 1
     - last beat of a line, first beat of a frame
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write channels: ``awid`` (4), ``awaddr`` (32), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2),
       ``wdata`` (128), ``wstrb`` (16), ``wlast``, ``bid`` (4), ``bresp`` (2) and the handshakes
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - 
     - AXI4 read channels: ``arid`` (4), ``araddr`` (32), ``arlen`` (8), ``arsize`` (3), ``arburst`` (2),
       ``rid`` (4), ``rdata`` (128), ``rresp`` (2), ``rlast`` and the handshakes
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave: 20-bit addresses, 32-bit data, ``wstrb``, ``awprot`` and ``arprot`` ignored
   * - ``irq``
     - out
     - 1
     - level interrupt, high while a status bit enabled in ``IRQ_ENABLE`` is set

The AXI4-Lite slave follows the core's rules. It takes one read and one write at a time, answers an unmapped
address or a write to a read-only register with ``SLVERR``, and honours ``wstrb`` by merging the written bytes
into the register before the range check. A read and a write that arrive together are served write first, and the
read then starts one cycle later than the table gives.

.. list-table:: Host access timing, counted from the cycle of the last address or data handshake
   :header-rows: 1

   * - Access
     - Takes effect
     - Response rises after
   * - register read
     - in the cycle before ``rvalid`` rises
     - 2 cycles
   * - register write
     - in the cycle before ``bvalid`` rises
     - 2 cycles

A write or an event that takes effect in cycle ``e`` is seen from cycle ``e + 1``.

Registers
---------

Byte addresses. A write is refused with ``SLVERR`` and changes nothing when its merged value sets a bit outside the
register's fields or puts a field out of its range. ``STATUS`` takes any value.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``CTRL``
     - read-write
     - 0
     - bit 0 ``ENABLE``, bit 1 ``SOFT_RESET``
   * - 0x004
     - ``STATUS``
     - read, write 1 to clear bits 6:0
     - 0
     - bit 0 ``FRAME_DONE``, 1 ``LATE_LINE``, 2 ``LINE_ERROR``, 3 ``FRAME_ERROR``, 4 ``READ_ERROR``,
       5 ``WRITE_ERROR``, 6 ``CONFIG_ERROR`` (sticky), 8 ``BUSY``, 9 ``RESET_ACTIVE``, 10 ``REFERENCE_VALID``
       (read-only)
   * - 0x008
     - ``IRQ_ENABLE``
     - read-write
     - 0
     - bits 6:0, one per sticky status bit
   * - 0x00c
     - ``FRAME_COUNT``
     - read-only
     - 0
     - output frames whose last beat was accepted, wrapping
   * - 0x010
     - ``READ_ERROR_ADDRESS``
     - read-only
     - 0
     - burst address of the read error that set ``STATUS.READ_ERROR``
   * - 0x014
     - ``WRITE_ERROR_ADDRESS``
     - read-only
     - 0
     - burst address of the write error that set ``STATUS.WRITE_ERROR``
   * - 0x018
     - ``PARAMS``
     - read-only
     - build
     - bits 15:0 ``MAX_LINE``, 23:16 ``RANGE_Y``, 31:24 ``RANGE_X``
   * - 0x020
     - ``WIDTH``
     - read-write
     - 64
     - bits 13:0, a multiple of 8 from 64 to ``MAX_LINE``
   * - 0x024
     - ``HEIGHT``
     - read-write
     - 16
     - bits 13:0, a multiple of 4 from 16 to 8,192
   * - 0x028
     - ``OUTPUT_DELAY``
     - read-write
     - 0
     - bits 23:0, cycles from an input line's arrival to its output line
   * - 0x02c
     - ``PENALTY``
     - read-write
     - 0
     - bits 7:0 zero, 15:8 temporal, 23:16 spatial, 31:24 update, added to the SAD
   * - 0x030
     - ``BLEND_SHIFT``
     - read-write
     - 0
     - bits 3:0 ``SAD_SHIFT``, 11:8 ``ACTIVITY_SHIFT``
   * - 0x040, 0x044
     - ``REF_BASE0``, ``REF_BASE1``
     - read-write
     - 0
     - reference buffer byte addresses, bits 7:0 zero
   * - 0x048
     - ``REF_PITCH``
     - read-write
     - 0
     - bytes from one reference line to the next, bits 7:0 zero
   * - 0x050, 0x054
     - ``MV_BASE0``, ``MV_BASE1``
     - read-write
     - 0
     - motion field buffer byte addresses, bits 7:0 zero
   * - 0x058
     - ``MV_PITCH``
     - read-write
     - 0
     - bytes from one motion field row to the next, bits 7:0 zero
   * - 0x100 to 0x17c
     - ``LUMA_WEIGHT[0..31]``
     - read-write
     - 0
     - bits 6:0, 0 to 64
   * - 0x180 to 0x1fc
     - ``CHROMA_WEIGHT[0..31]``
     - read-write
     - 0
     - bits 6:0, 0 to 64
   * - 0x200 to 0x27c
     - ``SAD_FACTOR[0..31]``
     - read-write
     - 64
     - bits 6:0, 0 to 64

``STATUS.BUSY`` is 1 while any frame is in flight in any unit or any memory transfer is outstanding. Each sticky
bit of ``STATUS`` is set by an event that takes effect in the cycle below, so it reads 1 from the next cycle. An
event that takes effect in the same cycle as a write that clears its bit leaves the bit set. For example
``FRAME_DONE`` survives a clearing write whose ``bvalid`` rises up to 2 cycles after the handshake of the frame's
last output beat, and is cleared by one whose ``bvalid`` rises 3 or more cycles after it.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event takes effect in
   * - ``FRAME_DONE``
     - the cycle after the handshake of the last beat of an output frame
   * - ``LATE_LINE``
     - a cycle from the one in which the late line's first beat is due up to the one in which that beat is first
       offered
   * - ``LINE_ERROR``
     - the cycle after the handshake of the ``s_axis`` beat that ends a line short or is the last beat of a long
       line, or after the first cycle in which a beat with ``tuser`` is offered while a line of an incomplete
       frame is in progress
   * - ``FRAME_ERROR``
     - the cycle after the first cycle in which a beat with ``tuser`` is offered before the frame in progress has
       ``HEIGHT`` lines, or after the handshake of a beat dropped between frames
   * - ``READ_ERROR``
     - the cycle after the handshake of a read data beat with ``SLVERR`` or ``DECERR``
   * - ``WRITE_ERROR``
     - the cycle after the handshake of a write response with ``SLVERR`` or ``DECERR``
   * - ``CONFIG_ERROR``
     - the fifth cycle after the handshake of the frame's ``tuser`` beat

The register header for software is ``include/fbd_tnr_regs.h``.
