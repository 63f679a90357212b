Sample conditioning (wci_fe)
============================

wci_fe turns each microphone set from wci_pdm into one conditioned 20-bit
sample. The chain is a first-order differential beamformer with an adaptive
null (large build only), the accessory sum, a fixed pre-emphasis filter, and a
dual-time-constant AGC. A wake detector compares the magnitude of every sample
ahead of the AGC with a threshold. All steps run in a short serial schedule
after the set arrives, with one shared wci_mul (22 x 18 bits). The
pre-emphasis filter is evaluated by distributed arithmetic from a constant
table, so it needs no multiplier. ``wci_fe_preemph`` holds the sample line and
leaves the evaluation to ``wci_da_filter``, the same evaluator as in the
half-bands of wci_pdm.

Ports
-----

============== ===== ================= ==========================================
port           dir   type              use
============== ===== ================= ==========================================
clk_i          in    logic             gated unit clock
rst_ni         in    logic             asynchronous reset, active low
tick_i         in    wci_tick_t        not used
cfg_i          in    wci_fe_cfg_t      committed register block
strategy_i     in    wci_strategy_t    ``active`` selects the beam mode
mic_i          in    wci_mic_set_t     microphone set, one per sample period
sample_o       out   wci_sample_t      conditioned sample
acoustic_o     out   wci_sample_t      acoustic sample for wci_aco (large build)
wake_o         out   wci_wake_t        magnitude above the wake threshold
busy_o         out   logic             clock request
============== ===== ================= ==========================================

Registers
---------

The block has three words at APB address 0x0140 + 4k.

==== ====== ================== ======= ====================================================
word bits   name               reset   meaning
==== ====== ================== ======= ====================================================
0    19:0   wake_threshold     256     wake threshold on the sample magnitude
0    31:20  reserved           0       no function
1    15:0   beam_mode          0       2 bits per strategy s in bits 2s+1:2s (table below)
1    19:16  nlms_shift         6       NLMS step size, mu = 2^-nlms_shift
1    23:20  reserved           0       no function
1    31:24  beam_delay         64      fractional delay D/256 of a sample
2    0      agc_enable         1       1 applies the AGC gain
2    1      preemph_enable     1       1 applies the pre-emphasis filter
2    3:2    reserved           0       no function
2    7:4    agc_attack_shift   4       attack shift of the fast envelope
2    11:8   agc_release_shift  10      release shift of the fast envelope
2    15:12  agc_slow_shift     12      shift of the slow envelope, both directions
2    27:16  agc_target         1152    AGC knee, log2 level with 6 fractional bits
2    31:28  reserved           0       no function
==== ====== ================== ======= ====================================================

===== ============= ==================================================
value mode          output of the beamformer
===== ============= ==================================================
0     omni          front microphone
1     cardioid      fixed forward cardioid
2     adaptive      forward cardioid minus beta times backward cardioid
3     omni          reserved, treated as omni
===== ============= ==================================================

The mode is taken from ``beam_mode`` at the position of
``strategy_i.active``. The small build has no beamformer and always works
as omni.

Timing
------

A set is accepted in the cycle of ``mic_i.valid`` (c = 42 of the sample
period). ``sample_o.valid`` and ``wake_o.valid`` are high together for
exactly one cycle 38 cycles later, at c = 80. Their payload holds until the
next sample. The schedule has the same length in every mode and build. The
registers and the strategy cannot change during the schedule, because they
change only at a commit or frame start (c = 512).

In the large build ``acoustic_o.valid`` is high for exactly one cycle 9
cycles after the set, at c = 51, and its payload holds until the next
sample. In the small build ``acoustic_o`` is always zero.

Algorithm
---------

In the formulas below, f and b are the front (``mic[0]``) and back
(``mic[1]``) samples, a is the accessory sample, and f1 and b1 are the front
and back samples of the previous set. Every ``>>`` is an arithmetic shift
(floor), and sat20 clips to [-2^19, 2^19 - 1]. Intermediate values are exact
integers. The registers beta, P, EF and ES, the delay registers f1 and b1
and the pre-emphasis line are reset to zero.

Beamformer
~~~~~~~~~~

