Bilateral synchronization (wci_bil)
===================================

A bilateral user wears two processors with their own crystals and implants. wci_bil locks the slot grid
of one processor (the follower) to the slot grid of the other (the leader) plus a programmed interaural
offset. Each side sends a short message to the other through the binaural radio of the SoC. The follower
timestamps the leader's message against its own slots, computes the phase error and steers its own
timebase with fine and coarse corrections (see Timebase, section Corrections). The leader never steers.

wci_bil is behind its own clock gate. While the role is off it gets no clock edge and ``bin_tx_o`` and
``bin_active_o`` are low. Otherwise its clock runs in every ``tick.sample``, ``tick.slot`` and
``tick.commit`` cycle, in every cycle with a received bit, at the link ticks of a message being sent or
received, and for the few cycles of each decision.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``bin_tx_o``
     - out
     - 1
     - Message bits to the radio, one bit per link tick, MSB first
   * - ``bin_active_o``
     - out
     - 1
     - High while a message is being sent
   * - ``bin_strobe_i``
     - in
     - 1
     - Bit strobe from the radio, asynchronous, one rising edge per received bit
   * - ``bin_data_i``
     - in
     - 1
     - Received bit, asynchronous, valid around the rising edge of ``bin_strobe_i``

``bin_strobe_i`` and ``bin_data_i`` pass through one two-flop synchronizer in wci_ctl, exactly as the
back-telemetry inputs do, with the same timing conditions and the same reset behaviour (see Timebase,
section Back telemetry). A rising edge of the synchronized strobe gives one received bit. Received bits
are ignored while the role is off.

``bin_tx_o`` and ``bin_active_o`` are flops and change at the edge that ends a ``tick.link_bit`` cycle.
Bit j of a message that starts at link tick T is on ``bin_tx_o`` from that edge of tick T + j until the
edge of tick T + j + 1, and ``bin_active_o`` is high for exactly the 42 ticks of the message. Both are low
between messages and in reset.

Registers
---------

The block is register block 12, at APB address 0x0280 + 4 x word. The unit sees the committed copy,
which changes only at a commit.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Name
     - Reset
     - Meaning
   * - 0
     - 1:0
     - role
     - 0
     - 0 off, 1 leader, 2 follower, 3 off
   * - 0
     - 15:8
     - interval
     - 1
     - A message opportunity in every interval-th slot (0 acts as 1)
   * - 0
     - 31:16
     - offset
     - 0
     - Interaural offset O in ticks, signed, follower only
   * - 1
     - 15:0
     - latency
     - 0
     - Radio latency L in cycles, follower only
   * - 1
     - 23:16
     - lock_window
     - 8
     - Largest phase error in cycles that counts toward lock
   * - 1
     - 31:24
     - unlock_window
     - 64
     - A phase error above this many cycles while locked loses lock
   * - 2
     - 4:0
     - kp_shift
     - 6
     - Proportional gain shift
   * - 2
     - 12:8
     - ki_shift
     - 10
     - Integral gain shift
   * - 2
     - 23:16
     - lock_count
     - 12
     - Consecutive steering messages within both windows that declare lock (0 acts as 1)
   * - 2
     - 31:24
     - loss_count
     - 8
     - Slots without a steering message that lose lock (0 acts as 1)
   * - 3
     - 7:0
     - settle_window
     - 2
     - Largest change in cycles of the phase error from the previous steering message that counts
       toward lock
   * - 0
     - 7:2
     - reserved
     - 0
     - Ignored
   * - 2
     - 7:5, 15:13
     - reserved
     - 0
     - Ignored
   * - 3
     - 31:8
     - reserved
     - 0
     - Ignored

The live registers BIL_PHASE, BIL_FREQ, BIL_DISCARD and BIL_PEER, the STATUS bit BIL_LOCKED and the
interrupt bits BIL_CONFLICT, BIL_MISMATCH, BIL_LOCK and BIL_UNLOCK are given in Registers.

A commit that changes the role resets the unit to the state it has after reset: unlocked, with the
integral, the frequency word, the accumulator, every count and the peer record at zero, no coarse step
pending and no message open. A commit that leaves the role unchanged keeps the state, and the new values
apply from the commit cycle on.

