Channel selection (wci_sel)
===========================

wci_sel receives the channel records of every analysis frame from wci_env,
removes the channels that wci_map reports as masked, and keeps the channels
with the largest gained levels. The selected channels are passed to wci_map in
ascending channel order. Up to four apical channels (0 to 3) can carry a
zero-crossing time, taken from a band-pass biquad that runs on the conditioned
sample stream from wci_fe.

Registers
---------

The block is register block 8, at APB address 0x0200 (word 0) and 0x0204
(word 1). The unit sees the committed copy, which changes only at a commit.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Name
     - Reset
     - Meaning
   * - 0
     - 4s+3:4s
     - select_count[s]
     - 8
     - Number of channels n selected under strategy s (s = 0 to 7). Values
       below 4 are used as 4 and values above 12 as 12.
   * - 1
     - 0
     - all_channel
     - 0
     - When 1, every unmasked channel is selected and select_count is ignored.
   * - 1
     - 11:8
     - zc_enable
     - 0
     - Bit k enables the zero-crossing filter of channel k.
   * - 1
     - 31:12, 7:1
     - reserved
     - 0
     - Ignored.

Selection
---------

A channel record transfers when ``chan_i.valid`` and ``chan_ready_o`` are both
high (wci_env also waits for wci_feat). A record with ``broadband`` set takes
no part in the selection. A channel record is a candidate when bit ``channel``
of ``channel_mask_i`` is 0 in its transfer cycle. Its key is the gained level
(``gained``).

Candidates are ranked by gained level, larger first. Of two candidates with
equal levels, the lower channel number ranks first. The ranking is a strict
order, so the result does not depend on the arrival order.

* In n-of-m mode the n first candidates of the ranking are selected, where n
  is select_count of ``strategy_i.active`` clamped to 4..12. When there are
  fewer than n candidates, all of them are selected.
* In all-channel mode every candidate is selected.

The record with ``last`` set ends the frame. Mode, n and the active strategy
are taken in the cycle after that transfer. ``chan_ready_o`` is high while the
unit collects records and low from the end of a frame until its last output
record has been loaded into the output register. It is also low during reset
and in the first cycle after it.

Output records
--------------

The selected channels are emitted on ``sel_o`` in ascending channel order, one
record per channel.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - present
     - 1
   * - channel
     - Channel number
   * - level
     - Gained level of the channel in this frame
   * - zc_valid
     - 1 when the channel is 0 to 3 and a crossing of its filter was found in
       the hop (see below), otherwise 0
   * - zc_offset
     - Crossing time in ticks when zc_valid is 1, otherwise 0
   * - last
     - 1 on the record of the highest selected channel

When no channel is selected, the frame gives one record with present 0,
last 1 and every other field 0. ``sel_o`` is registered and follows the
valid/ready rule. The first output record is valid in the third cycle after
the transfer of the last input record, and one record follows in every cycle
in which ``sel_ready_i`` is high.

Zero-crossing timing
--------------------

Each of channels 0 to 3 has a biquad band-pass filter. The filters run on
every sample that arrives on ``sample_i`` while ``tick_i.asleep`` is low and at
least one bit of zc_enable is set (a processed sample). With x the sample
stream, all values being integers,

.. code-block:: text

   acc  = b0*x[n] + b1*x[n-1] + b2*x[n-2] - a1*y[n-1] - a2*y[n-2]
   y[n] = clamp((acc + 2^15) >> 16, -2^19, 2^19 - 1)

where ``>>`` is an arithmetic shift (rounds toward minus infinity) and the
coefficients are the 18-bit signed table values, in units of 2^-16. x[n-1] and
x[n-2] are the two previous processed samples, and y[n-1] and y[n-2] are the
two previous outputs of the same filter.

A hop is the set of processed samples between two consecutive boundaries
(``tick_i.boundary``). The samples of a hop are numbered j = 0, 1, ... in
arrival order. A positive-going crossing happens at sample j when
y[n-1] < 0 and y[n] >= 0. The first crossing of an enabled filter in a hop
with j < ``tick_i.hop`` is recorded with the offset 125 x j ticks, one sample
being 125 ticks. Later crossings in the same hop are ignored.

Without a coarse step a hop has at most ``tick_i.hop`` samples, so no
crossing is dropped. A coarse step of the timebase lengthens one hop by k
samples (Timebase, section Corrections). The crossings in its last k samples
are dropped, so every recorded offset stays below 125 x ``tick_i.hop`` ticks.
The filters still run on those samples. The offset never wraps, so a dropped
crossing cannot appear as an early one.

At every boundary with ``tick_i.asleep`` low, the recorded crossings are
copied to the frame that starts there and the record is cleared. A copy is
marked valid only when the whole hop was processed. This is not the case for
the first hop after reset, the hop that starts at a commit, and the hop in
which ``tick_i.wake`` occurs. The filter state (x[n-1], x[n-2] and the y
history of all four filters) is cleared to zero by reset, at every commit and
at every wake, so a filter restarts from rest when its coefficients or its
enable change.

The frame whose records arrive after a boundary uses the crossings of the hop
that ended at that boundary.

Coefficient table
-----------------

The coefficients sit in table region 0x2, at APB byte address
0x2000 + 4 x word. Filter k (k = 0 to 3) occupies words 8k to 8k + 4.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 8k + 0
     - 17:0
     - b0
   * - 8k + 1
     - 17:0
     - b1
   * - 8k + 2
     - 17:0
     - b2
   * - 8k + 3
     - 17:0
     - a1
   * - 8k + 4
     - 17:0
     - a2

Writes store bits 17:0 and ignore the rest. Reads return the stored value sign
extended to 32 bits. Any other word index gives an error response and has no
effect. The table is double-buffered. Host accesses reach the pending copy,
the filters use the active copy, and a commit copies the pending copy to the
active one. A write answered in the commit cycle lands in the pending copy
only and takes effect at the following commit. Both copies reset to zero,
which gives a filter output of zero.

Every request is answered with ``cfg_rsp_o.ack`` one cycle after it is first
seen. Requests are served one at a time. A write is stored at the clock edge that
ends the ack cycle, so the request must still be valid in that cycle (wci_ctl
holds it until then).

Clocking
--------

``busy_o`` is high while a frame is collected or emitted, while a sample is
filtered, at a boundary or wake while awake, during a table access, at a
commit that follows a table write, and in the first cycle after reset. The unit gets no clock edge while the path
is asleep unless a table access or such a commit occurs. ``chan_ready_o`` and
``sel_o`` are registered or decoded from state, so they hold while the clock
is off.
