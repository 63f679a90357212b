Design review
#############

The architecture was reviewed before design work from the requirements and the plan alone. Concrete
cases were worked through it, and only the faults that a case could show were reported. A second review of
the plan added five cases, a later review of the wci_stim record path four more, a review of bilateral
synchronization five more, a later review of the bilateral lock and holdover three more, and a review of
the hybrid acoustic output three more. Every case below
held for the plan as it was then, and the plan and the specification were changed as stated. The last
column names the test or run that covers the case, or says that none exists yet.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - At hop 4, twelve in-phase channels gave a frame of 12 records (528 bits in a 500-tick slot), so the
       next frame was dropped. At hop 32 a delayed start passed 4,095 ticks and the 12-bit offset wrapped
       onto an earlier pulse.
     - high
     - Only pulses that start inside the window enter a frame. Later pulses carry over. A frame holds at
       most ceil(P / spacing) records and every offset is below 4,000. The checker checks the offset.
     - ``test-stim`` (hop 4 with tied channels, hop 32 with long phases), ``test-top-dr1-in-phase-hop4``,
       ``test-top-dr1-long-phase-hop32``
   * - A dropped frame was never retired, so its records went out one slot late under the next sequence
       number, or every later frame was dropped.
     - high
     - The drop is decided once, at the slot. On a drop the frame is discarded and the timers and the
       checker's timeline advance. A frame that completes late is discarded.
     - ``test-stim`` (forced drops), ``test-link``, ``test-top-dr2-drop``, ``test-top-stim-drop-late``
       and ``test-top-stim-drop-reuse`` (a late frame begun under the next id, and the dropped id used
       again 256 frames later)
   * - With stimulation disabled or locked out while awake, keepalives replaced stimulation frames, so
       analysis frames produced neither a frame nor a drop.
     - high
     - While awake every slot carries a stimulation frame, empty when disabled, locked out or in the
       hold-off, or a counted drop. Keepalives are sent only while asleep.
     - ``test-stim`` (enable toggled), ``test-top-dr3-stim-disable``
   * - Channel timers fired only when the due time fell inside the window. After sleep, a hop change or
       a drop the due times lay before every later window and the channels never fired again.
     - high
     - Due times are kept relative to the window. A stale due time is rebased to the window start plus
       the channel's stagger.
     - ``test-stim`` (hop change 32 to 4 and back, sleeping slots), ``test-top-dr4-hop-change``
   * - After a reset during stimulation the implant still held up to two periods of pulses, and a short
       hop committed right after reset let new pulses interleave with them.
     - high
     - Stimulation frames stay empty until the epoch is at least 8,700 ticks after reset release. The
       implant model executes held pulses across a reset.
     - ``test-stim`` (reset in mid-frame, then hop 4 and enable), ``test-top-dr5-reset-hop4``
   * - The fault mask reached wci_sel as electrode numbers although wci_sel selects channels. With a
       reversed map an open electrode 9 removed channel 9 (electrode 12).
     - high
     - wci_map translates electrode faults and the host mask into a channel mask through the
       channel-to-electrode map.
     - ``test-map`` (reversed map, electrode 9 faulted), ``test-top-dr6-reversed-map``
   * - A commit applied at once while asleep reached wci_stim and wci_link while the last frame was still
       on the link, mixing phase widths and tripping the checker.
     - medium
     - Commits apply only at a frame boundary, from the slot grid that runs in sleep too. The charge
       limits are rebuilt before the next record.
     - ``test-ctl`` (commit at the boundary), ``test-stim`` (width committed awake and asleep),
       ``test-top-dr7-width-commit``
   * - The silence count started only when a smoothed level fell below the threshold, so the frame path
       was still clocked 35 ms after the 100 ms point.
     - medium
     - The wake detector compares every sample's magnitude without smoothing, and the sleep count is set
       so that no frame starts after 100 ms.
     - ``test-fe`` (wake flag), ``test-ctl`` (sleep count), ``test-top-dr8-sleep``
   * - Only the level after the SNR gain was exposed, and a 0.1 dB SNR difference near a table edge moved
       the gain by a whole step, breaking the 0.2 dB accuracy target.
     - medium
     - Accuracy is measured on the level before gain. The model is bit-exact from that level onward. The
       log conversion rounds and its mantissa error stays within 0.01 dB.
     - ``test-env`` (log conversion and level accuracy), ``test-top-accuracy``
   * - A commit that changed the start delay or the hop moved the epoch, but the scheduler and the checker
       subtracted the finished window's length, so new pulses overlapped pulses the implant held.
     - high
     - The start delay is a build constant. At each window both the scheduler and the checker subtract
       the real epoch advance, which is the new frame's P.
     - ``test-stim`` (hop change 32 to 4 and back), ``test-top-dr4-hop-change``
   * - The sample history is not reset and is not written while asleep, so the first frames after reset
       or wake analysed up to 124 random or stale samples.
     - medium
     - wci_fft counts the samples written since reset or wake, and the window pass reads older entries
       as zero.
     - ``test-fft`` (first frame after reset, wake restart)
   * - Electrode-map and curve writes acted at once while the phase width waited for the commit, so a
       program change could stimulate with the new map and the old width for a whole frame.
     - high
     - Every table that frame processing reads is double-buffered and switches with the other shadows
       at the committed boundary. Tree images keep their swap request.
     - ``test-map`` (pending tables unused before commit), ``test-stim`` (limits committed),
       ``test-env`` (band table pending and active)
   * - Unsigned 12-bit levels became signed 12-bit features, so the loudest sounds compared as the
       quietest.
     - high
     - A level-type feature is the level minus 2,048, and tree thresholds are on the same scale.
     - ``test-feat`` (bit-exact features at full-scale levels)
   * - The back-telemetry strobe was treated as synchronous although the implant sets its timing, so bits
       could be lost or counted twice.
     - medium
     - The strobe and data pass a synchronizer in always-on logic, the strobe's edge is detected there,
       and the data stability window is specified.
     - ``test-ctl`` (synchronizer and edge detection), the top-level back-telemetry source drives the
       strobe with drifting phase

