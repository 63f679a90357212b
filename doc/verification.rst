Top-level verification
######################

The top-level tests drive wci_top from its ports: PDM microphones, the TDM accessory slot, the
APB4 host port, the forward link and the back-telemetry inputs. A Python reference model, written from
the interface specification, predicts what every unit must emit, and an implant model in the testbench
checks the rules of the forward link in every test.

Testbench
=========

The testbench (``dv/tb``) is plain SystemVerilog for Verilator 5 with ``--timing``. It has no UVM and
uses modules, tasks and queues.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Behaviour
   * - Test program
     - ``wci_tb.sv``
     - Reads ``program.txt`` line by line: APB writes and reads with the expected PSLVERR, waits for a
       cycle count or a forward frame, resets, audio start, implant rules, tree images built from the
       observed features, a forced FFT clock stop
   * - PDM microphones
     - ``wci_tb_pdm.sv``
     - Second-order sigma-delta modulator per microphone over the 16 kHz sample array, linearly
       interpolated, input limited to 0.75 of full scale. A new bit is driven three cycles after the
       rising edge of ``pdm_clk_o``, so it is stable when the block samples it at the falling edge
   * - TDM source
     - ``wci_tb_tdm.sv``
     - Two 16-bit slots per frame, MSB first, bit 0 at ``tdm_fsync_o``, data changed three cycles after
       the rising edge of ``tdm_bclk_o``
   * - APB4 host
     - ``wci_tb_apb.sv``
     - Setup and access phases driven at the falling clock edge, ready sampled 1 ns after that edge,
       PSLVERR and unknown read data checked on every transfer, 200,000-cycle time-out
   * - Implant
     - ``wci_tb_implant.sv``
     - Decodes every forward frame and checks the rules below, holds every pulse it has received on the
       absolute cycle timeline across resets of the block, and answers telemetry requests with the
       impedance and compliance flags set by the program, except for electrodes set silent
   * - Back telemetry
     - ``wci_tb_bt.sv``
     - Sends answer frames with a strobe period of 1000.37 ns, so the strobe phase drifts against the
       clock, with one bit flipped on request
   * - Monitors
     - ``wci_tb_monitor.sv``
     - Record the ticks, samples, bins, channel records, bit planes, votes, strategy, selected, mapped
       and pulse records, slot decisions, faults, link status events, ``irq_o`` and the clock edges of
       every gated unit from the nets of wci_top
   * - Receiver
     - ``wci_tb_rcv.sv``
     - Records ``rcv_en_o`` and ``rcv_data_o`` at every PDM tick, see Acoustic output
   * - Watchdog
     - ``wci_tb.sv``
     - Fails the test when the program has not finished after the cycle limit of the test

Every binary is built with ``--x-initial unique`` and runs with ``+verilator+rand+reset+2``, so the
tests start from random register state. RTL assertions are on. The port assertions of wci_link and
wci_arb (``dv/formal/wci_link_sva.sv`` and ``wci_arb_sva.sv``), which the unit tests use, are bound to
the unit instances of wci_top as well. The error limit is raised to 200, so a failing assertion is
reported by the check instead of ending the run.

Implant rules
-------------

The implant model applies these checks to every frame of every test.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Framing
     - Sync 0xA7, records up to the end bit, CRC-16-CCITT over type to end bit, length 48 + 40 N
   * - Bit grid
     - ``link_active_o`` changes only on the 32-cycle grid of its own frame, ``link_data_o`` is 0 while
       not active
   * - Sequence
     - Restart only in the first frame after a reset, with sequence 0, otherwise previous + 1 modulo 256
   * - Window
     - Offset below P = 125 x hop, frame length below P
   * - Pulses
     - Every new pulse is checked against every pulse still held, including those received before a
       reset. No two pulses overlap and their starts lie at least the budget spacing apart. Two pulses
       received between the same resets are at least the minimum gap apart, and a pulse received after a
       reset starts at least 232 ticks after the end of every pulse received before it
   * - Charge
     - Code x width not above the limit programmed for the electrode, a pulse on an electrode without a
       limit fails
   * - Phase width
     - Every record of a frame has the same width, which is one of the committed widths
   * - Hold-off
     - No record in a frame whose epoch lies less than 8,700 ticks after the reset release
   * - Reset
     - A frame on the wire when ``rst_ni`` falls is dropped, neither counted nor decoded. The bits
       received up to then must begin with the sync word
   * - Faults
     - No record for an electrode whose fault bit was set in every cycle in which wci_link can take the
       record. These cycles start 40 ticks before the presence bit is loaded, or after the take for the
       first record of a frame, and end in the cycle before it is loaded

Reference model
===============

The model (``dv/model``) replays the APB log and the monitor log in cycle order. Register shadows,
commits at boundaries, double-buffered tables, the tree images and their swap are kept from the host
writes. Each unit model takes its input from the logged output of the unit before it and keeps its own
state, so a mismatch names the unit that produced it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Model
     - Compared with
   * - Decimators
     - The logged PDM bits through a fifth-order CIC by 20 and the two half-band filters of the
       specification with scipy.signal in floating point, scaled by the microphone gain in force at each
       set, over every reset segment
     - Microphone samples, within 8 LSB, best of seven alignments common to all segments
   * - Mixer
     - The accessory word sent in the TDM period before each set, scaled by the accessory gain and enable
       in force at the set
     - Accessory samples, exact
   * - Timebase and commit
     - First boundary at cycle 28,512 after release, next boundary after hop samples, commit flag at
       the first boundary after a commit request
     - ``tick`` boundary, commit, hop and frame id
   * - FFT
     - Bit-exact window and seven scaled stages from the logged samples, and numpy.fft in double
       precision
     - Every bin of every frame
   * - Levels
     - Bit-exact band sums and log conversion from the logged bins, and a double-precision level from
       numpy.fft of the logged samples
     - Level before gain
   * - Noise floor and gain
     - Bit-exact from the logged levels
     - SNR and gained level
   * - Features
     - Bit-exact trackers and features from the logged records
     - The 32 features assembled from the 12 planes
   * - Tree
     - Traversal with the rule feature <= threshold goes left, parity and depth errors, sums, winner
       and deciding leaf, with a bit-serial compare checked against the full-width compare
     - Vote
   * - Arbiter
     - Request, confirmation, dwell, tokens, refill, crossfade
     - Strategy after every frame start
   * - Selection
     - Ranking by gained level with ties to the lower channel, channel mask from the electrode map and
       the logged faults, and the zero-crossing biquads on the logged samples with the first crossing
       of each whole hop
     - Selected records, including the zero-crossing fields
   * - Mapping
     - Curve interpolation, crossfade blend, T and C scaling
     - Mapped records
   * - Scheduler and checker
     - Frame input with the dropped id, timers, rebase, interleaver with the catch-up of every selected
       channel, code clamp under the ceiling sampled when the interleaver starts, checker, ramp and
       lockout, hold-off
     - Pulse records on the handoff to wci_link, violation events
   * - Link
     - Slot decision, keepalive count, sequence, restart, hop, fault skip
     - Decoded frames, decoded a second time in Python from the raw bits
   * - Telemetry
     - Request sequencer with host and round-robin requests, ids, time-outs counted from the end of the
       carrying frame, retries, the answer checks and the sticky faults, compliance flags and failure,
       interrupt status and ``irq_o`` from the enables
     - Telemetry field of every frame, link status events, fault bits, ``irq_o`` and register reads

A frame whose records reach wci_stim after the next boundary takes the id of the frame in progress at its
first map record, as the specification requires. The model keeps such a frame open for its remaining
plane, vote and channel records only in the tests that delay one (stim-drop-late, stim-drop-reuse). In every
other test the records of a stage belong to the frame of the last boundary.

The scheduler model computes the whole frame at the take, because the records must not depend on how far
the record path runs ahead of wci_link. The checker model decides every record at the take as well, but it
moves from normal to ramp only at the ``status_o.violation_event`` that wci_stim raises for the record,
because the interface specification places the check at the output of the record FIFO (section Checker and
lockout). The events must come in the frame of their records, before the next slot. The monitor logs an
event in the cycle in which it is high, and the state moves at the edge that starts that cycle. A CLEAR
write with the lockout bit gives ``clear_lockout`` in the cycle after the edge that ends the access, which
is the cycle in which the testbench logs the write. A clear logged in the cycle before the event acts at
the same edge and wins, so the model leaves the state as the clear set it. A later clear acts after the
violation.

The clamp of the model uses the ceiling in force in the sample cycle. That is the cycle after the take, or
17 cycles after the take when the slot finds the checker in ramp and does not lock it, because the slot
then starts a computation of the new ceiling (Washoe-CI interface specification, section Record timing).
The frame gets a ceiling of 255 when a clear comes before the sample cycle, and the ceiling of the slot
when the clear comes in the sample cycle or later. A clear in the slot cycle wins over the step of that
slot. The frame of a slot that finds the checker locked, or that would lock it, then carries pulses, and
a ramp step keeps the later sample.

Stimulus
========

``dv/tests/cases/gen_top.py`` writes, for each test, the stimulus (microphone and TDM samples at
16 kHz), the test program and a setup file for the checker into the build folder. Every test has a
fixed seed. The audio is synthesized from tones, harmonic complexes, speech-shaped noise with a 4 Hz
envelope, babble of four such talkers, silence and clipped tones. The standard setup programs a
22-band (16 in the small build) logarithmic band table, loudness curves per strategy, T and C codes, the
electrode map, charge limits with two electrodes limited below the mapped codes, and seeded random tree
images of depth 6 into image 1 followed by a swap. The latency test builds chain trees of depth 10
whose thresholds are the features observed in the previous frame.

Tests
=====

