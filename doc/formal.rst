Formal proofs
#############

The invariants that simulation is least likely to reach in every corner are proved with SymbiYosys on
the small build (16 channels, 16 electrodes, 4 strategies). There are proofs for the timebase
(wci_ctl_timebase), the forward link (wci_link), the pulse output (wci_stim, and wci_stim_checker on its
own), the strategy arbiter (wci_arb), the corrections of bilateral synchronization (wci_bil) and the
fade and state controller of the acoustic output (wci_aco_fade). Each proof drives one unit from unconstrained inputs that are limited only by the tick, configuration and
handshake rules of the interface specification. The unit is judged at its ports against a shadow model
kept in the proof wrapper, so the properties are stated in the terms of the specification and not of the
RTL. No formal-only build package is needed, because the proofs converge at the small build. The
acoustic output exists only in the large build, so wci_aco_fade is proved with the large build package.

Method
======

Every proof is a wrapper module in ``dv/formal`` with its own ``.sby`` file, and every ``.sby`` file
has two tasks:

* ``prove`` runs the smtbmc engine with bitwuzla in k-induction mode. The base case checks the first k
  cycles after reset, and the induction step shows that any k consecutive cycles that satisfy every
  assertion are followed by a cycle that satisfies them too. A passed ``prove`` task is therefore an
  unbounded proof, and k is only the induction depth.
* ``cover`` runs the smtbmc engine with yices as a bounded search up to the stated depth and must reach
  every cover statement. The covers show that the events which trigger the properties can happen under
  the assumptions, so a proof is not vacuous.

The properties are immediate assertions in clocked processes, because Yosys reads the wrappers through
``read_slang`` and accepts no sequence operators there. The RTL assertion macros are compiled out with
``SYNTHESIS`` in the proofs, and the same properties in concurrent form are run in Verilator (see
Concurrent assertions).

Each wrapper also asserts helper invariants that tie the internal state of the unit to the shadow model,
read through hierarchical references (for example the serializer position of wci_link against the
number of bits seen on the wire). They are proved together with the properties. They are needed only
to make the induction close, and a wrong helper makes the proof fail, never pass.

Every proof starts in reset. After the first cycle ``rst_ni`` is free, so a reset can occur in any
cycle, including in the middle of a frame. The cover tasks of the timebase and wci_bil proofs are the
exceptions (see Timebase and Bilateral synchronization). In the link, stim, arbiter and wci_aco_fade
proofs the tick strobes (the handovers and takes in wci_aco_fade) are inputs and can come in any cycle
allowed by the rules listed with each proof. The cycle
counts between ticks (32 cycles per link bit and 4,000 per sample, or 31, 33, 3,999 and 4,001 around a
fine correction) are not modelled there, so those proofs hold for every spacing that the rules allow,
the real one included. The timebase proof is the one that counts cycles.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit under proof
     - Engine (prove)
     - Depth (prove)
     - Engine and depth (cover)
   * - ``wci_ctl_timebase``
     - wci_ctl_timebase
     - smtbmc bitwuzla
     - unbounded (k-induction, k = 4)
     - smtbmc yices, 24
   * - ``wci_link``
     - wci_link with wci_link_telemetry
     - smtbmc bitwuzla
     - unbounded (k-induction, k = 4)
     - smtbmc yices, 72
   * - ``wci_stim``
     - wci_stim with scheduler, record FIFO, checker and dividers
     - smtbmc bitwuzla
     - unbounded (k-induction, k = 6)
     - smtbmc yices, 12
   * - ``wci_stim_checker``
     - wci_stim_checker with its output register
     - smtbmc bitwuzla
     - unbounded (k-induction, k = 4)
     - smtbmc yices, 24
   * - ``wci_arb``
     - wci_arb
     - smtbmc bitwuzla
     - unbounded (k-induction, k = 4)
     - smtbmc yices, 40
   * - ``wci_bil``
     - wci_bil
     - smtbmc bitwuzla
     - unbounded (k-induction, k = 4)
     - smtbmc yices, 56
   * - ``wci_aco_fade``
     - wci_aco_fade
     - smtbmc bitwuzla
     - unbounded (k-induction, k = 4)
     - smtbmc yices, 24

The abc pdr engine was also run on the link, checker and arbiter wrappers and did not converge within
several minutes, because the shadow comparisons are arithmetic. It is not used, and it was not run
again on the checker wrapper of the rebuilt record path. It has not been tried on the timebase
wrapper. On the wci_aco_fade wrapper it gave no result within 180 s.

Timebase (wci_ctl_timebase)
===========================