Record path of wci_stim
=======================

An earlier version of the RTL lost records in legal settings, because wci_stim computed one record in 15 to 18
cycles, only when wci_link pulled it, and skipped missed pulses one at a time. The plan was changed to
catch missed pulses up for every selected channel at once and to run the record path ahead of wci_link
into a record FIFO, with the checker after it. That change was reviewed from the requirements, the plan
and the unit specifications by working cases through it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - At hop 32 with spacing 63, period 0, width 255, gap 63 and minimum gap 255 on 22 channels, every
       pick needs 13 to 14 catch-up steps, so a record cannot leave every 4 cycles. A hop change from 4
       to 32 leaves carried channels about 3,500 ticks behind. A bound of 64 records of 4 cycles proves
       nothing, and 64 records of the longest pulse cannot occur.
     - medium
     - A pick costs 3 cycles plus its catch-up cycles. The specification derives the worst case of a
       frame over the legal settings, with the largest backlog the window rules leave, against the 990
       cycles before the first presence bit and the 1,279 cycles between presence bits (Pulse
       scheduling (wci_stim), section Record timing).
     - ``test-top-stim-worst-frame`` (first record 138 cycles after the take, terminator 394, against
       145 and 464), ``test-top-stim-hop-change``, ``test-top-stim-backlog``,
       ``test-top-rand-large-6``
   * - With records computed ahead, a clear_lockout or a violation in mid-frame changed the codes of the
       records not yet clamped, depending on the depth of the pipeline and the FIFO.
     - medium
     - The clamp reads the ceiling once per frame, when the interleaver starts, and holds it for the
       frame.
     - ``test-top-stim-clear-ramp``, ``test-top-stim-clear-take`` (a clear between the take of a ramp step
       and its ceiling sample, and one after the sample), ``test-top-stim-clear-order`` (a clear in the
       cycle before a violation and in the slot cycle), ``test-stim`` (clear_ramp)
   * - With the checker ahead of the FIFO, a FIFO pointer fault sends a record twice, the pulses overlap,
       and the checker saw the record once.
     - medium
     - The checker takes every record from the FIFO with its own previous-pulse state and multiplier,
       and its verdict register drives ``pulse_o``.
     - The planted FIFO fault of Mutation testing (section Planted fault), which repeats a record on
       its way to the checker. ``test-stim`` and ``test-top-e2e-hop16`` fail on it through the
       checker, and ``test-top-stim-worst-frame`` passes. The implant model reports no rule break in
       either top-level test, because the checker replaces every repeated record by one without a pulse,
       so no overlap reaches the link. No other top-level test was run on the fault.
   * - Catching every channel up at every step gives the same records within a frame but other timers
       at its end. At hop 4, spacing 63, period 0, width 200, gap 20 and minimum gap 100, channel 9 is
       left at 76 ticks by the old rule and advanced to 517 by the new one. After a dropped frame and a
       frame with channel 9 alone, the old rule sends a record at offset 76 and the new rule none.
     - low
     - The catch-up of every selected channel at every step, the last included, is the normative rule,
       and the reference model follows it.
     - ``test-stim`` (review). The figures hold in the large build. In the small build, with its
       spacing of 125, channel 9 is caught up to 451 ticks, stays carried, and both rules send offset 76
   * - Shifting the timelines by the slot-to-slot interval breaks a hop change. From hop 32 to 4 the
       interval is 4,000 ticks, but the epoch of frame n+1 is only 500 ticks after that of frame n, so
       the pulses of frame n up to 4,000 run among those of frame n+1, and a checker that shifts by the
       same 4,000 passes them.
     - high
     - The epoch step is the slot interval plus (new hop - old hop) x 125, which with the constant start
       delay is new hop x 125 + 125 k. wci_stim and its checker shift by it, and the checker derives it
       from its own copy of hop and k.
     - ``test-stim`` (coarse_hop: 32 to 4 with k = 1 and 30, 4 to 32 with k = 3 and 2, where the case
       generator checks that a plain slot-to-slot shift would put pulses among those of the previous
       frame), the wci_stim and wci_stim_checker proofs with a free k at every slot,
       ``test-bil-hop-both``, ``test-bil-hop-both-coarse-10ppm`` and ``test-bil-hop-both-coarse`` (run by
       ``make bil-full``), all with both implant models on
   * - A lock target of 150 ms is out of reach. After the coarse step up to 2,000 cycles remain, and
       against a drift of 100 ppm a slew of 250 ppm gains at most 0.6 cycles per sample, so the fine
       acquisition alone takes 3,333 samples (208 ms).
     - high
     - The target is 300 ms, and the integral of the loop is frozen while the loop is saturated.
     - ``test-bil-model`` (the model against an independent simulation at hop 4 and hop 32, from the
       slowest and the widest initial phase, crystals 100 ppm apart against the correction),
       ``bil-full`` (the same worst case on the RTL), ``test-bil`` (saturation)
   * - A commit of the start delay would change the slot interval without a change of hop, so the step of
       the case above would be wrong again.
     - high
     - The start delay is a build constant, and the step rule is stated for the general case.
     - The timebase section of the interface specification, the timebase assertion that the slot
       interval is hop x 125 + 125 k ticks, and the ``wci_ctl_timebase`` proof of the same rule
   * - When both sides send at the same delay after their slots, their messages collide in a half-duplex
       radio whenever they are locked with a small offset. The follower hears nothing, falls into
       holdover and never stays locked.
     - medium
     - The follower sends half a frame period minus its offset after its slot, so that locked messages
       are half a frame apart.
     - The radio model is half-duplex in every test of the two-processor bench. ``test-bil-hold-offset0``
       holds lock over the whole run at offset 0, and ``test-bil`` (sending) checks the start tick of
       both roles against the model
   * - A message with a mismatched hop or role kept the follower locked while it no longer steered.
     - low
     - Such a message counts as missing for the loss of lock.
     - ``test-bil-hop-one-side`` (mismatch status and interrupt, unlock after the loss count),
       ``test-bil`` (holdover)