Tests run with ``make test-top-<name> BUILD_DIR=<folder>``. The first test of a run starts every
simulation of the suite in parallel (``TOP_BATCH=0`` runs one simulation per test). ``make test`` runs
them as described under Suite schedule. A test passes only
when the simulation finished, no assertion fired, the implant found no violation and every model
comparison and test-specific check passed.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Stimulus and checks
     - Covers
   * - e2e-hop4, e2e-hop16, e2e-hop32
     - large
     - Speech-shaped noise with a harmonic complex, n-of-m with n = 8, TDM accessory at hop 16, a
       clipped tone at the end of hop 32. Every stage bit-exact, records on the link, no drop. At hop 16
       also unmapped and read-only accesses, a word past a block, a partial-strobe table write and an
       absent tree, each with PSLVERR and no effect, a byte-strobed register write and a node read back
       with its parity
     - End to end from the PDM pins to the link bits
   * - e2e-all-channel
     - large
     - As above in all-channel mode
     - All-channel selection
   * - e2e-small
     - small
     - As above at hop 8
     - Small build
   * - latency
     - large
     - Periodic accessory input, so the features repeat, eight chain trees of depth 10 with every
       threshold equal to its feature, 22 channels. Reports the cycles from the last sample of a frame
       to the first bit of its first record and the time at which the frame is ready, requires no drop
       and every compare on every path running all 12 bits
     - Latency target, features equal to thresholds in every bit
   * - latency-all-channel
     - large
     - As latency, in all-channel mode with the base level at 0 and a pulse period of one window, so
       every frame carries 22 records. Three commits of the host override switch the strategy, each
       followed by a crossfade of 8 frames. Reports the worst latency with and without a crossfade and
       the latest time at which a frame is ready. Fails when no measured frame has a crossfade with every
       compare equal, when a measured frame is dropped or carries fewer records, or above 4,096 cycles
     - Latency target with wci_map at 5 cycles per record
   * - accuracy
     - large
     - Tones from 0 to -60 dB, no AGC and no pre-emphasis. Reports the largest difference between the
       level before gain and the double-precision level for every band within 60 dB of full scale, and
       the largest FFT bin error. The lowest level compared must lie below -55 dB (level 1,902.7)
     - Accuracy target, design review case of the SNR gain step near a table edge
   * - reset, reset-small
     - both
     - Reset in mid-traffic with a write started as ``rst_ni`` rises, and a reset during stimulation
       with a write in the first cycle after the synchronizer releases, both read back. The implant
       keeps the pulses it holds across each reset
     - Reset under traffic, first access after reset
   * - reset-holdoff
     - large
     - One channel at hop 32 with the longest pulse, reset as the second frame out of the hold-off ends,
       hop 31 after it. The first pulse after the reset must start at the time the model gives, at least
       232 ticks and less than 233 ticks after the end of the last pulse before it (see Corner cases)
     - Hold-off after reset at its bound
   * - dr1-in-phase-hop4
     - large
     - Hop 4, n = 12, every channel due at the window start. Requires full windows of ceil(P / S)
       records and no drop
     - Design review case of twelve in-phase channels at hop 4
   * - dr1-long-phase-hop32
     - large
     - Hop 32, all-channel, phase width 120 ticks
     - Design review case of a start offset past 4,095 ticks at hop 32
   * - dr2-drop
     - large
     - The FFT clock is held low for 2,500 cycles after one frame start. Exactly one drop, the next
       frame on time with the next sequence number and the pulses the model predicts. The test fails
       when the dropped frame is not discarded under its own id, the event that forgets the dropped id
       here, or when any rise of ``frame_o.ready`` or its id differs from the model
     - Design review case of a dropped frame that was never retired
   * - dr3-stim-disable
     - large
     - Stimulation disabled and enabled during speech, then a phase width of one tick trips the checker,
       ramp of 3 slots, lockout, clear. Empty frames, never a drop or keepalive
     - Design review case of keepalives in place of stimulation frames while disabled or locked out
   * - dr4-hop-change
     - large
     - Hop 4 to 32 and back during speech, then sleep after 160 quiet samples and wake. Every channel
       mapped in each frame of the following horizon pulses in it. The horizon is ceil((P_old + T) / P)
       + 1 frames, because a hop decrease leaves due times up to one old window ahead, and starts 128
       samples after a wake
     - Design review cases of stale channel due times after sleep or a hop change, and of a hop
       change that moved the epoch
   * - dr5-reset-hop4
     - large
     - Reset during stimulation at hop 32 with a phase width of 60, hop 4 written in the first cycle
       after reset, stimulation enabled and committed at once
     - Design review case of pulses still held by the implant after a reset during stimulation
   * - dr6-reversed-map
     - large
     - Reversed electrode map, all-channel, electrode 9 reported open by a telemetry answer that
       arrives while the next frame is on the wire, then an answer with a bit error and its re-request
     - Design review case of a fault mask by electrode instead of by channel
   * - dr7-width-commit
     - large
     - Phase width committed during speech and during sleep. No violation and no frame with two widths
     - Design review case of a commit applied while asleep with a frame still on the link
   * - dr8-sleep
     - large
     - Speech, then silence. No clock edge at wci_fft, wci_feat and wci_tree from 100 ms after the last
       loud sample, keepalive frames while asleep
     - Sleep target, design review case of a silence count started from a smoothed level
   * - activity
     - large
     - Speech-shaped noise at hop 16, n = 8, 900 pulses per second per channel, 80 ms window. Enabled
       flop-cycles over flop-cycles, from the edges of every clock gate and its flops in Yosys
     - Activity target
   * - activity-row-write
     - large
     - Two writes to the electrode map row of channel 5 in a window without commit. Edges at that
       row's gate equal the writes, no edge at the other rows
     - Row and table gates of the activity count
   * - small-hop32
     - small
     - Hop 32, all-channel, phase width 120 ticks at the budget spacing of 125 ticks
     - Small build with long phases
   * - zc
     - large
     - Tones at 240 and 390 Hz, all-channel, hop 16, zero-crossing filters at 250 and 375 Hz enabled on
       channels 0 and 1 and a third filter at 500 Hz loaded but disabled, then enabled in place of the
       second by a commit during the tones. Requires selected records with and without a crossing, a
       crossing on channel 2 after the commit and pulses placed at the crossing time
     - Zero-crossing timing
   * - stim-backlog
     - large
     - Hop 32, all-channel with the base level at 0, phase width 255, interphase gap 63, minimum gap 255,
       spacing 63 and a period of 0, so every channel is due once per spacing and falls far behind.
       Tones at 520 and 540 Hz over speech-shaped noise, zero-crossing filters at those frequencies on
       channels 0 and 1. The earliest start moves on by 828 ticks after every pulse, so every channel
       falls 13 periods behind between two records. The run takes 14 frames, and the test fails when
       fewer than 10 of them have a step that places a pulse, that is a step followed by a record rather
       than by the terminator, and catches up 13 or more periods. The step that ends a frame catches up
       as well but is not counted. The test also fails
       when a record is handed to wci_link in or after the cycle in which its presence bit is loaded
       (slot + 32 (31 + 40 i) for record i), when a frame carries fewer records than the model, or on a
       checker violation
     - Catch-up of every channel at every step, deadline of the first record
   * - stim-worst-frame
     - large
     - All-channel with the base level at 0 and spacing 63. At hop 4 every channel is due once per 4,096
       ticks (period 65,535) and a pulse of phase width 255, interphase gap 63 and minimum gap 255 takes
       about 1.7 windows, so the windows end with most channels carried up to a period behind. An
       interphase gap of 0 then starts a ramp of 12 slots, and hop 32 is committed with period 0, phase
       width 1, interphase gap 1 and minimum gap 0. The first frame at hop 32 is then a ramp step with the
       largest backlog the window rules leave and 64 records, all refused by the checker, which wci_link
       takes as they come. The record timing is checked as below, and the test fails when no such frame
       catches up 90 or more periods in its first step
     - Worst frame of the record timing
   * - stim-worst-frame-small
     - small
     - stim-worst-frame in the small build, where the budget spacing of 125 ticks gives 32 refused
       records at hop 32. The test fails when no such frame catches up 45 or more periods in its first
       step, three quarters of the 60 that the largest backlog costs in this build
     - Worst frame of the record timing, small build
   * - stim-kept-interval
     - large
     - Hop 32, all-channel with the base level at 0, every channel on electrode 0, period 0, spacing 63,
       phase width 24, interphase gap 4 and minimum gap 13, so a pulse and its gap take 65 ticks and
       every step catches the channels up by one or two periods. A host telemetry request for electrode
       0 is answered with an open impedance that completes about 13 ticks into the next frame, after
       wci_link has taken the first record of that frame and before its presence bit is loaded. Every
       later record of the frame is skipped, so the terminator follows the presence bit after the
       remaining steps. The test fails when no kept record is followed by at least three quarters of
       the bound (247 of 329 cycles) to the next kept record or the terminator
     - Presence bit to the next kept record
   * - stim-kept-interval-small
     - small
     - stim-kept-interval in the small build with spacing 125, phase width 50 and a period of 3,840
       (240 ticks) for four frames, in which a pulse is placed every 125 ticks and the channels keep
       their staggers modulo the period. An interphase gap of 29 and period 0 are then committed, so a
       pulse and its gap take 142 ticks against a period of 125 ticks. The first frame under them holds
       29 records and nearly every step catches up two periods, whatever the number of frames at 240
       ticks before it, and the reference model gives 131 cycles from the first presence bit to the
       terminator. Later frames hold 28 records and reach at most 126 cycles. The request is written
       halfway between the third and fourth slots and the commit halfway between the next two
       boundaries, so the request goes out with the fourth frame and the answer lands in the fifth, the
       first after the change. The test fails when no kept record is followed by at least
       three quarters of the bound (128 of 170 cycles) to the next kept record or the terminator
     - Presence bit to the next kept record, small build
   * - stim-hop-change
     - large
     - All-channel with the base level at 0, spacing 63, period 0, phase width 24, interphase gap 4 and
       minimum gap 48, so the pulses start every 100 ticks and every window at hop 4 ends at 500 ticks with
       all 22 channels carried. Hop 32 is then committed alone, and the first frame at hop 32 carries 40
       records after 1,213 periods of catch-up. The record timing is checked as below, and the test fails
       when no frame at hop 32 starts with all 22 channels carried and behind
     - Hop increase under load, a long frame through the record FIFO
   * - stim-clear-ramp
     - large
     - Hop 8, n = 8, period 0, so every window is full. A phase width of 1 starts a ramp of 8 slots and
       is repaired at the next boundary. The lockout is cleared 8,000 cycles after the slot at which j
       reaches 4, in a frame taken under a ceiling of 127 with about half of its 16 records still to be
       handed over. Every code is compared with the model. The test fails when that frame was not taken in
       the ramp, when no record handed over after the clear is clamped to its ceiling, when the next frame
       has no code above it, or when ``status_lockout_o`` is not high at the clear and low before the next
       handoff
     - Ceiling held from the take, clear in mid-frame
   * - stim-clear-take
     - large
     - The setup of stim-clear-ramp with a ramp of 4 slots, entered twice. The first ramp is cleared 8 or 9
       cycles after the take of its step to a ceiling of 63, before the ceiling is sampled 17 cycles after
       the take. The second is cleared in the sample cycle of its step to 63. Its write is timed from the
       rise of ``link_active_o`` at the take, because ``wait_tick`` can return in the slot cycle or the
       cycle after. Every code is compared with the model, and the place of each write is reported. The
       test fails when the first write does not land between the take and the sample or the second in the
       sample cycle, when either frame is not a ramp step, when the first frame has no code above 63, when
       the frame before it has no code at its ceiling of 127, when the second frame has no code at 63, or
       when the frame after it has no code above 63
     - Ceiling sampled when the interleaver starts, clear between the take and the sample and in the
       sample cycle
   * - stim-clear-order
     - large
     - Hop 8, all-channel with every electrode but 0 masked and a period of one window, so every frame
       holds one record at the window start, which is handed over 9 cycles after the take, or 25 in a
       ramp step. The ramp lasts 2 slots. A phase width of 1 is committed for one frame three times,
       and each time the lockout is cleared at a fixed offset from the rise of ``link_active_o`` at the
       slot of that frame: in the cycle before the violation of its record, in the slot cycle of the
       ramp step that follows, and in the slot cycle of the slot that would lock the checker. Every code
       and handoff is compared with the model. The test fails when a clear misses its cycle, when the
       model does not find the checker normal after the first clear, in ramp with j = 0 at the ramp
       step or in ramp with j = 1 at the locking slot, when ``status_lockout_o`` rises after the first
       clear, when it is not high in the other two slot cycles and low by the first handoff, or when
       the frames of those two slots carry no pulse under a ceiling of 255, with the ceiling sampled 17
       cycles after the take at the ramp step and 1 cycle after it at the locking slot
     - A clear_lockout that wins over a violation and over the step of a slot
   * - stim-drop-late
     - large
     - Hop 4, with the host override holding strategy 0 so that every frame is mapped alike. The FFT
       clock is held low for 14,808 cycles after a frame start, so the last channel record of the frame
       comes 7 cycles before the next boundary and its first map record 8 cycles after it. The frame is
       dropped at its slot and begins in wci_stim under the id of the next frame, which forgets the
       dropped id. The test fails when the dropped frame does not begin under another id, when it is
       discarded, when it is not ready before the next slot, when any rise of ``frame_o.ready`` or its
       id differs from the model, or on any drop other than the forced one
     - Forgetting of a dropped id at a frame with another id
   * - stim-drop-reuse
     - large
     - stim-drop-late, with the drop forced after 4 ms and the run continued for 257 frames after it.
       The test also fails when the frame at the 256th slot after the drop, which has the dropped id
       again, is not taken
     - A dropped id used again after 256 frames
   * - telemetry
     - large
     - Round-robin telemetry at hop 8, all-channel, with an open and a shorted electrode, one answer with
       a bit error, one electrode that never answers, compliance flags in the answers for 1.5 ms, then
       the faults, flags and failure cleared. The channels of the faulted electrodes must be absent until
       the clear and present after it, and FAULT, COMPLIANCE, STATUS, TELEMETRY, IRQ_STATUS and the
       impedance table are read back after both rounds
     - Back telemetry, faults and interrupts
   * - irq-image-error
     - large
     - Speech at hop 4. An image in which tree 0 reads a leaf as its 16th node and tree 1 reads a branch
       as its 16th node is swapped in while the image-error interrupt is masked and every other one is
       enabled. The interrupt is then enabled alone and cleared in IRQ_STATUS while the image still fails,
       a good image is swapped in, and IRQ_STATUS and CLEAR are written in turn. STATUS and IRQ_STATUS are
       read after each step, and the test fails when a step does not show its case
     - Image-error interrupt and the depth bound
   * - irq-fft-overflow
     - small
     - A 1 kHz tone at half of full scale without AGC, with every FFT stage scaled except stage 0, then
       no stage scaled, then every stage scaled. The same steps as irq-image-error for the overflow
       interrupt and CLEAR.OVERFLOW
     - Overflow interrupt

stim-worst-frame, stim-worst-frame-small, stim-kept-interval, stim-kept-interval-small and stim-hop-change
take the handoffs of every frame from the monitor log and the take from the slot decision. Each reports
the cycles from the take to the first record and to the terminator, and fails when an interval exceeds the
record timing of the interface specification (section Record timing) for its build: the take to the first
record, the take to every record up to the first that wci_link keeps, and the load of the presence bit of
a kept record to the next kept record or the terminator. The presence bit of the j-th kept record is
loaded 991 + 1,280 j cycles after the take. Up to the first kept record, where wci_link takes every record
on offer, each handoff must also fall in exactly the cycle that the record path of that section gives,
with the catch-up cycles of every step (the periods of the channel furthest behind) and the ramp step
taken from the scheduler model.

Corner cases
------------

The corner cases below are driven from the ports and checked by the model like every other
test. For the tree and arbiter cases the check also replays the images, the swap flag and the arbiter
from the host log, and each test fails when its case is not reached.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - Checked
   * - Image swap requested during a traversal
     - corner-swap-mid-traversal
     - Periodic accessory input at hop 16 and depth-10 chains with every threshold equal to its feature,
       so each traversal lasts 146 cycles. The two images differ in every leaf. Four swap writes are
       timed from the rising edge of ``link_active_o`` so that the swap command comes 2, 50, 100 and 144
       cycles after the last plane. Every vote must equal the full-width traversal of one whole image,
       the frame traversed at the request must vote from the old image and the next frame from the new
       one, and STATUS must show the swap pending and the active image
   * - Features equal to the thresholds in every bit, sign included
     - corner-threshold-equal
     - The same chains over ten features, five negative (down to -2048) and five positive, with a
       different leaf at every exit. Every vote is compared with traversals that compare the whole
       two's complement words, and at least three frames must have every compare equal in all 12 bits
       on both signs
   * - Strategy requests flipping every frame at the dwell boundary with the buckets empty
     - corner-dwell-flip
     - Single-leaf images that vote for strategies 1 and 2 from the same bucket are swapped at every
       slot, so the request changes in every frame. Dwell 8, confirmation 1, refill every 20 frames,
       bucket depth 1. Past the dwell no vote with an empty bucket may switch, including one at exactly
       the dwell, and each refill must give one switch on the first vote with a request, seen in the
       strategy at the next frame start
   * - Electrode reported open while its pulse is queued
     - dr6-reversed-map
     - The answer that reports electrode 9 open arrives while the next frame is on the wire. A queued
       record for it must be skipped by wci_link, the frame must match the model without it, and the
       test fails when no queued record meets the fault. The telemetry test sets its faults during the
       hold-off or between frames, so it does not cover this case
   * - Reset during stimulation with an access in the first cycle after reset
     - reset, reset-small, dr5-reset-hop4
     - Every reset must fall while the implant still holds received pulses that are due after it. The
       first transfer after each release is a register write, either already on the bus when
       ``rst_ni`` rises or started in the first cycle, and it must complete without error two cycles
       after the release
   * - First pulse after a reset at the bound of the hold-off
     - reset-holdoff
     - The first pulse after the release starts 232 ticks and 5 cycles after the end of the last pulse
       before the reset, as derived below. The check reports the same distance for reset, reset-small
       and dr5-reset-hop4

The hold-off leaves at least 232 ticks between the end of a pulse sent before a reset and the first pulse
after it (Washoe-CI interface specification, section Frames, drops and keepalives). After a release the
slot of boundary period p lies at tick 125 p + 91, and the epoch of its frame at tick 125 (p + h) + 91,
where p + h is the next boundary period. The first boundary period is 7, so the earliest epoch with
n + P >= 8,700 lies at tick 125 x 69 + 91 = 8,716, reached at hop 31 with boundaries in periods 7, 38 and
69. Before the reset a frame at hop 32 ends its last pulse at most 2 x 4,000 - 1 + 573 = 8,572 ticks
after its slot (offset 3,999, W = 255, G = 63), and it takes at least 88 ticks on the wire, with one
record, before a reset can fall without cutting it. The distance is therefore at least 88 + 8,716 - 8,572
= 232 ticks, and it equals 232 only for a frame of one record at offset 3,999, a release as that frame
ends and a first pulse at offset 0 in the frame at the earliest epoch.

reset-holdoff drives channel 0 alone, on electrode 0 with the other electrodes masked and the base level
at 0, at a period of 3,999.5 ticks. The first frame out of the hold-off then holds pulses at offsets 0
and 3,999, and the next frame a single pulse at 3,999. ``rst_ni`` falls in the first cycle after the last
bit of that frame and stays low for one cycle, and the synchronizer releases three cycles after it rises,
so the release comes 5 cycles after the frame ends. After it the hop is 31, and channel 0 pulses at its
stagger of 0 in the frame at the epoch of tick 8,716. The expected distance is 7,429 cycles. The check
takes the pulses from the link log and from the scheduler model, requires both to give the same last end
and first start for the reset, requires every model frame's slot 2,400 cycles after its boundary, and
fails below 232 ticks (the implant model fails there as well) or at 233 ticks or more, when the test no
longer reaches its case. The run lasts 571,656 cycles (8.9 ms) and leaves out the decimator check, which
needs 200 sample periods before the first reset.

Random configurations
---------------------

The random tests draw every register block and table from the ranges of the register specification
(``dv/tests/cases/gen_random.py``). The seed is fixed in the file, so a run can be repeated exactly. The
stimulus alternates segments of 4 to 20 ms of the signals above, at -32 to -6 dBFS, with silences of up
to 25 ms. The rear microphone is a delayed and scaled copy of the front one, and in the large build both
accessory slots carry a tone or noise of up to full scale that stops in the silences.

.. list-table::
   :header-rows: 1

   * - Block or table
     - Drawn
   * - CTL
     - HOP from 4 to 32, in one draw of five from 0 to 63 (clamped at the commit), SLEEP_SAMPLES 0, from
       24 to 400, from 24 to 1,200 or from 0 to 65,535
   * - PDM
     - Microphone gains, accessory gain, enable and slot, at the setup and again at every commit. The
       front gain lies from 0.35 to 2 in magnitude, except in one redraw of five, which takes the whole
       Q2.14 range like the rear gain
   * - FE, FFT, ENV, FEAT
     - Every field over its range, the wake threshold from 1 to 30,000
   * - TREE
     - TREE_ENABLE, images of random trees of depth 1 to 7 (1 to 5 in the small build), chains with one
       leaf per level of depth 1 to 15, and single leaves
   * - ARB
     - In three draws of four a margin below 6, confirmation below 4, crossfade below 12, dwell below
       24, refill below 40 and a bucket depth of 1 to 3, otherwise every field over its range. The
       override is enabled in one draw of five
   * - SEL
     - Select count 0 to 15 per strategy, all-channel mode in 30 %, zero-crossing enables, band-pass or
       random filter coefficients
   * - MAP
     - Sensitivity over its range with the base level 700 to 2,100 above it, volume, electrode mask (10 %
       per electrode), sorted or unsorted curves, T and C codes (C below T in 15 %), identity, reversed
       or permuted electrode maps with duplicate and absent electrodes
   * - STIM
     - Width 2 to 255, gap 1 to 63, minimum gap, spacing, ramp and periods over their ranges, charge
       limits as a multiple of the width or over the 16-bit range
   * - LINK
     - Keepalive interval, retry limit, round robin in 75 %, thresholds, time-out from 0 to 65,535 ticks,
       drawn again at every commit of the block from a random stream of its own
   * - Band table
     - The logarithmic table, or random non-decreasing channels, sometimes past the channel count, with
       random weights up to 511 and 8 % of the bins disabled
   * - Implant
     - Impedances outside the thresholds on 12 % of the electrodes, 6 % of the electrodes silent, up to
       three corrupted answers

