Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses
found by tests, probes and reading. The test runner reads the first section: a test named there
is still run, reported as known-failing, and fails the run if it starts to pass.

Failing tests
-------------

None.

Missed targets
--------------

- Decoder window overhead. A lane needs 104 cycles from its last accepted step to its last
  extrinsic value, against the 64 cycles the schedule allows per block (unit test ``dec-sim``).
  The 8-iteration and 5-iteration cycle targets are still met (see the README).
- Timing. ``make synth`` meets 3.0 ns at the slow corner only by the synthesis tool's estimate of
  the layout. Each of the eight units meets it, and the fast corner, in its own layout with the
  boundary budgets of ``syn/unit.sdc`` (README), but the paths between the units are timed only by
  those budgets, because the assembled block has not been timed on the current layouts.
- Equivalence of the routed netlists. Each routed unit is proved equal to its RTL, but
  only without the checker's control rule, so glitches on the clock and the resets of the routed
  netlists are not checked. The rule refuses the stage-2 flops of ``pfd_rst_local``, which are
  alike by design, because the checker pairs them all with one register of the reference
  (``tools/README.rst``).
- Verilator tests start from zeros. With random initial values (``+verilator+rand+reset+2``),
  65 of the top-level tests and the unit tests of ``pfd_fft``, ``pfd_map`` and ``pfd_dec`` stopped
  at their first clock edge in a run of ``.ci/run``, on ``release_after_two_edges`` of
  ``pfd_rst_local_checker`` or a testbench's check of the outputs in reset. A copy of a unit's local
  reset that starts low sees no falling edge in a two-state simulation, so the flops behind it keep
  their random values until that edge. The Verilator runs now start from zeros, and the check of
  the start from unknown values rests on the four-state simulator, which runs every test, and on
  ``make gate-xstart``.

- CI time. The last run of ``.ci/run`` on a clean clone passed in about 61 minutes on an idle
  machine, against an aim of 30 minutes. Its test lane took 3,322 s, and the lint, elaboration,
  gate-level, mutant and proof lanes 240, 2, 598, 446 and 1,058 s beside it.

Features not yet built
----------------------

None.

Weaknesses
----------

- The layout report's checks of clock nets, of ports without both delays and of constraint
  warnings have run on the layouts of ``pfd_ctl``, ``pfd_sch``, ``pfd_ic``, ``pfd_fft`` and
  ``pfd_dec`` only. The layouts of ``pfd_slv``, ``pfd_map`` and ``pfd_ilv`` were reported before
  those checks existed, on signal nets and slack, and ``pfd_map`` and ``pfd_ilv`` were not laid out
  again after the changes to the other units.
- The boundary budgets of ``syn/unit.sdc`` take the clock at the unit's local reset flop as the
  time at which the flops of both units see the edge, so the assembled block needs a top-level
  clock tree that delivers the edge to those flops of every unit at the same time (UB-1). No such
  tree has been built. ``make pnr-assembled`` models it by delaying each laid-out unit's clock port,
  times the paths between laid-out units only, and gives the nets between units no delay, so it
  does not use the 100 ps wire budget of each crossing (UB-2). It was last run when five units had
  a layout, before the changes to ``pfd_ctl``, ``pfd_sch`` and ``pfd_dec``, and met at both corners
  then.
- ``top-reset-short-pulse`` applies its pulses while the ports are idle, because several testbench
  models clear their state only when they sample ``rst_n`` low. A pulse between two edges in
  mid-traffic is not tested, and the reset checkers do not judge the first edge after time zero.
- The runt pulse that the registered ``irq`` removes cannot be seen in a zero-delay simulation, so
  ``top-irq-timing`` checks the one-cycle delay of ``irq`` and not the absence of the pulse.
- The gate-level test of the synthesized netlist (``make gate-sim``) runs one short case, with the
  checks at the ports and the comparison with the model only, because the bound checkers and the
  unit taps cannot reach into the flat netlist. It runs with zero delay, so it shows neither timing
  faults nor hazards on the asynchronous reset.
- The completion bound is proved step by step at reduced sizes. The proof asserts each step bound
  and the counts that the bound multiplies, and the sum ``T`` follows from them, because the proof
  does not close on one counter over a whole job (``formal/README.rst``). The bound is loose, 228,805
  cycles for 8 users at 8 iterations against 66,275 measured, because it takes the latencies one
  after the other.
- The engines' latency bounds are assumptions of that proof and hold by simulation only. Cycles
  in which any permutation bank is held are not counted, also when the job does not use that bank,
  so a hold lengthens the bound of every job processed beside it.
