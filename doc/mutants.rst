Mutation testing
################

A mutant is a deliberate bug of one line in the RTL, used to find out whether the unit tests notice
it. ``dv/mutants/run.py`` copies the repository, without hidden entries and the build folder, to
``$(BUILD_DIR)/mutants/<id>``, rewrites the line of the row in that copy and runs the unit test of the
row there. The files of the repository are never changed, and no mutant exists as an option or switch
of the design. A mutant is killed when its test fails and survives when the test passes.

The rows are kept in ``dv/mutants/mutants.tsv``, one per mutant:

.. list-table::
   :header-rows: 1

   * - Column
     - Content
   * - id
     - Row name, ``m01`` upwards in the order of drawing
   * - unit, file, line
     - Where the fault is placed
   * - class
     - ``control`` or ``datapath``
   * - operator
     - Fault operator, from the list below
   * - old, new
     - The line before and after the fault, without indentation
   * - test
     - Make target that must catch the fault
   * - waiver
     - Empty, or the reason a survivor is accepted, naming its proof

Running
=======

``make mutants`` runs every row, as many at a time as the machine has cores (``--jobs $(JOBS)``), with
one compile job each. A row is run as
``make <test> COVERAGE=0`` in its copy, because the coverage of a mutant is never read and the
instrumentation makes every build and simulation longer (see Cost in Code coverage). Every test named in
the table is also run once without a mutant in the same way, and a kill only counts where that unmutated
run passes. The
run checks that the old text is still on the line of the row. When it is not, the line is looked up
by its text in the same file, and a row whose text is gone is reported as such. The target fails
when a row survives without a waiver, does not build, runs longer than 900 s or has lost its line. A
survivor listed as ``mutant-<id>`` in ``dv/known_failures.txt`` is reported as a known issue and does
not fail the target, provided that a proof named after its row (``dv/mutants/<id>.sby`` or ``.eqy``),
where one exists, passes in the same run.
At most two rows may carry a waiver. A waiver holds only while the proof it names passes, and that
proof is run by the same target. An eqy proof compares the repository (``gold``) with the mutated copy
(``gate``).
Results are written to ``$(BUILD_DIR)/mutants/results.tsv``, and every copy keeps its test log in
``$(BUILD_DIR)/mutants/<id>/test.log``.

A build failure never counts as a kill. It is reported as ``does not build``, detected from the
Verilator error summary or a C++ compile error, and such a row leaves the table. A wall-clock time-out
is not a kill either, while a failure from a testbench cycle watchdog is.

Drawing rows
============

``dv/mutants/draw.py --units <unit ...> --rows <n>`` appends new rows for the named units and leaves
the rows already in the table untouched. Candidate lines come from the files of each unit listed in
``rtl/wci_common.f``. Generated table files, comments, blank lines, declarations, port lists,
parameter and output connections of instances, assertion macros and simulation-only blocks are not
candidates, and neither are reset branches and lint sinks. A line that no operator applies to is
skipped as well.

A line belongs to control when it names a state register, a counter, a handshake, an enable, a busy
output or another sequencing signal, following the name list in ``draw.py``. All other lines belong to
the datapath. The rows are divided over the units in proportion to their candidate lines by largest
remainder. Half of the rows, rounded down, are control rows, divided over the units in proportion to
their control lines.

Within each unit and class, ``shuf --random-source=<(yes 2026)`` picks the lines, and the same source
picks one fault among all places on the line where an operator applies. A draw is therefore
reproducible from the RTL and the table. Lines already in the table are not drawn again. With
``--changed-since <commit>`` only lines that ``git diff`` shows as added or changed since that commit are
candidates, so a draw for a new feature keeps to its own lines.

