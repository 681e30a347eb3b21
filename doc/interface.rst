===================================
Loimaa-MC interface specification
===================================

Loimaa-MC is one channel of a controller for a stacked DRAM of two, four or
eight layers that share a 128-bit time-sliced TSV data bus. An AXI4 slave port
with 512-bit data feeds one request pipeline, a 64-entry read queue and a
64-entry write queue, and a first-ready scheduler that drives a decoded-command
interface to the PHY. A data-slot engine places every 64-byte burst in the TSV
slots of its layer and reassembles read data. SECDED ECC, refresh, power
states, in-service reconfiguration and live row sparing sit around that path.
Software programs the controller through an APB register block in its own
clock domain.

This document gives everything you see at the ports and registers. The
transaction-level reference model and the behavioral stack model are written
from it, and where the RTL disagrees with it, this document decides which is
fixed. The arrangement of layers and slots follows the paper "Simultaneous
Multi Layer Access: A High Bandwidth and Low Cost 3D-Stacked Memory Interface"
(Sections "Cascaded-IO" and "Rank Organizations with Multiple Layers").

Overview
========

::

                 +--------------------------------------------------------------+
   AXI4 slave -->| lmc_axi_host --> lmc_addr_map --> lmc_cmd_queue              |
   (512 bit)  <--|  (split, R order)  (map, sparing)   (64 RD, 64 WR, buffers)  |
                 |        ^               ^      ^            |                 |
                 |        |        lmc_scrub  lmc_reconfig_seq v                |
                 |        |        (patrol)   (commit, switch, lmc_scheduler ---+--> row slots 0, 1
                 |        |                    copy, swap)     |  lmc_bank_timing|--> column slot
                 |        +------ lmc_slot_engine <------------+                 |
                 |                (slots, ECC, reassembly) <---------------------+<-> data lanes 0..3
                 |  lmc_refresh_power     lmc_phy_if (init, training, rate) <----+<-> init, training
   APB (pclk) -->| lmc_apb_cdc --> lmc_regs (config, status, counters, irq) -----+--> irq
                 +--------------------------------------------------------------+

Every read, write, scrub and copy request passes the one request pipeline at
one access per cycle. The order in which accesses leave it is the memory order
of the controller (see `Ordering`_). Each cycle the scheduler can issue two
row commands and one column command.

Maximum sizes are top-level parameters. Formal runs use smaller values, so
nothing in this document assumes the defaults unless it says so.

.. list-table:: Top-level parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LAYERS_MAX``
     - 8
     - Largest layer count the build supports
   * - ``BANKS_PER_LAYER``
     - 16
     - Banks per layer, in 4 bank groups (bank number = 4 x group + bank in group)
   * - ``RD_ENTRIES``, ``WR_ENTRIES``
     - 64, 64
     - Read and write queue entries
   * - ``SPARE_ENTRIES``
     - 32
     - Row-sparing table entries

The AXI ID width (8), address width (40) and data width (512) are fixed.

Clocks and resets
=================

The core clock ``clk`` (333 MHz, 3.0 ns) runs the AXI port, every queue and
engine, every configuration, status and counter flop, and the PHY interface.
The APB clock ``pclk`` (up to 200 MHz) is asynchronous to it and runs only the
APB slave. An APB transfer crosses to the core with a four-phase
request/acknowledge handshake through two-flop synchronizers. The ``irq``
output is in the ``clk`` domain.

Each domain has an active-low asynchronous reset, ``rst_n`` for the core and
``preset_n`` for APB. You may assert and remove either one at any time. The
top level synchronizes the removal, so the core leaves reset at the second
rising edge of ``clk`` after ``rst_n`` rises, and the APB slave at the second
rising edge of ``pclk`` after ``preset_n`` rises. "The first cycle after reset"
below means the first cycle in which the domain is out of reset.

Core reset
----------

A core reset clears every queue, engine, register, counter and the sparing
table, abandons every AXI transaction and any pending commit, and leaves the
DRAM contents undefined. The APB side learns of it through a synchronizer whose
flops the core reset clears asynchronously, so a core reset of any length,
even shorter than a ``pclk`` period, is seen by the APB side. The core never
carries out, after a reset, an APB request that was raised before it.

.. list-table:: Ports during a core reset and in the first cycle after it
   :header-rows: 1

   * - Port group
     - During core reset
     - First cycle after it
   * - AXI ``*ready``, ``axi_bvalid``, ``axi_rvalid``
     - Low
     - Low. The ready signals stay low until initialization completes
       (``STATUS.INIT_DONE``)
   * - PHY ``phy_row_valid``, ``phy_col_valid``, ``phy_wr_valid``
     - Low
     - Low until initialization starts
   * - ``phy_frame_start``, ``phy_train_req``, ``phy_retrain_ack``,
       ``phy_rate_req``, ``phy_rate_half``
     - Low
     - Low until initialization starts
   * - PHY inputs
     - Ignored
     - Ignored until initialization starts
   * - ``irq``
     - Low
     - Low
   * - APB
     - Every transfer completes with ``PSLVERR`` and has no effect
     - See the window below

Near the edges of a core reset the APB side may still see the core in its old
state. The window is counted in rising edges of ``pclk``.

.. list-table:: APB transfers around a core reset
   :header-rows: 1

   * - Transfer
     - Outcome
   * - Completes before ``rst_n`` falls
     - Normal
   * - Completes at one of the first 3 ``pclk`` edges after ``rst_n`` falls
     - Either normal (its effect happened before the reset, which then clears
       it) or ``PSLVERR``
   * - Completes later while ``rst_n`` is low
     - ``PSLVERR``, no effect
   * - Access phase starts at one of the first 6 ``pclk`` edges after
       ``rst_n`` rises
     - Either ``PSLVERR`` with no effect, or carried out normally
   * - Access phase starts later
     - Normal

A transfer that returns ``PSLVERR`` outside these windows because of the reset
has had no effect. A register write that completes normally inside the first
window is undone by the reset, so you can treat every transfer in that window
as having no lasting effect.

APB reset
---------

An APB reset alone abandons the APB transfer in flight and leaves every
register, every pending commit and the AXI and PHY traffic untouched. During
it ``apb_pready``, ``apb_pslverr`` and ``apb_prdata`` are low.

The address, write data and direction of a transfer sit in ``pclk`` flops
without reset, and they stay unchanged until the core has seen the request
fall. After an APB reset that wait also covers a request that rose just before
the reset and that the core may still be about to see. A write that an APB reset interrupts therefore takes effect either
completely or not at all, and an interrupted read has no effect because no
register has a read side effect. After ``preset_n`` is removed a new transfer
may start in the first cycle. Its access phase is extended (``apb_pready``
low) until the abandoned handshake has returned to idle, by at most 8 ``pclk``
cycles, and it then proceeds normally.

Top-level ports
===============

Widths use the package constants: layer 3 bits, bank 4 bits, row 16 bits,
column 6 bits. Every port other than the APB group and ``pclk``/``preset_n``
is synchronous to ``clk``.

Clock and reset ports
---------------------

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock
   * - ``rst_n``
     - in
     - 1
     - Core reset, active low, asynchronous
   * - ``pclk``
     - in
     - 1
     - APB clock
   * - ``preset_n``
     - in
     - 1
     - APB reset, active low, asynchronous

AXI4 slave
----------

The port follows AXI4 with these choices. Bursts may be INCR (up to 256
beats), WRAP or FIXED, of any size up to 64 bytes, and INCR bursts may start
unaligned. A burst must not cross a 4 KB boundary. ``axi_awlock`` and
``axi_arlock`` are accepted and treated as normal accesses (a response is never
EXOKAY). Cache and protection attributes are ignored. ``axi_*qos`` at or above
``SCHED.QOS_THRESHOLD`` puts the access in the high QoS class. W beats may
arrive before their AW and are held. The host port splits every burst into
accesses of one 64-byte aligned line each. Consecutive beats that fall in
one line share one access, so a FIXED burst is one access, and a WRAP burst
that starts inside a line and wraps back into it gives that line two
accesses. ``ERR_DECERR`` counts accesses.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``axi_awid``
     - in
     - 8
     - Write ID
   * - ``axi_awaddr``
     - in
     - 40
     - Write byte address
   * - ``axi_awlen``
     - in
     - 8
     - Beats minus one
   * - ``axi_awsize``
     - in
     - 3
     - Bytes per beat, log2 (0 to 6)
   * - ``axi_awburst``
     - in
     - 2
     - FIXED 0, INCR 1, WRAP 2
   * - ``axi_awlock``
     - in
     - 1
     - Exclusive, handled as normal
   * - ``axi_awcache``
     - in
     - 4
     - Ignored
   * - ``axi_awprot``
     - in
     - 3
     - Ignored
   * - ``axi_awqos``
     - in
     - 4
     - QoS, compared with ``SCHED.QOS_THRESHOLD``
   * - ``axi_awvalid``, ``axi_awready``
     - in, out
     - 1, 1
     - Write address handshake
   * - ``axi_wdata``
     - in
     - 512
     - Write data, byte lanes as in AXI
   * - ``axi_wstrb``
     - in
     - 64
     - Byte strobes
   * - ``axi_wlast``
     - in
     - 1
     - Last beat of the burst
   * - ``axi_wvalid``, ``axi_wready``
     - in, out
     - 1, 1
     - Write data handshake
   * - ``axi_bid``
     - out
     - 8
     - Response ID
   * - ``axi_bresp``
     - out
     - 2
     - OKAY 0, SLVERR 2, DECERR 3
   * - ``axi_bvalid``, ``axi_bready``
     - out, in
     - 1, 1
     - Write response handshake
   * - ``axi_arid``
     - in
     - 8
     - Read ID
   * - ``axi_araddr``
     - in
     - 40
     - Read byte address
   * - ``axi_arlen``, ``axi_arsize``, ``axi_arburst``
     - in
     - 8, 3, 2
     - As for writes
   * - ``axi_arlock``, ``axi_arcache``, ``axi_arprot``
     - in
     - 1, 4, 3
     - As for writes
   * - ``axi_arqos``
     - in
     - 4
     - As for writes
   * - ``axi_arvalid``, ``axi_arready``
     - in, out
     - 1, 1
     - Read address handshake
   * - ``axi_rid``
     - out
     - 8
     - Read data ID
   * - ``axi_rdata``
     - out
     - 512
     - Read data
   * - ``axi_rresp``
     - out
     - 2
     - OKAY 0, SLVERR 2, DECERR 3, per beat
   * - ``axi_rlast``
     - out
     - 1
     - Last beat of the burst
   * - ``axi_rvalid``, ``axi_rready``
     - out, in
     - 1, 1
     - Read data handshake

APB slave
---------

The slave follows APB3 with a 12-bit byte address and 32-bit data. Transfers
have wait states because they cross to the core, except one that ends with
``PSLVERR`` because of a core reset, which can complete without one.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``apb_psel``
     - in
     - 1
     - Select
   * - ``apb_penable``
     - in
     - 1
     - Access phase
   * - ``apb_pwrite``
     - in
     - 1
     - Write when high
   * - ``apb_paddr``
     - in
     - 12
     - Byte address, bits 1:0 must be zero
   * - ``apb_pwdata``
     - in
     - 32
     - Write data
   * - ``apb_prdata``
     - out
     - 32
     - Read data, zero on a write or an error
   * - ``apb_pready``
     - out
     - 1
     - Transfer complete
   * - ``apb_pslverr``
     - out
     - 1
     - Error, valid with ``apb_pready``

PHY row-command slots
---------------------

Two row slots, index 0 and 1, are presented every cycle. Each carries a
decoded command for one cycle when its valid bit is high. In the independent
organization slot 0 carries commands to even layers and slot 1 to odd layers.
In the merged organization, and for every command with ``phy_row_all_layers``
high, only slot 0 is used, and slot 1 is idle in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``phy_row_valid``
     - out
     - 2
     - Slot carries a command
   * - ``phy_row_op``
     - out
     - 2 x 4
     - Command, encoded below
   * - ``phy_row_all_layers``
     - out
     - 2
     - Command goes to every layer (merged rank, channel-wide commands).
       ``phy_row_layer`` is then zero
   * - ``phy_row_layer``
     - out
     - 2 x 3
     - Target layer
   * - ``phy_row_bank``
     - out
     - 2 x 4
     - Bank for ACT, PRE, REFPB
   * - ``phy_row_addr``
     - out
     - 2 x 16
     - Row for ACT
   * - ``phy_row_mr_addr``
     - out
     - 2 x 8
     - Mode register for MRW
   * - ``phy_row_mr_data``
     - out
     - 2 x 8
     - Mode register data for MRW

Fields that a command does not use are zero.

.. list-table:: Row command encoding
   :header-rows: 1

   * - ``phy_row_op``
     - Command
     - Scope
   * - 0
     - NOP
     -
   * - 1
     - ACT (activate)
     - Bank
   * - 2
     - PRE (precharge)
     - Bank
   * - 3
     - PREA (precharge all)
     - Layer, or every layer
   * - 4
     - REFPB (per-bank refresh)
     - Bank
   * - 5
     - REFAB (all-bank refresh)
     - Layer, or every layer
   * - 6
     - PDE (power-down entry)
     - Channel (``phy_row_all_layers`` high)
   * - 7
     - PDX (power-down exit)
     - Channel
   * - 8
     - SRE (self-refresh entry)
     - Channel
   * - 9
     - SRX (self-refresh exit)
     - Channel
   * - 10
     - MRW (mode-register write)
     - Channel

Values 11 to 15 are never driven.

PHY column-command slot
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``phy_col_valid``
     - out
     - 1
     - A column command is presented
   * - ``phy_col_write``
     - out
     - 1
     - WR when high, RD when low
   * - ``phy_col_auto_pre``
     - out
     - 1
     - Auto-precharge after this access
   * - ``phy_col_layer``
     - out
     - 3
     - Layer (independent), zero when merged
   * - ``phy_col_layer_group``
     - out
     - 1
     - Layer group of a merged eight-layer burst (layers 0 to 3 or 4 to 7),
       zero otherwise
   * - ``phy_col_bank``
     - out
     - 4
     - Bank
   * - ``phy_col_addr``
     - out
     - 6
     - Column (64-byte unit)

