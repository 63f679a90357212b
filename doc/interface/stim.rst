Pulse scheduling (wci_stim)
===========================

wci_stim turns the mapped channels of every analysis frame into the pulse
records of one stimulation frame. Each channel has a timer that runs across
frames. An interleaver places the due pulses one after another under the
budget spacing and minimum gap, and clamps each current code to the charge
limit of its electrode. From the take on, the records are computed ahead of
wci_link into a small record FIFO. An independent checker sits on the handoff
after the FIFO, suppresses any record that breaks a rule, and ramps
stimulation down to a lockout.

Registers
---------

The block is register block 10, at APB address 0x0240 + 4 x word. The unit
sees the committed copy, which changes only at a commit.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Name
     - Reset
     - Meaning
   * - 0
     - 7:0
     - width
     - 50
     - Phase width W in ticks.
   * - 0
     - 13:8
     - gap
     - 4
     - Interphase gap G in ticks.
   * - 0
     - 23:16
     - min_gap
     - 4
     - Minimum time in ticks from the end of a pulse to the start of the
       next.
   * - 0
     - 24
     - enable
     - 0
     - Stimulation enable. While 0 every stimulation frame is empty.
   * - 1
     - 7:0
     - spacing
     - 63 (large), 125 (small)
     - Budget spacing in ticks. Values below the build minimum
       (SPACING_MIN_TICKS, 63 large, 125 small) are used as that minimum.
   * - 1
     - 15:8
     - ramp_frames
     - 8
     - Length R of the ramp-down after a checker violation, in slots.
   * - 2 + s/2
     - 16(s mod 2)+15 : 16(s mod 2)
     - period[s]
     - 35,556
     - Pulse period of every channel under strategy s (s = 0 to 7), in
       ticks with 4 fractional bits (Q12.4). The reset value is 2,222.25
       ticks, 900 pulses per second.
   * - 0
     - 15:14, 31:25
     - reserved
     - 0
     - Ignored.
   * - 1
     - 31:16
     - reserved
     - 0
     - Ignored.

Below, S = max(spacing, SPACING_MIN_TICKS) is the effective spacing and
T = max(period[a], 16 x S) is the effective period in sixteenths of a tick,
where a is ``strategy_i.active``. A pulse lasts L = 2W + G ticks.

Charge limit table
------------------

The table is region 0x4 (APB address 0x4000 + 4 x e). Word e, for electrode
e below the electrode count (22 large, 16 small), holds the charge limit of
electrode e in bits 15:0, in units of code x ticks. Bits 31:16 read as zero
and are ignored on a write. Any other word answers with an error and no
effect. The table is double-buffered. A write goes to the pending copy and a
read returns the pending copy. ``tick_i.commit`` copies every pending entry to
the active copy. Both copies reset to zero, so every code is clamped to zero
until the host writes the limits and commits them. The access is answered with
``cfg_rsp_o.ack`` in the cycle after the request appears. A write reaches the
pending copy at the edge that ends its ack cycle, so a write acknowledged in a
commit cycle is not part of that copy and waits for the next commit.

After every commit the per-electrode code limit is rebuilt from the active
table and the committed phase width:

.. code-block:: text

   K[e] = min(255, floor(limit[e] / W))      W > 0
   K[e] = 255                                W = 0

A sequential divider computes one electrode in 17 cycles, so the rebuild ends
about 17 x E cycles after the commit (374 cycles in the large build), long
before the next slot. No pulse record is produced before it ends. The limits
are also built once after reset.

Frame input
-----------

Records from wci_map transfer when ``map_i.valid`` and ``map_ready_o`` are
both high. ``map_ready_o`` is low while ``rst_ni`` is asserted, in the cycle
after every slot and while a frame is being scheduled, from the take until the
last record of that frame has been handed to wci_link, and high otherwise.