Positions
---------

The position of a cycle is its distance in cycles from the last slot of the own timebase, counted on
the nominal cycle number c of the timebase (``timebase.cycle``), so a stalled cycle has the position of
the one before and a skipped cycle number is skipped. With n the number of ``tick.sample`` cycles since
the last ``tick.slot`` cycle, the position is

  pos = 4000 n + c - 2912.

The slot cycle has position 0. Positions are below 252,000 and are held in 18 bits.

Message
-------

Every message has 42 bits, sent MSB first:

.. list-table::
   :header-rows: 1

   * - Bits, in order
     - Field
     - Content
   * - 8
     - sync
     - 0x4E
   * - 1
     - role
     - 0 leader, 1 follower
   * - 5
     - hop
     - hop - 1 of the sender (``tick.hop`` at the slot of the opportunity)
   * - 8
     - slot
     - The sender's slot count modulo 256 at that slot
   * - 4
     - status
     - locked, lockout, stimulating, asleep (MSB first) at that slot
   * - 16
     - crc
     - CRC-16-CCITT (polynomial 0x1021, initial value 0xFFFF, MSB first, no final inversion) over
       the 18 bits from role to status

The slot count counts the unit's own slots from zero, starting after reset or the commit that set the
role. The leader's locked bit is always 0.

Sending
~~~~~~~

The message opportunities are the slots at which a countdown from interval - 1 reaches zero. The
countdown starts at zero at the first slot after the role is set, so that slot is an opportunity. At an
opportunity a message is sent, except in these cases:

* The follower is unlocked, and the previous opportunity sent a message. An unlocked follower therefore
  sends at most every other opportunity, so its own message cannot hide every leader message from a
  half-duplex radio, whatever the phase of the two grids.
* The previous message is still waiting for its start tick or being sent, up to and including the
  cycle of the tick that starts its last bit. The opportunity is then skipped.

The first case and the locked status bit of the message use the lock state at the start of the slot cycle,
before the loss-of-lock check of that slot and before the decision on a burst judged in that cycle.

The message starts T link ticks after the slot, counting the slot's own tick as tick 0. With
P = 125 x hop ticks at the slot and Ph = floor(P / 2):

* leader: T = 16,
* follower: T = 16 + Ph - O', where O' is the offset clamped to the range -(Ph - 1) to Ph - 1.

When the follower is locked, its slots lie O ticks after the leader's, so the two messages start half a
frame period apart and a half-duplex radio never has both at once.

Receiving
~~~~~~~~~

Received bits are grouped into bursts. A burst starts with a bit while no burst is open. A burst is
closed at the third link tick after its last bit, counting link ticks that come in cycles after that bit.
A bit in the cycle of that third tick still belongs to the burst, which then stays open.
The radio must therefore deliver the bits of one message at most two ticks apart, and leave at least three
ticks between messages.

The timestamp of a burst is the position of its 8th bit. A burst whose 8th bit comes before the first
slot after reset or after the role was set has no timestamp. At the tick that closes a burst the burst is
judged. It is valid when it has exactly 42 bits, its first 8 bits are the sync word and its CRC matches.
A burst that is not valid is discarded and gives one ``discard_event``, which BIL_DISCARD counts.

For a valid message wci_bil

* stores role, hop, slot and status in the peer record (BIL_PEER),
* gives ``conflict_event`` when the message's role equals the own role,
* gives ``mismatch_event`` when the message's hop differs from ``tick.hop``.

A valid message is a steering message when the unit is a follower, the message's role is leader, its hop
equals ``tick.hop``, it has a timestamp, and no coarse step was pending at its timestamp (see Coarse
step). Every other
message counts as missing for the loss of lock. The leader uses messages only for the peer record and the
events above.

Phase error
~~~~~~~~~~~

For a steering message with timestamp ts the expected arrival is

  A = 32 x (16 + 7 - O) + L