.. list-table::
   :header-rows: 1

   * - Operator
     - Fault
   * - eq_to_ne, ne_to_eq
     - ``==`` becomes ``!=`` and the reverse
   * - lt_to_le, gt_to_ge, ge_to_gt
     - ``<`` becomes ``<=``, ``>`` becomes ``>=``, ``>=`` becomes ``>``
   * - add_to_sub, sub_to_add
     - ``+`` becomes ``-`` and the reverse, outside index brackets
   * - and_to_or, or_to_and
     - Bitwise ``&`` becomes ``|`` and the reverse
   * - land_to_lor, lor_to_land
     - ``&&`` becomes ``||`` and the reverse
   * - invert_if
     - The condition of an ``if`` is negated
   * - flip_bit, flip_fill
     - ``1'b0`` becomes ``1'b1``, ``'0`` becomes ``'1`` and the reverse
   * - drop_not
     - A ``~`` or ``!`` is removed
   * - index_inc
     - A single-name index ``[i]`` becomes ``[i + 1]``

Rows and results
================

The first draw took 22 rows over wci_fft, wci_env, wci_feat, wci_pdm, wci_fe, wci_sel, wci_map,
wci_stim and wci_link. The second draw took 8 rows over wci_tree, wci_arb and wci_ctl once their unit
tests passed.

Neither of these two draws was committed before its first run. The first mutant runs began 86 s before
the table of the first draw was committed, and the rows of the second draw were run before their
commit. The table was not changed between its writing and its commit in either case. Every later draw
is committed before any of its rows is run.

Rows m14 and m15 of wci_map left the table when its record path became a pipeline, because their
lines are gone. A third draw took two rows for wci_map on the pipelined RTL (m31 and m32), one control
and one datapath, so the table again holds 30 rows. A trial draw on the first pipelined version, which
was neither committed nor run, fell on two lines that fed only assertions. Those lines were then moved
into the simulation-only block beside the assertions they feed, where the other units keep theirs,
and the committed rows were drawn on that version.

Row m18 of wci_stim left the table when the record path of wci_stim was rebuilt, because its line is
gone. A fourth draw, ``draw.py --units stim --rows 1`` on the rebuilt RTL, took one datapath row (m33),
so the table again holds 30 rows with 15 control rows. The draw was first printed with ``--dry-run``,
which gave the same row, and the row was committed before it was run. The old text of m17 appears twice
in the rebuilt checker, so the run could not place the row by its text. Its line number was set to 154,
where the same statement moves the checker's previous pulse back at a window, as on the line it was
drawn from.

A fifth draw for bilateral synchronization, ``draw.py --units bil ctl stim sel --rows 16 --changed-since
6e8d844`` (6e8d844 is the last commit of release 1.0), took 12 rows for wci_bil, 3 for wci_ctl and 1 for
wci_stim (m34 to m49, 8 control rows). Its candidates were 241 lines of wci_bil, 62 of wci_ctl, 23 of
wci_stim and 4 of wci_sel, so wci_sel got none. The rows were committed before any of them was run. The
new live registers of wci_ctl moved the statement of m30 (``live_read_only = 1'b0`` in the branch of
CTRL) from line 161 to 180, and its text also stands in the branches of IRQ_STATUS and IRQ_ENABLE, so the
run could not place the row by its text and reported its line as gone. Its line number was set to 180,
and m30 was run there alone and killed.

The reset values of wci_bil were later written once for each state block, as one reset constant of a
packed struct, which removed the repeated assignments of the role-change branches. The old text of m35,
m37, m41, m43 and m44 went with them, so these five rows left the table, among them the survivor m44. A
sixth draw, ``draw.py --units bil ctl --rows 5 --changed-since 7e4e171`` (7e4e171 is the last commit
before the change), took five rows for wci_bil (m50 to m54, 2 control rows) from 96 candidate lines. The
changed lines of wci_ctl are port connections of the new synchronizer instances and gave no candidate.
The rows were committed before any of them was run. ``dv/mutants/run.py --units bil ctl`` then killed
every row of the two units but the waived m29.

A seventh draw for the settle window of the lock rule, ``draw.py --units bil --rows 2 --changed-since
563d4d7`` (563d4d7 is the last commit before the change), took m55 (control) and m56 from 7 candidate
lines. The rows were committed before any of them was run, and both were killed.

