Interface
=========

Pollock-FDE detects and decodes one single-carrier uplink block per job. A job names a block by its
16-bit block number, the active users with their modes, iteration caps and permutation banks, the
receive antennas and the prefix length. Software pushes jobs through the register interface, the
radio and the channel estimator stream blocks into the five input ports, and the block returns one
bit packet per active user and exactly one status record per pushed job.

The block has one clock, ``clk`` (333 MHz), and one active-low asynchronous reset, ``rst_n``.

Ports
-----

=========================== ====== ===== ====================================================
port                        dir    width use
=========================== ====== ===== ====================================================
clk                         in     1     clock
rst_n                       in     1     asynchronous reset, active low
s_axi_awvalid/awready       in/out 1     AXI4-Lite write address handshake
s_axi_awaddr                in     12    write byte address
s_axi_awprot                in     3     ignored
s_axi_wvalid/wready         in/out 1     write data handshake
s_axi_wdata                 in     32    write data
s_axi_wstrb                 in     4     byte strobes, see Registers
s_axi_bvalid/bready         out/in 1     write response handshake
s_axi_bresp                 out    2     OKAY (0) or SLVERR (2)
s_axi_arvalid/arready       in/out 1     read address handshake
s_axi_araddr                in     12    read byte address
s_axi_arprot                in     3     ignored
s_axi_rvalid/rready         out/in 1     read data handshake
s_axi_rdata                 out    32    read data
s_axi_rresp                 out    2     OKAY or SLVERR
s_axis_antN_tvalid/tready   in/out 1     antenna N sample stream (N = 0 .. 3)
s_axis_antN_tdata           in     32    ``{Q[15:0], I[15:0]}``
s_axis_antN_tuser           in     25    block start information, first beat only
s_axis_antN_tlast           in     1     last beat of a block
s_axis_est_tvalid/tready    in/out 1     channel estimate stream
s_axis_est_tdata            in     24    ``{Q[11:0], I[11:0]}``, or the noise record
s_axis_est_tuser            in     25    as on the antenna ports
s_axis_est_tlast            in     1     last beat of a block
m_axis_bits_tvalid/tready   out/in 1     decoded bit packets
m_axis_bits_tdata           out    32    header or payload word
m_axis_bits_tlast           out    1     last beat of a packet
m_axis_status_tvalid/tready out/in 1     status records
m_axis_status_tdata         out    32    record word
m_axis_status_tlast         out    1     last word of a record
irq                         out    1     level interrupt
=========================== ====== ===== ====================================================

Input blocks
------------

A block on any input port starts with a beat whose ``tuser`` carries the start flag and the block
number, and ends with ``tlast``. ``tuser`` is ignored on all other beats.

========== ====== ===========================================================
tuser bits field  meaning
========== ====== ===========================================================
0          start  first beat of a block
16:1       number block number
24:17      check  CRC-8 of the number: polynomial 0x07, initial value 0, the
                  16 number bits fed from bit 15 down to bit 0, no final XOR
========== ====== ===========================================================

A start beat whose check does not match is treated as a beat inside a block, so the block is
discarded up to the next valid start beat and, if a job was waiting for it, the job later ends as
MISSING.

An antenna block holds the cyclic prefix followed by 1,024 samples, so it has
``prefix + 1024`` beats, with ``prefix`` from the job (16 to 128). The prefix is discarded.

The estimates block has 32,769 beats. The first is the noise record, with ``tdata[19:0]`` the noise
level ``N0`` (unsigned, in units of the estimate LSB squared) and ``tdata[23:20]`` the estimate
exponent ``eh`` (0 to 15). Then come the estimates of the subcarriers in natural order
``k = 0 .. 1023``, and for each subcarrier 32 beats in the order user 0 antennas 0 to 3, user 1
antennas 0 to 3, and so on to user 7. The scale relation between samples, estimates and ``N0`` is
given in the fixed-point specification (Scale of the block). Estimates of inactive users and
antennas are ignored and may hold any value.

Block numbers are compared by their signed 16-bit difference, so they may wrap. Block ``a`` is
after block ``b`` when ``(a - b) mod 2^16`` is between 1 and 32,767.

Binding
~~~~~~~

Jobs bind blocks in push order. Each input port serves the oldest job that has not yet finished
with that port. A port has finished with a job that does not use it once the job is bound. For a
job that uses the port, a framer

