Acoustic output (wci_aco)
=========================

wci_aco drives the receiver of a hybrid fitting, which sends the low frequencies acoustically to the
implanted ear. It takes one 20-bit sample per sample period from wci_fe, low-pass filters it with two
biquad sections, delays it by D samples in a 256 x 16 RAM, compresses and limits it with a level
detector and a 32-entry gain table, and applies a fade gain. A third-order CIC interpolator by 80 raises
the result to the PDM tick rate (1.28 MHz), and a second-order one-bit sigma-delta modulator drives
``rcv_data_o``. All products of a sample (13) run in one serial schedule on a single wci_mul (20 x 18
bits). Only the large build contains the unit (``HAS_ACOUSTIC`` = 1).

Ports
-----

============== ===== ============================== ==========================================================
port           dir   type                           use
============== ===== ============================== ==========================================================
clk_i          in    logic                          unit clock from its own clock gate (``UNIT_ACO``)
rst_ni         in    logic                          asynchronous reset, active low
tick_i         in    wci_tick_t                     ``pdm`` and ``commit`` are used
cfg_i          in    wci_aco_cfg_t                  committed ACO block
section_i      in    wci_aco_section_cfg_t [1:0]    committed crossover sections, index 0 is section 1
sample_i       in    wci_sample_t                   sample from wci_fe, one valid cycle per sample period
cfg_req_i      in    wci_cfg_req_t                  configuration bus request for the gain table (region 0x6)
cfg_rsp_o      out   wci_cfg_rsp_t                  configuration bus response
status_o       out   wci_aco_status_t               levels and one-cycle event pulses to wci_ctl
rcv_data_o     out   logic                          modulator bit, one per PDM tick, low while ``rcv_en_o`` is low
rcv_en_o       out   logic                          receiver driver enable
busy_o         out   logic                          clock request
============== ===== ============================== ==========================================================

``rcv_data_o`` and ``rcv_en_o`` are driven directly by flops with asynchronous reset, so they cannot
glitch.

Registers
---------

The unit sees the committed copies of three register blocks, which change only in a ``tick_i.commit``
cycle. All of them are read in the handover cycle of a sample (see Timing), so a committed value applies
from the first sample handed over after its commit.

Block ACO (block 13, APB address 0x02A0, two words):

==== ====== ============= ====== ==============================================================
word bits   name          reset  meaning
==== ====== ============= ====== ==============================================================
0    0      ENABLE        0      1 turns the acoustic output on
0    11:8   FADE_SHIFT    6      n, fade over 2^n samples, values above 12 act as 12
0    19:16  ATTACK_SHIFT  4      attack shift of the level detector
0    23:20  RELEASE_SHIFT 10     release shift of the level detector
0    31:24  DELAY         0      D, alignment delay in samples (0 to 255)
1    14:0   CEILING       32767  C, output ceiling
==== ====== ============= ====== ==============================================================

Blocks ACO_SECTION1 (block 14, 0x02C0) and ACO_SECTION2 (block 15, 0x02E0), five words each:

==== ====== ===== ===========================================
word bits   name  reset
==== ====== ===== ===========================================
0    17:0   b0    65536
1    17:0   b1    0
2    17:0   b2    0
3    17:0   a1    0
4    17:0   a2    0
==== ====== ===== ===========================================

Each coefficient is a signed Q2.16 value (value = word / 2^16), so the reset values pass the input
through. All other bits of the three blocks are reserved and ignored by the unit.

The status register ACO_STATUS (0x0044, read only) and the stickies behind it live in wci_ctl, which
builds them from the event pulses of ``status_o``:

====== ========== ===================================================================
bits   name       meaning
====== ========== ===================================================================
15:0   CLIP_COUNT clip events, saturating at 65535
16     OVERFLOW   sticky, a crossover section saturated
17     OVERLOAD   sticky, a modulator integrator reached its bound
18     OUTPUT_ON  ``status_o.output_on`` (``rcv_en_o``)
19     SETTLED    ``status_o.settled``
====== ========== ===================================================================

CLEAR (0x0018) bit 6 clears CLIP_COUNT, OVERFLOW and OVERLOAD. Every overload event sets interrupt bit
11 (``IRQ_ACO_OVERLOAD``).

Gain table
----------

The gain table has 32 entries G[k], at configuration bus word address k in region 0x6 (APB byte address
0x6000 + 4k). Bits 15:0 of an entry are an unsigned Q4.12 gain (4096 = 1.0). Upper bits are ignored on a
write and read as zero. Both copies of the table reset to 4096.

The table is double-buffered. Host writes and reads reach the pending copy. Every access is acknowledged
in the second cycle of the request (``cfg_rsp_o.ack`` high, ``rdata`` valid in that cycle), and a write
reaches the pending copy at the edge that ends its ack cycle. An address of 32 or above is acknowledged
with ``error`` set, reads zero and has no effect.