Bilateral lock and holdover
===========================

A later review of bilateral synchronization worked cases of lock and holdover through the loop at hop 8
and hop 32 with crystals up to 100 ppm apart.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - At hop 8 with crystals 100 ppm apart and ten slots without messages two slots after lock, the lock
       window was met while the phase still swung through it. Holdover then fell back to an integral far
       from the drift, and the slots drifted 46.1 cycles against a bound of 32.
     - high
     - A message counts towards lock only when its error is within the lock window and within the settle
       window of the previous error. The reset gains, windows and counts are chosen so that the integral
       carries the drift at lock, and the specification derives the holdover bound.
     - ``test-bil-holdover-100ppm``, ``test-bil-holdover-at-lock``, ``test-bil-sweep`` and
       ``make bil-sweep``, ``test-bil`` (swing: errors inside the lock window that move by more than
       the settle window do not lock, and errors that move by exactly the settle window do), the
       ``wci_bil`` proof of the settle test and the lock rule
   * - Holding the last frequency word with its proportional term, and loading the integral from it,
       fails in two ways. A single lost message during the slew loads the integral with the clamped one
       cycle per sample against a drift of 0.4, which overshoots by about 113 cycles and locks near 385 ms
       at hop 32. At hop 32 with Kp = 2^-7, a held proportional term on a 12-cycle error ends a 16-slot
       holdover at -36 cycles.
     - high
     - Holdover sets the frequency word to the integral and leaves the integral unchanged. The integral
       is never loaded from the clamped word.
     - ``test-bil-holdover-long-hop32`` and ``test-bil-slew-loss-hop32`` (run by ``make bil-full``,
       outside ``make test``), ``test-bil-holdover-long-hop32-15ppm``, ``test-bil`` (holdover_integral and
       holdover_saturated: the first message after a holdover starts from the integral held, also when the
       word was saturated)
   * - An unlocked follower that sends in every slot, half a frame after its own slot, is deaf to the
       leader whenever the two messages meet in the half-duplex radio. At hop 4 this happens for about
       one initial phase in five, and with equal crystals it never ends.
     - medium
     - An unlocked follower sends at most every other message opportunity, as the RTL already did, and
       the specification states it.
     - ``test-bil-overlap-lock``, ``test-bil-overlap-lock-100ppm``, ``test-bil`` (sending)