The first record after a record with last = 1 (or after reset) begins a new
frame. It clears the selection of every channel and captures
``tick_i.frame_id`` as the frame's id. A record with present = 1 selects its
channel c and stores its electrode e_c, code, zc_valid and zc_offset. A record
with present = 0, or with a channel number at or above the channel count,
changes nothing else. When the record with last = 1 transfers, the frame is
complete and ``frame_o.ready`` is set with ``frame_o.frame_id`` equal to the
captured id.

``frame_o.ready`` is cleared by ``link_req_i.take`` and by
``link_req_i.drop``. At a drop the unit keeps ``tick_i.frame_id`` of the slot
as the dropped id. A frame whose captured id equals the dropped id does not
become ready when its last record arrives, so a frame that completes after
its slot was dropped is discarded. The dropped id is forgotten at the next
take, when its frame is discarded, and when a frame with another id begins.

Windows and timers
------------------

Each slot starts a new window. The scheduler keeps every time relative to the
epoch of the current window, so a window is [0, P) with P = 125 x
``tick_i.hop`` read at the slot. At each slot the epoch advances by the step
E, whether the slot carries a frame, a drop, a keepalive or nothing. Both
values are taken in the slot cycle:

.. list-table::
   :header-rows: 1

   * - Value
     - Ticks
     - Use
   * - Window P
     - 125 x ``tick_i.hop``
     - Records of the frame, offset check, zero-crossing period, carried
       flags, hold-off
   * - Step E
     - 125 x (``tick_i.hop`` + ``timebase_i.coarse``)
     - Move of the epoch, of every due time and of the previous pulse

``timebase_i.coarse`` is the k of a coarse step (1 to 62) in the slot cycle
that ends the lengthened slot interval, and 0 at every other slot (Timebase,
section Corrections). Without a coarse step E equals P. Note that E is not the
slot interval. Because the start delay is fixed, the epoch lies P after its
slot, so after a hop change from 32 to 4 the slot interval is 4,000 ticks but
the epoch moves by 500. Every record lies in [0, P), so a coarse step leaves
125 k ticks without pulses before the next epoch. E is at most 4,000 + 125 x
62 = 11,750 ticks.

The scheduler state is:

.. list-table::
   :header-rows: 1

   * - State
     - Reset
     - Meaning
   * - d[c]
     - 0
     - Due time of channel c, in sixteenths of a tick, signed
   * - carried[c]
     - 0
     - Channel c has a pulse that was pushed past the end of the last frame
   * - prev_start, prev_end
     - none
     - Start and end (start + L at the time) of the last emitted pulse, in
       ticks

wci_link answers every slot with ``slot_frame`` by ``link_req_i.take`` or
``link_req_i.drop`` in the cycle after the slot, and the window update is made
in that cycle. Let take be ``link_req_i.take`` for the slot (0 at a slot
without ``slot_frame``) and active = take and the frame not empty (see Empty
frames). Every channel c is then updated in this order:

1. d[c] = d[c] - 16E.
2. If d[c] < 0 and not (carried[c] and active), then d[c] = 16 x 64c. The
   stagger of channel c is 64c ticks.
3. If active and channel c is selected with zc_valid = 1, then
   d[c] = 16 x zc_offset.
4. carried[c] = 0.

prev_start and prev_end are reduced by E. A previous pulse whose end lies more
than 4,096 ticks before the epoch no longer constrains anything, and the unit
is free to forget it. After reset the scheduler has no previous pulse. Only
the hold-off separates its first pulse from the pulses sent before the reset
(Forward link, section Frames, drops and keepalives).

The period of a selected channel in this frame is T_c = 16P for a channel with
zc_valid = 1, and T otherwise. So a zero-crossing channel has at most one
pulse per frame.

Interleaver
-----------

When the frame is taken and active, the scheduler repeats the following step.
Only selected channels take part.

1. If no channel is selected, the frame ends.
2. The earliest possible start is S0 = max(prev_end + min_gap, prev_start + S,
   0). The terms with prev_start and prev_end are left out when there is no
   previous pulse.