* captures a block whose number equals the job's,
* discards a block that is older than the job's number,
* ends the job's use of the port with MISSING when it sees a newer number, and keeps that start
  beat for the next job.

A port can run ahead of binding. When a port has finished with every bound job and a valid start
beat arrives while a pushed job has not yet been taken for binding, the port holds the beat. Each
port has a two-beat input register, so a held start beat lowers ``tready`` after the port has taken
that beat and at most one more. Once the job is bound, the beat is looked at against it as above, so the job
captures the block, or ends as MISSING if the block is newer. A job is taken for binding once fewer
than two bound jobs wait for antenna blocks and fewer than four bound jobs have not retired.
Neither condition depends on a port that holds a start beat in this way, because every bound job
has finished with that port, so the hold cannot deadlock as long as no port's source waits for
another port's ``tready``. An INVALID job that has not been taken also causes the hold, which then
lasts one cycle.

A port with no job to serve and no pushed job waiting discards whole blocks without backpressure,
so a job must be pushed before the first start beat of its block. While CTRL.enable is clear, every
port discards whole blocks in the same way and binds none. A framer applies backpressure only while
it has a block to capture and no free sample slot (estimate slot for the estimates port), while it
holds a start beat for a job that waits to be taken, and for one cycle for each job whose reception
an abort or the input watchdog stops on the port. Two sample slots and two estimate slots
exist, so one block can be received while the previous block is processed.

A block that ends before ``prefix + 1024`` beats (by ``tlast`` or by a new start beat) or runs
past them (the extra beats are discarded through ``tlast``) ends the job as MALFORMED. After reset
and after any framing error a framer discards beats until the next valid start beat.

Bit packets
-----------

Every active user of a completed job produces one packet on ``m_axis_bits``: a header word and then
the payload words. The payload is the user's message without the CRC field (1,006 bits in 32 words
for QPSK, 3,050 bits in 96 words for 16-QAM), bit ``i`` of the payload in bit ``i mod 32`` of
payload word ``i / 32``, with the last word padded with zeros.

=========== ========== ==================================================
header bits field      meaning
=========== ========== ==================================================
7:0         tag        the job's tag
10:8        user       user index
11          crc_ok     the user's CRC check passed
15:12       iterations iterations run for this user (1 to 8)
16          mode       0 QPSK, 1 16-QAM
31:17       reserved   zero
=========== ========== ==================================================

A packet is never interleaved with another. Packets of one job leave in the order their users are
released, and when two are ready in the same cycle the lower user index goes first. All packets of
a job leave before its status record. A job that fails before it is processed sends no packet. A
job that fails while it is processed (ABORTED, WATCHDOG or PARITY) starts no packet later than 8
cycles after its failure, which is the cycle in which the ABORT write is answered, the parity
error occurs or the watchdog expires. A packet whose header word is valid on ``m_axis_bits`` by
then is completed, and the packets of users released earlier may have left.

Status records
--------------

Exactly one record of four words leaves ``m_axis_status`` for every pushed job, in push order,
whatever the job's outcome.

==== ====== ==========================================================================
word bits   field
==== ====== ==========================================================================
0    7:0    tag
0    11:8   status code
0    31:16  block number
1    7:0    active users
1    15:8   users whose CRC passed
1    31:16  pivot clamps in the job's last frequency pass (saturating)
2    31:0   iterations per user, 4 bits each, user 0 in bits 3:0
3    31:0   cycles from the job's last input beat to its retirement (saturating), zero
            when the job bound no input
==== ====== ==========================================================================

Word 3 equals ``c_retire - c_last``, saturating at ``2^32 - 1``. ``c_last`` is the cycle in which
the last input beat of the job is accepted (``tvalid`` and ``tready`` high at the rising edge of
``clk``) on any of the ports that the job binds, which are its antennas and the estimates port.
``c_retire`` is the cycle in which ``sch_retire_valid`` is high for the job. The input beats of a
job on a port are those of the block that the port captured for it, from its start beat to the beat
that ends the capture: the beat with ``tlast``, or the last beat of the expected length when it
carries no ``tlast``, or the beat before a start beat that cuts the block short. Beats discarded
after the capture has ended are not counted. A job that bound no input, because it is INVALID or
because every port saw a newer block first, reports zero, and so does a job whose reception was
stopped by an abort or the input watchdog.