PHY data lanes
--------------

Each cycle carries up to four beats, one per lane. At the half-rate point only
lanes 0 and 1 are used and lanes 2 and 3 have valid low. A beat holds two
64-bit words with eight check bits each: data bits 63:0 and check bits 7:0 form
the lower word, data bits 127:64 and check bits 15:8 the upper word.

The read lanes are the only PHY inputs that are not registered at the
boundary. The controller decodes them at the pins, and the last beat of a burst
reaches the R register in its own cycle, because the idle read latency in
`Performance targets`_ has no cycle to spare for a pin register. Every other
PHY input is registered first (see `Initialization, training and rate change`_).

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``phy_wr_data``
     - out
     - 4 x 128
     - Write beat per lane
   * - ``phy_wr_check``
     - out
     - 4 x 16
     - Check bits of the write beat
   * - ``phy_wr_mask``
     - out
     - 4 x 2
     - Word mask, bit 0 lower word, bit 1 upper word. A word whose bit is high
       is not written
   * - ``phy_wr_valid``
     - out
     - 4
     - Lane carries a write beat
   * - ``phy_rd_data``
     - in
     - 4 x 128
     - Read beat per lane
   * - ``phy_rd_check``
     - in
     - 4 x 16
     - Check bits of the read beat
   * - ``phy_rd_valid``
     - in
     - 4
     - Lane carries a read beat

Frame start
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``phy_frame_start``
     - out
     - 1
     - High in the first cycle of every slot frame (see `Data slots`_)

Initialization, training and rate change
----------------------------------------

Every signal below is a level unless the table says pulse. A pulse is high for
exactly one cycle.

The controller registers every input below in the cycle it arrives and acts
on the registered copy, so each response to a PHY input comes one cycle later
than the input's own rising or falling edge would allow. The cycle counts in
`Initialization and training`_ and `Timing-set and rate switch`_ include that
register.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``phy_init_done``
     - in
     - 1
     - PHY and stack are powered up and ready for the first command
   * - ``phy_train_req``
     - out
     - 1
     - Controller requests training (initialization)
   * - ``phy_train_ack``
     - in
     - 1
     - PHY is training, from acceptance until ``phy_train_done``
   * - ``phy_train_done``
     - in
     - 1
     - Pulse, training requested by the controller has finished
   * - ``phy_retrain_req``
     - in
     - 1
     - PHY requests training
   * - ``phy_retrain_ack``
     - out
     - 1
     - Controller has quiesced and hands the stack to the PHY
   * - ``phy_retrain_done``
     - in
     - 1
     - Pulse, training requested by the PHY has finished
   * - ``phy_rate_req``
     - out
     - 1
     - Controller requests the rate given by ``phy_rate_half``
   * - ``phy_rate_half``
     - out
     - 1
     - Target rate, high for half rate (2 beats per cycle)
   * - ``phy_rate_ack``
     - in
     - 1
     - PHY runs at the requested rate

Temperature rate and interrupt
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Name
     - Dir
     - Width
     - Meaning
   * - ``phy_temp_rate``
     - in
     - 2
     - Refresh rate multiplier: 0 normal, 1 twice, 2 and 3 four times
   * - ``irq``
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set

Data slots
==========

The TSV bus carries one beat per slot. Slots belong to layers in a fixed round
robin, bottom layer first. With ``L`` layers, slot ``s`` of a frame belongs to
layer ``s mod L``. With ``B`` beats per cycle (4 at full rate, 2 at half rate),
slot ``s`` of a frame is lane ``s mod B`` of frame cycle ``s / B`` (integer
division).

A frame is ``max(L, 4)`` slots long, so it lasts ``max(L, 4) / B`` cycles.
With two layers a frame holds two turns of the round robin, otherwise one.
``phy_frame_start`` is high in frame cycle 0 of every frame. Frames run back to
back from the cycle after ``INIT.START`` is accepted, with the locked layer
count and the rate of the selected timing set. At a timing-set switch a new
frame starts in the first cycle with the new set active (see
`Timing-set and rate switch`_). Slot numbers below always count from the
start of the frame.

.. list-table:: Layer of each lane, full rate (4 beats per cycle)
   :header-rows: 1

   * - Layers
     - Frame cycles
     - Cycle 0, lanes 0 to 3
     - Cycle 1, lanes 0 to 3
   * - 2
     - 1
     - 0 1 0 1
     -
   * - 4
     - 1
     - 0 1 2 3
     -
   * - 8
     - 2
     - 0 1 2 3
     - 4 5 6 7

.. list-table:: Layer of each lane, half rate (2 beats per cycle, lanes 0 and 1)
   :header-rows: 1

   * - Layers
     - Frame cycles
     - Cycle 0
     - Cycle 1
     - Cycle 2
     - Cycle 3
   * - 2
     - 2
     - 0 1
     - 0 1
     -
     -
   * - 4
     - 2
     - 0 1
     - 2 3
     -
     -
   * - 8
     - 4
     - 0 1
     - 2 3
     - 4 5
     - 6 7

Bursts
------

A 64-byte line is four beats. Beat ``i`` carries bytes ``16i`` to ``16i + 15``
of the line, that is words ``2i`` (lower) and ``2i + 1`` (upper).

A read command presented in cycle ``t`` has its burst start in cycle
``t + RL``, and a write command in cycle ``t + WL``. RL and WL are fields of
the active timing set. The first beat takes the slot of that cycle given
below, and the command may only be presented in a cycle ``t`` for which that
slot exists. So with eight layers at full rate a command to a layer, or to a
merged layer group, may go only every other cycle, and at half rate with
merged layers only in every second cycle.

.. list-table:: Burst placement
   :header-rows: 1
   :widths: 18 42 40

   * - Organization
     - First slot
     - Beat ``i``
   * - Independent
     - The lowest lane of cycle ``t + RL`` (or ``t + WL``) that belongs to the
       command's layer
     - Slot ``s + i L``, counting on into later frames. Every beat is in the
       command's own layer
   * - Merged
     - Slot ``4g`` of the frame, where ``g`` is ``phy_col_layer_group``
       (always 0 with two or four layers). That slot must lie in cycle
       ``t + RL`` (or ``t + WL``)
     - Slot ``s + i``. With 4 layers layer ``i`` carries beat ``i``. With 2
       layers layers 0, 1, 0, 1 carry beats 0 to 3. With 8 layers layer
       ``4g + i`` carries beat ``i``, where ``g`` is the layer group

In the merged organization with eight layers the address map supplies the
layer group as the lowest column bit, so ``phy_col_layer_group`` equals bit 0
of ``phy_col_addr``. Every layer of the merged rank, or every layer of the
group, sees the same bank, row and column.

The cycles from the first beat of a burst to its last are its span ``D``. The
timing rules use it.

.. list-table:: Burst span D in cycles
   :header-rows: 1

   * - Organization and layers
     - Full rate
     - Half rate
   * - Merged, any
     - 0
     - 1
   * - Independent, 2
     - 1
     - 3
   * - Independent, 4
     - 3
     - 6
   * - Independent, 8
     - 6
     - 12

No two bursts may use the same slot, whatever their direction. In the
independent organization this slot occupancy, not tCCD, spaces the column
commands to one layer. Because at most one column command is presented per
cycle and every burst starts exactly RL or WL after it, the beats in any one
cycle carry distinct beat indices.

Write beats carry ``phy_wr_valid`` in exactly their slots. The PHY returns
every read beat with ``phy_rd_valid`` in exactly its slot, and the controller
finds the owner and beat index of each read beat from its command's cycle, RL
and the placement above. A ``phy_rd_valid`` in a slot that no read burst
expects, or a missing one in a slot that a read burst expects, is a PHY data
error (see `Errors`_). It shifts no other beat. At half rate the controller
ignores lanes 2 and 3 of the read interface.

Direction gaps
--------------

Slots on the bus are numbered continuously across frames (``cB + lane`` for
cycle ``c``). After a read beat in slot ``n`` no write beat may use slots
``n + 1`` to ``n + G_rw``. After a write beat in slot ``n`` no read beat may use
slots ``n + 1`` to ``n + G_wr``. G_rw and G_wr are timing-set fields counted in
slots, and beats of one direction need no gap.

Bursts of the two directions also keep the order of their column commands on
the bus. A burst is placed only when its first slot lies more than the gap
beyond the last beat of every burst of the other direction presented before
it. Because WL is shorter than RL, a WR after an RD waits until the read's last
beat lies G_rw slots or more before the write's first slot, even where the
write burst would fit ahead of the read beats.

DRAM timing
===========

The stack model checks every command against the rules below. Every rule has
the form "command X to scope S at least N cycles after command Y to scope S'",
and takes its values from the timing set that is active when X is presented.
Cycles are ``clk`` cycles at the ports, and a command counts in the cycle it is
presented. Two row commands in one cycle go to different layers (even and odd),
so no rule relates them.

In the independent organization each layer is a rank of ``BANKS_PER_LAYER``
banks. In the merged organization all layers form one rank, every ACT, PRE,
PREA and refresh is presented once with ``phy_row_all_layers`` high, and
"layer" below means the rank. A command with ``phy_row_all_layers`` high in the
independent organization counts as the same command to every layer.

State rules
-----------

* ACT goes to a precharged bank. RD and WR go to an open bank and access its
  open row. PRE goes to an open bank. PREA may find any mix of open and
  precharged banks. At a bank that is already precharged PREA has no effect
  and starts no tRP.
* A column command with ``phy_col_auto_pre`` high closes its bank. The bank
  takes the precharge at ``tp = max(t + tRTP, tACT + tRAS)`` after a read at
  cycle ``t`` and at ``tp = max(t + WL + D + tWR, tACT + tRAS)`` after a write,
  where ``tACT`` is the cycle of the bank's last ACT. No PRE goes to that bank
  afterwards, and its next ACT is at least ``tp + tRP``. Until ``tp`` the bank
  counts as open for PREA, so a PREA to its layer waits for tRTP or
  WL + D + tWR as a PRE would.
* REFPB goes to a precharged bank, and always to the bank at the layer's
  refresh pointer (see `Refresh`_). REFAB, MRW, SRE go only with every bank of
  their scope precharged. PDE may go with banks open.
* No RD or WR goes to a layer while it is refreshing with REFAB, and no command
  goes while the channel is in power-down or self-refresh except the exit
  command.

Timing rules
------------

.. list-table::
   :header-rows: 1
   :widths: 14 24 24 38

   * - Command X
     - Scope S
     - After command Y to scope S'
     - At least
   * - ACT
     - bank
     - ACT, same bank
     - tRC
   * - ACT
     - bank
     - PRE or PREA, same bank
     - tRP
   * - ACT
     - bank
     - REFPB, same bank
     - tRFCpb
   * - ACT or REFPB
     - bank
     - ACT or REFPB, other bank of the same layer and bank group
     - tRRD_L
   * - ACT or REFPB
     - bank
     - ACT or REFPB, bank of another bank group in the same layer
     - tRRD_S
   * - ACT or REFPB
     - layer
     - the fourth ACT or REFPB before it to the same layer
     - tFAW
   * - RD, WR
     - bank
     - ACT, same bank
     - tRCD
   * - PRE
     - bank
     - ACT, same bank
     - tRAS
   * - PRE
     - bank
     - RD, same bank
     - tRTP
   * - PRE
     - bank
     - WR, same bank
     - WL + D + tWR
   * - PREA
     - layer
     - ACT, RD or WR to any bank of the layer
     - as PRE for each open bank
   * - REFPB
     - bank
     - PRE or PREA, same bank
     - tRP
   * - REFPB
     - bank
     - REFPB, same bank
     - tRFCpb
   * - REFAB
     - layer
     - PRE or PREA of each bank of the layer
     - tRP
   * - REFAB
     - layer
     - REFPB to any bank of the layer
     - tRFCpb
   * - any command
     - layer
     - REFAB, same layer
     - tRFCab
   * - RD (WR)
     - layer, merged only
     - RD (WR), same bank group
     - tCCD_L
   * - RD (WR)
     - layer, merged only
     - RD (WR), other bank group
     - tCCD_S
   * - RD
     - layer
     - WR, same layer, same bank group
     - WL + D + tWTR_L
   * - RD
     - layer
     - WR, same layer, other bank group
     - WL + D + tWTR_S
   * - any command
     - channel
     - MRW
     - tMRD
   * - MRW, SRE
     - channel
     - PRE or PREA of each bank
     - tRP
   * - PDE, SRE, MRW
     - channel
     - RD to any layer
     - RL + D + 1
   * - PDE, SRE, MRW
     - channel
     - WR to any layer
     - WL + D + 1
   * - MRW, PDE, SRE
     - channel
     - REFPB or REFAB
     - tRFCpb or tRFCab
   * - PDX
     - channel
     - PDE
     - tCKE
   * - any command
     - channel
     - PDX
     - tXP
   * - SRX
     - channel
     - SRE
     - tCKESR
   * - any command
     - channel
     - SRX
     - tXS

Between PDE and PDX the only command is PDX, and between SRE and SRX the only
command is SRX. No data beat is on the bus in either state.

Default timing sets
-------------------

Set 0 is the full-rate point and set 1 the half-rate point. The figures are
the reset values of the timing-set registers, in ``clk`` cycles at 3.0 ns
unless the unit says slots. Set 1 keeps every core timing at least as long as
set 0.

