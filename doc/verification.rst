Verification
============

Every unit but the reset synchronizer has a testbench (the preamble table
RAM is tested inside the register file's), and the whole block is tested
through its ports by the top-level testbench in ``dv/tb``. All of them are
self-checking against the Python reference model or against behavioural
models written from the specification, run with the bound checkers on, and
end with ``PASS: <test>`` or ``FAIL: <test> <reason>``. ``make test`` runs
them all, and ``make coverage`` runs most of them again with coverage
enabled and checks the result against the targets below.

Unit tests
----------

========================== ======================= ==================================================================================
Testbench                  Builds                  Covers
========================== ======================= ==================================================================================
``tb_fmg_ingress``         8/12, 32/16, 1/14       rounding, input FIFOs, overflow, disabled streams, bad TIDs, reset in traffic
``tb_fmg_history``         8/12, 32/16, 1/16       slot reads and writes, the two readers held until granted, reset in traffic
``tb_fmg_stream_sched``    8, 32, 1 streams        slot round, taps, the stream state machine, restarts, stale decisions, search in TRACK
``tb_fmg_correlator``      32 streams              running sums and plateau search against ``corr_reference.py``
``tb_fmg_cfo``             fixed                   CFO angle against a floating-point estimate, request queue
``tb_fmg_nco_lane``        fixed                   derotation within 1 LSB of the exact rotation, random and every 2^-16 turn
``tb_fmg_fine_timing``     32 streams              decisions against ``ft_model.py``, far paths, starts lost or before sample 0, stale jobs, E = 0 to 48, 310 cycles a job
``tb_fmg_ft_decide``       fixed                   fraction, metric level, times and the late flag
``tb_fmg_fft``             fixed                   forward and inverse windows against NumPy, gaps between windows, reset at a window
``tb_fmg_win_reader``      4 streams               window launch, eviction, window gain, slips and ignored slips, stale windows
``tb_fmg_chan_est``        16 streams              estimate, equalizer and reliability against ``chan_vectors.py``, slips
``tb_fmg_chan_rotate``     fixed                   the rotation CORDIC bit-exact against ``rotate_vectors.py``
``tb_fmg_chan_pilot``      4 streams               ``busy`` to each done, one done a start, zero window, drift step against the angle
``tb_fmg_out_buf``         32 streams              record FIFO, drops, FRAME release order, backpressure, records of a replaced frame
``tb_fmg_regs``            1, 8, 32 streams        register map, access errors, counter drains and wait states, interrupts, preamble table
``tb_fmg_ram``             fixed                   both RAM wrappers built with the ASAP7 macros against their behavioural builds
========================== ======================= ==================================================================================

The builds column gives ``NUM_STREAMS`` and, where it matters,
``SAMPLE_W``. A unit without either parameter has one fixed build. Each unit
directory has a ``run.sh`` with the file list and seeds.

``tb_fmg_ram`` puts two copies of each wrapper side by side in one
simulation, the second preprocessed with ``FMG_ASAP7_MACROS`` and renamed,
and drives both with the same random reads, writes, idle runs and reads of
the address just written, from a fixed seed for each shape. It covers every
macro kind either wrapper can choose, alone and tiled in width and depth,
most with a padded last column, the single-port shapes with ``HOLD_READ`` on
and off, the smallest macro size (4,097 bits) and a shape just below it.
The read data of both copies is compared with the test's own copy of the
contents in the cycle after each read and, where the wrapper holds it, in
every later cycle up to the next read. A read on the two-port wrapper of
the address being written returns the old word. Probes bound into the macro
models count the tiles each copy places, so a wrong kind or tiling fails
too. The single-port kind 64x256 is never chosen (64x21 tiles any shape in
less area) and has no shape here.

Top-level tests
---------------

The top-level tests and what each one covers are listed in the
top-level testbench's README ("Tests"), with the checks that every run
makes. They run from ``dv/tb/tests.txt`` on the 1, 8 and 32-stream builds
and the 12-bit build.

The ``queue_*`` tests aim at a stream that is decided again while its FRAME
waits. Their preamble-only frames start 2 to 20 samples after the previous
frame's search sample, so each decision comes before the previous FRAME's
release, and with ``tready`` high every FRAME must still leave on its own
release cycle. Under a stall over every release no FRAME may be lost, each
frame's SYMBOL records must follow its own FRAME and STALLED must match the
records. A frame decided while four FRAMEs of its stream wait must replace
the newest of them, which DROPPED and the later ``frame`` fields count. The
scoreboard checks the order of held FRAMEs in every test.

The ``replace_order`` tests aim at a SYMBOL record of a replaced frame that
is still on its way when the new frame's FRAME goes out. Every decision in
them is late, so its FRAME falls due two cycles after it. At 0.5 Msps the
rate makes it late, and at 3.3 Msps the first path, found 164 samples
ahead of the echo, moves the last section-B sample that far forward. The
second preamble is placed so that the last sample of one of the first
frame's windows (symbol 6 at 0.5 Msps, symbol 4 at 3.3 Msps) posts the
second frame's job. The window has started, but its record reaches the
output buffer after the new FRAME is shown, so the buffer must discard it.
The scoreboard fails any SYMBOL record whose frame count differs from the
FRAME ahead of it, and the model marks the record optional.

Coverage
--------

``make coverage`` (``dv/coverage/run.sh``) builds every unit testbench and
the top-level testbench with ``--coverage-line --coverage-user``, runs them
into ``build/cov``, merges the data with ``verilator_coverage`` and prints
the figures and the least covered files. Only files in ``rtl/`` count, and
the ``*_checker.sv`` files are left out because they are not design. The
figures are Verilator's points: a line point is a block of statements and a
branch point is one arm of an ``if``, a ``case`` or a ``?:``. A point counts
as hit when any instance of its module hits it in any test, so a module
used at several sizes is judged on its source.

The target fails when:

* line or branch coverage is below 90%,
* a cover point below is never hit,
* a test fails or a build breaks, because its coverage would be lost
  silently,
* an exclusion matches no point any more.

An accepted shortfall goes in ``dv/coverage/known_shortfalls.txt``
with its reason, and a failing test already listed in
``dv/known_failures.txt`` is reported without failing the target. Note that
a run that fails adds no coverage. Verilator writes the data only at
``$finish``, and we delete it for a run that failed anyway. The front
testbenches (ingress, history, scheduler) end through ``exit()``, so their
coverage builds link ``dv/coverage/exit_hook.cpp``, which writes the data
before the process ends.

The run covers the unit tests, the top-level tests of the 1 and 8-stream
builds in ``dv/tb/tests.txt`` and our own top-level runs in
``dv/coverage/tests/tests.txt``. It leaves out the rotation CORDIC, pilot
tracker and RAM wrapper tests and the fine-timing far-path, aligned and
early-reach sweep cases, so their units are covered by the other tests
only. Our own runs reuse the top-level testbench as it is, with other
plusargs. At present there is one, ``long_stalls_prefixes``, which stalls
the sink on the four-prefix case until records are dropped and windows
evicted. We leave out the 32-stream tests and ``narrow``, because each
needs a build of its own, so the run fits in about 15 minutes on four
cores.
``COV_TOP_CONFIGS="s1 s8 s32 s8w12"`` adds them, and ``COV_TOP_TESTS``
picks top-level tests by name.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line with
its reason. There are five kinds:

* the two generated tables (the sine ROM and the FFT twiddle ROM), which
  are read in full but would otherwise make up more than half of the line
  points,
* constant functions that run only at elaboration (the RAM macro tiling,
  the reciprocal seed table and the rotation CORDIC's stage widths),
* functions whose ``if`` or ``case`` arms end in ``return``. Verilator 5.052
  never counts such an arm, and a small example that takes every arm reads
  zero on each of them. These functions (mostly saturation) are checked by
  their unit tests instead,
* default arms of state registers whose enum values are all decoded,
* conditions that are constant in every shipped build (a guard for an APB
  address wider than 16 bits, and padding in the window selection tree for
  a key count that is not a multiple of 16).

Cover points
------------

The cover points are ``cover property`` statements in
``dv/coverage/fmg_cover_points.sv``, bound into the design by ``bind``
statements, so the shipped RTL is untouched. Verilator's
``get_coverage()`` returns 0, so ``dv/coverage/report.py`` reads the hit
counts from the merged coverage data. A point bound into a unit is hit by
either its unit test or a top-level test.

============================= ====================== ==================================================================
Cover point                   Bound into             Event
============================= ====================== ==================================================================
``enter_<state>``             ``fmg_stream_sched``   a stream enters IDLE, SEARCH, PLATEAU, WAIT_B, JOB or TRACK
``restart_in_<state>``        ``fmg_stream_sched``   a restart (or an enable from IDLE) is applied in each state
``sample_flushed``            ``fmg_stream_sched``   a queued sample of a disabled stream is discarded
``false_plateau``             ``fmg_stream_sched``   a plateau runs too long and the stream searches again
``stale_decision_at_stream``  ``fmg_stream_sched``   a decision of an old epoch reaches the stream
``search_at_sample``          ``fmg_stream_sched``   a tracking stream switches to SEARCH at its frame's search sample
``search_late``               ``fmg_stream_sched``   a tracking stream switches to SEARCH after that sample (late read)
``found_cp_<prefix>``         ``fmg_fine_timing``    a frame is found with each of the four prefixes
``decision_not_found``        ``fmg_fine_timing``    a job ends without a frame
``late_decision``             ``fmg_fine_timing``    a decision is released late
``stale_job_taken``           ``fmg_fine_timing``    a queued job of an old epoch is discarded when taken
``stale_decision_dropped``    ``fmg_fine_timing``    a decision in flight is discarded after a restart
``stale_both_in_one_cycle``   ``fmg_fine_timing``    both stale events in one cycle, so one count is held over
``slip_later_taken``          ``fmg_win_reader``     a later slip is applied to the next window
``slip_earlier_taken``        ``fmg_win_reader``     an earlier slip is applied to the next window
``stale_slip``                ``fmg_win_reader``     a slip of an old epoch is discarded
``stale_window_discarded``    ``fmg_win_reader``     a buffered window of an old epoch is discarded
``stale_list_scanned``        ``fmg_win_reader``     a stale window list is dropped by the scan
``slip_later_posted``         ``fmg_chan_est``       the pilots call a later slip
``slip_earlier_posted``       ``fmg_chan_est``       the pilots call an earlier slip
``stale_token_at_estimator``  ``fmg_chan_est``       an estimator token of an old epoch is discarded
``record_dropped_full``       ``fmg_out_buf``        a SYMBOL record is dropped because the FIFO is full
``stale_record_at_input``     ``fmg_out_buf``        a SYMBOL record of an old epoch is dropped at its header
``stale_header_scanned``      ``fmg_out_buf``        a pending FRAME header of an old epoch is dropped
``record_stalled``            ``fmg_out_buf``        the sink stalls inside a SYMBOL record
``frame_inside_other_record`` ``fmg_out_buf``        a FRAME header leaves between two beats of another stream's record
``two_frames_due``            ``fmg_out_buf``        two FRAME headers are due in the same cycle
``count_<counter>``           ``fmg_ofdmrx``         each of the 13 counters gets an event in a top-level run
``apb_error``                 ``fmg_ofdmrx``         an APB access ends with ``pslverr``
``bad_tid_seen``              ``fmg_ofdmrx``         a beat arrives with a TID at or above ``NUM_STREAMS``
============================= ====================== ==================================================================

Results
-------

The last ``make coverage``, run by ``.ci/run`` on this tree, gave these
figures, and its runs took 224 s. An earlier run took about 8 minutes from an empty ``build/cov``
inside a CI run on an eight-core machine.

=================== ====================== =============================================
Measure             Result                 Target
=================== ====================== =============================================
line coverage       97.9% (714 of 729)     90%
branch coverage     99.1% (1,346 of 1,358) 90%
cover points        55 of 55 hit           all
runs                90 passed, 0 failed    all pass
=================== ====================== =============================================

The coverage runs use the 1- and 8-stream builds, so the 32-stream tests
(``load32``, ``aligned32``, ``aligned32_far`` and ``random32``) add nothing
to these figures. ``stale_slip`` and ``stale_both_in_one_cycle`` are hit
once each. ``restart_before_slip`` reaches ``stale_slip``. It times the
restart from the SYMBOL header before the calling window, so the restart
lands while the estimator works on that window and its slip leaves with the
old epoch. The unit test ``ft_stale_both`` reaches
``stale_both_in_one_cycle`` on the whole engine. It sweeps the second
job's arrival over 24 cycles (one offset meets). The top-level tests never
meet a stale job and a stale decision in one cycle, because the ports do
not show the engine's timing closely enough to line the two up
(``restart_pair_in_job`` at delays of 0 to 300 cycles gave both in every
run from 100 cycles on, never in one cycle). The ``ft_stale`` cover in ``formal/`` shows that the engine's
control allows it.

The remaining holes are saturation, clamp and rare-case arms in the
fine-timing engine (snapshot, metric, cross-correlation search, decision
and the far-start paths of the control), the two saturation returns of the
window reader's gain shifter, and the counter unit's pending-width
functions, which run only at elaboration but have no exclusion.
``build/cov/report.txt.holes`` lists every one by file and line.

Gate-level checks
-----------------

``make gates`` takes the netlist that ``make synth`` writes for one small
build through two checks. Icarus runs ``syn/fmg_gates_reset_tb.sv`` on the
netlist with the PDK's own cell models and the macro models in
``rtl/macros``, starting with every flop and RAM word at X, and fails when
``m_axis_tvalid``, ``m_axis_tlast``, ``m_axis_tuser``, ``pready``,
``pslverr`` or ``irq`` is unknown in any cycle from the third clock edge in
reset to the 400th cycle after its release. Verilator then runs one
top-level test (``single_smoke`` by default) on the same netlist behind
``syn/fmg_ofdmrx_gates.sv``, which gives it the RTL's module name and
parameters, so the top-level testbench is used unchanged.

The netlist is the flow's own, with the hierarchy kept and the RAM macros
as black boxes that the macro models fill. For the one-stream build it is
made with::

   make synth SYN_PARAMS="NUM_STREAMS 1" SYN_VARIANT=base_s1

and ``make gates`` reads it from that run's results folder. The synthesis
takes close to two hours, so ``make gates`` does not start it. It fails
with the command above when the netlist is missing.

Both steps run outside CI. The variables are:

==================== ================= ==================================================
Variable             Default           Meaning
==================== ================= ==================================================
``GATES_STREAMS``    1                 ``NUM_STREAMS`` of the netlist
``GATES_WIDTH``      16                ``SAMPLE_W`` of the netlist
``GATES_TEST``       ``single_smoke``  top-level test, whose build in ``tests.txt`` must
                                       match the two above
``GATES_NETLIST``    ``make synth``'s  another netlist of the same build, for example
                     netlist           one made on a copy of the tree
``GATES_TIMEOUT``    3600              seconds allowed for each simulation
``GATES_JOBS``       2                 Verilator's threads and compile jobs
==================== ================= ==================================================

The top-level test runs in Verilator because Icarus 13 cannot compile it.
It rejects the packed array parameter in ``fmg_pkg`` and, in the
testbench, among others a ``foreach`` over one element of an array of
queues and an ``automatic`` variable in an ``always`` block. Icarus would
also be far too slow. On the flow's ``fmg_cfo`` netlist (19,604 cells,
``make synth SYN_TOP=fmg_cfo``) it ran 2,015 idle cycles in 18 s, where
Verilator took 0.02 s after a 30 s build in 333 MB. The reset check below
ran 416 cycles of the one-stream netlist in 412 s, load included, so the
365,000 cycles of ``single_smoke`` would take Icarus days.

For Verilator we do not use the PDK's Verilog cell models.
``syn/gates_cells.py`` writes a one-line model of every standard cell from
its Liberty function, and ``syn/gates_cells.tcl`` proves each one
equivalent in yosys to yosys's own reading of the Liberty file, flops and
latches included (192 cells). On the 8-stream output buffer netlist
(10,478 cells), Verilator took 86 s and 195 MB with these models, 101 s and
249 MB with the netlist flattened to plain gates, and 206 s and 318 MB with
the PDK's models, all with the C++ at ``-O0`` and on a loaded machine.
Icarus keeps the PDK's models, because their UDPs decide how an X passes
through a cell.

Results
~~~~~~~

The netlist is from ``make synth SYN_PARAMS="NUM_STREAMS 1"
SYN_VARIANT=base_s1`` on commit e042b71. It has 771,866 cells
(138,555 um2) by the flow's ``synth_stat`` report, and the synthesis took
1 hour 48 minutes. The checks ran with ``make gates-reset`` and ``make
gates-test GATES_JOBS=1``, with ``GATES_NETLIST`` naming that netlist, on
the loaded 8-core machine.

==================== ======================== ============= ==================================
Step                 Time                     Peak memory   Result
==================== ======================== ============= ==================================
Icarus build         213 s                    8.8 GB        compiles
Reset check          412 s for 416 cycles     3.3 GB        passes, every control output
                                                            known in all 413 cycles checked
Verilator build      stopped after 47 min     6.9 GB        did not finish
``single_smoke``     not run                                no result
==================== ======================== ============= ==================================

The top-level test has no result, so the gate-level sign-off is not
complete. The Verilator build was stopped in its inline stage, which
merges every cell instance into its parent and grows with about the
square of the number of instances. Verilator's own stage times
(``--stats``, lint only) show it: 3.3 s of 20.8 s on the ``fmg_cfo``
netlist (19,604 cells) and 47 s of 128 s on the ``fmg_correlator`` netlist
(64,194 cells, ``make synth SYN_TOP=fmg_correlator``). Carried on to
771,866 cells that is about three hours for this stage alone. With
``-fno-inline`` the time moves to the scope and link stages, which grow
the same way (190 s of 266 s on the correlator). A netlist that yosys has
flattened first, with the cells replaced by the models from
``syn/gates_cells.py``, has no instances left to inline. On the correlator
that took 43 s in yosys and 137 s in Verilator (1.5 GB) with no stage
over 11 s, so it is the way to try next. It used about 23 kB a cell,
which would be some 18 GB at this size, and yosys alone ran out of a
9 GB memory limit after 310 s while flattening the one-stream netlist, so
it needs a machine that is not shared with layout runs.

To check that the reset testbench can fail, the same Icarus setup was run
on the ``fmg_cfo`` netlist with ``sched_cfo_valid`` held at X after reset,
and ``cfo_ft_valid`` was unknown in 1,968 of 2,015 cycles. That testbench
is not kept.