====== ========= ============================================================
code   name      meaning
====== ========= ============================================================
0      OK        every active user's CRC passed
1      CRC       decoding completed and at least one user failed its CRC
2      INVALID   the descriptor failed validation, nothing was bound
3      ABORTED   aborted by software
4      MALFORMED an input block of the job had the wrong length
5      MISSING   a newer block arrived on a port before the job's block
6      TIMEOUT   the input watchdog expired
7      WATCHDOG  the processing watchdog expired
8      PARITY    a parity error in a buffer
====== ========= ============================================================

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. A write takes effect at the rising
edge after the one at which both its address and its data have been accepted, the edge at which
``s_axi_bvalid`` rises. Partial writes (``wstrb`` other
than ``4'hf``) and accesses to unmapped addresses complete with SLVERR and change nothing. Writes
to read-only registers are ignored with OKAY. Reads of write-only registers return zero with
OKAY. Reserved bits read as zero.

======= ============= ==== =========================================================
address name          type contents
======= ============= ==== =========================================================
0x000   ID            RO   0x50464445
0x004   CTRL          RW   bit 0 enable: start beats bind blocks only while set
0x008   STATUS        RO   4:0 jobs in the queue, 8 a job is processing,
                           9 a job is receiving, 16 a table commit is pending,
                           17 a rebuild of a damaged direction is running,
                           23:20 bank of the build or rebuild in progress, zero
                           while bits 16 and 17 are clear
0x00c   IRQ_STATUS    W1C  0 status record available, 1 push refused, 2 table write
                           refused, 3 parity error, 4 pivot clamped, 5 table check
                           failed, 6 a record with a status other than OK or CRC
                           left
0x010   IRQ_ENABLE    RW   same bits as IRQ_STATUS
0x014   ABORT         WO   7:0 tag, 8 abort every job
0x018   TIMEOUT       RW   31:0 input watchdog limit in cycles, 0 disables it; reset 0
0x01c   WATCHDOG      RW   31:0 processing watchdog limit in cycles, 0 disables it;
                           reset 0
0x020   DESC0         RW   7:0 tag, 23:8 block number, 31:24 active users
0x024   DESC1         RW   3:0 antenna mask, 15:8 prefix length
0x028   DESC2..DESC5  RW   two users per register, user ``2i`` in 15:0 and user
        (to 0x034)         ``2i + 1`` in 31:16 of DESC(2 + i): 3:0 iteration cap,
                           7:4 permutation bank, 8 mode (0 QPSK, 1 16-QAM)
0x038   PUSH          WO   any write pushes DESC0 to DESC5 as one job
0x03c   PUSH_COUNT    RO   jobs pushed since reset, modulo 2^32
0x040   PIVOT_FLOOR   RW   16:0 pivot floor, values below 16 act as 16; reset 64.
                           A write while a job is processed may apply from any
                           pivot of the pass in progress, so the floor is written
                           while no job is processed
0x050   PERM_CTRL     RW   3:0 bank, 4 kind (0 bit table of 2,048 entries, 1 symbol
                           table of 1,024 entries); writing sets the load address to
                           0 and clears the bank's valid flag
0x054   PERM_DATA     WO   10:0 code position of the next channel position
0x058   PERM_COMMIT   WO   any write builds and checks the inverse of the bank
0x05c   PERM_VALID    RO   15:0 valid flag of each bank, 31:16 kind of each bank
0x060   TRELLIS_ADDR  RW   0 table (0 QPSK, 1 16-QAM), 7:4 state, 10:8 branch
0x064   TRELLIS_DATA  RW   0 valid, 7:4 next state, 10:8 message symbol, 15:12 code
                           symbol, for the entry at TRELLIS_ADDR
0x070   CNT_JOBS      RO   status records sent
0x074   CNT_CRC_FAIL  RO   users whose CRC failed
0x078   CNT_PIVOT     RO   sum of the pivot fields of the status records sent
0x07c   CNT_SAT       RO   inverse transform output samples with either part
                           saturated
0x080   CNT_REFUSED   RO   pushes refused
0x084   CNT_FAILED    RO   status records sent with a status other than OK or CRC
0x088   CYCLES_LAST   RO   word 3 of the last status record sent
0x08c   CYCLES_MAX    RW   largest word 3 of the status records sent since reset or
                           since the last write to CYCLES_MAX, which clears it
======= ============= ==== =========================================================

A push is refused with SLVERR, and IRQ_STATUS bit 1 is set, when the queue holds 16 jobs or the
antenna mask is zero. No job exists then, no status record will follow, and PUSH_COUNT does not
count it. Every other push takes
a queue entry. A pushed descriptor is INVALID when any of the following holds: no active user, a
cap outside 1 to 8 for an active user, a prefix outside 16 to 128, an active user's bank that is
not valid or whose kind does not fit the user's mode (bit table for QPSK, symbol table for
16-QAM), a bank named by two active users, or a block number that is not after the number of the
newest job still in the queue (the check is skipped when the queue is empty). An INVALID job binds
no input and retires in order with status INVALID.

