Code coverage
#############

Coverage is collected by the simulations of ``make test`` itself. Every testbench binary, unit and
top level, is built by Verilator with ``--coverage-line --coverage-user``, and every simulation writes
its own data file into the build folder. ``make coverage`` merges the files of the last ``make test``,
computes the figures over ``rtl/`` and fails when the target is not met. ``make test COVERAGE=0``
builds the binaries without coverage.

Measurement
===========

A simulation is passed ``+verilator+coverage+file+<path>``, because the default name
(``coverage.dat`` in the working folder) is shared by every simulation.

.. list-table::
   :header-rows: 1

   * - Test
     - Data files in ``$(BUILD_DIR)``
   * - test-arb, test-ctl, test-env, test-fe, test-feat, test-map, test-pdm, test-sel, test-tree
     - ``<unit>/large/coverage.dat`` and ``<unit>/small/coverage.dat``
   * - test-fft
     - ``fft/coverage.dat`` (large build only)
   * - test-link, test-stim
     - ``<unit>/<build>/<case>.dat``, one per case and build
   * - test-top-<name>
     - ``<name>/coverage.dat``, in the run folder that is recreated for every simulation

``dv/coverage/coverage.py`` takes the files of the tests that passed, reads every line of them, and
merges them with ``verilator_coverage``. The merged data, an lcov file and annotated sources are
written to ``$(BUILD_DIR)/coverage`` (``merged.dat``, ``coverage.info``, ``annotated/``), along with
the printed report (``summary.txt``). The script fails without a result when a test of the suite has
no data file listed for it in the Makefile or did not run in the last ``make test``. It also fails when a
passing test left no data file or a unit data file is older than the top-level runs of the last
``make test``. A line of a data file that cannot be parsed fails it, and so does an exclusion that has no
reason, names a missing file, quotes text that differs from its lines or matches no coverage point.

The gates-open runs (``test-gates-<name>``) are left out of the merge, because their unit clocks are
forced on, which the product never does. A failing test is left out of the merge and named in the
report. Its data file may be missing or partial, because a simulation that ends with ``$fatal`` writes
none.

Only files under ``rtl/`` are counted. The testbenches, the SRAM macro models in ``dv/lib`` and the
packages of the tests are not. Points are summed over all instances and both builds, so a line counts
as covered when any instance in any test executed it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Definition
   * - Lines
     - Every source line inside the span of a Verilator line or branch point. A line is covered when
       the point with the highest count that spans it has a count above zero. This is the line
       count of the lcov file less the lines of the cover statements
   * - Branches
     - Every Verilator branch point, that is each arm of an ``if`` (with its implied ``else``) and
       each side of a ``?:``. Case items are line points and count only as lines
   * - Cover points
     - Every ``WCI_COVER`` statement and every covergroup bin in ``rtl/``. A statement found in the
       sources but absent from the data counts as missed

The target is 90% of the lines and 90% of the branches of ``rtl/`` as a whole, after exclusions, and
every cover point hit. When any of them is missed the target exits with status 1. When the line
``coverage`` is in ``dv/known_failures.txt``, the shortfall is printed as a known issue and the target
exits with status 0. A check that cannot run exits with status 2 in either case.

The test plan's own cover points (a full window at hop 4, a lockout after a violation, a sleep and a
wake, an open electrode skipped while queued, exactly one drop, 12-bit compares on every path) are
checks inside the top-level tests, which fail when their case is not reached. They are not repeated
here.

Exclusions
==========

``dv/coverage/exclusions.txt`` holds one entry per range. Its first line is
``rtl/<path>:<first>[-<last>]`` followed by the reason, and every line of the range is then quoted as
``> <text>`` without its leading and trailing blanks. The script fails before it reads any data when a
quote differs from the source. An excluded line leaves the line count and an excluded branch leaves
the branch count. A cover point whose statement stands on an excluded line is reported as excluded and
is not required to be hit. Lines starting with ``#`` are comments.

.. list-table::
   :header-rows: 1

   * - Range
     - Reason
   * - ``rtl/env/wci_env_log_rom.sv:85-87``
     - Default item of a case on a 4-bit index that lists all 16 values
   * - ``rtl/env/wci_env_gain_rom.sv:153``
     - Default item of a case on a 7-bit address that lists all 128 values
   * - ``rtl/fft/wci_fft.sv:121``
     - Default item of the sequencer case, which lists all four 2-bit state values
   * - ``rtl/feat/wci_feat.sv:302``
     - Default item of the state case. The state register is reset and is only loaded with the five
       listed states
   * - ``rtl/pdm/wci_pdm.sv:128``
     - Default item of the schedule case, as above with seven states
   * - ``rtl/stim/wci_stim_sched.sv:290``
     - Default item of the step case, as above with five states
   * - ``rtl/aco/wci_aco_output.sv:142``
     - Cover point of a modulator overload. The input limit to the stable range prevents it, and the
       unit and top-level tests reach at most 0.62 and 0.44 of the two integrator bounds. The clear
       rule is left to the assertion ``overload_clears_a`` and to the unit test's own modulator rule