The wrapper drives wci_ctl_timebase with free corrections and gives it a committed hop, which is loaded
at every ``copy_o`` from a free value clamped to 4..32. The shadow follows c = ``timebase_o.cycle``. It
counts the strobes and cycles of every sample period and the link ticks and sample periods of every slot
interval. It also keeps the fine correction that waits, applied by the rule of the interface
specification, section Corrections, and the coarse step k that was accepted. A coarse request is
accepted when ``steer_i.coarse`` is high with ``steer_i.samples`` = k other than 0 and no step waits or
is in progress, and the step is kept until the slot that carries it.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - Cycle sequence
     - c is below 4,000 and advances by 1, wrapping from 3,999 to 0. A lengthening holds c = 2001 for
       one more cycle and a shortening goes from c = 2000 to c = 2002, both in the sample period that
       the rule gives.
   * - Sample strobe
     - ``tick_o.sample`` is high exactly when c = 0.
   * - Sample length
     - Every sample period has 4,000 cycles, 4,001 with a lengthening and 3,999 with a shortening, and
       never both. No fine correction is applied in a sample period that already has one.
   * - Strobes per sample
     - Every sample period has exactly 80 ``pdm``, 32 ``tdm_bit`` and 125 ``link_bit`` strobes.
   * - Boundary and slot
     - ``boundary`` is high only at c = 512 and at most once per sample period. ``slot`` is high only at
       c = 2912 after a boundary in the same sample period.
   * - Slot interval
     - From one slot to the next there are 125 x (h + k) link ticks, where h is ``tick_o.hop`` at the
       first slot and k is ``timebase_o.coarse`` at the second. The first slot after reset is counted
       from a slot with the reset hop at c = 2912 of the sample period before reset.
   * - Coarse value
     - ``timebase_o.coarse`` is 0 outside slot cycles. In a slot cycle it is 0 or the accepted k.
   * - Coarse placement
     - The first slot after an accepted request carries the step. It can pass without the step only
       when the request came from c = 511 of a boundary period up to the cycle before its slot, and the
       next slot then carries it.

The helper invariants tie the PDM and TDM phase counters and the position of every strobe to c, and the
partial counts of the shadow to c. They match the waiting fine correction of the unit to the shadow, and
place the boundary and the slot in the sample period in which the period count of the unit
(``periods_left_q``) is 0. They also match the accepted step and its held flag (``coarse_q``,
``coarse_held_q``) to the shadow, and the periods left in the slot interval to h + k of the interval in
progress.

Assumptions:

* The prove task starts in reset, and ``rst_ni`` is free after the first cycle.
* ``steer_i`` is free in every cycle. Fine and coarse requests can therefore come in any cycle,
  together, back to back and while a correction waits, with any k from 0 to 63.
* The committed hop changes only at ``copy_o`` and takes any value in 4..32. ``commit_pending_i``,
  ``sleep_samples_i`` and ``wake_i`` are free.

The cover task does not start in reset, because a fine correction lies thousands of cycles after reset
and a coarse step tens of thousands. Its wrapper assumes every property and helper instead of asserting
it, leaves ``rst_ni`` free from the first cycle, and starts from any state that meets them. It reaches
each of five cases at step 2: a lengthening, a shortening requested with c = 2000, a shortening that
waited, a step carried by the first slot, and a step carried by the next slot after one that passed
without it. This shows that every case is consistent with the properties and helpers, not that it is
reached from reset.

Left out: the pins ``pdm_clk_o``, ``tdm_bclk_o`` and ``tdm_fsync_o``, and the ``frame_start``,
``slot_frame``, ``commit``, ``wake``, ``asleep`` and ``frame_id`` fields of ``tick_o``. Sleep and the
commit rule are therefore not checked, and ``copy_o`` is used only to load the hop. ``steer_i`` is
free here, so the bound k <= 62 that the stim proofs assume at a slot follows only together with the
wci_bil proof, which shows that wci_bil requests 0 < k < hop (see Bilateral synchronization).

Forward link (wci_link)
=======================

The shadow reads the header of every frame from ``link_data_o``: bit k of a frame is the value in the
k-th ``tick_i.link_bit`` cycle in which ``link_active_o`` is high.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - Slot decision
     - In the cycle after a slot with ``slot_frame``, exactly one of ``link_req_o.take`` and
       ``link_req_o.drop`` is high. In every other cycle both are low.
   * - Counted drop
     - ``status_o.drop_event`` equals ``link_req_o.drop`` in every cycle.
   * - Frame per take
     - A take starts a frame in its own cycle (``link_active_o`` rises), and a drop leaves
       ``link_active_o`` low.
   * - Frame type
     - The type bit of a frame on the wire is 1 exactly when the frame was started by a take.
   * - Restart
     - The restart bit is 1 in the first frame after reset and 0 in every later frame.
   * - Sequence
     - The sequence field of the first frame after reset is 0, and that of every later frame is the
       previous one plus 1 modulo 256, for stimulation and keepalive frames alike.

Assumptions:

* ``slot_frame`` is high only with ``slot``. A slot is also a ``link_bit`` cycle, is never a commit
  cycle and never comes while ``link_active_o`` is high, because a frame always ends before the next
  slot.
* ``cfg_i`` changes only in a commit cycle. ``pulse_i`` and ``cfg_req_i`` hold their payload until they
  are accepted.
* ``link_bit``, ``hop``, ``frame_id``, ``frame_i``, ``command_i`` and ``bt_bit_i`` are otherwise free.
* The cover task also holds ``link_bit`` high in every cycle and sends no records, telemetry bits,
  table accesses or commands, which keeps its traces short. The cover reaches the sequence check of a
  second stimulation frame at step 69.

A fine correction changes only the spacing of link ticks, and a coarse step only lengthens a slot
interval. Both spacings are free here, so the proof covers the corrections as it stands.

Left out: the record and CRC fields of the frame, the telemetry protocol, and the frame length. That a
frame ends before the next slot is assumed from the frame length rule of the specification, not proved.

Pulse output (wci_stim)
=======================