Permutation tables are loaded through PERM_CTRL, PERM_DATA and PERM_COMMIT. Entry ``m`` is the code
position carried by channel position ``m``. The commit builds the inverse table, which takes 4,356
cycles for a bit table and 2,180 for a symbol table, and sets the bank's valid flag only if the
entries form a permutation of the table's length. Otherwise IRQ_STATUS bit 5 is set when the build
ends and the bank is left invalid, also when it was valid before the commit. A commit is pending
from its PERM_COMMIT write until its build ends, and STATUS bit 16 shows it. A write to PERM_CTRL,
PERM_DATA or PERM_COMMIT is refused with SLVERR and IRQ_STATUS bit 2 when it concerns a bank named
by a queued or active job, or when a commit is pending. The same applies to TRELLIS_DATA writes to a
table that a queued or active job uses. Reads of TRELLIS_DATA return the entry at TRELLIS_ADDR.

The load counts the PERM_DATA writes accepted since the last PERM_CTRL. A PERM_DATA write after the
count has reached the table length is accepted with OKAY, its entry is dropped, and the bank of
PERM_CTRL loses its valid flag in PERM_VALID as a PERM_CTRL write would clear it. A job that names
the bank and is pushed after that write is INVALID. A PERM_COMMIT whose count differs from the table
length fails at once. It completes with OKAY, builds nothing, is never pending (STATUS bit 16 is not
seen set for it) and does not wait for a rebuild or build in progress. IRQ_STATUS bit 5 is set
within 4 cycles of its write response, and the bank stays invalid.

No decoder pass or feedback gather starts on a bank from the cycle after a PERM_COMMIT of it until
its build ends, and the build starts only when no pass or gather reads the bank. A pass or gather
that needs the bank waits for the build, as it does for a rebuild, and one that still reads the bank
delays the build until it ends. Apart from a rebuild that is running, such a read is the only thing
that delays the build of a commit.

A PERM_COMMIT that concerns a valid bank builds it again. This happens when PERM_COMMIT is written
once more after a commit that passed its check, with no PERM_CTRL or PERM_DATA write in between, so
that the load of PERM_CTRL still holds exactly the table length. The bank keeps its valid flag
during such a commit, and its build writes the same inverse table. A job that names the bank and is
pushed while the commit is pending or building passes validation. Its passes and gathers on the
bank wait for the build to end, and the job then completes as if the commit had not been written,
with status OK and the same decoded bits. A job that names the bank and is still queued or active
when PERM_COMMIT is written makes that write refused under the rule above. A PERM_COMMIT after a PERM_CTRL to the bank leaves the
bank invalid until its build ends, so a job that names the bank and is pushed before then is
INVALID.

A direction of a valid bank can be found damaged (see below) while a commit of that bank is pending
and before its build starts, or before the PERM_COMMIT write. The damaged direction is then rebuilt
first, and the commit's build starts after that rebuild ends. The commit stays pending and the bank
stays held throughout. STATUS shows bits 16 and 17 set with bits 23:20 naming the committed bank
during the rebuild, then bit 16 alone. When the rebuild passes its check, the commit behaves as any
commit of a valid bank: it writes the same inverse table, the bank keeps its valid flag, IRQ_STATUS
bit 5 stays clear, and a job that names the bank and is pushed while the commit is pending completes
with status OK and the same decoded bits. The end of a commit's build clears the damage marked on
its bank, so no rebuild of the bank follows the commit.

