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
  the layout. ``make pnr`` has laid out ``pfd_ctl``, ``pfd_map``, ``pfd_ic`` and ``pfd_ilv``, each
  with no negative slack at either corner (README). ``pfd_fft``, ``pfd_slv`` and ``pfd_dec`` have
  not been laid out, so their timing rests on the estimate.
- Hold in the layout of ``pfd_sch``. One run of ``make pnr-sch`` missed hold on the removal checks
  of the flops reset by ``rst_n`` (review finding RS-1). Every unit now registers the reset locally
  before its logic, but ``pfd_sch`` has not been laid out again, so its hold is not known. The
  layouts of ``pfd_ctl``, ``pfd_map``, ``pfd_ic`` and ``pfd_ilv`` were also run before that
  change.
- Equivalence of the routed netlists. Only that of ``pfd_ctl`` has been proved equal to its RTL.
  The check of ``pfd_map`` ended undecided after its 1,800 s budget, with 50 compare points of
  its arithmetic open, and the others have not been run.
- Line and branch coverage. ``make coverage`` has not finished on the top-level tests, because the
  Verilator models of ``tb_top`` and ``tb_fft`` built with coverage each compile one generated file
  (about 10 MB for ``tb_top``) for over 30 CPU minutes, and the ``tb_top`` build did not finish
  within an hour on a loaded machine. The figures of ``ic``, ``ilv``, ``ctl``, ``sch`` and the top
  level are therefore unknown, the cover points of ``dv/test_plan.rst`` have not been counted, and
  coverage is not a step of CI. The unit tests alone reach 96% or more of the lines and branches of
  the modules that they build in ``fft``, ``slv``, ``map``, ``dec`` and ``common``. Of what they
  miss, the 32-bit age counter of ``pfd_fft_framer`` saturates only after 2^32 cycles.

- CI time. A run of ``.ci/run`` on a clean clone took about 68 minutes on the 8-core development
  machine, against an aim of 60. The test lane alone took 3,830 s, and its slots waited for the
  single Verilator build of ``tb_top`` for about 28 minutes of that. The lint, elaboration and
  proof lane took 1,600 s and the mutant lane 1,091 s beside it. Other work ran on the machine
  during part of that run.

Features not yet built
----------------------

- Layout of ``pfd_fft``, ``pfd_slv`` (about 520,000 cells) and ``pfd_dec`` (about 740,000 cells).
- The proof of a bound on completion time. It needs a parameter for the number of users in the
  sequencing modules of ``pfd_sch`` and bounded-latency stand-ins for the engines
  (``formal/README.rst``), and is checked in simulation only, by the cycle targets of the
  top-level tests.
- A proof of ownership for the ``Y`` and soft-symbol buffers of ``pfd_sch``. They are checked by
  the access assertions of their checkers and by the bit-exact comparison of every top-level test.

Weaknesses
----------

- The gate-level test of the synthesized netlist (``make gate-sim``) runs one short case, with the
  checks at the ports and the comparison with the model only, because the bound checkers and the
  unit taps cannot reach into the flat netlist. It runs with zero delay, so it shows neither timing
  faults nor hazards on the asynchronous reset.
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
- The queue proof closes with strengthening assertions that bound the reference model's list of
  taken jobs slot by slot, in place of a count and an order of neighbouring entries. Its prove task
  needs about 100 s of processor time. It took 152 s on a busy machine, 348 s on a heavily loaded
  one and 461 s beside the other proofs at a load average of about 30. No engine or reformulation
  tried was faster (``formal/README.rst``).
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
