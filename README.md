# Pollock-FDE

Pollock-FDE is an iterative frequency-domain multi-user MIMO detector and decoder for a
single-carrier uplink with a cyclic prefix. It takes four receive antennas and up to eight
co-channel users in 1,024-symbol blocks, detects them with the frequency-domain MMSE turbo
detector of "Frequency-domain MIMO turbo detector" (Sections 2.3 to 2.5 and Appendix A.4), and
decodes each user with a windowed max-log-MAP decoder, iterating up to a per-user cap with early
termination on a CRC-16. It is written in Verilog-2005 for one 333 MHz clock on ASAP7.

```
                 +-----------+ jobs, status
  s_axi -------->|  pfd_ctl  |-----------------------------------------> m_axis_status, irq
                 +-----------+
                       | jobs         retire
                       v               ^
  s_axis_est ----> +-----------+  H, R, Vbar   +---------+  x, r   +---------+
                   |  pfd_sch  |-------------->| pfd_slv |-------->|         |
  s_axis_ant0..3   | buffers,  |-------------------------------------> pfd_ic  |
        |          | schedule  |<---------------- Y ---------------|         |
        v          +-----------+                                   +---------+
  +-----------+      |    ^  Y, z                                     ^  | zt
  |  pfd_fft  |<-----+    +-------------------------------------------+  v
  | framers,  |---- R, Vbar ---> pfd_sch            +---------+   +---------+
  | fwd, inv  |<---- soft symbols ------------------| pfd_ilv |<--| pfd_map |
  +-----------+                                     +---------+   +---------+
                                                        |  ^          ^
                                                        v  | ext      |
                                                    +---------+       |
                                                    | pfd_dec |-------+--> m_axis_bits
                                                    +---------+
```

## Features

What runs today, bit-exact against the bit-true model in both simulators:

- QPSK users with the rate-1/2 (5,7) code and a 2,048-bit interleaver, and 16-QAM users with the
  rate-3/4 four-state trellis code, set-partitioned labels and a 1,024-symbol interleaver, mixed in
  one block, up to 8 users on any set of 1 to 4 antennas, with a 16- to 128-symbol prefix.
- Up to 8 detector-decoder iterations per user with the iteration barrier, soft-symbol feedback,
  interference cancellation and bias, and per-user early termination on the CRC-16. A user whose
  gain is zero is always reported as failed.
- Two blocks in flight: one block is received into the second sample and estimate slots while the
  previous one iterates.
- Block numbers with an 8-bit check on every input port, prefix removal, length checks
  (MALFORMED), MISSING blocks, discard of stale and unused blocks and of blocks that arrive with no
  job queued, and resynchronization at the next start beat after reset.
- A 16-entry job queue with descriptor validation, refusal of pushes to a full queue or with no
  antenna, INVALID jobs retired in order, exactly one status record per pushed job in push order,
  the interrupt and the counters. Status word 3 counts the cycles from the job's last accepted
  input beat to its retirement.
- Abort by tag or of every job at any stage: a queued job retires at once, a receiving job's
  ports stop capturing and discard the rest of its blocks, and a job being processed stops at the
  end of its iteration, with no packet started after the abort but the one in flight. An input
  watchdog (TIMEOUT) fails a job whose blocks do not start or stop arriving, and a processing
  watchdog (WATCHDOG) fails a job that makes no progress, for example under a stalled
  `m_axis_bits`, and flushes it: every processing unit returns to idle, the job retires WATCHDOG
  within 16 cycles of the expiry or of its last packet word, and the next job runs bit-exact. A
  job queued behind aborted ones is offered to the framers in the cycle after the abort.
- 16 permutation banks of either kind in one wide macro each, loaded over AXI4-Lite, with the
  inverse built and checked on commit and a direction damaged by a parity error rebuilt from the
  other. A build never takes a bank from a decoder pass or gather that reads it, and passes and
  gathers on a bank wait for its commit or rebuild. A load past the table length invalidates the
  bank. STATUS shows a build or rebuild in progress and its bank. Two trellis tables of up to 16 states and 8 branches per state with parallel
  transitions. Writes to a table that a queued or active job uses are refused.
- Parity on every buffer. A parity error ends the job with status PARITY through the same path as
  an abort.