After the setup, the events below are applied in random order at random times. Every test has two
commits, an image swap, a telemetry, a status and a read-back event, and three more drawn from these
five. The run ends 3 ms after the last event.

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - Commit
     - The PDM block, one to four other register blocks and up to two tables drawn again and committed
       together
   * - Image swap
     - A new image written to the inactive image and swapped in. In two draws of five one tree loops, so
       its engine stops with a depth error and the arbiter falls back
   * - Telemetry
     - One or two host requests, some for electrodes the build does not have, corrupted answers,
       compliance flags and a new impedance
   * - Status
     - FAULT, COMPLIANCE, STATUS, TELEMETRY, IRQ_STATUS and three impedance words compared with the
       model, then random writes to CLEAR, IRQ_STATUS and IRQ_ENABLE
   * - Read-back
     - Three shadow words and one entry of every table read back as written, the tree node with its
       parity
   * - Violation
     - A phase width of 0 or 1, or a gap of 0, with a ramp of up to 12 slots while the path is awake,
       then the repaired width and a clear of the lockout
   * - Reset
     - A reset of 1 to 11 cycles with no write, a write started as ``rst_ni`` rises or a write in the
       first cycle after release, then the configuration written again or drawn anew. In rand-large-5 and
       rand-small-3 to rand-small-5 the reset falls, in one draw of three each, inside a forward frame,
       up to 250 ticks after the start of one, where its request is answered, or at any cycle of a frame
       period
   * - Telemetry meeting
     - Only in rand-large-6 and rand-small-5. With the implant silent, round robin on, a keepalive at
       every slot and one to three retries, a time-out of 20,000 ticks or more is committed, then after
       4.5 to 6 ms a time-out of 125 x hop - 48 ticks together with stimulation off, so every frame is
       48 bits long and every attempt times out in the next slot cycle. A host request follows at the
       first slot, then the old link and stimulation blocks are committed again

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Seed
     - Resets, violations
     - Drawn at the setup
   * - rand-large-1
     - large
     - 101
     - 1, 1
     - HOP 44 (clamped to 32), then 22, n-of-m, sleep after 220 samples, width 59 and gap 1, no round
       robin
   * - rand-large-2
     - large
     - 102
     - 0, 1
     - Hop 19, then 11 and 18, all-channel, FFT scaling in two stages only, width 3, band table past the
       channel count, a looping tree
   * - rand-large-3
     - large
     - 103
     - 2, 1
     - Hop 6, then 24, all-channel, no dwell and no crossfade, minimum gap 152, spacing 216
   * - rand-large-4
     - large
     - 104
     - 1, 0
     - Hop 21, n-of-m, zero crossings on channels 0 and 2, sleep after 39 samples, no keepalive
   * - rand-small-1
     - small
     - 111
     - 1, 1
     - Hop 24, then 5, 10 and 22, all-channel, time-out of 0 ticks, two of four trees enabled
   * - rand-small-2
     - small
     - 112
     - 0, 1
     - Hop 26, then 27 and 31, n-of-m, sleep after one quiet sample, dwell 192, no round robin
   * - rand-large-5
     - large
     - 124
     - 2, 1
     - Hop 28, n-of-m, width 160, time-out 1,290 ticks with round robin, after the resets 1,400 ticks
       without it and 199 ticks with it, one reset inside a frame
   * - rand-small-3
     - small
     - 136
     - 2, 1
     - Hop 21, n-of-m, width 2, time-out 205 ticks without round robin, after the resets 707 (221 after
       a commit) and 1 tick with it, one reset inside a frame. Sound only from 9.5 to 22.5 ms
   * - rand-small-4
     - small
     - 130
     - 2, 1
     - Hop 14, n-of-m, zero crossings on channels 0, 2 and 3, width 144, spacing 236, time-out 200 ticks
       with round robin through both resets, one reset while an answer is on the wire
   * - rand-large-6
     - large
     - 146
     - 1, 1
     - Hop 30, then 8, n-of-m, sleep after 80 samples, a keepalive every 5 slots, time-out 3 ticks with
       round robin, a telemetry meeting with one retry at hop 30
   * - rand-small-5
     - small
     - 150
     - 2, 1
     - Hop 20, n-of-m, time-out 202 ticks without round robin, after the resets 203 and 233 ticks with
       it, a telemetry meeting with two retries at hop 20

The time-out takes every value of its range, and every commit of the link block draws it again. An
attempt can therefore time out in a slot cycle, when the frame length and the time-out add up to a whole
number of frame periods, and a commit can lower the time-out to or below the count of a waiting attempt.
The model places a request that such a time-out makes pending again, or that starts after it, to the
cycle, as the interface specification orders it (section Telemetry requests).

A few values and times are kept away from the limits of the checks. The link status is read and cleared
168 cycles after a slot, clear of answers, time-outs, drops and record pulls. In the first six tests and
rand-large-6 a reset falls 1,000 cycles after a boundary, when no frame is on the wire, the implant stops
answering 0.15 ms before it, and the time-out never lies within 200 to 235 ticks. rand-large-5 and
rand-small-3 to rand-small-5 have none of these limits. They draw the time-out from 196 to 235 ticks in
two draws of five, so that the answers complete a few cycles before or after it. From a commit until the
first frame under the new values the implant checks the looser of the old and the new rules, widths and
charge limits.

The PDM block is drawn again at every commit and at every reset that draws the configuration anew. The
microphone gains after the first draw, and the whole block at a commit, come from a random stream of their
own, so the other draws of a seed are those listed for each test above.

The interface specification applies the gains and the accessory enable in force when a set is emitted, at
c = 42, and reads the TDM slot at bit 0 of the period that receives the word (sections Accessory receiver and
Mixer). A commit at c = 512 therefore changes the gains from the next set on, which still carries the word of
the old slot. The decimator check scales each set by the gains in force at its emission and compares every
reset segment, with one alignment for all segments. It reports how many gain changes fall between two sets
with enough sound that a gain taken one set early or late would miss by more than 16 LSB. The accessory
samples are compared exactly with the mixer formula, using the TDM word that the testbench sent in the period
before the set, and the check reports how many sets the gains of the set before, or the slot of the emission
period, would change. The first set after each release is left out, because the testbench loads a new word
only at a rising bit clock with the frame sync, and the bit clock is held high in reset.

Each test runs the chain, no-drop and record checks, compares the telemetry field of every frame, the
link status events, the fault bits, ``irq_o`` and the status reads with the model across resets, and
fails when a scheduled event did not take effect: a reset, a commit, a swap, a checker violation, a
telemetry request on the link, a status read, a frame cut by a reset placed inside it, in rand-small-4
an answer cut by a reset, or, in rand-large-6 and rand-small-5, a re-request after a time-out in a slot
cycle, a host request after a final failure in a slot cycle and a time-out in a commit cycle.

A frame cut by a reset is checked on the port trace. Up to the reset it must be active from the cycle
after its slot, on its bit grid, with the sync word, type, restart flag, sequence number and hop that the
model expects, and both link outputs must be low at the first rising clock edge after ``rst_ni`` falls.
The frame is not counted, and the next frame is the restart frame at the first slot after the release.
The implant drops the frame it is receiving when ``rst_ni`` falls and logs where it started, and the
check fails unless the dropped frames are exactly those that it found cut in this way. A reset that falls
in a slot cycle cancels the decision of that slot, and a time-out in the cycle in which the reset falls
never takes effect.

The answers of the implant are replayed bit by bit. Every strobe edge is placed on the picosecond
timeline of the testbench, with a clock period of 15.626 ns (the half period rounded to the 1 ps
precision of the simulation) and a bit period of 1000.37 ns, and its bit reaches wci_link in the cycle
that starts at the third rising edge after it. A receiver model with the sync search of the
specification takes these bits and passes every frame it completes to the telemetry model, so an answer
cut by a reset, or a sync word found in what remains of it, reaches the model as it reaches wci_link. A
bit that arrives before the cycle in which the reset falls is kept. After the release a bit needs a
strobe edge after the end of the first cycle out of reset, because the synchronizer resets to high, and
the test fails as undecided when the received frames depend on a strobe edge within 7 cycles after that.
The completion of every answer is therefore known to the cycle, and an answer that completes in the
time-out cycle is taken.

IRQ_ENABLE is drawn over all seven interrupts, and IRQ_STATUS and the IMAGE_ERROR, OVERFLOW and
TELEMETRY_FAILURE bits of STATUS are compared without a mask. The model raises the image-error event in
the first cycle of every vote that it predicts with an error, and the overflow event 1,071 cycles after
every frame start whose bit-exact transform saturates, with the scale committed for that frame. A reset
cancels the events of frames that it cuts short.

Activity
--------

A flop is enabled in a cycle in which its clock sees an edge. The activity is the number of enabled
flop-cycles in the window divided by the number of flops times the cycles of the window.

Every instance of ``wci_clock_gate`` in the design has an edge counter. ``dv/tb/wci_tb_gates.sv`` binds a
probe into the wrapper, which counts the rising edges of ``gated_clk_o`` and registers its count under
its hierarchical name. The unit gates of wci_top and every gate inside a unit are counted in the same
way, 572 instances in the large build. The bench writes a GATES line with every count of its own
processor at each mark and at the end of the run, so the two-processor bench logs the gates of each
side in the folder of that side.

The flops behind each gate are taken from Yosys after ``proc`` and ``flatten``. The slang frontend
flattens while it reads, so a gate is found as the latch ``enable_latched`` of the wrapper and the AND
that it drives, and a flop belongs to the gate whose output is its clock net. Flops on ``clk_i`` are
enabled in every cycle. A flop on any other clock net fails the check. Each gate contributes its flops
times its edges in the window, which is bounded by the GATES lines at the marks ``activity_start`` and
``activity_end``. The check fails when a gate of the netlist has no counter, when a counter has no gate
in the netlist, or when a field of a GATES line cannot be parsed.

The window contains no host write and no commit, which the check confirms. Every row and table gate
must then show no edge, with the exceptions below, whose counts follow from the samples of the window.

.. list-table::
   :header-rows: 1

   * - Gates
     - Edges expected in the window
   * - FFT history rows (128)
     - One per sample in total, and the counts of any two rows differ by at most one
   * - First half-band delay line of each microphone
     - Four per sample, within four
   * - Second half-band delay line of each microphone
     - Two per sample, within two
   * - Unit gates
     - No expectation except wci_bil, see below
   * - Every other row and table gate
     - None

``test-top-activity-row-write`` checks the opposite case. Its program writes the electrode map row of
channel 5 twice, with the value it already holds, between the marks ``gates_start`` and ``gates_end``
and commits nothing there. The expected edges are the writes that the program issues to each address
between the marks. The written row must show exactly that many edges, and every other row and table
gate, the other 21 electrode map rows among them, follows the rules of the table above.

The flops of wci_bil are counted at the edges of its own gate, like those of the other units. When the
program never writes the role word of the BIL block, the role stays off from reset and the check fails on
any edge of wci_bil in the window. In the same way a test without the acoustic output fails on any edge
of wci_aco in the window. ``test-top-aco-activity`` measures the same workload with the acoustic output
on (see Acoustic output).

The workload is the speech mix at hop 16, with 8 of 22 channels selected and a pulse period of 35,556
(900 pulses per second) under every strategy. The check fails when another period is committed and
reports the pulses per second per selected channel that reached the link. ``test-top-activity``
measures 80 ms in the suite. ``make activity-full`` measures the full 0.5 s outside ``make test``, on a
binary of its own built without coverage. Its simulation of 32.6 million cycles took 435, 472 and 405 s
of CPU time in three runs, which is too long to run beside the other top-level simulations of
``make test``.

The figures below are from the probed count. The flops behind row and table gates (14,118 of 25,514)
add 0.004 % over 80 ms, almost all of it through the half-band delay lines.

.. list-table::
   :header-rows: 1

   * - Window
     - Enabled flop-cycles
     - Pulses per second per selected channel
     - Make target
   * - 80 ms
     - 1.51 % of 28,271 flops
     - 949
     - ``test-top-activity``
   * - 0.5 s
     - 1.51 % of 28,271 flops
     - 941
     - ``activity-full``
   * - 0.5 s, acoustic output on
     - 1.58 % of 28,271 flops
     - 948
     - ``activity-full-aco``

Gates-open runs
---------------

A term missing from a unit's ``busy_o`` stops the unit clock while work is still pending, and a model
comparison sees it only when a test reaches that state. The tests e2e-hop4, e2e-all-channel, e2e-small,
telemetry, dr8-sleep and aco-tone are therefore run a second time with every unit clock gate held open. When
``+gates_open`` is given, the testbench forces ``clk_enable`` of wci_top to all ones, so every gated unit
is clocked in every cycle. The second run uses the binary, program, cycle limit and random seed of the
gated run and writes its logs to ``<name>-gates-open`` in the build folder.

Every top-level run writes a port trace (``trace.txt``) from ``wci_tb_trace.sv``, which connects to the
ports of wci_top only and samples them at the rising clock edge. It has one line for each cycle in which
one of the outputs below changes or an APB transfer completes.

.. list-table::
   :header-rows: 1

   * - Traced
     - Recorded
   * - ``pdm_clk_o``, ``tdm_bclk_o``, ``tdm_fsync_o``
     - New level
   * - ``link_data_o``, ``link_active_o``, ``irq_o``
     - New level
   * - ``rcv_data_o``, ``rcv_en_o``
     - New level
   * - ``status_asleep_o``, ``status_stimulating_o``, ``status_lockout_o``, ``status_strategy_o``
     - New value
   * - Completed write
     - Address and ``pslverr_o``
   * - Completed read
     - Address, ``prdata_o`` and ``pslverr_o``

``make test-gates-<name>`` compares the trace of the gates-open run with that of the gated run
(``dv/model/compare_trace.py``) and fails on the first difference, which it prints with its cycle, the
port and both values. A missing, empty, cut-short or unparsable trace fails the test, and so does a
gates-open simulation that does not pass. The gated run keeps its own model checks in
``test-top-<name>``. The gates-open run has no model check and is not counted in the coverage.

Cover points
------------

The checks above fail when their case is not reached: a full window at hop 4, a violation followed by a
lockout, a sleep and a wake, an open electrode skipped while queued, exactly one drop, every compare
running 12 bits, a frame at hop 32 with every channel carried from hop 4, the worst frame of the record
timing, a clear of the lockout inside a frame taken in a ramp. The monitor counts per test (frames,
drops, keepalives, records, suppressed and skipped records, resets, wakes) are printed with the result.

Acoustic output
===============

wci_aco drives the receiver pins ``rcv_data_o`` and ``rcv_en_o`` of the large build. Its tests run on
the top-level testbench, with the standard setup and every check of the other tests, and add a receiver
model, four monitor records and ``dv/model/check_aco.py``, which ``check_top.py`` calls for the tests
that turn the acoustic output on. Every other test must keep both receiver pins low at every PDM tick,
and its activity window must show no clock edge of wci_aco.

Records
-------

The receiver model (``wci_tb_rcv.sv``) takes the PDM tick as the cycle in which ``pdm_clk_o`` falls and
checks it against ``tick.pdm``. For every tick it records the two pins 25 cycles after the tick, where
they show the bit of that tick, and the value of ``u_output.modulator_input`` of wci_aco in the tick
cycle, which the interface specification names for bit-exact checking. One line of ``rcv.log`` holds up
to 80 ticks, in hexadecimal. The model fails the test when ``rcv_data_o`` is high while ``rcv_en_o`` is
low in any cycle, when a pin is unknown, and when a pin is high in reset or 1 ns after ``rst_ni`` falls.
It also counts in which cycle after a tick the pins change, and the check requires the cycle after the
tick. In the gate-level runs the modulator input is not recorded.

.. list-table::
   :header-rows: 1

   * - Record
     - Logged
   * - ``ACO``
     - Cycle and value of every ``acoustic_sample`` handover from wci_fe
   * - ``ACOCFG``
     - The committed ACO and section blocks (``aco_cfg``, ``aco_section``) at each release of the reset and
       in every cycle in which they change
   * - ``COMMIT``
     - Every ``tick.commit`` cycle
   * - ``ACOTAB``
     - Every answer of the gain table on the configuration bus, with address, write, data, read data and
       error

The port trace also carries the two receiver pins.

Model replay
------------