The fractional delay is a linear interpolation between the current and the
previous sample, with D = ``beam_delay``:

.. code-block:: text

   fd = f + ((D * (f1 - f) + 128) >> 8)
   bd = b + ((D * (b1 - b) + 128) >> 8)
   cf = f - bd                      forward cardioid
   cb = b - fd                      backward cardioid

   omni:      y = f
   cardioid:  y = cf
   adaptive:  y = cf - ((beta * cb + 2^15) >> 16)

beta is an unsigned Q1.16 value in [0, 65536]. In adaptive mode, after y is
formed, the power of the backward cardioid and beta are updated by a
normalised LMS step. The normalisation divides by a power of two found by
leading-one detection:

.. code-block:: text

   q    = cb >> 3
   P    = P + ((cb * q - P) >> 5)
   k    = position of the leading one of P (0 when P = 0)
   s    = max(k, 16) - 16 + nlms_shift
   beta = min(max(beta + ((y * q) >> s), 0), 65536)

The new P is used for k. In the other modes beta and P hold their values.
The floor of 2^16 on the normaliser keeps the step bounded when the backward
cardioid is quiet (below about -57 dBFS).

Accessory and pre-emphasis
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. code-block:: text

   s = sat20(y + a)

Every s enters a seven-sample line x (x[0] newest). With pre-emphasis
enabled

.. code-block:: text

   p = sat20((C0 (x[2] + x[4]) + C1 (x[1] + x[5]) + C2 (x[0] + x[6]) + C3 x[3] + 2^15) >> 16)

with C0 = -6914, C1 = -4774, C2 = -3440 and C3 = 56437, a linear-phase fit
to a first-order high-pass at 1.2 kHz (``rtl/fe/gen_preemph.py``). Its gain
is -8.0 dB at DC, -5.6 dB at 1 kHz, -2.1 dB at 2 kHz, and within 0.63 dB of
0 dB from 3 kHz to 8 kHz. Its delay is three samples. Without pre-emphasis
p = s. The four address bits of the table are the bit of each pre-added pair
(C0 to C2) and of x[3] (C3), evaluated over 21 bits, most significant first.

Acoustic sample
~~~~~~~~~~~~~~~

The acoustic output takes the front microphone and the accessory term
without the beamformer, the pre-emphasis or the AGC:

.. code-block:: text

   acoustic = sat20(f + a)

A differential pair loses about 6 dB per octave towards low frequencies
while its microphone noise passes, so the beamformer output would cost the
acoustic band much of its signal to noise ratio.

Wake detector
~~~~~~~~~~~~~

``wake_o.above`` is 1 when ``|p| > wake_threshold``, an unsigned compare of
the magnitude in which the magnitude of -2^19 is 2^19. There is no smoothing.

AGC
~~~

Two envelopes of the magnitude ``m = |p|`` are kept with eight fractional bits.
The fast one rises with the attack shift and falls with the release shift.
The slow one uses the slow shift in both directions. The larger envelope
sets the gain, which is 1 below the knee and compresses the level above it
to the knee (infinite compression ratio).

.. code-block:: text

   dF  = 256 m - EF
   EF  = EF + (dF >> (dF > 0 ? agc_attack_shift : agc_release_shift))
   dS  = 256 m - ES
   ES  = ES + (dS >> agc_slow_shift)
   e   = max(EF, ES) >> 8
   L   = 0 when e = 0, else 64 k + (((e - 2^k) * 64) >> k)   with k the leading one of e
   G   = agc_target - L
   g   = 65536                                        when G >= 0
   g   = (65536 - 512 (n mod 64)) >> floor(n / 64)    with n = -G, otherwise
   out = sat20((p * g + 2^15) >> 16)                  when agc_enable
   out = p                                            otherwise

L is a log2 level with six fractional bits and a linear mantissa, and g is
2^(G/64) with a linear mantissa. The envelopes are updated with every
sample, also with the AGC disabled. The gain applies to the same sample
that updated the envelopes. ``sample_o.value`` is out.

Clock requests
--------------

``busy_o`` is high in the cycle of ``mic_i.valid``, through the schedule, and
in the cycle in which ``sample_o.valid`` is high, 39 cycles per sample.