A parity error in one direction of a valid bank makes the block rebuild that direction from the
other, and passes and gathers that need the bank wait until the rebuild ends. STATUS bit 17 is set
from the start of a rebuild until its end, and bits 23:20 give the bank under rebuild. The bank
keeps its valid flag during the rebuild, so a job pushed then that names it is not INVALID, and its
passes and gathers on the bank wait. A rebuild refuses no register write. A PERM_COMMIT that
arrives during a rebuild completes with OKAY and its build starts in the cycle after the rebuild
ends, or after a rebuild of its own bank that is due then, so the commit stays pending for up to
about three build times. While a commit is pending no rebuild of another bank starts, and such a
rebuild waits until the commit's build ends. STATUS then has bits 16 and 17
set, and bits 23:20 give the bank under rebuild until the rebuild ends and the committed bank
after it, with bit 17 clear. The committed bank is held from its PERM_COMMIT write on, so a job
that names it and is pushed during the rebuild waits for the end of the commit's build, not of the
rebuild. A PERM_DATA write during a rebuild loads the bank of PERM_CTRL as at any other time. A
PERM_CTRL to the bank under rebuild stops the rebuild. Damage to both directions, or a rebuild that
fails its check, clears the bank's valid flag in PERM_VALID. A job is checked against PERM_VALID only when it
is pushed. A decoder pass or feedback gather of a queued or active job that starts on a bank whose
valid flag has since cleared uses zero values and counts as a parity error, so the job retires with
PARITY.

Abort and watchdogs
~~~~~~~~~~~~~~~~~~~

A write to ABORT aborts every job that has not retired and whose tag equals bits 7:0, or every job
that has not retired when bit 8 is set. An INVALID job is not affected, and an abort that matches no
job has no effect. What an aborted job does depends on how far it has come.

=================================== =======================================================
job                                 outcome of the abort
=================================== =======================================================
not yet taken for binding           retires ABORTED in push order, binds nothing
bound, reception not ended          every port that has not finished the job stops serving
                                    it: a capture in progress ends and the port discards
                                    beats up to the next valid start beat, and a port that
                                    waits for the job's block no longer waits. The job
                                    retires ABORTED in push order
reception ended, waiting            retires ABORTED without being processed
processed                           stops at the end of its current iteration, as below
=================================== =======================================================

A processed job that is aborted makes every later decision a release without a packet, so each
user is released at its next decision, and no further iteration starts. A job that has not begun
its first iteration runs that one. The job retires once the users of its iteration have been
decoded and no packet of it is pending or in flight. No packet of the job starts after the abort,
as stated under Bit packets. With 8 users on 4 antennas the job retires no more than 12,000 cycles
after the ABORT write is answered, plus the time that ``m_axis_bits`` takes to accept the packet in
flight and any wait for a permutation bank build or rebuild. A job that makes no progress after the
abort is recovered by the processing watchdog instead, and retires no later than WATCHDOG plus 16
cycles after its last progress. With WATCHDOG at zero such a job is not recovered.

The input watchdog runs while TIMEOUT is not zero. Its counter serves the oldest bound job whose
reception has not ended. It restarts when a job becomes that job, in every cycle in which a port
takes a beat of a block that it captures for the job, and in every cycle in which a port holds the
valid start beat of the job's block in its input register while it waits for a free slot. The counter may see a beat up
to 4 cycles after the port takes it. When the counter reaches TIMEOUT, the job's reception stops
as for an abort and the job retires TIMEOUT. A job may become the oldest right after the blocks of
the job ahead of it have ended, so TIMEOUT must exceed the block period.

A job whose reception an abort or the input watchdog stops retires (``c_retire`` of status word 3)
no later than 10 cycles after the expiry or after the cycle in which ``s_axi_bvalid`` rises for the
ABORT write, or 3 cycles after the retirement of the last job taken for binding before it (INVALID
jobs included), whichever is later.

