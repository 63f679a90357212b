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
 +-----------+   +---+----+   +---------+   +-+-----+-+         | records  | sleep,  |
                     | samples                |     |      +----+------+   | irq     |
                     v                        |     v      | wci_stim  |   +---------+
                +----+-----+  channel records |  +--+-----+| timers,   |
                | wci_sel  |<-----------------+  |wci_feat|| checker   |
                | n-of-m,  |                     +--+-----++-----^-----+
                | ZC, mask |                        | bit planes | electrode, code
                +----+-----+                     +--v------+ +---+-------+
                     | selected channels         |wci_tree | | wci_map   |
                     +-------------------------->| wci_arb | | LGF, T/C, |
                                      strategy   +----+----+ | crossfade |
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
- Interleaved pulse scheduling within the pulse budget and charge limits, with an independent checker
  that ramps stimulation down to a lockout on a violation.
- Forward framer with CRC-16-CCITT on a fixed slot grid, counted drops, keepalives, and a back-telemetry
  receiver with bounded re-requests and electrode-fault feedback.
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
| `syn/` | Constraints, flow configuration, elaboration, lint waivers and the layout report |

## Build and test

The test command is `make lint elab test coverage formal mutants` (what `.ci/run` calls). It needs
Verilator 5 with `verilator_coverage` and gcc, slang, Yosys with `read_slang`, SymbiYosys with the
bitwuzla and yices solvers, eqy, Verible and Python 3 with NumPy and SciPy.

The release targets run outside CI: `make synth` (the whole block), `make pnr` (the layout of every
unit of both builds, each checked by `make pnr-report`), `make gl-test` and `make gl-reset` (the synthesized netlist), and
`make activity-full` (the 0.5 s activity workload). They need the OpenROAD flow scripts (`FLOW_HOME`,
by default `/opt/orfs/flow`) and the IHP SG13G2 PDK with its SRAM library (`PDK_ROOT`, by default
`/opt/pdk`). `make gl-reset` also needs Icarus Verilog.

The block has about 146,000 cells, past the 40,000 cells that one layout in the flow can take, so it is
laid out unit by unit from one `syn/config.mk` and `syn/constraint.sdc`. The paths between units are
timed by `make synth` of the whole block.

## Status