.. list-table::
   :header-rows: 1

   * - Timing
     - Register field
     - Set 0
     - Set 1
   * - beats per cycle
     - ``TSn_LAT.HALF_RATE``
     - 4 (0)
     - 2 (1)
   * - tRCD
     - ``TSn_ROW.T_RCD``
     - 5
     - 6
   * - tRP
     - ``TSn_ROW.T_RP``
     - 5
     - 6
   * - tRAS
     - ``TSn_ROW.T_RAS``
     - 11
     - 12
   * - tRC
     - ``TSn_ROW.T_RC``
     - 16
     - 18
   * - tRRD_S
     - ``TSn_ACT.T_RRD_S``
     - 2
     - 2
   * - tRRD_L
     - ``TSn_ACT.T_RRD_L``
     - 2
     - 3
   * - tFAW
     - ``TSn_ACT.T_FAW``
     - 10
     - 12
   * - tCCD_S
     - ``TSn_COL.T_CCD_S``
     - 1
     - 2
   * - tCCD_L
     - ``TSn_COL.T_CCD_L``
     - 2
     - 2
   * - tRTP
     - ``TSn_COL.T_RTP``
     - 3
     - 3
   * - tWR
     - ``TSn_COL.T_WR``
     - 5
     - 6
   * - tWTR_S
     - ``TSn_TURN.T_WTR_S``
     - 1
     - 1
   * - tWTR_L
     - ``TSn_TURN.T_WTR_L``
     - 3
     - 3
   * - G_rw
     - ``TSn_TURN.GAP_RW``
     - 2 slots
     - 2 slots
   * - G_wr
     - ``TSn_TURN.GAP_WR``
     - 2 slots
     - 2 slots
   * - RL
     - ``TSn_LAT.RL``
     - 12
     - 14
   * - WL
     - ``TSn_LAT.WL``
     - 6
     - 7
   * - tREFI
     - ``TSn_REFI.T_REFI``
     - 1300
     - 1300
   * - tRFCpb
     - ``TSn_RFC.T_RFCPB``
     - 44
     - 44
   * - tRFCab
     - ``TSn_RFC.T_RFCAB``
     - 87
     - 87
   * - tXP
     - ``TSn_PWR.T_XP``
     - 3
     - 3
   * - tCKE
     - ``TSn_PWR.T_CKE``
     - 3
     - 3
   * - tMRD
     - ``TSn_PWR.T_MRD``
     - 3
     - 3
   * - tXS
     - ``TSn_SREF.T_XS``
     - 90
     - 90
   * - tCKESR
     - ``TSn_SREF.T_CKESR``
     - 5
     - 5

Refresh
=======

Per-bank refresh is the default. Each layer (the rank when merged) has a
refresh timer, a bank pointer and a refresh debt. The pointer starts at bank 0
and every REFPB to the layer goes to the bank it points at and then advances
it by one, wrapping after the last bank. REFAB leaves it unchanged.

The debt counts refreshes owed. It starts at zero in the cycle of the layer's
REFAB at the end of initialization, and the timer starts counting in the next
cycle. Whenever the timer has counted one interval the debt rises by one and
the timer starts the next interval. Each REFPB to the layer lowers the debt by
one. In this mode REFAB is used only at initialization. The interval in cycles
is

``I = tREFI / (BANKS_PER_LAYER x 2^r)`` (integer division, a shift)

where ``r`` is 0, 1 or 2 for ``phy_temp_rate`` 0, 1 and 2 or 3, and tREFI is
taken from the active timing set. With the set 0 default and 16 banks, I is
81, 40 or 20 cycles. The length of an interval is fixed in the cycle it
starts, from ``r``, the refresh mode and the active set of that cycle, and it
does not change until the interval ends.

With ``REFRESH.ALL_BANK`` set, the interval is ``tREFI / 2^r`` and each REFAB
to the layer lowers the debt by one. REFAB with ``phy_row_all_layers`` high
lowers the debt of every layer. A commit that changes ``ALL_BANK`` keeps each
debt as a count, which from the commit on counts refreshes of the new mode.
The interval that runs across the commit ends at its length in the old mode,
and the rise at its end is one refresh of the new mode. The first interval of
the new length starts in the next cycle. For example, a commit to all-bank
mode made 30 cycles into a per-bank interval of 81 cycles raises every debt
51 cycles later, and then every 1,300 cycles. An interval that runs across a
timing-set switch likewise keeps the length it started with.

The debt stays between -8 (eight refreshes pulled in) and 8 (eight postponed).
A refresh is polite while the debt is between 1 and 4. A polite refresh waits
until its bank (every bank of the layer for REFAB) has no request queued or in
the address-map output register, and the controller may also pull a refresh
in while the debt is between -7 and 0 and the bank is idle. A polite or
pulled-in refresh of a layer (of the rank in the merged organization) is
presented at least tRFCpb cycles after the previous refresh of that layer
(tRFCab in all-bank mode). That spacing gives requests to the next bank at the
refresh pointer time to reach the queue. At a debt of 5 the
refresh is forced. The scheduler then opens no new row in the bank and
precharges it. A refresh that becomes forced when the debt rises from 4 to 5,
or below 5 under a quiesce or a pull-in, first serves the requests to that
bank that were queued or in the address-map output register when it became
forced and that would pass the age cap before the refresh ends. Requests that
arrive later wait for the refresh, so a host that keeps the queue full cannot
hold it off.

The scheduler serves those requests for at most tRFCpb cycles (tRFCab in
all-bank mode), counted from the cycle the refresh becomes forced, whatever it
issues meanwhile, and only while the layer's debt is below 7. The requests of
that snapshot rank as past the cap, but neither the direction rules nor the
bank policy keep their direction or their bank for them. A request of the
snapshot that has had no column command when the window ends waits for the
precharge, the refresh and a new activate, and can then wait longer than
``AGE_CAP`` + 64 cycles (see `Default age cap and hit limit`_). After the
window the scheduler precharges the bank, which can wait for the write
recovery of a burst issued at the end of that window, and starts the refresh
tRP later. Training holds every refresh request while the timers run (see
`Initialization and training`_), so a refresh that is forced again when
training ends, at a debt of 5 or more, serves nothing first.

In per-bank mode the layer stays forced after the refresh when its debt is 6
or more. While the scheduler closes the bank of such a refresh, it also opens
no new row in the next bank of the pointer and issues no column command to
it, so that a write recovery there does not delay the next refresh. The
precharge of that bank waits until the pointer reaches it.

At the quarter interval of the default set, polite refreshes spaced tRFCpb
(44 cycles) apart cannot keep up with an interval of 20 cycles, so under
traffic a layer's debt climbs to 5 again and again, and it reaches 8. A
refresh that serves requests first becomes forced in the first cycle of an
interval, so four whole intervals (80 cycles) pass before the debt could reach
9, and its window ends after two of them at the latest. Its last column
command, the write recovery WL + D + tWR and tRP then put the REFPB in cycle
72 of the 80 at the latest with eight layers at set 1 (D = 12), and in cycle
60 with four layers at set 0. The cycles left are for the wait of the REFPB
for tRRD and tFAW after activates to other banks of the layer (up to 5 cycles
at set 1) and for the row port that the layer shares with the other layers of
its parity. Each later refresh that the debt forces goes to a bank that has
been held since the pointer reached the bank before it, so its write recovery
runs during the refresh before it and two such refreshes fit in two
intervals before those waits.

While a timing-set switch holds the channel quiesced, a refresh is forced
from a debt of -3 in per-bank mode and from a debt of 1 in all-bank mode, so
each layer is pulled in to -4 or paid down to 0 (see `Drain, refresh and
SRE`_). Under any quiesce a forced refresh serves no request first, because
the quiesce holds them.

While the channel is in self-refresh the stack refreshes itself, so every
timer stops from the SRE cycle to the SRX cycle and every debt is held
unchanged. A layer whose refresh was forced at SRE gets that refresh before
any other command to it after tXS. While ``REFRESH.ENABLE`` is clear the
timers also stop and no refresh is requested, except that a layer with a debt
of 5 or more keeps its forced refresh until its debt is 4. The debts are
otherwise held, so no layer waits at a forced debt for the timers to run
again. The current debts are readable in ``REF_DEBT0`` and ``REF_DEBT1``.

The stack model computes the same timers from the same start. It checks that
every layer's debt stays within -8 and 8, and that REFPB follows the bank
pointer. Because the controller may sample ``phy_temp_rate`` up to 2 cycles
late, the model accepts a debt one beyond a limit during the interval in which
``phy_temp_rate`` changed.

Power-down and self-refresh
---------------------------

With ``POWER.PD_ENABLE`` set, the controller enters power-down (PDE) after
``POWER.PD_IDLE`` consecutive idle cycles in which no refresh is forced and no
commit, switch, sparing copy or training is in progress. Rows may stay open. A
cycle is idle only when ``axi_arvalid`` and ``axi_awvalid`` are low and no
request is anywhere between the AXI ports and the queues:

- No AR or AW handshake in that cycle, and no burst in the host port that is
  still being split into accesses. This includes a write burst whose W beats
  have not all arrived.
- No access in the host port's output registers, and no request in the
  address-map output register in that cycle or the one before.
- Both queues empty, and no burst of an issued column command still to come
  on the data lanes.

W beats that arrive before their AW are not a request, so they do not keep the
channel awake. Every part of the condition is a register of its unit, so the
idle count can start up to two cycles after the last request has left. A PDE
is therefore never issued while a request is in the host port, the address map
or a queue, however short ``POWER.PD_IDLE`` is. The controller presents PDX at most one cycle after the first
cycle with ``axi_arvalid`` or ``axi_awvalid`` high, or tCKE after PDE if that
is later, so tXP overlaps the request pipeline. It also leaves power-down for a forced refresh, a commit,
a sparing copy, training or self-refresh entry. The refresh timers keep
running in power-down, and the page idle timer does not.

Self-refresh is entered when ``CTRL.SR_REQ`` is set by software, when
``POWER.SR_ENABLE`` is set and the same idle condition as for power-down has
held for ``SR_IDLE.SR_IDLE`` cycles, or by the sequencer during a switch. The
controller leaves power-down and precharges every bank first. Before a
software or idle entry every layer is refreshed until its debt is at most -4
in per-bank mode (0 in all-bank mode), with those refreshes forced, and SRE is
presented in the first cycle in which no layer is above that debt and no
refresh is forced by the debt. This is the pull-in of a switch (see `Drain,
refresh and SRE`_). It is needed because the timers run again from SRX while
tXS holds every command back, and at the quarter interval tXS alone spans more
than four intervals. While the idle condition or ``CTRL.SR_REQ`` holds during
the pull-in, no power-down is entered. The controller leaves
self-refresh when ``CTRL.SR_REQ`` is cleared (software entry), at most two
cycles after ``axi_arvalid`` or ``axi_awvalid`` is seen high or tCKESR after
SRE if that is later (idle entry), or when the sequencer is done. While in self-refresh the AXI port keeps accepting
requests until the queues fill.

When the stack is in power-down and ``axi_arvalid`` or ``axi_awvalid`` is
high, the scheduler loads PDX into row port 0 in that cycle, so PDX is issued
in the next cycle, provided tCKE after PDE has passed and PDX is not already
in the issue register. Nothing else is issued in that cycle.

The power state has a single owner, the bank engine, which follows PDE, PDX,
SRE and SRX as they are issued. Every other unit reads its state from there.
Only the refresh and power unit issues PDE, and it issues the PDX, SRE and SRX
of power-down and of a software or idle self-refresh. The scheduler may issue
PDX for a host wake as described above. The sequencer issues only the SRE and
SRX of a switch, and never PDX. When a switch raises the quiesce, the refresh
and power unit leaves power-down or its own self-refresh by itself, and the
sequencer presents SRE only once the stack is awake and the refresh and power
unit has no entry or exit in progress. A power command that the sequencer
presents is therefore never made illegal by another unit's command, so it is
always issued.

Scheduling
==========

The scheduler works in two registered stages. In cycle ``k-2`` it decides for
every queued request whether it is a row or column candidate, together with
its priority class and the bank policy below. In cycle ``k-1`` it picks from
those candidates and loads the command that is issued in cycle ``k``. A
candidate is dropped in cycle ``k-1`` when the command issued in cycle ``k-1``
rules it out, so stale candidacy never issues an illegal command.

A host request whose AXI handshake completes in cycle ``h`` is in the
address-map output register in cycle ``h+2`` and in its queue from cycle
``h+3``, where stage 1 first sees it. Its first row command therefore issues in
cycle ``h+5`` at the earliest, whatever the DRAM timing allows. A read to an
open row that arrives while both queues are empty and stage 1 holds no
candidate is offered to stage 2 straight from the address-map output register
(the idle fast path), so its RD can issue in cycle ``h+3``, or in the first
later cycle that the DRAM timing and its layer's slot allow. A row that an ACT
issued in cycle ``h+1`` opened does not count as open for this path.

Priority
--------

Requests are ranked in three classes, highest first: past the age cap, high
QoS, and the rest. QoS does not rank requests past the cap, so a high-QoS
request that arrived later never passes an older request once both are past
the cap. A request that is in the snapshot of a forced refresh and would pass
the age cap before the refresh ends counts as past the cap. Within a class the
oldest request of each queue wins, and a write-queue request (a write, or a
fill read) wins over a read only when its class is higher. Row port 0 and row
port 1 each pick the same way among their own row candidates. With
``SCHED.IN_ORDER`` set, only the oldest request of each queue in the current
direction may issue, and the write queue's oldest is taken only when the write
queue holds a request of a higher class than the read queue. A command issued
in cycle ``k`` is picked under the value of ``SCHED.IN_ORDER`` that was active
in cycle ``k-2``, the cycle in which its bank policy was decided. When a
commit changes the active bit in cycle ``c``, commands issued up to cycle
``c+1`` follow the old value and commands from cycle ``c+2`` the new one.

Bank policy
-----------

The scheduler decides, for each bank, whether its open row keeps serving hits
or is closed for a waiting request to another row. It compares the highest
class among the requests of the current direction that hit the open row with
the highest class among those that need another row. While a hit ranks at
least as high, the bank serves its hits and no request precharges it. Once a
request for another row ranks higher, hits to the bank lose candidacy and the
precharge goes ahead. A row that has served no column command since its ACT
is the exception. Its hits lose candidacy only to a request for another row
that is past the age cap while no hit is. A request that outranks them by QoS
alone waits for their first column command, so the activate is not thrown
away.

``HIT_LIMIT`` bounds how many hits can pass a request for another row. A hit
passes a request when that request is older, is in the same queue and the
current direction, and waits for the hit's bank with another row. The
scheduler counts the column commands of such hits to each bank. The count
clears when the bank is precharged or when no request of the current
direction waits for the bank with another row. Once it reaches ``HIT_LIMIT``,
the hits that would pass a request lose candidacy, and the precharge goes
ahead as soon as no other hit to the bank is left. Hits older than every
waiting request keep their candidacy, so the limit never reorders requests of
one queue against their age.

