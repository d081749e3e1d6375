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
  the layout, with 74 ps to spare. Before repair, the worst path is a row product of the solver in
  ``pfd_slv`` (-366 ps with ideal clocks and wires). No layout has been run.
- Line and branch coverage has not been measured on the whole design. CI runs
  ``make coverage-report`` over its Verilator runs, but no run of the top-level tests with
  coverage has finished yet, so the figures of ``ic``, ``ilv``, ``ctl``, ``sch`` and ``top`` are
  unknown and the cover points of ``dv/test_plan.rst`` have not been counted. The unit tests alone
  reach 96% or more of the lines and branches of the modules that they build in ``fft``, ``slv``,
  ``map``, ``dec`` and ``common``. Of what they miss, the 32-bit age counter of ``pfd_fft_framer``
  saturates only after 2^32 cycles.
- The cover points of the flush (``cover_abort_flush``, the ``cover_flush_*`` points and
  ``cover_drop_bits_stalled``) cannot be hit until ``sch_flush`` is driven and the flush tests
  exist, so ``make coverage-report`` fails until then.
- The Verilator models of ``tb_top`` and ``tb_fft`` with coverage each compile one generated file
  (about 10 MB for ``tb_top``) for over 30 CPU minutes, and neither build finished within an hour
  on a loaded machine. The ``tb_top`` build is on the path of the test lane of CI, and the time of
  the whole ``.ci/run`` has not been measured.

Features not yet built
----------------------

- Layout (``make pnr``), equivalence checks of netlists and the gate-level test. Proofs (``make
  formal``) run outside CI, and the completion-time bound is checked in simulation only
  (``formal/README.rst``).
- ``top-perm-rebuild`` shows that a damaged direction is rebuilt and the next job on the bank is
  bit-exact. STATUS shows a rebuild in progress and its bank (bits 17 and 23:20), but
  ``top-perm-rebuild-wait``, which is to use them to show that a job waited for a rebuild and to
  write tables and PERM_CTRL during one, is not in the suite yet. Until it is, these rules are
  checked by assertions in the ``pfd_ilv`` checker only.
- STATUS does not show a build or rebuild in progress (REBUILD, BUILD and BUILD_BANK), which
  ``top-perm-rebuild-wait`` needs.

Weaknesses
----------

- The inverse transform's output shift assumes the growth of a random spectrum. A spectrum
  concentrated on a few bins saturates, and every saturated output is counted in CNT_SAT.
- ``pfd_dec`` is about 742,000 cells when synthesized alone, most of it in the add-compare-select
  units and the output trees of the 16 code-symbol a posteriori values, and its hard-decision
  buffers sit in flops (96 words, under the 4,096-bit macro threshold).
- The 16 symbol metrics of a 16-QAM detector output are formed in the branch-metric stage of
  ``pfd_dec`` from the two values ``MI`` and ``MQ`` that ``pfd_map`` writes, rather than in
  ``pfd_map``, so that the metric buffers keep their QPSK size.
- A permutation bank rebuild takes 4,356 cycles for a bit table (2,180 for a symbol table), and jobs
  that name the bank wait that long. A rebuild that fails its
  check leaves the bank's words wrong with good parity: jobs pushed later are INVALID, and jobs
  already queued end PARITY through the invalid-bank rule.
- Descriptor validation reads the banks' valid flags of the cycle before the push, so a push in the
  first cycle after a commit ends is INVALID.
- The queue proof closes with strengthening assertions that bound the reference model's list of
  taken jobs slot by slot, in place of a count and an order of neighbouring entries. Its prove task
  needs about 100 s of processor time, so it took 152 s on a busy machine and 348 s on a heavily
  loaded one, and it can still pass ``FORMAL_TIMEOUT`` under a heavier load. No engine or
  reformulation tried was faster (``formal/README.rst``).
  took 122 s on an idle machine and 770 s under heavy load, past ``FORMAL_TIMEOUT``.
- The binder's prove task (property-directed reachability) reached ``FORMAL_TIMEOUT`` (600 s) in a
  run of ``make -j3 formal`` on a machine with a load average of about 30, where every other task
  passed. Run alone it passed in 254 s at a load of about 16 and in 281 s at a load of about 10.
- The random decoder tables of ``dec-sim`` (``parallel8_*`` and ``parallel16_*``) decode to almost
  all-zero message bits, so their hard-decision and packet checks catch little. Their extrinsic
  checks and the ``qam16_*`` cases carry the test.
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
- A port with no job holds a start beat while ``pfd_sch`` sees a pushed job that it has not
  taken, but ``ctl_job_valid`` is low for the few cycles in which ``pfd_ctl`` steps over aborted
  queue entries. A start beat that arrives then at a port with no job is discarded with its block.
  No test places a start beat in those cycles.
- ``pfd_ic`` has no unit testbench, so its flush is exercised only by the top-level flush tests.
  The unit tests of ``pfd_fft``, ``pfd_slv`` and ``pfd_map`` each flush in mid-traffic and compare
  the work that follows with the model.
- A job flushed by the processing watchdog retires only after its packet in flight has left on
  ``m_axis_bits``, because a started packet must end with ``tlast``. While ``m_axis_bits`` stays
  stalled, the job does not retire and the next job waits.
- The flush sequence of ``pfd_sch`` (its length, its start only while ``dec_bits_idle`` is high,
  one retirement per flushed job within 16 cycles of the expiry, and no request after the expiry)
  is checked by assertions of the ``pfd_sch`` checker in simulation only. No proof covers it.
- No top-level test places a start beat at a port with no job just after the abort of several
  queued jobs. The queue proof shows that ``ctl_job_valid`` stays high while a live job is queued
  behind aborted ones, and ``top-abort-start-beats``, which is to show it at the ports, is not in
  the suite yet. The queue's pick has not been through synthesis, so its timing rests on an
  estimate (``doc/microarchitecture.rst``, pfd_ctl).
- The flush sequence of ``pfd_sch`` is checked by assertions of the ``pfd_sch`` checker in
  simulation only (its length, its start only while ``dec_bits_idle`` is high, one retirement per
  flushed job within 16 cycles of the expiry when no packet is pending or in flight, and no request
  after the expiry). No proof covers it, and in the top-level tests only a job stalled by
  ``m_axis_bits`` in its drain is flushed.
- The flush after a processing watchdog expiry does not reach the bit packer, because a packet in
  flight must end with ``tlast``. A packer that is itself stuck keeps ``dec_bits_idle`` low, so the
  flush waits for it and only reset recovers the block (review finding FL-3).
- An abort reaches ``pfd_sch_seq`` one cycle after ``pfd_sch_jobs`` records it, so a processed job
  that finishes in that cycle retires OK or CRC although the abort named it. The fail proof states
  this exception (``formal/README.rst``).
- A PERM_COMMIT of a bank that no job names is accepted, and a job pushed while that commit waits
  behind a rebuild could start a decoder or gather stream on the bank before the commit's build
  starts. The builder does not look for streams when it starts a commit, and it takes the bank's
  port from them. The banks proof assumes that no stream starts on a bank with a commit pending,
  which the assertion ``stream_start_not_loading`` checks in simulation. Whether the time from a
  push to the job's first decode always exceeds the wait rules this out has not been shown.
  queue entries. A start beat that arrives then at a port with no job is discarded with its block,
  and the job ends TIMEOUT (``top-abort-start-beats``).
