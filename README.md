# Washoe-CI

Washoe-CI is the sound-processing and stimulation-selection block of a behind-the-ear cochlear-implant
processor, in hand-written SystemVerilog for IHP SG13G2 at 64 MHz. Two PDM microphones and a TDM
accessory stream go in. Forward-link frames of biphasic pulse records for 22 electrodes come out over a
2 Mb/s link, with keepalive frames while the analysis path sleeps in silence.

```
 pdm_*   tdm_*                                                     link_*      bt_*
   |       |                                                         ^           |
 +-v-------v-+   +--------+   +---------+   +---------+   +----------+-+   +-----v---+
 | wci_pdm   |-->| wci_fe |-->| wci_fft |-->| wci_env |   | wci_link   |<--| wci_ctl |
 | CIC, DA   |   | beam,  |   | window, |   | power,  |   | framer,    |   | APB,    |
 | halfband, |   | AGC,   |   | 7-stage |   | bands,  |   | telemetry  |   | ticks,  |
 | TDM, mix  |   | wake   |   | engine  |   | log, NR |   +-----^------+   | gates,  |
 +-----------+   +-+-+----+   +---------+   +-+-----+-+         | records  | sleep,  |
 +-----------+     | | samples                |     |      +----+------+   | irq     |
 | wci_aco   |<----+ v                        |     v      | wci_stim  |   +---------+
 | crossover,|  +----+-----+  channel records |  +--+-----+| timers,   |
 | delay,    |  | wci_sel  |<-----------------+  |wci_feat|| checker   |
 | gain, CIC,|  | n-of-m,  |                     +--+-----++-----^-----+
 | sigma-    |  | ZC, mask |                        | bit planes | electrode, code
 | delta     |  +----+-----+                     +--v------+ +---+-------+
 +-----+-----+       | selected channels         |wci_tree | | wci_map   |
       v             +-------------------------->| wci_arb | | LGF, T/C, |
     rcv_*                            strategy   +----+----+ | crossfade |
                                                      +----->+-----------+
```

## Features

- Two PDM decimators (fifth-order CIC by 20, two half-band stages evaluated by distributed arithmetic),
  a TDM accessory receiver (block is master) and a mixer with gain trims.
- Adaptive first-order differential beamformer with NLMS null steering, pre-emphasis by distributed
  arithmetic, dual-time-constant AGC and an unsmoothed wake detector.
- Hann-windowed 128-point FFT on one stage engine with a single complex product per butterfly, iterated
  through two single-port SRAM buffers, with per-stage scaling, hop 4 to 32 samples.
- Band power, weighted bin-to-channel sums, log levels (0.047 dB per LSB), noise-floor tracking and
  SNR gains for 22 channels and a broadband band.
- 32 signed 12-bit features streamed MSB plane first to eight parallel bit-serial tree engines with
  256-node images in SRAM, parity, depth bound and a double-buffered image set.
- Strategy arbiter with 16 token buckets, confirm, hysteresis, minimum dwell, crossfade, fallback and
  host override.
- n-of-m (4 to 12) or all-channel selection, zero-crossing timing on four apical channels, and a
  channel mask from electrode faults through the electrode map.
- Loudness-growth mapping with T and C levels, volume, sensitivity and crossfade blending, pipelined on
  one multiplier that takes a product in every cycle across records.
- Interleaved pulse scheduling within the pulse budget and charge limits. Missed pulses are caught up
  for every channel at once, the records of a frame are computed ahead of the link into a record FIFO,
  and an independent checker at the handoff ramps stimulation down to a lockout on a violation.
- Forward framer with CRC-16-CCITT on a fixed slot grid, counted drops, keepalives, and a back-telemetry
  receiver with bounded re-requests and electrode-fault feedback.
- Bilateral synchronization (wci_bil): a follower processor locks its slot grid to a leader's plus an
  interaural offset through 42-bit messages over a binaural radio port. Fine corrections of one cycle
  per sample and coarse steps of whole samples keep every tick of every sample, a proportional-integral
  loop with shift gains freezes its integral while saturated, lock waits for an error that is both
  small and settled, a holdover runs on the integral alone, and lock, holdover, loss, role conflict and
  hop mismatch have status bits and interrupts. With the role off the unit gets no clock edge.