3. Catch-up: every selected channel c with 16 x S0 >= d[c] + T_c has missed
   its pulse and skips it. Its due time advances by whole periods,
   d[c] = d[c] + k x T_c, with the smallest k for which 16 x S0 < d[c] + T_c
   holds afterwards. All channels advance together.
4. Pick the channel c with the smallest d[c]. Of equal due times the lower
   channel number is picked.
5. start = max(floor(d[c] / 16), S0), the division rounding toward minus
   infinity.
6. If start >= P, the frame ends.
7. Otherwise the pulse is emitted: a record with offset = start goes to the
   code clamp, then prev_start = start, prev_end = start + L and
   d[c] = d[c] + T_c.

The catch-up of step 3 also runs in the step that ends the frame at step 6.
When the frame ends, carried[c] is set for every selected channel with d[c] <
16P. Such a channel goes first in the next window when it is selected there
again. A channel that is due in the gap of a coarse step, with 16P <= d[c] <
16E, is not carried and restarts at its stagger. Because every emitted start
lies in [0, P) and starts are at least S apart, a frame has at most ceil(P /
S) pulse records, and every offset is below 4,000.

After the catch-up no selected channel has missed its pulse at S0, so the
picked channel is never skipped. Within a frame this gives the same records as
skipping one missed pulse of the earliest channel at a time. The timers at the
end of a frame can differ, because every selected channel has been caught up
to the last step's S0, so the carried flags and the next frame can differ too.

The emitted record has the electrode e_c, width W, gap G, offset start and
the code

.. code-block:: text

   code = min(code_c, K[e_c], ceiling_f)

where ceiling_f is the ceiling of the frame, read once when the interleaver
starts (see Checker and lockout) and held for the whole frame. An electrode
number at or above the electrode count has K = 0 and a charge limit of 0.

After the last pulse record the frame is closed by one terminator record with
present = 0, last = 1 and every other field 0.

Record path
-----------

From the take on, the pick, the electrode and code lookup and the clamp run as
a pipeline that writes the records of the frame, and then its terminator, into
a record FIFO. The FIFO is drained by wci_link through ``pulse_o`` and
``pulse_ready_i``, and the checker sits between the FIFO and ``pulse_o``. A
full FIFO stalls the pipeline, and no record is lost or repeated. Because the
codes use the ceiling of the frame and the code limits do not change within a
frame, the records do not depend on how far the pipeline runs ahead of
wci_link. The worst-case timing of this path is given in Record timing.

Record timing
-------------

Cycles are counted from the take, the cycle in which ``link_req_i.take`` is
high (cycle 0). The record path has these stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - Window update
     - cycle 0
   * - Start (earliest start of the first step, ceiling sampled)
     - 1, or 17 when the slot started a ceiling computation (Checker and
       lockout)
   * - Interleaver step: catch-up and first tree levels, last tree levels,
       placement with the channel lookup
     - 3, plus 1 for every catch-up cycle
   * - Code limit lookup and clamp, write to the record FIFO (2 entries)
     - 1
   * - Checker: multiplier operands, product, verdict into the register
       that drives ``pulse_o``, a new record every 3 cycles
     - 3
   * - Record on ``pulse_o``
     - from the next cycle

A catch-up cycle moves every selected channel that is behind S0 by one
period, so the catch-up of a step takes as many cycles as the channel that is
furthest behind needs periods. While wci_link takes every record on offer,
record i of a frame (the terminator is record n, after n pulses) is handed
over in cycle 9 + w + 3i + k_0 + ... + k_i, where k_j is the number of
catch-up cycles of step j, and w is 16 when the slot started a ceiling
computation (a ramp step) and 0 otherwise. The terminator of an empty frame
is handed over in cycle 6. A step costs at least 3 cycles, so the checker
keeps up with the interleaver, and the FIFO and the checker hold back the
interleaver only while wci_link holds a record it keeps.