The processing watchdog runs while WATCHDOG is not zero and a job is processed, and it goes on
running after the job has failed by an abort or a parity error. Its counter restarts when the
job's processing begins and in every cycle in which the job makes progress: a frequency pass
position, an output beat of the forward or the inverse transform, a gather beat, a decoded block,
or a word taken on ``m_axis_bits``. When the counter reaches WATCHDOG, the job is flushed, and it
fails with WATCHDOG unless it has failed before. A stall of ``m_axis_bits`` is no progress, so a job
whose packets are held back for WATCHDOG cycles is flushed and its packets not yet started are
dropped. In normal operation progress pauses for about 1,200 cycles at the end of a user's decode
and for every permutation bank build or rebuild that runs ahead of one that the job waits for (4,356
cycles each), so WATCHDOG must exceed 1,200 cycles plus 4,356 for each such build and the longest
stall that the receiver of ``m_axis_bits`` may apply. WATCHDOG should not be set below 8,192.

Each watchdog expires in the cycle in which its counter, counting from zero at its restart, equals
its limit. A write that changes TIMEOUT or WATCHDOG restarts that counter, and a write of the same
value does not. While a limit is zero its counter stays at zero. The processing watchdog does not expire again for a job that is being
flushed, and a write of WATCHDOG during the flush, zero included, does not stop it.

A flush ends the job wherever its pipeline stands, so a job that is stuck (for example behind a
decoder that never reports a block) is recovered without a reset. No packet of the job starts later
than 8 cycles after its first failure, as stated under Bit packets, and a packet already on
``m_axis_bits`` is completed. Once it has left, every transform, pass, gather and decode of the job
is abandoned, its sample and estimate slots are released and it retires. The job retires
(``c_retire`` of status word 3) no later than 16 cycles after the expiry, or 16 cycles after the
last word of the packet in flight is taken, whichever is later. Its CRC and iteration fields hold
the decisions made before the expiry, and its pivot field the clamps of its last frequency pass, or
zero when it had none. A pass cut short by the expiry counts the clamps of the positions solved up
to the expiry. The permutation banks, the trellis tables and the blocks received for later
jobs are kept. The processing of the next job begins after the flushed job has retired, and that job
is decoded as after a job that ended normally. The cycles that it waits for the flushed job count in
its word 3, so at 8 users and 8 iterations, which take about 66,200 cycles from the start of
processing, it stays within 70,000 cycles only when the flushed job retires within about 3,800
cycles of the next job's last input beat. A flush lasts from the expiry to the retirement. The
outcome of requests that arrive during it is given under Ordering. Parity errors seen during a
flush are not reported (IRQ_STATUS bit 3 is not set for them), although a damaged direction of a
permutation bank is still marked and rebuilt. An expiry within 4 cycles of the retirement that the
job would have had without it may leave the job with its own code and no flush.

The flush does not reach the bit packer. A packet in flight must end with ``tlast`` and the flush
waits for it, so a packer that is itself stuck is not recovered without a reset.

A job's status is its first failure. An abort or a timeout of a job that is still receiving
decides its status at once, whatever its ports have seen. Otherwise its reception ends MALFORMED
when a port saw a wrong length, else MISSING when a port saw a newer block. While a job is
processed, the first of a parity error, an abort and a watchdog expiry decides. Where two failures
of one job come within a few cycles of each other, either code may be reported. A job with no
failure ends OK or CRC. A job that fails before it is processed reports zero in its CRC, pivot and
iteration fields. Those of a job that fails while processed hold the users' CRC results and
iterations at its retirement and the pivot clamps of its last frequency pass.

The counters from CNT_JOBS to CNT_FAILED count from reset, modulo 2^32. CNT_CRC_FAIL adds the users
whose CRC failed of each job that retires OK or CRC. CNT_CRC_FAIL and CNT_PIVOT are updated when a
job retires from processing, a few cycles before its record leaves, and CNT_JOBS,
CNT_FAILED and the two cycle registers when the last word of a record is taken. CYCLES_LAST and
CYCLES_MAX are zero after reset.

Interrupt
---------

``irq`` comes from a flop and follows ``IRQ_STATUS AND IRQ_ENABLE`` one cycle late: it is high
from the rising edge after the one at which a bit of that term is set, and low from the rising edge
after the one at which the term becomes zero. An event and an enable change at the same edge
therefore leave no pulse on ``irq``.

Bit 0 is set when the last word of a status record is taken, and bit 6 as well when that record's
status is neither OK nor CRC. Bit 4 is set when a job retires from processing with a non-zero pivot
field, a few cycles before its record leaves. A bit stays set until software writes 1 to it.

Reset
-----