- Hybrid acoustic output (wci_aco, large build): the front microphone plus the accessory term through a
  fourth-order crossover low-pass of two direct-form-I biquads with residue feedback, an alignment delay
  of 0 to 255 samples in a 256 x 16 SRAM, a log-domain level detector with a 32-entry interpolated gain
  table for expansion, compression and limiting, an output ceiling with a clip count, fades of 2^n samples
  around every enable and setting change, a third-order CIC interpolator by 80 and a second-order one-bit
  sigma-delta modulator with bounded integrators on `rcv_data_o`, with `rcv_en_o` for the receiver driver.
  It runs while the analysis path sleeps and gets no clock edge while it is off.
- APB4 registers with shadow copies and a commit at the frame boundary, double-buffered tables, one
  clock gate per unit, sleep on silence and one interrupt.
- Two builds from one RTL: large (`rtl/wci_large.f`) and small (`rtl/wci_small.f`, one microphone,
  16 channels, 4 trees of 64 nodes in flops, 4 strategies, 16,000 pulses per second).

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one folder per unit, file lists `wci_large.f` and `wci_small.f` |
| `dv/` | Python reference model, top-level testbench, unit testbenches, mutants, formal proofs |
| `doc/` | Interface specification, architecture, design review, verification and implementation notes |
| `sw/` | C register header `wci_regs.h` |
| `syn/` | Constraints, flow configuration, elaboration, the frontend check of wci_env, lint waivers and the layout report |

## Build and test

The test command is `make lint elab test coverage formal mutants` (what `.ci/run` calls). It needs
Verilator 5 with `verilator_coverage` and gcc, slang, Yosys with `read_slang`, SymbiYosys with the
bitwuzla and yices solvers, eqy, Verible and Python 3 with NumPy and SciPy. `make formal` also
reads the standard-cell Liberty file of the IHP SG13G2 PDK (`PDK_ROOT`, by default `/opt/pdk`).

The release targets run outside CI: `make synth` (the whole block), `make pnr` (the layout of every
unit of both builds, each checked by `make pnr-report`), `make gl-test` and `make gl-reset` (the synthesized netlist), and
`make activity-full` and `make activity-full-aco` (the 0.5 s activity workload, the second with the acoustic output on), `make bil-full` (the three 300 ms lock runs of
bilateral synchronization and the eight two-processor cases that wait for a lock at 30 to 100 ppm or after a wide step) and `make bil-sweep` (the whole sweep of the loop settings in the model). They need the OpenROAD flow scripts (`FLOW_HOME`,
by default `/opt/orfs/flow`) and the IHP SG13G2 PDK with its SRAM library (`PDK_ROOT`, by default
`/opt/pdk`). `make gl-reset` also needs Icarus Verilog.

The block has about 184,000 cells in the large build and 168,000 in the small build, past the 40,000
cells up to which a block is laid out whole, so it is laid out unit by unit from one `syn/config.mk` and
`syn/constraint.sdc`. The paths between units are timed by `make synth` of the whole block.

## Status

Release 1.0 with bilateral synchronization and the hybrid acoustic output, the first two features after
it. Every feature above is in the RTL, the small build with the sizes and options of its list item, every
test passes. All 25 unit layouts pass with the synchronized reset of each unit timed. The latency and activity targets are measured on a single processor
and on a locked follower. The specification bounds the record timing of wci_stim over its legal
settings, and the top-level tests measure the worst cases against those bounds.

