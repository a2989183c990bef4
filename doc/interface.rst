Interface
=========

The block has one clock and five interfaces: AXI4-Stream in and out, an AXI4 master for system memory, an
AXI4-Lite slave for the host, and an interrupt. Every signal is synchronous to the rising edge of ``clk``.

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
     - opens every clock gate, held low in functional mode (see `Test mode`_)
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - input stream handshake
   * - ``s_axis_tdata``
     - in
     - 128
     - eight 16-bit containers
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a line
   * - ``s_axis_tuser``
     - in
     - 1
     - first beat of a frame
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - output stream handshake
   * - ``m_axis_tdata``
     - out
     - 128
     - eight 16-bit containers
   * - ``m_axis_tlast``, ``m_axis_tuser``
     - out
     - 1
     - last beat of a line, first beat of a frame
   * - ``m_axi_aw*``
     - out
     - ``awid`` 4, ``awaddr`` 32, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awvalid``; ``awready`` in
     - write address channel
   * - ``m_axi_w*``
     - out
     - ``wdata`` 128, ``wstrb`` 16, ``wlast``, ``wvalid``; ``wready`` in
     - write data channel
   * - ``m_axi_b*``
     - in
     - ``bid`` 4, ``bresp`` 2, ``bvalid``; ``bready`` out
     - write response channel
   * - ``m_axi_ar*``
     - out
     - ``arid`` 4, ``araddr`` 32, ``arlen`` 8, ``arsize`` 3, ``arburst`` 2, ``arvalid``; ``arready`` in
     - read address channel
   * - ``m_axi_r*``
     - in
     - ``rid`` 4, ``rdata`` 128, ``rresp`` 2, ``rlast``, ``rvalid``; ``rready`` out
     - read data channel
   * - ``s_axil_aw*``
     - in
     - ``awaddr`` 20, ``awprot`` 3, ``awvalid``; ``awready`` out
     - host write address
   * - ``s_axil_w*``
     - in
     - ``wdata`` 32, ``wstrb`` 4, ``wvalid``; ``wready`` out
     - host write data
   * - ``s_axil_b*``
     - out
     - ``bresp`` 2, ``bvalid``; ``bready`` in
     - host write response
   * - ``s_axil_ar*``
     - in
     - ``araddr`` 20, ``arprot`` 3, ``arvalid``; ``arready`` out
     - host read address
   * - ``s_axil_r*``
     - out
     - ``rdata`` 32, ``rresp`` 2, ``rvalid``; ``rready`` in
     - host read data
   * - ``irq``
     - out
     - 1
     - OR of the enabled bits of ``IRQ_STATUS``, registered

The AXI4 master belongs to the DMA engine, whose bursts, responses and resets are described in :doc:`dma`.
Every burst uses ID 0, ``INCR`` and 16-byte beats, and no burst crosses a 4 KB boundary.

Streams
-------

Both streams follow AXI4-Stream: ``tvalid`` never falls and ``tdata``, ``tlast`` and ``tuser`` never change
while a beat is offered and not accepted. ``s_axis_tready`` is low while the core is in reset (``rst_n`` or the
core soft reset) and while the 64-beat input FIFO is full. The output register that drives ``m_axis`` is reset
by ``rst_n`` only. A core soft reset empties the output FIFO behind it but never withdraws a beat already
offered on ``m_axis``, which is held until accepted. The beat formats are in the reference manual, section
Stream access.

A group of input pixels can be popped three cycles after the handshake of the beat that completes it, which is
its last beat or the ``tuser[0]`` beat that ends its line early. The zero groups that complete a short line
follow one per cycle, the k-th of them 3 + k cycles after the handshake of the ``tlast`` or ``tuser[0]`` beat
that ended the line. Both times hold while the input unit has taken every earlier beat and holds fewer than three
groups (two waiting for pops and one being assembled), and are later otherwise.

Host slave
----------

