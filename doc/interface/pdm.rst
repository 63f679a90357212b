Microphone decimator and mixer (wci_pdm)
========================================

wci_pdm turns the PDM bitstream of every microphone into 16 kHz samples and
receives the accessory stream from the TDM port. Each microphone has its own
chain: a fifth-order CIC decimator by 20 (1.28 MHz to 64 kHz) followed by two
half-band FIR decimators by 2 (64 kHz to 32 kHz and 32 kHz to 16 kHz). The
half-bands are evaluated by distributed arithmetic as described in "New
realisation technique of high-speed discrete Fourier transform described by
distributed arithmetic" (Siu and Chen), sections 2 and 3: the symmetric taps
are pre-added, and the sum of products is built bit-serially from a constant
table of partial sums, so no multiplier is used. Each half-band
(``wci_pdm_halfband``) keeps its own delay line and passes it, with its tap
count and tables, to the evaluator ``wci_da_filter``, which wci_fe uses for
its pre-emphasis filter as well. The mixer then scales each
microphone by its gain trim and the accessory by the accessory gain, through
one shared wci_mul. The chains of both microphones run in lockstep.

The large build has two microphones and the accessory input. The small build
has one microphone, ignores ``tdm_data_i``, and always emits an accessory
sample of zero.

Ports
-----

============== ===== ================= ==========================================
port           dir   type              use
============== ===== ================= ==========================================
clk_i          in    logic             gated unit clock
rst_ni         in    logic             asynchronous reset, active low
tick_i         in    wci_tick_t        uses ``pdm`` and ``tdm_bit``
cfg_i          in    wci_pdm_cfg_t     committed register block
pdm_data_i     in    [MIC_COUNT-1:0]   PDM bit of each microphone
tdm_data_i     in    logic             TDM accessory data (large build)
mic_o          out   wci_mic_set_t     one sample set per sample period
busy_o         out   logic             clock request
============== ===== ================= ==========================================

Registers
---------

The block has two words at APB address 0x0120 + 4k.

==== ====== ================ ======= ==================================================
word bits   name             reset   meaning
==== ====== ================ ======= ==================================================
0    15:0   mic0_gain        0x4000  gain trim of microphone 0, signed Q2.14
0    31:16  mic1_gain        0x4000  gain trim of microphone 1, signed Q2.14 (large)
1    15:0   accessory_gain   0x4000  accessory gain (mix ratio), signed Q2.14
1    16     accessory_enable 0       1 mixes the accessory in, 0 gives accessory 0
1    17     tdm_slot         0       TDM slot received: 0 is bits 0 to 15, 1 is 16 to 31
1    31:18  reserved         0       no function
==== ====== ================ ======= ==================================================

Timing
------

All timing is given in cycles c of the sample period, as defined by the
timebase (c = 0 at the sample tick). ``pdm_data_i`` is sampled in every cycle
with ``tick_i.pdm`` (c mod 50 = 25). The PDM ticks of a period are numbered
n = 0 to 79, so tick n falls on c = 25 + 50n. The microphone must hold its
bit stable through that cycle.

``mic_o.valid`` is high for exactly one cycle per period, at c = 42. The set
emitted in period p + 1 is computed from the PDM bits up to tick 79 of
period p and carries the accessory word received in period p. The payload
of ``mic_o`` holds until the next set. Counting the first period after reset
as period 0, the first set is emitted in period 1. The CIC registers and
the half-band delay lines are reset to zero, so every set emitted after
reset follows the rules below exactly, and the output never depends on the
state before reset.

CIC decimator
-------------

A PDM bit b is taken as x = +1 for b = 1 and x = -1 for b = 0. Five
integrators I1 to I5 of 23 bits, reset to zero, wrap modulo 2^23 and are
updated at every PDM tick, each from the old value of the stage before it:

.. code-block:: text

   I1 <= I1 + x
   Ik <= Ik + I(k-1)        k = 2..5 (old values)

After the update of ticks n = 19, 39, 59 and 79 the chain takes v = I5 and
runs the five combs in order, each with one 23-bit delay register Dk (reset
to zero), all modulo 2^23:

.. code-block:: text

   for k = 1..5:  v, Dk = v - Dk, v

The final v is the CIC output, a signed 23-bit value. A constant density of
ones d gives v = 20^5 (2d - 1), so full scale is 3,200,000. The pipelined
integrators add a delay of four PDM ticks to the usual CIC response
H(z) = ((1 - z^-20) / (1 - z^-1))^5.