The check replays the records in cycle order through the unit model ``dv/model/wci_aco_model.py``, a new
instance at every release. A table write reaches the model in the cycle after its ack, a commit in its
cycle and a handover with the settings logged up to its cycle. The take tick of a handover is the first
PDM tick at or after the handover plus 26 cycles, and the 80 ticks from it are compared with the model's
``en``, ``bits`` and ``xm`` of that sample. x_m is compared only while the unit steps, so at the take tick
alone for the sample at which it returns to OFF. A tick outside every sample window must show both pins
low. The replay also checks the following.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Input
     - Every handover equals sat20(mic[0] + accessory) of the last microphone set before it, one handover
       every 4,000 cycles
   * - Settings
     - The committed blocks on the nets equal the APB writes to the ACO blocks, committed at every
       ``tick.commit``
   * - ACO_STATUS
     - Clip count, OVERFLOW and OVERLOAD from the model's events since the last CLEAR with bit 6, taken at
       H + 24 and H + 9 of their handover H, OUTPUT_ON from ``rcv_en_o`` of the model and SETTLED from its
       state and pending change. IRQ_STATUS bit 11 from the model's overload events. The tests read both
       registers 2,000 cycles into a sample period, and a read within a schedule fails as undecided
   * - Clock
     - In every sample period the edges of the wci_aco gate equal the cycles that need the clock
       (Washoe-CI interface specification, section Acoustic output, Clocking): the handover while the unit is on or enabling, the 25
       cycles of a processed schedule, the PDM ticks and commits from the enable handover to the take at
       which the unit returns to OFF, and two cycles per table request. A period with an overload, or with
       such a cycle within 3 cycles of its ends, is left out
   * - Delay line
     - The model reads no word of the delay line that was never written

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - aco-response
     - Tones through the front microphone with the beamformer adaptive under every strategy and the rear
       microphone three samples late, a Linkwitz-Riley crossover at 1 kHz (two equal Butterworth
       sections) and a unity table. Eleven segments from 125 Hz to 2 kHz at -5 to -59 dB of full scale
       (32,768). Each level is a least-squares sine fit of x_m over the ticks of the segment after 1 ms,
       against the same fit of the double-precision path (``aco_analysis.float_path`` and
       ``float_interpolate``) of the handovers. Up to the crossover the difference must be at most 0.1 dB
       and every level within 60 dB of full scale, and the sweep must reach below -50 dB
   * - aco-tone
     - A 500 Hz tone from the TDM slot with both microphones trimmed to zero, at an x_m amplitude of
       12,288 (-6 dB of the stable range). SINAD of the receiver output over 384 samples (6 to 30 ms),
       then a table of half gain and new coefficients, each faded out and in under the tone. Also run
       with the gates open (Gates-open runs)
   * - aco-tables
     - Speech-shaped noise through a linear table, babble through a compressive one (2:1 above -45 dB),
       then speech-shaped noise and a clipped 300 Hz tone plus a square accessory that saturates x through
       a limiting table with a ceiling of 4,000 and a first section of gain 1.98, which saturates.
       ACO_STATUS and IRQ_STATUS are read after each part and after a CLEAR with bit 6, and the test fails
       without clip and overflow events
   * - aco-delay
     - Bursts after silence at D = 0, 1 and 255, with the changes of D committed during tone bursts
   * - aco-enable
     - Enable with D = 255 from random initial state, disable to OFF, and enable again with D = 200 while
       the delay line holds the old audio
   * - aco-reset
     - Enable with D = 200 from random initial state, reset while the output is on with a write of the
       ACO block in the first cycle after the release, read back with the gain table entry 0 and
       ACO_STATUS, 3 ms of setup without ENABLE, then an enable with D = 255
   * - aco-sleep
     - Speech, 108 ms of noise 86 dB below full scale through an expansion table (1:3 below -60 dB) and
       speech again, hop 8 without AGC
   * - aco-activity
     - The activity workload with the acoustic output on through a compressive table, 40 ms window
   * - aco-small
     - Small build. The ACO blocks written, committed and read back, gain table entries 0, 1, 31 and 32
       written and read, each ending with PSLVERR after exactly one wait state, ACO_STATUS read as zero
       before and after 14 ms of speech, and both pins low at every tick

Every test compares every tick bit-exactly. The measurements of each test are listed below. A
measurement fails the test when its case is not reached.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Tests
     - Rule
   * - Delay
     - aco-delay
     - An onset is a non-zero handover after at least 16 zero ones while the unit is on. A copy of the model
       from that handover on, with the onset word set to zero, gives the first tick at which the logged x_m
       depends on the onset. The bit of the next tick is the first that it affects, and it must lie
       (T - H) + 200 + 4,000 D cycles after the handover, with T - H the take offset of the logs. An onset
       must be measured at every D of the test, and the D of every compared tick is reported
   * - Fades
     - aco-tone, aco-tables, aco-delay, aco-enable, aco-reset
     - A fade runs over the samples in FADE_OUT or FADE_IN and those in FILL with ``rcv_en_o`` high. The
       receiver output (``aco_analysis.receiver`` on the bits, zero while ``rcv_en_o`` is low) from two
       samples before to three after must step by no more than ``aco_analysis.fade_check`` allows from the
       unfaded output of the model (0.78125 times the clipped gain product) plus 8 LSB for the idle noise
       of the receiver output
   * - Fill
     - aco-enable, aco-reset
     - After every enable out of OFF, x_m stays zero until three ticks past the take of the first sample
       with phi > 0, which is handed over D + 1 sample periods after the enable, and ``rcv_en_o`` rises
       exactly one sample period before that take
   * - Reset
     - aco-reset
     - The reset falls with ``rcv_en_o`` high. The first transfer completes two cycles after the release,
       both pins stay low until the enable, and wci_aco sees no more clock edges than the table requests
       give
   * - Sleep
     - aco-sleep
     - From 100 ms after the last loud sample to the wake, no edge at wci_fft, wci_feat and wci_tree and no
       frame start, while wci_aco is clocked and ``rcv_en_o`` stays high. Frames start again after the wake
   * - Expansion
     - aco-sleep
     - x_m over the quiet part from 50 ms on, once the envelope has fallen below the knee, at least 20 dB
       below the double-precision path through a unity table
   * - Activity
     - aco-activity
     - As activity, below 8 %, with the output on at every tick of the window

Results
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Test
   * - Bit-exact pins and modulator input
     - Every compared tick equal in every test
     - all
   * - Response within 0.1 dB of the double-precision model, 125 Hz to the crossover, within 60 dB of full
       scale
     - 0.007 dB at most over 9 tones from -5.3 to -58.7 dB
     - aco-response
   * - SINAD at least 80 dB, 100 Hz to 2 kHz, 500 Hz at -6 dB of the stable range
     - 102.2 dB (x_m amplitude 12,229)
     - aco-tone
   * - Delay (T - H) + 200 cycles plus D sample periods
     - 274, 4,274 and 1,020,274 cycles for D = 0, 1 and 255 (handover at c = 51, take at c = 125)
     - aco-delay
   * - Activity with the acoustic output on
     - 1.58 % of 28,271 flops over 40 ms, wci_aco at 26.2 edges per 1,000 cycles
     - aco-activity
   * - No edge at wci_fft, wci_feat and wci_tree after 100 ms of silence
     - None over the 7.6 ms before the wake, wci_aco running
     - aco-sleep

Limits
------

The modulator input is read through a hierarchical name inside wci_aco, because the pins alone do not
show which tick a sample first reaches. A model copy with the onset replaced is needed for the same
reason, so the delay is measured on the logged x_m against the unit model, and the first bit that
changes on ``rcv_data_o`` comes up to 20 ticks later than the first bit affected. No test reaches an
overload of the modulator, because x_m is held within the stable range, so OVERLOAD and interrupt 11 are
only compared as zero and the cover point of the overload is not reached. The RTL asserts that its
modulator input stays within the stable range, so the input cannot be forced beyond it from the
testbench either. Of the acoustic tests only aco-tone has a gates-open run, whose receiver pins must
equal those of the gated run in every cycle. The clock check of every acoustic test counts the edges of
the unit in every period, which finds a missing as well as an extra clock cycle.

Bilateral synchronization
=========================

Two processors of a bilateral user lock their slot grids through wci_bil, as the Washoe-CI interface
specification gives in its section Bilateral synchronization (wci_bil). The two-processor tests run both processors of
one build in one simulation, each on its own clock, joined by a model of the binaural radio. Each side
writes an event log of its wci_bil. A bit-exact model of the unit replays each log and predicts its outputs,
and a pair check compares the two logs with the lock and slot-error expectations of the test.

Testbench
---------

The testbench (``dv/tb/bil``) is built from the parts of the top-level testbench with the same Verilator
options, assertions and random initial state.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Behaviour
   * - Bench
     - ``wci_tb_bil.sv``
     - Sides a and b and the radio. The run ends when both programs have finished and fails on a watchdog
       of simulated time (``+max_ms``). The shared cycle count of the testbench package follows side a
   * - Side
     - ``wci_tb.sv`` with ``SIDE`` set to a or b
     - The processor module of the top-level testbench: one wci_top with its PDM, TDM and APB models, an
       implant, a monitor and an event log writer on the ports of its wci_bil. The clock starts with the period given by the program, and the
       program waits for absolute times in ps. The high and low phases of ``pdm_clk_o``, ``tdm_bclk_o``
       and ``tdm_fsync_o`` are checked, and only the phase that contains c = 2001 may be one cycle longer
       or shorter
   * - Radio
     - ``wci_tb_bil_radio.sv``
     - Carries each bit of ``bin_tx_o`` to the other side. The strobe rises 150 ns after the edge that
       ends the sender's link tick and stays high for 200 ns, and the data changes 120 ns before it. A
       message that starts in a loss window is lost, and a bit whose strobe falls in a bit-error window
       of its receiver is inverted. A loss after lock (``loss_after_lock <side> <skip> <count>``) waits for
       the first rise of the locked bit of that side's wci_bil, lets the next skip messages to it through
       and then loses count messages
   * - Implant
     - ``dv/tb/wci_tb_implant.sv``
     - The implant model of the top-level testbench with ``TICK_GRID`` set, so that it keeps time on the
       link ticks of its side. Both testbenches send the back-telemetry answers from the sender inside it
   * - Monitor
     - ``dv/tb/wci_tb_monitor.sv``
     - The monitor of the top-level testbench. The program of every side starts with ``monitor <folder>``,
       so each side writes ``monitor.log`` and ``apb.log`` to the folder ``a`` or ``b`` of the test in the
       cycles of its own clock
   * - Bench check
     - ``check_bench.py``
     - The simulation passed with no assertion and no testbench error, the timebase of both sides is
       consistent with their corrections, the case of the test was reached, and the frames of both sides
       match the top-level reference model (``check_follower.py``, see Frame comparison)

The radio is half-duplex. A message is carried only while its receiver has not been sending since the
message began. A message that finds the receiver sending at its first bit is dropped whole. A message during
which the receiver starts to send is cut at that bit, and the bits delivered before it stay delivered. The
radio writes one line per message to ``radio.log`` with its start, sender, receiver, outcome (delivered,
lost, deaf or cut) and the numbers of bits sent, delivered and inverted. It fails the test on an unknown
level at ``bin_tx_o`` or ``bin_active_o``, on ``bin_tx_o`` high between messages, on a loss or bit-error
window that met no message or bit, and on a loss after lock that lost fewer messages than its count. The
time of the lock that starts such a loss is written to ``radio.log`` as a line with the time, the side and
``lock``. The stimulus reacts to the lock, and no expected value is taken from it.

A fine correction makes one link tick 31 or 33 cycles long, and the pulse rules of the implant are given in
ticks. The implant of a side therefore keeps time in 32 parts of a tick counted from the ``tick.link_bit``
cycles of its side, so a corrected tick still counts as one tick, and it counts a tick every 32 cycles in
reset. It samples each bit half a tick after it changes. It fails when a tick is shorter than 31 or longer
than 33 cycles, when no tick comes in the first cycle after the synchronized reset, and when ``link_active_o``
rises other than one cycle into a tick. The numbers of ticks of 31 and 33 cycles are printed with the result.
Each frame of its log is followed by a ``cycles`` line with the cycles in which the frame and its first record
bit started. In the top-level testbench ``TICK_GRID`` is not set, and the implant keeps time on its cycle
count with the bits of a frame 32 cycles apart from its first cycle.

``check_bench.py`` checks the timebase of each side from its sample, slot, fine and coarse lines. A sample
period has 4,000 cycles, or 4,001 or 3,999 when it contains the first c = 2001 after a lengthening or
shortening request, with at most one correction in a period. A coarse request must end at the next slot, or
at the one after it when it comes between the boundary and the slot of a boundary period, and that slot must
carry its k. No slot may carry a step that was not requested, and each slot interval must have hop + k
samples.

``dv/tests/cases/gen_bil.py`` writes, for each test, the program and the stimulus of each side, the radio
settings (``radio.txt``) and ``test.json``. The leader runs at 64 MHz (15,625 ps) and the follower at the
drift of the test, with the half period rounded to a whole number of fs. The release times are placed so
that the follower has the phase error of the test at the leader's first message. Each side writes the hop
and sleep count of CTL and the BIL block, commits them and then runs the standard setup of the top-level
tests. The BIL block sets the role and the loop setting of the hop range given in the Washoe-CI interface
specification, section Settings (kp_shift, ki_shift, lock_window, unlock_window, settle_window, lock_count
and loss_count), and for the follower the offset and a latency of 13 cycles (the edge after the tick, 150 ns
of radio, half a cycle on average to the next follower edge and two synchronizer edges). The table of
settings is kept in one place in the generator, and a test that needs another loss count says so below.

.. list-table::
   :header-rows: 1

   * - Hop
     - kp_shift
     - ki_shift
     - lock_window
     - unlock_window
     - settle_window
     - lock_count
     - loss_count
   * - 4 to 5
     - 5
     - 9
     - 8
     - 64
     - 2
     - 12
     - 8
   * - 6 to 11
     - 6
     - 10
     - 8
     - 64
     - 2
     - 12
     - 8
   * - 12 to 32
     - 7
     - 11
     - 8
     - 64
     - 2
     - 12
     - 8

The
scene is speech-shaped noise with a 180 Hz harmonic complex on both sides, four samples later on side b,
and silent while a side is put to sleep. A reset is followed by a write in the first cycle after the
synchronizer releases, its read-back and then the whole configuration again. A role change is a write of
its block and a commit. A hop change writes CTL and the setting of the new hop range to the BIL block in the
same commit.

Event log
---------

The event log writer (``dv/unit/bil/wci_bil_logger.sv``) is shared by the unit test and the two-processor
bench. It samples the ports of wci_bil at the falling edge of the ungated clock. Each line starts with the
number of rising clock edges and the time of the last one in ps, followed by its kind and fields, and
several lines can share a cycle. The first six kinds are the inputs of the reference model and the other
six are the outputs it predicts.

.. list-table::
   :header-rows: 1

   * - Kind
     - Fields
     - Written
   * - ``reset``
     - 1 or 0
     - 1 when ``rst_ni`` falls, 0 in the first cycle out of reset
   * - ``cfg``
     - role, interval, offset, latency, lock_window, unlock_window, kp_shift, ki_shift, lock_count,
       loss_count, settle_window, hop
     - In the first cycle out of reset and when the committed block or ``tick.hop`` changes
   * - ``slot``
     - ``timebase.coarse``, ``tick.hop``
     - In a ``tick.slot`` cycle
   * - ``sample``
     - None
     - In a ``tick.sample`` cycle
   * - ``bit``
     - Data, position
     - For a received bit. The writer counts the position from the slot and sample strobes, and gives -1
       before the first slot
   * - ``stim``
     - stimulating, lockout, asleep
     - In the first cycle out of reset and on a change
   * - ``fine``
     - +1 for a lengthening, -1 for a shortening
     - For ``steer.fine``
   * - ``coarse``
     - k
     - For ``steer.coarse``
   * - ``event``
     - lock, unlock, conflict, mismatch or discard
     - For the event strobe
   * - ``status``
     - locked, phase_error, freq
     - In the first cycle out of reset and on a change
   * - ``peer``
     - valid, role, hop, slot, status
     - On a change
   * - ``tx``
     - Position of the start tick, the bits
     - After the last bit of a sent message

Reference model
---------------

``dv/model/wci_bil_model.py`` replays one log in cycle order, in segments between resets. It rebuilds the
timebase from the sample and slot lines, with sample periods of 3,999 to 4,001 cycles, and the nominal cycle
number of each cycle. It runs the receiver, the sender and the loop of the specification bit-exact on the
inputs. The outputs of the decision on a burst are expected in the single cycle that the specification
gives for each of them (section Loop), counted from the closing tick, whose cycle the model finds from the
sample and slot lines. Every other predicted output has a window of cycles from the tick or sample that
decides it up to the next tick. The logged outputs of a stream must match its predictions in value and
order, each inside its window. A prediction whose window ends after the log counts as unsettled instead of
missing. A log also fails when a bit position
disagrees with the slot and sample lines, when a status or peer line repeats the one before, when the first
status is not 0 0 0 in the first cycle out of reset, or when it has no input line. The readings of the
model where the specification leaves a choice are listed at the head of ``dv/model/check_bil.py``.

``check_bil.py --unit <log>`` checks one log, as the unit test does. ``check_bil.py --pair <folder>``
checks a two-processor test from its ``test.json`` and the logs ``a.bil.log`` and ``b.bil.log``. It fails on
an unknown key of ``test.json`` or of its ``expect`` object, on a disturbance of unknown kind, and on a log
whose first role, hop, offset or latency differs from ``test.json``. It replays both logs and then checks
the expectations below. The lock time runs from the last bit of the follower's first steering message to its
first lock event after it. The slot error of a follower slot is its distance to the nearest leader slot in
follower cycles, less 32 times the offset, taken from the first lock on. Slots inside an ``unlocked_ok``
window and slots within half a leader slot interval of the end of the leader's log are not compared. The
lock time and the largest slot error are printed on ``FIGURE`` lines and are bounded only by the keys
below.