The catch-up of the first step is bounded by the backlog the window rules
leave. A channel that is not carried has d[c] >= 0 after the window update,
so it is at most 16 x S0 behind. S0 is below P <= 4,000 ticks in a step that
places a pulse, and at most 3,999 + 573 + 255 - 500 = 4,327 ticks in a step
that ends the frame at once after a hop change from 32 to 4. A carried
channel was caught up at the last step of its frame to d[c] > 16 x S0_end -
T_prev, and channels are carried only when S0_end >= P_prev. After the window
update it is therefore less than T_prev + 16 x max(E - P_prev, 255) behind
the first S0, where the 255 covers a larger min_gap or spacing committed in
between. Without a coarse step the largest backlog is at most 65,534 + 16 x
3,500 = 121,534 sixteenths (7,596 ticks), after a frame at hop 4 with a period
of 65,535 and a commit to hop 32. Because T >= 16 x SPACING_MIN_TICKS, it
costs at most 120 catch-up cycles in the large build and 60 in the small
build. A coarse step of 62 samples at the same slot raises the backlog to
65,534 + 16 x 11,250 = 245,534 sixteenths (15,346 ticks), which costs at most
243 and 122 cycles. A channel that is not carried needs at most 68 and 34,
because a coarse step only moves S0 earlier.

In a later step every channel is less than 16 x A + T_c behind, where A is
the advance of S0 in ticks since the previous step, because the previous
catch-up left it less than one period behind and the picked channel moved on
by one period. With T_c >= 16 x S this needs at most ceil(A / S) catch-up
cycles. Over a frame S0 advances by at most P - 1 + D in steps of at least D
= max(L + min_gap, S), and the frame has n <= floor((P - 1) / D) + 1 pulses,
so the steps after the first cost at most 3n + (P - 1 + D + n(S - 1)) / S
cycles. This is largest with D = S, at 319 cycles with n = 64 in the large
build and 160 cycles with n = 32 in the small build.

The first presence bit is loaded at the edge that ends the link_bit cycle of
bit 31 of the frame, 991 cycles after the take, so the first record that
wci_link keeps, or the terminator, must be taken by cycle 990. A fine
correction of the timebase falls at c = 2001, outside the 992 cycles from the
slot at c = 2912, so this time does not change. Until then wci_link takes
every record on offer, so the first record comes by cycle 9 + 16 + 120 = 145
and the terminator by cycle 145 + 319 = 464 in the large build, and by cycles
9 + 16 + 243 = 268 and 268 + 319 = 587 after a coarse step.

wci_link takes nothing while its buffer holds a kept record, so the interval
to the next kept record is counted from the cycle in which the presence bit of
the held record is loaded. The next presence bit follows 40 ticks later. At
most one of these ticks is a corrected tick of 31 or 33 cycles, so the next
presence bit follows at least 1,279 cycles later, and the next kept record, or
the terminator, must be taken within 1,278 cycles. The interleaver has
meanwhile filled the FIFO and waits at the placement of a step. From the load
the two records of the FIFO pass the checker at one every 3 cycles, the
waiting record is handed over at most 10 cycles later, and every later step
costs its 3 + k_j cycles, at most 319 in all. The bounds hold with the largest
backlog, the ceiling of a ramp, and the longest frame with every pulse
suppressed or skipped by wci_link except the kept one:

.. list-table::
   :header-rows: 1

   * - Interval
     - Large
     - Small
     - Limit
   * - Take to the first record
     - 145
     - 85
     - 990
   * - Take to the first record, first frame after a coarse step
     - 268
     - 147
     - 990
   * - Take to the terminator, and to every record up to the first that
       wci_link keeps
     - 464
     - 245
     - 990
   * - The same, first frame after a coarse step
     - 587
     - 307
     - 990
   * - Presence bit of a kept record to the next record that wci_link keeps,
       or to the terminator
     - 329
     - 170
     - 1,278

Empty frames
------------

A taken frame is empty, and consists of the terminator alone, when at its slot

