Washoe-CI interface specification
##################################

Washoe-CI is the sound-processing and stimulation-selection block of a behind-the-ear cochlear-implant
processor. It takes two PDM microphones and a TDM accessory stream, analyses the sound every 4 to 32
samples, classifies the scene with decision trees, and sends forward-link frames of biphasic pulse records
for up to 22 electrodes to the implant over a 2 Mb/s link. This document specifies everything that can be
seen at its ports and registers. The internal organisation is described in *Washoe-CI architecture*.

Builds
======

Both builds share the RTL. The build package chosen by the file list sets the sizes below. All ports exist
in both builds. Widths that depend on the build are marked in the port table.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large (``rtl/wci_large.f``)
     - Small (``rtl/wci_small.f``)
   * - Microphones, beamformer, accessory input
     - 2, yes, yes
     - 1, no, no (``tdm_data_i`` is ignored)
   * - Channels and electrodes
     - 22
     - 16
   * - Trees x nodes
     - 8 x 256 (SRAM)
     - 4 x 64 (flops)
   * - Strategies
     - 8
     - 4
   * - Pulse budget, minimum spacing
     - 32,000 pps, 63 ticks
     - 16,000 pps, 125 ticks
   * - Acoustic output
     - yes
     - no (``rcv_data_o`` and ``rcv_en_o`` are low)

Ports
=====

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 64 MHz clock, the only clock of the block
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset, released through an internal synchronizer
   * - ``pdm_clk_o``
     - out
     - 1
     - PDM microphone clock, 1.28 MHz
   * - ``pdm_data_i``
     - in
     - microphones
     - PDM data, bit 0 front microphone, bit 1 rear microphone
   * - ``tdm_bclk_o``
     - out
     - 1
     - TDM bit clock, 512 kHz (block is master)
   * - ``tdm_fsync_o``
     - out
     - 1
     - TDM frame sync, one bit period per 16 kHz frame
   * - ``tdm_data_i``
     - in
     - 1
     - TDM accessory data, two 16-bit slots per frame
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``
     - out
     - 1
     - APB4 ready, low in reset and while a table access is pending
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error response
   * - ``link_data_o``
     - out
     - 1
     - Forward link data to the implant PHY, 2 Mb/s, 0 when idle
   * - ``link_active_o``
     - out
     - 1
     - High during every bit of a forward frame
   * - ``bt_strobe_i``
     - in
     - 1
     - Back-telemetry bit strobe from the PHY, asynchronous
   * - ``bt_data_i``
     - in
     - 1
     - Back-telemetry data, sampled at the rising edge of ``bt_strobe_i``
   * - ``bin_tx_o``
     - out
     - 1
     - Message bits to the binaural radio, one bit per link tick, 0 when idle
   * - ``bin_active_o``
     - out
     - 1
     - High during every bit of a message to the radio
   * - ``bin_strobe_i``
     - in
     - 1
     - Bit strobe from the binaural radio, asynchronous
   * - ``bin_data_i``
     - in
     - 1
     - Received radio bit, sampled at the rising edge of ``bin_strobe_i``
   * - ``rcv_data_o``
     - out
     - 1
     - Sigma-delta bit stream to the receiver's class-D driver, one bit per PDM tick, low while
       ``rcv_en_o`` is low
   * - ``rcv_en_o``
     - out
     - 1
     - Receiver driver enable
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, active high
   * - ``status_asleep_o``
     - out
     - 1
     - Analysis path asleep
   * - ``status_stimulating_o``
     - out
     - 1
     - Stimulation enabled, past the reset hold-off and not locked out
   * - ``status_lockout_o``
     - out
     - 1
     - Checker lockout active
   * - ``status_strategy_o``
     - out
     - 3
     - Active strategy

Reset
=====

The block has one clock domain, so a reset always resets the whole block. While ``rst_ni`` is low, and
for three clock cycles after it rises, every register is held in reset: ``pready_o`` is low so no APB
transfer completes, ``link_data_o``, ``link_active_o``, ``bin_tx_o``, ``bin_active_o``, ``rcv_data_o``
and ``rcv_en_o`` are low, and the TDM, back-telemetry and binaural radio inputs are ignored. The receiver
pins go low as soon as ``rst_ni`` falls. After reset the analysis path is asleep, every register holds its
reset value, the acoustic output is off until the host enables it, the sequence number restarts at zero and
the first forward frame carries the restart flag. An APB access that starts in
the first cycle after the synchronizer releases completes normally.

.. include:: interface/timebase.rst

.. include:: interface/registers.rst

Forward link
============

Frame format
------------