with O the offset register and L the latency register. L is the number of cycles from the leader's link
tick of its sync word's last bit to the cycle in which the follower's received bit for it is valid,
which includes the synchronizer. With Pc = 4000 x hop cycles, the phase error e is ts - A wrapped into
the range -Pc / 2 to Pc / 2 - 1. A positive error means that the follower's grid is early and must be
delayed. The error of the last steering message is held in BIL_PHASE.

Loop
----

The loop state is the lock flag, a run count of settled errors within the lock window, the integral I, the
frequency word W and the accumulator S. I and W are in units of 2^-16 cycles per sample and are clamped
to -65,536 to 65,536 (one cycle per sample). All shifts below are arithmetic and round toward minus
infinity.

For each steering message, at the tick that closes its burst:

1. If the unit is unlocked and |e| > 2000, a coarse step is requested (see Coarse step) and the run
   count is cleared. I and W are kept.
2. Otherwise, with p = (e x 65536) >> kp_shift and u = I + p, the loop is saturated when |u| > 65,536.
   W becomes u clamped. Only when the loop is not saturated, I becomes I + ((e x 65536) >> ki_shift),
   clamped. So the integral is frozen while the loop is saturated.
3. In case 2, the run count is incremented (saturating at 255) when |e| <= lock_window and
   |e - e_prev| <= settle_window, where e_prev is the error of the previous steering message as held in
   BIL_PHASE. e_prev is 0 after reset or a role change, and it is also the error of a message that asked
   for a coarse step. Otherwise the run count is cleared. A phase that still swings through the lock
   window therefore does not lock. An unlocked unit whose run count reaches lock_count becomes locked and gives ``lock_event``.
   A locked unit with |e| > unlock_window becomes unlocked, clears the run count and gives
   ``unlock_event``.

With the cycle of the closing tick as cycle 0, the peer record and the conflict, mismatch and discard
events change in cycle 1. For a steering message, BIL_PHASE changes in cycle 11, BIL_FREQ in cycle 12,
the lock state and its event in cycle 13, and a coarse step is requested in cycle 16.

The unit counts its own slots since the last steering message, saturating at 255. A steering message
clears the count, and a message judged in a slot cycle clears it instead of that slot's increment, so
that slot has no check below. At every slot at which the count is at least interval + 1 (one
opportunity without a steering message), W becomes I and I is left unchanged, so no phase correction is
made without a message and the frequency is held (holdover). At every slot at which the count is at least loss_count, a locked
unit becomes unlocked, clears the run count and gives ``unlock_event``. Both compare with the count
after the slot's increment, so a commit that lowers interval or loss_count acts at the next slot.

In every ``tick.sample`` cycle of a follower, S becomes S + W. If the result is at least 65,536,
65,536 is subtracted and a lengthening fine correction is requested. If it is at most -65,536, 65,536
is added and a shortening fine correction is requested. A new W is used from the first ``tick.sample``
cycle after the tick that closed the message, or after the slot that set it. The leader's W and S stay
zero.

Coarse step
~~~~~~~~~~~