The known issues below are limits of the tests, of the measurements and of the sign-off runs.
None of them is a missing feature or a hang, and no test has shown a loss or corruption of data.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Self-checking unit and top-level tests, both builds, from random initial state with assertions on | every test passes | 104 of 104 passed in the last `.ci/run` on a clean clone, at 7659912 (14 unit tests, 61 top-level tests, 6 gates-open comparisons, 20 two-processor tests, the self-tests of the bil and aco models and the short sweep of the loop settings) | `test` |
| Lint: Verilator `-Wall` and slang on both builds, every waiver in `syn/lint_waivers.vlt` with its reason, every RTL file unchanged by `verible-verilog-format` | no Verilator warning, no slang error | passed in the last recorded `.ci/run` on a clean clone | `lint` |
| Elaboration of both builds in Yosys | no latch, combinational loop, undriven or multiply driven net | passed in the last recorded `.ci/run` on a clean clone | `elab` |
| Latency, from the cycle in which wci_fe hands over the last sample before the frame boundary to the first bit of the frame's first record on `link_data_o`, worst frame (large, hop 16, 8 chain trees of depth 10, every compare 12 bits) | at most 4,096 cycles | 3,825 cycles with 12 of 22 channels selected, and 3,825 cycles with all 22 selected, in frames with and without a strategy crossfade. The first record bit has a fixed place in its slot, so this holds for every frame that is not dropped. The frame is ready 1,234 cycles after its boundary with 12 records, and at most 1,306 cycles with 22 records during a crossfade, against the slot at 2,400. On a locked follower, with fine corrections in the window, 3,825 cycles at +50 ppm and 3,826 cycles at -25 ppm | `test-top-latency`, `test-top-latency-all-channel`, `test-bil-latency-25ppm`, `bil-full` (`test-bil-latency`) |
| Channel level error, level before gain against a double-precision model, bands within 60 dB of full scale (large build) | at most 0.2 dB | 0.082 dB | `test-top-accuracy` |
| Enabled flop-cycles, speech-shaped workload, 8 of 22 channels at 900 pulses per second programmed per channel (period 35,556). 941 per second per selected channel reached the link over 0.5 s, more than programmed because a channel that enters the n-of-m selection is restarted at its stagger near the window start (Washoe-CI interface specification, section Windows and timers), edges counted at every clock gate instance (unit, row and table gates) and weighted by the flops that Yosys places behind it after `proc` and `flatten` | at most 8 % over 0.5 s | 1.51 % of 28,271 flops over 0.5 s, with the acoustic output off | `activity-full` |
| Enabled flop-cycles, same workload and basis over 80 ms | | 1.51 % of 28,271 flops, wci_bil and wci_aco without a clock edge in the window. 16,090 of the flops sit behind row and table gates, and every row and table gate meets its own edge count for a window without writes (none, or the count that follows from the samples) | `test-top-activity` |
| Edges of a table row written inside the window | equal to the writes, none at the other rows | 2 edges for 2 writes to one electrode map row, none at the other 21 | `test-top-activity-row-write` |
| Enabled flop-cycles on a locked follower, same workload and basis over 80 ms, with fine corrections in the window | at most 8 % | 1.53 % at +50 ppm, with 256 of the 1,279 sample periods of the window corrected by a cycle and the follower locked 32.6 ms before the window. 1.53 % over 40 ms at -25 ppm in `make test`, with 64 of 639 sample periods corrected | `bil-full` (`test-bil-activity`), `test-bil-activity-25ppm` |
| Clock edges at wci_fft, wci_feat and wci_tree after 100 ms below the wake threshold | none | none, and none with the acoustic output on, which keeps running through the sleep | `test-top-dr8-sleep`, `test-top-aco-sleep` |
| Enabled flop-cycles with the acoustic output on, same workload and basis (8 of 22 channels at 900 pulses per second, speech), probed gates | at most 8 % over 0.5 s | 1.58 % of 28,271 flops over 0.5 s, with wci_aco clocked in 26.2 of every 1,000 cycles and its output equal to the model at all 652,907 ticks, and 1.58 % over 40 ms in `make test` | `activity-full-aco`, `test-top-aco-activity` |
| Acoustic tone levels at the modulator input x_m, 125 Hz to the crossover, within 60 dB of full scale, against a double-precision model with the same quantized coefficients and gains | within 0.1 dB | RTL: 0.007 dB over 9 tones at -5.3 to -58.7 dB through the front microphone, beamformer adaptive, 1 kHz crossover. Model: 0.019 dB over 90 tones down to -60 dB with Linkwitz-Riley crossovers at 250 Hz, 500 Hz and 1 kHz and Butterworth at 500 Hz and 1 kHz. The RTL equals the bit-exact model at every PDM tick in every acoustic test | `test-top-aco-response`, `test-aco-model` |
| Signal to noise and distortion of the receiver bit stream decimated to 16 kHz, 100 Hz to 2 kHz, 500 Hz tone at -6 dB of the modulator's stable input range | at least 80 dB | 102.2 dB on the RTL (x_m amplitude 12,229), 99.3 dB on the model (12,288) | `test-top-aco-tone`, `test-aco-model` |
| Delay from the wci_fe handover to the first modulator bit it affects | exactly D sample periods plus the stated 274 cycles | 274, 4,274 and 1,020,274 cycles for D = 0, 1 and 255, with D changed in mid-stream | `test-top-aco-delay` |
| Acoustic output samples after an enable, a disable and a setting change, in the decimated receiver output | no step above the fade's own step, nothing from unwritten RAM or power-up values | met after enables with D = 200 and 255 from random initial state, a re-enable after old audio, a reset in mid-output, a table swap and a coefficient commit under a tone. `rcv_en_o` rose exactly one sample period before the first audible sample | `test-top-aco-enable`, `test-top-aco-reset`, `test-top-aco-tone`, `test-aco` |
| Record timing of wci_stim, from the take to the first record and to the terminator, and from a kept record's presence bit to the next kept record | within the bounds of the interface specification (large 145, 464 and 329 cycles, small 85, 245 and 170), which lie inside the 990 and 1,279 cycles that wci_link allows | large: first record 138 and terminator 394 cycles after the take in the worst frame, first record 65 cycles after the take after a hop change from 4 to 32 with every channel carried, and 256 cycles from a presence bit to the terminator in a frame whose later records are all skipped. Small: first record 81 and terminator 209 cycles after the take in the worst frame, and 131 cycles from a presence bit to the terminator in the first frame after a change of interphase gap and period, whose later records are all skipped | `test-top-stim-worst-frame`, `test-top-stim-worst-frame-small`, `test-top-stim-hop-change`, `test-top-stim-kept-interval`, `test-top-stim-kept-interval-small` |
| Worst setup slack at the slow corner, before placement | 0 ns or more at 64 MHz | +3.58 ns large, +3.85 ns small | `synth` |
| Cells, flops and area, large build | | 184,112 cells, 28,590 flops (1,916 in wci_aco), 667 clock gates, 3.95 mm2 with the 11 SRAM macros | `synth` |
| Cells and flops, small build | | 167,783 cells, 34,079 flops (tree images in flops), 1,062 clock gates, 2 SRAM macros | `synth SYN_BUILD=small` |
| Layout, every net routed, no router DRC violation, every endpoint constrained, no negative setup, hold, recovery or removal slack at either corner | every unit of both builds | All 25 unit layouts, the 14 units of the large build and the 11 of the small build, were made with the synchronized reset timed in each unit, and pass, with the least setup slack +0.495 ns (large wci_tree, slow corner), hold +0.138 ns (large wci_bil, fast corner), recovery +4.281 ns (small wci_env, slow corner) and removal +0.194 ns (large wci_arb, fast corner). The small build takes wci_fft and wci_bil from the large build, whose netlists `synth SYN_TOP=wci_fft` and `synth SYN_TOP=wci_bil` write byte for byte in both builds (Washoe-CI implementation, section Layout) | `pnr-large-<unit>`, `pnr-small-<unit>` (`pnr-unit`, `pnr-report`) |
| Synthesized netlist, top-level test with its port trace equal to the RTL run | passes | on the netlists of the current RTL: e2e-hop16 (large, traces equal over 4,745,354 cycles), aco-tone (large, with the receiver pins, 2,697,636 cycles) and e2e-small (small, 4,737,808 cycles). telemetry was last run on the netlists before the acoustic output | `gl-test`, `gl-test GL_TEST=aco-tone`, `gl-test GL_BUILD=small` |
| Synthesized netlist from X in Icarus, every control output known after reset | known | known in both builds on the netlists of the current RTL, the receiver pins low in and after reset, in runs of 16,017 cycles | `gl-reset`, `gl-reset GL_BUILD=small` |
| Line and branch coverage of `rtl/`, all tests merged | at least 90 % | 99.5 % of lines, 98.7 % of branches, 28 of 28 cover points, and the overload cover point of wci_aco excluded with its reason (wci_aco 99.7 % of lines and 98.4 % of branches, wci_bil 99.7 % and 93.8 %), in the last `.ci/run` on a clean clone | `coverage` |
| Mutants | 58 rows, 29 of them control, at most two waived | 53 killed, 2 waived as proven equivalent (m05, m29), 3 survivors proven equivalent (m32, m33, m62) listed as known issues, in the `make mutants` of the last `.ci/run` on a clean clone (545 s with eight jobs on an otherwise idle machine, each test built without coverage instrumentation) | `mutants` |
| wci_env as the slang frontend reads it, against a copy whose two narrowings of signed products are zero-extending concatenations, both builds | equal | proved equal in both builds by `equiv-env` (15.8 s large, 21.5 s small, beside three layouts). A copy of the script that sign-extends both narrowings instead, run by hand on the small build, left 20 unproven bits, among them bit 39 of `power` and bits 50 to 55 of `lower_share` | `formal` (`equiv-env`) |
| Formal proofs on the small build (link frames and sequence, stim checker, arbiter dwell and tokens, timebase ticks under corrections, wci_bil requests, coarse step and role off) and on the large build (wci_aco_fade: fade gain, fill before fade-in, receiver enable, load and clear) | proved | 7 of 7 proved by k-induction | `formal` |
| Pulse budget (32,000 pulses per second large, 16,000 small), no overlap within the minimum gap, every pulse biphasic and charge-balanced, charge limit of every electrode, on the absolute tick timeline | never broken | no violation in `formal-wci_stim` and `formal-wci_stim_checker`, which prove the small build (biphasic: phase width at least 2 ticks and interphase gap at least 1), and in the implant checks of the top-level tests of both builds. A record carries one code and one phase width for both phases, so every pulse is charge-balanced by the link format | `formal`, `test` |
| No strategy switch before the minimum dwell expires, and none caused by a leaf whose token bucket is empty | never broken | no violation in `formal-wci_arb` or in its assertions, which are bound to wci_arb in every top-level test. corner-dwell-flip changes the request in every frame at the dwell boundary with the buckets empty | `formal`, `test` (`test-top-corner-dwell-flip`) |
| Early exit never changes a tree path: the bit-serial result equals a full-width compare | never broken | in every top-level test every vote equals the reference model's traversal, whose bit-serial compare is checked against the full-width compare. corner-threshold-equal has frames with every compare equal in all 12 bits on both signs | `test` (`test-top-corner-threshold-equal`) |
| Reset in mid-traffic, with an access in the first cycle after it ends | passes | reset, reset-small and dr5-reset-hop4 pass. Every reset falls while the implant holds pulses due after it, and the first write completes without error two cycles after the release | `test-top-reset`, `test-top-reset-small`, `test-top-dr5-reset-hop4` |
| First pulse after a reset, from the end of the last pulse before it | at least 232 ticks | 232 ticks and 5 cycles in reset-holdoff, which sends a frame of one record at offset 3,999 with the longest pulse at hop 32, releases the reset 5 cycles after that frame ends and pulses at the earliest epoch after the hold-off, 8,716 ticks after the release (Top-level verification, section Corner cases). The other reset tests leave 4,224 ticks (dr5-reset-hop4), 6,370 and 6,994 ticks (reset) and 5,882 and 7,109 ticks (reset-small). The same figures came from the last `.ci/run` on a clean clone, at 7659912 | `test-top-reset-holdoff`, `test-top-reset`, `test-top-reset-small`, `test-top-dr5-reset-hop4` |
| One stimulation frame or one counted drop per analysis frame, sequence number 0 after reset and otherwise the previous one plus 1 modulo 256 | never broken | no violation in `formal-wci_link` and the model and implant checks of the top-level tests | `formal`, `test` |
| Forward link bits on the 2 Mb/s grid (32 cycles a bit, or 31 or 33 for the one bit of a sample with a fine correction), `link_data_o` low while not active | never broken | no violation in the implant checks of the top-level tests and of both sides of the two-processor tests | `test` |
| Follower lock, worst initial phase, crystals 100 ppm apart against the correction, hop 4 and hop 32 | within 300 ms of the first valid message | 211 ms at hop 4 and 254 ms at hop 32 on the RTL, and 134 ms at hop 32 with one leader message lost in the middle of the slew (slew-loss-hop32). Over the 288 cases of the sweep at most 211.25 ms at hop 4, 216.5 ms at hop 8, 250 ms at hop 16 and 254 ms at hop 32 | `bil-full`, `bil-sweep` |
| Follower slots once locked, against the leader's slots plus the offset, through a holdover of up to the loss count of slots from any message after lock, the lock message included | within 32 cycles | at most 11.8 cycles over the 288 cases of the sweep (hops 4, 8, 16 and 32, 40 and 100 ppm of either sign, 18 initial phases, holdovers of 1 to 7 lost messages from the lock message and each of the 20 after it), and at most 8.7 cycles over the two-processor tests that lock (hop-both-coarse-10ppm). holdover-100ppm gives 1.6 cycles, holdover-at-lock 1.4, holdover-long-hop32 0.7 at 100 ppm and holdover-long-hop32-15ppm 5.5 at 15 ppm, where less of the drift is in the integral at the lock | `bil-sweep`, `test-bil-sweep`, `test` (`test-bil-*`) |
| Every sample has 80 PDM, 32 TDM bit and 125 link ticks under any correction, and the slot interval is hop x 125 + 125 k ticks | never broken | proved by `formal-wci_ctl_timebase`, and checked on both sides of every two-processor test | `formal`, `test` |
| Every follower correction and event against the bit-exact model of wci_bil | equal | equal in every wci_bil unit scenario and on both sides of every two-processor test | `test-bil`, `test` (`test-bil-*`) |
| Frames of both processors under corrections and coarse steps against the top-level reference model (records, decisions, sequence, hop and telemetry fields) | equal | equal on both sides of every two-processor test | `test` (`test-bil-*`) |
| CI time, `.ci/run` on a clean clone (`make lint elab test coverage formal mutants`) | aims at half an hour | missed: 2,832 s (47 minutes) at cd312f9, all steps passed, on the 8-core machine with one or two solver processes of other work beside it for most of the run, the best figure. `make test` took about 35 minutes of it, `make mutants` 10.5 minutes and lint, elab, coverage and formal together about 1.5 minutes. The last run, at 7659912, passed in 3,279 s (55 minutes) on an otherwise idle machine. Two attempts were made: the eight two-processor cases that wait for a lock at 30 to 100 ppm moved to `make bil-full` with shorter scenes of their own in `make test`, and then nine more two-processor tests were ended soon after their last checked event and the mutant tests were built without coverage instrumentation. The runs of `make test` add up to about 10,700 s of CPU time with the four tests added since (Top-level verification, section Suite schedule), and the longest of them take 9 to 10 minutes | `.ci/run` |