A forward frame is sent MSB first, field by field, one bit per link tick (32 clock cycles, 0.5 us). Bits
change at the start of a tick and ``link_active_o`` is high for every bit of the frame.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - Sync
     - 8
     - 0xA7
   * - Type
     - 1
     - 1 stimulation frame, 0 keepalive frame
   * - Restart
     - 1
     - 1 in the first frame after reset
   * - Sequence
     - 8
     - Frame sequence number
   * - Hop
     - 5
     - Hop of the frame in samples, minus one
   * - Telemetry request
     - 8
     - Valid (bit 7), request id (bits 6:5), electrode (bits 4:0)
   * - Record, repeated
     - 40
     - Presence bit 1, electrode (5), phase width in ticks (8), interphase gap in ticks (6), current code
       (8), start offset in ticks (12)
   * - End
     - 1
     - 0
   * - CRC
     - 16
     - CRC-16-CCITT over every bit from Type through End

The CRC uses the polynomial 0x1021 with initial value 0xFFFF, without reflection and without a final
inversion. A keepalive frame has no records. A frame with no records is 48 bits long and every record adds
40 bits.

Slots and epochs
----------------

Frames start on a fixed slot grid. A slot starts 75 ticks after every frame boundary (2,400 cycles, or
one cycle more or less when a fine correction falls between them), and the first sync bit is sent in the
tick that starts at the slot. Frame boundaries occur every hop samples, where hop is the committed value
in force at the boundary (see the timebase section). For the frame sent in slot f at tick s_f, the window
length is P_f = 125 x hop_f ticks and the epoch is e_f = s_f + P_f, which is the start of the next slot
unless a coarse step of a follower lengthens the interval. Each record's pulse starts at tick
e_f + offset, with offset below P_f. The implant therefore holds the whole frame, with its CRC checked,
before any of its pulses is due, and the pulse timeline is continuous. When a commit changes the hop, the
epoch advances by the new frame's P. A coarse step of k samples moves the next slot and epoch by 125 k
ticks more, which leaves a gap of 125 k ticks in the pulse timeline and never an overlap. Every rule below
is applied on the absolute tick timeline.

A pulse is a first phase of the phase width, an interphase gap, and a second phase of the same width with
opposite polarity, so every pulse is charge-balanced. The pulses of the block obey these rules on the
absolute timeline, across frames, drops, keepalives and hop changes:

* a pulse starts no earlier than the end of the previous pulse plus the minimum gap,
* a pulse starts no earlier than the previous pulse start plus the budget spacing (never below the
  build's minimum spacing),
* current code x phase width never exceeds the charge limit of the electrode,
* no pulse goes to an electrode that is faulted when wci_link takes its record, which is at most one
  record time (40 ticks) before the record's first bit.

Frames, drops and keepalives
----------------------------

While the analysis path is awake, every slot carries the stimulation frame of the analysis frame that
started at its boundary, or that frame is counted as a drop. The decision is taken once, at the slot. A
dropped frame sends nothing in its slot, increments the drop count and is discarded when it completes. A
stimulation frame with no records is valid and is sent while stimulation is disabled, during a checker
lockout and during the hold-off after reset. The hold-off keeps every stimulation frame empty until its
epoch lies at least 8,700 ticks after reset release, because the implant may still execute up to two frame
periods of pulses that it received before the reset. Every pulse rule holds across a reset except the
minimum gap. The hold-off leaves at least 232 ticks from the end of every pulse sent before the reset to
the first pulse after it.

While the path is asleep, every keepalive-interval-th slot carries a keepalive frame. Every transmitted
frame takes the next sequence number, modulo 256, starting from zero after reset.

.. include:: interface/link.rst

Units
=====

The sections below give, for each unit, its register block, its tables and the rules that decide what it
contributes to the link output.

.. include:: interface/pdm.rst

.. include:: interface/fe.rst

.. include:: interface/fft.rst

.. include:: interface/env.rst

.. include:: interface/feat.rst

.. include:: interface/tree.rst

.. include:: interface/arb.rst

.. include:: interface/sel.rst

.. include:: interface/map.rst

.. include:: interface/stim.rst

.. include:: interface/bil.rst

.. include:: interface/aco.rst

Requests that meet
==================

Where two requests can meet on one register, table or resource, the outcome is fixed as follows. Each
rule is given in full in the section named.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
     - Section
   * - Register or table write in the cycle of the commit copy
     - The commit copies the old value and the write waits in the shadow for the next commit
     - Registers
   * - Interrupt event in the cycle of its clear
     - The status bit stays set
     - Registers
   * - Host tree write and a traversal of the same tree
     - The write waits until the traversal ends (``pready_o`` low)
     - Tree
   * - Image swap request and a running traversal
     - The swap takes effect at the first boundary with no traversal running
     - Tree
   * - Electrode fault and a queued record for that electrode
     - The record is skipped if the fault is set when wci_link takes it, up to 40 ticks before its first
       bit
     - Link
   * - Host telemetry request and the round robin
     - Given in the link section
     - Link
   * - Telemetry attempt that fails in a slot cycle, with re-requests left
     - The frame of that slot carries no request, and the re-request (new id) goes in the next frame sent
     - Link
   * - Telemetry failure in a slot cycle and a waiting host request
     - The frame of that slot carries no request, and the host request goes in the next frame sent
     - Link
   * - Commit of a timeout_ticks at or below the count of the waiting attempt
     - The attempt times out in the commit cycle
     - Link
