Timebase
========

The timebase in wci_ctl runs on the ungated clock in every cycle out of reset. It counts the cycle c of
the 4,000-cycle sample period and derives the interface clocks, the tick strobes of ``wci_tick_t`` and the
frame boundaries from it. Cycle 0 is the first cycle in which the synchronized reset is released, which is
the cycle that starts at the third rising edge of ``clk_i`` after ``rst_ni`` rises. c runs from 0 to 3,999
in every sample period and is shown as ``timebase.cycle``. Without a fine correction (see Corrections)
sample period n covers cycles 4000 n to 4000 n + 3999. Every pin and every strobe below is driven
directly by a flop, so none of them can glitch.

Interface clocks
----------------

.. list-table::
   :header-rows: 1

   * - Pin
     - High for
     - Period
     - Notes
   * - ``pdm_clk_o``
     - c mod 50 in [0, 25)
     - 50 cycles (1.28 MHz)
     - PDM data is sampled in the cycle with c mod 50 = 25, at the falling edge
   * - ``tdm_bclk_o``
     - c mod 125 in [0, 63)
     - 125 cycles (512 kHz)
     - TDM data is sampled in the cycle with c mod 125 = 63, at the falling edge
   * - ``tdm_fsync_o``
     - c in [0, 125)
     - 4,000 cycles (16 kHz)
     - High during TDM bit 0, slot 0 is bits 0 to 15 and slot 1 bits 16 to 31, MSB first

Tick strobes
------------

Each strobe is high for exactly one cycle at the cycle given.

.. list-table::
   :header-rows: 1

   * - Field
     - High in the cycle with
   * - ``pdm``
     - c mod 50 = 25
   * - ``tdm_bit``
     - c mod 125 = 63
   * - ``link_bit``
     - c mod 32 = 0 (one link tick, 125 ticks per sample period)
   * - ``sample``
     - c = 0
   * - ``boundary``
     - c = 512 in a boundary period
   * - ``frame_start``
     - ``boundary`` while ``asleep`` is low in the same cycle
   * - ``slot``
     - c = 2912 in a boundary period, 75 link ticks after ``boundary``
   * - ``slot_frame``
     - with ``slot``, when the boundary of the same period had ``frame_start``
   * - ``commit``
     - with ``boundary``, when a commit was pending (see Registers)
   * - ``wake``
     - the cycle after a sample that ends sleep

The remaining fields are levels. ``asleep`` is high while the analysis path sleeps. ``hop`` is the hop of
the committed CTL block, so it changes only in a ``commit`` cycle and the frame that starts at a boundary
covers exactly ``hop`` sample periods as read in that boundary cycle. ``frame_id`` counts frame starts
modulo 256. It is 255 after reset and is incremented in the cycle of every ``frame_start``, so the first
analysis frame after reset is frame 0 and ``frame_id`` in a ``frame_start`` cycle is the id of the frame
that starts.

Frame boundaries
----------------

The boundary periods are fixed by a count of sample periods. The first boundary period after reset is
sample period hop_0 - 1, where hop_0 is the reset hop of the CTL block (8), so the first boundary is in
cycle 7 x 4000 + 512 = 28,512. No correction can come before it, because the role of wci_bil is off until
a commit. When a boundary is in period n and ``tick.hop`` in that boundary cycle is h, the next boundary
period is n + h + k, where k is the coarse step that lengthens the slot interval between the two (0
without a step, see Corrections). A commit takes effect in a boundary cycle, so a new hop applies from the
boundary at which it is committed. The boundaries, slots and commits keep running while the path
is asleep. Only ``frame_start`` and ``slot_frame`` are suppressed.

Corrections
-----------

wci_bil of a follower steers the timebase through ``steer_i`` (``wci_steer_t``) with two kinds of
correction. Both keep the tick structure of every sample period, so every sample period has exactly 80
``pdm``, 32 ``tdm_bit`` and 125 ``link_bit`` strobes and one ``sample`` strobe, and every slot interval
has 125 link ticks for each of its sample periods. The leader and a unit with the role off never request a
correction, so their timebase is unchanged.

A fine correction lengthens or shortens one sample period by one cycle at c = 2001, a cycle with no strobe
and no pin edge. A request is ``steer.fine`` high for one cycle, with ``steer.lengthen`` high for a
lengthening. It is applied at the first c = 2001 after the request cycle:

* A lengthening holds the cycle number and the PDM and TDM phase counters for one cycle, so c = 2001
  lasts two cycles and the sample period has 4,001 cycles.
