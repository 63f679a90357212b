Washoe-CI architecture
######################

Washoe-CI converts two PDM microphones and an accessory stream into stimulation frames for a 22-electrode
implant. Audio is decimated to 16 kHz and conditioned sample by sample. Every hop of 4 to 32 samples a
128-point frame is analysed, classified by decision trees and turned into a schedule of biphasic pulses
that is sent over the 2 Mb/s forward link. In silence the analysis path sleeps while the link stays alive
with keepalive frames.

::

   pdm_*  tdm_*                                                   link_*      bt_*
     |      |                                                        ^          |
   +-v------v-+   +--------+   +---------+   +---------+   +---------+--+   +---v----+
   | wci_pdm  |-->| wci_fe |-->| wci_fft |-->| wci_env |   | wci_link   |<--| wci_ctl|
   | CIC, DA  |   | beam,  |   | window, |   | power,  |   | framer,    |   | APB,   |
   | halfband |   | AGC,   |   | stage   |   | bands,  |   | telemetry  |   | ticks, |
   | TDM, mix |   | wake   |   | engine  |   | log, NR |   +-----^------+   | gates, |
   +----------+   +---+----+   +---------+   +-+-----+-+         | records  | sleep  |
                      | samples               |     |       +----+------+   +--------+
                      v                       |     v       | wci_stim  |
                 +----+-----+  channel records|  +--+------+| timers,   |
                 | wci_sel  |<----------------+  |wci_feat || checker   |
                 | n-of-m,  |                    +--+------++-----^-----+
                 | ZC, mask |                       | planes      | electrode, code
                 +----+-----+                    +--v------+ +----+------+
                      | selected channels        |wci_tree | | wci_map   |
                      +------------------------->|  + arb  | | LGF, T/C, |
                                      strategy   +----+----+ | crossfade |
                                                      +----->+-----------+

Clocking and gating
===================

The block runs on one 64 MHz clock with one asynchronous active-low reset, released by a three-stage
reset synchronizer. wci_ctl is always clocked. It contains the timebase, the APB slave, the register
file and the frame sequencer. Every other unit runs on its own gated clock through ``wci_clock_gate``
(a latch-based gate, ``sg13g2_lgcp_1`` in synthesis).

A unit's clock is enabled in a cycle when the unit reports ``busy_o`` or a configuration-bus request to it
is pending. ``busy_o`` must be high in every cycle in which the next edge could change one of the unit's
flops. It is a combinational function of the unit's own state and its inputs (input valids, tick strobes
and command pulses the unit reacts to), so a unit wakes in the same cycle as its input arrives and stops as
soon as it is idle. A registered one-cycle pulse keeps its unit busy for that cycle, so the pulse returns
to zero. Outputs and ready signals of a stopped unit stay valid because its flops are frozen.

Timebase strobes (``wci_tick_t``) are one cycle wide. With c the cycle within the 4,000-cycle sample
period, they are:

.. list-table::
   :header-rows: 1

   * - Strobe
     - Cycle
     - Use
   * - ``pdm``
     - c mod 50 = 25
     - PDM data sampled, ``pdm_clk_o`` falls
   * - ``tdm_bit``
     - c mod 125 = 63
     - TDM data sampled, ``tdm_bclk_o`` falls
   * - ``link_bit``
     - c mod 32 = 0
     - Forward link bit and stimulation tick
   * - ``sample``
     - c = 0
     - Start of the sample schedules in wci_pdm and wci_fe
   * - ``boundary``
     - c = 512 of every hop-th sample
     - Frame boundary, commit point, asleep or awake
   * - ``frame_start``
     - boundary while awake
     - Starts an analysis frame in wci_fft
   * - ``slot``
     - boundary + 75 ticks (2,400 cycles without a fine correction)
     - Forward-link slot start

The sample path has a fixed latency and delivers the conditioned sample before c = 400, so the last sample
of a frame is in the history buffer at its boundary and frame boundaries are exactly periodic.

Unit interfaces
===============