While ``rst_n`` is low every ``tready`` and ``tvalid`` output, ``s_axi_awready``,
``s_axi_wready``, ``s_axi_arready``, ``s_axi_bvalid``, ``s_axi_rvalid`` and ``irq`` are low. The
release of ``rst_n`` is synchronized inside the block (two flops), and each unit registers the
synchronized reset twice more before it reaches the unit's logic, so every unit leaves reset on
the same edge. The ready outputs rise after the fifth rising edge after the release, so the first
transfer on any port is accepted on the sixth edge.

Reset clears the job queue, every buffer's ownership, the framers (which then discard up to the
next valid start beat), the counters and the registers, which take their reset values: CTRL 0,
IRQ_ENABLE 0, PIVOT_FLOOR 64, every permutation bank invalid, and the trellis tables set to the
(5,7) code for QPSK and the four-state 16-QAM code given under pfd_dec in the microarchitecture.
Every other register resets to zero.

A low pulse of ``rst_n`` of any length, also one that ends between two rising edges of ``clk``,
resets the block, provided that it meets the minimum pulse width of the library's reset flops.

The block has one clock and one reset, so no part of it is reset alone.

Ordering
--------

============================================ ===============================================
requests that meet                           outcome
============================================ ===============================================
AXI4-Lite read and write in the same cycle   the write takes effect first
push when the queue is full                  refused with SLVERR, no job
push in the cycle a status record retires    the entry is freed first, the push is taken
two decoder lanes ready on m_axis_bits       lower user index first, packets never interleave
status record and bit packets of one job     every packet of the job before its record
table write while a job names the table      refused with SLVERR, the table is unchanged
permutation table write while a commit is    refused with SLVERR, the table is unchanged
pending
table write during a parity rebuild          accepted, a PERM_COMMIT builds when the rebuild
                                             ends, a PERM_CTRL to the rebuilt bank stops it
PERM_DATA after the load has reached the     accepted, the entry is dropped and the bank
table length                                 loses its valid flag, a rebuild of the bank
                                             runs to its end, a later push naming it is
                                             INVALID
PERM_COMMIT with a count other than the      fails at once with IRQ_STATUS bit 5, never
table length                                 pending, waits for no rebuild or build
damage to a bank whose commit is pending or  the damaged direction is rebuilt first, then
found before its PERM_COMMIT                 the commit builds, the bank stays valid if both
                                             pass, no rebuild follows the commit
push of a job that names a bank under        accepted (the bank is valid), the job's passes
rebuild                                      and gathers on the bank wait for the rebuild
PERM_COMMIT right after the last PERM_DATA   the table's last word is written before the build
push of a job that names a bank whose        accepted if the bank is valid, the job's passes
commit is pending or building                and gathers on the bank wait for the build
PERM_COMMIT while a pass or gather reads     accepted if no queued or active job names the
its bank                                     bank, the build starts when the read ends
pass or gather on a bank that became invalid zero values, the job retires with PARITY
abort of a job that has retired              no effect
abort of an INVALID job                      no effect, the job retires INVALID
abort in the cycle a job is taken for        the job retires ABORTED
binding
abort answered within 16 cycles after a      the job retires ABORTED, either stopped in
job's last input beat                        reception (word 3 and the CRC, pivot and
                                             iteration fields zero), or without being
                                             processed when a job is processed ahead of
                                             it (word 3 counted, the other fields zero),
                                             or after its first iteration
ABORT write while a packet of the aborted    the packet is completed, the job retires after
job is on ``m_axis_bits``                    its last word
abort of every queued job that processing    each aborted job retires ABORTED, its record
has not taken, with the queue full and       leaves in push order once ``m_axis_status``
``m_axis_status`` stalled                    takes records again, and a job pushed afterwards
                                             is processed and retires in push order
watchdog expiry of a job that has failed by  the job is flushed and keeps its first status
an abort or a parity error
ABORT naming a job that is being flushed     no effect, the job retires with its status
ABORT of other jobs, a push, any register    served as at any other time
access or a start beat on an input port
during a flush
IRQ_STATUS write of 1 that takes effect at   the bit stays set
the edge at which the bit's event occurs
CYCLES_MAX write that takes effect at the    the register is cleared and then takes that
edge at which a record's last word is taken  record's word 3
============================================ ===============================================