Half-band decimators
--------------------

Both half-bands have odd length L = 4P - 1, centre tap index m = 2P - 1, and
non-zero taps only at the centre and at odd distances from it. Each keeps
its last L inputs, x[0] being the newest. Its output is

.. code-block:: text

   u_j  = x[m - (2j+1)] + x[m + (2j+1)]        j = 0..P-1
   S    = sum_j C_j u_j + C_P x[m]
   y    = sat((S + 2^(F-1)) >> F)               arithmetic shift

with the integer coefficients below. The sum S is computed exactly. The
distributed-arithmetic evaluation takes the P + 1 values (u_j and x[m]) as
24-bit two's complement numbers and looks up one table entry per bit
position, most significant bit first, where entry a is the sum of the C_j
whose address bit j is set. The sign bit weighs negative. The second
half-band splits its seven address bits into two tables of four and three
bits whose entries are added, as in Fig. 1 of that paper.

===== ======== ===== ===== ========= ==================================================
stage rate     L     F     output    coefficients C_0 .. C_(P-1), centre C_P
===== ======== ===== ===== ========= ==================================================
HB1   64 kHz   11    18    23 bits   51481, -10323, 1848, centre 85899
HB2   32 kHz   23    19    20 bits   40990, -11837, 5274, -2335, 886, -243, centre 65536
===== ======== ===== ===== ========= ==================================================

HB1 takes every CIC output and is evaluated after the CIC outputs of ticks
39 and 79. Its output never needs saturation. HB2 takes every HB1 output and
is evaluated after the HB1 output of tick 79. Its output saturates to
[-2^19, 2^19 - 1]. The HB1 coefficients include the CIC gain correction
2^21 / 20^5, and HB2 divides by 4, so a PDM density of all ones maps to
+2^19 at 16 kHz.

The coefficients come from an equiripple design (``rtl/pdm/gen_halfband.py``,
passband edges 7 kHz for HB1 and 5.5 kHz for HB2), which also writes the
tables. The response of the whole chain from the PDM input to the 16 kHz
output is:

============================================ ================
frequency                                    gain
============================================ ================
0 Hz                                         +0.001 dB
1 kHz                                        -0.010 dB
3 kHz                                        -0.162 dB
5 kHz                                        -0.433 dB
5.5 kHz (passband edge)                      -0.528 dB
8 kHz                                        -7.2 dB
10.5 to 21.5 kHz                             -68.4 dB or less
21.5 to 26.5 kHz (output at 5.5 to 8 kHz)    -58.5 dB or less
26.5 kHz and above                           -78.8 dB or less
any input that aliases to 0 to 5.5 kHz       -68.4 dB or less
============================================ ================

Inputs from 21.5 to 26.5 kHz fall in the transition band of the first half-band and land above the
passband after decimation, so they are attenuated less than the rest of the stopband.

Accessory receiver
------------------

The block is TDM master. The bits of a period are numbered t = 0 to 31 and
are sampled at the ``tick_i.tdm_bit`` cycles (c = 63 + 125t). Slot 0 is
bits 0 to 15 and slot 1 bits 16 to 31, MSB first. ``tdm_slot`` is read at
bit 0 and holds for the period. The 16-bit word of the selected slot is
taken as a signed sample w.

Mixer
-----

With g the signed Q2.14 gain, each microphone sample s and the accessory
word w give

.. code-block:: text

   mic[i]    = sat20((s * g_i + 2^13) >> 14)
   accessory = sat20((w * 16 * g_acc + 2^13) >> 14)   if accessory_enable
   accessory = 0                                       otherwise

where sat20 clips to [-2^19, 2^19 - 1] and >> is an arithmetic shift. The
accessory word is scaled by 16 so that its full scale matches the sample
format. The gains and ``accessory_enable`` are those in force when the set is
emitted, and ``mic1_gain`` has no function in the small build.

Clock requests
--------------

``busy_o`` is high in every cycle with ``tick_i.pdm``, with ``tick_i.tdm_bit``
in the large build, from the CIC output after ticks 19, 39, 59 and 79 until
its half-band and mixer work is done, and in the cycle in which
``mic_o.valid`` is high. That is 80 PDM ticks, 32 TDM bits and 115 cycles of
filter work per period.
