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

The test command is `make lint elab test coverage formal mutants` (what `.ci/run` calls). It needs Verilator 5, slang, Yosys
with `read_slang`, Verible and Python 3 with NumPy and SciPy. The release targets run outside CI:
`make synth` (the whole block), `make pnr SYN_TOP=wci_<unit>` and `make pnr-report`, `make gl-test` and
`make gl-reset` (the synthesized netlist), and `make activity-full` (the 0.5 s activity workload).

The block has about 146,000 cells, past the 40,000 cells that one layout in the flow can take, so it is
laid out unit by unit from one `syn/config.mk` and `syn/constraint.sdc`. The paths between units are
timed by `make synth` of the whole block.

## Status

This is a pre-release. The RTL of both builds is complete and every feature above is in it, but the
layouts that release 1.0 needs have not been finished (see the known issues).

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, last sample of a frame to the first record bit (large, 8 trees of depth 10, 22 channels, every compare 12 bits) | at most 4,096 cycles | 3,825 cycles | `test-top-latency` |
| Channel level error, bands within 60 dB of full scale | at most 0.2 dB | 0.082 dB | `test-top-accuracy` |
| Enabled flop-cycles, speech-shaped workload, 8 of 22 channels at 900 pulses per second | at most 8 % over 0.5 s | 1.48 % over 0.5 s (9.32 % with gated rows counted at their parent clock) | `activity-full` |
| Enabled flop-cycles, same workload over 80 ms | | 1.48 % (9.32 % with gated rows counted at their parent clock) | `test-top-activity` |
| Clock edges at wci_fft, wci_feat and wci_tree after 100 ms below the wake threshold | none | none | `test-top-dr8-sleep` |
| Worst setup slack at the slow corner, before placement | 0 ns or more at 64 MHz | +3.49 ns large, +3.85 ns small | `synth` |
| Cells, flops and area, large build | | 145,858 cells, 25,020 flops, 2.61 mm2 plus 0.78 mm2 of SRAM | `synth` |
| Layout, every net routed, no router DRC violation, no negative setup or hold slack at either corner | every unit of both builds | wci_arb only, before its last lint-sink edit | `pnr`, `pnr-report` |
| Synthesized netlist, top-level test with its port trace equal to the RTL run | passes | both builds pass (e2e-hop16 and e2e-small, traces equal over 4,745,352 and 4,737,808 cycles) | `gl-test` |
| Synthesized netlist from X in Icarus, every control output known after reset | known | known in both builds, over 16,000 cycles after release | `gl-reset` |
| Line and branch coverage of `rtl/`, all tests merged | at least 90 % | 99.3 % of lines, 99.6 % of branches, 11 of 11 cover points | `coverage` |
| Mutants | 30 rows, at most two waived | 27 killed, 2 waived as proven equivalent, 1 equivalent survivor (m32) listed as a known issue | `mutants` |
| Formal proofs (link frames and sequence, stim checker, arbiter dwell and tokens) | proved | 4 of 4 proved by k-induction | `formal` |

## Known issues

| Issue | Reason |
|---|---|
| Only wci_arb has a finished layout, made before a lint-sink edit of that unit | wci_env, wci_stim and wci_fft met setup and hold after global routing and were stopped in detailed routing when time ran out. The other units of the large build and every unit of the small build were not started |
| In all-channel mode, frames with a crossfade take about 110 cycles through sel and map | Above the 90 cycles that the latency budget of the architecture gives arb, sel and map. wci_map takes 5 cycles a record in a crossfade (3 without), on one multiplier. The frame is ready 1,234 cycles after its boundary, against its slot at 2,400 |
| Mutant m32 survives | It is equivalent (proved by `dv/mutants/m32.eqy`), and the two waivers allowed are already taken by m05 and m29 |
| The full 0.5 s activity run is outside `make test` | It takes about 15 minutes of CPU time. The suite measures 80 ms of the same workload |
| The forced-drop test stops the wci_fft clock through a net of wci_top, not from the ports | No port sequence delays a frame past its slot |
| The top-level testbench holds the synchronized reset high until the reset pin first falls | With random initial state the synchronizer can start low with no edge in Verilator, which a real power-on reset does not do |
| The reference model has no image-error or FFT-overflow interrupt | The random-configuration tests enable only the other interrupts and compare IRQ_STATUS under a mask |
| The random-configuration tests place resets between frames and keep the telemetry time-out away from a few values | The implant model takes a cut frame as an error, and the model cannot order an answer or a request that lands on the time-out (Top-level verification, section Random configurations) |
| The activity check infers the local clock gates from the window instead of probing them | The window has no host write or commit, which the check confirms, so those gates see no edge except the FFT history rows |
| corner-swap-mid-traversal times its swap writes from a measured offset after `link_active_o` | A change of the pipeline timing makes the test fail as outside every traversal, never pass unchecked |