The active copy is used by the schedule. It is loaded from the pending copy only by a load of the applied
copies (see Enable, fill and fades). A table write sets a written flag. A ``tick_i.commit`` with the
written flag set marks a swap pending and clears the flag, so a write acknowledged in a commit cycle
waits for the next commit. Every load clears both the written flag and the swap request, because the
active copy then equals the pending copy.

Processing
----------

wci_fe hands over ``x = sat20(front + accessory)``, where front is the trimmed front microphone sample
(``mic[0]`` after the mixer's gain trim) and accessory the scaled accessory term of the same set, both
as wci_fe receives them from wci_pdm. Beamformer, pre-emphasis and AGC are not applied. Every sample
handed over while the unit is not OFF is processed in full, so the filter, the RAM, the detector and the
clip count also run during fill, fades and flush.

In the formulas every ``>>`` is an arithmetic shift (floor), and sat_k(v) clips v to
[-2^(k-1), 2^(k-1) - 1]. Intermediate values are exact integers.

Crossover
~~~~~~~~~

Two direct-form-I biquads in cascade. Section 1 maps x to w and section 2 maps w to y. A section with
input p, output q, states p1, p2, q1, q2 (20 bits), rounding residues e1, e2 (16 bits) and coefficients
b0, b1, b2, a1, a2 computes

.. code-block:: text

   acc = b0 p + b1 p1 + b2 p2 - a1 q1 - a2 q2 + 2 e1 - e2
   r   = (acc + 2^15) >> 16
   q   = sat20(r)
   e   = acc - 2^16 r                      (-2^15 <= e < 2^15)
   p2 = p1, p1 = p, q2 = q1, q1 = q, e2 = e1, e1 = e

An output whose value before sat20 lies outside the 20-bit range raises ``overflow_event``. The input
states of section 2 are the output states of section 1 (w1, w2).

The residues feed the rounding error of each section back with the zeros of (1 - z^-1)^2. The poles of a
crossover between 250 Hz and 1.5 kHz lie close to z = 1, where the plain rounding of a direct-form-I
section is amplified by about 40 dB and shifts tone levels at -60 dB by tenths of a dB. With the
feedback the rounding noise is shaped away from the passband, which needs no product.

Delay line
~~~~~~~~~~

.. code-block:: text

   RAM[wp] = sat16((y + 8) >> 4)
   d       = RAM[(wp - D) mod 256]          (16-bit signed)
   wp      = (wp + 1) mod 256

The write comes before the read, so with D = 0 the word just written is read. While the unit is in FILL,
a sample whose new-sample count k (after its write) is at most D reads d = 0 instead of the RAM word,
because that address has not been written since the fill began. The value of wp is not visible.

Level detector and log level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The envelope e (24 bits, unsigned) follows the delayed sample with the attack shift A and the release
shift R. The updated e is used for the same sample.

.. code-block:: text

   r = min(|d|, 32767)
   t = r << 8
   e = e + ((t - e) >> A)      if t > e
   e = e - ((e - t) >> R)      otherwise

If e = 0, L = 0. Otherwise p is the position of the leading one of e (0 to 23), m is the five bits below
it (padded with zeros on the right when p < 5) and ``L = 64 p + T[m]``, with
``T[k] = round(64 log2(1 + k/32))``:

=== ===== === ===== === ===== === ===== === ===== === ===== === ===== === =====
k   T[k]  k   T[k]  k   T[k]  k   T[k]  k   T[k]  k   T[k]  k   T[k]  k   T[k]
=== ===== === ===== === ===== === ===== === ===== === ===== === ===== === =====
0   0     4   11    8   21    12  29    16  37    20  45    24  52    28  58
1   3     5   13    9   23    13  31    17  39    21  47    25  53    29  60
2   6     6   16    10  25    14  34    18  41    22  48    26  55    30  61
3   8     7   18    11  27    15  35    19  43    23  50    27  56    31  63
=== ===== === ===== === ===== === ===== === ===== === ===== === ===== === =====

Gain, ceiling and fade
~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   u = min(max(L - 512, 0), 1023)
   i = u >> 5,  f = u & 31,  j = min(i + 1, 31)
   g = G[i] + (((G[j] - G[i]) f + 16) >> 5)       (difference signed)
   a = (d g + 2048) >> 12
   c = min(max(a, -C), C)
   s = (c phi + 2048) >> 12

G is the active gain table and phi the fade gain of the sample (0 to 4096). A sample with a > C or
a < -C raises ``clip_event``. s is the output sample, within [-32767, 32767].

Output
~~~~~~

The CIC takes s at the take tick of its sample (see Timing). The combs run at the take:

.. code-block:: text

   c1 = s - s_prev,  c2 = c1 - c1_prev,  c3 = c2 - c2_prev       (then the _prev registers take the new values)

At every stepping PDM tick t, with the registers of tick t-1:

.. code-block:: text

   v      = c3 at the take tick, 0 at the other ticks
   I1[t]  = I1[t-1] + v                                    30 bits, wrapping
   I2[t]  = I2[t-1] + I1[t-1]
   I3[t]  = I3[t-1] + I2[t-1]
   x_m[t] = min(max((I3[t-1] + 4096) >> 13, -24576), 24576)
   b[t]   = 1 if M2[t-1] >= 0, else 0
   fb     = +32768 if b[t], else -32768
   M1[t]  = M1[t-1] + x_m[t] - fb
   M2[t]  = M2[t-1] + M1[t] - fb

If ``|M1[t]| >= 2^17`` or ``|M2[t]| >= 2^19``, M1 and M2 are set to zero after the tick and
``overload_event`` is raised. The CIC gain at DC is 6400 / 8192 = 0.78125, so in steady state
x_m = 0.78125 s, and the stable range of the modulator is +-24576 (0.75 of the feedback level).

The combs run at every take, and the integrators and the modulator step at every PDM tick, from the take
tick of the first sample after an enable up to and including the take tick at which the unit returns to
OFF. Nothing steps at the ticks between the enable handover and that first take. ``rcv_data_o`` is a
flop that takes ``b[t] & rcv_en`` at the edge that ends tick t, with rcv_en the value ``rcv_en_o`` takes
at the same edge, so it shows the bit of tick t from the cycle after the tick until the next tick. For
bit-exact checking, x_m[t] is the value of ``u_output.modulator_input`` in the cycle of tick t.

Timing
------

The handover is the cycle H in which ``sample_i.valid`` is high. wci_fe places it at a fixed cycle of the
sample period (see *Sample conditioning*, Timing). A processed sample runs through this schedule:

=============== ==================================================================================
cycle           action
=============== ==================================================================================
H               sample taken, state and fade gain updated, applied copies loaded or states cleared
H+1 to H+5      section 1 products (b0 x, b1 x1, b2 x2, a1 w1, a2 w2)
H+6 to H+10     section 2 products (b1 w1, b2 w2, a1 y1, a2 y2, b0 w)
H+8             w formed, section 1 states updated
H+13            y formed and written to the RAM, section 2 states updated
H+14            RAM read
H+15            d taken
H+16            envelope updated
H+17            log level
H+18            gain table read
H+19            interpolation product issued
H+21            gain product issued
H+23            ceiling applied, fade product issued
H+25            s formed (last cycle of the schedule)
=============== ==================================================================================

The schedule is 26 cycles long (H to H+25), and it is the same for every sample and setting.
``overflow_event`` is high for one cycle in H+9 when section 1 saturates and in H+14 when section 2
saturates, and ``clip_event`` in H+24. ``overload_event`` is high for one cycle after the tick that
clears the modulator.

The take rule is N = 26 cycles: the take tick T of the sample is the first ``tick_i.pdm`` cycle at or
after H + 26. T - H therefore lies between 26 and 75 cycles and is the same for every sample, because
H has a fixed phase against the PDM ticks (ticks are at c mod 50 = 25). Fine corrections of the
timebase keep 80 ticks in every sample period and do not move this phase.

The first modulator bit that a sample affects is b at tick T + 200 (four ticks after the take), and
x_m changes first at tick T + 150. The fixed delay, from the handover to the tick of the first affected
bit, is

.. code-block:: text

   delay = (T - H) + 200 cycles                          for D = 0
   delay = (T - H) + 200 cycles + D sample periods       in general (4000 D cycles without corrections)

and the bit appears on ``rcv_data_o`` one cycle later. wci_fe hands the sample over at c = 51, so T is at
c = 125 and the delay is 274 cycles plus D sample periods.

Enable, fill and fades
----------------------

The unit has six states: OFF, FILL, FADE_IN, ON, FADE_OUT and FLUSH. The fade gain phi changes once per
sample, in steps of ``2^(12 - min(n, 12))`` with n = FADE_SHIFT. k counts the samples written since a
fill began, and f the flush samples.

A change is pending when the committed DELAY or a coefficient of either section differs from the
applied copy, or when a table swap is pending. The comparison is made in the commit cycle and
registered, so a change that a commit makes is pending, and ``status_o.settled`` low, from the cycle
after the commit cycle, as a table swap is. A load copies DELAY and both sections' coefficients from
the committed blocks and the pending gain table to the active copy, all at once. A clear sets the
section states and residues, the envelope, the comb registers, the CIC integrators and the modulator integrators to
zero.

In each handover cycle the unit first reads ENABLE and the pending change, in the state left by the
previous sample:

======== =============================== ======================================================
state    condition                       action
======== =============================== ======================================================
OFF      ENABLE = 0                      nothing, the sample is ignored
OFF      ENABLE = 1                      clear, load, k = 0, state FILL
FILL     ENABLE = 0, ``rcv_en_o`` low    state OFF, the sample is not processed
FILL     ENABLE = 0, ``rcv_en_o`` high   f = 0, state FLUSH
FILL     ENABLE = 1, pending or k = 0    load, k = 0
FADE_IN  ENABLE = 0 or pending           state FADE_OUT
ON       ENABLE = 0 or pending           state FADE_OUT
======== =============================== ======================================================

Then the sample is processed in the resulting state, with phi the fade gain of the previous sample and D
the applied DELAY:

======== ===================================================================================
state    fade gain of this sample and next state
======== ===================================================================================
FILL     phi = 0, k = k + 1 after the write. If k = D + 1, the state becomes FADE_IN and
         ``rcv_en_o`` rises at the take of this sample (if it was low).
FADE_IN  phi = min(phi + step, 4096). If phi = 4096, the state becomes ON.
ON       phi = 4096.
FADE_OUT phi = max(phi - step, 0). A sample with phi = 0 is the bottom. At the bottom the state
         becomes FILL with k = 0 if ENABLE = 1, and FLUSH with f = 0 if ENABLE = 0.
FLUSH    phi = 0, f = f + 1. If f = 3, ``rcv_en_o`` falls at the take of this sample, the
         integrators and the modulator stop after that tick and the state becomes OFF there.
======== ===================================================================================

So after an enable the first sample with phi > 0 is new sample D + 2, and ``rcv_en_o`` rose exactly one
sample period before its take. Reads of words not written since the fill began give d = 0 (see Delay
line), so nothing from unwritten RAM or from register values before the clear is ever played.

A change made while the output is on fades the output out. At the bottom the states are kept and the
unit enters FILL with k = 0, ``rcv_en_o`` staying high. The load takes place at the next handover (FILL
with k = 0), from the committed blocks and the pending table as they are in that cycle, and that sample is
new sample 1. A change that becomes pending during FILL is loaded at the next handover in the same way,
with k restarting at 0. A change pending during FADE_OUT or FLUSH does not shorten them. If ENABLE returns
to 1 during FADE_OUT, the fade out still runs to the bottom, where the unit refills.

ATTACK_SHIFT, RELEASE_SHIFT, CEILING and FADE_SHIFT take effect with the next handover, without a fade.

``status_o.output_on`` equals ``rcv_en_o``. ``status_o.settled`` is high in state ON with no change
pending.

Clocking
--------

``busy_o`` requests the unit clock in these cycles only:

* the handover cycle of a sample while the unit is not OFF, or with ENABLE = 1 while OFF,
* the 25 following cycles of the schedule of a processed sample,
* every ``tick_i.pdm`` and ``tick_i.commit`` cycle while the unit is not OFF,
* the cycle after an ``overload_event`` tick, which ends the pulse.

In OFF the unit sees no clock edge except at the handover of a sample with ENABLE = 1. Table accesses
are clocked by the request path of wci_ctl, which enables the clock while a request is valid, so they
need no ``busy_o``. A ``tick_i.commit`` while OFF is not seen, which needs no action because the load at
the next enable takes the pending table whatever the flags say. The unit keeps running while the
analysis path sleeps.

Errors
------

=========================================== ====================================================================
condition                                   outcome
=========================================== ====================================================================
crossover section output out of range       output saturated, ``overflow_event``, OVERFLOW set in wci_ctl
gain output beyond the ceiling              clipped to +-C, ``clip_event``, CLIP_COUNT + 1 (saturating)
modulator integrator at its bound           M1 and M2 cleared, ``overload_event``, OVERLOAD set, interrupt 11
gain table address 32 or above              error response, reads zero, no effect
=========================================== ====================================================================

Small build
-----------

The small build has no wci_aco. Its ACO blocks are ordinary registers without function, ACO_STATUS reads
zero, and ``rcv_data_o`` and ``rcv_en_o`` are low. Region 0x6 answers as given in Registers, section
Tables.

Reset
-----

Reset puts the unit in OFF and takes ``rcv_en_o`` and ``rcv_data_o`` low at once, without a clock edge.
It sets both copies of the gain table to 4096, clears the written and swap flags and the event pulses,
and drops a schedule in progress. The filter, detector, CIC and modulator states are cleared by every
enable, so no value from before it is ever used. After reset the unit stays OFF until a sample is
handed over with ENABLE = 1, and a gain table access can be made in the first cycle after reset.