This is a pre-release. Every feature above is in the RTL of both builds, but the layouts that release
1.0 needs have not all been finished, and in some legal settings a stimulation frame loses records
because wci_stim hands them to wci_link too late (see the known issues).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Self-checking unit and top-level tests, both builds, from random initial state with assertions on | every test passes | 55 of 57 passed in the last recorded `.ci/run` on a clean clone (12 unit tests, 38 of 40 top-level tests, 5 gates-open comparisons). rand-large-6 and stim-backlog fail, see the known issues | `test` |
| Lint: Verilator `-Wall` and slang on both builds, every waiver in `syn/lint_waivers.vlt` with its reason, every RTL file unchanged by `verible-verilog-format` | no Verilator warning, no slang error | passed in the last recorded `.ci/run` on a clean clone | `lint` |
| Elaboration of both builds in Yosys | no latch, combinational loop, undriven or multiply driven net | passed in the last recorded `.ci/run` on a clean clone | `elab` |
| Latency, from the cycle in which wci_fe hands over the last sample before the frame boundary to the first bit of the frame's first record on `link_data_o`, worst frame (large, hop 16, 8 chain trees of depth 10, every compare 12 bits) | at most 4,096 cycles | 3,825 cycles with 12 of 22 channels selected, and 3,825 cycles with all 22 selected, in frames with and without a strategy crossfade. The first record bit has a fixed place in its slot, so this holds for every frame that is not dropped. The frame is ready 1,234 cycles after its boundary with 12 records, and at most 1,306 cycles with 22 records during a crossfade, against the slot at 2,400 | `test-top-latency`, `test-top-latency-all-channel` |
| Channel level error, level before gain against a double-precision model, bands within 60 dB of full scale (large build) | at most 0.2 dB | 0.082 dB | `test-top-accuracy` |
| Enabled flop-cycles, speech-shaped workload, 8 of 22 channels at 900 pulses per second programmed per channel (period 35,556, the rate that reached the link is not recorded), flop bits per instance from Yosys `proc` and `flatten`, local row gates inferred from the window and not probed | at most 8 % over 0.5 s | 1.48 % over 0.5 s (9.32 % with gated rows counted at their parent clock) | `activity-full` |
| Enabled flop-cycles, same workload and basis over 80 ms | | 1.48 % (9.32 % with gated rows counted at their parent clock) | `test-top-activity` |
| Clock edges at wci_fft, wci_feat and wci_tree after 100 ms below the wake threshold | none | none | `test-top-dr8-sleep` |
| Worst setup slack at the slow corner, before placement | 0 ns or more at 64 MHz | +3.49 ns large, +3.85 ns small | `synth` |
| Cells, flops and area, large build | | 145,858 cells, 25,020 flops, 2.61 mm2 plus 0.78 mm2 of SRAM | `synth` |
| Cells and flops, small build | | 149,824 cells, 32,454 flops (tree images in flops), 2 SRAM macros | `synth SYN_BUILD=small` |
| Layout, every net routed, no router DRC violation, no negative setup or hold slack at either corner | every unit of both builds | large build: wci_fft, wci_pdm, wci_link, wci_arb, wci_ctl, wci_fe and wci_sel pass, the other five units were stopped before the end of the flow. Small build: wci_arb and wci_link pass, the other nine units have not been laid out | `pnr-large-<unit>`, `pnr-small-<unit>` (`pnr-unit`, `pnr-report`) |
| Synthesized netlist, top-level test with its port trace equal to the RTL run | passes | both builds pass e2e-hop16 and e2e-small (traces equal over 4,745,352 and 4,737,808 cycles) and telemetry, which sets electrode faults (traces equal over 2,857,536 and 2,849,976 cycles, the 3 fault changes of the RTL run replayed) | `gl-test`, `gl-test GL_TEST=telemetry` |
| Synthesized netlist from X in Icarus, every control output known after reset | known | known in both builds, over 16,000 cycles after release | `gl-reset` |
| Line and branch coverage of `rtl/`, all tests merged | at least 90 % | 99.4 % of lines, 99.6 % of branches, 11 of 11 cover points, the two failing tests left out | `coverage` |
| Mutants | 30 rows, 15 of them control, at most two waived | 27 killed, 2 waived as proven equivalent, 1 equivalent survivor (m32) listed as a known issue | `mutants` |
| Formal proofs on the small build (link frames and sequence, stim checker, arbiter dwell and tokens) | proved | 4 of 4 proved by k-induction | `formal` |
| Pulse budget (32,000 pulses per second large, 16,000 small), no overlap within the minimum gap, charge limit of every electrode, on the absolute tick timeline | never broken | no violation in `formal-wci_stim`, `formal-wci_stim_checker` and the implant checks of the top-level tests | `formal`, `test` |
| One stimulation frame or one counted drop per analysis frame, sequence number 0 after reset and otherwise the previous one plus 1 modulo 256 | never broken | no violation in `formal-wci_link` and the model and implant checks of the top-level tests | `formal`, `test` |
| Forward link bits on the 2 Mb/s grid (32 cycles a bit), `link_data_o` low while not active | never broken | no violation in the implant checks of the top-level tests | `test` |

## Known issues

