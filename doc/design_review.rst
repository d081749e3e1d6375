Design review
=============

The plan was reviewed before design work by reviewers who had no part in it, working concrete cases
through it. A second review of the plan added the cases R-1 to R-5, and a review of the permutation
banks in one wide macro per bank added PB-1 to PB-4, a review of the abort and watchdog
specification added AW-1 to AW-11, a review of the flush after a processing watchdog expiry
added FL-1 to FL-11, and a review of the commit interlock of the permutation banks added PI-1.
RS-1 comes from a layout of ``pfd_sch`` rather than from a review, and a review of the local reset
release and the commit interlock added RV-1 to RV-3. EQ-1 comes from the routed-netlist checks and VB-1 from the
measurement of the Verilator build. A review of the budgets of the unit boundaries, the completion
bound with INVALID jobs ahead and the changed interface pages added UB-1 to UB-5, and a review of
the two-port RAM tiling, the trellis read and the read wait of the register slave added RL-1 to
RL-5. Each row gives the failing case, its severity,
the fix now in the specification, and the test or run that covers it.
A test named as planned has not been written yet.

======= ======== ============================================== ============================================= =========================
id      severity failing case                                   fix                                           covered by
======= ======== ============================================== ============================================= =========================
DR-1    high     Jobs T1, T2 (cap 9, so INVALID) and T3 for     Every block carries a block number on its     top-invalid-between-sim,
                 blocks K to K+2. T2 binds nothing, T3 takes    start beat and every descriptor names one.    top-framing-sim,
                 block K+1 and every later job is one block     Framers discard blocks older than the job     top-random-errors-1-sim
                 late without an error.                         they serve.
DR-2    high     A 2-antenna job leaves block k on ports 2      Block numbers, and a framer discards a block  fft-sim (unused ports),
                 and 3, the next 4-antenna job takes it there   that its job does not use.                    top-framing-sim
                 and mixes two blocks in its spectra.
DR-3    high     Reset at beat 600 of a block. Neither tlast    Start flag and block number on every first    top-reset-mid-traffic-sim,
                 nor the estimates port can tell a mid-block    beat. After reset or a framing error a        top-reset-ports-sim,
                 beat from a first beat.                        framer discards up to the next start beat.    top-framing-sim
DR-4    high     User 3 is QPSK in one job and 16-QAM in the    16 permutation banks with kind and valid      top-qam-back-to-back-sim,
                 next, which is pushed while the first still    flags, one named per user. Writes to a bank   top-perm-banks-sim
                 deinterleaves with the old table.              or trellis table in use are refused.
DR-5    high     Queue full, the uplink stops, abort-all.       A job aborted before it binds retires at once top-queue-full-abort-sim,
                 Fourteen aborted jobs wait for blocks that     in order. An input watchdog covers blocks     top-abort-sim,
                 never come and every push is refused.          that never start.                             top-timeout-sim
DR-6    high     A parity error in a permutation table during   The damaged direction is rebuilt from the     top-perm-rebuild-sim
                 one block; the next block names the same bank  intact one with the load logic while jobs
                 and the software reload cannot finish in time. naming the bank wait.
DR-7    high     An 8-way add-compare-select with               Parallel-transition maximum outside the       synthesis of pfd_dec
                 normalization takes 3.9 to 4.9 ns, so a step   loop, all-pairs comparison with one-hot       (make synth), unit test
                 needs two cycles and 8 iterations take         select, wrap-around path metrics.             dec-sim, dec-verilator
                 97,700 cycles.
DR-8    high     The first user streams into the inverse        The combiner records each user's peak and     fft-sim (inverse with
                 engine before its peak exists, so a block      passes values unclipped at 24 bits, the       24-bit input), top tests
                 exponent could only be predicted and one       inverse engine carries 35 bits and applies
                 clipped bin spoils all 1,024 samples.          the shift at its output.
DR-9    medium   The pass reads a user's spectrum behind the    Port maps of R, Vbar and the time-domain      top-target-eight-iterations-sim
                 forward engine; with one sample per word on    soft symbols give reader and writer full
                 one-port macros the reader gets no slot.       rate (see the microarchitecture).