The simulation-only blocks under ```ifndef SYNTHESIS`` are not excluded, because every one of their
lines is reached. The entries of the gain table are not excluded either. They are reachable for other
noise floors and levels, and the unreached ones are listed under Results.

Cost
====

The coverage flags were timed on one unit test and on the large top-level binary, each built and run
with and without them on a machine with 8 cores at a load average of 10 to 15. Simulation cost is
given as CPU time, which depends less on the load than the elapsed time.

.. list-table::
   :header-rows: 1

   * - Step
     - Without coverage
     - With coverage
   * - Top-level binary, large build, ``-j 4``, elapsed
     - 1 min 37 s
     - 9 min 16 s, and 1 min 53 s with ``--output-split-cfuncs 2000``
   * - e2e-hop4 simulation, CPU
     - 105.0 s
     - 114.8 s (+9%)
   * - test-arb-large build, CPU
     - 22.1 s
     - 29.7 s
   * - test-arb-large simulation, CPU
     - 0.32 s
     - 0.41 s

Verilator puts the registration of all 11,280 coverage points of the top level into one function,
which gcc takes minutes to compile at ``-O1``. The coverage flags therefore include
``--output-split-cfuncs 2000``, which splits it into many small functions. With that, the top-level
build is about 16% and the top-level simulations about 9% slower, so the suite is well below the 40%
at which only a subset of the top-level runs would be instrumented. Coverage is therefore taken from
every unit and top-level test.

Results
=======

The figures below come from ``make coverage`` in the ``.ci/run`` of a clean clone at 7659912, after its
``make test``, in which all 104 tests passed (14 unit tests, 61 top-level tests, 6 gates-open
comparisons, 20 two-processor tests and three model tests, which leave no data file). The merge read 183
data files.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Line coverage
     - Branches
     - Branch coverage
   * - aco
     - 337 / 338
     - 99.7%
     - 124 / 126
     - 98.4%
   * - arb
     - 158 / 158
     - 100.0%
     - 44 / 44
     - 100.0%
   * - bil
     - 295 / 296
     - 99.7%
     - 120 / 128
     - 93.8%
   * - ctl
     - 422 / 424
     - 99.5%
     - 85 / 86
     - 98.8%
   * - env
     - 436 / 440
     - 99.1%
     - 100 / 100
     - 100.0%
   * - fe
     - 164 / 168
     - 97.6%
     - 54 / 56
     - 96.4%
   * - feat
     - 144 / 147
     - 98.0%
     - 42 / 44
     - 95.5%
   * - fft
     - 463 / 464
     - 99.8%
     - 94 / 94
     - 100.0%
   * - lib
     - 89 / 89
     - 100.0%
     - 32 / 32
     - 100.0%
   * - link
     - 231 / 232
     - 99.6%
     - 93 / 94
     - 98.9%
   * - map
     - 221 / 221
     - 100.0%
     - 74 / 74
     - 100.0%
   * - pdm
     - 108 / 108
     - 100.0%
     - 58 / 58
     - 100.0%
   * - sel
     - 223 / 224
     - 99.6%
     - 86 / 86
     - 100.0%
   * - stim
     - 399 / 400
     - 99.8%
     - 174 / 174
     - 100.0%
   * - top
     - 9 / 9
     - 100.0%
     - 0 / 0
     - 100.0%
   * - tree
     - 185 / 185
     - 100.0%
     - 48 / 48
     - 100.0%
   * - All of ``rtl/``
     - 3,884 / 3,903
     - 99.5%
     - 1,228 / 1,244
     - 98.7%

Eight lines were excluded, and the overload cover point of wci_aco. Both targets are met for the RTL as a whole
and for every unit on its own.
In wci_feat the clamp arms of ``clamp_feature`` (lines 44 to 47) are counted as never taken, although
the unit test drives the tilt and the mean SNR past both limits and checks the clamped values. Each arm
ends in ``return``, which Verilator turns into a jump to the end of the function that is placed ahead
of the coverage counter of the arm, so the counter is never incremented. In a copy of the unit with one
exit the arms count 17 and 16 over both builds, exactly the clamped values of the unit model. The RTL
keeps the early returns, because the one-exit form gives a different netlist from the one that was
laid out. The upper clamp of the low level tracker cannot be reached, because that tracker only
rises towards a value below its ceiling.

All 28 cover points of the plan were hit, among them ``clip_c``, ``overflow_c``, ``bottom_refill_c`` and
``flush_end_c`` of wci_aco. ``overload_c`` of wci_aco is excluded (see Exclusions). There are no
covergroups in the RTL. In wci_aco the clamp of the table position to its top (``wci_aco_level.sv``
line 121) is not reached, because the envelope of a 16-bit word stays below 2^23.

The lines that were not reached:

.. list-table::
   :header-rows: 1

   * - File
     - Lines
   * - ``rtl/aco/wci_aco_level.sv``
     - 121
   * - ``rtl/bil/wci_bil.sv``
     - 424
   * - ``rtl/ctl/wci_ctl_regs.sv``
     - 335, 417
   * - ``rtl/env/wci_env.sv``
     - 434 to 435
   * - ``rtl/env/wci_env_log.sv``
     - 196 to 197
   * - ``rtl/fe/wci_fe.sv``
     - 241 to 244
   * - ``rtl/feat/wci_feat.sv``
     - 44 to 45, 47
   * - ``rtl/fft/wci_fft_window_rom.sv``
     - 84
   * - ``rtl/link/wci_link_telemetry.sv``
     - 192
   * - ``rtl/sel/wci_sel.sv``
     - 203
   * - ``rtl/stim/wci_stim_checker.sv``
     - 254

Not measured
============

* Toggle, expression and FSM coverage. The binaries are built without ``--coverage-toggle``,
  ``--coverage-expr`` and ``--coverage-fsm``, and the target is stated for lines and branches only.
* Case items as branches. They are counted only as lines.
* The two builds separately. A line reached only in the large build counts as covered for the small
  build too.
* The cover statements of the formal wrappers in ``dv/formal``, which are reached by the ``cover``
  tasks of ``make formal``.
* The netlist. Coverage is taken on the RTL only.