| Issue | Reason |
|---|---|
| Seven of the twelve units of the large build have a finished layout, and two of the eleven of the small build | The detailed router needs one and a half to several hours for a unit of 10,000 instances or more. wci_env, wci_stim, wci_feat and wci_tree were stopped in detailed routing (wci_tree after it had reached 0 violations, in the routing after diode insertion), wci_map in the pin access of detailed routing, all with positive setup and hold slack at their last stage (Washoe-CI implementation, section Layout) |
| stim-backlog fails: stimulation frames lose records that pass the checker | At hop 32 with spacing 63, period 0, phase width 255, gap 63, minimum gap 255 and 22 channels selected, the scheduler of wci_stim skips 330 to 515 pulses of channels carried far behind before the first record of a frame. It skips a pulse in 3 cycles, so in 5 of 35 frames the first record reaches wci_link 8 to 563 cycles after its presence bit is due, the link closes the frame early, and 23 records are lost. The interface specification (section Forward link and telemetry (wci_link), Records) states that an underrun does not occur. The scheduler has to catch carried channels up outside the time before the first presence bit, or the specification has to bound their backlog |
| rand-large-6 fails on the underrun assertion of wci_link | Its violation event commits a phase width of 1 at hop 30, so the checker suppresses every record. wci_stim hands over the 59 suppressed records and the terminator of such a frame at 15 to 18 cycles each, and the terminator arrives 16 cycles after the first presence bit is due. The frame then closes with the end bit, which is the frame it would have carried anyway, but the interface specification (section Forward link and telemetry (wci_link), Records) states that an underrun does not occur. A frame with more than about 58 suppressed records ahead of a record that passes the checker would lose that record. The scheduler computes one record per take, and a frame can hold up to 64 records |
| Mutant m32 survives | It is equivalent (proved by `dv/mutants/m32.eqy`, which `make mutants` runs), and the two waivers allowed are already taken by m05 and m29 |
| The full 0.5 s activity run is outside `make test` | It takes about 15 minutes of CPU time. The suite measures 80 ms of the same workload |
| The forced-drop test stops the wci_fft clock through a net of wci_top, not from the ports | No port sequence delays a frame past its slot |
| The top-level testbench holds the synchronized reset high until the reset pin first falls | With random initial state the synchronizer can start low with no edge in Verilator, which a real power-on reset does not do |
| An image parity error is not provoked at the top level | The block computes parity on every host write, so only the depth bound raises the image-error interrupt in irq-image-error |
| The activity check infers the local clock gates from the window instead of probing them | The window has no host write or commit, which the check confirms, so those gates see no edge except the FFT history rows |
| corner-swap-mid-traversal times its swap writes from a measured offset after `link_active_o` | A change of the pipeline timing makes the test fail as outside every traversal, never pass unchecked |
| In the random-configuration tests the implant checks the looser of the old and the new rules (gap, spacing, widths and charge limits) from a commit until the first frame under the new values | The frames around a commit can carry either configuration. A frame that meets only the rules it was not made under is caught by the model comparison alone (Top-level verification, section Random configurations) |
| The random-configuration tests check the set at which a new mixer gain takes effect only when the commit falls in sound | The commits fall at random times and the stimulus has silences, where a gain taken one set early or late gives the same samples. The decimator and mixer checks report how many changes they timed (Top-level verification, section Random configurations) |
| The random-configuration tests read and clear the link status only 168 cycles after a slot | That point is clear of answers, time-outs, drops and record pulls, so a status access that meets one of them is not drawn |
| Sleep in dr4-hop-change and dr7-width-commit follows 160 quiet samples instead of 1 s of silence | The design simulates at about 40,000 cycles per second, so 1 s of silence in every such test would make the suite too long |
| The telemetry test fails as undecided when an answer lands within 64 cycles of its time-out or a request starts within 16 cycles of a slot | An answer is taken to complete 29 cycles before its sender returns (the last strobe edge plus the synchronizer), so closer events are left undecided (Top-level verification, section Limits) |
| Coverage counts both builds together | A line reached only in the large build counts as covered for the small build too (Code coverage, section Not measured) |
| The first two mutant draws were run before they were committed | The first runs began 86 s before the table of the first draw was committed, and the rows of the second draw were run before their commit. Neither table was changed between its writing and its commit |
| The two wci_map mutant rows were drawn after a trial draw on an earlier version of the unit | The trial draw, neither committed nor run, fell on two lines that fed only assertions. Those lines were moved beside their assertions before the committed draw (Mutation testing, section Rows and results) |
| Recovery and removal checks and the single-cycle paths from the synchronized reset are not timed before placement | They depend on the reset buffer tree, so they are timed exactly only in a layout |
| Paths between units are timed only on the unplaced netlist of the whole block | The block is laid out unit by unit, and wires have no parasitics before placement, so their slack is optimistic by the wire delay |

What was not run for this release, and is still needed, is listed in Washoe-CI implementation, section Not run.