- No port accepts a transfer during reset, and every port accepts from the sixth rising edge after
  its release. Each unit registers the synchronized reset locally, so that the reset of its flops
  is timed on the unit's own clock tree.
- A pivot floor on the solver with clamps counted per job, symmetric LLR and metric saturation, and
  soft-symbol variance held within 0 and Es.

`doc/known_issues.rst` lists what is not built yet with every other known issue.

## Documents

- `doc/interface.rst`: ports, stream formats, registers, status records, reset and ordering.
- `doc/numerics.rst`: the fixed-point format and rounding of every value.
- `doc/microarchitecture.rst`: units, their boundaries, the schedule and the buffers.
- `doc/design_review.rst`: findings of the plan reviews and the tests that cover them.
- `include/pfd_regs.h`: the register header for software.
- `formal/README.rst`: the proofs, their depths and results.
- `dv/test_plan.rst`: the features, the tests that check them, and the cover points.
- `dv/model/README.rst`, `dv/top/README.rst` and `dv/ber/README.rst`: the reference models, the
  top-level testbench and the BER comparison.
- `tools/README.rst`: which tool runs each step, and their versions.

## Building and testing

The test commands are

```
make test coverage-report COVERAGE=1
make lint elab gate-sim gate-xstart mutants formal
```

and `.ci/run` runs its steps in three lanes side by side (the tests and the coverage report, the
mutants, and lint, elaboration, the gate-level tests and the proofs). With `COVERAGE=1` the
Verilator models are built with line and branch coverage, so that every test runs once in each
simulator and `make coverage-report` reads what the Verilator runs counted.

`make lint` runs Verilator and slang on each unit and on the whole design, `make test` runs the unit
and top-level testbenches in both simulators, the model self-checks and a short BER comparison,
`make elab` reads the whole design in synthesis and refuses latches, combinational loops and
undriven or multiply driven nets, `make gate-sim` and `make gate-xstart` run the synthesized netlist
in the simulator, one top-level case against the model and a start from unknown values
(`dv/README.rst`), synthesizing the block first when the netlist is older than the sources, and
`make mutants` applies the deliberate one-line faults of `dv/mutants/mutants.tsv` to copies of the
tree for the units listed in `dv/mutants/enabled_units.txt` and requires the named test to catch
each one, or a proof, by the equivalence checker or by a formal miter of the changed module against
the original, that the change is equal to the original. `make formal` runs the proofs of
`formal/README.rst`. `make coverage-report` requires 90% of the lines and branches of each unit and
every cover point of the test plan (`dv/test_plan.rst`), and `make coverage` runs only the
Verilator tests with coverage and then the report. `make pnr`, `make ber` and `make ber-qam` also
run outside CI, and `make synth` runs there only for the gate-level tests. The models need Python 3
with numpy and scipy.

## Results

