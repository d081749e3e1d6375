Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses
found by tests, probes and reading. The test runner reads the first section: a test named there
is still run, reported as known-failing, and fails the run if it starts to pass.

Failing tests
-------------

- ``top-recovery-sim``: abort is not built, so the job aborted during its decoder pass retires OK
  and sends its packets instead of retiring ABORTED.
- ``top-recovery-verilator``: the same case in Verilator.

Missed targets
--------------

- Decoder window overhead. A lane needs 104 cycles from its last accepted step to its last
  extrinsic value, against the 64 cycles the schedule allows per block (unit test ``dec-sim``).
  The 8-iteration and 5-iteration cycle targets are still met (see the README).
- Timing. ``make synth`` meets 3.0 ns at the slow corner only by the synthesis tool's estimate of
  the layout, with 9 ps to spare. Before repair, the worst path is the write data of the
  permutation bank build in ``pfd_ilv``, one adder driving 64 macro pins (-7.8 ns with ideal
  wires and no buffers). No layout has been run.
- Line and branch coverage has not been measured on the whole design, and ``make coverage`` is
  not part of CI yet.

- ``make formal`` fails on ``pfd_ctl_queue``: with the queue full and the status port stalled,
  aborting every untaken job but one lets the take pointer lap the queue and stop on a taken
  entry, so a job pushed afterwards into the first entry is never offered to ``pfd_sch``, never
  retires, and blocks every later status record. This is a hang that a release must not have.

Features not yet built
----------------------

- 16-QAM. The mode bit is accepted and the 16-QAM trellis table resets to a four-state code, but
  the 16 symbol metrics, symbol interleaving and the soft symbols from code-symbol a posteriori
  values are not built, so a 16-QAM user is processed as QPSK and its bits are wrong.
- Abort by tag or of every job, for a job that has been taken by ``pfd_sch``. ``pfd_ctl`` retires
  a job aborted before it is taken.
- The input and processing watchdogs and their registers (status codes TIMEOUT and WATCHDOG).
- A parity error sets the job's status to PARITY but its packets are still sent.
- Neither transform engine nor ``pfd_ilv`` can be flushed. A stream cut short would misalign them,
  so abort will need a flush or must let every started transform and time pass finish.
- Layout (``make pnr``), equivalence checks and the gate-level test. Proofs (``make formal``) run
  outside CI, and the completion-time bound is checked in simulation only (``formal/README.rst``).
- The refusal of writes to permutation banks and trellis tables in use, the rebuild of a permutation
  bank direction damaged by a parity error, and the interrupt are built but no committed test
  covers them yet.
- Tests of reset alone on every port with an access in the first cycle after reset are only
  partly written (``top-wrapped-number-sim`` checks the first AXI4-Lite read after reset).

Weaknesses
----------

- The inverse transform's output shift assumes the growth of a random spectrum. A spectrum
  concentrated on a few bins saturates, and every saturated output is counted in CNT_SAT.
- Status word 3 counts from the last input beat with a fixed lag of 5 cycles between that beat and
  ``fft_rx_done``. A change to the framers' latency shifts it.
- ``pfd_dec`` is about 404,000 cells, 45% of it in its six add-compare-select units, and its
  hard-decision buffers sit in flops (96 words, under the 4,096-bit macro threshold).
- ``pfd_ilv`` keeps its 720 Kbit of permutation tables in 256 ``fakeram_512x8`` macros with 11 of
  16 bits used, one entry per word so that a rebuild writes single entries.
- ``rtl/slv/pfd_slv_ldl.v`` is about 800 lines, past the 600-line guide for one module.
- Mutants of ``pfd_ctl``, ``pfd_ilv`` and ``pfd_sch`` are not yet in CI, because rows of theirs
  survive their tests (``dv/mutants/mutants.tsv``). M02 (``pfd_ctl``) widens a zero extension and
  looks equivalent, but no equivalence proof has been run. M08 (16-QAM addressing) and M09 and M30
  (parity) in ``pfd_ilv`` wait for the 16-QAM and parity tests. In ``pfd_sch``, M18 and M25 change
  reset values of registers that are written before they are read, and M14 changes the count of
  written words behind which the pass reads, which no test makes the pass catch up with.