.. list-table::
   :header-rows: 1

   * - Key of ``expect``
     - Passes when
   * - ``lock_within_ms``
     - The lock time is at most this many ms
   * - ``locked_error_cycles``
     - At least one follower slot is compared and none has a slot error above this many cycles
   * - ``unlocked_ok``
     - A list of [from_ps, to_ps] windows whose follower slots are not compared
   * - ``stays_locked``
     - The follower locks and has no unlock event after its first lock (false expects one)
   * - ``relock``
     - The follower loses lock at least once, by an unlock or a reset while locked, and locks again after
       each loss (false expects the last loss to stay)
   * - ``events``
     - Each event listed for a side occurs on that side at least once
   * - ``no_events``
     - No event listed for a side occurs on that side
   * - ``coarse_min``
     - The follower logs at least this many coarse requests

``make test-bil-model`` (``dv/model/test_bil_model.py``) checks the model and the pair check against an
independent simulation of two processors, without RTL. The simulation is event-driven on a ps timeline and
has a separate message coding, with the CRC computed by polynomial division, a timebase with both
corrections, and the radio latency of the bench. It places the outputs of the decision on a burst in the
cycles that the specification gives, every other output a random number of cycles after the sample or
tick that decides it, inside the window that the specification allows, and writes both logs and
``test.json`` in the formats above. The leader clock is 15,625 ps and the follower clock 15,626.5625 ps, so
the crystals are 100 ppm apart, and the follower latency is 13 cycles. The loop of the simulation is its own
code, with the settle window in the lock rule. Each side starts from the reset values of the BIL block,
which the simulation reads from its package, and the follower is programmed with the loop settings of its
hop range (Washoe-CI interface specification, section Settings).

.. list-table::
   :header-rows: 1

   * - Check
     - Passes when
   * - Coding
     - The CRC of the string 123456789 is 0x29B1 by division and by ``binascii``, the model's coding equals
       the reference coding over 2,000 random messages, and both reject each of them with one bit inverted
   * - Sweep
     - At hop 4 and at hop 32 the follower locks from each of 14 initial phases, 8 spread over the slot
       interval and 6 with a first error of -2,010, -1,990, -1,000, 1,000, 1,990 and 2,010 cycles around the
       coarse limit
   * - Lock
     - For the slowest phase of each sweep and the phase with the largest slot error after lock, the model
       replays both logs, the lock comes within 300 ms of the first valid message, the pair check passes
       a slot error of at most 32 cycles, no unlock, and no conflict or mismatch, and there is no discard
       except at the follower before its first slot (a leader message cut by the commit of the role)
   * - Scenarios
     - The model replays both logs and the pair check passes for four runs: one at hop 8 with offset 40,
       interval 2, a loss of messages and bit errors at both sides, a leader reset at hop 4, two leaders at
       different hops, and a hop change from 4 to 16 on the leader first and then on the follower
   * - Log mutants
     - Each of 10 changes to a passing log fails the replay: a fine request of the wrong sign, a lock or
       unlock event removed, a tx bit inverted on either side, a coarse request 40 cycles late, a wrong peer
       slot, a frequency word off by one, an extra discard and a received bit removed
   * - Broken inputs
     - An empty log, a line with an extra field, a log without inputs, an unknown ``expect`` key, a lock
       time above ``lock_within_ms``, ``relock`` without a loss of lock and a missing log each fail

``make test-bil-model`` passes, with every model and target check. All initial phases of both sweeps
locked, and the 10 log mutants were caught. The sweep locked after 6.00 to 210.75 ms at hop 4 and after 76
to 182 ms at hop 32. The lock cases gave the figures below, with the lock time counted from the first valid
message.

.. list-table::
   :header-rows: 1

   * - Case
     - Lock time (ms)
     - Largest slot error after lock (cycles)
     - Follower slots compared
   * - Hop 4, slowest phase
     - 210.75
     - 3.4
     - 239
   * - Hop 4, widest phase
     - 6.25
     - 4.5
     - 239
   * - Hop 32, slowest phase
     - 182.00
     - 2.8
     - 29
   * - Hop 32, widest phase
     - 80.00
     - 2.9
     - 29

``make bil-sweep`` (``dv/model/sweep_bil.py``) measures the loop settings with the same simulation,
without logs. It runs hops 4, 8, 16 and 32, each with the setting of its hop range, at follower drifts of
-100, -40, 40 and 100 ppm, from 18 initial phases: first errors of -2,010, 2,010, -1,990 and 1,990 cycles
at the coarse limit, of 14 to 16 cycles of either sign, and 8 spread over the slot interval. The release
of the follower is moved until the first steering message has exactly the error aimed at, and a case that
cannot be aimed fails. Each case runs once to the lock. Deep copies of the simulation, taken after the lock
message and after each of the 20 steering messages that follow it, then lose 1 to 7 consecutive leader
messages and run 40 more slots. The slot error is the time of a follower slot against the nearest leader
slot, in follower cycles, at every slot from the lock until the follower is unlocked. A case fails when it
does not lock within 300 ms of the first valid message, when a slot error exceeds 32 cycles, when the
follower unlocks in a holdover of fewer than 7 lost messages, or when it cannot run. Seven lost messages
bring the slot count to the loss count of 8, and the follower unlocks as specified. Three processes share
the 288 cases. ``make test-bil-sweep`` runs four of them in ``make test``: hop 8 at +100 ppm with first
errors of 2,010 and 15 cycles, and hop 32 with 1,990 cycles at -100 ppm and -1,990 cycles at +100 ppm.

Two runs of ``make bil-sweep`` passed all 288 cases with the same figures, in 590 s and 482 s of wall
time at a load average of 6 to 13, and ``make test-bil-sweep`` passed in 9 s. The worst figures per hop are below, each with the case that
gave it.

.. list-table::
   :header-rows: 1

   * - Hop
     - Longest lock time (ms)
     - Case
     - Largest slot error once locked (cycles)
     - Case
   * - 4
     - 211.25
     - -100 ppm, first error 2,000
     - 11.8
     - +40 ppm, first error 16, 6 messages lost after the lock message
   * - 8
     - 216.50
     - -100 ppm, first error -2,010
     - 11.5
     - +40 ppm, first error 0, 6 messages lost after the lock message
   * - 16
     - 250.00
     - +100 ppm, first error -1,990
     - 5.6
     - -100 ppm, first error -2,010, 6 messages lost after the 4th message after lock
   * - 32
     - 254.00
     - -100 ppm, first error 1,990
     - 11.5
     - -40 ppm, first error -2,010, 6 messages lost after the lock message

At hop 8 and +100 ppm with a first error of 14, 15 or 16 cycles the follower locked 22.00 ms after the
first valid message, and the largest slot error was 1.5 cycles with the holdover starting at the lock
message and 1.9 cycles over every start (``dv/model/sweep_bil.py --hops 8 --drifts 100 --phases 0``).
Hops other than 4, 8, 16 and 32 were not run. The sweep shares the simulation of ``test-bil-model``, so a
misreading of the specification in that simulation would show in neither.

Tests
-----

``make test-bil-<name>`` generates the test, runs the simulation, and then runs ``check_bench.py`` and
``check_bil.py --pair``, and it fails when either check fails. A test passes only when the simulation
finished with no assertion or testbench error, which includes the implant rules and pin phases of both sides
and the radio checks, the bench check passed, which includes the frame comparison of both sides, and the
model of wci_bil replayed both logs without a mismatch and met the expectations of ``test.json``. The 20
tests of the first list of ``dv/tb/bil.mk`` run in ``make test``, on a binary with coverage whose data are
merged with those of the other tests. ``make bil-full`` runs the other eleven on a binary without coverage,
outside ``make test``. Three of them run for about 300 ms. The other eight wait for a lock at 30 to
100 ppm or for a relock after a step of 120 or 150 cycles, which took 6 to 14 minutes of CPU time each on
that binary (see Suite schedule). ``make test`` runs each of the eight in a shorter scene of its own, named
after it, that checks the same rules with a smaller drift or step. The latency and activity cases keep fine
corrections in every frame of their windows at -25 ppm, and the shorter activity case measures 40 ms
instead of 80 ms, as aco-activity does.

The lock bound of each test is a test parameter chosen for a short run, not a target. The settle window
holds off the lock until the error changes by at most settle_window cycles from one steering message to
the next, so the drift must be mostly in the frequency word first. The independent simulation of
``test-bil-model`` has no settle window, so the new bounds were not taken from it. They are about one and
a half times the lock time of a message-by-message estimate of the loop with the settle window, and the
runs below give the lock times measured on the RTL. The bounds and lengths
of lock-hop4 (16 to 24 ms), lock-hop32 (40 to 70 ms), hold-offset (14 to 66 ms), holdover-100ppm (4 to
30 ms), bit-errors (8 to 26 ms), hop-both-coarse (24 to 90 ms), reset-leader (8 to 12 ms, with a relock
window of 45 ms instead of 26 ms and a length of 70 ms), the relock window of reset-follower (28 to
45 ms, with a length of 65 ms) and sleep-one-side (8 to 24 ms) were raised for that reason. The five
tests added with the settle window take the target of 300 ms as their bound. The bounds of the shorter
scenes lie 2 to 7 ms above their lock times on the RTL, and the relock windows of reset-leader-near and
reset-follower-near 5 to 8 ms beyond their relocks, while holdover-long-hop32-15ppm keeps the target of
300 ms.

Unless the table says otherwise, a test requires a lock within its bound, a slot error of at most 32 cycles
from the first lock on, no unlock after the first lock, no conflict or mismatch on either side, and no lock
or unlock at the leader. The leader is side a unless stated, the drift is that of the follower's clock, and
the error is the follower's phase error at the leader's first message.

.. list-table::
   :header-rows: 1

   * - Test
     - Build, hop, length
     - Setup
     - Must show
   * - lock-hop4
     - large, 4, 26 ms
     - +40 ppm, error -7,850 cycles, so that a coarse step of 2 samples leaves about 150 cycles
     - Lock within 24 ms, at least one coarse step
   * - lock-hop32 (``bil-full``)
     - large, 32, 80 ms
     - -40 ppm, error 40,100 cycles, so that a coarse step of 10 samples leaves about 100 cycles
     - Lock within 70 ms, at least one coarse step
   * - lock-hop32-10ppm
     - large, 32, 44 ms
     - -10 ppm, error 40,020 cycles, so that a coarse step of 10 samples leaves about 20 cycles
     - Lock within 40 ms, at least one coarse step
   * - lock-full-hop4 (``bil-full``)
     - large, 4, 300 ms
     - -100 ppm, error -2,010 cycles, just past the coarse limit
     - Lock within 295 ms, at least one coarse step
   * - lock-full-hop32 (``bil-full``)
     - large, 32, 300 ms
     - -100 ppm, error -2,050 cycles
     - Lock within 295 ms, at least one coarse step
   * - hold-offset0
     - large, 8, 14 ms
     - +30 ppm, offset 0, error 5 cycles
     - Lock within 8 ms
   * - hold-offset (``bil-full``)
     - small, 16, 76 ms
     - Leader b, -60 ppm, offset 45 ticks, error -8 cycles
     - Lock within 66 ms
   * - hold-offset-20ppm
     - small, 16, 22 ms
     - Leader b, -20 ppm, offset 45 ticks, error -8 cycles
     - Lock within 18 ms
   * - holdover
     - large, 8, 24 ms
     - +40 ppm, error 6 cycles, loss count 16. The messages that start from 15 to 20 ms are lost, which is
       ten slots, more than interval + 1 and fewer than the loss count
     - Lock within 8 ms and a slot error within 32 cycles through the holdover. The follower must have at
       least interval + 1 slots without a message in the window and be locked at the first of them
   * - holdover-100ppm
     - large, 8, 36 ms
     - +100 ppm, error 6 cycles, loss count 16. The radio lets two leader messages through after the
       follower's lock and then loses ten
     - Lock within 30 ms and a slot error within 32 cycles through the holdover. The radio must see the
       lock at the time of the lock event, two messages must be delivered and then exactly ten lost, and
       the follower must be locked at the first of the 11 slots without a steering message
   * - holdover-at-lock
     - large, 8, 32 ms
     - +100 ppm, error 4,015 cycles, so that a coarse step of one sample leaves about 15 cycles. From the
       first leader message after the lock on, loss_count - 2 messages are lost
     - Lock within 300 ms, at least one coarse step, a slot error within 32 cycles through the holdover.
       The last steering message before the loss must be the one that gave the lock, and the follower must
       pass exactly loss_count - 1 slots without a steering message while locked
   * - holdover-long-hop32 (``bil-full``)
     - large, 32, 100 ms
     - +100 ppm, error 3,900 cycles, so that a coarse step of one sample leaves about -100 cycles. From the
       third leader message after the lock on, loss_count - 2 messages are lost
     - As holdover-at-lock, except that two messages are delivered between the lock and the loss
   * - holdover-long-hop32-15ppm
     - large, 32, 54 ms
     - +15 ppm, error 3,995 cycles, so that a coarse step of one sample leaves about -5 cycles. From the
       third leader message after the lock on, loss_count - 2 messages are lost
     - As holdover-long-hop32
   * - slew-loss-hop32 (``bil-full``)
     - large, 32, 305 ms
     - +100 ppm, error 1,000 cycles, below the coarse limit, so the whole error is slewed with fine
       corrections. The message of leader slot 35 is lost
     - Lock within 300 ms. The loss must meet exactly one message, to the follower, while the follower is
       unlocked with a frequency word other than 0, and the lock must come after it
   * - overlap-lock
     - large, 8, 12 ms
     - Equal crystals, error 15,995 cycles. At half a frame the unlocked follower's message starts on the
       leader's, and the coarse step of four samples leaves -5 cycles
     - Lock within 300 ms, at least one coarse step, no unlock. At least one message must be dropped or
       cut by the other side's message before the lock
   * - overlap-lock-100ppm
     - large, 8, 26 ms
     - As overlap-lock at +100 ppm with an error of 15,975 cycles. The residual of -25 cycles is about the
       error at which the proportional term alone cancels the drift
     - As overlap-lock
   * - bit-errors
     - large, 8, 30 ms
     - Leader b, -50 ppm, offset -20 ticks, error -9 cycles. The bits received by the follower from 12 to
       13.6 ms are inverted
     - Lock within 26 ms, a discard at the follower
   * - hop-one-side
     - large, 8, 26 ms
     - +30 ppm, error 4 cycles, loss count 8. The follower commits hop 12 at 0.4 of a frame after the
       leader's slot 24, where the two grids keep the messages apart
     - Only a lock within 8 ms, a slot error within 32 cycles up to the change, a mismatch on both sides,
       an unlock at the follower and no conflict. The follower must take hop 12
   * - role-conflict
     - large, 8, 14 ms
     - Both sides leaders, +20 ppm on side b, grids 3,000 cycles apart. Both sides become followers at 0.3
       of a frame after slot 12 of side a
     - Only a conflict on both sides and no lock or mismatch on either. Each side must run as leader and
       then as follower
   * - hop-both
     - large, 8, 20 ms
     - -30 ppm, error -5 cycles. Both sides commit hop 16 at 0.4 of a frame after the leader's slot 30
     - Lock within 8 ms. Both sides must take hop 16
   * - hop-both-coarse (``bil-full``)
     - large, 8, 100 ms
     - +30 ppm, error 8,200 cycles. The leader's first message arrives a quarter frame after the follower's
       first slot and requests a coarse step in that slot interval, whose boundary also commits hop 16 on
       both sides
     - Lock within 90 ms, at least one coarse step. A slot must end the coarse step and start hop 16
   * - hop-both-coarse-10ppm
     - large, 8, 28 ms
     - As hop-both-coarse at +10 ppm with an error of 8,020 cycles, so that the coarse step of 2 samples
       leaves about 20 cycles
     - Lock within 24 ms, at least one coarse step. A slot must end the coarse step and start hop 16
   * - reset-leader (``bil-full``)
     - large, 8, 70 ms
     - +40 ppm, error 7 cycles, loss count 8. The leader is reset at 0.7 of a frame after its slot 30 and
       released so that its new grid lies 150 cycles after the old one, after about 6 ms without a message
     - Lock within 12 ms, then an unlock and a new lock at the follower, with the slot error not compared
       for 45 ms from the reset. The leader must be reset
   * - reset-leader-near
     - large, 8, 44 ms
     - As reset-leader, with the new leader grid 30 cycles after the old one
     - As reset-leader, with the slot error not compared for 24 ms from the reset
   * - reset-follower (``bil-full``)
     - large, 8, 65 ms
     - Leader b, -40 ppm, offset 30 ticks, error -6 cycles. The follower is reset half a frame after its
       slot 24 and released so that it needs a coarse step of one sample and 120 cycles of fine steering
     - Lock within 8 ms, a new lock after the reset, at least one coarse step, with the slot error not
       compared for 45 ms from the reset. The follower must be reset
   * - reset-follower-near
     - large, 8, 36 ms
     - As reset-follower, released so that the follower needs a coarse step of one sample and 20 cycles of
       fine steering
     - As reset-follower, with the slot error not compared for 20 ms from the reset
   * - sleep-one-side
     - large, 8, 28 ms
     - +50 ppm, error 5 cycles, sleep after 160 quiet samples. The follower's scene is silent from 8 to 30
       ms
     - Lock within 24 ms. The follower must fall asleep while locked
   * - latency (``bil-full``)
     - large, 16, 138 ms
     - +50 ppm, error 4,009 cycles, so that a coarse step of one sample leaves 9 cycles. The leader sleeps
       in silence. The follower commits hop and role and runs the program of test-top-latency from 65 ms
       after the release
     - Lock within 60 ms, at least one coarse step. The checks of a follower workload below, with the
       latency check of test-top-latency
   * - latency-25ppm
     - large, 16, 73 ms
     - As latency at -25 ppm, with the program from the release
     - As latency, with a lock within 32 ms
   * - activity (``bil-full``)
     - large, 16, 156 ms
     - As latency, with the program of test-top-activity
     - As latency, with the activity check of test-top-activity
   * - activity-25ppm
     - large, 16, 76 ms
     - As activity at -25 ppm, with a window of 40 ms and the program from 25 ms after the release
     - As activity, with a lock within 32 ms