From the cycle a bank reaches the limit until its next ACT, QoS does not rank
the requests to that bank, so the ACT that follows the precharge goes to the
oldest request of the highest remaining class rather than back to a younger
high-QoS request for the row just closed.

``HIT_LIMIT`` of zero means no limit. Whether a hit passes a request is
taken from the queue as it stands in the cycle before its column command is
issued, and the hold from the cycle after that, so one more column command
than ``HIT_LIMIT`` can pass a request. Where two column commands to one bank
may issue in consecutive cycles (the merged organization with tCCD_L of one
cycle), two more can. In-order scheduling ignores the bank policy and the
limit.

A column command carries auto-precharge when no other queued request hits its
row and some queued request needs its bank for another row, in either
direction, or on every command when ``PAGE_IDLE`` is zero. An open row that no
queued request hits is closed once ``PAGE_IDLE`` cycles have passed since its
last ACT or column command, so its PRE can issue ``PAGE_IDLE`` + 1 cycles after
that command at the earliest. With PDE in cycle ``e`` and PDX in cycle ``x``,
the idle timer does not count in cycles ``e+1`` to ``x``, so a power-down that
begins before the timer expires delays the close by ``x-e`` cycles.

The bank policy, the auto-precharge choice and the idle close are decided in
cycle ``k-2`` from the queue as it stands then, so they can be one cycle out
of date. A request issued or enqueued in cycle ``k-1`` still counts, or does
not yet count, for the command picked in cycle ``k-1``. That can leave a row
open for one more command or close it one command early, and it never makes a
command illegal.

An idle read offered straight from the address-map output register has not
been seen by stage 1. While it is offered, the scheduler issues no idle close
and no refresh precharge to its bank.

Read and write direction
------------------------

The scheduler enters write mode when the write-queue occupancy reaches the
high mark or when no read is ready and a write is. It leaves write mode when
the occupancy is at or below the low mark and also below the high mark, or
when no write is ready. It does not leave at the low mark while a write is
past the age cap and no read is. The high and low marks are ``WR_HIGH_MARK``
and ``WR_LOW_MARK``, both lowered by the amount by which ``WR_HIGH_MARK``
exceeds the depth of the write queue (the low mark no further than 0), so a
full write queue always reaches the high mark. Any pair of values is
allowed. With the low mark at or above the high mark, write mode ends as
soon as the occupancy falls below the high mark.

While a request of the other direction is past the age cap, the scheduler
counts the cycles of the current direction in which a column command issues
and the cycles in which the current direction has no column candidate. It
changes direction once that count reaches ``SWITCH_AFTER``, so a direction
that cannot issue never keeps a capped request waiting. The count restarts
at zero at every change of direction and in every cycle in which no request
of the other direction is past the cap.

After such a switch the scheduler keeps the new direction until every request
that was past the cap at the switch has had its column command. While a
request of the other direction is past the cap, that hold lasts at most 96
cycles from the switch, so requests piled on one bank cannot keep the other
direction waiting until the whole pile has issued.

A request that cannot issue because of a refresh neither turns nor holds the
direction. That is a request to a bank that a forced refresh is closing or
holds (see `Refresh`_), or to a bank that was refreshed less than tRFCpb
(all-bank mode tRFCab) cycles ago.
It does not count as ready or as past the cap for the rules above, and the
scheduler does not wait for it before it changes direction again.

Registers
=========

Registers are 32 bits wide at 4-byte aligned offsets of a 12-bit APB address
space. Bits not listed read as zero and ignore writes. No register has a read
side effect. Every register belongs to one commit class.

.. list-table:: Commit classes
   :header-rows: 1
   :widths: 14 86

   * - Class
     - Behaviour
   * - static
     - Written directly before initialization. Locked from the cycle
       ``INIT.START`` is accepted until the next core reset
   * - shadow
     - Writes go to a shadow copy and the logic uses an active copy. Reads
       return the shadow. ``COMMIT.GO`` copies shadows to actives at the safe
       point of the group (see below). ``INIT.START`` commits every shadow at
       once
   * - live
     - Acts on the logic when written
   * - status
     - Read-only
   * - command
     - Write-only bits that act once when written with 1. They read as zero

.. list-table:: Shadow groups and their safe points
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Safe point
   * - Scheduler, page, refresh, power, scrub (``SCHED``, ``AGE_CAP``,
       ``PAGE``, ``HIT_LIMIT``, ``REFRESH``, ``POWER``, ``SR_IDLE``,
       ``SCRUB``, ``SCRUB_INTERVAL``)
     - The next cycle boundary
   * - Inactive timing set and its mode-register table
     - At once
   * - Address map (``MAP_*``)
     - The first cycle in which no request is in flight between the host port
       and DRAM: no address accepted by the host port waits for the request
       pipeline, the request pipeline and both queues are empty, and no fill
       read, forward or scrub write-back is pending. ``AWREADY`` and
       ``ARREADY`` are held low from the commit request until then. An
       address accepted while the ``COMMIT.GO`` transfer is in progress may
       be served under either map, and one accepted after it completes is
       served under the new map. When the same commit selects the other
       timing set and waits for ``CTRL.SR_REQ`` to clear or for training to
       end, the hold starts only after that wait, and an address accepted
       before then is served under the old map. Commands already issued to
       DRAM finish at the addresses they were issued with
   * - Timing-set select (``TIMING_SEL``)
     - Runs the switch sequence when ``SEL`` differs from the active select
       (see `Timing-set and rate switch`_)

A group counts as changed when any of its registers was written since the last
commit, even with its old value. One commit changes every changed field in the
same cycle, so a commit that includes the address map or the timing-set select
waits for the latest safe point among its groups. ``STATUS.COMMIT_PENDING`` is
high from the ``COMMIT.GO`` write until that cycle, and ``INT_STATUS.COMMIT_DONE``
is set in it. After ``INIT.START`` the registers of the active timing set and
its mode-register table are locked while that set is active, and while a switch
runs both sets are locked.

An access returns ``PSLVERR`` and has no effect in these cases:

* the address is not in the map below, or ``apb_paddr[1:0]`` is not zero;
* a write to a status register;
* a write to a static register after ``INIT.START``;
* a write to a locked timing-set or mode-register-table register;
* a write to any shadow register, or to ``COMMIT``, while a commit is pending;
* ``COMMIT.GO`` before ``INIT.START``, or ``INIT.START`` a second time;
* ``SPARE_CMD`` while a sparing copy runs, with both bits set, or with
  ``COPY`` before initialization is done;
* ``BOOT.LAYERS_LOG2`` written with 0 or with a value above
  log2(``LAYERS_MAX``);
* ``TSn_LAT`` of either set written with ``RL`` below 2 or ``WL`` below 4;
* any transfer while the core is in reset (see `Clocks and resets`_).

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 20 14 56

   * - Offset
     - Register
     - Class
     - Purpose
   * - 0x000
     - ``PARAMS``
     - status
     - Build sizes
   * - 0x004
     - ``QUEUES``
     - status
     - Queue sizes
   * - 0x008
     - ``STATUS``
     - status
     - Controller state
   * - 0x00C
     - ``CTRL``
     - live
     - Software self-refresh request
   * - 0x010
     - ``INIT``
     - command
     - Start initialization
   * - 0x014
     - ``COMMIT``
     - command
     - Commit shadows
   * - 0x018
     - ``CLEAR``
     - command
     - Clear counters, pop or empty the error log
   * - 0x020
     - ``BOOT``
     - static
     - Layer count and organization
   * - 0x030, 0x034
     - ``REF_DEBT0``, ``REF_DEBT1``
     - status
     - Refresh debt per layer
   * - 0x040 to 0x060
     - ``MAP_*``
     - shadow
     - Address map
   * - 0x080 to 0x08C
     - ``SCHED``, ``AGE_CAP``, ``PAGE``, ``HIT_LIMIT``
     - shadow
     - Scheduler and page policy
   * - 0x0A0, 0x0A4, 0x0A8
     - ``REFRESH``, ``POWER``, ``SR_IDLE``
     - shadow
     - Refresh and power states
   * - 0x0B0, 0x0B4
     - ``SCRUB``, ``SCRUB_INTERVAL``
     - shadow
     - Patrol scrub
   * - 0x0C0
     - ``TIMING_SEL``
     - shadow
     - Timing-set select
   * - 0x100 to 0x120
     - ``TS0_*``
     - shadow
     - Timing set 0
   * - 0x140 to 0x160
     - ``TS1_*``
     - shadow
     - Timing set 1
   * - 0x200 to 0x21C
     - ``MR0_0`` to ``MR0_7``
     - shadow
     - Mode-register table of set 0
   * - 0x220 to 0x23C
     - ``MR1_0`` to ``MR1_7``
     - shadow
     - Mode-register table of set 1
   * - 0x300 to 0x314
     - ``SPARE_*``
     - live, status
     - Sparing table access
   * - 0x400 to 0x45C
     - performance counters
     - status
     - Cycles, slots, occupancy
   * - 0x480 to 0x498
     - ``ERR_*`` counters
     - status
     - Error counters
   * - 0x500, 0x504, 0x508
     - ``INT_STATUS``, ``INT_ENABLE``, ``INT_CLEAR``
     - status, live, command
     - Interrupts
   * - 0x600 to 0x60C
     - ``ERR_LOG_*``
     - status
     - Error log head

Control and status
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 18 8 42

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - 0x000
     - ``PARAMS``
     - 7:0
     - ``LAYERS_MAX``
     - 8
     - ``LAYERS_MAX`` parameter
   * -
     -
     - 15:8
     - ``BANKS_PER_LAYER``
     - 16
     - ``BANKS_PER_LAYER`` parameter
   * -
     -
     - 23:16
     - ``SPARE_ENTRIES``
     - 32
     - ``SPARE_ENTRIES`` parameter
   * - 0x004
     - ``QUEUES``
     - 7:0
     - ``RD_ENTRIES``
     - 64
     - ``RD_ENTRIES`` parameter
   * -
     -
     - 15:8
     - ``WR_ENTRIES``
     - 64
     - ``WR_ENTRIES`` parameter
   * - 0x008
     - ``STATUS``
     - 0
     - ``INIT_BUSY``
     - 0
     - Initialization sequence running
   * -
     -
     - 1
     - ``INIT_DONE``
     - 0
     - Initialization complete, AXI port open
   * -
     -
     - 2
     - ``COMMIT_PENDING``
     - 0
     - A commit waits for its safe point
   * -
     -
     - 3
     - ``SWITCH_BUSY``
     - 0
     - Timing-set switch in progress
   * -
     -
     - 4
     - ``TIMING_SEL``
     - 0
     - Active timing set
   * -
     -
     - 5
     - ``HALF_RATE``
     - 0
     - Active rate is half rate
   * -
     -
     - 6
     - ``POWER_DOWN``
     - 0
     - Channel is in power-down
   * -
     -
     - 7
     - ``SELF_REFRESH``
     - 0
     - Channel is in self-refresh
   * -
     -
     - 8
     - ``TRAINING``
     - 0
     - The stack is handed to the PHY for training
   * -
     -
     - 9
     - ``SPARE_BUSY``
     - 0
     - A sparing copy runs
   * - 0x00C
     - ``CTRL``
     - 0
     - ``SR_REQ``
     - 0
     - Hold the channel in self-refresh while set. Acts only after
       initialization
   * - 0x010
     - ``INIT``
     - 0
     - ``START``
     - 0
     - Commit every shadow, lock ``BOOT`` and start initialization
   * - 0x014
     - ``COMMIT``
     - 0
     - ``GO``
     - 0
     - Request a commit of the changed shadow groups
   * - 0x018
     - ``CLEAR``
     - 0
     - ``COUNTERS``
     - 0
     - Clear every counter at 0x400 to 0x498
   * -
     -
     - 1
     - ``LOG_POP``
     - 0
     - Drop the head entry of the error log
   * -
     -
     - 2
     - ``LOG_RESET``
     - 0
     - Empty the error log and clear ``ERR_LOG_STATUS.OVERFLOW``
   * - 0x020
     - ``BOOT``
     - 1:0
     - ``LAYERS_LOG2``
     - log2(``LAYERS_MAX``)
     - Layer count is ``2^LAYERS_LOG2`` (2, 4 or 8)
   * -
     -
     - 4
     - ``MERGED``
     - 0
     - Merged organization when set, independent when clear
   * - 0x030
     - ``REF_DEBT0``
     - 4:0, 12:8, 20:16, 28:24
     - ``LAYER0`` to ``LAYER3``
     - 0
     - Refresh debt of layers 0 to 3, two's complement. In the merged
       organization ``LAYER0`` holds the rank's debt
   * - 0x034
     - ``REF_DEBT1``
     - 4:0, 12:8, 20:16, 28:24
     - ``LAYER4`` to ``LAYER7``
     - 0
     - Refresh debt of layers 4 to 7

Address map
-----------

The block address is AXI address bits 39:6, so block bit ``k`` is address bit
``k + 6``. Each DRAM address bit has a 6-bit select. A select ``k`` from 0 to 33
takes block bit ``k``, and any other value (63 by convention) gives a constant
zero. An access whose block address is ``2^CAPACITY_LOG2`` or more is outside
the configured capacity and gets DECERR without a DRAM access. The map must
send no two blocks below the capacity to one DRAM location, or the results are
undefined. The controller ignores layer selects at or above ``LAYERS_LOG2``,
all layer selects in the merged organization, and selects of bank bits that
the build does not have (they read zero). The reset value maps eight
independent layers of 16 banks, 65,536 rows and 64 columns.