R-1     high     Block number 0 after 65,535, or a job after    Numbers compare by signed 16-bit difference,  top-wrapped-number-sim,
                 8 s of idle uplink, is INVALID under an        order is checked only against jobs still in   top-idle-gap-sim
                 unsigned or plain signed comparison.           the queue, and any number is accepted when
                                                                the queue is empty.
R-2     high     A user with all-zero estimates gets zero       CRC register starts at 0xffff, and a user     top-zero-gain-user-sim
                 LLRs, decodes to all zeros, and an all-zero    whose gain is zero always fails its check.
                 CRC field passes a zero-initialized CRC.
R-3     high     A flipped bit in a start beat's number makes   An 8-bit check of the number in tuser. A      fft-sim (bad check)
                 the framer fail every later job until the      start beat that fails it is not a start
                 corrupted number comes round.                  beat, so only that job is missing.
R-4     high     Job 10 uses antennas 0 to 2 and job 11 all     Each framer serves the oldest announced job   fft-sim (unused ports)
                 four. Block 11 arrives on antenna 3 while      it has not finished, independently of the
                 job 10 is still receiving elsewhere and is     other ports.
                 discarded, so job 11 ends MISSING.
R-5     medium   A block arrives with no job queued. Holding    A framer with no job discards whole blocks    top-unqueued-block-sim
                 it stalls a live radio, discarding it is not   without backpressure unless a pushed job has
                 specified.                                     not been taken yet. A job must be pushed
                                                                before its block's first start beat.
PB-1    medium   A parity error in bank 3's inverse starts a    A lane or gather that starts on a bank whose  pfd_ilv checker
                 rebuild, and a second error in T fails it      valid flag is clear sends zero values and     assertions only; no top-
                 after most inverse words were rewritten with   raises a parity error, so the job retires     level test yet
                 zero slots and good parity. A job queued       PARITY.
                 before the failure reads them without a parity
                 error and decodes wrong bits.
PB-2    medium   Bank 3 is rebuilt while software loads bank 9. Only a commit build refuses table writes.     top-perm-banks-sim
                 The interface refused PERM_DATA during any     Writes during a rebuild are accepted, and a   (commit builds); rebuild
                 build, the microarchitecture accepted it, and  commit waits for the rebuild to end. Load and cases by assertions only
                 the load's count became unpredictable.         build have separate write data.
PB-3    low      The first lane step now follows the last       Figure restated from the pipeline.            not measured by a test
                 metric beat by 9 to 12 cycles, but the text
                 still gave 1,030 cycles for 1,024 steps.
PB-4    low      PERM_COMMIT in the cycle after the last        No build starts while a load word waits to be pfd_ilv checker
                 PERM_DATA could start the builder before the   written.                                      assertion; never
                 last load word reached the bank, which then                                                  triggered by the tests
                 fails a valid table.
AW-1    high     J1's antennas are reported while its estimates A stop goes only to a job that pfd_fft has    top-abort-sim
                 still arrive, J3 is announced on J1's slot,    not reported, after its announcement, and a
                 and an abort or timeout of J1 stops slot 0.    stop in or after the cycle of the report has
                 The stop hits J3, which then processes J1's    no effect.
                 samples.
AW-2    medium   An abort in the cycle J3 is taken sends its    The stop comes in a cycle after the job's     top-abort-sim
                 stop before J3 is announced, so no job is      sch_bind_valid.
                 stopped and J3 waits for blocks that never
                 come.
AW-3    medium   A control upset leaves a lane that never       The expiry flushes the job. pfd_sch masks     top-flush-forward,
                 reports a block. The watchdog expires, but the its inputs, waits for the packet in flight,   top-flush-decoder,
                 job waits for its iteration's decodes and      raises sch_flush for 8 cycles, which returns  top-flush-inverse,
                 never retires.                                 the processing units to their reset state,    top-flush-gather,
                                                                and retires the job. The watchdog also runs   top-flush-abort,
                                                                after an abort or a parity error.             top-flush-push
AW-4    medium   J1's estimates never come and J2's antenna     fft_rx_beat has one bit per sample slot, and  top-timeout-sim
                 beats restart J1's input watchdog, which then  pfd_sch counts only the beats of the watched
                 never expires.                                 job.