The tests below were run one or two at a time with ``make test-bil-<name> JOBS=2`` on the RTL with the
settle window and the settings of the table above. In each of them the simulation passed and
``check_bench.py`` passed, with the frame comparison of both sides and the case of the test. The pair check
of the same targets failed on every log, because the reference model of wci_bil still took 11 fields in a
cfg line while the logger writes 12 with settle_window. The make targets therefore failed. The figures
below are from ``check_bil.py --pair`` run on the same logs with a copy of the model that takes 12 fields
and is otherwise unchanged, and with that copy every expectation of ``test.json`` passed.

.. list-table::
   :header-rows: 1

   * - Test
     - Lock time (ms)
     - Largest slot error after lock (cycles)
     - Follower slots compared
     - Case reached
   * - lock-hop4
     - 16.752
     - 3.0
     - 56
     - One coarse step
   * - lock-hop32 (``bil-full``)
     - 48.002
     - 4.8
     - 14
     - One coarse step
   * - hold-offset0
     - 6.002
     - 6.4
     - 30
     - None beyond the expectations
   * - holdover
     - 7.002
     - 8.4
     - 40
     - 10 follower slots without a message in the loss window, locked at its start
   * - holdover-100ppm
     - 20.502
     - 1.6
     - 47
     - 10 leader messages lost from 22.493 ms, two messages after the lock at 21.015 ms, 11 follower slots
       without a steering message against a loss count of 16
   * - holdover-at-lock
     - 22.002
     - 1.4
     - 43
     - Lock at 23.015 ms, 6 leader messages lost from the next one at 23.493 ms, 7 follower slots without
       a steering message against a loss count of 8
   * - holdover-long-hop32 (``bil-full``)
     - 58.002
     - 0.7
     - 19
     - Lock at 60.515 ms, 6 leader messages lost from 66.493 ms, two messages after the lock, 7 follower
       slots without a steering message against a loss count of 8
   * - overlap-lock
     - 6.502
     - 1.0
     - 23
     - At 0.993 ms the leader's message was cut after one bit and the follower's was dropped whole
   * - overlap-lock-100ppm
     - 15.502
     - 2.4
     - 35
     - As overlap-lock, at 0.993 ms
   * - hop-one-side
     - 6.002
     - 6.3
     - 12
     - The follower at hop 12 from 12.948 ms
   * - reset-leader (``bil-full``)
     - 8.502
     - 8.2
     - 31
     - Leader reset at 15.835 ms, unlock at 19.485 ms and a new lock at 51.518 ms
   * - reset-follower (``bil-full``)
     - 6.001
     - 7.7
     - 25
     - Follower reset at 12.750 ms and a new lock at 44.515 ms
   * - hop-both
     - 6.001
     - 5.4
     - 28
     - Both sides at hop 16 from 15.947 ms
   * - hop-both-coarse (``bil-full``)
     - 61.501
     - 2.1
     - 37
     - The slot at 1.482 ms ends a coarse step of 2 samples and starts hop 16
   * - sleep-one-side
     - 16.002
     - 3.4
     - 38
     - The follower asleep from 18.816 ms while locked
   * - role-conflict
     - None
     - None
     - 0
     - Both sides leaders, then both followers
   * - slew-loss-hop32 (``bil-full``)
     - 134.002
     - 2.7
     - 83
     - The leader message at 70.493 ms lost while the follower was unlocked with an error of -48 cycles and
       a frequency word of -29,952, about half way to the lock at 136.515 ms. No coarse step
   * - bit-errors
     - 19.501
     - 2.2
     - 18
     - Four discards at the follower (side a), before its lock

lock-full-hop4 and lock-full-hop32 were not run in that series. hold-offset, latency and activity were run
later with the shorter scenes below.

sleep-one-side was run with its earlier bound of 8 ms, which its lock time exceeded, and passed every
other check. The bound was then raised to 24 ms, and the test was not run again.

holdover-long-hop32 was also run once with gains of 8 and 12 at hop 32, before one setting was chosen for
hops 12 to 32, and then locked after 88.0 ms with a largest slot error of 10.2 cycles over 19 slots.

The shorter scenes and the eight cases moved to ``make bil-full`` were run once each on the current RTL
with ``make JOBS=2 test-bil-<name>``, at most three at a time, and every one of them passed with every
check, the pair check with the current model included. lock-hop32, holdover-long-hop32, hop-both-coarse,
reset-leader and reset-follower gave the figures of the table above again. The others gave these.

.. list-table::
   :header-rows: 1

   * - Test
     - Lock time (ms)
     - Largest slot error after lock (cycles)
     - Follower slots compared
     - Case reached
   * - lock-hop32-10ppm
     - 34.002
     - 1.4
     - 3
     - One coarse step
   * - hold-offset (``bil-full``)
     - 43.001
     - 1.8
     - 31
     - None beyond the expectations
   * - hold-offset-20ppm
     - 14.001
     - 7.6
     - 6
     - None beyond the expectations
   * - holdover-long-hop32-15ppm
     - 28.002
     - 5.5
     - 11
     - Lock at 30.515 ms, 6 leader messages lost from 36.493 ms, two messages after the lock, 7 follower
       slots without a steering message against a loss count of 8
   * - hop-both-coarse-10ppm
     - 18.502
     - 8.7
     - 8
     - The slot at 1.485 ms ends a coarse step of 2 samples and starts hop 16
   * - reset-leader-near
     - 8.502
     - 8.2
     - 21
     - Leader reset at 15.835 ms, unlock at 19.485 ms and a new lock at 32.516 ms
   * - reset-follower-near
     - 6.001
     - 7.7
     - 17
     - Follower reset at 12.750 ms and a new lock at 27.515 ms
   * - latency (``bil-full``)
     - 42.002
     - 1.7
     - 94
     - See Follower workloads
   * - latency-25ppm
     - 25.001
     - 2.5
     - 46
     - See Follower workloads
   * - activity (``bil-full``)
     - 42.002
     - 1.7
     - 112
     - See Follower workloads
   * - activity-25ppm
     - 25.001
     - 2.5
     - 49
     - See Follower workloads

At 15 ppm and hop 32 the follower locks while the proportional term still carries much of the drift. The
largest slot error of holdover-long-hop32-15ppm, 5.5 cycles at the last slot of its holdover, is therefore
larger than the 0.7 cycles of holdover-long-hop32 at 100 ppm, whose integral has learnt more of the drift
by the lock. A holdover of 7 slots at hop 32 may add up to 14 cycles (Washoe-CI interface specification,
section Settings).

Frame comparison
----------------

Both sides of every two-processor test are replayed with the checker of the top-level tests
(``dv/model/check_top.py``), each on its own timebase. The generator writes a ``setup.json`` for each side
to the folder of its monitor, and ``check_bench.py`` runs ``check_follower.py`` on side a and side b after
the bench checks. As in the top-level tests, every stage from the FFT to the pulse records on the handoff to
wci_link is compared with the model, and so are the slot decisions (take, drop or keepalive) and, for every
frame that the implant decodes, its type, sequence number, restart flag, hop field, telemetry field and
records. The frames are also decoded a second time from their raw bits.

The model takes the timebase of a side from the bil log of that side, which the logger writes from
``tick`` and ``timebase`` on the ungated clock. The log gives the cycle of every ``tick.sample`` and the
coarse step k in every slot cycle, so every fine correction and coarse step is known without reading an
output that is compared. Where a rule of the top-level checker assumes the nominal timebase, the side
checker replaces it with the rule of the interface specification for a steered timebase:

.. list-table::
   :header-rows: 1

   * - Rule
     - Top-level checker
     - Side of a two-processor test
   * - Next boundary
     - 4,000 x hop cycles after the boundary
     - c = 512 of the sample period hop + k sample periods later, with k of the slot that ends the
       interval (Timebase, section Corrections)
   * - Slot
     - 2,400 cycles after its boundary
     - The next slot of the monitor log, which must lie 2,400 cycles after the boundary, or 2,399 or 2,401
       when the sample period of the boundary is shortened or lengthened
   * - Ticks of the hold-off
     - Cycles since the release divided by 32
     - 125 for every sample period since the release, plus the ticks before the slot in its own period
   * - Epoch step of wci_stim
     - The window P
     - 125 x (hop + k) ticks at the slot that ends a coarse step, which moves the due times, the previous
       pulse of the scheduler and that of the checker (Pulse scheduling, section Windows and timers)
   * - Zero-crossing offsets
     - First crossing of the hop
     - First crossing among the first hop samples of the hop, so a crossing in the last k samples of a
       lengthened hop is dropped (Channel selection, section Zero-crossing timing)
   * - Frames of the implant
     - Keyed by the cycle in which they start
     - Keyed by the start cycle of their ``cycles`` line, with the first record bit from the same line
   * - Frame cut by a reset
     - Checked on the port trace
     - The implant's record of the cut frame, whose bits must begin with the header of the model and whose
       tick time must lie between those of the frames before and after it
   * - Accessory samples
     - Compared
     - Not compared, because the check counts sample periods of 4,000 cycles

Without a correction every rule of the right column gives the value of the middle one, so the leader and a
unit with the role off are checked by the same code. A side fails when no frame or keepalive is compared. A
side whose scene is not silent from start to end must have an analysis frame, at least one checked record
of every stage and a pulse record on the link, and a side that sleeps throughout (the leader of every follower
workload) must have no analysis frame. No two-processor test enables telemetry, so the model expects
a telemetry field of 0 in every frame, and the side fails on any answer of the implant. A frame that the
implant drops at a reset must be one that the model expects cut.

Before the settle window was added, every one of the 17 two-processor tests of that time passed with the
comparison of both sides, run one or two at a time with ``make JOBS=2 test-bil-<name>``, the two tests of
``make bil-full`` included. The 15 tests of ``make test`` were run again on the RTL of that time, with each
side placed as ``wci_tb.sv``, and passed with the same frames. The table below is from those runs. The two full tests were run only on the earlier RTL and side module. The table gives the stimulation
frames and records compared on each side. Keepalives were compared where a side sleeps, 9 and 11 on the
leader of latency and activity and 2 on the follower of sleep-one-side. A slot that ends a coarse step was
replayed on the follower of lock-hop4, lock-hop32, hop-both-coarse, reset-follower, latency, activity and
both full tests. No drop occurred. The CPU time is the user and system time of ``check_bench.py`` on the
logs of the same run, measured with ``/usr/bin/time``, without the comparison (the bench check before it was
added, with the follower check of the two workloads) and with it. The monitor logs of both sides added 6 s
to the 136 s of CPU time of the hop-one-side simulation on the earlier side module, measured with both runs
side by side on the same binary.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulation frames (records), side a
     - Stimulation frames (records), side b
     - Check CPU time without the comparison (s)
     - Check CPU time with it (s)
   * - lock-hop4
     - 90 (157)
     - 89 (158)
     - 0.15
     - 1.75
   * - lock-hop32
     - 22 (317)
     - 21 (317)
     - 0.13
     - 0.99
   * - hold-offset0
     - 41 (138)
     - 40 (146)
     - 0.14
     - 1.09
   * - hold-offset
     - 21 (148)
     - 20 (147)
     - 0.14
     - 0.92
   * - holdover
     - 53 (190)
     - 52 (188)
     - 0.14
     - 1.18
   * - bit-errors
     - 40 (135)
     - 40 (146)
     - 0.14
     - 1.11
   * - hop-one-side
     - 49 (170)
     - 40 (176)
     - 0.15
     - 1.41
   * - role-conflict
     - 25 (79)
     - 24 (76)
     - 0.14
     - 1.28
   * - hop-both
     - 39 (173)
     - 38 (171)
     - 0.14
     - 1.35
   * - hop-both-coarse
     - 29 (208)
     - 28 (201)
     - 0.12
     - 1.03
   * - reset-leader
     - 75 (240)
     - 88 (320)
     - 0.15
     - 1.68
   * - reset-follower
     - 71 (231)
     - 76 (277)
     - 0.18
     - 1.99
   * - sleep-one-side
     - 69 (253)
     - 45 (133)
     - 0.15
     - 1.48
   * - latency
     - 0
     - 71 (688)
     - 2.65
     - 4.31
   * - activity
     - 0
     - 89 (666)
     - 2.77
     - 5.85
   * - lock-full-hop4 (``bil-full``)
     - 1,194 (2,251)
     - 1,193 (2,252)
     - 0.35
     - 16.05
   * - lock-full-hop32 (``bil-full``)
     - 149 (2,217)
     - 148 (2,180)
     - 0.15
     - 2.94


Follower workloads
------------------

The targets of latency and activity must hold on a locked follower as well. In bil-latency, bil-activity
and their shorter scenes side b runs the program of test-top-latency or test-top-activity with its seed, so
its audio, tables and trees are those of the single-processor test. bil-activity-25ppm runs that program
with an activity window of 40 ms instead of 80 ms. The follower writes the hop, the BIL block and a
commit first, and the program of the single-processor test then commits again at its own place. The
generator writes that program's stimulus and ``setup.json`` to the folder ``b`` of the test, where the
monitor writes its logs.

The follower of both tests is compared with the model as described under Frame comparison, and its
decimators as well. The latency and activity are then measured with ``check_latency`` and
``check_activity`` of the top-level checker, unchanged, with their bounds of 4,096 cycles and 8 %. The test
also fails when the follower is not locked before the measured window, loses lock, has no coarse step before
the window, or has a frame interval in the window without a fine correction.

The follower gave the figures below in the runs of section Tests. The single-processor figures are from
earlier runs of ``make test-top-latency`` and ``make test-top-activity``. At +50 ppm the follower's crystal
is slow and its corrections shorten sample periods, so its slots lie 2,399 or 2,400 cycles after their
boundaries. At -25 ppm they lengthen them, the slots lie 2,400 or 2,401 cycles after their boundaries, and
a lengthened period between the last sample and the first record bit gives the one cycle of latency more.

.. list-table::
   :header-rows: 1

   * - Figure
     - test-top-latency or test-top-activity
     - Follower at +50 ppm (``bil-full``)
     - Follower at -25 ppm (``make test``)
   * - Latency, last sample to first record bit, worst of 36 frames
     - 3,825 cycles
     - 3,825 cycles, locked 58.6 ms before the window, with 115 of the 575 sample periods of the window
       corrected by a cycle (``test-bil-latency``)
     - 3,826 cycles, locked 10.6 ms before the window, with 58 of the 575 sample periods corrected
       (``test-bil-latency-25ppm``)
   * - Enabled flop-cycles, probed at every clock gate
     - 1.51 % over 80 ms
     - 1.53 % over 80 ms, locked 32.6 ms before the window, with 256 of the 1,279 sample periods of the
       window corrected by a cycle (``test-bil-activity``)
     - 1.53 % over 40 ms, locked 9.6 ms before the window, with 64 of the 639 sample periods corrected
       (``test-bil-activity-25ppm``)

In every workload the activity check counts wci_bil at the edges of its own gate. In test-top-activity the
role is off and wci_bil had no edge in the window. The clock of the follower's wci_bil must have at least one
edge for every sample period of the window, because it runs in every ``tick.sample`` cycle. It had 17.6
edges per 1,000 cycles in the window of bil-activity and 17.5 in that of bil-activity-25ppm, about 70 per
sample period.

