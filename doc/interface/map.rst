Current mapping (wci_map)
=========================

wci_map turns every selected channel into an electrode and an 8-bit current
code. The level is offset by the sensitivity, compressed by the loudness-growth
curve of the strategy to a magnitude p, and scaled between the threshold (T)
and comfort (C) codes of the electrode, with the volume applied to the range.
During a crossfade the curves of the previous and the active strategy are
blended. wci_map also owns the channel-to-electrode map, so it translates
electrode faults and the host electrode mask into the channel mask used by
wci_sel.

Registers
---------

The block is register block 9, at APB address 0x0220 + 4 x word. The unit sees
the committed copy, which changes only at a commit.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Name
     - Reset
     - Meaning
   * - 0
     - 11:0
     - sensitivity
     - 0
     - Signed offset added to every level.
   * - 0
     - 23:16
     - volume
     - 255
     - Volume, applied as the factor v = volume + volume[7] over 256, so 255 is
       unity and 0 gives the threshold code.
   * - 1
     - 11:0
     - base_level
     - 1600
     - Offset levels below base_level give no pulse. It is also the origin of
       the curves.
   * - 2
     - E-1:0
     - electrode_mask
     - 0
     - Bit e masks electrode e (E = 22 in the large build, 16 in the small).
   * - 0, 1, 2
     - others
     - reserved
     - 0
     - Ignored.

Tables
------

The tables sit in table region 0x3, at APB byte address 0x3000 + 4 x word.
Unused bits of a word are ignored on writes and read as 0. A word index not
listed gives an error response and has no effect.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 32s + i (i = 0 to 16)
     - 15:0
     - Point i of the curve of strategy s, unsigned, p in units of 2^-16
   * - 0x100 + e
     - 7:0
     - T code of electrode e
   * - 0x100 + e
     - 15:8
     - C code of electrode e
   * - 0x140 + c
     - 4:0
     - Electrode of channel c

Strategy s runs from 0 to 7 in the large build and 0 to 3 in the small build,
electrode e and channel c from 0 to 21 (large) or 15 (small). Every table is
double-buffered. Host writes and reads reach the pending copy, the datapath and
the channel mask use the active copy, and a commit copies the whole pending
copy to the active one. A write answered in the commit cycle lands in the
pending copy only and takes effect at the following commit. Both copies reset
to zero, so after reset every channel is mapped to electrode 0 with T = C = 0.

Every request is answered with ``cfg_rsp_o.ack`` one cycle after it is first
seen. Requests are served one at a time. A write is stored at the clock edge that
ends the ack cycle, so the request must still be valid in that cycle (wci_ctl
holds it until then).

Channel mask
------------

With e(c) the active electrode of channel c, bit c of ``channel_mask_o`` is 1
when any of the following holds:

* e(c) is not below the electrode count,
* ``electrode_fault_i[e(c)]`` is 1,
* ``electrode_mask[e(c)]`` is 1.

The mask is decoded from the active map, the committed registers and
``electrode_fault_i`` without a clock, so it follows a fault at once and is
valid while the clock of the unit is off.

Code computation
----------------

All quantities are integers. ``>>`` is an arithmetic shift, which rounds
toward minus infinity. For an input record with present 1, channel c and
level L:

1. The offset level is L' = clamp(L + sensitivity, 0, 4095).
2. When L' < base_level, or e(c) is not below the electrode count, the record
   gives no pulse.
3. x = L' - base_level. The segment is g = x >> 6 and the fraction f = x mod 64.
   When g >= 16, g = 16 and f = 0 are used.
4. For a curve P with points P[0..16], the magnitude is
   curve(P) = P[g] + (((P[g+1] - P[g]) * f + 32) >> 6), with P[g+1] = P[16]
   when g = 16. Each segment spans 64 level steps (3 dB).
5. Without a crossfade (``strategy_i.fading`` 0), p = curve(P_a) with P_a the
   curve of ``strategy_i.active``. During a crossfade, with P_p the curve of
   ``strategy_i.previous`` and b = min(``strategy_i.blend``, 256),
   p = curve(P_p) + (((curve(P_a) - curve(P_p)) * b + 128) >> 8).
6. With v = volume + volume[7] and D = C_e - T_e (signed),
   R = D * v and code = T_e + ((p * R + 2^23) >> 24).

The code always lies between T_e and C_e inclusive. The strategy number is taken
modulo the strategy count of the build.

Output records
--------------

One output record is sent on ``map_o`` for every input record on ``sel_i``, in
the same order, with ``last`` copied.

.. list-table::
   :header-rows: 1

   * - Field
     - Pulse
     - No pulse
   * - present
     - 1
     - 0
   * - channel
     - c
     - channel of the input record
   * - electrode
     - e(c)
     - 0
   * - code
     - code
     - 0
   * - zc_valid, zc_offset
     - copied from the input record
     - 0

An input record with present 0 gives a record with present 0.

Timing
------

The registers, the strategy and the electrode map are read in the cycle in which
the input record transfers, the curves and the T and C table in the following
cycles. A commit must therefore not fall between the transfer of a record and
its output, which the frame timing ensures.

A transferred record waits in an intake register until it can enter the product
pipeline. Every product of a record is issued to the multiplier in a fixed cycle
after the record enters, and its result is available two cycles after issue.

.. list-table::
   :header-rows: 1

   * - Cycle after entry
     - Without a crossfade
     - During a crossfade
   * - 0
     -
     - curve(P_a)
   * - 1
     -
     - curve(P_p)
   * - 2
     - curve(P_a)
     -
   * - 3
     - R = D * v
     - R = D * v
   * - 4
     -
     - blend
   * - 7
     - code
     - code

A record that gives a pulse enters when all of its issue cycles are free, when
at least 3 cycles (5 if it has a crossfade) have passed since the previous
record with a pulse entered, and when the result buffer has a free place. A
record without a pulse needs a free place only. The result buffer holds 4
records in input order, each from its entry until it moves to ``map_o``.
``sel_ready_o`` is high while the intake register is empty or its record enters
in that cycle, so it depends on no input of the same cycle. It is low during
reset and in the first cycle after it. ``map_o`` is registered and follows the
valid/ready rule. A low ``map_ready_i`` stops the intake once the result buffer
is full and never drops or reorders a record.

With ``map_ready_i`` high and records offered back to back, the unit reaches the
following rates. The records of one frame share one strategy, so the multiplier
then issues a product in every cycle.

.. list-table::
   :header-rows: 1

   * - Record
     - Products
     - Cycles per record
     - Transfer to ``map_o`` valid, idle unit
   * - Pulse, no crossfade
     - 3
     - 3
     - 12
   * - Pulse, crossfade
     - 5
     - 5
     - 12
   * - No pulse
     - 0
     - 1
     - 3

Where the strategy changes between two records with a pulse, their issue cycles
would meet at the shortest spacing. A record with a crossfade then enters at
least 5 cycles after one without, and a record without a crossfade at least 6
cycles after one with. The unit has one multiplier, which is busy in every cycle
of a frame of pulses. A second one could only shorten the interval below the
product count, and the frame is ready well before its slot without it.

Clocking
--------

``busy_o`` is high in the first cycle after reset, while a record is offered on
``sel_i`` or is in the intake register or the product pipeline, while a finished
record waits and ``map_o`` is empty, while ``map_o`` is taken, during a table
access and at a commit that follows a table write. Otherwise the unit gets no
clock edge.