.. list-table::
   :header-rows: 1
   :widths: 10 14 14 18 10 34

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - 0x040
     - ``MAP_CAPACITY``
     - 5:0
     - ``CAPACITY_LOG2``
     - 29
     - Capacity is ``2^CAPACITY_LOG2`` blocks of 64 bytes
   * - 0x044
     - ``MAP_LAYER``
     - 5:0, 13:8, 21:16
     - ``LAYER0`` to ``LAYER2``
     - 0, 1, 2
     - Selects of layer bits 0 to 2
   * - 0x048
     - ``MAP_BANK``
     - 5:0, 13:8
     - ``BG0``, ``BG1``
     - 3, 4
     - Selects of bank-group bits 0 and 1
   * -
     -
     - 21:16, 29:24
     - ``BA0``, ``BA1``
     - 5, 6
     - Selects of bank-in-group bits 0 and 1
   * - 0x04C
     - ``MAP_COL0``
     - 5:0, 13:8, 21:16, 29:24
     - ``COL0`` to ``COL3``
     - 7 to 10
     - Selects of column bits 0 to 3
   * - 0x050
     - ``MAP_COL1``
     - 5:0, 13:8
     - ``COL4``, ``COL5``
     - 11, 12
     - Selects of column bits 4 and 5
   * - 0x054
     - ``MAP_ROW0``
     - 5:0, 13:8, 21:16, 29:24
     - ``ROW0`` to ``ROW3``
     - 13 to 16
     - Selects of row bits 0 to 3
   * - 0x058
     - ``MAP_ROW1``
     - as ``MAP_ROW0``
     - ``ROW4`` to ``ROW7``
     - 17 to 20
     - Selects of row bits 4 to 7
   * - 0x05C
     - ``MAP_ROW2``
     - as ``MAP_ROW0``
     - ``ROW8`` to ``ROW11``
     - 21 to 24
     - Selects of row bits 8 to 11
   * - 0x060
     - ``MAP_ROW3``
     - as ``MAP_ROW0``
     - ``ROW12`` to ``ROW15``
     - 25 to 28
     - Selects of row bits 12 to 15

Scheduler, refresh, power and scrub
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 14 8 18 8 42

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - 0x080
     - ``SCHED``
     - 0
     - ``IN_ORDER``
     - 0
     - Only the oldest entry of the current direction may issue, instead of
       first-ready FCFS
   * -
     -
     - 14:8
     - ``WR_HIGH_MARK``
     - 48
     - Enter write mode at this write-queue occupancy
   * -
     -
     - 22:16
     - ``WR_LOW_MARK``
     - 16
     - Leave write mode at this occupancy
   * -
     -
     - 27:24
     - ``SWITCH_AFTER``
     - 4
     - Counted cycles (a column command, or no column candidate) still
       allowed in the current direction once an entry of the other direction
       is past the age cap (see `Read and write direction`_)
   * -
     -
     - 31:28
     - ``QOS_THRESHOLD``
     - 8
     - ``axi_*qos`` at or above this value is high class
   * - 0x084
     - ``AGE_CAP``
     - 11:0
     - ``AGE_CAP``
     - 328
     - Age in cycles at which an entry is past the cap and goes first (see
       `Request age`_). Zero disables the cap
   * - 0x088
     - ``PAGE``
     - 7:0
     - ``PAGE_IDLE``
     - 16
     - Cycles an open row with no queued hit stays open. Zero gives a closed
       page (auto-precharge on every column command)
   * - 0x08C
     - ``HIT_LIMIT``
     - 5:0
     - ``HIT_LIMIT``
     - 2
     - Row hits that a bank may serve ahead of an older request of the same
       queue that waits for that bank with another row (see `Bank policy`_).
       Zero disables the limit
   * - 0x0A0
     - ``REFRESH``
     - 0
     - ``ENABLE``
     - 1
     - Refresh timers run
   * -
     -
     - 1
     - ``ALL_BANK``
     - 0
     - All-bank instead of per-bank refresh
   * - 0x0A4
     - ``POWER``
     - 0
     - ``PD_ENABLE``
     - 0
     - Enter power-down when idle
   * -
     -
     - 1
     - ``SR_ENABLE``
     - 0
     - Enter self-refresh when idle
   * -
     -
     - 25:16
     - ``PD_IDLE``
     - 32
     - Idle cycles before power-down
   * - 0x0A8
     - ``SR_IDLE``
     - 15:0
     - ``SR_IDLE``
     - 4096
     - Idle cycles before self-refresh
   * - 0x0B0
     - ``SCRUB``
     - 0
     - ``ENABLE``
     - 0
     - Patrol scrub runs
   * - 0x0B4
     - ``SCRUB_INTERVAL``
     - 19:0
     - ``INTERVAL``
     - 16384
     - Cycles between scrub reads, minus one
   * - 0x0C0
     - ``TIMING_SEL``
     - 0
     - ``SEL``
     - 0
     - Timing set used after the next commit

The patrol scrub walks the block addresses from 0 to ``2^CAPACITY_LOG2 - 1``
and wraps. It issues a read ``INTERVAL`` + 1 cycles after the previous one, or
in the cycle after the previous line is done if that is later.

Request age
~~~~~~~~~~~

The age of a host request counts from its AXI handshake, not from its entry
into the queue. A request that is held in the host port or in the request
pipeline while its queue is full therefore ages as it waits.

* A read access counts from the AR handshake of its burst.
* A write access counts from the later of its burst's AW handshake and the
  handshake of the W beat that completes the access. Time in which the host
  withholds W data is not counted.
* Scrub and copy requests count from the cycle they enter their queue.

In the cycle a host request enters its queue its age is the number of cycles
since its handshake cycle, saturating at 4095, and the age then rises by one
every cycle. A host request whose age on entry is already at or above
``AGE_CAP`` is past the cap from its first cycle in the queue.

Default age cap and hit limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reset values of ``AGE_CAP`` and ``HIT_LIMIT`` are derived below from the
queue depth and the set 0 defaults, so that no request waits longer than
``AGE_CAP`` + 64 cycles (392) while the requests ahead of it are those that
the wait budget counts and its bank keeps up with the requests sent to it.
Under random traffic the bound holds only in two cases of the table below,
both with four independent layers: writes alone, and the balanced mix, which
leaves both queues well below full. With merged layers no random traffic of
the table keeps the bound. With four independent layers the mixed traffic of
the table misses it on every seed, with about 53 reads and 55 writes queued
on average, and so does ``wait_bound_random_indep4`` with 64 reads and 64
writes open.

In the table every access is one full 64-byte line to a uniformly random
line, 20 % of the requests are at high QoS, every register is at its reset
value, every valid and ready is high, and each run lasts 30,000 cycles. The
mean occupancies are ``RD_OCC_SUM`` and ``WR_OCC_SUM`` over ``CYCLES``. Only
the balanced traffic is a test of ``make test``
(``wait_bound_random_indep4_balanced``). The other rows come from traffic
loops outside the testbench's test list, run on the same testbench (its
boot, scoreboard, stack model and wait watch) at the top-level ports, over
the number of seeds that each row gives.

.. list-table:: Worst wait under random traffic at the reset values, in cycles
   :header-rows: 1
   :widths: 36 16 18 30

   * - Traffic
     - Organization
     - Mean reads and writes queued
     - Worst wait
   * - Writes alone, a new write in every cycle in which fewer than 64
       writes await their B
     - 2 merged
     - 0 and 63.1
     - 369 to 427, above 392 on 5 of 12 seeds
   * - Same
     - 4 merged
     - 0 and 63.1
     - 369 to 427, above 392 on 5 of 12 seeds
   * - Same
     - 8 merged
     - 0 and 63.1
     - 363 to 448, above 392 on 5 of 12 seeds
   * - Same
     - 4 independent
     - 0 and 61.5
     - 293 to 347 over 12 seeds
   * - Mixed, a direction drawn with equal chance in every cycle and a line
       sent in it while fewer than 64 of that direction are open
     - 4 merged
     - 60.4 and 63.5
     - 581 to 714, above 392 on every one of 12 seeds
   * - Same
     - 4 independent
     - 52.5 and 55.0
     - 430 to 498, above 392 on every one of 12 seeds
   * - Balanced, a direction drawn with equal chance and held until a line
       of it is sent, so half reads and half writes with at most 64 of each
       open
     - 4 independent
     - 38.3 to 39.2 and 30.8 to 31.4
     - 355 to 367 over 10 seeds
   * - Same
     - 4 merged
     - 60.4 to 60.5 and 53.9 to 56.0
     - 567 to 614, above 392 on every one of 6 seeds

The age cap alone cannot give that bound. Requests that miss in one bank while
another request streams hits to its open row are all held until they pass the
cap, and they are then served one per tRC. ``HIT_LIMIT`` stops that pile-up.
Once a request waits for a bank with another row, at most ``HIT_LIMIT`` hits
that are younger than it issue to that bank before its precharge, and hits
that are older than it count among the requests ahead of it. The limit is the
number of column commands to one bank that fit in one tRC, so the hits let
through cost a waiting miss no more than one more row cycle. From the limit to
the bank's next ACT, QoS does not rank its requests, so that ACT goes to the
oldest waiting request and not back to a younger high-QoS hit. With the limit
in place, and while its bank keeps up with the requests sent to it, a request
is served within the time the requests ahead of it take at the channel's
service rate, and ``AGE_CAP`` is set so that this time is at
most ``AGE_CAP`` + 64.

The service rate under random traffic is one access per cycle in the
independent organization, where the column slot is the bottleneck, and one
access per tFAW / 4 cycles in the merged organization, where every activate
goes to one rank and tFAW allows four per window. The requests ahead of a
request are the 63 older entries of its own queue and one batch of the other
direction between the write watermarks (``WR_HIGH_MARK`` - ``WR_LOW_MARK`` =
32), with a turnaround on each side of the batch. One all-bank refresh, a
precharge of every bank and tRFCab, may fall in the wait. The request then
lets through its bank's hits, closes the open row (WL + D + tWR after a write,
the longer case), and activates its own row. The request path from the AXI
handshake to the queue takes 3 cycles, and the scheduler's two stages and the
issue register take 3 more.

The requests that the age cap catches (a saturating stream of the other
direction, a high-QoS stream to other banks) wait after the cap only for the
forced switch after ``SWITCH_AFTER`` counted cycles, the turnaround, the
close of the open row, tFAW and tRCD. A forced refresh adds nothing to that
when the requests of its snapshot take their column commands within its serve
window (see `Refresh`_). That residual must fit in 64 cycles.

In the table, D is the burst span and C is the spacing of column commands to
one bank (4 L / B cycles for an independent layer, tCCD_L for the merged
rank). The turnaround is the longer of a write after a read (RL - WL + D + 1)
and a read after a write (WL + D + tWTR_L).

.. list-table:: Wait budget at the set 0 defaults, in cycles
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Term
     - 4 independent
     - 8 independent
     - 4 merged
     - 8 merged
   * - Burst span D, column spacing C
     - 3, 4
     - 7, 8
     - 0, 2
     - 0, 2
   * - Hit limit, tRC / C rounded down
     - 4
     - 2
     - 8
     - 8
   * - Request path and scheduler pipeline
     - 6
     - 6
     - 6
     - 6
   * - 95 requests ahead at the service rate
     - 95
     - 95
     - 238
     - 238
   * - Two turnarounds, 2 (WL + D + tWTR_L)
     - 24
     - 32
     - 18
     - 18
   * - All-bank refresh, tRP + tRFCab
     - 92
     - 92
     - 92
     - 92
   * - Hits let through, hit limit x C
     - 16
     - 16
     - 16
     - 16
   * - Own row, WL + D + tWR + tRP + tRCD, and the wait for the layer's slot
     - 24
     - 29
     - 21
     - 22
   * - Longest wait
     - 257
     - 270
     - 391
     - 392
   * - Smallest age cap, longest wait - 64
     - 193
     - 206
     - 327
     - 328
   * - Wait after the cap: 3 + ``SWITCH_AFTER`` + turnaround + WL + D + tWR
       + tFAW + tRCD + slot
     - 48
     - 57
     - 42
     - 43

One reset value serves the four organizations of the table, so ``AGE_CAP`` resets to the
largest of the smallest age caps (328) and ``HIT_LIMIT`` to the smallest hit
limit (2). For one organization you can raise ``HIT_LIMIT`` and lower
``AGE_CAP`` to the values in its column and keep the budget. The wait after
the cap stays within 64 cycles in every organization while a request is the
only one of its bank past the cap. Requests of one bank that are past the cap
together are served one row cycle for each row among them, and the budget
has no term for that.

The budget has no term for requests of both directions past the cap at once.
That happens when one bank takes more requests than it can serve, for example
the mirrored writes of a live row copy, which go to two rows of one bank. A
request past the cap can then also wait for the owed hold of the other
direction (96 cycles) and a turnaround, and a request in the pile waits for
the requests of its bank ahead of it, one row cycle for every ``HIT_LIMIT``
of them. A lower ``AGE_CAP`` does not shorten either wait, because it only
puts more requests past the cap. The reset values are therefore not derived
for that case, and the row-sparing test (see `Performance targets`_) measures
it.

With merged layers, random traffic that keeps the write queue full exceeds
the budget. A request can then have up to 127 requests ahead of it, the 63 older entries of
its own queue and the 64 of the other, and with writes alone a write waits
for the older misses to its own bank at one row cycle each rather than at the
channel's service rate. In the merged runs of writes alone that missed the
bound, the bank of the worst write takes 14 to 18 activates during its wait,
one every 22 to 28 cycles, each for a single write. With four merged layers
the test ``sparing_random_merged4`` measures a wait of 585 cycles under
uniformly random traffic with 64 requests open, ``WR_HIGH_MARK`` 64 and
``WR_LOW_MARK`` 32, and the write queue full while a row is copied live. With four independent layers and 64 reads and 64
writes open the test ``wait_bound_random_indep4`` measures 459 to 487 cycles.
In the mixed traffic of the table with four independent layers, 11 of the 12
worst waits include a forced refresh of the request's bank.

The mixed traffic with 1 % of it on a row that is copied live, the condition
of the row-sparing target in `Performance targets`_, gives worst waits of 488
to 514 cycles during the copy with four independent layers
(``sparing_mixed_indep4``) and 638 to 642 cycles with four merged layers
(``sparing_mixed_merged4``), so the design misses that target under this
traffic. Writes that wait at the host port refill the write queue as fast as
it drains, so the occupancy stays above ``WR_HIGH_MARK``, write mode ends at
the low mark almost never, and reads are served mostly after age switches.
Both directions then have requests past the cap, and the direction turns
every few tens of cycles.