- The inverse transform's output shift assumes the growth of a random spectrum. A spectrum
  concentrated on a few bins saturates, and every saturated output is counted in CNT_SAT.
- ``pfd_dec`` is about 740,000 cells when synthesized alone, most of it in the add-compare-select
  units and the output trees of the 16 code-symbol a posteriori values, and its hard-decision
  buffers sit in flops (under the 4,096-bit macro threshold).
- The 16 symbol metrics of a 16-QAM detector output are formed in the branch-metric stage of
  ``pfd_dec`` from the two values ``MI`` and ``MQ`` that ``pfd_map`` writes, rather than in
  ``pfd_map``, so that the metric buffers keep their QPSK size.
- A permutation bank rebuild takes 4,356 cycles for a bit table (2,180 for a symbol table), and jobs
  that name the bank wait that long. A rebuild that fails its check leaves the bank's words wrong
  with good parity: jobs pushed later are INVALID, and jobs already queued end PARITY through the
  invalid-bank rule.
- Descriptor validation reads the banks' valid flags of the cycle before the push, so a push in the
  first cycle after a commit ends is INVALID.
- A job that names a bank whose commit is pending or building waits for the build, so a commit
  that waits behind a rebuild of another bank and then behind a rebuild of its own bank delays it by
  up to about three build times. A commit in turn waits for
  a lane or gather that still reads its bank. The banks proof shows that no stream starts on a bank
  with a commit pending or building and that no build starts on a bank that a stream reads, with no
  assumption on when the commit arrives.
- The queue proof's prove task is a single induction query of 35 to 50 s of processor time, so its
  run time grows with the load of the machine. Beside one other proof it took 39 s at a load average
  of about 11 and 82 s at about 25, and in a run of ``make -j2 formal`` at about 22 it took 76 s
  (``formal/README.rst``). Before its strengthening was changed it took 461 s beside the other
  proofs at a load average of about 30. CI gives every proof 1,500 s.
- The binder's prove task (property-directed reachability) took 582 s beside the other proofs at a
  load average of about 30, and once reached the 600 s limit of a run alone. Run alone on a
  lighter load it passed in 254 s and 281 s. CI gives every proof 1,500 s, because the proofs
  share the machine with the tests and the mutants there.
- M14, M18 and M25 of ``pfd_sch`` are proved equal to the original by miters of ``pfd_sch_spectra``
  and ``pfd_sch_seq`` under assumptions on their inputs (``formal/README.rst``). Each assumption is
  also an assertion of the ``pfd_sch`` checker in every top-level simulation, but the proofs also
  take unreset registers as equal in both copies and cut the RAMs, so that the copies read equal
  data for equal requests. The ``pfd_sch_seq`` harness lists every port and register of the three
  modules it reads, so a change there makes the rows undecided, which fails ``make mutants``, until
  the harness follows.
- ``sch-spectra-sim``, which shows the ``pfd_sch`` checker's read-before-write assertion firing on
  M14 under a forward engine that pauses, runs in the first simulator only, because it switches
  assertions off by scope, which Verilator applies to every assertion.
- ``pfd_ic`` has no unit testbench, so its flush is exercised only by the top-level flush tests.
  The unit tests of ``pfd_fft``, ``pfd_slv``, ``pfd_map`` and ``pfd_dec`` each flush in mid-traffic
  and compare the work that follows with the model.
- A job flushed by the processing watchdog retires only after its packet in flight has left on
  ``m_axis_bits``, because a started packet must end with ``tlast``. While ``m_axis_bits`` stays
  stalled, the job does not retire and the next job waits.
- The flush after a processing watchdog expiry does not reach the bit packer, because a packet in
  flight must end with ``tlast``. A packer that is itself stuck keeps ``dec_bits_idle`` low, so the
  flush waits for it and only reset recovers the block (review finding FL-3).
- The fail proof shows the flush sequence of ``pfd_sch`` (its length, its start after
  ``dec_bits_idle``, one retirement per flushed job with its first failure, within 16 cycles of
  the expiry when no packet is pending or in flight), but it leaves the processing inputs free, so
  that no request or beat of the flushed job follows the expiry is checked by the ``pfd_sch``
  checker in simulation only.
- An abort reaches ``pfd_sch_seq`` one cycle after ``pfd_sch_jobs`` records it, so a processed job
  that finishes in that cycle retires OK or CRC although the abort named it. The fail proof states
  this exception (``formal/README.rst``).
- The queue's pick of the next live job (a rotate and priority pick over 16 entries in one cycle)
  is not registered, and its timing has been checked only by synthesis of the whole block.