* enable is 0, or
* the checker is in the locked state, or
* the hold-off is running: n + P < 8,700, where n is the number of
  ``tick_i.link_bit`` cycles since reset release, before the slot cycle.

An empty frame leaves the timers as a drop does: steps 1 to 4 above run with
active = 0 and nothing else changes. A dropped frame and a slot without an
analysis frame behave the same way.

Checker and lockout
-------------------

The checker keeps its own copy of the previous emitted pulse (start and end),
reduced by E at every slot exactly like the scheduler's, and its own
multiplier. It takes ``tick_i.hop`` and ``timebase_i.coarse`` itself in the
slot cycle and derives P and E from them, so a wrong step in the scheduler
cannot move its timeline. It checks every record with present = 1 as it
leaves the record FIFO, so it sees exactly the records that are handed to
wci_link, against:

.. list-table::
   :header-rows: 1

   * - Check
     - Violation when
   * - Window
     - offset >= P, also in a frame after a coarse step
   * - Non-overlap and gap
     - offset < prev_end + min_gap
   * - Budget
     - offset < prev_start + S
   * - Phase width
     - width < 2
   * - Interphase gap
     - gap < 1
   * - Charge
     - code x width > limit[electrode] (active copy)

A record that passes goes to ``pulse_o`` unchanged and becomes the checker's
previous pulse. A record that fails is replaced by a record with present = 0,
last = 0 and every other field 0, the checker's previous pulse is kept, and
``status_o.violation_event`` is high for one cycle. The scheduler is not told,
so its own timeline still contains the suppressed pulse.

The first violation moves the checker from normal to ramp with j = 0. In ramp,
every following slot increments j, and

.. code-block:: text

   ceiling = floor(255 x (R - j) / R)      j < R
   locked                                  j >= R

so with R = 4 the next four slots give ceilings of 191, 127 and 63, then the
lock. R = 0 locks at the next slot. The ceiling changes only at a slot and
applies to the frame of that slot. It is 255 in the normal state. The state is
updated at the slot before the frame is found empty or not, so the slot that
reaches j = R already carries an empty frame, as does every slot in the locked
state. A violation in ramp keeps the ramp going.
``command_i.clear_lockout`` returns to normal with a ceiling of 255 at once.
A violation changes the state at the edge that starts the cycle in which
``status_o.violation_event`` is high. A clear_lockout in the cycle before that
edge wins over the violation, and so does a clear_lockout in the slot cycle
over the step of the slot.

Whether a frame is empty is decided at the take from the state left by the
slot, so a clear_lockout in the slot cycle or earlier lets the frame carry
pulses, and a later one leaves empty a frame whose slot locked the checker.
The clamp reads the ceiling once per frame, in the cycle in which the
interleaver starts. That is the cycle after the take, or 17 cycles after the
take when the slot started a ceiling computation. The computation is started
at every slot that finds the checker in ramp and does not lock it, even when a
clear_lockout in the slot cycle returns it to normal, and it takes 16 cycles.
A clear_lockout before the sample cycle applies to the frame. A clear_lockout
in the sample cycle or later, and a violation, change the state and
``status_o.lockout`` at once but the codes of the next frame only.
``status_o.lockout`` is high in ramp and locked.
``status_o.stimulating`` is high when enable is 1, ``status_o.lockout`` is
low and the hold-off has ended, which is the case from the first slot at which
n + P >= 8,700 on.

Output
------

``pulse_o`` is registered and follows the valid/ready rule. ``frame_o`` is a
registered level. Records with present = 0 and last = 0 (suppressed pulses)
carry no pulse and are discarded by wci_link.

``electrode_fault_i`` is not used. Faulted electrodes are removed from the
selection by wci_map and their records are skipped by wci_link.

Clocking
--------

``busy_o`` is high at every slot and commit, while a frame is collected,
scheduled or handed over, while the code limits or the ceiling are computed,
during a table access and at a clear_lockout command. Until the hold-off has
ended it is also high in every ``tick_i.link_bit`` cycle, to count ticks.