AW-5    medium   m_axis_bits stalls, both estimate slots stay   A start beat held while it waits for a slot   pfd_fft_binder proof; no
                 held, and a job whose start beat waits at the  restarts the counter, so TIMEOUT need only    top-level test
                 port times out although its block has arrived. exceed the block period.
AW-6    medium   A packet queued behind the one in flight       No packet starts later than 8 cycles after    top-abort-sim
                 raises its header one cycle after the ABORT    the failure.
                 response, before the drop pulse, and a checker
                 of the old wording fails.
AW-7    low      An abort a few cycles after the last input     An Ordering row allows either record for an   top-abort-sim
                 beat gives a record with zero fields or one    abort within 16 cycles of the last input
                 after the first iteration, depending on        beat.
                 internal timing.
AW-8    low      Abort-all with an INVALID job taken in the     An abort does not affect an INVALID job, also top-abort-sim
                 same cycle retires it ABORTED.                 in its take cycle.
AW-9    low      A job aborted while its lanes wait for a bank  The bound adds any wait for a bank build or   top-abort-rebuild-wait-sim
                 rebuild retires later than the stated 12,000   rebuild.
                 cycles.
AW-10   low      A limit written while its counter runs, or a   Expiry at equality, restart on a change of    top-watchdog-sim
                 zero limit, had no stated outcome.             the limit, counter held at zero while the
                                                                limit is zero.
AW-11   low      A parity error in a builder read of a bank     A builder read with a parity error acts       top-builder-parity-sim
                 that the processing job does not use fails     through the bank's damage flags alone and
                 that job with PARITY.                          fails no job.
FL-1    high     With WATCHDOG at 8,192 a receiver that holds   The specification states that a stall of      top-watchdog-sim (stall
                 m_axis_bits for 8,192 cycles, or a job that    m_axis_bits is no progress, and that WATCHDOG of m_axis_bits),
                 waits behind three bank builds in a row, is    must exceed 1,200 cycles plus 4,356 for each  top-chained-rebuilds-sim
                 flushed and its packets are dropped.           build that can run ahead, plus the longest    (chained builds)
                                                                stall of m_axis_bits.
FL-2    medium   A job stuck late in its last iteration with    The next job's wait counts in its word 3, and top-flush-forward-sim,
                 WATCHDOG at 12,000 retires so late that the    the specification states when it stays within top-flush-decoder-sim,
                 next job misses 70,000 cycles, which the       70,000 cycles.                                top-flush-inverse-sim,
                 specification promised.                                                                      top-flush-gather-sim
FL-3    medium   A control upset in the bit packer keeps        Not fixed. The specification and the known    not covered by a test
                 dec_bits_idle low, and the flush waits for it  issues state that a stuck packer is not
                 forever.                                       recovered without a reset.
FL-4    medium   An expiry in the last cycles before a normal   An expiry within 4 cycles of the retirement   top-expiry-retire-sim
                 retirement gives OK one cycle and WATCHDOG the that the job would have had may leave its own
                 cycle before, which the specification did not  code.
                 say.
FL-5    medium   An expiry in the middle of a pass leaves a     The specification states the partial count    top-flush-pivots-sim
                 partial pivot count, and CNT_CRC_FAIL skips    and that CNT_CRC_FAIL adds only jobs that
                 the users of a failed job.                     retire OK or CRC.
FL-6    medium   A parity error in a bank read during a flush   The specification states that parity errors   top-flush-parity-sim
                 is masked from IRQ_STATUS bit 3.               during a flush are not reported, while a
                                                                damaged bank direction is still rebuilt.
FL-7    medium   An aborted job that is stuck never meets the   The abort bound adds the watchdog's recovery, top-flush-abort-sim,
                 12,000-cycle abort bound, and with WATCHDOG at WATCHDOG plus 16 cycles after the last        top-flush-stuck-abort-sim
                 zero never retires.                            progress, and states that a zero WATCHDOG
                                                                recovers nothing.
FL-8    low      Several registered copies of sch_flush per     The rule allows replicated copies and queues  fft-sim, slv-sim,
                 unit, and queues emptied by popping,           emptied one entry per cycle, no deeper than   map-sim, dec-sim (flush
                 contradict the rule of one register and reset  the flush.                                    cases)
                 values while the copy is high.