Units exchange only the packed structs of ``wci_pkg``. Streams carry ``valid`` and ``last`` in the struct
and a separate ready. A transfer happens when valid and ready are both high, and a valid payload holds
until it is taken. The channel records of wci_env go to wci_feat and wci_sel together and transfer only
when both are ready. Every frame ends with exactly one record that has ``last`` set, and records that carry
nothing have ``present`` low, so an empty frame is a single record.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Struct
     - Flow control
   * - pdm
     - fe
     - ``wci_mic_set_t``
     - valid only, once per sample
   * - fe
     - fft, sel
     - ``wci_sample_t``
     - valid only, once per sample
   * - fe
     - ctl
     - ``wci_wake_t``
     - valid only, once per sample
   * - fft
     - env
     - ``wci_bin_t``
     - valid/ready
   * - env
     - feat, sel
     - ``wci_chan_rec_t``
     - valid/ready, both must accept
   * - feat
     - tree
     - ``wci_plane_t``
     - valid/ready
   * - tree
     - arb
     - ``wci_vote_t``
     - valid/ready
   * - arb
     - fe, env, sel, map, stim
     - ``wci_strategy_t``
     - held, changes at frame start
   * - sel
     - map
     - ``wci_sel_rec_t``
     - valid/ready
   * - map
     - stim
     - ``wci_map_rec_t``
     - valid/ready
   * - map
     - sel
     - ``channel_mask_t``
     - level
   * - stim
     - link
     - ``wci_pulse_rec_t``, ``wci_stim_frame_t``
     - valid/ready, link pulls
   * - link
     - stim
     - ``wci_link_req_t``
     - one-cycle take or drop at the slot
   * - link
     - map, stim
     - ``electrode_mask_t``
     - level, sticky faults
   * - ctl
     - all
     - ``wci_tick_t``, ``wci_command_t``, committed configuration, ``wci_cfg_req_t``
     - strobes, held values, request/response
   * - ctl
     - bil, stim
     - ``wci_timebase_t``
     - cycle number every cycle, coarse step with the slot
   * - ctl
     - bil
     - ``wci_bt_bit_t``
     - one-cycle received bit
   * - bil
     - ctl
     - ``wci_steer_t``, ``wci_bil_status_t``
     - one-cycle requests and events, held values

The top connects every unit port to its source by wire, so a unit sees a command of ``command_o`` in the
cycle in which wci_ctl drives it.

The strategy changes only at a frame start, so every consumer sees one strategy for a whole frame. The
decision taken from the votes of frame f applies from frame f+1.

Bilateral synchronization
=========================

Two processors of a bilateral user lock their slot grids through wci_bil. The follower's grid follows the
leader's plus a programmed interaural offset, so that zero-crossing channels keep the interaural time
difference and the pulses of the two sides can be interleaved. Each side sends a 42-bit message to the
binaural radio once per message interval. The follower timestamps the leader's message on its own
position counter, forms the phase error and steers its own timebase. The leader never steers.

The corrections act on the timebase only, so no unit sees a new clock domain. A fine correction holds or
skips cycle 2001 of one sample, where no strobe and no pin edge falls, so that sample has 4,001 or 3,999
cycles and every tick count per sample is unchanged. A coarse step adds k whole samples to one slot
interval while the follower is unlocked, and the slot that ends it carries k. Because the start delay is a
build constant, the epoch step from one frame to the next is the new hop x 125 + 125 k ticks, which
wci_stim and its checker apply to their timelines. Records stay inside their window, so a coarse step only
leaves a gap of 125 k ticks before the next epoch. A digital phase-locked loop with proportional and
integral terms and shift gains turns each phase error into a frequency word of at most one cycle per
sample, and an accumulator turns the word into fine corrections.

Lock has to mean that the integral carries the crystal drift, because a holdover runs on the integral
alone. A steering message therefore counts towards lock only when its error is within the lock window and
has moved by no more than the settle window since the previous steering message, so a phase that still
swings through the window does not lock. In the settled loop the remaining error is about the drift left
to the integral divided by the proportional gain, so the lock window bounds that remainder and with it the
drift of a holdover. The gains and windows are set per hop range so that a holdover of up to the loss
count of slots stays within the locked bound. In holdover the frequency word takes the integral, which is
left unchanged, and an unlocked follower sends at most at every other opportunity so that its own message
cannot hide all of the leader's messages from a half-duplex radio.