An eighth draw for the hybrid acoustic output, ``draw.py --units aco fe ctl --rows 12 --changed-since
da1369c`` (da1369c is the last commit before the feature), took eleven rows for wci_aco and one for
wci_ctl (m57 to m68, 6 control rows). Its candidates were 243 lines of wci_aco, 22 of wci_ctl and 8 of
wci_fe, so wci_fe got none. The rows were committed before any of them was run.
``dv/mutants/run.py --units aco ctl`` then killed every row of the draw but three:

* m58 runs the generate loop of the pending gain rows one row past the table. Verilator builds it with
  an out-of-range warning and the extra row's writes fall outside the array, but slang, which reads the
  RTL for lint, elaboration and synthesis, rejects it (index out of bounds). It does not build, so it
  left the table.
* m62 makes the fade shift clamp take 12 also when the shift equals 12, which gives the same value.
  ``dv/mutants/m62.eqy`` proves with eqy that every output of the mutated wci_aco_fade equals that of
  the original. Both waivers are taken, so m62 is listed as ``mutant-m62`` in ``dv/known_failures.txt``
  and reported as a known issue, as m32 and m33 are.
* m63 changed the reset value of a comb register of the interpolator, which the clear of every enable
  overwrites before its first use, so no test could see it. The reset was dead logic on a datapath
  register, and it was removed from the comb and integrator registers. The line is gone, so the row
  left the table.

The same change turned the line of m59 (``end else if (clear_i) begin`` of the integrators, killed in
that run) into ``if (clear_i) begin``, so m59 left the table as well. A ninth draw, ``draw.py --units aco
--rows 2 --changed-since e6d32f1`` (e6d32f1 is the commit of the eighth draw), found the two changed
lines of the interpolator, which carry the same text, and took one control row on them (m69). It was
committed before it was run, and it was killed.

The new live register of wci_ctl moved the statement of m30 from line 180 to 201, where the run could
not place it by its text, so its line number was set to 201, and it was killed there.

The registered change detection of wci_aco, its named crossover steps and its single rounded product
moved the line of m57 from 518 to 552 and that of m65 from 431 to 465. The delay compare that left
wci_aco_fade moved m61 from line 70 to 68 and m62 from 55 to 53, and the saturation function of wci_fe
moved m09 and m10, drawn at lines 204 and 208, to 239 and 243. The line numbers of these six rows were
set to the new lines, where the run found each old text. ``dv/mutants/run.py --ids m09 m10 m57 m61 m62
m65`` killed m09, m10, m57, m61 and m65 there, and m62 survived as a known issue with its proof passing.