FL-9    low      The extent of a flush, a second expiry and a   A flush lasts from the expiry to the          top-flush-abort-sim,
                 WATCHDOG write during it had no stated         retirement, does not expire again, and a      top-flush-push-sim,
                 outcome.                                       WATCHDOG write does not stop it.              top-flush-write-sim
FL-10   low      The retirement bound after the last packet     dec_bits_idle rises in the cycle after the    top-watchdog-sim
                 word rests on an unstated latency of           last word is taken.
                 dec_bits_idle.
FL-11   low      The known-issues list named the flush tests as The tests pass and left the list.             make test
                 failing after the flush was built.
PI-1    high     Bank 5 is valid and no job names it. A second  pfd_ilv_perm holds a bank while its commit is top-perm-commit-interlock,
                 PERM_COMMIT of it waits behind a rebuild of    pending or building, and starts a build only  pfd_ilv_banks proof and
                 bank 2, and a job that names bank 5 is pushed  on a bank that no lane or gather reads. The   its assertions in the
                 and passes validation. Its lane starts on bank job's pass waits for the build, and a commit  pfd_ilv checker
                 5, and when the rebuild ends the builder takes that meets a stream waits for it to end.
                 the bank's port from the lane's reads.
RS-1    high     One run of the layout of pfd_sch misses hold   Each unit registers the synchronized reset in common-sim,
                 on the removal checks of the flops reset by    two local stages (pfd_rst_local), with one    top-reset-ports-sim,
                 rst_n, by 629 ps at WC and 359 ps at BC. One   stage-2 flop for each submodule instance. The top-reset-mid-traffic-sim
                 synchronizer flop in pfd_top drives the        ready outputs now rise after the fifth rising and the top checker in
                 asynchronous reset of about 208,000 flops in   edge after the release.                       every top-level test;
                 the eight units through one net.                                                             make pnr-sch, whose
                                                                                                              removal checks now pass
RV-1    low      The microarchitecture said that pfd_top        The text names the reset synchronizer as the  doc only
                 instantiates the units and nothing else, while other instance.
                 the local release relies on its synchronizer.
RV-2    medium   Banks 2 and 5 are valid. A parity error starts A due rebuild of the committed bank runs      top-perm-commit-damage-sim,
                 bank 2's rebuild, and a gather then damages    before the commit's build, with the commit    pfd_ilv_banks
                 the T direction of bank 5. A PERM_COMMIT of    pending and the bank held. The end of a       proof
                 bank 5 goes ahead of bank 5's rebuild, reads   commit's build clears both damage flags of    (commit_start_undamaged)
                 the damaged word, fails and clears the valid   its bank.
                 flag, so a job pushed on bank 5 while the
                 commit is pending retires PARITY. With the
                 damage in the inverse, the commit passes but
                 leaves the damage flag set, and a needless
                 rebuild holds the bank 4,356 cycles more.
RV-3    low      Bank 5 is valid with its full load. One more   A PERM_DATA past the table length clears the  top-perm-commit-damage-sim,
                 PERM_DATA is dropped and counted, and the      bank's valid flag, so a later push naming the pfd_ilv_banks
                 PERM_COMMIT after it waits about 4,350 cycles  bank is INVALID. A commit with the wrong      proof (load_valid_full)
                 behind bank 2's rebuild with bank 5 still      count fails at once, waiting for no rebuild
                 valid and held, then fails. A job pushed on    or build. The documents state both outcomes.
                 bank 5 meanwhile passes validation and retires
                 PARITY. The documents said that such a commit
                 fails at once and that the bank stays invalid.
EQ-1    medium   The equivalence check of the routed pfd_map    The synthesis of each unit keeps its stages,  make pnr-equiv-ctl, -map,
                 ended undecided after 1,800 s with 50 compare  and the check reads them as hints. The        -ilv, -ic and -sch, each
                 points of its arithmetic open, because the     control rule is off, because it refuses the   proved
                 job gave the checker no hints.                 stage-2 copies of the local reset release,
                                                                which are alike by design.