wci_bil is clocked only at samples, slots and commits, while it sends or receives, and for its decisions.
With the role off it gets no clock edge, its port is idle, and the block behaves as a single processor.

Hybrid acoustic output
======================

Many implant users keep usable low-frequency hearing in the implanted ear. In the large build wci_aco
sends them the low frequencies through a receiver in the ear canal, while the electrodes carry the rest.
It takes from wci_fe, once per sample, the trimmed front microphone plus the accessory term. The
beamformer output is not used, because a first-order differential pair loses about 6 dB per octave
towards low frequencies while its microphone noise passes. Pre-emphasis and AGC shape the signal for the
electric dynamic range and are not applied either. The electric path is unchanged, because the band table
and the electrode map already remove the low frequencies from it.

Each sample runs through one short serial schedule on one shared ``wci_mul`` (13 products): a crossover
low-pass of two direct-form-I biquads with coefficients from the register blocks, an alignment delay of
0 to 255 samples in a 256 x 16 SRAM, a level detector in the log domain that indexes a 32-entry gain table
with linear interpolation (expansion, compression and limiting), the output ceiling, and a fade gain. A
third-order CIC interpolator by 80 raises the rate to the PDM tick, and a second-order one-bit
sigma-delta modulator with a limited input and bounded integrators drives ``rcv_data_o``. The delay lets
the fitting bring the acoustic sound and the electric pulses of the same sound to the cochlea together.

The output never steps. An enable clears the filter, detector, interpolator and modulator states, and the
fade-in starts only after D + 1 new samples have been written, so neither stale RAM words nor power-up
values are played. A committed change of the delay, the crossover coefficients or the gain table takes
effect at the bottom of a fade: the output fades out, the new setting is applied, the delay line refills
and the output fades in. ``rcv_en_o`` rises one sample before a fade-in and falls after the fade-out of a
disable.

wci_aco is clocked only for its sample schedule and at PDM ticks while it is on, and it sees no clock edge
while it is off. It keeps running while the analysis path sleeps, because residual hearing must also get
quiet sounds, and its expansion region keeps the microphone noise down. The fine corrections of a
bilateral follower keep 80 PDM ticks in every sample, so the output rate does not change.

Configuration
=============

wci_ctl keeps a shadow and a committed copy of every register block. Units see only the committed copy,
which changes at the boundary after the host sets the commit bit. Tables that frame processing reads live
in their units and are reached over the configuration bus. They are double-buffered in the same way: the
host writes and reads a pending copy, and the commit copies it to the active copy. The tree images use an
inactive image and a swap request instead, because a complete image must be loaded before it is used. The
acoustic gain table and crossover coefficients are applied at the bottom of a fade after the commit, so
that a new fitting never steps the receiver output.

Memories
========

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Implementation
   * - FFT buffers A and B
     - 128 x 40 each
     - RM_IHPSG13_1P_256x48
   * - Tree images, large build
     - 8 x 512 x 32
     - RM_IHPSG13_1P_512x32, one per tree
   * - Tree images, small build
     - 4 x 128 x 25
     - flops, rows gated
   * - Sample history
     - 128 x 20
     - flops, rows gated
   * - Acoustic alignment delay, large build
     - 256 x 16
     - RM_IHPSG13_1P_256x16
   * - Acoustic gain table, large build
     - 2 x 32 x 16
     - flops, rows gated

Every memory sits behind ``wci_ram_1p``, which selects a macro from 4,096 bits and gated flop rows
below. The acoustic gain table is written through the configuration bus into its unit's own row-gated
copies. Simulation models of the three macros are in ``dv/lib``.

Design rules
============

Every multiply goes through ``wci_mul``, two pipeline stages with registered operands that load only with
a valid input, so the array does not toggle while idle. There is no divide operator and no loop that
searches a RAM. Clock gates, RAMs, synchronizers and the reset synchronizer are wrappers in ``rtl/lib``.
The half-bands of wci_pdm and the pre-emphasis filter of wci_fe need no multiplier. They share one
distributed-arithmetic evaluator, ``wci_da_filter`` in ``rtl/lib``, which takes its tables as parameters.
Every module uses the assertion macros of ``wci_assert.svh``. Control state is reset. Datapath registers
are not.