The proof runs the whole unit: the scheduler, the lookup and clamp stages, the record FIFO, the checker
and the limit and ceiling dividers. The properties are asserted on the output register of the checker,
whose single entry (``STIM_OUTPUT_DEPTH`` = 1) drives ``pulse_o``. They hold for every record there with
present = 1 in every cycle it is offered, and therefore for every present record handed over. The shadow
keeps the previous present record handed over (start and end = start + 2 x width + gap). At every slot
it moves the record back by the epoch step 125 x (hop + k), where hop is ``tick_i.hop`` and k is
``timebase_i.coarse`` in the slot cycle, and takes P = 125 x hop as the length of the new window. It
drops the record once it ended more than 255 ticks before the epoch, because no start at or after the
epoch can then break either rule against it. The wrapper is written for any output depth and judges each
queued record against the present record ahead of it, which at depth 1 is always the shadow record. The
shadow, the five rule assertions and the helper invariants on the window length, the epoch step and the
previous pulse are in the module wci_stim_shadow (``wci_stim_shadow.sv``), which both stim wrappers
connect to the output register of the checker.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - Window
     - offset < P of the current window
   * - Biphasic
     - width >= 2 and gap >= 1
   * - Charge
     - code x width <= limit of the electrode in the active charge limit table, with a limit of 0 for an
       electrode at or above the electrode count
   * - Non-overlap
     - offset >= previous end + min_gap
   * - Budget
     - offset >= previous start + S, with S = max(spacing, SPACING_MIN_TICKS)

The rules use the committed min_gap and spacing of the current cycle. The helper invariants match the
frame flag of the unit to the take and the terminator handed over, and keep the scheduler, the clamp
stage, the record FIFO, the two check stages and the output register empty outside an open frame and
behind a terminator. They also match the window length, the epoch step and the previous pulse held by
the checker, and the window length and epoch step that wci_stim gives its scheduler, to the shadow. The
step is kept between P and P + 125 x 62.

Assumptions:

* ``slot_frame`` is high only with ``slot``. ``link_req_i`` is made as wci_link makes it: take in the
  cycle after a slot with ``slot_frame`` when ``frame_o.ready`` is high and ``frame_o.frame_id``
  equals ``tick_i.frame_id``, otherwise drop.
* A taken frame is handed over completely, up to its record with last = 1, before the next slot and the
  next commit. Neither a slot nor a commit comes in the cycle of a take, and a slot is never a commit
  cycle.
* ``tick_i.hop`` is in 4..32 in every cycle. ``cfg_i`` changes only in a commit cycle. ``map_i`` and
  ``cfg_req_i`` hold their payload until they are accepted.
* k is at most 62 (``STIM_COARSE_MAX``) at a slot and free in every other cycle, and
  ``timebase_i.cycle`` is free. Any slot can therefore carry any step, not only the steps that the
  timebase makes.
* ``strategy_i``, ``command_i``, ``electrode_fault_i``, ``pulse_ready_i``, ``link_bit`` and
  ``frame_id`` are otherwise free, as are the contents of ``map_i``, ``cfg_req_i`` and ``cfg_i``.

The cover reaches the handover of the terminator of an empty frame at step 10. It has no coarse step,
and the checker proof below covers one.

Left out: the charge limit is read from the active table of the unit and not from a shadow of the
configuration bus. The records of the scheduler and the clamp stage are not checked against the rules,
so the proof holds for any record they produce. The ramp-down, the lockout and ``status_o`` are not
checked. The proof shows that no record that breaks a rule is handed over as present, not that a
passing record is kept. The 8,700-tick hold-off puts every non-empty frame beyond any bounded depth, so
the cover reaches only an empty frame, and the reachability of a passing record is shown by the checker
proof below. The induction is not affected by the hold-off.

Checker (wci_stim_checker)
==========================

This proof isolates wci_stim_checker with its multiplier and output register. Records, limits, spacing
and min_gap are free inputs, so it shows that the checker stops a violating record whatever the record
FIFO offers. The wrapper raises ``window_i`` in the cycle after ``slot_i`` as wci_stim does, and gives
the checker the limit of the offered record's electrode from a free limit table, with 0 at or above the
electrode count. ``hop_i`` and ``coarse_i`` give hop and k at a slot. The five properties of the
wci_stim proof are asserted on the output register by the same wci_stim_shadow module, whose shadow is
updated at every present record handed over and moved by 125 x (hop + k) at every slot. The spacing
input is used as given, without the ``SPACING_MIN_TICKS`` floor that wci_stim applies ahead of the
checker, so the budget rule is offset >= previous start + spacing.

The helper invariants keep the multiplier in step with the two check stages and the output register
empty in the window cycle. They match the window length, the epoch step and the previous pulse held by
the checker to the shadow, and keep the step between the window length and 125 x 62 above it.

Assumptions:

* ``hop_i`` is in 4..32 and ``coarse_i`` is at most 62 at a slot. Both are free in every other cycle.
  Spacing, min_gap and the limit table change only in commit cycles.
* No slot or commit comes while a record is offered, in the two check stages or held in the output
  register.
* A record is offered only after the first window cycle and never in a window cycle. An offered record
  is held unchanged until it is accepted.
* The checker accepts a record in any cycle in which its output register will have room, and the
  timing of offers, ``pulse_ready_i``, ``clear_i``, ``ramp_frames_i`` and the record contents are
  otherwise free.

The covers reach a present record with a nonzero code handed over with a previous pulse from an earlier
window (step 13), a present record handed over with a previous pulse from an earlier window after a slot
with a coarse step (step 13), and a record that is rejected by the charge check alone, inside the
window, biphasic and meeting both timing rules against a previous pulse (step 9).

