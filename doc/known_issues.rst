Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses
found by tests, probes and reading. The test runner reads the first section: a test named there
is still run, reported as known-failing, and fails the run if it starts to pass.

Failing tests
-------------

- ``top-abort-start-beats-sim``: a job whose start beats reach a port with no job while
  ``pfd_ctl`` steps over aborted queue entries loses its block and ends TIMEOUT (the cases on the
  estimates port and after an abort of every job), until the take logic that keeps the job
  visible through the step is built.
- ``top-abort-start-beats-verilator``: the same test in the second simulator.
- ``top-perm-rebuild-wait-sim``: STATUS does not show REBUILD, BUILD and BUILD_BANK yet, so the
  rebuild window, the job that waits for it and the build of a commit pending behind it cannot
  be seen.
- ``top-perm-rebuild-wait-verilator``: the same test in the second simulator.

Missed targets
--------------

- Decoder window overhead. A lane needs 104 cycles from its last accepted step to its last
  extrinsic value, against the 64 cycles the schedule allows per block (unit test ``dec-sim``).
  The 8-iteration and 5-iteration cycle targets are still met (see the README).
- Timing. ``make synth`` meets 3.0 ns at the slow corner only by the synthesis tool's estimate of
  the layout, with 74 ps to spare. Before repair, the worst path is a row product of the solver in
  ``pfd_slv`` (-366 ps with ideal clocks and wires). No layout has been run.
- Line and branch coverage has not been measured on the whole design, and ``make coverage`` is
  not part of CI yet.

Features not yet built
----------------------

- Layout (``make pnr``), equivalence checks of netlists and the gate-level test. Proofs (``make
  formal``) run outside CI, and the completion-time bound is checked in simulation only
  (``formal/README.rst``).
- STATUS does not show a build or rebuild in progress (REBUILD, BUILD and BUILD_BANK), which
  ``top-perm-rebuild-wait`` needs.

Weaknesses
----------

- The inverse transform's output shift assumes the growth of a random spectrum. A spectrum
  concentrated on a few bins saturates, and every saturated output is counted in CNT_SAT.
- ``pfd_dec`` is about 742,000 cells when synthesized alone, most of it in the add-compare-select
  units and the output trees of the 16 code-symbol a posteriori values, and its hard-decision
  buffers sit in flops (96 words, under the 4,096-bit macro threshold). Synthesis warns that a read
  of that 96-word array can pass its end, where simulation gives unknown values.
- The 16 symbol metrics of a 16-QAM detector output are formed in the branch-metric stage of
  ``pfd_dec`` from the two values ``MI`` and ``MQ`` that ``pfd_map`` writes, rather than in
  ``pfd_map``, so that the metric buffers keep their QPSK size.
- A permutation bank rebuild takes 4,356 cycles for a bit table (2,180 for a symbol table), and jobs
  that name the bank wait that long. A rebuild does not show in STATUS. A rebuild that fails its
  check leaves the bank's words wrong with good parity: jobs pushed later are INVALID, and jobs
  already queued end PARITY through the invalid-bank rule.
- Descriptor validation reads the banks' valid flags of the cycle before the push, so a push in the
  first cycle after a commit ends is INVALID.
- The queue proof closes with strengthening assertions that bound the reference model's list of
  taken jobs slot by slot, in place of a count and an order of neighbouring entries. Its prove task
  took 122 s on an idle machine and 770 s under heavy load, past ``FORMAL_TIMEOUT``.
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
  queue entries. A start beat that arrives then at a port with no job is discarded with its block,
  and the job ends TIMEOUT (``top-abort-start-beats``).
- The mutant table holds 29 rows, because the line of M12 (``pfd_ilv_build``) is gone with the
  new permutation banks. No row has been drawn to replace it.