* A shortening advances them by two, so c = 2000 is followed by c = 2002 and the sample period has 3,999
  cycles.

A request in the cycle with c = 2000 is therefore applied in the same sample period, and a request with
c = 2001 in the next. A request is ignored while another one waits, up to and including the cycle in which
the waiting one is applied, so at most one fine correction is applied per sample period. In the corrected
sample one PDM clock high phase lasts 26 or 24 cycles, one TDM bit clock high phase 64 or 62 cycles and
one link tick 33 or 31 cycles. No strobe is repeated or lost.

A coarse correction lengthens one slot interval by k whole sample periods. A request is ``steer.coarse``
high for one cycle with ``steer.samples`` = k (1 to 62). A request with k = 0, and a request while a
coarse step waits or is in progress, is ignored. The timebase adds the k sample periods before the first
boundary that is not yet decided, and a boundary is decided in the cycle before it (c = 511 of its
period). This gives three cases:

* A request before c = 511 of a boundary period delays the next boundary and its slot by k sample
  periods, so the interval in progress ends k samples later.
* A request from c = 511 of a boundary period up to its slot waits, so the interval that ends at that
  slot is unchanged and the next one is lengthened.
* A request in the slot cycle or later in that sample period lengthens the interval that starts at the
  slot.

A boundary and its slot are therefore always in the same sample period, 75 link ticks apart. The step is
in progress until the slot that ends the lengthened interval, and that slot has ``timebase.coarse`` = k in
its cycle. ``timebase.coarse`` is zero in every other cycle. The analysis frame that starts at the delayed
boundary covers hop + k new samples.

Sleep and wake
--------------

Sleep is decided from ``wake_i`` of wci_fe, which is valid once per sample. A quiet sample has
``wake_i.valid`` high and ``wake_i.above`` low. A loud sample has both high.

* A quiet sample increments the silence count, which saturates at 65,535. If the new count is at least
  ``SLEEP_SAMPLES`` of the committed CTL block and ``SLEEP_SAMPLES`` is not zero, ``asleep`` is high from
  the next cycle on.
* A loud sample clears the silence count. If the path was asleep, ``asleep`` is low from the next cycle on
  and ``wake`` is high for that one cycle.

``SLEEP_SAMPLES`` = 0 disables sleep on silence. Note that a lower ``SLEEP_SAMPLES`` committed while the
count is already above it takes effect with the next quiet sample. Frame starts resume at the first
boundary after the wake, and a boundary is a frame start exactly when ``asleep`` is low in the boundary
cycle.

Back telemetry
--------------

``bt_strobe_i`` and ``bt_data_i`` are asynchronous to ``clk_i``. Both pass through the same two-flop
synchronizer, and a rising edge of the synchronized strobe emits one bit to wci_link
(``bt_bit_o.valid`` high for one cycle, ``bt_bit_o.data`` the synchronized data). The bit appears in the
cycle that starts at the third rising clock edge after the strobe edge, or at the fourth when the first
synchronizer flop resolves late. The data bit is the value of ``bt_data_i`` at the same edge as the strobe
was first sampled high. The PHY must meet these conditions:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Minimum
   * - ``bt_data_i`` stable before the rising edge of ``bt_strobe_i``
     - 100 ns
   * - ``bt_data_i`` stable after the rising edge of ``bt_strobe_i``
     - 100 ns
   * - ``bt_strobe_i`` high time
     - 100 ns
   * - ``bt_strobe_i`` low time
     - 100 ns

The strobe synchronizer resets to high, so a strobe that is already high when reset ends produces no bit.
The first bit after reset needs a rising edge that follows at least 100 ns of strobe low.

``bin_strobe_i`` and ``bin_data_i`` of the binaural radio pass through a second synchronizer of the same
kind, which gives ``bin_bit_o`` to wci_bil with the same timing, the same conditions on the radio and the
same reset behaviour.

Reset
-----

While the synchronized reset is low the timebase is held at c = 0. ``pdm_clk_o``, ``tdm_bclk_o`` and
``tdm_fsync_o`` are held high, ``tick.sample`` and ``tick.link_bit`` are held high, every other strobe is
low, ``asleep`` is high, ``hop`` is 8 and ``frame_id`` is 255. ``timebase.cycle`` and ``timebase.coarse``
are 0. The back-telemetry and radio inputs, ``steer_i`` and ``wake_i`` are ignored, and ``pready_o`` is
low, so no host transfer completes. The units that read the ticks are in reset at the same time. After
reset the path stays asleep until the first loud sample, whatever the value of ``SLEEP_SAMPLES``, and the
silence count starts from zero.