Capacity of one bank for one row
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The wait bound holds only while the bank of a busy row keeps up with the
requests sent to it. During a live copy that bank serves two rows in turn,
because every write to a copied column is also written to the spare row in
the same bank. A bank with one hot row and misses to its other rows
alternates in the same way without a copy.

Take a round of such a bank to be one visit to each row, one visit in each
direction, with n column commands per visit. Each visit opens its row once,
so the round lasts at least 2 tRC. Its column commands are C apart and the
bus turns around twice, so it also lasts at least 2 n C + T\ :sub:`rw` +
T\ :sub:`wr`, where T\ :sub:`rw` is the write-after-read turnaround of the
wait budget above and T\ :sub:`wr` the read-after-write one. The bank then serves
K(n) = 2 n / max(2 tRC, 2 n C + T\ :sub:`rw` + T\ :sub:`wr`) column commands
per cycle.

* The DRAM's capacity allows any number of hits per visit. As n grows, tRC
  and the turnarounds are spread over more column commands, and K(n) tends to
  1/C, the column rate of one bank. In the independent organization that is
  also the slot rate of the layer.
* The design's capacity is K(``HIT_LIMIT``), because while requests wait for
  both rows, the limit ends every visit.

The share f of all requests that may go to one row follows from K. The other
requests are served at the service rate R of the wait budget (one per cycle
independent, one per tFAW / 4 cycles merged), so the row receives
f R / (1 - f) requests per cycle. A mirrored write costs two column commands,
so with a share w of writes among the row's requests the bank needs 1 + w
column commands per request, and f = K / (K + (1 + w) R). The table gives f
for w = 0.5 with the mirror and without it (w = 0). The copy's own 64 reads
and 64 writes are left out.

.. list-table:: Capacity of one bank for one row at the set 0 defaults
   :header-rows: 1
   :widths: 46 27 27

   * - Figure
     - 4 independent
     - 4 merged
   * - Column spacing C, burst span D
     - 4, 3
     - 2, 0
   * - Turnarounds T\ :sub:`rw` + T\ :sub:`wr`
     - 10 + 12 = 22
     - 7 + 9 = 16
   * - Service rate R, per cycle
     - 1
     - 0.4
   * - DRAM capacity 1/C, per cycle
     - 0.250
     - 0.500
   * - DRAM share without and with the mirror
     - 20.0 %, 14.3 %
     - 55.6 %, 45.5 %
   * - Design capacity at ``HIT_LIMIT`` 2 (reset value), round
     - 0.105, 38 cycles
     - 0.125, 32 cycles
   * - Design share without and with the mirror
     - 9.5 %, 6.6 %
     - 23.8 %, 17.2 %
   * - Design capacity at the organization's ``HIT_LIMIT`` (4 and 8), round
     - 0.148, 54 cycles
     - 0.333, 48 cycles
   * - Design share without and with the mirror
     - 12.9 %, 9.0 %
     - 45.5 %, 35.7 %

Above the DRAM's share the bank falls behind whatever the scheduler does, so
no request bound can be kept there. Below it, the wait bound must hold at the
organization's ``AGE_CAP`` and ``HIT_LIMIT`` from the wait budget. With the
reset values it can be missed between the design's share and the DRAM's. It
is also missed below the design's share, with no row taking more than its
share of random traffic, where that traffic keeps the write queue full (see
`Default age cap and hit limit`_).

Timing sets and mode-register tables
------------------------------------

Timing set ``n`` (0 or 1) sits at ``0x100 + 0x40 n``. The reset values are
those of `Default timing sets`_. ``TSn_ROW`` and the other names below mean
the register of set ``n``.

.. list-table::
   :header-rows: 1
   :widths: 12 16 12 20 40

   * - Offset in set
     - Register
     - Bits
     - Field
     - Meaning
   * - 0x00
     - ``TSn_ROW``
     - 7:0, 15:8, 23:16, 31:24
     - ``T_RCD``, ``T_RP``, ``T_RAS``, ``T_RC``
     - Row timings, cycles
   * - 0x04
     - ``TSn_ACT``
     - 7:0, 15:8, 23:16
     - ``T_RRD_S``, ``T_RRD_L``, ``T_FAW``
     - Activate spacing, cycles
   * - 0x08
     - ``TSn_COL``
     - 7:0, 15:8, 23:16, 31:24
     - ``T_CCD_S``, ``T_CCD_L``, ``T_RTP``, ``T_WR``
     - Column timings, cycles
   * - 0x0C
     - ``TSn_TURN``
     - 7:0, 15:8, 19:16, 27:24
     - ``T_WTR_S``, ``T_WTR_L``, ``GAP_RW``, ``GAP_WR``
     - Write-to-read cycles, direction gaps in slots
   * - 0x10
     - ``TSn_LAT``
     - 5:0, 13:8, 16
     - ``RL``, ``WL``, ``HALF_RATE``
     - Latencies in cycles, rate of the set. ``RL`` takes 2 to 63 and ``WL``
       4 to 63, and ``WL`` may equal or exceed ``RL``
   * - 0x14
     - ``TSn_REFI``
     - 15:0
     - ``T_REFI``
     - Refresh interval of a layer, cycles
   * - 0x18
     - ``TSn_RFC``
     - 9:0, 25:16
     - ``T_RFCPB``, ``T_RFCAB``
     - Refresh cycle times
   * - 0x1C
     - ``TSn_PWR``
     - 7:0, 15:8, 23:16
     - ``T_XP``, ``T_CKE``, ``T_MRD``
     - Power-down exit, power-down residency, mode-register write
   * - 0x20
     - ``TSn_SREF``
     - 9:0, 25:16
     - ``T_XS``, ``T_CKESR``
     - Self-refresh exit, self-refresh residency

The mode-register table of set ``n`` has eight entries at
``0x200 + 0x20 n + 4 i``. The controller writes every enabled entry, in index
order, during initialization with that set selected and during a switch to
that set.

.. list-table::
   :header-rows: 1
   :widths: 16 10 14 8 52

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``MRn_i``
     - 7:0
     - ``DATA``
     - 0
     - Value for ``phy_row_mr_data``
   * -
     - 15:8
     - ``ADDR``
     - 0
     - Value for ``phy_row_mr_addr``
   * -
     - 16
     - ``ENABLE``
     - 0
     - Entry is written

Sparing table
-------------

The table has ``SPARE_ENTRIES`` entries. A valid entry sends every access to
row ``ROW`` of bank ``BANK`` in layer ``LAYER`` to row ``SPARE_ROW`` of the same
bank and layer. In the merged organization ``LAYER`` is ignored. You stage an
entry in ``SPARE_TARGET`` and ``SPARE_ROWS`` and then either write it into the
table at once (``SPARE_CMD.WRITE``) or copy the row live and swap
(``SPARE_CMD.COPY``, see `Live row sparing`_). A direct write is not ordered
against traffic, so use it before initialization, or to change an entry whose
rows have no traffic.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 16 8 40

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - 0x300
     - ``SPARE_INDEX``
     - 4:0
     - ``INDEX``
     - 0
     - Table entry for the commands and the read-back registers
   * - 0x304
     - ``SPARE_TARGET``
     - 2:0
     - ``LAYER``
     - 0
     - Staged layer
   * -
     -
     - 7:4
     - ``BANK``
     - 0
     - Staged bank
   * -
     -
     - 31
     - ``VALID``
     - 0
     - Staged valid bit, used by ``WRITE``
   * - 0x308
     - ``SPARE_ROWS``
     - 15:0
     - ``ROW``
     - 0
     - Staged failing row
   * -
     -
     - 31:16
     - ``SPARE_ROW``
     - 0
     - Staged spare row
   * - 0x30C
     - ``SPARE_CMD``
     - 0
     - ``WRITE``
     - 0
     - Write the staged entry into entry ``INDEX`` at once
   * -
     -
     - 1
     - ``COPY``
     - 0
     - Copy the staged row to the staged spare row and then make entry
       ``INDEX`` valid with it
   * - 0x310
     - ``SPARE_READ_TARGET``
     - as ``SPARE_TARGET``
     - ``LAYER``, ``BANK``, ``VALID``
     - 0
     - Entry ``INDEX`` of the table
   * - 0x314
     - ``SPARE_READ_ROWS``
     - as ``SPARE_ROWS``
     - ``ROW``, ``SPARE_ROW``
     - 0
     - Entry ``INDEX`` of the table

Counters
--------

Every counter is 32 bits, counts from the end of the core reset, saturates at
its maximum, and returns to zero on ``CLEAR.COUNTERS``. Error counters count
events, one per line access (see `Errors`_).

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 60

   * - Offset
     - Register
     - Bits
     - Meaning
   * - 0x400
     - ``CYCLES``
     - 31:0
     - Core cycles
   * - 0x404
     - ``SLOTS``
     - 31:0
     - Data slots that passed on the bus, ``B`` per cycle while frames run.
       Each layer owns ``SLOTS / L`` of them over whole frames
   * - 0x408
     - ``RD_OCC``
     - 6:0, 22:16
     - ``NOW`` read-queue occupancy, ``MAX`` highest since clear
   * - 0x40C
     - ``WR_OCC``
     - 6:0, 22:16
     - As ``RD_OCC`` for the write queue
   * - 0x410
     - ``RD_OCC_SUM``
     - 31:0
     - Sum of the read-queue occupancy over cycles
   * - 0x414
     - ``WR_OCC_SUM``
     - 31:0
     - Sum of the write-queue occupancy over cycles
   * - 0x440 + 4l
     - ``SLOT_DATA_l``
     - 31:0
     - Slots of layer ``l`` (0 to 7) that carried a read or write beat
   * - 0x480
     - ``ERR_CE``
     - 31:0
     - Host, fill and copy reads with a corrected word
   * - 0x484
     - ``ERR_UE``
     - 31:0
     - Host, fill and copy reads with an uncorrectable word
   * - 0x488
     - ``ERR_PHY``
     - 31:0
     - PHY data errors
   * - 0x48C
     - ``ERR_POISON``
     - 31:0
     - Host reads that returned a poisoned word
   * - 0x490
     - ``ERR_SCRUB_CE``
     - 31:0
     - Scrub reads with a corrected word
   * - 0x494
     - ``ERR_SCRUB_UE``
     - 31:0
     - Scrub reads with an uncorrectable word
   * - 0x498
     - ``ERR_DECERR``
     - 31:0
     - Accesses answered with DECERR

The slot use of layer ``l`` is ``SLOT_DATA_l x L / SLOTS``.

Interrupts
----------

``INT_STATUS``, ``INT_ENABLE`` and ``INT_CLEAR`` share one bit layout. A status
bit is set by its event and stays set until software writes 1 to the same bit
of ``INT_CLEAR``. An event in the same cycle as the clear wins. ``irq`` is high
while ``INT_STATUS & INT_ENABLE`` is not zero. Both reset to zero.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Field
     - Set when
   * - 0
     - ``INIT_DONE``
     - Initialization completes
   * - 1
     - ``COMMIT_DONE``
     - A commit (including a switch) has taken effect
   * - 2
     - ``SPARE_DONE``
     - A sparing copy has swapped its table entry
   * - 3
     - ``CE``
     - An event of kind CE or SCRUB_CE is logged
   * - 4
     - ``UE``
     - An event of kind UE, SCRUB_UE or POISON is logged
   * - 5
     - ``PHY_ERR``
     - An event of kind PHY is logged
   * - 6
     - ``LOG_OVERFLOW``
     - An event finds the error log full
   * - 7
     - ``RETRAIN_DONE``
     - Training requested by the PHY has finished

The offsets are 0x500 (``INT_STATUS``, status), 0x504 (``INT_ENABLE``, live,
read and write) and 0x508 (``INT_CLEAR``, command).

Error log
---------

The log is a queue of 8 entries. Every error event (see `Errors`_) appends one
entry. When the log is full the event is dropped from the log (it is still
counted) and ``OVERFLOW`` is set. The registers below show the oldest entry,
and read as zero when the log is empty.

The address fields hold the DRAM location that the read accessed, after the
sparing lookup. This holds for scrub reads as for host, fill and copy reads, so
an error found by the scrubber in a spared line is logged with the spare row
that was read. The log does not hold the system address.

.. list-table::
   :header-rows: 1
   :widths: 10 18 10 14 48

   * - Offset
     - Register
     - Bits
     - Field
     - Meaning
   * - 0x600
     - ``ERR_LOG_STATUS``
     - 3:0
     - ``COUNT``
     - Entries held, 0 to 8
   * -
     -
     - 8
     - ``OVERFLOW``
     - An event was dropped since the last ``CLEAR.LOG_RESET``
   * - 0x604
     - ``ERR_LOG_INFO``
     - 2:0
     - ``KIND``
     - CE 1, UE 2, PHY 3, POISON 4, SCRUB_CE 5, SCRUB_UE 6
   * -
     -
     - 15:8
     - ``WORDS``
     - Words of the line with this kind of error, bit ``w`` for word ``w``
   * - 0x608
     - ``ERR_LOG_ADDR``
     - 2:0
     - ``LAYER``
     - Layer of the access (0 when merged)
   * -
     -
     - 7:4
     - ``BANK``
     - Bank of the access
   * -
     -
     - 13:8
     - ``COL``
     - Column of the access
   * - 0x60C
     - ``ERR_LOG_ROW``
     - 15:0
     - ``ROW``
     - Row accessed, the spare row where the access was spared

Ordering
========

Memory order
------------

Every access (one 64-byte line of a burst, see `AXI4 slave`_) takes one place
in a single total order, the memory order, when it leaves the request
pipeline. The order of places is the order in which accesses move from the
request pipeline into the queues. Host reads and writes, fill reads, scrub reads and write-backs, and
copy reads and writes all take places in it. Accesses that get DECERR take no
place. The places obey these rules:

#. Host write accesses take places in AW handshake order, and the accesses of
   one burst in beat order.