The review of the hybrid acoustic output worked an enable, the choice of the input and a change of
fitting through the sample schedule of wci_aco.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Enabling wci_aco with D = 200 and a 16-sample fade played 184 samples of never-written RAM, and
       power-up values in the CIC integrators grew without bound and wrapped to a full-scale output.
     - high
     - An enable clears the filter, detector, interpolator and modulator states, and the fade-in starts
       only after D + 1 new samples have been written. A read of a word not yet written in the fill gives
       zero. The same holds after a delay change.
     - ``test-top-aco-enable`` (D = 255 from random initial state, disable, re-enable with D = 200 after
       old audio), ``test-top-aco-reset`` (D = 200 and 255 after a reset in mid-output), ``test-aco``
       (enable and changes), the ``wci_aco_fade`` proof (no fade-in before D + 2 new samples)
   * - Fed from the beamformer, the acoustic path got the differential pair's low-frequency loss (about
       -21 dB at 250 Hz and -9 dB at 1 kHz for 10 mm spacing) with the microphone noise at +3 dB, losing
       about 24 dB of signal to noise at 250 Hz.
     - medium
     - wci_aco takes the trimmed front microphone plus the accessory term.
     - ``test-top-aco-response`` (tone sweep across the crossover at three levels with the beamformer
       adaptive, levels against the model of the front-microphone path)
   * - A gain table swap from 0 to +12 dB at a frame boundary multiplied the next sample by 4, a step of up
       to 0.75 of full scale on a tone at -12 dB.
     - low
     - Table swaps and crossover coefficient commits take effect at the bottom of a fade, as a delay change
       does.
     - ``test-top-aco-tone`` (a table swap and a coefficient commit under a tone, no step above the fade's
       own step), ``test-aco`` (changes)