## Known issues

| Issue | Reason |
|---|---|
| The CI run takes 47 to 55 minutes, not half an hour | The runs of `make test` add up to about 10,700 s of CPU time and `make mutants` to about 10 minutes on the 8 cores. The slowest two-processor cases already run in `make bil-full`, and the shorter scenes in `make test` check the same rules |
| Mutants m32, m33 and m62 survive | All three are equivalent (proved by `dv/mutants/m32.eqy`, `dv/mutants/m33.eqy` and `dv/mutants/m62.eqy`, which `make mutants` runs), and the two waivers allowed are already taken by m05 and m29 |
| The overload rule of the acoustic modulator is never reached in simulation, and its cover point is excluded from the coverage target | The modulator input is limited to the stable range, where the unit and top-level tests reach at most 0.62 and 0.44 of the two integrator bounds and no legal input reaches them. The clear of both integrators is checked only by the assertion `overload_clears_a` and by the unit test's own modulator rule on the observed modulator input, and OVERLOAD and interrupt 11 only as staying zero |
| Gain table entry 31 of the acoustic output is never used, and entry 30 only as the upper entry of the interpolation | The envelope of a 16-bit word stays below 2^23, so the table index is at most 29 (Washoe-CI interface specification, section Gain, ceiling and fade) |
| The fade check of the acoustic tests allows 8 LSB of receiver noise in the decimated output | After a burst the idle modulator gives small tones of about 2 LSB (about -84 dB of full scale) near 3.2 and 6.6 kHz. The modulator input itself is compared bit for bit with the model at every tick |
| The acoustic delay is measured against a model run with the onset word set to zero, not from the pins alone | The first bit that flips on `rcv_data_o` comes up to 20 ticks after the first tick that the onset affects, so the pins alone cannot time it exactly |
| stim-backlog counts its case by catch-up periods, no longer by pulses skipped ahead of the first record | The catch-up of every channel at every step leaves nothing to skip ahead of a frame's first record, so the old count is 0 by construction. The test now requires a step that places a pulse after at least 13 catch-up periods (828 ticks of pulse and gap against a period of 63 ticks). Its checks of late and lost records are unchanged |
| stim-kept-interval-small reaches its case only in the first frame after its change of interphase gap and period | It must reach three quarters of the 170-cycle bound (128 cycles). The reference model gives 131 cycles for that frame, which holds 29 records whatever the number of frames at the first period before it, and at most 126 for the later frames of 28 records. The request and the commit are written about 64,000 cycles from either edge of their windows, and a shift of the frame timing past that makes the test fail, never pass unchecked |
| Of the three events at which wci_stim forgets a dropped id, the next take is never reached, and the other two cannot be told apart at the top level | A take needs a ready frame with the id of its slot, which began in wci_stim after the boundary of that slot and so after the last drop, and its beginning has already forgotten the dropped id. dr2-drop reaches the discard, and stim-drop-late and stim-drop-reuse a frame begun under another id. A design that missed one of these events would still forget the id at the next frame it begins or takes, long before the id comes back, so the tests show only that the id is forgotten by the time stim-drop-reuse takes the frame that has it again 256 frames later (Top-level verification, section Limits) |
| stim-drop-late and stim-drop-reuse reach their case through a hold of the wci_fft clock timed to 7 cycles | The next boundary must fall in the 15 cycles between the last channel record and the first map record of the delayed frame. A shift of the pipeline timing makes both tests fail as not reached, never pass unchecked |
| The one wait state of a region 0x6 access that reaches the bus in the small build is checked only in test-top-aco-small | It is the only small-build test that accesses the region |
| The wci_link unit test places the change of an impedance word only to within one cycle | The specification gives the ack cycle of a table read but not the cycle whose word it returns. The fault bits, the compliance flags and both events are checked to the cycle. The top-level tests compare the telemetry results within 64 cycles |
| The wci_bil unit test times a decision output only when its value changes, and the holdover, the loss of lock and the fine requests only to the next tick | A repeated peer record or an unchanged phase error leaves nothing to time, and the specification gives no cycle for the changes made at a slot |
| Under the planted record-FIFO fault, stim-worst-frame passes and the implant model reports no rule break | The checker replaces every repeated record by one without a pulse, so no overlap reaches the link, and e2e-hop16 fails on the fault through the checker and the model comparison. The worst frame was not seen to pop the FIFO with two records queued (Mutation testing, section Planted fault) |
| The full 0.5 s activity run is outside `make test` | It takes about 8 minutes of CPU time. The suite measures 80 ms of the same workload |
| The forced-drop tests stop the wci_fft clock through a net of wci_top, not from the ports | No port sequence delays a frame past its slot. dr2-drop, stim-drop-late and stim-drop-reuse hold the clock |
| The top-level testbench holds the synchronized reset high until the reset pin first falls | With random initial state the synchronizer can start low with no edge in Verilator, which a real power-on reset does not do |
| An image parity error is not provoked at the top level | The block computes parity on every host write, so only the depth bound raises the image-error interrupt in irq-image-error |
| corner-swap-mid-traversal times its swap writes from a measured offset after `link_active_o` | A change of the pipeline timing makes the test fail as outside every traversal, never pass unchecked |
| In the random-configuration tests the implant checks the looser of the old and the new rules (gap, spacing, widths and charge limits) from a commit until the first frame under the new values | The frames around a commit can carry either configuration. A frame that meets only the rules it was not made under is caught by the model comparison alone (Top-level verification, section Random configurations) |
| The random-configuration tests check the set at which a new mixer gain takes effect only when the commit falls in sound | The commits fall at random times and the stimulus has silences, where a gain taken one set early or late gives the same samples. The decimator and mixer checks report how many changes they timed (Top-level verification, section Random configurations) |
| The random-configuration tests read and clear the link status only 168 cycles after a slot | That point is clear of answers, time-outs, drops and record pulls, so a status access that meets one of them is not drawn |
| Sleep in dr4-hop-change and dr7-width-commit follows 160 quiet samples instead of 1 s of silence | The design simulates at about 40,000 cycles per second, so 1 s of silence in every such test would make the suite too long |
| The telemetry test fails as undecided when an answer lands within 64 cycles of its time-out or a request starts within 16 cycles of a slot | An answer is taken to complete 29 cycles before its sender returns (the last strobe edge plus the synchronizer), so closer events are left undecided (Top-level verification, section Limits) |
| Coverage counts both builds together | A line reached only in the large build counts as covered for the small build too (Code coverage, section Not measured) |
| The first two mutant draws were run before they were committed | The first runs began 86 s before the table of the first draw was committed, and the rows of the second draw were run before their commit. Neither table was changed between its writing and its commit |
| The two wci_map mutant rows were drawn after a trial draw on an earlier version of the unit | The trial draw, neither committed nor run, fell on two lines that fed only assertions. Those lines were moved beside their assertions before the committed draw (Mutation testing, section Rows and results) |
| Recovery and removal checks are timed only in the unit layouts, against the input delay of a unit's `rst_ni` | The block is laid out unit by unit, so the route of the synchronized reset from `wci_reset_sync` to the units is never placed. Each unit layout gives it at most 4.7 ns (30 % of the period) and at least 0.2 ns, like every other unit input. `make synth` times the data paths from the synchronizer flop with the reset nets buffered only in memory, and no recovery or removal check before placement |
| Paths between units are timed for setup only, on the unplaced netlist of the whole block | The block is laid out unit by unit, and wires have no parasitics before placement, so their slack is optimistic by the wire delay. Hold is timed in each unit's layout against the minimum delays of its ports |
| The three 300 ms lock runs and the whole sweep are outside `make test` | Each lock run takes about 16 minutes and the sweep about 10 minutes on three processes. The suite runs lock-hop4 and lock-hop32-10ppm, which need a coarse step and a fine acquisition, and four cases of the sweep (`test-bil-sweep`). `make bil-full` runs the worst cases, and lock-full-hop32 locked in 254 ms against 300 ms |
| Eight two-processor cases run only in `make bil-full`: lock-hop32, hold-offset, holdover-long-hop32, hop-both-coarse, reset-leader, reset-follower, latency and activity | Each waits for a lock at 30 to 100 ppm or after a step of 120 or 150 cycles, which took 6 to 14 minutes of CPU time each on a binary without coverage (Top-level verification, section Suite schedule). `make test` runs each in a shorter scene of its own that checks the same rules: a drift of 10 to 25 ppm, a step of 20 or 30 cycles, and for activity a window of 40 ms instead of 80 ms |
| In the two-processor tests the zero-crossing filters and telemetry are off and no frame is cut by a reset | Each side's frames are compared with the top-level reference model on the side's own timebase, but the rules for dropped zero-crossing stamps, frames cut by a reset and telemetry time-outs in ticks of a steered side are not reached there. The stamps are covered by the sel unit test with coarse steps |
| The radio model keeps the bits of a message that were delivered before the receiver started to send | Only a message that starts while the receiver is sending is dropped whole. The receiver discards the short burst as a wrong length |
| The sweep of the loop settings ran hops 4, 8, 16 and 32 only | The settings are given per hop range, and the hops at the edges of the ranges (5, 6, 11 and 12) and in between were not simulated. The sweep and `test-bil-model` share the independent two-processor simulation, so a misreading of the specification common to it and the bit-exact model would show in neither (Top-level verification, section Bilateral synchronization) |
| The lock bounds of several two-processor tests were raised with the settle window | They are test parameters chosen for short runs, not the specification's 300 ms, which none exceeds. The settle window holds the lock off until the integral carries the drift, so lock-hop4, lock-hop32, hold-offset, holdover-100ppm, bit-errors, hop-both-coarse, reset-leader, sleep-one-side, latency and activity got longer bounds and runs, each with its reason in `dv/tests/cases/gen_bil.py`. The longest of them run in `make bil-full` |
| holdover and holdover-100ppm program a loss count of 16 instead of the setting of 8 | Their ten-slot loss would otherwise unlock the follower as specified, and the tests would no longer hold over. holdover-at-lock, holdover-long-hop32 and holdover-long-hop32-15ppm run the longest holdover that the setting allows, 7 slots |
| The activity figure alone cannot show a row gate stuck at its unit enable | Row and table gates hold few flops (110 in the electrode map), so such a fault moves the figure by about 0.0003 %. It is caught by the per-gate edge rule of the activity check, which a planted fault on a copy confirmed (Mutation testing, section Planted fault) |
| The gate edge probes are left out of the gate-level runs | The netlist has no clock gate wrapper to bind them to |
| The gate edge rules of the activity check match gate names by pattern, and the row-write check knows the electrode map addresses only | A new gate whose edges follow the samples fails the check until a rule is written for it, and never passes unchecked |
| The cover tasks of the timebase and wci_bil proofs start from any state that meets the proved properties, not from reset | Each correction case is thousands of cycles from reset, and a steering message ends more than 3,000 cycles after reset, so the covers show that the cases are consistent with the invariants, not that they are reached from reset |

What was not run for this release is listed in Washoe-CI implementation, section Not run.