#. Host read accesses take places in AR handshake order, and the accesses of
   one burst in beat order.
#. A write access takes its place after its AW handshake and the W beats that
   carry its bytes, and before the B handshake of its burst.
#. A read access takes its place after its AR handshake and before the first R
   beat that it serves.

Reads and writes interleave in any order that these rules allow.

Each 64-bit word of a line holds either eight data bytes or the poisoned
state. A write changes exactly its strobed bytes:

* a word with all eight strobes set takes the new bytes and leaves the
  poisoned state;
* a word with no strobe set is unchanged, and the controller masks it at the
  PHY;
* a word with some strobes set takes the new bytes and keeps its other bytes,
  unless the word was poisoned or uncorrectable at the write's place, in which
  case it is poisoned.

A read returns, for every word of its line, the state left by the writes
before it in memory order. A line with a poisoned or uncorrectable word is
returned with SLVERR (see `Errors`_). A line that was never written after a
core reset has undefined contents and status.

What the ports allow
--------------------

For a reference model, number the host write accesses to one line from 1 in
memory order, which is their AW order. For a read access ``r`` of that line let

* ``lo`` be the highest number of a write whose burst's B handshake came in a
  cycle before the AR handshake of ``r``, or 0 if there is none;
* ``hi`` be the highest number of a write whose W beats for the line had all
  been handshaken in a cycle before the R handshake of the beat that ``r``
  serves, or 0 if there is none.

The allowed results of ``r`` are the line states after the first ``k`` writes,
for every ``k`` from ``lo`` to ``hi``. So a read whose AR handshake follows a
write's B handshake returns that write's data, and a read that overlaps a write
returns either the whole old line or the whole new line, never a mix. In
addition, two reads take places in AR order, so a later read never sees an
older state of the line than an earlier read. A model that checks only the
``lo`` to ``hi`` range accepts a superset of the allowed behaviour.

Meeting points
--------------

The table gives the outcome wherever two requests meet on one address or
resource. Every outcome follows from the memory order above, and none changes
the set of allowed read results.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Outcome
   * - Write after write, same line
     - Bytes are applied in AW order. A write may merge byte by byte into an
       older write still queued for the line. Merging is invisible at the ports
   * - Read after write, same line
     - The read returns the line with every older write applied, whether those
       writes are still queued or not. A read that matches a queued write is
       served from the write queue and never goes to DRAM
   * - Read after a write entry with unstrobed or partly strobed words
     - The entry first completes its line from the stored data (a fill), then
       forwards. The read sees, for every byte the write did not strobe, its
       value after the older writes. The write still masks its unstrobed words
       at the PHY
   * - Write after read, same line
     - The read returns the old line. The write never overtakes it
   * - Partial write (fill read)
     - The fill supplies the bytes of partly strobed words that no write in
       the entry strobed, with their value after every older write, queued or
       in DRAM. A fill that finds an uncorrectable word poisons that word of
       the entry (see `ECC`_)
   * - Poisoned word
     - Every later read of the word, forwarded or from DRAM, returns SLVERR
       until a write strobes all eight bytes of the word. Copies and
       write-backs carry the poison along
   * - Scrub read and write-back
     - A scrub read that meets a queued write to its line is dropped. A scrub
       read that finds correctable words writes back only those words,
       corrected, unless a write to the line took its place after the scrub
       read, in which case the write-back is dropped. Scrub never changes what
       a read may return. It only removes single-bit errors from DRAM
   * - Copy read and copy write (live sparing)
     - A copy read sees every older write to its line, queued or in DRAM. The
       copy write writes the corrected line to the spare row, with
       uncorrectable words poisoned
   * - Host write to the row being copied
     - A column already copied is written to both rows (mirror). A column with
       a copy in flight is written to the source row and its copy restarts
       after the write. A column not yet reached is written to the source row
       only. After four restarts of one column, further writes to that column
       are held at the sparing stage until its copy completes, and host
       requests behind a held write wait too
   * - Copy request behind a held write
     - Copy-engine requests bypass the held write, so the copy that releases it
       always proceeds. Host requests keep their order
   * - Full queue
     - A read waits only for a free read entry and a write only for a free
       write entry. A request whose queue is full is held at the output of the
       request pipeline. One request of the other direction may then take its
       place ahead of the held one, but only when the two touch different lines
       (a mirrored write touches its line in both rows). Such requests pass
       one at a time until the held request's queue reports a free entry in a
       cycle in which it takes no other request of that direction, and from
       the next cycle on the held request is offered until it is taken. A
       request to the held
       request's line waits behind it, so a copy read never overtakes an older
       host write to its line. Requests of one direction never overtake each
       other
   * - Swap
     - The sparing entry becomes valid in the cycle after the copy writes of
       all columns have taken their places. Every access that takes a place after that cycle goes
       to the spare row, every access before it to the source row. No read
       returns stale data across the swap
   * - Timing-set switch, training, power states
     - Queued requests stay queued and keep their order. Nothing is lost or
       duplicated
   * - Address-map commit
     - Takes effect with the queues and pipeline empty. Data written under the
       old map stays where the old map put it, so a reference model that does
       not model the map treats every line as undefined after a map change
   * - Different lines
     - Free. Only the AXI ID rules below relate their responses
   * - R channel
     - R beats of one ID return in AR order, and the beats of a burst in order.
       Beats of different IDs may interleave in any order, down to single
       beats
   * - B channel
     - B responses of one ID return in AW order. Responses of different IDs
       may return in any order

Bit flips that the stack model makes in stored data take their place in memory
order when they are made. To keep the expected result exact, flip bits only in
lines that have no access in flight. A word with one flipped bit may be
cleaned by a scrub write-back at any time, so until the word is written the
reference model must accept it as either flipped or clean. This applies to the
error reports as well as to the data. A CE or SCRUB_CE event of a read must
mark every flipped word of its line that no write-back can have cleaned, and
may mark or leave out each word that one can have cleaned. When every
corrected word of the line is of the second kind, the event may be missing.
The data returned is the same in both cases.

Scrub write-back and newer writes
---------------------------------

A scrub write-back never changes a byte that a write placed after the scrub
read has written. It only rewrites corrected words with the value that the
scrub read returned, and that value is still the current one when the
write-back takes its place. This follows from five properties of the design:

#. The scrubber has at most one line in flight. It sends the write-back only
   after the read has completed.
#. A scrub read that meets an unissued write entry of its line is dropped, and
   no write-back follows. Every write placed before the scrub read has
   therefore issued its WR command before the scrub read can issue its RD, and
   the read returns the line with those writes applied.
#. The queue keeps the DRAM address of the scrub read in flight. Every write
   that enters the queue after the scrub read to that address marks it. This
   includes host writes, both halves of a mirror write, and copy writes. At
   most one request enters the queue per cycle, so no write is missed. The
   write-back is dropped when the address is marked, or when its own DRAM
   address differs from the one the read used. The queue forgets the address
   once the write-back has entered, so a write-back with no scrub read in
   flight is dropped as well.
#. An address-map commit waits until the scrubber has no line in flight. A
   swap of a sparing entry between the read and the write-back sends the
   write-back to the spare row, so its address differs and it is dropped. A
   write-back to a row whose copy is running is dropped at the sparing stage.
#. A write-back that enters the queue takes its place ahead of every later
   write. A later write merges into its entry byte by byte, or takes a newer
   entry that waits until the write-back has issued.

So when a write-back is written, no write has taken a place between the scrub
read and the write-back, and the words it carries equal the line's current
data with the flipped bit corrected.

Rules settled by the ordering models
------------------------------------

The two Murphi models of the request pipeline and queues settled these rules.
Each is part of the specification, and each counterexample the models found
is a directed test.

#. A read matches only write entries whose write command has not issued.
   Otherwise it goes to DRAM behind the issued writes.
#. A read that matches an entry already selected for its write command goes
   to DRAM behind that write, which issues in the next cycle.
#. An entry closed by a forward or by selection never reopens to merging.
#. An entry is freed only when its write has issued, no forward pins it and
   no fill is pending.
#. An entry fills when a strobed word is partial, or when a read pins it while
   bytes are missing. The fill supplies only the missing bytes, and the word
   mask at the PHY stays as the host wrote it.
#. A fill read counts as a read for the write-after-read rule. A newer write
   entry of the line waits until that fill has read its data.
#. A fill that finds an uncorrectable word poisons that word unless one write
   of the entry strobed the whole word. Only a write covering the whole word
   clears the poison, and bytes merged into a poisoned word stay poisoned.
#. Copy requests carry their column's restart count. A stale copy write is
   dropped at the sparing stage, and stale copy data is dropped by the copy
   engine.
#. The sparing stage owns each column's copy state and updates it in pipeline
   order, bypassed copy requests included. A host write restarts a copy only
   when the copy read has already passed the stage.
#. Once a column reaches the restart limit, every host write to it is held
   until its copy write passes.
#. While a write is held, copy requests go from the input arbiter straight to
   the enqueue stage, and host requests keep their order.
#. A mirror write leaves the sparing stage in two cycles, spare row first, and
   the spare half takes the write's place in memory order.
#. The table entry turns to the spare row in the cycle after the last copy
   write is enqueued, never when the copy engine sends it.
#. A scrub read is dropped when an unissued write entry holds its line. The
   write-back is dropped after a later host or mirror write to the line, or
   while a copy of its row runs, and it writes only the corrected words.
#. A write entry is closed to merging for good from the first cycle in which
   the scheduler may select it, for a write or for its fill read, so a merge
   and a selection never meet on one entry.
#. Two read-modify-writes of one entry in consecutive cycles see each other
   through a bypass of the write port.
#. A fill taken from an older entry also reserves a holding line.
#. The second read port of the write buffer serves, in order of priority, a
   merge read-modify-write, a fill read-modify-write in a cycle with no
   enqueue, a fill from an older entry, and a forward.

What the models cover, their sizes and their counterexamples are listed in
the guide "Ordering models" that comes with them.

Queue entries
-------------

The age of a request counts from its AXI handshake. Every request reaches the
queues with ``waited``, the number of cycles it has spent since its AXI
handshake, saturating at 4095. Scrub and copy requests arrive with zero. The
age counter of the entry starts at ``AGE_CAP - min(waited, AGE_CAP)`` and
falls by one every cycle, and the entry is past the cap once the counter is
zero. An entry enqueued in cycle ``k`` is therefore past the cap from cycle
``k + 1 + AGE_CAP - min(waited, AGE_CAP)``, and a request that has already
waited ``AGE_CAP`` cycles is past the cap as soon as it is queued.

A read served by forwarding pins its write entry from the cycle after the read
is enqueued until the cycle after the forward has read the line. A pinned
entry that has issued its WR keeps its place in the write queue (and in
``WR_OCC``) until the pin ends. An issue never changes a pin.

A write that waits for an older read of its line stops waiting in the second
cycle after the read's RD command. If the RD is issued in cycle ``i``, the WR
of the write is issued in cycle ``i + 5`` at the earliest.

Errors
======

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Response
   * - Access at or beyond the configured capacity
     - DECERR, with no DRAM access. On a read burst every beat of such an
       access returns DECERR with zero data. On a write burst B is DECERR if
       any access of the burst is beyond the capacity, and the accesses within
       it are written normally. Each such access counts in ``ERR_DECERR`` in the
       cycle it ends, so a read and a write that end together add 2, but
       is not logged and raises no interrupt
   * - Uncorrectable or poisoned word in the line of a read
     - SLVERR on every R beat that the access serves. The data of such a beat
       is undefined
   * - PHY data error on a read
     - SLVERR on the read whose beat was missing. A beat with no owner is only
       logged
   * - Any write within capacity
     - OKAY. Writes are posted, so an error found later (for example by a fill)
       is logged but never returned on B
   * - Exclusive access
     - OKAY, never EXOKAY
   * - APB errors
     - ``PSLVERR`` as listed in `Registers`_

Every error event is counted in its counter, appended to the error log and
sets its interrupt status bit. One line access gives at most one event. Its
kind is the first that applies in this order, and its word mask marks the
words of that kind:

#. PHY: a read beat was missing, or a valid beat had no owner. The mask marks
   the two words of each missing beat. For a beat with no owner the mask is
   zero and the address fields are zero except ``LAYER``, which is the owner of
   the slot.
#. UE or SCRUB_UE: a word decoded as uncorrectable, other than the poison
   pattern.
#. POISON: a host read returned a poisoned word, from DRAM (syndrome equal to
   the poison pattern) or forwarded from a write entry.
#. CE or SCRUB_CE: a word was corrected.

Scrub reads give the SCRUB kinds, and host, fill and copy reads the others. A
scrub, fill or copy read that finds the poison pattern logs nothing for that
word, because the poison is already known and is carried along. The logged
address is the DRAM address accessed, so for a spared row it is the
spare row. A fill or copy read that finds a missing beat treats the words of
that beat as uncorrectable.

ECC
===

Each 64-bit word has eight check bits of a SECDED (72,64) Hsiao code. Data bit
``i`` of word ``w`` of a line is bit ``64w + i`` of the line, so byte ``8w + i / 8``
and bit ``i mod 8`` in AXI byte order.

Each data bit has an 8-bit column of the H matrix. The columns are all 56
values of weight 3 in increasing order for data bits 0 to 55, followed by the
first eight values of weight 5 in increasing order for data bits 56 to 63.
Check bit ``j`` is the even parity of the data bits whose column has bit ``j``
set, and its own column is the unit vector ``1 << j``. This gives these masks,
where bit ``i`` of mask ``j`` is set when data bit ``i`` takes part in check
bit ``j``:

.. list-table::
   :header-rows: 1

   * - Check bit
     - Data mask
   * - 0
     - 0xDF04225844B12CB7
   * - 1
     - 0xEF0844A88952555B
   * - 2
     - 0xF710893112649A6D
   * - 3
     - 0x7B2111C22388E38E
   * - 4
     - 0xBD421E043C0F03F0
   * - 5
     - 0x3E83E007C00FFC00
   * - 6
     - 0xC0FC0007FFF00000
   * - 7
     - 0x00FFFFF800000000