The slave takes one write (address and data, in either order or together) and one read at a time, and answers
each with ``OKAY`` or ``SLVERR``. ``wstrb`` is honoured on registers, and a register write with ``wstrb`` not all
ones writes only the enabled bytes. A read and a write may be outstanding together, and the order in which they
take effect is free. An access issued after the response of an earlier one has been received always takes effect
after it. An access to an unmapped address returns ``SLVERR`` and has no effect, as does a write to a
read-only register. Address bits [1:0] are ignored.

An access starts in the cycle after the slave holds its address (and, for a write, its data), or later if the
other access still occupies the slave. A register write is captured in its first cycle and written in its second,
so that the registers see only flops on their write path, and a run or halt command reaches the core in the cycle
``bvalid`` rises. A write to the gamma window or to ``GAMMA_ZERO`` passes through the shadow write register, which it
shares with the DMA engine, before the gamma tables take it.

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
     - 3 cycles
   * - gamma window or ``GAMMA_ZERO`` write
     - taken by the gamma tables in the cycle before ``bvalid`` rises
     - 3 cycles, plus any wait of the tables and at most one DMA shadow write
   * - instruction memory write of word 0, 1 or 2
     - staged in the cycle before ``bvalid`` rises
     - 2 cycles
   * - instruction memory write of word 3
     - the memory is written in the cycle ``bvalid`` rises
     - 2 cycles, plus at most one DMA write
   * - instruction memory read
     - the memory is read two cycles before ``rvalid`` rises
     - 4 cycles, plus at most one DMA write
   * - gamma window read
     - none (returns 0)
     - 2 cycles

A write or an event that takes effect in cycle ``e`` is seen from cycle ``e + 1``.

.. list-table:: Address map
   :header-rows: 1

   * - Byte address
     - Size
     - Contents
   * - 0x00000 to 0x00fff
     - 4 KB
     - control registers
   * - 0x10000 to 0x17fff
     - 32 KB
     - instruction memory, while the core is halted
   * - 0x20000 to 0x3ffff
     - 128 KB
     - data memory, 32-bit words
   * - 0x40000 to 0x40fff
     - 4 KB
     - test-and-set alias of the synchronisation window, read only
   * - 0x41000 to 0x41fff
     - 4 KB
     - fetch-and-add alias of the synchronisation window, read only
   * - 0x50000 to 0x507ff
     - 2 KB
     - gamma shadow bank, write-only (reads return 0), see :doc:`pixel`

Data memory windows
~~~~~~~~~~~~~~~~~~~

Byte ``a`` of the data memory is at host address ``0x20000 + a``, and the host reaches it one 32-bit word at a
time. A write must have ``wstrb`` all ones, because the memory has no byte mask, and otherwise answers ``SLVERR``
with no effect. A read of word ``w`` of the synchronisation window through the test-and-set alias
(``0x40000 + 4w``) performs test-and-set on it and returns the old word, and a read through the fetch-and-add
alias (``0x41000 + 4w``) adds ``HOST_FAA_ADDEND`` and returns the old word. A write to either alias answers
``SLVERR`` with no effect. A data-memory access takes effect in its grant cycle, and its response rises ``L``
cycles later than that of a register read, where ``L`` is its arbiter latency in :doc:`dmem` (3 for a write, 4
for a read and 6 for an atomic when nothing competes, and at most the derived bound). Access is allowed while the
core runs and while it is in its soft reset. The order of host and core accesses to one word is given in :doc:`dmem`.

Instruction memory window
~~~~~~~~~~~~~~~~~~~~~~~~~

Bundle ``n`` occupies bytes ``16n`` to ``16n + 15``, word 0 holding bundle bits [31:0]. Writes to words 0, 1 and
2 are staged in one set of registers shared by every bundle, and a write to word 3 of any bundle writes that
bundle from the three staged words and its own data, so software writes words 0 to 3 in order. ``wstrb`` is
ignored in this window and every write writes its whole word. A read returns the word from the memory. Any access while the
core is not halted, or during a core soft reset, returns ``SLVERR``, has no effect, and sets
``ERROR_STATUS.IMEM_ACCESS``. The check is made in the cycle the access is staged or sent to the port.