With e' = e when e >= 0 and e' = e + Pc otherwise, the step is k = floor((e' + 2000) / 4000) samples,
so that 0 < k < hop and the error left after the step is at most half a sample. The request goes to
the timebase, which lengthens one slot interval by k samples. The step is pending from the request to the
slot that ends the lengthened interval, which carries k (``timebase.coarse``). A message with its
timestamp in that time was measured on the old grid and is not used. A timestamp in the cycle of the
slot that carries k is on the new grid (position 0) and counts as not pending. It is not counted as discarded.

Settings
~~~~~~~~

Let d be the drift of the follower's grid against the leader's in cycles per sample and
Kp = 2^-kp_shift cycles per sample per cycle of error. In the settled loop the phase stands still, so
W = I + Kp x e = d and the error is e = (d - I) / Kp. A lock declared on errors within the lock window w
therefore leaves an integral error |d - I| of at most Kp x w. In a holdover W = I, so the grid moves by
d - I per sample, and a holdover of L samples (slots x hop) adds at most L x Kp x w to the slot error.
The bound holds only when the loop has settled. While the error passes through the lock window on its
way to zero, |d - I| can be far above Kp x w, and successive errors then differ by more than the settle
window, which clears the run.

The loop gains per slot are hop x 2^-kp_shift and hop x 2^-ki_shift, so one pair of shifts cannot serve
every hop. The settings below keep the proportional gain per slot between 0.09 and 0.25 and the damping of
the linear loop between 0.6 and 1.0 at every hop. The reset values are the row that holds the reset
hop 8. Software must program the row of the hop in use, in the same commit as a hop change that leaves
the range.

.. list-table::
   :header-rows: 1

   * - Hop
     - kp_shift
     - ki_shift
     - lock_window
     - settle_window
     - lock_count
     - loss_count
     - unlock_window
   * - 4 to 5
     - 5
     - 9
     - 8
     - 2
     - 12
     - 8
     - 64
   * - 6 to 11
     - 6
     - 10
     - 8
     - 2
     - 12
     - 8
     - 64
   * - 12 to 32
     - 7
     - 11
     - 8
     - 2
     - 12
     - 8
     - 64

With these settings the bound L x Kp x w over the 7 slots that a loss count of 8 allows is 5 to 14 cycles,
which leaves room within the 32 cycles allowed once locked for the error at the start of the holdover.

``make bil-sweep`` measured these settings in the simulation of two processors at hops 4, 8, 16 and 32,
with the follower's crystal 40 and 100 ppm fast and slow. The other hops were not simulated. The sweep
ran 18 initial phases for each hop and drift, among them first errors of 1,990 and 2,010 cycles of either
sign at the coarse limit. From each lock it branched holdovers of 1 to 7 lost leader messages after the
lock message and after each of the 20 messages that follow it. Every one of the 288 cases met both
targets, which are a lock within 300 ms of the first valid message and a slot error within 32 cycles from
the lock on. A holdover of 7 lost messages brings the slot count to the loss count and unlocks the
follower, and its slots were compared up to the unlock.

.. list-table::
   :header-rows: 1

   * - Hop
     - Longest lock time (ms)
     - Largest slot error once locked (cycles)
   * - 4
     - 211.25
     - 11.8
   * - 8
     - 216.50
     - 11.5
   * - 16
     - 250.00
     - 5.6
   * - 32
     - 254.00
     - 11.5

The longest lock times come from an error of about 2,000 cycles that the drift widens. The follower
then slews at the clamp of one cycle per sample for about 200 ms before the loop settles. With kp_shift 8
and ki_shift 12 at hop 32 that case took 310.00 ms, so the row for hops 12 to 32 uses 7 and 11.

Status
------

.. list-table::
   :header-rows: 1

   * - Field of ``wci_bil_status_t``
     - Meaning
   * - locked
     - Follower locked, shown in STATUS and in the sent status
   * - lock_event, unlock_event
     - One cycle when lock is gained or lost
   * - conflict_event, mismatch_event
     - One cycle for a valid message with the own role or another hop
   * - discard_event
     - One cycle for a discarded burst
   * - phase_error
     - e of the last steering message, 18 bits signed
   * - freq
     - W, 18 bits signed
   * - peer
     - Valid flag and the fields of the last valid message

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - Burst with a wrong length, sync word or CRC
     - Discarded, counted in BIL_DISCARD, missing for the loss of lock
   * - Valid message with the own role
     - BIL_CONFLICT interrupt, missing for the loss of lock
   * - Valid message with another hop
     - BIL_MISMATCH interrupt, missing for the loss of lock
   * - Phase error within lock_window that moves by more than settle_window from the previous one
     - Run count cleared, no lock
   * - No steering message for interval + 1 slots
     - Holdover, W = I with I unchanged, also when W was saturated
   * - No steering message for loss_count slots, or |e| > unlock_window while locked
     - Unlocked, BIL_UNLOCK interrupt, coarse steps allowed again
   * - Reset of the leader
     - The follower sees no messages, holds over and unlocks, then locks again to the new grid
   * - Reset of the follower
     - The follower starts unlocked and locks again like at power-up

Every invariant of the forward link and the stimulation holds through every correction, because the
corrections keep the tick structure of every sample (see Timebase, section Corrections).