Left out: the ramp-down, the lockout, the ceiling divider and ``violation_o``. The record FIFO of
wci_stim is replaced by the free record inputs, and its limit lookup by the one in the wrapper. As in
the wci_stim proof, a passing record that is suppressed would not make the proof fail, and the first
cover shows that one is sent.

Strategy arbiter (wci_arb)
==========================

The shadow counts the frames the active strategy has been in force (reset counts as a switch), keeps
its own token buckets with the refill rule of the specification, and takes one token from the bucket of
a vote that caused a switch as a tree request.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - Switch timing
     - ``strategy_o.active`` changes only at the edge that ends a ``tick_i.frame_start`` cycle.
   * - Switch cause
     - Every change follows a vote taken in the frame that has just ended.
   * - Dwell
     - At that vote the old strategy had been in force for at least max(DWELL_FRAMES,
       CROSSFADE_FRAMES) frames, with the register values of the vote.
   * - Token
     - If that vote was a tree request (OVERRIDE_ENABLE, ``image_error`` and ``vote_i.error`` all 0),
       the shadow bucket ``vote_i.bucket`` held at least one token at the vote.

Assumptions: boundaries are at least 10 cycles apart, because the blend divider needs 8 cycles after a
frame start. ``frame_start`` and ``commit`` come only with ``boundary``, ``cfg_i`` changes only in a
commit cycle, and ``vote_i`` holds its payload until it is accepted. ``image_error`` and the vote
contents are free. The covers reach a tree switch after more than one frame in force (step 25) and an
override or fallback switch (step 4).

Left out: the blend values, the confirmation count and the margin rule. The proof shows that no switch
comes too early or without a token, not that a due switch is made.

Bilateral synchronization (wci_bil)
===================================