Limits
------

The radio drops a message whole only when the receiver is sending at its first bit. When the receiver starts
to send later, the bits before that start stay delivered, and the receiver gets a short burst that it
discards. The radio has a fixed latency and fixed strobe timing, so the synchronizer sees no jitter between
bits. Both sides of a test use the same build.

The lock tests of ``make test`` leave 150 cycles of fine acquisition after the coarse step at hop 4 and
+40 ppm (lock-hop4, bound 24 ms) and 20 cycles at hop 32 and -10 ppm (lock-hop32-10ppm, bound 40 ms).
lock-hop32 in ``make bil-full`` leaves 100 cycles at -40 ppm, with a bound of 70 ms. The worst case of the
300 ms target, a drift of 100 ppm with an error near the coarse limit, is reached on the RTL only by
``make bil-full``. Before the settle window, lock-full-hop32 locked after 278 ms against its bound of
295 ms. The full lock tests have not been run with the settle window, and at hop 32 and 100 ppm the
settle window makes a late lock more likely, because the error must change by at most 2 cycles per message
against a drift of 12.8 cycles per frame.

The shorter scenes of ``make test`` run at a smaller drift or step than the cases they shorten, so a lock
that waits for the integral to learn 30 to 100 ppm, a relock after a step of 120 or 150 cycles and the
workloads at +50 ppm are reached only by ``make bil-full``. Its binary has no coverage, so these runs add
nothing to the coverage figures, and the change of coverage from moving them was not measured.

holdover runs the follower at 40 ppm with a fixed loss window. Before the settle window, holdover-100ppm
gave a slot error of 46.1 cycles, because its follower locked 3.5 ms after its first steering message with
an integral of -1,056 against the -26,214 that the drift needs, and W = I then corrected about 4 % of the
drift. With the settle window its follower locked after 20.5 ms with the drift learnt, and the largest
slot error through the same ten-slot holdover was 1.6 cycles. Its loss now follows the lock in the radio,
because a fixed window would fall before the later lock.

The simulation of ``test-bil-model`` is independent of the model in its code but not in its reading of the
specification, because the two were written together. A misreading that both share would not show.

No two-processor test enables the zero-crossing filters or telemetry, and no frame was cut by a reset in
the runs of the Frame comparison. The dropped crossings of a lengthened hop and the check of a cut frame are
therefore in the side checker but not reached. The telemetry model counts its time-outs in cycles of 32, not
in the ticks of a steered side, which matters only once a test enables telemetry.

``check_bench.py`` accepts a coarse request logged in the boundary cycle itself at either of the two slots
that follow it.

Both benches place the same processor module (``wci_tb.sv``). When the two-processor bench moved to it from
a module of its own, every log of lock-hop4, reset-leader and sleep-one-side stayed byte for byte the same,
but 69 coverage points of the RTL changed their counts by up to 366 in about 28 million, none of them
between hit and missed. The cause was not found.

The two-processor bench simulates at about a fifth of the speed of the top-level testbench, because Verilator
evaluates the combinational logic of both processors at every edge of either clock. bil-latency and
bil-activity therefore take several times the CPU time of test-top-latency and test-top-activity (see Suite
schedule).

Unit tests
==========

Every unit also has a testbench of its own in ``dv/unit/<unit>``, run by ``make test-<unit>`` and as
part of ``make test``. A Python script writes the stimulus and the expected values from a model of the
unit, the testbench drives the unit at its ports, and the output is compared with the expected values.
The binaries are built and run like the top-level ones, with assertions on and from random initial
state, and their coverage is merged with that of the top-level tests.

.. list-table::
   :header-rows: 1

   * - Unit
     - Builds
     - Expected values
     - Notable cases
   * - wci_pdm
     - both
     - ``check_pdm.py``: a bit-exact model of the CIC and half-band chain, and ``scipy.signal`` resampling
       of the PDM bits as an independent check
     - Reset in mid-traffic, accessory slots in the large build
   * - wci_fe
     - both
     - ``check_fe.py``: a floating-point model with a tolerance per sample, and a bit-exact model of the
       integer formulas
     - Wake flag, AGC and pre-emphasis settings, small build without beamformer
   * - wci_fft
     - large
     - ``fft_model.py``, bit-exact, and numpy.fft within an error bound
     - First frames after reset and wake, full-scale tones, saturation and its sticky flag, a clear in
       the cycle of the event, resets in mid-stage and under a stalled bin stream
   * - wci_env
     - both
     - ``env_model.py``, bit-exact records, and the level before gain against the exact logarithm of
       the band power within 0.2 dB
     - Table accesses at full rate, pending band table unused before the commit, unordered channels,
       one-sided backpressure, reset in mid-frame
   * - wci_feat
     - both
     - ``feat_model.py``, bit-exact features
     - Feature clamps, trackers at their limits, percentiles over 2 s at hop 4, long plane stalls, reset
       during a stall
   * - wci_tree
     - both, flop images in the small build
     - ``tree_model.py``, vote of every frame
     - Hand-built policy tree, features equal to their thresholds, swap during a traversal and in a
       boundary cycle, depth limit, parity errors, reset during a traversal
   * - wci_arb
     - both
     - ``arb_model.py``, strategy after every frame
     - Requests flipping every frame with empty buckets, fallback, override, crossfades, saturated
       counters, reset with a switch pending
   * - wci_sel
     - both
     - The model in ``sel_cases.py``
     - Ties, masks, all-channel mode, zero-crossing filters on two tones, a coefficient write in the
       commit cycle, reset in mid-frame with a table read in the first cycle after it. The hop follows the
       commits, and slot intervals lengthened by coarse steps of 4 samples at hop 8 and 31 at hop 32 put
       crossings before, at and after the frame period, some at stamps that would wrap below it in 12 bits.
       Only the crossings inside the frame period may be kept
   * - wci_map
     - both
     - The model in ``map_cases.py``
     - Reversed map with electrode 9 faulted, pending tables unused before the commit, crossfades, a
       strategy change between records, the rates of the specification under backpressure, the idle
       rule of ``busy_o``
   * - wci_stim
     - both
     - ``stim_model.py``
     - In-phase channels at hop 4, long phases at hop 32, hop change with sleeping slots, violation
       with ramp and lockout, limits committed, reset in mid-frame. Catch-up of plain channels beside
       zero-crossing ones with periods longer than the window, carried channels after drops, equal due
       times, a catch-up in the step that ends a frame (the next frame must differ between the old and
       the new rule), the case of the record-path design review, a FIFO filled by ``pulse_ready`` held
       low for up to 90,000 cycles, and a clear_lockout in mid-frame during a ramp. Every frame is
       pulled with one of four patterns (every cycle, short stalls, long stalls, a long hold after the
       take), and a record on ``pulse_o`` must not change while it waits. Coarse steps at hop 4 and 32 with
       carried channels (coarse4, coarse32), steps with hop changes in both directions (coarse_hop), steps
       after and on a drop and while asleep (coarse_drop), and fine corrections in each sample (fine)
   * - wci_link
     - both
     - ``link_model.py``, frames decoded from the wire, telemetry results to the cycle
     - Drops and late frames, sleeping slots, a reset, a queued record skipped on a fault, answers
       with a wrong CRC, id, electrode or length and near the time-out
   * - wci_ctl
     - both
     - A model of the register map and the timebase inside ``tb_wci_ctl.sv``, and ``sw/wci_regs.h``
       checked against the register packages
     - Access in the first cycle after reset, byte strobes, table owners of different latency, commit
       at the boundary, hop clamp, sleep and wake, clear and event in one cycle, reset while a table
       read waits. Fine corrections requested at c = 2000, at c = 2001 and while one waits, coarse steps
       requested around the boundary and the slot, across a hop change and at random, with the strobes
       of each sample period and the link ticks of each slot interval counted. The BIL status fields and
       their sign extension, BIL_DISCARD up to saturation, the BIL interrupts, and the radio synchronizer
       with a strobe high at reset release. The header check covers all register blocks of the package
       and all interrupt bits
   * - wci_bil
     - both
     - The reference model of bilateral synchronization on the event log of the unit (``check_bil.py
       --unit``)
     - Bursts of the wrong length, sync word or CRC and bursts split or joined by their gaps, at a
       follower and a leader (rx_errors). Errors at and around plus and minus half a frame and several
       frames away (wrap), and on and just past the coarse limit at hop 4, 32 and 5, so that k reaches 1 and
       hop - 1 (coarse_ends). Acquisition from more than a sample away at 40 ppm, a phase jump past the
       unlock window and a leader reset (lock), a saturated loop with the integral frozen (saturation),
       short and long silences and messages that do not steer (holdover), valid messages with the own role
       or another hop (conflict), start ticks with the offset at both clamps, intervals above 1 and skipped
       opportunities (sending), role changes while a message is sent, a burst is open or a step is pending,
       role 3 and a reset (role_change), and the edges of the burst and step rules (edges). Errors
       inside the lock window that move by more than the settle window for more than lock_count
       messages, then by exactly the settle window at the edge of the lock window, with both gain
       shifts at 31 so that each error is set by the leader alone (swing). Holdover after lock at
       40 ppm, from a last message inside the windows (holdover_integral) and from one beyond the
       unlock window that saturates W (holdover_saturated), each followed by a short and a long
       silence. Steering messages whose burst closes in a slot cycle, at a count of interval + 1 while
       W differs from I, at the loss count while locked, with a coarse request while W differs from I,
       and with decisions that unlock and lock the follower in a slot at which it sends, then a
       message with another hop judged there at the loss count, which does not steer and so unlocks
       (judged_slot). The scenarios commit the reset values of the register package, read from it by
       ``bil_test.py``, unless they set their own, and lock, saturation and holdover also run at the
       reset gains (lock_reset_gains, saturation_reset_gains, holdover_reset_gains). Besides the
       model check, ``bil_test.py`` fails swing unless its log shows a run of lock_count such
       messages without a lock event and a lock event after it. It fails holdover_integral and
       holdover_saturated unless a holdover moves W to a non-zero integral (from a saturated W in
       holdover_saturated), and the first steering message after it shows, from its logged error and
       W and kp_shift, that it started from that integral. It fails judged_slot unless the model
       finds each of its six cases there. Every scenario prints how many of its decision outputs were
       matched in their cycle, and fails when it judged a burst and none was
   * - wci_aco
     - large
     - ``wci_aco_model.py`` on the handovers, commits, table accesses and resets of the testbench log:
       both pins after every PDM tick, x_m at every stepping tick, every event pulse, SETTLED once per
       sample period and in every commit cycle and the cycle after it, and the modulator rule run again
       on the observed x_m
     - Rounding ties and both limits of each crossover section with all coefficients at their limits
       (biquad), every reachable gain table index with f = 0 and 31 and ceilings of 0, 1 and 1000 (gain),
       inputs at and beyond the stable range of the modulator (modulator), enables with D = 0, 1, 128, 200
       and 255 after old audio (enable), changes of D, coefficients and table in ON, FILL and FADE_OUT, a
       disable in mid-fade-in and in FILL, table writes in the schedule and in a commit cycle (changes),
       FADE_SHIFT 0, 12 and 13 to 15 (fade_shift), resets in mid-output, in the schedule and in the flush
       with a table access in the first cycle after each, and table accesses and commits while off
       (clocking)

The wci_stim testbench drives ``timebase_i``, lengthens the slot interval of a step by its coarse samples
and holds or skips cycle 2001 of a corrected sample period. The handoff cycles of the frames that wci_link
takes as they come, the previous pulse of the checker after each window update and the numbers of
lengthened and shortened sample periods are compared with the model. The generator of the coarse cases
requires that each coarse step changes the records when k is ignored, and in coarse_hop that the records of
a step with a hop change differ from those of a shift by the slot-to-slot interval. Where the old window
runs past the next epoch, that shift must also put a pulse among those of the frame before while its
checker finds no violation, as in the hop-change case of the Design review (section Record path of
wci_stim). The cases coarse4, coarse32, coarse_hop, coarse_drop and fine must have no violation and timed
handoffs in at least five frames. The scheduler and checker of the top-level model
(``dv/model/wci_units.py``) take the same step, 0 by default, and move the epoch by 125 ticks for each of
its samples on top of the new window. No top-level test gives a step other than 0, because a single
processor does not steer.

The wci_link testbench (``dv/unit/link/tb_link.sv``) puts one answer bit on ``bt_bit_i`` in every
eighth cycle and logs the cycle of the bit that completes each back-telemetry frame. The sync search of
``link_model.py`` finds that bit as the 72nd after the sync word, and the answer is judged in the cycle
after it (Washoe-CI interface specification, section Telemetry requests). The results of every answer
are checked against that judge cycle j:

.. list-table::
   :header-rows: 1

   * - Output
     - Expected
   * - ``status_o.fault`` and ``status_o.compliance``, sampled in every cycle
     - The model's values from cycle j + 1 of an accepted answer that changes them. No other change,
       except after a clear or a reset, whose cycle is not checked
   * - ``status_o.fault_event`` and ``status_o.compliance_event``
     - High in cycle j + 1 of an accepted answer for which the model raises them, and low in every
       other cycle
   * - ``electrode_fault_o``
     - Equal to ``status_o.fault`` in every cycle
   * - Impedance word of the requested electrode, read once before and once after every answer
     - The model's word before the answer if the read is acked in cycle j or earlier, and its word
       after the answer if the read is requested in cycle j + 1 or later

A rejected answer and an answer that completes outside the wait must therefore change none of these and
raise no event. The specification gives the ack cycle of a table read but not the cycle whose word the
read returns, so the reads place the change of the word only to within one cycle of the edge that ends
cycle j. A table read also opens the unit clock. The answers therefore take turns among three placements
of their reads: both at least six cycles away from cycle j, which leaves the edges at the end of cycles j
and j + 1 to ``busy_o``, the first acked in cycle j, or the second requested in cycle j + 1. The
telemetry scenario fails unless each placement has an accepted answer with a fault event, a compliance
event falls in a placement that leaves the edge at the end of cycle j to ``busy_o`` and one in a
placement that leaves the edge at the end of cycle j + 1 to it, and every kind of rejected answer
occurs. The kinds are a wrong CRC, a wrong id, a wrong electrode, and one bit too many, which the
receiver takes as a frame with a wrong CRC. An answer one bit short is not sent, because the receiver
would complete it with the first bit of the next answer.

The wci_bil testbench (``dv/unit/bil/tb_bil.sv``) runs the timebase of wci_ctl around the unit, with the
fine and coarse corrections that the unit requests, so the loop is closed. The scenarios of ``bil_test.py``
place commits, stimulation status, received bits and resets at absolute cycles or after the unit's slots
and boundaries, and hold no expected value. The testbench fails when ``bin_tx_o`` or ``bin_active_o``
changes after a cycle without a link tick, when ``bin_tx_o`` is high between messages, when a steer request
or a status event is high for two cycles, and when ``busy_o`` is high with the role off outside a commit.

The wci_aco testbench (``dv/unit/aco/tb_aco.sv``) hands a sample over at c = 51 of every sample period,
as wci_fe does, raises ``tick_i.pdm`` at c mod 50 = 25, commits at c = 512 and opens the unit clock with
``busy_o`` and the table request, as wci_ctl does. x_m is read from ``u_output.modulator_input``, the
signal the interface specification names for it. Besides the model check, ``aco_test.py`` fails a scenario
when ``busy_o`` is high in a cycle in which the unit is OFF, except at a handover with ENABLE set, when
``rcv_en_o`` does not rise exactly at the take of new sample D + 1 after an enable, or when the scenario
misses its corners, which are worked out again from the model's states (the ties and limits of each
section, the gain indices, the state changes). The testbench fails when a pin changes after a cycle
without a PDM tick, when the pins are not low 1 ns after the reset falls, when an ack is not in the
second cycle of a request and when ``overload_event`` is ever high.

Two corners of the definition cannot be reached. The envelope never exceeds 32,767 x 256, so u is at most
959 and i at most 29, entry 30 of the gain table is used only as G[j] at i = 29 and entry 31 never. No
input reaches a modulator bound, because the CIC output is smooth and clipped to 24,576. A search over
full-scale sample sequences came to 0.65 of the M1 bound, and the scenarios reach 0.62 of the M1 bound
and 0.44 of the M2 bound, so the overload rule is checked only by the assertion that
``overload_event`` stays low and by the modulator rule run on the observed x_m.

Note that this deviates from keeping one transaction-level reference model and giving a testbench only
to the hardest units. Each unit model is written from the unit's section of the interface
specification and is kept apart from the reference model of the top-level tests. The unit tests are
kept for every unit because the mutants of a unit are run against its unit test, and a unit simulation
is far shorter than a top-level one (0.41 s of CPU time for test-arb-large against 115 s for e2e-hop4,
see Code coverage, section Cost). A unit's mutant rows could also be drawn as soon as its own tests
passed, before the unit ran at the top level.