All 58 rows build, and 29 of them are control rows. The last whole run, ``make mutants`` in the tree of a
clean-clone ``.ci/run`` after its tests, was made on the table with m59 and before the ninth draw. It
killed 52 of its 58 rows. m05 and m29 survived under their waivers, m32, m33 and m62 survived as known
issues with their proofs passing, and m59 was reported as line gone, which failed the run. On the final
table, ``make mutants`` in a clean clone killed 53 of the 58 rows, with m05 and m29 waived and m32, m33
and m62 known issues with their proofs passing, in 569 s of wall time with eight jobs. Before bilateral
synchronization, the 30 rows took 257 s on an otherwise idle machine.
Several rows were drawn on lines that later edits moved (m33 from 41 to 43, for example), and the run
places each of them by its text.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Line
     - Class
     - Old text
     - New text
     - Result
   * - m01
     - fft
     - ``wci_fft.sv:350``
     - control
     - ``.enable_i(a_read || a_write),``
     - ``.enable_i(a_read && a_write),``
     - killed
   * - m02
     - fft
     - ``wci_fft.sv:337``
     - datapath
     - ``if (stream) begin``
     - ``if (!(stream)) begin``
     - killed
   * - m03
     - env
     - ``wci_env.sv:501``
     - control
     - ``|| log_busy || snr_valid_q;``
     - ``|| log_busy && snr_valid_q;``
     - killed
   * - m04
     - env
     - ``wci_env.sv:153``
     - control
     - ``end else if (token_valid) begin``
     - ``end else if (!(token_valid)) begin``
     - killed
   * - m05
     - env
     - ``wci_env.sv:435``
     - datapath
     - ``gained = '1;``
     - ``gained = '0;``
     - survived, waived as equivalent
   * - m06
     - feat
     - ``wci_feat.sv:259``
     - datapath
     - ``feature[FEAT_ONSET] = onset_q;``
     - ``feature[FEAT_ONSET + 1] = onset_q;``
     - killed
   * - m07
     - pdm
     - ``wci_pdm.sv:278``
     - control
     - ``if (stage_q == 3'(m + 2)) begin``
     - ``if (stage_q == 3'(m - 2)) begin``
     - killed
   * - m08
     - pdm
     - ``wci_pdm.sv:283``
     - datapath
     - ``accessory_q <= accessory_on ? mixed : '0;``
     - ``accessory_q <= accessory_on ? mixed : '1;``
     - killed
   * - m09
     - fe
     - ``wci_fe.sv:239``
     - control
     - ``if (!cfg_i.agc_enable) begin``
     - ``if (cfg_i.agc_enable) begin``
     - killed
   * - m10
     - fe
     - ``wci_fe.sv:243``
     - datapath
     - ``end else if (gained < ProductW'(SampleMin)) begin``
     - ``end else if (!(gained < ProductW'(SampleMin))) begin``
     - killed
   * - m11
     - sel
     - ``wci_sel.sv:212``
     - control
     - ``alive_q <= 1'b1;``
     - ``alive_q <= 1'b0;``
     - killed
   * - m12
     - sel
     - ``wci_sel.sv:144``
     - datapath
     - ``top_n[list_q[place].channel[ChannelIndexW-1:0]] = 1'b1;``
     - ``top_n[list_q[place + 1].channel[ChannelIndexW-1:0]] = 1'b1;``
     - killed
   * - m13
     - sel
     - ``wci_sel_zc.sv:362``
     - datapath
     - ``!found_q[result_channel]) begin``
     - ``!found_q[result_channel + 1]) begin``
     - killed
   * - m16
     - stim
     - ``wci_stim.sv:445``
     - control
     - ``stimulating: cfg_i.enable && holdoff_done_q && !guard_lockout,``
     - ``stimulating: cfg_i.enable && holdoff_done_q || !guard_lockout,``
     - killed
   * - m17
     - stim
     - ``wci_stim_checker.sv:154``
     - control
     - ``if (window_i) begin``
     - ``if (!(window_i)) begin``
     - killed
   * - m19
     - stim
     - ``wci_stim_checker.sv:76``
     - datapath
     - ``.a_i      ({1'b0, record_i.code}),``
     - ``.a_i      ({1'b1, record_i.code}),``
     - killed
   * - m20
     - link
     - ``wci_link.sv:227``
     - control
     - ``if (load_record) begin``
     - ``if (!(load_record)) begin``
     - killed
   * - m21
     - link
     - ``wci_link_telemetry.sv:233``
     - control
     - ``if (command_i.clear_telemetry) failure_q <= 1'b0;``
     - ``if (command_i.clear_telemetry) failure_q <= 1'b1;``
     - killed
   * - m22
     - link
     - ``wci_link.sv:162``
     - datapath
     - ``data_q       <= 1'b0;``
     - ``data_q       <= 1'b1;``
     - killed
   * - m23
     - tree
     - ``wci_tree.sv:314``
     - control
     - ``|| (command_i.clear_image_error && image_error_q)``
     - ``&& (command_i.clear_image_error && image_error_q)``
     - killed
   * - m24
     - tree
     - ``wci_tree.sv:265``
     - datapath
     - ``error_any_q <= |engine_error;``
     - ``error_any_q <= &engine_error;``
     - killed
   * - m25
     - arb
     - ``wci_arb.sv:206``
     - control
     - ``pending_d = 1'b0;``
     - ``pending_d = 1'b1;``
     - killed
   * - m26
     - arb
     - ``wci_arb.sv:253``
     - datapath
     - ``voted_q <= 1'b0;``
     - ``voted_q <= 1'b1;``
     - killed
   * - m27
     - ctl
     - ``wci_ctl.sv:227``
     - control
     - ``assign response_ack[unit]  = cfg_rsp_i[unit].ack;``
     - ``assign response_ack[unit]  = cfg_rsp_i[unit + 1].ack;``
     - killed
   * - m28
     - ctl
     - ``wci_ctl_regs.sv:350``
     - control
     - ``command_d.swap_request = write_byte0[CtrlSwap];``
     - ``command_d.swap_request = write_byte0[CtrlSwap + 1];``
     - killed
   * - m29
     - ctl
     - ``wci_ctl.sv:263``
     - datapath
     - ``status_o             = '0;``
     - ``status_o             = '1;``
     - survived, waived as equivalent
   * - m30
     - ctl
     - ``wci_ctl_regs.sv:180``
     - datapath
     - ``live_read_only = 1'b0;``
     - ``live_read_only = 1'b1;``
     - killed

   * - m31
     - map
     - ``wci_map.sv:496``
     - control
     - ``assign busy_o = !alive_q || sel_i.valid || intake_valid_q || stage_valid_q != '0 ||``
     - ``assign busy_o = !alive_q || sel_i.valid || intake_valid_q || stage_valid_q != '1 ||``
     - killed
   * - m32
     - map
     - ``wci_map.sv:446``
     - datapath
     - ``for (int entry = 0; entry < RingDepth; entry++) begin``
     - ``for (int entry = 0; entry <= RingDepth; entry++) begin``
     - survived, equivalent, known issue
   * - m33
     - stim
     - ``wci_stim.sv:41``
     - datapath
     - ``assign spacing = cfg_i.spacing < 8'(SPACING_MIN_TICKS) ? 8'(SPACING_MIN_TICKS) : cfg_i.spacing;``
     - ``assign spacing = cfg_i.spacing <= 8'(SPACING_MIN_TICKS) ? 8'(SPACING_MIN_TICKS) : cfg_i.spacing;``
     - survived, equivalent, known issue
   * - m34
     - bil
     - ``wci_bil.sv:663``
     - control
     - ``end else if (tx_index_next >= CountW'(BIL_SYNC_BITS + BIL_PAYLOAD_BITS)) begin``
     - ``end else if (tx_index_next >= CountW'(BIL_SYNC_BITS - BIL_PAYLOAD_BITS)) begin``
     - killed
   * - m36
     - bil
     - ``wci_bil.sv:251``
     - control
     - ``if (rx_index >= CountW'(BIL_SYNC_BITS)``
     - ``if (rx_index > CountW'(BIL_SYNC_BITS)``
     - killed
   * - m38
     - bil
     - ``wci_bil.sv:477``
     - control
     - ``if (tick_i.sample && follower) begin``
     - ``if (!(tick_i.sample && follower)) begin``
     - killed
   * - m39
     - bil
     - ``wci_bil.sv:211``
     - control
     - ``assign timestamp = rx_bit && rx_index == CountW'(BIL_SYNC_BITS - 1);``
     - ``assign timestamp = rx_bit && rx_index == CountW'(BIL_SYNC_BITS + 1);``
     - killed
   * - m40
     - bil
     - ``wci_bil.sv:611``
     - datapath
     - ``end else if (send) begin``
     - ``end else if (!(send)) begin``
     - killed
   * - m42
     - bil
     - ``wci_bil.sv:221``
     - datapath
     - ``end else if (rx_bit) begin``
     - ``end else if (!(rx_bit)) begin``
     - killed
   * - m45
     - bil
     - ``wci_bil.sv:246``
     - datapath
     - ``if (rx_index == '0) begin``
     - ``if (!(rx_index == '0)) begin``
     - killed
   * - m46
     - ctl
     - ``wci_ctl_regs.sv:423``
     - control
     - ``discard_count_q != '1);``
     - ``discard_count_q != '0);``
     - killed
   * - m47
     - ctl
     - ``wci_ctl_timebase.sv:82``
     - control
     - ``assign coarse_last = slot_q && !coarse_held_q;``
     - ``assign coarse_last = slot_q && coarse_held_q;``
     - killed
   * - m48
     - ctl
     - ``wci_ctl_timebase.sv:121``
     - datapath
     - ``end else if (cycle_d == '0) begin``
     - ``end else if (!(cycle_d == '0)) begin``
     - killed
   * - m49
     - stim
     - ``wci_stim_checker.sv:160``
     - datapath
     - ``prev_start_q <= prev_start_q - time_t'(step_ticks_q);``
     - ``prev_start_q <= prev_start_q + time_t'(step_ticks_q);``
     - killed
   * - m50
     - bil
     - ``wci_bil.sv:227``
     - control
     - ``end else if (burst_q.open && tick_i.link_bit) begin``
     - ``end else if (!(burst_q.open && tick_i.link_bit)) begin``
     - killed
   * - m51
     - bil
     - ``wci_bil.sv:560``
     - control
     - ``if (opportunity) schedule_d.sent_last = send;``
     - ``if (!(opportunity)) schedule_d.sent_last = send;``
     - killed
   * - m52
     - bil
     - ``wci_bil.sv:631``
     - datapath
     - ``tx_d.data = tx_crc_q[15];``
     - ``tx_d.data = tx_crc_q[15 + 1];``
     - killed
   * - m53
     - bil
     - ``wci_bil.sv:688``
     - datapath
     - ``|| peer_q.conflict_event || peer_q.mismatch_event || peer_q.discard_event;``
     - ``|| peer_q.conflict_event && peer_q.mismatch_event || peer_q.discard_event;``
     - killed
   * - m54
     - bil
     - ``wci_bil.sv:376``
     - datapath
     - ``loop_d.shift = loop_q.shift - 1'b1;``
     - ``loop_d.shift = loop_q.shift - 1'b0;``
     - killed
   * - m55
     - bil
     - ``wci_bil.sv:342``
     - control
     - ``assign run_next   = !run_counts ? '0 : loop_q.run == '1 ? loop_q.run : loop_q.run + 1'b1;``
     - ``assign run_next   = run_counts ? '0 : loop_q.run == '1 ? loop_q.run : loop_q.run + 1'b1;``
     - killed
   * - m56
     - bil
     - ``wci_bil.sv:339``
     - datapath
     - ``assign magnitude  = loop_q.phase < 0 ? -loop_q.phase : loop_q.phase;``
     - ``assign magnitude  = loop_q.phase < 0 ? +loop_q.phase : loop_q.phase;``
     - killed
   * - m57
     - aco
     - ``wci_aco.sv:552``
     - control
     - ``(state != ACO_OFF && (tick_i.pdm || tick_i.commit)) ||``
     - ``(state != ACO_OFF && (tick_i.pdm || tick_i.commit)) &&``
     - killed
   * - m60
     - aco
     - ``wci_aco_output.sv:128``
     - control
     - ``overload_q <= 1'b0;``
     - ``overload_q <= 1'b1;``
     - killed
   * - m61
     - aco
     - ``wci_aco_fade.sv:68``
     - control
     - ``clear_o  = 1'b0;``
     - ``clear_o  = 1'b1;``
     - killed
   * - m62
     - aco
     - ``wci_aco_fade.sv:53``
     - datapath
     - ``assign shift     = (fade_shift_i > 4'(FadeShiftMax)) ? 4'(FadeShiftMax) : fade_shift_i;``
     - ``assign shift     = (fade_shift_i >= 4'(FadeShiftMax)) ? 4'(FadeShiftMax) : fade_shift_i;``
     - survived, equivalent, known issue
   * - m64
     - aco
     - ``wci_aco_level.sv:109``
     - datapath
     - ``for (int index = 1; index < EnvelopeW; index++) begin``
     - ``for (int index = 1; index <= EnvelopeW; index++) begin``
     - killed
   * - m65
     - aco
     - ``wci_aco.sv:465``
     - datapath
     - ``write_addr_q <= write_addr_q + 1'b1;``
     - ``write_addr_q <= write_addr_q + 1'b0;``
     - killed
   * - m66
     - aco
     - ``wci_aco_output.sv:52``
     - datapath
     - ``comb2_prev_q  <= '0;``
     - ``comb2_prev_q  <= '1;``
     - killed
   * - m67
     - aco
     - ``wci_aco_output.sv:50``
     - datapath
     - ``sample_prev_q <= '0;``
     - ``sample_prev_q <= '1;``
     - killed
   * - m68
     - ctl
     - ``wci_ctl_regs.sv:463``
     - control
     - ``aco_overload_d = 1'b1;``
     - ``aco_overload_d = 1'b0;``
     - killed
   * - m69
     - aco
     - ``wci_aco_output.sv:66``
     - control
     - ``if (clear_i) begin``
     - ``if (!(clear_i)) begin``
     - killed

Row m16 survived its first run because no test looked at ``status_o.stimulating``. The wci_stim
testbench now writes ``status_o.stimulating`` and ``status_o.lockout`` near the end of every frame,
and ``stim_test.py`` compares them with the values of the reference model (enable set, hold-off
ended and no lockout).

Rows m31 and m32 both survived their first run. Row m31 keeps the wci_map clock running whenever
the product pipeline is not full. The wci_map testbench now checks the idle rule of the interface
specification, section Current mapping (wci_map), Clocking. Once no record has been offered or sent,
no table access made and no commit seen for 16 cycles, ``busy_o`` must be low. That check kills m31.

Row m32 adds a fifth pass to the loop that writes the result ring, with an index past its last entry.
The write of that pass is ignored, so the mutant is equivalent. ``dv/mutants/m32.eqy`` proves with eqy
that ``map_o`` of the mutated wci_map equals that of the original, and ``make mutants`` runs it in the
same way as the proof of m29. The two waivers allowed are taken by m05 and m29, so m32 cannot be
waived. It stays in the table as a survivor, listed as ``mutant-m32`` in ``dv/known_failures.txt``,
and ``make mutants`` reports it as a known issue instead of failing.

Row m33 makes the spacing clamp take the minimum also when the spacing equals the minimum, which
gives the same value, so the mutant is equivalent. ``dv/mutants/m33.eqy`` proves with eqy that every
output of the mutated wci_stim equals that of the original. Both waivers are taken, so m33 is listed as
``mutant-m33`` in ``dv/known_failures.txt`` and reported as a known issue, as m32 is.

Row m27 only changes the input of the assertion ``ack_without_request_a``, and it is killed by that
assertion firing in the wci_ctl unit test.

Planted fault
=============

One more deliberate test bug was written by hand, outside the drawn table, to show that the checker of
wci_stim sees a record that the record FIFO repeats. It is applied to a copy of the repository in the
same way as a row and is never part of the product.

.. list-table::
   :header-rows: 1

   * - File
     - Old text
     - New text
     - Effect
   * - ``rtl/stim/wci_stim_fifo.sv``
     - ``load[i] = used_q[i+1];``
     - ``load[i] = 1'b0;``
     - A pop with two records queued leaves the head in place, so the popped record is offered again
       and the one behind it is lost. Only the record FIFO, with two entries, has such a pop.

``make test-stim`` in the copy fails. In the first stimulating frame of the inphase case (large build)
the first two records pass, and the checker replaces each of the seven repeated records that follow by
a record without a pulse and raises ``violation_event`` for each. The repeats also cost the frame its
terminator, so the frame was still open at the next boundary, where the testbench stopped.

Two top-level tests of the large build were also run on the copy, each with ``TOP_BATCH=0`` on its own
simulation. Both pass on the unmodified design.

.. list-table::
   :header-rows: 1

   * - Test
     - Result on the copy
     - ``violation_event``
     - Implant model
   * - ``test-top-e2e-hop16``
     - Fails in six checks, stim among them with 13 mismatches. The first stim mismatch is a
       ``violation_event`` at cycle 225,196 that the scheduler model does not expect, and the next are
       pulse records without a pulse where the model has the records of electrodes 7, 8, 9 and 14.
     - Raised six times between cycles 225,196 and 226,488, in the third frame, after the records of
       electrodes 4, 5 and 6 had passed.
     - No rule break. It received 3 frames with 3 records, none of them bad.
   * - ``test-top-stim-worst-frame``
     - Passes. The port trace, the link log and the monitor log are identical to those of the
       unmodified design.
     - Raised 130 times, as on the unmodified design.
     - No rule break, 48 frames with 17 records as on the unmodified design.

In ``test-top-e2e-hop16`` wci_stim again never offered the terminator of the frame. wci_link closed
the frame near cycle 227,767 with the three records it had, and its ``underrun_a`` assertion fired. No
later frame was sent, the remaining 70 frames were dropped, and from near cycle 412,547 on the
``frame_overrun_a`` assertion of wci_fft failed once a frame. The checker replaced every repeated
record by a record without a pulse, so the implant model never saw an overlap and does not catch the
fault on its own. The other top-level tests and the small build were not run on the copy.

A second deliberate test bug shows that the activity check sees a row gate that follows its unit
clock. It was applied with sed to a copy of the repository in ``/tmp`` and is never part of the
product.

.. list-table::
   :header-rows: 1

   * - File
     - Old text
     - New text
     - Effect
   * - ``rtl/map/wci_map_table.sv``
     - ``.enable_i     (write && electrode_hit && address_row == RowIndexW'(channel)),``
     - ``.enable_i     (1'b1),``
     - The gate of every electrode map row opens at each edge of the wci_map unit clock, so the row
       loads the write data bus whenever the unit is clocked.

``make test-top-activity TOP_BATCH=0`` in the copy fails. Each of the 22 electrode map rows took 2,832
edges in the window, as many as the unit clock of wci_map, and the activity check reports every row as
a gate that a window without writes or commits must not clock. The probed figure rose only from
1.5972 % to 1.5975 %, because the electrode map holds 110 flops, so the fault is caught by the
expectation for each gate and not by the 8 % bound. The map check also failed with 697 mismatches,
from records whose electrode came from the overwritten rows. No other test was run on the copy.

Waivers
=======

.. list-table::
   :header-rows: 1

   * - Row
     - Reason
     - Proof
   * - m05
     - The upper clamp of the gained level cannot be taken when the result is stored. Every entry of
       the gain table is 0 or negative, and a level is at most 4,095, so ``gained_wide`` exceeds
       4,095 only from an unloaded gain register. The queue is written only in the cycle after the
       gain register was loaded from the table, and ``gained`` has no other use.
     - ``dv/mutants/m05.sby`` proves by k-induction on wci_env that the clamp is never taken in a
       cycle that writes the queue, and covers such a cycle. The band table is cut out of the model,
       so the levels are unconstrained.
   * - m29
     - The default assignment of ``status_o`` is dead code. Every field of ``wci_status_t`` is
       assigned again in the same block, so the default never reaches the port.
     - ``dv/mutants/m29.eqy`` proves with eqy that ``status_o`` of the mutated wci_ctl equals that of
       the original. The other outputs are removed before the comparison to keep the run short,
       because the mutated line drives ``status_o`` alone. A comparison of all outputs was also run
       once and passed.