The DMA engine writes the instruction memory through the same port. When a host access and a DMA write both wait
for the port they take turns, so each waits at most one access of the other. The host's words 0 to 2 are staged
without the port and never wait.

Shadow write timing
~~~~~~~~~~~~~~~~~~~

The host and the DMA engine reach the gamma shadow bank through one shadow write register, and the tables take
a write from it in the cycle after it enters, or later while they wait for a ``gamma`` read after a swap (see
:doc:`pixel`, section Banks and the swap). A write of the gamma window or of ``GAMMA_ZERO`` whose last address
or data handshake is in cycle ``h`` enters the register in cycle ``h + 1`` and is taken by the tables in cycle
``h + 2``, the cycle before ``bvalid`` rises, when it meets no DMA write and no wait.

A DMA transfer in direction 2 sends each beat as four shadow writes, bits [31:0] first. Word ``k`` (0 to 3) of a
beat whose R handshake on the AXI4 master is in cycle ``r`` is taken by the tables in the first cycle ``T`` that
is no earlier than ``r + 5 + k``, later than the cycle in which the previous word of the transfer was taken, and
one in which the tables neither wait for a ``gamma`` read nor take a host write. It enters the register in cycle
``T - 1``. With no host shadow write and no wait, a beat that arrives after the previous beat's words have all
been taken has its words taken in cycles ``r + 5`` to ``r + 8``, and the words of beats that arrive faster are
taken in consecutive cycles.

A write taken by the tables in the issue cycle of a ``pop`` that swaps the banks, or earlier, lands in the bank
that becomes active. A write taken in any later cycle lands in the new shadow.

Control registers
-----------------