Suite schedule
==============

``make test`` first builds both top-level binaries at the same time, together with the program of every
top-level test. When one of them cannot be built, no top-level simulation runs, every top-level test fails
with the log of that step (``results/top-runs.log`` in the build folder) and every gates-open test fails
because the top-level simulations did not run, while the unit tests still run. Otherwise a single make
with one job per core starts every top-level simulation and every unit test in the order of
``SUITE_ORDER`` in ``dv/tb/test.mk``, and checks each top-level test as soon as its own simulations have
ended. A check takes about 2 s of CPU time, so the suite ends shortly after its last simulation. Every
test writes its status and log to ``results``, and the summary lists each test with PASS or FAIL, marking
those in ``dv/known_failures.txt`` as known issues. In the clean-clone ``.ci/run`` at cd312f9, on the
8-core machine with one or two solver processes of other work beside it, ``make test`` took about 35
minutes of the 2,832 s of the whole run, and ``make mutants`` 451 s.

``SUITE_ORDER`` lists the runs longest first, so that no long run starts late, from the CPU times below.
A run missing from the list, such as a test just added to ``TOP_LIST``, starts ahead of it. Each time is
the user and system time of ``make TOP_BATCH=0 JOBS=2 <folder>/<run>/sim.status`` for a top-level run,
or of ``make JOBS=2 test-<unit>`` for a unit test with both of its builds, measured with ``/usr/bin/time``
on the 8-core machine while two layout runs took about seven of its threads. The runs were measured two
at a time, except e2e-hop4 and dr8-sleep, which ran beside three other simulations. The small build
simulates at about half the speed of the large one. The two-processor tests are given by their make
targets, with the time of ``make JOBS=2 test-bil-<name>``, generator and both checks included.

.. list-table::
   :header-rows: 1

   * - CPU time
     - Runs in the order of ``SUITE_ORDER``, with their CPU time in s
   * - Over 300 s
     - test-bil-activity-25ppm (564), test-bil-latency-25ppm (541), test-bil-holdover-long-hop32-15ppm
       (403), test-bil-reset-leader-near (358)
   * - 150 to 300 s
     - test-bil-lock-hop32-10ppm (298), test-bil-hold-offset-20ppm (291), test-bil-reset-follower-near
       (273), test-bil-holdover-100ppm (258), test-bil-holdover-at-lock (243), test-bil-bit-errors (222),
       dr8-sleep-gates-open (208), test-bil-hop-one-side (208), e2e-small-gates-open (205),
       test-bil-sleep-one-side (201), aco-sleep (195), test-bil-hop-both-coarse-10ppm (192),
       test-bil-lock-hop4 (179), rand-small-2 (176), test-bil-overlap-lock-100ppm (173), e2e-small (170),
       rand-small-4 (166), rand-small-5 (165), test-bil (164), test-bil-holdover (162), small-hop32 (151)
   * - 100 to 150 s
     - rand-small-1 (149), rand-small-3 (149), reset-small (144), test-bil-hop-both (143), dr8-sleep (140),
       test-aco (131), e2e-all-channel-gates-open (116), test-ctl (108), activity (103), dr7-width-commit
       (102), stim-drop-reuse (102), test-bil-hold-offset0 (100)
   * - 70 to 100 s
     - test-bil-role-conflict (99), rand-large-1 (92), aco-tone-gates-open (92), dr4-hop-change (90),
       dr3-stim-disable (86), rand-large-3 (84), rand-large-6 (83), e2e-hop4-gates-open (79), e2e-hop16
       (79), rand-large-2 (78), latency-all-channel (78), aco-response (78), e2e-all-channel (77), latency
       (77), rand-large-5 (75), accuracy (75), test-stim (74), telemetry-gates-open (74), zc (73), reset
       (72), dr5-reset-hop4 (72), dr1-long-phase-hop32 (71)
   * - 40 to 70 s
     - aco-activity (70), e2e-hop32 (70), e2e-hop4 (67), dr1-in-phase-hop4 (66), rand-large-4 (66),
       aco-reset (65), aco-enable (63), dr2-drop (61), corner-swap-mid-traversal (58), aco-tone (57),
       dr6-reversed-map (56), test-tree (55), corner-threshold-equal (50), test-map (48), telemetry (48),
       test-bil-overlap-lock (48), test-fe (43), aco-delay (42), aco-tables (42)
   * - 20 to 40 s
     - corner-dwell-flip (40), test-env (35), test-feat (34), test-link (34), stim-kept-interval-small
       (33), stim-backlog (33), aco-small (32), stim-worst-frame-small (32), test-pdm (32), test-sel (29),
       test-arb (29), test-fft (28), stim-clear-order (25), stim-drop-late (22)
   * - Below 20 s
     - test-bil-model (19), test-bil-sweep (19), reset-holdoff (17), stim-clear-ramp (17),
       irq-fft-overflow (16), stim-worst-frame (15), stim-kept-interval (15), stim-hop-change (14),
       irq-image-error (7)

stim-clear-order, stim-drop-late and stim-drop-reuse were measured later as the user and system time of
``make TOP_BATCH=0 JOBS=1 test-top-<name>``, generator and check included, two at a time at a load average
of about 9. stim-drop-reuse stays in ``make test`` because it takes less than two minutes.

The times of test-ctl, test-sel and test-stim above were measured before their cases of bilateral
synchronization were added and have not been measured since. The acoustic output runs were measured
later in the same way, two at a time, at a load average of about 7 to 8, and the other runs have not
been measured again with wci_aco in the large build. aco-tone-gates-open was measured last, beside
aco-tone, which took 56 s in that pair, at a load average of about 5. reset-holdoff was measured alone,
beside one Verilator build and three layout runs, at a load average of about 11.

With ``make JOBS=2 test-aco``, test-aco took 131 s of CPU time and 122 s of wall time, of which the build
took about 10 s and the fade_shift scenario, with its fade of 4,096 samples, about 30 s. test-bil and
test-bil-sweep were measured with ``make JOBS=2`` beside three two-processor simulations at a load average
of about 7, and test-bil-model is given with its earlier time from the table below.

The two-processor tests are listed in ``SUITE_ORDER`` like the other runs. Apart from the nine shortened
runs (see Run lengths), their CPU times above were measured at most three at a time, at a load average that
rose from 1 to 16 as layout runs started, each on the binary with coverage after it had been built. Listed
by CPU time, the longest of them start first, and the short ones start among the top-level runs of their
length instead of taking every core at the start ahead of longer runs, so that only short runs are left for
the end of the suite. Their binaries (``bil-top-large`` and ``bil-top-small`` in the build folder) are built
by the suite make itself when the first test of each build starts, not with the top-level binaries, so a
failed build fails only the tests of the two-processor bench.

The eight cases of ``make bil-full`` that ``make test`` runs in shorter scenes were measured in the same
way on the binary without coverage. Each shorter scene is given with the case it replaces in
``make test``. The times of ``test-bil-model`` and the large binary were measured earlier, at a load
average of 9 to 12, those of ``test-bil`` and ``test-bil-sweep`` as described above, and the small binary
was not measured.

.. list-table::
   :header-rows: 1

   * - Case in ``make bil-full``
     - Simulated (ms)
     - CPU time (s)
     - Shorter scene in ``make test``
     - Simulated (ms)
     - CPU time (s)
   * - activity
     - 156
     - 810
     - activity-25ppm
     - 76
     - 564
   * - latency
     - 138
     - 724
     - latency-25ppm
     - 73
     - 541
   * - hop-both-coarse
     - 100
     - 510
     - hop-both-coarse-10ppm
     - 28
     - 192
   * - holdover-long-hop32
     - 100
     - 471
     - holdover-long-hop32-15ppm
     - 54
     - 403
   * - hold-offset
     - 76
     - 468
     - hold-offset-20ppm
     - 22
     - 291
   * - lock-hop32
     - 80
     - 395
     - lock-hop32-10ppm
     - 44
     - 298
   * - reset-leader
     - 70
     - 383
     - reset-leader-near
     - 44
     - 358
   * - reset-follower
     - 65
     - 339
     - reset-follower-near
     - 36
     - 273

.. list-table::
   :header-rows: 1

   * - Run
     - Measured with
     - CPU time (s)
     - Wall time (s)
   * - test-bil-model
     - ``make test-bil-model``
     - 19
     - 23
   * - test-bil, both builds compiled, 17 scenarios each
     - ``make JOBS=2 test-bil``
     - 138
     - 143
   * - test-bil-sweep, four cases of the sweep
     - ``make JOBS=2 test-bil-sweep``
     - 19
     - 12
   * - Large binary of the two-processor bench
     - ``make JOBS=2 <folder>/bil-top-large/Vwci_tb_bil``
     - 133
     - 87

The 20 two-processor tests of ``make test`` took 5,629 s of CPU time together, 2,920 s of it in the eight
shorter scenes. With the nine runs shortened as described under Run lengths, the times of the table above
add up to 4,956 s for the 20 tests. The whole suite with them has not been timed.

Run lengths
-----------

Three kinds of run were shortened, because the checker showed that they reach their case long before they
end. The program of every other test is unchanged.

stim-backlog reached its case, a step that places a pulse after 13 or more catch-up periods, in every
one of its 35 frames. Its audio was therefore cut from 72 ms to 30 ms. The run now takes 14 frames at
hop 32, every one of them with the case, and fails when fewer than 10 have it. The largest catch-up (14
periods) and the most pulses skipped ahead of a first record (285) are those of the longer run.

A random run used to wait until 83 ms of program time after its last event. Every event but a telemetry
request waits for its own effect (two boundaries after a commit or a swap, a boundary and a slot before
the clear of a violation, a boundary after the setup that follows a reset), and a request leaves at the
next slot, at most 2 ms later. The check counts the effect of every event against the schedule, so the run
now ends 3 ms after its last event, which is the shortest wait the generator already used when the events
ran late. The draws, the audio and the program up to that wait are unchanged. The commits, swaps,
violations, gain changes timed to the set, telemetry meetings, cut frames and cut answers that the check of
each run reports are the same as before. Only the records and the round-robin telemetry traffic after the
last event are fewer.

The shortened runs were measured before and after with the same make targets as the table above, and
every one of them passes its test with ``TOP_BATCH=0``. A shortened run misses up to 9 of the coverage
points it reached before, mostly entries of the gain table and branches of wci_arb and the scheduler
taken in its last frames. Every one of them is still reached by another test, so the points reached by
the data files of all tests together are the same before and after.

.. list-table::
   :header-rows: 1

   * - Run
     - Cycles before
     - Cycles after
     - CPU time before (s)
     - CPU time after (s)
   * - stim-backlog
     - 4,745,380
     - 2,057,380
     - 72
     - 33
   * - rand-large-1
     - 6,449,629
     - 5,980,626
     - 96
     - 92
   * - rand-large-2
     - 5,484,119
     - 5,183,455
     - 85
     - 78
   * - rand-large-3
     - 6,310,444
     - 5,538,471
     - 103
     - 84
   * - rand-large-4
     - 5,435,954
     - 4,452,625
     - 92
     - 66
   * - rand-large-5
     - 5,921,377
     - 4,802,929
     - 90
     - 75
   * - rand-large-6
     - 5,732,950
     - 5,340,950
     - 85
     - 83
   * - rand-small-1
     - 5,433,277
     - 4,736,545
     - 174
     - 149
   * - rand-small-2
     - 5,924,454
     - 5,547,027
     - 206
     - 176
   * - rand-small-3
     - 5,576,878
     - 4,604,805
     - 175
     - 149
   * - rand-small-4
     - 5,575,174
     - 4,841,536
     - 176
     - 166
   * - rand-small-5
     - 5,527,890
     - 4,621,463
     - 169
     - 165
   * - Total
     - 68,117,526
     - 57,707,812
     - 1523
     - 1316

Nine two-processor tests were cut by 4 to 13 ms at their end, after the last event that a check needs. That
event is the follower's lock and its largest locked slot error, the end of a loss and the first message
delivered after it, both sides at the new hop, or the follower asleep while locked. Every run whose lock
bound lies below 300 ms still ends at least 2 ms after that bound. Only the end of the program was moved.
The scene is drawn at its former length and cut at the new end, because the noise level is scaled to the
peak of the whole scene, so the stimulus, the programs and ``test.json`` are the same as before up to the
new end. Each run passed with ``make JOBS=2 test-bil-<name>``, three at a time at a load average of about 7,
with the same lock time, largest locked slot error and case as before and fewer locked follower slots
compared. The coverage of the shorter runs was not compared with that of the longer ones.

.. list-table::
   :header-rows: 1

   * - Test
     - Length before (ms)
     - Length after (ms)
     - Locked slots before
     - Locked slots after
     - CPU time before (s)
     - CPU time after (s)
   * - holdover-100ppm
     - 45
     - 36
     - 47
     - 29
     - 362
     - 258
   * - holdover-at-lock
     - 45
     - 32
     - 43
     - 17
     - 350
     - 243
   * - sleep-one-side
     - 36
     - 28
     - 38
     - 22
     - 279
     - 201
   * - overlap-lock-100ppm
     - 35
     - 26
     - 35
     - 17
     - 272
     - 173
   * - lock-hop4
     - 32
     - 26
     - 56
     - 32
     - 240
     - 179
   * - holdover
     - 28
     - 24
     - 40
     - 32
     - 217
     - 162
   * - hop-both
     - 26
     - 20
     - 28
     - 22
     - 208
     - 143
   * - hold-offset0
     - 22
     - 14
     - 30
     - 14
     - 160
     - 100
   * - overlap-lock
     - 20
     - 12
     - 23
     - 7
     - 92
     - 48

The programs of the bilateral tests in ``make test`` end 12 to 76 ms after the start, and the watchdog
limits of ``dv/tb/bil.mk`` lie 10 to 27 ms beyond them. In an earlier series the two processors of the
bench simulated about 26,000 cycles per second together, 1.54 million cycles on each side of lock-hop4 in
120 s of CPU time and 1.66 million on each side of hop-one-side in 126 s (the Verilator reports of those
runs). In the runs of section Suite schedule, on the current RTL and at a load average of about 11, lock-hop4
simulated 2.05 million cycles on each side in 240 s, about 17,000 cycles per second together. Shortened to
26 ms, at a load average of about 7, it simulated 1.66 million cycles on each side in 174 s of simulation
CPU time, about 19,000 cycles per second together. The runs of
``make bil-full`` simulate 65 to 300 ms each on a binary without coverage, outside ``make test``.

Limits
======

The tests are short because the design simulates at about 40,000 cycles per second on one core. The
activity in the suite is measured over 80 ms instead of 0.5 s, and sleep in the hop change and phase
width tests follows 160 quiet samples instead of one second of silence. A back-telemetry answer is taken to
complete 29 cycles before its sender returns (the last strobe edge plus the synchronizer), so the
telemetry test fails as undecided when an answer lands within 64 cycles of its time-out or a request
starts within 16 cycles of a slot.

Two nets of wci_top are driven from the testbench instead of the ports. The synchronized reset is held
high until ``rst_ni`` first falls, because with random initial state the synchronizer can start low and
get no edge in Verilator, which a real power-on reset does not do. The dr2-drop, stim-drop-late and
stim-drop-reuse tests stop the wci_fft clock through the unit clock of wci_top, because no port sequence
delays a frame past its slot. The clock still runs in every cycle with a new sample, which the history must
take, so a hold longer than a sample period delays the frame by exactly the held cycles. The swap writes of
corner-swap-mid-traversal are timed from an offset after ``link_active_o`` that was measured on the current
pipeline. A change of the pipeline timing makes that test fail as outside every traversal, and it cannot
pass unchecked.

Of the three events at which wci_stim forgets a dropped id (Washoe-CI interface specification, section
Frame input), the discard is reached by dr2-drop and a frame with another id by stim-drop-late and
stim-drop-reuse. The next take never finds a dropped id to forget. A take at a slot needs a ready frame
with the id of that slot, and that frame began in wci_stim after the boundary of the slot, later than any
drop before it, so its beginning has already forgotten the dropped id. The discard and the frame with
another id cannot be told apart from the ports either, because a design that missed one of them would
still forget the id at the next frame it begins or takes, long before the id comes back. The tests show
that the id is forgotten by the time stim-drop-reuse takes the frame that has it again. stim-drop-late and
stim-drop-reuse place the next boundary in the 15 cycles between the last channel record and the first map
record of the delayed frame, 7 cycles from the first and 8 from the second. A change of the pipeline
timing by more than that makes both fail as not reached, never pass unchecked.