On a read the syndrome is the stored check bits XOR the check bits computed
from the stored data.

* A zero syndrome means no error.
* A syndrome equal to a data bit's column, or of weight one, is a single-bit
  error. The data bit is flipped back (a check-bit error leaves the data
  unchanged), and the word counts as corrected.
* Any other syndrome is uncorrectable.

A poisoned word is written as the codeword of its data bits, which are
undefined, with check bits 0 and 1 inverted. Its syndrome is therefore 0x03,
which every later read decodes as uncorrectable and a host read reports as
POISON. A genuine double error in check bits 0
and 1 looks the same. Note that a single bit flipped in a poisoned word can
give a syndrome of weight one or equal to a column, and is then decoded as a
corrected word. The stack model decodes exactly as above, so it predicts that
case too.

A corrected word is returned with OKAY and its corrected data, and is counted
and logged as CE. Only scrub writes corrected data back to DRAM. An
uncorrectable word makes its line return SLVERR and is counted and logged as
UE. Forwarded data is already corrected, so a forwarded read logs no new CE.

Reconfiguration and sparing
===========================

Commit
------

You change the configuration by writing shadow registers and then
``COMMIT.GO``. The commit classes and safe points are in `Registers`_. While
the commit waits, the controller keeps serving traffic with the active
configuration, except that an address-map commit holds ``AWREADY`` and
``ARREADY`` low until the pipeline and queues have drained. ``WREADY`` is not
held, because the beats of bursts accepted before the commit request must
arrive for the queues to drain. Beats that arrive before their AW wait in the
host port's W buffer as usual and enter the pipeline only after the commit.

Timing-set and rate switch
--------------------------

A commit whose ``TIMING_SEL.SEL`` differs from the active select runs this
sequence. It waits until ``CTRL.SR_REQ`` is clear and no training is in
progress. A commit made while software holds self-refresh therefore stays
pending, with the stack in self-refresh, until you clear ``CTRL.SR_REQ``.
Likewise a commit made during training stays pending, with
``STATUS.COMMIT_PENDING`` set, until ``phy_retrain_ack`` falls (see `Initialization and
training`_). The switch's budget is counted from the end of that wait.

#. The scheduler stops issuing activates. Column commands already issued
   complete, and queued requests stay queued.
#. The controller leaves power-down or an idle self-refresh if it is in one,
   and every bank is precharged. Meanwhile every layer is refreshed until its debt is at most
   -4 (0 in all-bank mode).
#. SRE is presented and then issued, in the order given in `Drain, refresh
   and SRE`_.
#. If the two sets differ in ``HALF_RATE``, the controller sets
   ``phy_rate_half`` to the new rate and raises ``phy_rate_req`` in the cycle
   after SRE. The PHY raises ``phy_rate_ack`` once it runs at the new rate.
   The acknowledge is registered at the controller boundary, so
   ``phy_rate_req`` falls in the second cycle after ``phy_rate_ack`` rises,
   and the PHY then lowers ``phy_rate_ack``. After initialization
   ``phy_rate_half`` changes only in the cycle ``phy_rate_req`` rises, and
   ``phy_rate_req`` rises only while ``phy_rate_ack`` has been low for at
   least one cycle.
#. The new set becomes active in a single cycle, at most 2 cycles after
   ``phy_rate_ack`` is first high, or after SRE when the rate does not change.
   Every other field of the same commit changes in the same cycle, which is
   frame cycle 0 of a new frame (``phy_frame_start`` high).
#. SRX is presented once tCKESR has passed since SRE and ``phy_rate_ack`` has
   been low for 2 cycles.
#. Every layer is again refreshed until its debt is at most -4 (0 in
   all-bank mode), which can start only after tXS. Once every layer whose
   refresh was forced at SRE has had that refresh and a cycle has passed in
   which no layer has a refresh forced, the controller writes every enabled
   entry of the new set's mode-register table, in index order and tMRD
   apart.
#. Normal scheduling resumes. ``STATUS.SWITCH_BUSY`` clears and
   ``INT_STATUS.COMMIT_DONE`` is set.

Because every timing rule uses the set active when its later command is
presented, tCKESR, tXS and tMRD above are those of the new set. Every SRE
starts a residency of the longer tCKESR of the two sets, because the active set
can change before SRX. The
refresh debt is held through the self-refresh, and a refresh that was forced at
SRE comes first after tXS. Writes above the watermark do not delay the switch.
The overhead beyond tCKESR and tXS has the budget given in
`Performance targets`_, and time the PHY spends in the rate change beyond
tCKESR counts against it.

Drain, refresh and SRE
~~~~~~~~~~~~~~~~~~~~~~

The quiesce, the drain of the banks, the forced refreshes and SRE wait for
each other only as the table says. Anything not listed does not hold a step.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Step
     - Waits for
     - Does not wait for
   * - Quiesce raised
     - The commit, ``CTRL.SR_REQ`` clear, no training
     - Refresh debt, queue occupancy
   * - Precharge of every bank
     - Column commands already issued, tRAS, tWR and tRTP
     - Queued requests
   * - Forced refresh started
     - Its bank precharged, tXS after SRX, and no SRE or MRW presented
     - Idle banks elsewhere, requests queued for its bank
   * - SRE presented
     - 3 cycles of quiesce, the stack out of power-down and self-refresh with
       no power-state entry or exit in progress, and a cycle in which no
       layer has a refresh forced
     - Idle banks, the end of a tRFC
   * - SRE issued
     - Every bank precharged, every burst ended, every tRFC passed
     - Queued requests, refresh debt
   * - First MRW presented
     - SRX, a refresh of every layer that was forced at SRE, and a later
       cycle in which no layer has a refresh forced
     - tXS, idle banks, the end of a tRFC
   * - MRW issued
     - tXS after SRX, tMRD after the previous MRW, every bank idle, every
       tRFC passed
     - Queued requests, refresh debt
   * - Quiesce released
     - The last enabled MRW issued, or the MRW step passed when no entry is
       enabled
     - Queued requests, refresh debt

SRE is therefore presented in the fourth cycle after the quiesce rises when no
refresh is forced and the stack is awake. From power-down it is presented
after the PDX of the refresh and power unit (or of a host wake) has been
issued, tCKE after PDE at the earliest. From the cycle SRE is
presented until SRX no refresh starts, so the refreshes already running are
the last ones before self-refresh. Likewise no refresh starts while an MRW is
presented. Once the first MRW has been presented, the table walk goes on to
its end even if a refresh is forced again meanwhile, so a presented MRW is
never withdrawn.

SRE must not wait for every bank to be idle. Forced refreshes keep starting
until SRE is presented, and at the quarter refresh interval of the default set
a layer is forced every 20 cycles while each refresh holds its bank for
tRFCpb (44 cycles), so some bank is always refreshing.

The pull-in to -4 covers the refreshes that no command can pay. At the
quarter interval of the default set the debt can rise by 3 while SRE waits
for the last tRFCpb, and by 5 during tXS (90 cycles), because the timers run
again from SRX. A layer that is at -4 when SRE is presented therefore leaves
tXS at a debt of 4 at most, below the forced threshold. The second pull-in
covers the wait of the first MRW for the last tRFCpb, so the switch ends with
each debt well below the forced threshold, and the next forced refresh comes
with the tick to 5 and may serve requests first. In all-bank mode the interval (325
cycles at the quarter rate) is longer than tRFCab and tXS together, so
paying the owed debt is enough.

Live row sparing
----------------

``SPARE_CMD.COPY`` copies the staged row to the staged spare row of the same
layer and bank while traffic runs, and then makes table entry ``INDEX`` valid
with it. The staged row must not be the row or the spare row of another valid
entry.

The copy engine walks the columns of the row from 0 to 63. Each column is one
copy read of the source row and, when its line returns, one copy write of the
corrected line to the spare row, with uncorrectable words poisoned. Up to four
columns may have a copy read enqueued and their copy write not yet enqueued.
Copy requests use the DRAM address directly and bypass the sparing lookup.

While the copy runs, the sparing stage of the request pipeline handles every
host write to the source row by its column:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Column state
     - Host write
   * - Copy write enqueued
     - Written to the source and the spare row (mirror)
   * - Copy read enqueued, copy write not yet
     - Written to the source row. The column's copy restarts, so the line
       returned by the earlier copy read is discarded and a new copy read
       takes its place after the write
   * - Copy read enqueued and already restarted four times
     - Held at the sparing stage, with the host requests behind it, until the
       column's copy write is enqueued. Copy requests bypass the held write
   * - Not reached yet
     - Written to the source row

Host reads of the source row go to the source row until the swap. In the cycle
after the copy writes of all columns have taken their places, the table entry
becomes valid, every later access to the row goes to the spare row,
``STATUS.SPARE_BUSY`` clears and ``INT_STATUS.SPARE_DONE`` is set.

Initialization and training
===========================

After a core reset the controller waits for software. You write ``BOOT``, the
address map, the other shadow registers, both timing sets and the mode-register
tables, and then ``INIT.START``. The controller then runs this sequence with
``STATUS.INIT_BUSY`` set:

#. Every shadow is committed and ``BOOT`` is locked. Frames start in the next
   cycle, and ``phy_rate_half`` shows the ``HALF_RATE`` of the selected set
   from that cycle on.
#. The controller waits for ``phy_init_done``. The stack is then idle with
   every bank precharged, outside power-down and self-refresh.
#. Every enabled entry of the selected set's mode-register table is written
   with MRW (``phy_row_all_layers`` high), in index order, at least tMRD
   apart, after ``phy_init_done`` is seen.
#. ``phy_train_req`` rises tMRD + 8 - i cycles after the last MRW, where i is
   the index of the last enabled entry. The PHY raises
   ``phy_train_ack`` while it trains and pulses ``phy_train_done`` when it has
   finished, lowering ``phy_train_ack`` no later than that cycle. The
   controller lowers ``phy_train_req`` in the second cycle after
   ``phy_train_done`` and presents no command while it is high. The PHY must
   not take the request, still high in the cycle after ``phy_train_done``, as
   a new one.
#. REFAB goes to every layer at once (``phy_row_all_layers`` high) after
   ``phy_train_done``. The refresh timers start from it.
#. In the cycle after the REFAB, ``STATUS.INIT_DONE`` and
   ``INT_STATUS.INIT_DONE`` are set, ``STATUS.INIT_BUSY`` clears, and the AXI
   port opens. Requests may queue at once, and the first command to the stack
   follows the REFAB by tRFCab as the timing rules require.

The PHY may request training at any time after initialization by raising
``phy_retrain_req`` and holding it until it pulses ``phy_retrain_done``. The
controller stops issuing activates, lets issued column commands complete,
leaves power-down or self-refresh, precharges every bank and refreshes until
every layer's debt is 0 or below. It then raises ``phy_retrain_ack`` and sets
``STATUS.TRAINING``, and presents no command while the acknowledge is high.
The acknowledge rises only with the stack awake, at least tXP after the last
PDX, tXS after the last SRX and tMRD after the last MRW, with no burst or
refresh still running and no power-state entry or exit presented. A request
that finds the channel in a self-refresh held by ``CTRL.SR_REQ`` takes the
stack out of it too, and the channel enters self-refresh again once the
training has ended. In the second cycle after ``phy_retrain_done`` it lowers
``phy_retrain_ack``, resumes and sets ``INT_STATUS.RETRAIN_DONE``. The refresh
timers keep running, so the PHY must finish within 8 refresh intervals to keep
the debt within its limit.

Training and a timing-set switch never overlap. Training is in progress from
the second cycle after ``phy_retrain_req`` rises until ``phy_retrain_ack``
falls, and a switch committed in that time waits for it (see `Timing-set and
rate switch`_). A request that arrives during a switch is served after the
switch has ended, so ``phy_retrain_ack`` stays low from the switch's quiesce
to its last MRW, and ``phy_rate_req`` is never high together with
``phy_retrain_ack``. When a ``COMMIT.GO`` that selects the other set and a
rise of ``phy_retrain_req`` meet within a few cycles, either may go first, and
the other waits for it to end. A switch always goes first when its
``COMMIT.GO`` write has completed before ``phy_retrain_req`` rises.

Performance targets
===================

The tests measure these figures. The wait of a request is counted from the
cycle in which its age starts (see `Request age`_) to its column command at the
PHY, or to the first R beat for a forwarded read.

.. list-table::
   :header-rows: 1
   :widths: 18 48 34

   * - Target
     - Conditions
     - Figure
   * - Slot use
     - Four independent layers at full rate, set 0 defaults, uniformly random
       64-byte reads across the capacity, 64 outstanding, refresh on, default
       page policy
     - At least 85% of the slots carry data
   * - Read latency
     - Idle row-hit read (queues empty, row open), power-down enabled and its
       idle time passed, full rate, four and eight layers, both organizations
     - First RVALID at most 12 cycles after the AR handshake, not counting RL
   * - Timing-set switch
     - Full traffic, a second instance on the same APB bus running its own
       traffic
     - From the cycle after the ``COMMIT.GO`` write completes to the first
       ACT, RD or WR after SRX, at most tCKESR + tXS + 300 cycles. No request
       lost, duplicated or reordered within an ID. The second instance
       completes as many accesses as in a run without the switch
   * - Row sparing
     - One row copied and swapped under random traffic
     - No stale read, and no request waits longer than ``AGE_CAP`` + 64 cycles

The two instances of the timing-set switch target share only the clocks and
the APB bus, each with its own select. The second instance is booted and
driven alike in a run with the switch and in a run without it, and its window
starts at the same cycle after its initial REFAB in both runs. Its throughput
counts as unchanged when it completes the same number of accesses (B
handshakes and last R handshakes) in every 1,000-cycle interval of the window.
Any difference is a fault, because nothing couples the two instances.

The page idle timer closes rows during the idle time before power-down, so a
row-hit latency test sets ``PAGE_IDLE`` above that idle time. The latency is
also measured and reported at half rate. With eight independent layers at half rate the burst span alone is 12 cycles
plus up to 3 cycles of waiting for the layer's slot, so that configuration
cannot meet the 12-cycle figure and is reported as a known miss.