VB-1    medium   The test lane of CI waited about 28 minutes    The file of the testbench's main thread is    make top-verilator-build
                 for one Verilator build of tb_top, whose main  compiled at -O0 and the rest at -Os, and the  (COVERAGE=1), .ci/run
                 thread, one coroutine of about 166,000 lines,  constant tables are left out of the coverage
                 one compiler process took 903 s on at -Os,     build. The coverage build serves CI's
                 and the coverage build did not finish within   Verilator runs.
                 an hour, so coverage was no CI step.
UB-1    high     The reference flop of the unit constraints     The timing of the assembled block models a    make pnr-assembled
                 sees the clock at 145 ps in pfd_ctl and 675 ps balanced top-level tree: each routed unit's
                 in pfd_ilv (WC). With every unit's tree        clock port is delayed so that its reference
                 started at the same time, an ilv output that   flop sees the edge with the latest one, and
                 leaves at 675 + 1,400 ps reaches pfd_ctl 530   the report prints each unit's reference
                 ps after its budget, and at BC a ctl output    latency. The units rely on that balance, as
                 reaches ilv flops 215 ps inside their hold     the unit constraints state.
                 window.
UB-2    medium   The assembled timing reads only the units'     Not fixed. Listed in the known issues, with   not covered
                 parasitics, so a net between two units has no  the slack that the assembled timing leaves
                 delay, and each crossing is up to 100 ps       against the 100 ps budget.
                 optimistic against the wire budget.
UB-3    medium   m_axis_bits_tready passes through pfd_dec to   pfd_sch takes m_axis_bits_tready from the     top-watchdog-sim, top-flush-*
                 dec_bits_beat and into pfd_sch flops. Each     block port and dec_bits_valid from pfd_dec,
                 layout times only its half, so a late dec tree so the path lies in one unit.
                 is not seen.
UB-4    medium   X and J are pushed but not taken, X is         The bound counts from the retirement of the   top-abort-sim (bound met
                 aborted, J is taken and aborted at cycle c. J  last job taken for binding before the job.    by every stopped job)
                 retires after the three jobs ahead, more than
                 100,000 cycles after c, against a bound of c +
                 10 that counted from the job ahead in push
                 order, which has no retirement.
UB-5    low      A 20 ps low pulse on rst_n is below the        The Reset section requires the pulse to meet  top-reset-short-pulse-sim
                 minimum pulse width of the reset flops (35 to  the flops' minimum pulse width.
                 321 ps at the slow corner), so it is not
                 guaranteed to reset the block.
RL-1    medium   After the two-port RAM wrapper left out        The table gives pfd_fft 52 macros (16         make synth (173 macros)
                 fakeregfile_128x64, the macro table still      fakeram_256x128, 36 fakeregfile_64x64) and
                 gave pfd_fft 18 of them and the block 155      the block 173.
                 macros, where elaboration gives 36
                 fakeregfile_64x64 and 173.
RL-2    medium   The README presented the synthesis, the        The README names the revision of each         not covered
                 pfd_ctl layout and the assembled timing as     layout and says that the assembled timing
                 runs on the RTL as committed, after the        has not been run on the current layouts.
                 trellis read changed pfd_ctl and the macro
                 count.
RL-3    low      The known issue on the routing of pfd_fft      The entry is gone, since pfd_fft routes with  make pnr-fft
                 still asked for another macro shape for the    the new shape.
                 delay lines, which the change had made.
RL-4    high     With a read executed no earlier than the       A held read holds off the next write          top-registers-irq-sim (a
                 third cycle after a write, writes to CTRL at   address, so it executes in the third cycle    read among 12 writes at
                 full rate (one every three cycles) left a      after the write before it.                    full rate)
                 held read of ID no cycle: 100 writes in 300
                 cycles and no rvalid.
RL-5    medium   No test offered a TRELLIS_DATA write and a     The registers test offers a TRELLIS_DATA      top-registers-irq-sim
                 read in the same cycle, the case for which a   write and read in the same cycle, and a
                 read waits for the third cycle after a write.  TRELLIS_ADDR write with a TRELLIS_DATA read.
                 With the registered tables and the previous
                 wait the read returns the old entry (0x5371
                 for 0xa261).
======= ======== ============================================== ============================================= =========================