Offsets are byte offsets in the control page. Unlisted offsets below 0x1000 are unmapped. ``RW`` registers read
back what was written. Bits outside the listed fields read as 0 and ignore writes, except in the DMA channel
registers, whose own rule follows the table. ``RO`` registers ignore writes and answer ``SLVERR``, ``W1C`` bits
clear where a one is written, and ``W1S`` bits act once and read as 0. The column Core says whether ``csrw`` may
write the register.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Core
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - no
     - 0xfbd00100
     - block identification and version
   * - 0x004
     - ``PARAMS``
     - RO
     - no
     - build
     - [7:0] ``LANES``, [11:8] ``WIN_ROWS``, [31:16] ``MAX_LINE / 16``
   * - 0x008
     - ``CTRL``
     - RW, W1S
     - no
     - 0
     - [0] ``RUN`` (W1S), [1] ``HALT`` (W1S), [2] ``CORE_RESET`` (RW), [3] ``DMA_RESET`` (RW)
   * - 0x00c
     - ``STATUS``
     - RO
     - no
     - 0x2
     - [0] running, [1] halted, [2] core reset in progress, [3] DMA reset in progress (``CTRL.DMA_RESET`` or
       the drain), [4] waiting in ``wfl`` or ``wff``, [5] ``CAUSE`` is not zero
   * - 0x010
     - ``START_PC``
     - RW
     - no
     - 0
     - [10:0] first bundle of a run
   * - 0x014
     - ``PC``
     - RO
     - no
     - 0
     - [10:0] last bundle that issued, where the faulting bundle of a program error counts as issued
   * - 0x018
     - ``CAUSE``
     - RO
     - no
     - 0
     - [3:0] first program error since the last run command (a run command clears it and ``ERROR_PC``)
   * - 0x01c
     - ``ERROR_PC``
     - RO
     - no
     - 0
     - [10:0] faulting bundle of that error
   * - 0x020
     - ``CYCLE_LO``
     - RO
     - no
     - 0
     - free-running cycle counter, bits [31:0]; a host read latches bits [63:32] for ``CYCLE_HI``
   * - 0x024
     - ``CYCLE_HI``
     - RO
     - no
     - 0
     - bits [63:32] latched by the last host read of ``CYCLE_LO`` (the core reads the live value)
   * - 0x028
     - ``LINE_CYCLES``
     - RO
     - no
     - 0
     - cycle count of the last line, see the reference manual, section Stream access
   * - 0x02c
     - ``IRQ_STATUS``
     - W1C
     - no
     - 0
     - [0] halted, [1] program error, [2] stream error, [3] instruction memory access error, [4] DMA done,
       [5] DMA error, [6] line started, [7] gamma swap done
   * - 0x030
     - ``IRQ_ENABLE``
     - RW
     - no
     - 0
     - one enable per ``IRQ_STATUS`` bit
   * - 0x034
     - ``ERROR_STATUS``
     - W1C
     - no
     - 0
     - [0] short input line, [1] long input line, [2] instruction memory access while running, [3] DMA error
       response
   * - 0x038
     - ``SCRATCH``
     - RW
     - yes
     - 0
     - software use
   * - 0x040
     - ``IN_FORMAT``
     - RW
     - no
     - 1
     - [2:0] components per input pixel, 1 to 4 (0 and 5 to 7 behave as 1)
   * - 0x044
     - ``LINE_WIDTH``
     - RW
     - no
     - ``MAX_LINE``
     - [13:0] pixels per input line, 1 to ``MAX_LINE`` (0 acts as 1, values above ``MAX_LINE`` as ``MAX_LINE``),
       sampled once per line by each unit as given in the reference manual, section Stream access
   * - 0x048
     - ``WFL_THRESHOLD``
     - RW
     - yes
     - 0
     - [6:0] beats for the ``wfl`` release
   * - 0x04c
     - ``OUT_WIDTH``
     - RW
     - yes
     - ``MAX_LINE``
     - [15:0] 16-bit containers per output line
   * - 0x050
     - ``MOD_BASE``
     - RW
     - yes
     - 0
     - [16:0] byte address of the modulo region
   * - 0x054
     - ``MOD_SIZE``
     - RW
     - yes
     - 0
     - [17:0] bytes in the modulo region
   * - 0x058
     - ``STREAM_STATUS``
     - RO
     - no
     - 0
     - [6:0] input FIFO beats, [12:8] output FIFO beats
   * - 0x080
     - ``DMA_SRC``
     - RW
     - no
     - 0
     - [31:0] source byte address
   * - 0x084
     - ``DMA_DST``
     - RW
     - no
     - 0
     - [31:0] destination byte address
   * - 0x088
     - ``DMA_LENGTH``
     - RW
     - no
     - 0
     - [20:0] bytes
   * - 0x08c
     - ``DMA_CTRL``
     - RW, W1S
     - no
     - 0
     - [0] ``START`` (W1S), [2:1] ``DIRECTION``
   * - 0x090
     - ``DMA_STATUS``
     - RO
     - no
     - 0
     - [0] ``BUSY``, [1] ``DONE``, [2] ``ERROR``, [3] ``ERROR_WRITE``, [5:4] ``KIND``
   * - 0x094
     - ``DMA_ERROR_ADDR``
     - RO
     - no
     - 0
     - [31:0] address of the failure
   * - 0x0f0
     - ``HOST_FAA_ADDEND``
     - RW
     - no
     - 0
     - addend of the host's fetch-and-add alias
   * - 0x400 + 32 s
     - ``COEF[s]`` word 0
     - RW
     - yes
     - 0
     - [11:0] ``c0``, [27:16] ``c1``
   * - 0x404 + 32 s
     - ``COEF[s]`` word 1
     - RW
     - yes
     - 0
     - [11:0] ``c2``, [27:16] ``c3``
   * - 0x408 + 32 s
     - ``COEF[s]`` word 2
     - RW
     - yes
     - 0
     - [11:0] ``c4``, [20:16] ``shift``
   * - 0x40c + 32 s
     - ``COEF[s]`` word 3
     - RW
     - yes
     - 0
     - [31:0] ``bias``
   * - 0x410 + 32 s
     - ``COEF[s]`` word 4
     - RW
     - yes
     - 0
     - [15:0] ``sat_lo``, [31:16] ``sat_hi``