The wrapper drives wci_bil at its ports, on the ungated clock. The cycle number c of
``timebase_i.cycle`` is a free input that follows the rules of the timebase, and the tick strobes are
tied to it. A steering message is decided in the 16 cycles after the link tick that closes its burst,
so no link tick, commit or hop change falls inside a decision. The shadow keeps the role in force
(``cfg_i.role`` of the previous cycle, with 3 read as off) and the previous cycle of ``tick_i.sample``,
of both requests and of the integral. The request properties compare ``steer_o`` with ``status_o`` and
``tick_i.hop`` of the same cycle. In the table, k is ``steer_o.samples``, e is
``status_o.phase_error``, W is ``status_o.freq`` and Pc = 4000 x ``tick_i.hop``.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - One request
     - ``steer_o.fine`` and ``steer_o.coarse`` are never high in the same cycle.
   * - Fine request
     - ``steer_o.fine`` is high only in the cycle after a ``tick_i.sample`` cycle, never in two
       cycles in a row, and only with the role follower.
   * - Coarse request
     - ``steer_o.coarse`` is never high in two cycles in a row, and only with the role follower while
       ``status_o.locked`` is low.
   * - Coarse range
     - 0 < k < ``tick_i.hop``.
   * - Coarse error and value
     - At a coarse request, e lies in -Pc / 2 to Pc / 2 - 1 with \|e\| > 2,000, and
       k = floor((e' + 2000) / 4000), where e' = e for e >= 0 and e' = e + Pc otherwise.
   * - Frequency clamp
     - W lies in -65,536 to 65,536 in every cycle.
   * - Leader
     - W is 0 and ``status_o.locked`` is low unless the role is follower.
   * - Lock window
     - ``status_o.lock_event`` comes only with \|e\| <= lock_window.
   * - Frozen integral
     - When the integral I changes other than at a role change, \|I + ((e x 65536) >> kp_shift)\| was
       at most 65,536 at full width in the cycle before, so I never moves while the loop is saturated.
   * - Role off
     - After reset, and from the cycle after the commit that sets the role off, ``bin_tx_o``,
       ``bin_active_o``, both requests, the five events and ``status_o.locked`` are low, and W and the
       peer record are 0. ``busy_o`` is low, except in a commit cycle that sets a role, where it is
       high.
   * - Role change
     - In the cycle after a commit that changes the role, the outputs listed under role off have the
       values given there.

I is not at the ports. W shows it only during holdover, which no output marks, so the frozen integral is
stated on the unit's integral (``loop_q.integral``), read through a hierarchical reference. The wrapper
computes the saturation itself, from e, ``kp_shift`` and I at full width. The unit limits the
proportional term to 19 bits before the sum, so the property also shows that this limit never changes
the saturation decision.

The settle test is stated on the unit's loop state as well. The wrapper keeps e of the decision before
the last one and the settle window in force at the last decision, both taken in the decision's error
step, and it forgets them at reset and at a role change. The flag of the last decision
(``loop_q.settled``) must be set exactly when the last e differs from the one before by at most that
settle window, and it must be clear before the first decision after reset or a role change. The run count
(``loop_q.run``) is non-zero outside the last two steps of a decision only with the flag set, so a message
that fails the settle test always clears the run. At ``status_o.lock_event`` the flag is set as well.

The coarse range together with the timebase proof bounds the step at a slot. The timebase carries the
k of the accepted request, and a request has k below the hop, which the CTL block clamps to 32, so k
is at most 31 at every slot.

The helper invariants place every step of the decision (``loop_q.step``, ``loop_q.shift``) at its cycle
after the link tick, which is c mod 32. They bound the accumulator (``acc_q``) after the offset, in each
step of the wrap into one frame period and after the fold. During the division they keep the partial
quotient (``loop_q.samples``) and the remainder equal to e' + 2000. They keep a burst that opens during
a decision below three bits, so no timestamp falls into a decision, and keep the timestamp of an open
burst below 2^18. They also match the role and the saturation flag of the unit (``role_q``,
``saturated_q``) to the shadow, keep I within the clamp, and hold the decision, the receiver and the
transmitter idle with the role off.

Assumptions:

* The prove task starts in reset, and ``rst_ni`` is free after the first cycle.
* c is below 4,000. It is 0 in reset and in the first cycle after it, and otherwise advances by 1
  and wraps from 3,999 to 0, except that c = 2001 can last one more cycle or c = 2000 can be followed
  by c = 2002. Any sample period can therefore have a fine correction, whether the unit asked for one
  or not.
* ``tick_i.sample`` is high exactly when c = 0 and ``tick_i.link_bit`` exactly when c mod 32 = 0.
  ``boundary`` comes only at c = 512, ``slot`` exactly at c = 2912 of a sample period with a
  boundary, and ``commit`` only with ``boundary``. Which sample periods have a boundary is free, so
  slot intervals of every length are covered, with and without a coarse step.
* ``timebase_i.coarse`` is 0 outside slot cycles and free at a slot.
* ``tick_i.hop`` is in 4..32. ``cfg_i`` and ``tick_i.hop`` change only in a commit cycle and hold their
  reset values in reset.
* Received bits (``bin_bit_i.valid``) are at least 11 cycles apart. The radio strobe is high and low
  for at least 100 ns each, so its rising edges are at least 12.8 cycles apart, and sampling on the
  clock and a late resolving synchronizer flop can bring two bits as close as 11 cycles. The bit
  values and the length and spacing of bursts are otherwise free.
* ``stim_status_i``, ``tick_i.asleep`` and the other fields of ``tick_i`` are free.

The cover task starts from any state that meets the properties and helpers, as in the timebase proof,
because a steering message is judged at least 3,000 cycles after reset even with a boundary in every
sample period, and more than 30,000 after the first boundary of the timebase. The decision is idle and
neither request is high in its first cycle, so the coarse request and the saturated decision follow a
steering message judged in the trace. It reaches a lengthening and a shortening fine request at step
2, a decision inside the lock window that fails the settle test at step 12, a decision with the loop
saturated at step 13 and a coarse request at step 17.

Left out: the message format and start tick on ``bin_tx_o``, the judgement of received bursts, the
peer record and the conflict, mismatch and discard events of a valid message, the phase error against
the timestamp, offset and latency, the run count against lock_count, holdover and loss of lock, the
accumulator S behind the fine
requests, and ``busy_o`` while a role is set. The proof shows when a request may come and what k it
carries, not that a due correction is made. With the role off, the slot count since the last steering
message and the position base of the unit still move at slots on the ungated clock, where the gated
unit gets no edge. The commit that sets a role resets both, so no output differs.

The properties also run as concurrent assertions in the bind module ``wci_bil_sva.sv``, which the
wci_bil unit test compiles and which sees the gated clock of the unit there. The two-processor and
top-level tests do not compile it. The settle, run count and lock properties of the wrapper are not in
the bind module, because they need the wrapper's copy of the error before, and only the lock window at
``status_o.lock_event`` is checked there.

The prove task was checked with a fault put into a copy of ``rtl/bil/wci_bil.sv``, one at a time, and
every fault made it fail. Only the busy fault is reached in the base case (step 2), because every other
fault needs a message or a slot. The others fail the induction step, with the assertions below. The
failing assertions are those of the counterexample that the solver finds, so the set can change when the
RTL is restructured even though the fault is still caught. The runs were made on the current file.

.. list-table::
   :header-rows: 1

   * - Fault
     - Failing assertions
   * - ``steer_o.samples`` is k + 1
     - ``coarse_value_a``
   * - 2,001 instead of 2,000 is added before the division
     - ``divide_quotient_a``
   * - A coarse step is also decided while locked
     - ``divide_error_a``
   * - The integral is updated while the loop is saturated
     - ``integral_frozen_a``
   * - The clamp allows 65,537
     - ``freq_clamp_a``
   * - A fine request is also raised after a slot
     - ``fine_after_sample_a``, ``fine_cycle_a``
   * - A message is sent at an opportunity with the role off
     - ``off_idle_a``
   * - A role change leaves the peer record
     - ``off_outputs_a``, ``restart_outputs_a``
   * - ``busy_o`` follows the sample, slot and link ticks with the role off
     - ``off_busy_a`` (base case)
   * - The settle test ignores its lower bound
     - ``settled_a``
   * - A message that asked for a coarse step passes the settle test
     - ``settled_a``
   * - A message that asked for a coarse step does not update the held error
     - ``settled_a``, ``divide_error_a``, ``divide_quotient_a``
   * - The run count ignores the settle test
     - ``run_settled_a``
   * - The lock window admits lock_window + 1
     - ``lock_rule_a``

Last run from ``make formal-wci_bil``, beside other builds: prove passed in 7 s (k-induction, k = 4)
and cover in 3 s, the elapsed times that SymbiYosys reports.

Acoustic fade and state (wci_aco_fade)
======================================

wci_aco_fade holds the state of the acoustic output (OFF, FILL, FADE_IN, ON, FADE_OUT, FLUSH), the fade
gain phi and the applied DELAY, and decides the load, the clear, the receiver enable and the stepping of
the integrators. The wrapper drives it at its ports. The shadow applies the two tables of the interface
specification of wci_aco (section Enable, fill and fades) at every handover, to the state that
``state_o`` shows before it. It keeps the new-sample count k of a fill and the flush count f itself,
together with the number of samples started since the last load or clear. In the table, D is
``delay_o``, n is ``fade_shift_i`` at the handover (taken as 12 above 12), the step is 2^(12 - n), and a
change is pending when ``change_i`` is high. A handover is a
``sample_i`` cycle, and a processed sample is one with ``start_o`` high.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
   * - Fade gain
     - phi (``phi_o``) lies in 0..4096. It changes only at the edge that ends a handover, by at most the
       step of that handover, to the value that the second table gives for the state in which the
       sample is processed.
   * - Receiver enable
     - phi is 0 while ``output_on_o`` is low. ``output_on_o`` rises only at the take of a sample that
       moved the unit from FILL to FADE_IN (k = D + 1), and it is high after every such take. It falls
       only at the take of the flush sample with f = 3, and it is low after every such take.
       ``output_on_next_o`` is the value that ``output_on_o`` takes at the next edge.
   * - Fill before fade-in
     - phi > 0 only when at least D + 2 samples have been started since the last load or clear.
   * - Blanking
     - After every processed sample, ``blank_o`` is high exactly when the sample was processed in FILL
       with k <= D. It holds until the next handover.
   * - Load and delay
     - ``load_o`` is high exactly at a handover in OFF with ENABLE = 1, or in FILL with ENABLE = 1 and a
       change pending or k = 0. phi is 0 at every load. ``delay_o`` changes only at the edge that ends
       a load cycle, and it takes ``delay_i`` of that cycle.
   * - Clear
     - ``clear_o`` is high exactly at a handover in OFF with ENABLE = 1.
   * - State sequence
     - After every handover, ``state_o`` is the next state that the two tables give. It holds between
       handovers, except that the take of the flush sample with f = 3 sets OFF. ``start_o`` is high at
       every handover except one in OFF with ENABLE = 0 and one in FILL with ENABLE = 0 and
       ``output_on_o`` low.
   * - OFF
     - In OFF, phi is 0 and ``output_on_o`` and ``stepping_o`` are low.
   * - Stepping
     - ``stepping_o`` is high at every take. In other cycles it is high exactly when the unit is not OFF
       and a take has come since the last clear.
   * - Settled
     - ``settled_o`` is high exactly in ON with no change pending.
   * - Reset
     - While ``rst_ni`` is low, the unit is in OFF with phi = 0 and ``output_on_o`` and ``stepping_o``
       low, without a clock edge.
   * - Fade-in bound
     - From the enable out of OFF, while every later handover has ENABLE = 1, no change pending and the
       same n, the unit is in ON with phi = 4096 from new sample D + 1 + 2^n on. The fade gain property
       shows that phi is below 4096 before that sample.
   * - Fall bound
     - At a handover that follows 2^n + 3 or more handovers with ENABLE = 0 and the same n, the unit is
       in OFF.

The two bounds are stated on counts of handovers kept in the wrapper, so they are invariants like the
other properties and hold for every D (0 to 255) and every n (0 to 15). A new n restarts the count of
the fall bound, because the fade-out from any phi then takes at most 2^n samples.

The helper invariants keep the count of the unit (``count_q``) equal to k in FILL and to f in FLUSH,
with k <= D. The started samples equal k in a fill after its first sample and are at least D + 1 in
FADE_IN. They keep phi at 0 in
FILL and FLUSH, below 4096 in FADE_IN, at 4096 in ON and above 0 in FADE_OUT, and ``output_on_o`` high
in ON, FADE_OUT and FLUSH and in FADE_IN after the take of its first sample. ``blank_o`` is high only in
FILL, a take is awaited only outside OFF, and the flush sample with f = 3 always awaits its take. During
a fade-in run, the samples since the enable equal k in FILL, and phi equals (samples - D - 1) x step in
FADE_IN. After a handover with ENABLE = 0 the state is OFF, FADE_OUT or FLUSH, phi + count x step is at
most 4096 in FADE_OUT, and the count is at most 2^n + f in FLUSH.

Assumptions:

* The prove and cover tasks start in reset, and ``rst_ni`` is free after the first cycle.
* Every processed sample has exactly one take, and it comes before the next handover. ``take_i`` is
  high only while a take is awaited and never with ``sample_i``, and ``sample_i`` is never high while
  a take is awaited. wci_aco guarantees this, because the take is the first PDM tick at least 26 cycles
  after the handover and the next handover comes 4,000 cycles after the last. The spacing is free here,
  so a take can come in the cycle after its handover and the next handover in the cycle after the take,
  which keeps the traces short.
* ``enable_i``, ``delay_i``, ``change_i`` and ``fade_shift_i`` are free in every cycle. In the unit
  ``enable_i``, ``delay_i`` and ``fade_shift_i`` change only in a commit cycle, and ``change_i`` (the
  registered comparison of the committed DELAY and coefficients with the applied copies, or a pending
  table swap) only in the cycle after a commit or a load. These are special cases.

The proof runs on an ungated clock. In OFF the unit clock has an edge only at a handover with
ENABLE = 1. The properties show that the other edges in OFF change no output, so the proof holds for
the gated clock too.

The cover task reaches, from reset, a load in FILL with k > 0 (step 4), a handover with ENABLE = 0 in
FILL with ``output_on_o`` low (step 4) and high (step 6), the rise of ``output_on_o`` (step 4), a fade-out
from ON with ENABLE = 1 (step 7), the first fade-in sample with D = 2 (step 9), a refill at the bottom
of a fade-out (step 9), the fall of ``output_on_o`` (step 12), a handover one short of the fall bound
with n = 1 while the unit is still in FLUSH (step 14), and the fade-in bound with D = 2 and n = 2
(step 15).

Left out: the effect of the load and the clear on the coefficients, the table, the filter and the
output stages, the timing of the take within the sample period, and ``busy_o``, which are checked in
wci_aco. The proof shows the order of the events, not their cycle counts.

The properties also run as concurrent assertions in the bind module ``wci_aco_fade_sva.sv``, which
asserts the two take rules above instead of assuming them. It is compiled by listing it with the
sources of a wci_aco testbench, where it sees the gated clock of the unit. The helper invariants and
the reset property are not in the bind module.

The prove task was checked with a fault put into a copy of ``rtl/aco/wci_aco_fade.sv``, one at a time,
and every fault made it fail. Every fault is also reached from reset by a 30-step bounded check (smtbmc
bitwuzla, run from a copy of ``wci_aco_fade.sby`` in mode bmc), at step 10 or earlier. The table gives
the failing assertions of the prove task, which are those of the counterexample that the solver finds.

.. list-table::
   :header-rows: 1

   * - Fault
     - Failing assertions
   * - The fill ends at k = D
     - ``blank_rule_a``, ``state_rule_a`` and two helpers (base case)
   * - Blanking ends at k = D - 1
     - ``blank_rule_a``, ``state_rule_a`` and two helpers (base case)
   * - ``output_on_o`` also rises at a take in FILL
     - ``on_rise_a``
   * - The flush ends at f = 2
     - ``on_dropped_a``, ``flush_off_a`` and a helper
   * - A fade-out sample from phi equal to the step gives phi = 1
     - ``phi_rule_a``, ``state_rule_a``
   * - The fade-in adds two steps
     - ``phi_rule_a``, ``phi_step_a``
   * - A FADE_SHIFT of 13 is not clamped to 12
     - ``phi_rule_a``
   * - A pending change is not loaded during a fill
     - ``load_rule_a``
   * - A pending change does not fade the output out
     - ``phi_rule_a``, ``state_rule_a``
   * - The bottom of a fade-out always enters FLUSH
     - ``state_rule_a``
   * - DELAY is taken at every handover in FILL
     - ``delay_load_a``
   * - Stepping is kept at a handover into OFF
     - ``off_quiet_a``, ``stepping_rule_a``
   * - The state register has a synchronous reset
     - ``reset_a`` (base case)

Last run from ``make formal-wci_aco_fade``: prove passed in 1 s (k-induction, k = 4) and cover in 1 s,
the elapsed times that SymbiYosys reports.

Concurrent assertions
=====================

Every property of the link, stim and arbiter proofs also runs as a concurrent assertion in Verilator,
and so does every property of the wci_aco_fade proof except the reset property. So do the timebase
properties, apart from the cycle sequence, the cycle count of a sample period and
the two coarse properties. The wire-level link checks and the port-level arbiter checks are bind
modules in ``dv/formal``, compiled together with the unit.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
     - Location
   * - Sample strobe, strobes per sample
     - ``sample_phase_a``, ``pdm_count_a``, ``tdm_count_a``, ``link_count_a``
     - wci_ctl_timebase
   * - One fine correction per sample period
     - ``one_fine_a``
     - wci_ctl_timebase
   * - Boundary and slot, slot interval
     - ``boundary_phase_a``, ``slot_phase_a``, ``one_boundary_a``, ``slot_after_boundary_a``,
       ``slot_interval_a``
     - wci_ctl_timebase
   * - Slot decision
     - ``slot_decided_a``, ``take_and_drop_a``, ``decision_per_slot_a``
     - wci_link, ``wci_link_sva.sv``
   * - Counted drop, frame per take
     - ``drop_counted_a``, ``take_sends_a``, ``drop_sends_nothing_a``
     - ``wci_link_sva.sv``
   * - Frame type, restart, sequence
     - ``wire_type_a``, ``wire_restart_a``, ``wire_sequence_a``, ``sequence_step_a``
     - ``wci_link_sva.sv``, wci_link
   * - Window, biphasic, charge
     - ``offset_in_window_a``, ``biphasic_a``, ``charge_limit_a``
     - wci_stim
   * - Non-overlap, budget
     - ``no_overlap_a``, ``budget_spacing_a``
     - wci_stim
   * - Switch timing, switch cause
     - ``strategy_at_frame_start_a``, ``switch_at_frame_start_a``, ``switch_after_vote_a``
     - wci_arb, ``wci_arb_sva.sv``
   * - Dwell, token
     - ``switch_after_dwell_a``, ``switch_after_frames_in_force_a``, ``switch_has_token_a``
     - wci_arb, ``wci_arb_sva.sv``
   * - Fade gain
     - ``phi_range_a``, ``phi_hold_a``, ``phi_step_a``, ``phi_rule_a``
     - ``wci_aco_fade_sva.sv``
   * - Receiver enable
     - ``on_silent_a``, ``on_rise_a``, ``on_fall_a``, ``on_raised_a``, ``on_dropped_a``, ``on_next_a``
     - ``wci_aco_fade_sva.sv``
   * - Fill before fade-in, blanking
     - ``fade_in_delay_a``, ``blank_rule_a``, ``blank_hold_a``
     - ``wci_aco_fade_sva.sv``
   * - Load and delay, clear
     - ``load_rule_a``, ``load_silent_a``, ``delay_load_a``, ``delay_value_a``, ``clear_rule_a``
     - ``wci_aco_fade_sva.sv``
   * - State sequence, OFF, stepping, settled
     - ``state_rule_a``, ``state_hold_a``, ``flush_off_a``, ``start_rule_a``, ``off_quiet_a``,
       ``stepping_rule_a``, ``settled_rule_a``
     - ``wci_aco_fade_sva.sv``
   * - Fade-in bound, fall bound
     - ``rise_bound_a``, ``fall_bound_a``
     - ``wci_aco_fade_sva.sv``

Note that ``charge_limit_a`` in wci_stim also requires the electrode number to be below the electrode
count, which is stricter than the proof. wci_map gives no pulse for such an electrode, so the two agree
at the top level. In wci_ctl_timebase the three count assertions skip the first sample strobe after
reset, and ``slot_interval_a`` skips the first slot.

Running
=======

``make formal`` runs both tasks of every ``.sby`` file in ``dv/formal`` and fails when any task fails,
is undecided or runs past its 480 s limit. Results and traces go to ``$(BUILD_DIR)/formal``. Each proof
is also a target of its own (``make formal-wci_link``), so ``make -j`` runs them in parallel.
``make formal`` also runs ``make equiv-env``, the equivalence check of the two casts of part-selects in wci_env
as the synthesis frontend reads them (Washoe-CI implementation, section Frontend check of wci_env).

The link, stim and arbiter proofs were checked for vacuity with a fault put into a copy of the RTL, and
every fault made its proof fail. The stim fault runs were made before the coarse step was added to the
stim timelines and have not been repeated since. The timebase proof has not been checked with a fault.
The link and arbiter faults give a counterexample in the base case. The three stim faults were put into
``rtl/stim/wci_stim_checker.sv`` of the rebuilt record path, one at a time, and each was run against
both stim proofs. All six ``prove`` tasks passed the base case and failed the induction step at its full
depth, with the failing assertion in the last step of the induction trace (step 6 for wci_stim, step 4
for wci_stim_checker). A record that could break a rule comes later than the base case reaches. A
16-step bounded check of the checker wrapper (smtbmc bitwuzla, run from a copy of
``wci_stim_checker.sby`` in mode bmc) finds the budget fault at step 10 and the other two faults at step
7, and passes on the unmodified RTL, so the checker faults are reachable from reset. The wci_stim faults
cannot be reached by a bounded check because of the hold-off, so for that proof they are shown only by
the failed induction step.

.. list-table::
   :header-rows: 1

   * - Proof
     - Fault
   * - ``wci_link``
     - A keepalive frame adds 2 to the sequence number
   * - ``wci_link``
     - A drop is raised at a slot without ``slot_frame``
   * - ``wci_stim``, ``wci_stim_checker``
     - The budget spacing check is removed from the checker
   * - ``wci_stim``, ``wci_stim_checker``
     - The charge check allows one unit above the limit
   * - ``wci_stim``, ``wci_stim_checker``
     - A record that fails the check is sent unchanged
   * - ``wci_arb``
     - A tree switch is decided without a token
   * - ``wci_arb``
     - The dwell compare allows one frame less

The stim faults change one line of ``rtl/stim/wci_stim_checker.sv`` each. The line numbers are those of
the fault runs. The three lines are unchanged in the current RTL, where they are lines 142, 141 and 179.
The failing assertions are those of the induction step. They are the ones in the counterexample that the
solver finds, so the set can change when a wrapper is restructured even though the fault is still
caught.

.. list-table::
   :header-rows: 1

   * - Fault
     - Old line
     - New line
     - ``wci_stim``
     - ``wci_stim_checker``
   * - Budget spacing check removed (line 136)
     - ``) || (prev_valid_q && (verdict_offset < after_end || verdict_offset < after_start)));``
     - ``) || (prev_valid_q && (verdict_offset < after_end)));``
     - fails, budget
     - fails, budget (bounded check at step 10)
   * - Charge check one unit above the limit (line 135, the right operand of ``charge >``)
     - ``{2'b0, stage_limit_q[1]}``
     - ``{2'b0, stage_limit_q[1]} + 18'd1``
     - fails, charge
     - fails, charge (bounded check at step 7)
   * - Failed record sent unchanged (line 174)
     - ``.data_i (violation ? Suppressed : stage_record_q[1]),``
     - ``.data_i (stage_record_q[1]),``
     - fails, biphasic, charge, non-overlap, budget and two helpers on the shadow record
     - fails, a helper on the previous pulse (bounded check at step 7, biphasic and a helper on the
       previous pulse)

Last run on the small build, from ``make formal`` on a clone of the RTL with the timebase corrections,
beside other builds. The targets ran one after another, and within each target the two tasks ran in
parallel.

.. list-table::
   :header-rows: 1

   * - Proof
     - prove
     - cover
   * - ``wci_ctl_timebase``
     - pass, 3 s
     - pass, under 1 s
   * - ``wci_link``
     - pass, 1 s
     - pass, 22 s
   * - ``wci_stim``
     - pass, 24 s
     - pass, 3 s
   * - ``wci_stim_checker``
     - pass, 14 s
     - pass, 1 s
   * - ``wci_arb``
     - pass, 1 s
     - pass, 1 s

The times are the elapsed times that SymbiYosys reports for each task. The whole target took about 70 s
of wall time.