| figure | target | measured | make target |
|---|---|---|---|
| last input beat to status record, 8 QPSK users, 4 antennas, 8 iterations | 70,000 cycles | 66,347 cycles | `make test-top-target-eight-iterations-sim` |
| last input beat to last decoded bit, 8 users, 5 iterations | 45,000 cycles | 42,045 cycles | `make test-top-target-five-iterations-sim` |
| last input beat to status record of each of three 8-user, 8-iteration blocks 72,500 cycles apart (5 MBd, 64-symbol prefix) | 70,000 cycles | 66,336 to 66,350 cycles | `make test-top-real-time-sim` |
| Eb/N0 at BER 1e-3, 5-tap channel, 6 users, 4 antennas: floating point / bit-true | gap at most 0.5 dB | -0.47 dB / -0.46 dB | `make ber` |
| Eb/N0 at BER 1e-3, SUI-5, 2 users, 2 antennas: floating point / bit-true | gap at most 0.5 dB | 5.54 dB / 5.53 dB | `make ber` |
| Eb/N0 at BER 1e-3, 16-QAM, 5-tap channel, 4 users, 4 antennas: floating point / bit-true | none set | 4.98 dB / 4.98 dB over 24 blocks per point | `make ber-qam` |
| ABORT write answered to the retirement of a job being processed, 8 users, 4 antennas | 12,000 cycles (the specification's bound) | 3,680 to 9,316 cycles | `make test-top-abort-sim` |
| last input beat to status record of an 8-user, 8-iteration job after an abort of every job | 70,000 cycles | 66,336 cycles | `make test-top-abort-sim` |
| stuck job (a handshake held by the testbench at the forward transform, a decoder lane, the inverse transform or the gather): processing watchdog expiry to retirement, no packet in flight | 16 cycles (the specification's bound) | 15 cycles | `make test-top-flush-forward-sim` (and `-decoder`, `-inverse`, `-gather`, `-abort`, `-push`) |
| last input beat to status record of the 8-user, 8-iteration job received while a stuck job is flushed | 70,000 cycles | 66,334 to 66,474 cycles | `make test-top-flush-forward-sim` (and the other five flush tests) |
| proofs of `formal/README.rst`: buffer ownership (slots, `R`, `Vbar`, `Y`, soft symbols, permutation banks), no job lost or duplicated through an abort or a failure while processed, one status per job, stream resynchronization, the completion bound | every task passes | 20 of 20 tasks pass (10 proofs) in 1,233 s, in the formal lane of a `.ci/run` beside the other lanes | `make formal` |
| proof of the completion bound at reduced sizes (2 users, caps of 2), each step of a job within its bound when every engine meets its latency bound | the task passes | passes, unbounded (property-directed reachability), 196 s in `make formal-pfd_sch_bound-prove` beside other runs (91 to 323 s over earlier runs) | `make formal-pfd_sch_bound-prove` |
| processing time of every job, begin to retirement without stall cycles (`m_axis_bits` held, or a permutation bank held), against the completion bound `T` of `doc/microarchitecture.rst` | within `T` (228,805 cycles for 4 antennas, 8 users, cap 8) | 66,275 cycles, the longest | `make test-top-target-eight-iterations-sim` |
| one-line faults of `dv/mutants/mutants.tsv`, 30 rows in all units | each killed by its test or proved equal, at most 2 waived | 28 killed or proved, 2 waived | `make mutants` |
| synthesis at 3.0 ns, slow corner, with the fakeram macros | no negative slack | met by the layout estimate with 69 ps to spare (-563 ps before repair), 1,738,913 cells, 208,472 registers, 549,972 um2, 173 macros | `make synth` (run by `make gate-sim`) |
| synthesized netlist in the simulator, one QPSK user on four antennas at iteration cap 1, compared bit for bit with the model | passes | passes, 53,237 cycles in 3.6 minutes on two threads, 3.8 GB | `make gate-sim` |
| synthesized netlist started from unknown values: control outputs known from the first rising edge in reset, ready outputs high after the fifth rising edge after the release | as specified | every control output known in every cycle, ready outputs high after the fifth edge, 12 seconds, 2.4 GB | `make gate-xstart` |
| layout of `pfd_ctl` with the boundary budgets of `syn/unit.sdc`: worst setup slack WC / BC, worst hold slack WC / BC | no negative slack, every net routed, no DRC | 189.6 / 302.5 ps, 94.6 / 33.7 ps, 28,383 cells, 3,656 um2, 0 unrouted, 0 DRC | `make pnr-ctl` |
| layout of `pfd_map` | same | 230.0 / 1,101 ps, 115.9 / 46.3 ps, 66,142 cells, 8,190 um2, 0 unrouted, 0 DRC | `make pnr-map` |
| layout of `pfd_ilv` | same | 124.5 / 237.9 ps, 57.6 / 30.5 ps, 85,470 cells, 48 macros, 117,806 um2, 0 unrouted, 0 DRC | `make pnr-ilv` |
| layout of `pfd_ic` | same | 89.5 / 900.4 ps, 113.0 / 44.1 ps, 186,135 cells, 3 macros, 22,901 um2, 0 unrouted, 0 DRC | `make pnr-ic` |
| layout of `pfd_sch` | same | 31.3 / 174.4 ps, 39.6 / 40.6 ps, 96,098 cells, 60 macros, 176,930 um2, 0 unrouted, 0 DRC | `make pnr-sch` |
| layout of `pfd_fft` | same | 65.3 / 238.8 ps, 92.7 / 38.2 ps, 299,570 cells, 52 macros, 67,353 um2, 0 unrouted, 0 DRC | `make pnr-fft` |
| layout of `pfd_slv` | same | 168.3 / 1,017 ps, 78.4 / 33.5 ps, 675,016 cells, 87,526 um2, 0 unrouted, 0 DRC | `make pnr-slv` |
| layout of `pfd_dec` | same | 335.1 / 900.1 ps, 49.8 / 40.7 ps, 908,158 cells, 10 macros, 110,208 um2, 0 unrouted, 0 DRC | `make pnr-dec` |
| routed netlist of each unit against its RTL | proved | proved without the control rule (`tools/README.rst`): `pfd_ctl` in 6 s, `pfd_map` 61 s, `pfd_ilv` 19 s, `pfd_sch` 24 s, `pfd_ic` 322 s, `pfd_fft` 224 s, `pfd_slv` 1,112 s, `pfd_dec` 142 s (without the stages of synthesis) | `make pnr-equiv-<unit>` |
| cover points of `dv/test_plan.rst` | every point hit | 101 of 101 hit | `make coverage` |
| Verilator build of `tb_top` with 4 jobs, without / with coverage | none set | 150 s / 291 s at a load average of 1 to 2 / 8 to 2 (553 s without coverage at 2 to 1 before the main thread was compiled at `-O0`) | `make top-verilator-build` (`COVERAGE=1`) |

The QPSK BER figures count Eb per payload bit and receive antenna over 200 to 400 blocks per point
(`dv/ber/README.rst`). The block is far past the size of one layout run, so `make pnr` lays it out
unit by unit, each of the eight units whole, from one configuration and one set of constraints
(`syn/README.rst`), then proves each routed netlist equal to its RTL. It fails if any unit misses.
The constraints give each boundary between two units a budget that sums to the cycle with the
other side, referenced to the clock at the unit's flops. The synthesis figures come from `make
synth` in the gate-level lane of a `.ci/run` on the RTL as committed here. `pfd_ctl` was laid out
on the RTL as committed here. The other units were laid out on earlier revisions, after the last
change to their own RTL: `pfd_dec` and `pfd_ic` before the register slave's hold of the write
address, `pfd_sch`, `pfd_fft` and `pfd_slv` before the registered trellis read, and `pfd_map` and
`pfd_ilv` before any of the changes of this revision. The units were laid out two or three at a
time with two to six threads each, not by one plain `make pnr`. The report of `pfd_ctl`, `pfd_sch`,
`pfd_ic`, `pfd_fft` and `pfd_dec` ran with the checks of `syn/README.rst` as committed here (clock
nets, ports without both delays, warnings of the constraint check). The report of `pfd_slv`,
`pfd_map` and `pfd_ilv` ran before those checks were added, on signal nets and slack. The proof of
`pfd_slv` ran on three threads. The timing of the assembled block (`make pnr-assembled`) has not
been run on these layouts. The synthesis, layout and simulation tools are described in
`tools/README.rst`.

Line and branch coverage over the Verilator runs of every unit and top-level test, with the
generated constant tables excluded (`dv/coverage_waivers.txt`), target 90% of each in every unit,
measured by `make coverage`, which runs the same Verilator tests as CI:

| unit | lines | branches |
|---|---|---|
| `pfd_fft` | 98.9% (533 of 539) | 96.8% (184 of 190) |
| `pfd_slv` | 100.0% (394 of 394) | 98.8% (166 of 168) |
| `pfd_ic` | 99.4% (325 of 327) | 93.0% (132 of 142) |
| `pfd_map` | 100.0% (286 of 286) | 99.2% (121 of 122) |
| `pfd_ilv` | 100.0% (623 of 623) | 99.4% (165 of 166) |
| `pfd_dec` | 99.6% (551 of 553) | 100.0% (179 of 179) |
| `pfd_ctl` | 100.0% (389 of 389) | 99.4% (171 of 172) |
| `pfd_sch` | 99.0% (819 of 827) | 97.5% (311 of 319) |
| common modules | 100.0% (129 of 129) | 94.8% (55 of 58) |

## Known issues

`doc/known_issues.rst` is the list of failing tests, missed targets, features not yet built and
known weaknesses.