The gamma and chroma registers at 0x0c0 to 0x0e4 are listed in :doc:`pixel`. Coefficient set ``s`` runs from 0
to 15. Words 5 to 7 of each set read as 0 and ignore writes, with ``OKAY``.
``LINE_CYCLES`` counts modulo 2\ :sup:`32`, and ``STREAM_STATUS[12:8]`` does not count the beat held in the output
register.

Each bit of ``IRQ_STATUS`` and ``ERROR_STATUS`` is set by an event that takes effect in the cycle below, so it reads
1 from the next cycle.

.. list-table::
   :header-rows: 1

   * - Bits
     - Event takes effect in
   * - ``IRQ_STATUS[0]``
     - the first cycle in which ``STATUS.HALTED`` reads 1 after ``halt``, a program error or a host halt (a core
       soft reset halts the core without this event)
   * - ``IRQ_STATUS[1]``
     - the cycle after the issue cycle of the faulting bundle, or after the cycle in which ``BOUND`` is raised
   * - ``IRQ_STATUS[2]``, ``ERROR_STATUS[0]`` and ``[1]``
     - the cycle after the handshake of the ``s_axis`` beat that ends a line short, or that reaches the width of a
       long line without ``tlast``
   * - ``IRQ_STATUS[3]``, ``ERROR_STATUS[2]``
     - the cycle before the response of the refused access rises
   * - ``IRQ_STATUS[4]`` and ``[5]``, ``ERROR_STATUS[3]``
     - the last cycle in which ``DMA_STATUS.BUSY`` reads 1
   * - ``IRQ_STATUS[6]``
     - the release cycle of a ``wfl`` (its issue cycle)
   * - ``IRQ_STATUS[7]``
     - the cycle after the issue cycle of the ``pop`` that swaps the gamma banks

The DMA channel registers are described with the transfers they start in :doc:`dma`. The channel registers read
back every bit written, including bits [3:0] of the addresses and the length, which the engine ignores. A write
of ``DMA_CTRL`` with ``START`` set is ignored as a whole (``DIRECTION`` keeps its value) while ``BUSY`` is set,
while ``CTRL.DMA_RESET`` is 1 and while a drain runs, and it still answers ``OKAY``. Otherwise the engine receives
the start in the cycle ``bvalid`` rises, with ``DMA_SRC``, ``DMA_DST``, ``DMA_LENGTH`` and the new ``DIRECTION``.
From that cycle ``BUSY`` reads 1 and ``DONE``, ``ERROR``, ``ERROR_WRITE``, ``KIND`` and ``DMA_ERROR_ADDR`` read 0.
``BUSY`` stays 1 up to and including the cycle the engine reports the end, and ``DONE`` or ``ERROR`` with the
other fields are set in the next cycle. ``KIND``, ``ERROR_WRITE`` and ``DMA_ERROR_ADDR`` change only when a
transfer ends with an error. A transfer whose internal range passes the end of its memory, or whose system
range passes 2\ :sup:`32`, is refused by the start checks with ``KIND`` = ``RANGE`` before any traffic. For its
start check the engine sees the core as halted when ``STATUS.HALTED`` is 1, the core is not in its soft reset
and no run command is being sent, which is the condition under which the instruction memory window is open.

Meeting requests
----------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - a host write takes effect in the cycle the core writes the same register
     - the core's value is kept
   * - host writes ``IRQ_STATUS`` or ``ERROR_STATUS`` (W1C) in the cycle a bit is set by an event
     - the bit is set
   * - host writes ``CTRL.RUN`` while the core runs or is in reset
     - ignored
   * - host writes ``CTRL.RUN`` and ``CTRL.HALT`` together
     - halt wins, the core stays halted
   * - host writes ``CTRL.RUN`` with ``CTRL.CORE_RESET`` set
     - the run is ignored
   * - two slots write one vector register in one cycle
     - ``WRITE_CONFLICT``, see the reference manual
   * - ``adv`` inside its minimum interval
     - ``ADV_INTERVAL``, the advance has no effect
   * - ``pop`` with no assembled vector, ``push`` with the output FIFO full
     - the core stalls until the vector or the space is there
   * - host read of ``CYCLE_LO`` and ``CYCLE_HI``
     - ``CYCLE_HI`` is the value latched by the last ``CYCLE_LO`` read
   * - host access to instruction memory while the core is not halted
     - ``SLVERR``, no effect, ``ERROR_STATUS.IMEM_ACCESS`` set
   * - host writes ``CTRL.RUN`` while a DMA transfer into instruction memory is busy
     - ignored, the core stays halted
   * - host writes ``DMA_CTRL.START`` while ``BUSY``, ``CTRL.DMA_RESET`` or the drain
     - the whole write is ignored, ``OKAY``
   * - host and DMA both wait for the instruction memory port
     - they take turns, the host first after a DMA write and the DMA first after a host access
   * - host and DMA both wait for the shadow write register
     - they take turns in the same way

Resets
------

``rst_n`` resets every control register, both FIFOs, the output register, the core and the host interface.
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low while the host interface is in reset and rise
in the third cycle after ``rst_n`` rises (the synchronizer takes two cycles, the ready flop one). The core soft
reset (``CTRL.CORE_RESET`` held at 1) resets the sequencer, the three slots, the window, both stream FIFOs and the
stream units' line state, but not the control registers, the host interface or the output register. While it is
held, ``s_axis_tready`` is low, the core is halted and a run command is ignored. When it is released,
``STATUS.CORE_RESET`` stays 1 and a run command is ignored until the data memory holds no request and no table
entry of the load-store port, so that the first access after the reset meets its bound. The core enters its reset
in the cycle after the one in which ``bvalid`` of the setting write rises. It leaves its reset two cycles after the
later of the cycle in which ``bvalid`` of the clearing write rises and the cycle after the data memory reports the
load-store port idle, and it accepts a run command in the next cycle.
Input beats accepted up to and including the cycle in which ``bvalid`` of the setting write rises, and not yet
consumed by pops, are discarded with the input FIFO, and nothing of them reaches the core or ``m_axis``. From the
next cycle ``s_axis_tready`` is low until the reset ends, and a beat offered then is taken after it.

The DMA soft reset (``CTRL.DMA_RESET`` held at 1) starts a drain run by counters that only ``rst_n`` resets. The
engine sees the bit from the cycle in which ``bvalid`` of the setting write rises. From that cycle ``rready`` and
``bready`` stay high and the data is discarded, every AR, AW and W already offered stays unchanged until its
handshake, and the remaining W beats of every accepted AW follow with ``wstrb`` zero from the next beat on and
``wlast`` in place. From the next cycle no new AR or AW is issued, and the engine sends no new write to the
instruction memory, the data memory or the shadow bank. One already offered to the host is still taken.
``STATUS.DMA_RESET`` reads 1 while the bit is set and until the drain has finished, and ``START`` is ignored over
the same time. The transfer in progress ends with neither ``DONE`` nor ``ERROR`` set and without an interrupt, and
``BUSY`` falls when the drain has finished. The channel registers and the host keep their state.

Test mode
---------

``test_mode`` must be held low in functional mode. While it is high, every clock gate of the block is open, so
every gated clock runs in every cycle. Each gated register keeps its own load enable, so the block computes
exactly what it computes with ``test_mode`` low, cycle for cycle. The input is timed as the other inputs are.
