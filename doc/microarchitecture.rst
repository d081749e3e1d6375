Microarchitecture
=================

The block is eight units under ``pfd_top``, which instantiates them and the reset synchronizer
and nothing else. Every unit
runs on ``clk`` and the synchronized reset, which it registers locally (``pfd_rst_local``, two
stages in every unit) before its logic. Shared leaf modules (RAM wrappers with parity, the reset
synchronizer and local release, FIFOs and skid buffers) are under ``rtl/common``. Constants and bus layouts
come from ``rtl/include/pfd_defs.vh``.

.. code-block:: text

   s_axi ──► pfd_ctl ──► m_axis_status, irq
               │ jobs ▲ retire
               ▼      │
   s_axis_est ──────► pfd_sch ◄────────────────────────────────┐
                     │  │  │  buffers R, Vbar, Y, vbar, H     │
   s_axis_ant0..3 ─► pfd_fft ──fwd──► (R, Vbar)               │
                     │  ▲ inv ──► pfd_ic (bias) ─► pfd_map ─► pfd_ilv ─► pfd_dec ─► m_axis_bits
                     │  │                          ▲   │         │ ▲         │
                     │  └──── Y ◄── pfd_ic ◄── pfd_slv │ soft    │ └─ext────┘
                     └─ H, R, Vbar ──┘                 └─────────► gather ─► fwd

Instance names in ``pfd_top`` are ``u_ctl``, ``u_fft``, ``u_slv``, ``u_ic``, ``u_map``, ``u_ilv``,
``u_dec`` and ``u_sch``. Nets between units carry the name of the driving port, so every boundary
named below can be probed in simulation as ``pfd_top.<net>``.

Schedule of one block
---------------------

1. Receive. ``pfd_sch`` takes the oldest job from ``pfd_ctl`` while fewer than two taken jobs
   wait for their antenna blocks, gives it the next sample slot in turn, and announces it to the
   framers. Each framer keeps a list of announced jobs and serves the oldest one it has not
   finished. A start beat of a job whose slot is still held waits under backpressure. A framer
   with no job left holds a start beat in the same way while a pushed job waits to be taken, and
   looks at it once the job is announced. The estimates framer in ``pfd_sch`` also needs a free
   estimate slot and holds its port otherwise. An INVALID job is taken without a slot and is not
   announced.
2. Front transform. When the job's blocks are complete and the previous job has retired, the
   forward engine transforms the job's antennas one after the other from the sample slot into
   ``R``. The sample slot is then released.
3. Frequency pass. For positions ``p = 0 .. 1023``, one every 2 cycles, ``pfd_sch`` presents
   ``H``, ``R`` and ``Vbar`` of position ``p`` to ``pfd_slv`` and ``pfd_ic`` in the same cycle. The
   pass starts when the last antenna's first output beat has been written and reads behind it.
   ``pfd_ic`` writes ``Y`` of every active user, and the first active user's ``Y`` also streams into
   the inverse engine.
4. Time pass. The inverse engine transforms every active user, the first one streamed during the
   pass and the others from ``Y`` back to back. Its output passes through the bias in ``pfd_ic`` and
   the metric computation in ``pfd_map`` into ``pfd_ilv``, which stores it in the user's decoder lane.
   Active users alternate between lanes in user order (the first active user on lane 0).
5. Decode. ``pfd_ilv`` deinterleaves each user into its lane at one trellis step per cycle.
   ``pfd_dec`` decodes, keeps the hard decisions, checks the CRC and returns extrinsic values, from
   which ``pfd_map`` forms soft values and the variance. ``pfd_sch`` decides each user's release.
6. Feedback, when any user goes on iterating. For each user decoded in this iteration, released
   or not, ``pfd_ilv`` gathers the soft values in channel order into the forward engine, which
   writes the user's ``Vbar``, and into the time-domain soft-symbol buffer. A user released in this
   iteration is gathered once more, so the others see the soft symbols of its final decode. The
   next frequency pass starts when every gathered user's ``Vbar`` is complete or being written
   ahead of the reader.
7. Retirement. When every active user is released and its packet has left, ``pfd_sch`` retires the
   job to ``pfd_ctl``, which sends the status record and frees the queue entry when the record has
   left.

Cycle budget
~~~~~~~~~~~~

Eight QPSK users on four antennas, counted from the last input beat.

======================================================== ==========
step                                                     cycles
======================================================== ==========
front transform until the last antenna's first output    2,070
frequency pass, 1,024 subcarriers at 2 cycles, latency   2,130
inverse transforms of users 2 to 8 after the pass         4,096
last decode end after the last inverse output            about 1,100
feedback gather and forward transform of the last user   about 530
iteration period                                         about 7,850
8 iterations, to the status record                       about 64,500
5 iterations, to the last bit out                        about 40,940
======================================================== ==========

The requirements' targets are 70,000 and 45,000 cycles. The solver pair takes a subcarrier every
2 cycles, twice the rate of one lane, because the pass and the decoders cannot overlap across the
barrier and a single lane would leave no slack.

Completion bound
~~~~~~~~~~~~~~~~

The processing of a job is bounded by the latencies of the engines that ``pfd_sch_seq`` waits for.
The processing time runs from the cycle in which ``pfd_sch_seq`` begins the head job (its
``head_ready`` while the sequencer is idle) to the job's ``sch_retire_valid`` pulse. A stall cycle is
not counted, neither in the processing time nor in any latency below. A cycle is a stall cycle when
the receiver of ``m_axis_bits`` holds a valid word, because a held packet stops the decoders behind
it, or when a permutation bank is held for a commit or a rebuild (``bank_hold`` of ``pfd_ilv``),
because a lane or gather that needs the bank waits for it. Each hold is itself bounded by the build
times given under ``pfd_ilv``. Each latency counts
the cycles after its event, and the response must come no later than the last of them.

========== ============================== ============================================ ================================= ==========
bound      engine                         event                                        response                          full size
========== ============================== ============================================ ================================= ==========
L_fwd      forward engine                 ``sch_fwd_start``                            ``fft_fwd_idle`` high             600
L_pass     pass, solver and combiner      ``pass_start``                               ``pass_busy`` low, and            3,000
                                                                                       ``slv_q0_valid``,
                                                                                       ``ic_sh_valid`` and ``inv_hold``
                                                                                       seen since the start
L_inv      inverse engine and ``Y``       ``inv_read_start``, or ``inv_last_ok`` low   ``inv_read_busy`` low, or         600
                                                                                       ``inv_last_ok`` high
L_assign   lanes of ``pfd_ilv``           the sequencer asks for a lane assignment     ``ilv_assign_ready``              800
L_dec      ``pfd_ilv``, ``pfd_dec`` and   a user's inverse input (``inv_hold_release`` ``dec_done_valid`` and            3,000
           ``pfd_map``                    or ``inv_read_start``)                       ``map_var_valid`` for the user
L_gather   gathers of ``pfd_ilv``         the oldest gather is started in the forward  ``ilv_gather_last``               600
                                          engine, or the gather before it ends
L_bits     packet path                    the latest ``sch_rel_valid`` or              ``dec_bits_idle`` high            300
                                          ``sch_dec_drop``
========== ============================== ============================================ ================================= ==========

Each user fed to the inverse engine in an iteration is decided once and gets its variance once, and
no other user does. The gains come only after the pass has ended, and a gather ends only after the
forward engine has started it. The bounds hold while the job is not flushed, except ``L_bits``,
which holds throughout, because the packet path is not flushed. The full-size values cover the
transform of 512 beats, the pass of 1,024 positions behind the last forward transform with the
solver's latency, a read of 512 beats from ``Y``, and a decode of 1,024 steps behind the other user
of the lane, each with a margin.

With ``A`` active antennas, ``U`` active users, ``I`` the largest cap among them and ``C`` the
context latency ``PFD_MAP_CTX_LATENCY`` (16), every step of a job ends within its bound, counted from
the event that starts it.

=========================================== ====================================== ============================================
step                                        starts at                              bound
=========================================== ====================================== ============================================
next forward start in the front transforms  the begin, or the forward start before S_front = L_fwd + 1
first user's inverse input released         ``pass_start``                         S_first = L_pass + C + L_assign + L_inv + 4
next user's inverse read started            the inverse input before               S_next = L_assign + L_inv + 4
every user of the iteration decided         the last inverse input                 S_decide = L_dec + 3
iteration end, or the next gather started   the last decision, or the gather       S_gather = L_fwd + L_gather + 2
                                            started before
drain                                       the end of the last iteration          S_drain = L_bits + 8
flush                                       the rise of ``proc_clear``             S_flush = L_bits + 16
retirement                                  ``head_finish``                        S_retire = N + 2
=========================================== ====================================== ============================================

Records leave in take order, so the INVALID jobs taken ahead of a finished job retire before it, one
per cycle. ``N`` is the number of them that have not retired (``sch_retire_valid``) by the end of
the cycle after ``head_finish``. At most 16 taken jobs wait for retirement, because pfd_ctl frees a
queue entry only when its record leaves. When the bound job ahead of the job is among them, the job
begins no earlier than the cycle after that job's retirement, and two of the INVALID jobs between
them have retired by the end of the cycle after the begin. When it is not, the job was taken after
that retirement and the INVALID jobs ahead of it have been retiring one per cycle since. ``N`` is at
most 12, which the proof of ``pfd_sch_fail`` shows on the RTL of ``pfd_sch_jobs`` and
``pfd_sch_seq``.

At most ``A + 2`` forward starts precede the first pass, because up to two gathers of the previous
job may still wait for the forward engine. At most ``U`` gathers start after the last decision of an
iteration, and a job runs at most ``I`` iterations. An iteration therefore ends within

   T_iter = S_first + (U - 1) S_next + S_decide + (U + 1) S_gather + 1

cycles of its pass start. A flush cuts short the step in which the watchdog expires, so every job
retires within

   T = (A + 2) S_front + I T_iter + S_drain + S_flush + S_retire + 1

cycles of its begin. For four antennas, eight users, a cap of 8 and ``N`` = 12 at the full-size
bounds, T is 228,805 cycles, against 66,275 measured by
``make test-top-target-eight-iterations-sim``. The bound takes every latency at its worst and one
after the other, where the schedule above overlaps them, so it is a guarantee of progress and not
the budget, which the targets' tests check.

Unit boundaries
---------------

Signals are listed once, at their driver. Widths come from ``pfd_defs.vh``. A complex value is
``{imag, real}``. "Pulse" means high for one cycle. Streams without ``ready`` are never stalled
by their receiver.

Flush
~~~~~

``pfd_sch`` drives ``sch_flush`` to ``pfd_fft``, ``pfd_slv``, ``pfd_ic``, ``pfd_map``, ``pfd_ilv``
and ``pfd_dec``. It is high for exactly ``PFD_FLUSH_CYCLES`` (8) consecutive cycles when a job
stopped by the processing watchdog is flushed, and only while no other job is processed, because
the next job's front transform starts only after the flushed job has retired. ``pfd_sch`` raises it
only while ``dec_bits_idle`` is high after its ``sch_dec_drop``, so no packet is pending or in flight.

Each unit passes ``sch_flush`` through one register stage at its boundary, which may be replicated
per submodule to share out the fan-out, so every copy is high in the same cycles. While the copies
are high, every input of the processing path is ignored and the control registers of the path
(valid flags, state machines, counters, FIFO and buffer pointers, buffer ownership flags and the
job's accumulators) go to their reset values. A queue without a clear is emptied by popping one
entry per cycle, so it must hold no more entries than ``PFD_FLUSH_CYCLES``. Data registers and RAM
contents are left as they are.
From the cycle after the registered copy falls, the unit is in the state that reset leaves it in,
apart from what it keeps, and it drives no beat, request or pulse of the processing path until new
work arrives. A read issued before the flush may still raise the unit's ``perr`` up to two cycles
after the registered copy rises, and ``pfd_sch`` ignores it.

========= ====================================================================================
unit      kept through a flush
========= ====================================================================================
pfd_fft   the framers, the binder, the sample slots and their flags, since reception is not
          flushed. Only the forward and inverse engines are flushed
pfd_ilv   the permutation banks, their valid, kind and damage flags, and the builder, so a
          load, commit or rebuild in progress goes on
pfd_dec   the trellis tables with their predecessor build, and the bit packer with its output
          FIFO. Both hard-decision buffers of each lane are free after the flush
others    nothing
========= ====================================================================================

pfd_ctl
~~~~~~~

Registers, job queue, descriptor validation, status records, interrupt and the table write paths.
The AXI4-Lite and ``m_axis_status`` ports are top-level ports.

======================== ===== ============ =================================================
signal                   dir   width        meaning
======================== ===== ============ =================================================
ctl_enable               out   1            CTRL.enable
ctl_pivot_floor          out   17           PIVOT_FLOOR, at least 16
ctl_job_valid            out   1            the oldest job neither taken by pfd_sch nor aborted
ctl_job_desc             out   PFD_DESC_W   its descriptor, with the INVALID bit
sch_job_take             in    1            pulse, pfd_sch takes the presented job
sch_retire_valid         in    1            pulse, the oldest taken job retires
sch_retire_code          in    4            status code
sch_retire_crc           in    8            users whose CRC passed
sch_retire_iters         in    32           iterations per user
sch_retire_pivots        in    16           pivot clamps of the last pass
sch_retire_cycles        in    32           cycles from the last input beat
ctl_abort_valid          out   1            pulse, ABORT written
ctl_abort_all            out   1            with it, bit 8
ctl_abort_tag            out   8            with it, bits 7:0
ctl_rx_timeout           out   32           TIMEOUT
ctl_proc_timeout         out   32           WATCHDOG
ctl_perm_cfg_valid       out   1            pulse, PERM_CTRL accepted
ctl_perm_bank            out   4            bank of PERM_CTRL
ctl_perm_kind            out   1            kind of PERM_CTRL
ctl_perm_wr_valid        out   1            pulse, one table entry
ctl_perm_waddr           out   11           its channel position
ctl_perm_wdata           out   11           its code position
ctl_perm_commit          out   1            pulse, PERM_COMMIT accepted
ilv_perm_busy            in    1            a build is running
ilv_perm_valid           in    16           valid flag per bank
ilv_perm_kind            in    16           kind per bank
ilv_perm_fail            in    1            pulse, a build found no permutation
ilv_perm_rebuild         in    1            a rebuild of a damaged direction is running
ilv_build_bank           in    4            bank of the running build or rebuild, else of
                                            the pending commit, else zero
ctl_trellis_wr_valid     out   1            pulse, TRELLIS_DATA accepted
ctl_trellis_table        out   1            TRELLIS_ADDR table
ctl_trellis_state        out   4            TRELLIS_ADDR state
ctl_trellis_branch       out   3            TRELLIS_ADDR branch
ctl_trellis_wdata        out   16           TRELLIS_DATA bits 15:0
dec_trellis_rdata        in    32           entry of each table at the TRELLIS_ADDR state and
                                            branch, table 1 in bits 31:16, registered in
                                            pfd_dec a cycle after the fields
sch_parity_err           in    1            pulse, a parity error was seen
fft_inv_sat              in    2            saturated inverse outputs this cycle
sch_busy_rx              in    1            a job is receiving
sch_busy_proc            in    1            a job is processing
======================== ===== ============ =================================================

The job queue holds a job from its push until its status record has left. ``pfd_ctl`` checks
table writes against the banks and modes of every job in the queue. It builds the record from the
queue entry (tag, block number, active users) and the retirement fields.

================== ==========================================================================
module             contents
================== ==========================================================================
``pfd_ctl``        the unit's ports and the five modules below, connected by name
``pfd_ctl_axi``    the AXI4-Lite slave, which holds one write and one read and executes them
                   one at a time, a read no earlier than the third cycle after a write, when
                   the pulses of the write and a trellis entry it wrote have been registered.
                   A held read holds off the next write address, so writes cannot starve it
``pfd_ctl_regs``   address decode, the refusals, the control and descriptor registers, the
                   pulses to the other units and the read multiplexer
``pfd_ctl_desc``   the pushed descriptor and its validation, registered one cycle ahead of
                   the push
``pfd_ctl_queue``  the 16 entries, the pointers, abort of jobs not yet taken, the retirement
                   fields and the status record
``pfd_ctl_events`` IRQ_STATUS, IRQ_ENABLE and the counters
================== ==========================================================================

The queue has three pointers with a lap bit each. Entries from the head to the tail hold jobs
whose record has not left, and the take pointer sits between them: the entries before it have
been taken by ``pfd_sch`` or aborted, and none from it to the tail has been taken. The offered job
is the first entry from the take pointer that is neither taken nor aborted. It is found in the
same cycle: the 16 live flags are rotated to start at the take pointer and the lowest set bit is
picked. ``ctl_job_valid`` is therefore high in every cycle in which such a job is queued, from the
cycle after its push, however many aborted entries lie ahead of it. This matters because a port
with no job discards a start beat while ``ctl_job_valid`` is low. In every cycle the take pointer
moves to the offered job, past it when ``pfd_sch`` takes it, or to the tail when no job is live.
With a full queue whose jobs have all been taken or aborted it stands one lap ahead of the head
and is not mistaken for a pointer at the head.

The pick is not pipelined. The path from the entry flags through the rotate, the pick, the
descriptor multiplexer and the take decision of ``pfd_sch`` back to the take pointer is a few tens
of gate levels, about as deep as a 32-bit add stage, so it is expected to fit the 3.0 ns clock.
An abort marks every queued job not yet taken whose tag matches (or all of them), except a job
taken in the same cycle, and an INVALID job keeps its status. The record of the head job is loaded
in the cycle after the job has retired and leaves as four words.

pfd_fft
~~~~~~~

Four framers, two sample slots (four antennas of 1,024 samples each), the forward engine and the
inverse engine. The antenna ports are top-level ports.

======================== ===== ============ =================================================
signal                   dir   width        meaning
======================== ===== ============ =================================================
sch_flush                in    1            flush of both engines (see Flush)
ctl_enable               in    1            framers accept blocks only while set
sch_job_waiting          in    1            a pushed job has not been taken, so a framer
                                            with no job holds a start beat
sch_bind_valid           in    1            pulse, a job is announced to the framers
sch_bind_slot            in    1            its sample slot
sch_bind_block           in    16           its block number
sch_bind_mask            in    4            its antennas
sch_bind_prefix          in    8            its prefix length
fft_rx_done              out   1            pulse, every framer has finished the oldest
                                            announced job
fft_rx_slot              out   1            its slot
fft_rx_code              out   4            OK, MALFORMED or MISSING (worst over the antennas)
fft_rx_shift             out   4            input shift ``s`` of the job
fft_rx_age               out   32           cycles from the acceptance of the job's last
                                            antenna beat at its port to this cycle
                                            (saturating)
fft_rx_captured          out   1            some antenna captured a block for the job, so
                                            ``fft_rx_age`` holds
fft_rx_beat              out   2            per sample slot, a port took a beat of a block it
                                            captures for the unreported job of that slot, or
                                            holds that job's start beat waiting for the slot
sch_rx_stop              in    1            pulse, stop the reception of a job
sch_rx_stop_slot         in    1            the sample slot of that job
sch_fwd_start            in    1            pulse, start a forward transform
sch_fwd_src              in    1            0 sample slot, 1 soft-symbol stream
sch_fwd_slot             in    1            sample slot (source 0)
sch_fwd_ant              in    2            antenna (source 0)
sch_fwd_shift            in    4            input shift
fft_fwd_idle             out   1            a start is accepted this cycle
ilv_gather_valid         in    1            soft-symbol stream beat (source 1)
ilv_gather_data          in    PFD_PAIR_W   time indices ``j`` and ``j + 512``, Q1.14
fft_fwd_valid            out   1            output beat
fft_fwd_addr             out   9            beat index ``j``
fft_fwd_data             out   PFD_PAIR_W   positions ``2j`` (bits 31:0) and ``2j + 1``
fft_fwd_last             out   1            beat 511
sch_slot_release         in    1            pulse, the slot's samples are no longer needed
sch_slot_release_slot    in    1            that slot
sch_inv_valid            in    1            inverse input beat (gaps allowed)
sch_inv_data             in    PFD_YPAIR_W  positions ``2j`` (bits 47:0) and ``2j + 1``
sch_inv_last             in    1            beat 511
sch_inv_sh               in    5            output shift, sampled 36 cycles after the last
                                            input beat of a transform
fft_inv_valid            out   1            output beat
fft_inv_addr             out   9            beat index ``j``
fft_inv_data             out   PFD_PAIR_W   time indices ``j`` (bits 31:0) and ``j + 512``
fft_inv_last             out   1            beat 511
fft_inv_sat              out   2            output saturated, per lane
fft_perr                 out   1            pulse, parity error in a sample slot or delay line
======================== ===== ============ =================================================

A framer finishes a job when it has captured the job's block, or failed it, or when the job does
not use its port. The inverse engine takes transforms back to back: the next input may start
while the previous output drains.

Both engines are two-lane feedforward pipelines of ten butterfly sections. In section ``b`` the
two lanes carry the array entries that differ in bit ``b`` (bits 9 down to 0 in the forward engine,
0 up to 9 in the inverse engine), and a commutator after the section swaps the lane with the next
bit. The first butterfly of a stage applies the trivial rotation of its last quarter by selecting
between adder results. Stages 1 to 4 multiply both lanes by twiddles (after the second butterfly
in the forward engine, before it in the inverse engine), with one complex multiplier per lane. A
complex multiplier cuts the data operand into two or three parts of at most 13 bits, registers the
products and adds them with the rounding constant in one sum, so every real product is exact. The
twiddle table ``pfd_fft_twiddle_rom.v`` holds the first octant (129 entries) and is written by
``rtl/fft/gen_twiddle.py``, which checks the octant fold against all 1,024 entries. Values carry
``w + k + 1`` bits after ``k`` butterflies from a ``w``-bit input, which ends at ``PFD_FWD_ACC_W``
and ``PFD_INV_ACC_W`` and leaves room for the growth of a twiddle product, so nothing wraps.

A commutator holds two queues of ``D`` entries each, where ``D`` is the distance of the bits it
swaps (1 to 256). The first half of a block of ``2D`` beats fills both, the second half leaves
paired with the live beats, and the rest leaves at one beat per cycle as soon as the block is
complete, with or without further input. Input gaps therefore delay only the beats that wait for
input, and every transform leaves as 512 consecutive beats a fixed time after its last input beat.
A new transform may follow the last beat of the previous one directly. Queues of more than 4,096
data bits are ``pfd_ram_tp`` instances with parity, the others are flops.

======================================================= ========================================
from                                                    cycles
======================================================= ========================================
``sch_fwd_start`` of a slot transform to beat 0 out     549
last ``ilv_gather_valid`` beat to beat 0 out            37
last ``sch_inv_valid`` beat to beat 0 out               38
last ``sch_inv_valid`` beat to the sampling of          36
``sch_inv_sh``
======================================================= ========================================

The inverse engine samples ``sch_inv_sh`` once per transform, in the cycle given above, and uses
it for all 512 output beats, so the value need not be held beyond that cycle and the next
transform's value may follow at once.

A slot transform reads both halves of the antenna every other cycle for 512 cycles. A soft-symbol
transform takes ``ilv_gather`` beats from the cycle after ``sch_fwd_start`` until 512 have arrived.
``fft_fwd_idle`` is high while no transform is being fed and in the cycle in which the last beat
of the current one is fed, so a start in that cycle follows without a gap. Each sample slot is
eight RAMs of 256 words, one per antenna and half block, and a word holds two consecutive samples.

Each antenna port passes through a ``pfd_skid`` buffer, so ``tready`` comes from a register. The
framer checks the start flag and the CRC-8 of the block number, and compares numbers as the
interface specification states. ``ctl_enable`` is looked at on start beats only, so a capture in
progress completes when it drops. A start beat that ends a capture early, or that carries a newer
number than the job waits for, finishes that job and stays on the port for one more cycle, in which
it is looked at against the next job. A framer that has finished every announced job holds a valid
start beat on the port while ``sch_job_waiting`` is high, and looks at it against the job once the
job is announced. ``sch_job_waiting`` is high up to the cycle of the job's ``sch_bind_valid``, and
the binder lists the job from the next cycle, so no cycle is left in which the beat could be
discarded. Such a beat does not show on ``fft_rx_beat``, since it belongs to no announced job. The
framers share a list of at most two announced jobs, which name different slots. A job does not
capture into a slot that still holds an earlier reported job, and its start beat waits on the port
until ``sch_slot_release`` frees the slot. Every slot reported by ``fft_rx_done`` stays held until
it is released, whatever its code. ``fft_rx_done`` is high 5 cycles after the port takes the beat
that finishes the last antenna of the job. Its code is MALFORMED if any antenna's block had the
wrong length, else MISSING if any antenna saw a newer block, else OK.

``sch_rx_stop`` names an announced job that has not been reported by its sample slot. The two
unreported jobs name different slots, and ``pfd_sch`` drives a stop only in a cycle after the job's
``sch_bind_valid`` and before it has seen the job's ``fft_rx_done``. A stop in or after the cycle of
the job's report has no effect, and since a job is announced no earlier than two cycles after the
report that frees its place in the list, a stop never reaches the job announced next on that slot.
A stop in the report cycle of its slot's job is dropped even if a later job on the slot were listed,
and a stop in the cycle of a job's ``sch_bind_valid`` applies to that job. From the cycle after the
stop, no framer writes a beat for the job. A framer that captures the job's block ends the
capture and discards beats up to the next valid start beat, a framer that waits for the job's
block finishes the job at once, and a framer that comes to the job later finishes it without
looking at its port. The job is reported on ``fft_rx_done`` in announcement order, at most 8 cycles
after the stop once every job ahead of it has been reported, with the code and age its ports left,
which ``pfd_sch`` ignores. A stop that names no such job has no effect.

``fft_rx_beat`` drives the input watchdog of ``pfd_sch``. Its bit for a slot is high 3 cycles
after a port takes a beat of a block that it captures for the slot's job. When the job's start
beat has to wait for the slot, the bit stays high from 3 cycles after the port took that beat until
the capture begins. A beat that queues behind a start beat which the port keeps for one more cycle,
to finish the job ahead, shows after 4 cycles. Every beat of a job shows before the job's report.

Beside each skid buffer, ``pfd_skid_age`` keeps the age of the beats it holds, counted from the
port's handshake, so a framer knows how long ago the port accepted the beat it looks at. A framer
that finishes a job reports the age of the block's last captured beat: the beat it takes with the
finish, or, when a start beat cuts the block short, the latest beat it took before. The binder keeps,
per announced job, the smallest age reported by its antennas and ages it every cycle, so
``fft_rx_age`` counts from the acceptance of the job's last antenna beat whatever the framers'
latency.

====================================== ===================== =====================
resource                               forward engine        inverse engine
====================================== ===================== =====================
complex multipliers                    8                     8
multipliers of at most 14 x 16 bits    64                    96
delay queue bits in RAM (data)         28,160                51,712
delay queue bits in flops              10,640                15,776
====================================== ===================== =====================

The sample slots hold 2 x 4 x 1,024 samples of 32 bits in sixteen 256 x 64-bit RAMs.

A flush clears the feed, the soft-source queue, and the valid flags, beat counters, twiddle
indices, commutator counters and delay queue pointers of both engines, so the transforms in flight
are lost. The framers, the binder and the sample slots are not flushed, and a block that arrives
during the flush is captured and reported as usual. Each engine has its own registered copy of
``sch_flush``. ``fft_fwd_idle`` is low while the copy is high, and a start or an inverse input beat
is taken again from the second cycle after ``sch_flush`` falls.

pfd_slv
~~~~~~~

Two solver lanes, each taking every other subcarrier, so the unit takes one subcarrier every 2
cycles. The output follows its input by exactly ``PFD_SLV_LATENCY`` cycles.

======================== ===== ================================================================ =================================================
signal                   dir   width                                                            meaning
======================== ===== ================================================================ =================================================
sch_flush                in    1                                                                flush (see Flush)
sch_pass_valid           in    1                                                                subcarrier beat, at most one every 2 cycles
sch_pass_pos             in    10                                                               position ``p``
sch_pass_first           in    1                                                                first position of a pass (clears the gains)
sch_pass_last            in    1                                                                last position of a pass
sch_pass_h               in    PFD_H_BUS_W                                                      ``H[u][a]`` at bits ``24 (4u + a)``
sch_pass_users           in    8                                                                active users, stable during the pass
sch_pass_ants            in    4                                                                active antennas, stable during the pass
sch_pass_n0              in    20                                                               ``N0``, stable during the pass
sch_pass_var             in    PFD_VAR_BUS_W ``var[u]`` at bits ``16u``, stable during the pass
ctl_pivot_floor          in    17                                                               pivot floor
slv_out_valid            out   1                                                                solver output beat
slv_out_pos              out   10                                                               position
slv_out_x                out   PFD_X_BUS_W                                                      ``x[u][a]`` at bits ``56 (4u + a)``
slv_out_r                out   6                                                                normalization ``r``
slv_out_clamps           out   3                                                                pivots clamped on active antennas (0 to 4)
slv_q0_valid             out   1                                                                pulse, the gains of the pass are final
slv_q0                   out   PFD_Q0_BUS_W ``q0[u]`` at bits ``32u``
======================== ===== ================================================================ =================================================

Beats alternate between the lanes, across pass boundaries too, and the first beat after reset goes
to lane 0. A lane therefore sees a beat at most every 4 cycles, and every step of its pipeline runs
at a fixed offset from the beat. Each lane shares its multipliers over those 4 cycles: the
Hermitian matrix is formed four real entries per cycle (the diagonal first, so that the
normalization can start), each column of the factorization has one pivot unit and one unit that
forms ``l`` for its entries in consecutive cycles, and the substitutions and the gain terms handle
two users per cycle. Values that belong to a subcarrier as a whole wait in registers that load once
every 4 cycles, which is correct for any beat spacing of at least 2.

================================== =============================================================
step of a lane                     cycles after the beat reaches the datapath
================================== =============================================================
matrix entries ``A``               6 (diagonal) to 9
pivots ``d0`` to ``d3`` clamped    7, 15, 23, 31
``y`` and ``e`` of the pivots      10, 18, 26, 34
solve, users 0 and 1 first         36 to 53
gain term ``t`` of user pair ``q`` ``48 + q``
``x`` of the last user pair        56
================================== =============================================================

The datapath needs 58 cycles from ``sch_pass_valid`` to ``slv_out_valid``. The beat waits the
remaining ``PFD_SLV_LATENCY - 58`` cycles at the lane input, where a subcarrier is narrowest.

The unit is built from the modules below. ``pfd_slv_ldl`` owns the offset strobes of the
factorization and the registers that hold the entries of ``A`` and the floor until their column
takes them. It passes the strobes to its two parts, which share no other state.

======================== ============================================================================
module                   contents
======================== ============================================================================
pfd_slv                  input forcing, lane selection, output select and the gain accumulators
pfd_slv_lane             one lane: input register, latency padding and the three stages below
pfd_slv_gram             Hermitian matrix, normalization ``r`` and ``A``
pfd_slv_ldl              factorization: offset strobes, entries of ``A`` and the floor in flight
pfd_slv_ldl_columns      columns of ``L``: pivots ``d1`` to ``d3``, updates of ``c``, factors ``l``
pfd_slv_ldl_pivots       pivot ``d0``, the four reciprocals, clamp flags and their count
pfd_slv_pivot            one pivot with its clamp (1 to 3 terms)
pfd_slv_lunit            the factors ``l`` of one column, one entry per cycle
pfd_slv_recip            reciprocal, also used by ``pfd_map``
pfd_slv_recip_table      seed table of the reciprocal (generated)
pfd_slv_solve            forward, diagonal and back substitution for user pairs, and the gain terms
pfd_slv_fwd_row          one row of the forward substitution
pfd_slv_diag             the diagonal step ``w2``
pfd_slv_back_row         one row of the back substitution
pfd_slv_gain             gain term ``t`` of one user
pfd_slv_chain            registers that load on given strobes
pfd_slv_pipe             plain delay line
pfd_slv_round            rounding shift with saturation
pfd_slv_sat              saturation
======================== ============================================================================

The unit forces the estimates of inactive users and antennas and the variances of inactive users to
zero itself, so an inactive user gets zero ``x`` and zero gain whatever ``sch_pass_h`` carries. A
pivot floor below ``PFD_FLOOR_MIN`` acts as ``PFD_FLOOR_MIN``. Each user's gain accumulator
saturates at ``PFD_GAIN_ACC_W`` bits, which changes no ``q0``, because every sum of
``2^(PFD_GAIN_W + 10)`` or more gives the largest ``q0``. ``slv_q0_valid`` is asserted with the ``slv_out_valid`` of the position that carried
``sch_pass_last``, and ``slv_q0`` holds its value until the last position of the next pass has been
accumulated.

A flush clears the offset strobes and valid flags of both lanes and of the reciprocals, the gain
accumulators and ``slv_q0``, and sets the lane selection back to lane 0. Each lane and the output
stage have their own registered copy of ``sch_flush``. A beat is taken again from the second cycle
after ``sch_flush`` falls, and its output follows after ``PFD_SLV_LATENCY`` cycles as usual.

The reciprocal ``pfd_slv_recip`` is a module of its own, which ``pfd_map`` also instantiates. Its
result follows ``in_valid`` by ``LATENCY`` (3) cycles, and ``out_y`` and ``out_e`` hold until the
next result. ``in_d`` must lie in 1 to ``2^18 - 1`` and should come from a register, because the
first stage holds the normalizing shift and the seed table.

======================== ===== ============ =================================================
signal                   dir   width        meaning
======================== ===== ============ =================================================
flush                    in    1            clear the results in flight
in_valid                 in    1            a divisor
in_d                     in    18           ``d``
out_valid                out   1            ``LATENCY`` cycles after ``in_valid``
out_y                    out   19           ``y``, with ``1/d ~ y * 2^-(17 + e)``
out_e                    out   5            ``e = bitlen(d)``
======================== ===== ============ =================================================

The seed table ``pfd_slv_recip_table.v`` is written by ``rtl/slv/gen_recip_table.py``.

pfd_ic
~~~~~~

The expected spectrum, the residual and the combiner in the frequency pass, and the bias in the
time pass. Of the pass beat the frequency side takes ``sch_pass_valid``, ``sch_pass_first``,
``sch_pass_last``, ``sch_pass_h``, ``sch_pass_users`` and ``sch_pass_ants`` (same cycle as
``pfd_slv``), and of the solver output ``slv_out_valid``, ``slv_out_pos``, ``slv_out_x``,
``slv_out_r``, ``slv_q0_valid`` and ``slv_q0``, plus:

======================== ===== ============== ===============================================
signal                   dir   width          meaning
======================== ===== ============== ===============================================
sch_flush                in    1              flush (see Flush)
sch_pass_r               in    PFD_R_BUS_W    ``R[a]`` at bits ``32a``
sch_pass_vbar            in    PFD_VBAR_BUS_W ``Vbar[u]`` at bits ``32u``
sch_pass_fb              in    8              users with soft symbols, stable during the pass
sch_pass_eh              in    4              estimate exponent
sch_pass_s               in    4              antenna input shift
sch_pass_sv              in    32             ``sv[u]`` at bits ``4u``
ic_y_valid               out   1              combiner output beat
ic_y_pos                 out   10             position
ic_y_data                out   PFD_Y_BUS_W    ``Y[u]`` at bits ``48u``, zero if inactive
ic_sh_valid              out   1              pulse, the pass's peaks and gains are final
ic_sh                    out   PFD_SH_BUS_W   inverse output shift ``sh[u]`` at bits ``5u``
ic_perr                  out   1              pulse, parity error in the residual buffer
sch_tz_valid             in    1              time-pass beat
sch_tz_addr              in    9              beat index ``j``
sch_tz_user              in    3              user
sch_tz_z                 in    PFD_PAIR_W     inverse output of the beat
sch_tz_vbar              in    PFD_PAIR_W     previous soft symbols at ``j`` and ``j + 512``
sch_tz_q0                in    32             ``q0`` of the user
sch_tz_sh                in    5              ``sh`` of the user
sch_tz_last              in    1              beat 511
ic_tz_valid              out   1              detector output beat
ic_tz_addr               out   9              beat index
ic_tz_user               out   3              user
ic_tz_data               out   PFD_PAIR_W     ``zt`` at ``j`` and ``j + 512``
ic_tz_last               out   1              beat 511
======================== ===== ============== ===============================================

Each pass beat is worked in two slots on consecutive cycles. The expected spectrum has 16 complex
12 x 16 multipliers and takes antennas 0 and 1 in the first slot and antennas 2 and 3 in the
second. Only users in both ``sch_pass_users`` and ``sch_pass_fb`` contribute. The residual word
of a beat holds the four residuals with the pass flags, the active users and ``s + eh``. It is
written into a 64-word buffer behind the two-port RAM wrapper and read with the solver output of
the same beat, which arrives exactly ``PFD_SLV_LATENCY`` cycles after the pass beat, so the
residual is held for that long. The combiner has 16 complex multipliers and takes users 0 to 3 in
the first slot and users 4 to 7 in the second. Each 28 x 17 product is split into two 14 x 17
halves that are summed in the next stage.

``ic_y_valid`` comes at most once every 2 cycles, with ``Y`` of every user outside
``sch_pass_users`` forced to zero. The peaks restart with the beat that carries
``sch_pass_first``, and ``ic_sh`` holds its value until the next ``ic_sh_valid``. ``sch_tz_last``
passes through as ``ic_tz_last``.

=================================================================== ==========================
path                                                                cycles
=================================================================== ==========================
``sch_pass_valid`` to ``ic_y_valid``                                ``PFD_SLV_LATENCY`` + 6
``slv_out_valid`` to ``ic_y_valid``                                 6
last ``ic_y_valid`` of a pass to ``ic_sh_valid``, at the earliest 3
``slv_q0_valid`` to ``ic_sh_valid``, at the earliest                2
``sch_tz_valid`` to ``ic_tz_valid``                                 4
=================================================================== ==========================

A flush clears the valid pipelines of both passes, the pointers of the residual buffer, the
peaks, the held gains and ``ic_sh``, as reset does. Residual words already written stay in the
buffer and are overwritten by the next pass.

pfd_map
~~~~~~~

======================== ===== ============ =================================================
signal                   dir   width        meaning
======================== ===== ============ =================================================
sch_flush                in    1            flush (see Flush)
sch_ctx_valid            in    1            pulse, load a user's context
sch_ctx_user             in    3            user
sch_ctx_mode             in    1            its mode
sch_ctx_q0               in    32           its ``q0``
sch_ctx_var              in    16           its ``var``
sch_ctx_sh               in    5            its ``sh``
ic_tz_*                  in                 as driven by pfd_ic
map_llr_valid            out   1            metric beat
map_llr_addr             out   9            beat index ``j``
map_llr_user             out   3            user
map_llr_data             out   32           QPSK: ``L0(j)``, ``L1(j)``, ``L0(j+512)``,
                                            ``L1(j+512)`` from bit 0 upwards, 8 bits each.
                                            16-QAM: ``MI(j)``, ``MQ(j)``, ``MI(j+512)``,
                                            ``MQ(j+512)`` in the same places
map_llr_last             out   1            beat 511
dec_ext_*                in                 as driven by pfd_dec
dec_app_data             in    320          as driven by pfd_dec
map_sv_valid             out   2            soft-value beat per lane
map_sv_step              out   20           trellis step ``t`` per lane
map_sv_data              out   64           per lane, soft components of code bits ``2t`` and
                                            ``2t + 1``, Q1.14, 16 bits each. 16-QAM: soft
                                            symbol ``sv`` of code symbol ``t``, ``{im, re}``
map_var_valid            out   2            pulse per lane, the user's variance is final
map_var_user             out   6            user per lane
map_var                  out   32           ``var`` (Q1.15) per lane
map_sv_peak              out   32           soft-value peak per lane
======================== ===== ============ =================================================

A context must be loaded at least ``PFD_MAP_CTX_LATENCY`` cycles before the user's first
``ic_tz_valid``. The unit keeps one context per user: its mode, the metric scale (``C`` for QPSK,
``Cu`` for 16-QAM), the shift code of the metric rounding, a flag for ``q0 = 0`` and the soft-symbol
scale ``Bs``. Two instances of the solver's reciprocal (``pfd_slv_recip``) serve it, one for the
denominator ``1 - var q0`` and one for ``q0 >> ds``, both started by every load. The metric context
takes effect 4 cycles plus the reciprocal's latency after ``sch_ctx_valid``, so that latency must
be at most 12 cycles, and ``Bs`` follows 2 cycles later. Reset leaves every context at zero gain in
QPSK mode, so a user that was never loaded gets zero LLRs.

The detector side applies the same product, rounding shift and symmetric saturation in both modes
and differs only in the scale and shift that the context holds. A 16-QAM shift below the largest
left shift is taken as the largest, which is exact because every nonzero product then saturates.

On the decoder side the mode comes from the context of ``dec_ext_user``. For a QPSK user each lane
takes ``X[2t]`` from bits 7:0 and ``X[2t + 1]`` from bits 15:8 of its 16 bits of ``dec_ext_data``
and ignores ``dec_app_data``. For a 16-QAM user it takes ``P[t](c)`` from bits ``10c`` of its 160
bits of ``dec_app_data`` and ignores ``dec_ext_data``. At least one of the 16 values of every
16-QAM beat must be zero, as the decoder's best code symbol is, because this keeps ``S`` within
8,192 to 131,072 and every shift that depends on ``es`` within its five values. QPSK beats wait in
a tag line beside the 16-QAM pipeline, so both modes have one latency and a lane may change mode
between blocks without a gap.

The variance sum and the peak of a lane cover every beat from the one after its previous
``dec_ext_last`` up to its next one. ``map_var``, ``map_var_user`` and ``map_sv_peak`` hold their
values until the lane's next ``map_var_valid``. ``Bs`` and the mode are read when a beat enters, so
a user's context must not be loaded again before its last decoder beat of the iteration.

The 16-QAM pipeline of a lane runs at one code symbol per cycle. Stage 1 is the capture of the
decoder beat.

===== ===========================================================================================
stage contents
===== ===========================================================================================
2     ``i(c)`` for the 16 values, each a 10 x 19 product with its rounding and limit
3     ``E[i(c)]`` and its sums over the four code symbols of each grid coordinate, per dimension
4     ``S``, ``NI``, ``NQ`` and ``NE`` from the eight coordinate sums; ``S`` enters the reciprocal
5     ``NE S``, ``NI^2`` and ``NQ^2``
6     ``W``
7     ``(ys, es)`` out of the reciprocal, ``W`` waits
8     ``W ys`` (38 x 19), ``Cm`` and ``Cv``
9     ``W1``, ``NI Cm`` and ``NQ Cm``
10    ``W1 Cv`` and ``sv``
11    ``v`` and the larger of ``|re sv|`` and ``|im sv|``
===== ===========================================================================================

============================================================ ==========
path                                                         cycles
============================================================ ==========
``sch_ctx_valid`` to the metric context in use               7
``sch_ctx_valid`` to ``Bs`` in use                           9
``ic_tz_valid`` to ``map_llr_valid``                         3
``dec_ext_valid`` to ``map_sv_valid``                        11
``dec_ext_valid`` with ``dec_ext_last`` to ``map_var_valid`` 13
============================================================ ==========

The unit is built from the modules below.

==================== ===========================================================================
module               contents
==================== ===========================================================================
pfd_map              the context, the detector side and one soft-value lane per decoder lane
pfd_map_ctx          per-user contexts, the two reciprocals and the scales ``C``, ``Cu`` and ``Bs``
pfd_map_llr          LLRs or metric values of two detector outputs per cycle
pfd_map_soft         one lane: capture, tag line, QPSK tables, variance sum and peak
pfd_map_qam          16-QAM soft symbol, variance term and magnitude of one code symbol per cycle
pfd_map_soft_table   ``c(X)`` and ``v(X)`` (generated)
pfd_map_exp_table    ``E[i]`` (generated)
==================== ===========================================================================

The two tables are written by ``rtl/map/pfd_map_soft_table.py`` and ``rtl/map/pfd_map_exp_table.py``.

A flush clears the valid pipelines, the reciprocals, the variance sums and peaks of both lanes and
every user's context, which is then at zero gain in QPSK mode as after reset. The tag FIFO of the
context loads is the shared ``pfd_fifo``, which has no clear, so it is popped in every flush cycle
instead. It holds at most four tags, fewer than ``PFD_FLUSH_CYCLES``, so it is empty when the flush
ends.

pfd_ilv
~~~~~~~

Permutation banks, per-lane metric and soft-value buffers, deinterleaving into the lanes and the
feedback gather.

======================== ===== ============ =================================================
signal                   dir   width        meaning
======================== ===== ============ =================================================
sch_flush                in    1            flush (see "Flush")
sch_assign_valid         in    1            pulse, a user's time pass is about to start
sch_assign_user          in    3            user
sch_assign_lane          in    1            its lane
sch_assign_bank          in    4            its permutation bank
sch_assign_mode          in    1            its mode
ilv_assign_ready         out   1            the lane has a free metric buffer
ilv_dec_valid            out   2            per lane, a trellis step's metrics
ilv_dec_ready            in    2            per lane
ilv_dec_data             out   32           per lane, QPSK ``L[2t]`` and ``L[2t + 1]``, 16-QAM
                                            ``MI`` and ``MQ`` of the channel symbol that
                                            carries code symbol ``t``, 8 bits each
ilv_dec_first            out   2            per lane, step 0
ilv_dec_last             out   2            per lane, step 1023
ilv_dec_user             out   6            per lane
ilv_dec_mode             out   2            per lane
sch_gather_start         in    1            pulse, gather one user's soft values
sch_gather_user          in    3            the user
ilv_gather_valid         out   1            beat to the forward engine and pfd_sch
ilv_gather_addr          out   9            beat index ``j``
ilv_gather_data          out   PFD_PAIR_W   soft symbols at ``j`` and ``j + 512``
ilv_gather_last          out   1            beat 511
ilv_perr                 out   1            pulse, parity error
ilv_perm_rebuild         out   1            a rebuild of a damaged direction is running
ilv_build_bank           out   4            bank of the running build or rebuild, else of
                                            the pending commit, else zero
======================== ===== ============ =================================================

The unit also takes the ``ctl_perm_*`` write path and the ``map_llr_*`` and ``map_sv_*``
streams. A user's soft values stay in its lane's soft-value buffer until the user started two
places later on the same lane overwrites them, so ``pfd_sch`` gathers a decided user at once
while any user may go on iterating. ``pfd_ilv`` holds a lane start while a gather that reads its
buffer runs or waits, and it queues one gather request behind a running one.

A flush clears the lanes with their metric-buffer states, the table streams of the lanes and of the
gather, the gather with its waiting request, the write and read state of the soft-value buffers,
and the lane, bank, mode and soft-value buffer recorded for each user. A lane that waited for a
rebuild forgets its block. The permutation banks, their valid, kind and damage flags, the table
load and the builder are not flushed, so a load, commit or rebuild goes on. The lanes, the gather
and the table streams register ``sch_flush`` for themselves to keep the fan-out of each register
low. A lane's output queue of eight entries is emptied by popping it, one entry per flush cycle.
``ilv_assign_ready``, ``ilv_dec_valid`` and ``ilv_gather_valid`` are low while the registered
flush is high.

pfd_dec
~~~~~~~

Two lanes, each a windowed max-log-MAP decoder at one trellis step per cycle with its own
hard-decision buffers, the two trellis tables and the ``m_axis_bits`` port.

======================== ===== ============ =================================================
signal                   dir   width        meaning
======================== ===== ============ =================================================
sch_flush                in    1            flush (see "Flush")
dec_ext_valid            out   2            per lane, extrinsic values of one step
dec_ext_step             out   20           per lane, step ``t``
dec_ext_data             out   32           per lane, ``X[2t]`` and ``X[2t + 1]``, zero for
                                            16-QAM
dec_app_data             out   320          per lane, 16-QAM code symbol a posteriori values
                                            ``P[t](c)`` at bits ``10c``, with ``dec_ext_valid``
dec_ext_user             out   6            per lane
dec_ext_last             out   2            per lane, the lane's last extrinsic beat of the
                                            block
dec_done_valid           out   2            pulse per lane, a block is decoded
dec_done_user            out   6            per lane
dec_done_crc             out   2            per lane, the CRC passed
sch_rel_valid            in    2            pulse per lane, decision on the decoded block
sch_rel_send             in    2            per lane, send the packet (else drop the block)
sch_rel_header           in    64           per lane, header word of the packet
dec_bits_idle            out   1            no packet pending or in flight
dec_bits_valid           out   1            ``m_axis_bits_tvalid``
sch_dec_drop             in    1            pulse, drop every packet not yet started
dec_perr                 out   1            pulse, parity error
======================== ===== ============ =================================================

Extrinsic beats may come in any step order. A lane accepts a new block only when one of its two
hard-decision buffers is free, so a decision must reach it before it finishes two more blocks.

The step input of each lane (``ilv_dec_valid``, ``ilv_dec_ready`` and the ``ilv_dec_*`` fields) is
registered in a skid buffer, so ``ilv_dec_ready`` is a register and depends on no input.

A lane runs three recursions on a common schedule of 32-cycle periods, one window per period. In
every period it stores the window it receives in one of four window banks, the training recursion
runs backwards over the window received one period earlier, the forward recursion runs over the
window received two periods earlier and writes its path metrics into the alpha store (two windows
of 16 states), and the output recursion runs backwards over the window received three periods
earlier. The output recursion starts from the training result (or from the terminated values for
window 31), reads the alpha store in reverse and produces the window's extrinsic values and hard
decisions in descending step order. The schedule stalls only while a step of the window being
received is missing. A block starts at a period boundary, so the first step of a block that is not
offered when the previous block's last window ends waits for the next boundary, at most 31 cycles.

Every add-compare-select step adds the candidates' path metrics and branch metrics, compares all
pairs on the wrapped 16-bit difference (a tie goes to the lower candidate) and selects one-hot, with
no normalization. A backward recursion takes the eight branches of a state as its candidates. The
forward recursion takes up to eight predecessor slots per state, which the table builds after reset
and after every write (130 cycles, during which the lanes take no step): the first branch from a
source state to a next state opens a slot, and parallel branches add their code symbols to it. A
table is therefore decoded exactly when no state has more than eight predecessor states, and every
state with a valid branch must also have an entering one.

Branch metrics are 11 bits wide. Each recursion forms the 16 symbol metrics of its step in one
stage after the window bank, from the step's two input values: the QPSK metric on code bits 0 and 1
(code bits 3 and 2 are ignored) in a QPSK block, and ``gamma(c)`` from ``MI`` and ``MQ`` in a
16-QAM block. The backward recursions pick the registered metric of a branch's code symbol. The
forward recursion needs the largest metric of every slot, so it reads its window one step ahead
and spends two stages on it. The first stage registers the 16 metrics and all 120 pairwise
comparisons, each formed straight from the two input values. The second selects the largest of
every slot's code symbols one-hot from the comparison bits and registers it, so no maximum and no
multiplexer by code symbol sits in the loop. The step read ahead at the end of a window is the
first step of the next forward window, which the training recursion reads in the same cycle, and
the forward recursion takes it from there.

The output stage forms ``m(b)`` for all 128 branches and takes class maxima in trees of 128 inputs
with registers after levels 2 and 5. Six trees serve code bits 0 and 1 and message bit 0 of a QPSK
block, and message bits 1, 2 and 0 of a 16-QAM block. Sixteen more take the largest ``m(b)`` of
each code symbol in a 16-QAM block. Their results are registered, and the next stage forms the
best metric over all branches from the two classes of message bit 0, subtracts each code symbol's
maximum and clamps to 1023. ``dec_app_data`` is zero in QPSK blocks and ``dec_ext_data`` is zero in
16-QAM blocks.

=========================================================== ========
figure                                                      cycles
=========================================================== ========
steps of one block, blocks back to back                     1,024
last step accepted to the last extrinsic beat, no stall     104
last extrinsic beat to ``dec_done_valid``, QPSK             6
last extrinsic beat to ``dec_done_valid``, 16-QAM           14
predecessor build after reset or a table write              130
=========================================================== ========

A lane decodes with the table of its mode. A block of the other mode waits until the lane has
finished every block in flight, and the lane then changes tables. Table 1 resets to the four-state
code for 16-QAM with parity-check polynomials 5 and 2 (octal) and two uncoded bits, whose table the
fixed-point specification gives. In a QPSK block bit 0 of a branch's message symbol is the message
bit, and in a 16-QAM block all three bits are.

Message bit ``m`` of a block is kept in bit ``m mod 32`` of word ``m / 32`` of a hard-decision
buffer, where a QPSK step ``t`` carries message bit ``t`` and a 16-QAM step carries bits ``3t`` to
``3t + 2``. A lane delivers the hard decisions of a window as one word of 32 or 96 bits. The buffer
writes a 96-bit word as three words in consecutive cycles, and the CRC check reads it as it comes,
one byte per cycle (4 bytes per window for QPSK and 12 for 16-QAM). ``dec_done_crc`` reports the
register check alone (the rule for a user with zero gain is applied by ``pfd_sch``). A packet is
the header word followed by words 0 to 31 with word 31 cut to its 14 payload bits (QPSK), or words
0 to 95 with word 95 cut to its 10 payload bits (16-QAM). Packets leave in the order of their
release decisions, and of two released in the same cycle the lower user goes first.

``sch_dec_drop`` drops every packet released with ``sch_rel_send`` high in an earlier cycle or in
the same cycle whose header word has not yet been valid on ``m_axis_bits``, and frees its buffer
at once. A packet whose header word is valid is completed. ``dec_bits_idle`` rises in the cycle
after the last word of the packet in flight, if any, is taken. A header word enters the output FIFO only after the previous
packet's words have left it, so a dropped packet never has a word there, at the cost of one idle
cycle between packets on ``m_axis_bits``.

Each hard-decision buffer holds 96 words in three rows of 32 flop words, and word ``w`` sits in row
``w / 32``. The rows keep every read index within its array.

A flush clears both lanes: the step skid buffer (emptied by popping it), the window schedule and
its stage copies, the valid pipeline of the output stage, the window word, the CRC check, and the
states of the hard-decision buffers with their decision queue, so both buffers of each lane are
free after it. The trellis tables with their predecessor build, and the bit packer with its release
queue and output FIFO, are kept. ``pfd_sch`` raises ``sch_flush`` only while ``dec_bits_idle`` is
high, so the packer has nothing to read then. Each lane and each pair of hard-decision buffers
registers ``sch_flush`` for itself. ``ilv_dec_ready``, ``dec_ext_valid`` and ``dec_done_valid`` are
low while the registered flush is high, and a release decision in that time is ignored.

pfd_sch
~~~~~~~

Block slots and their ownership, the estimates framer and the estimate slots, the buffers ``R``,
``Vbar``, ``Y`` and the time-domain soft symbols, the sequencing of passes, early termination and
retirement. It drives the ``sch_*`` signals above and takes the estimates port.

``pfd_sch_estfrm`` is the estimates framer with the two estimate slots, and ``pfd_sch_jobs`` takes
jobs, announces them and retires them in order. ``pfd_sch_seq`` sequences the head job through its
front transform, passes and iterations, and through a flush after a watchdog expiry. Under it, ``pfd_sch_iter`` keeps the users' state across
iterations, decides releases and hands out the feedback gathers, and ``pfd_sch_feed`` loads the time
pass contexts, assigns the users to the decoder lanes and feeds the inverse engine. ``pfd_sch_buf``
holds the block buffers, one module each with its writer and readers: ``pfd_sch_spectra`` for ``R``
and ``Vbar`` and the pass that reads them, ``pfd_sch_ybuf`` for ``Y`` and the inverse engine's
input, and ``pfd_sch_soft`` for the time-domain soft symbols and the time pass.

======================== ===== ============== ===============================================
signal                   dir   width          meaning
======================== ===== ============== ===============================================
s_axis_est_*             in                   estimates port (top level)
ctl_enable               in    1              start beats bind only while set
ctl_job_valid            in    1              as driven by pfd_ctl
ctl_job_desc             in    PFD_DESC_W     as driven by pfd_ctl
ctl_abort_*              in                   abort pulse, abort every job, tag
ctl_rx_timeout           in    32             input watchdog limit, 0 off
ctl_proc_timeout         in    32             processing watchdog limit, 0 off
fft_rx_*, fft_fwd_*      in                   as driven by pfd_fft
fft_inv_*                in                   as driven by pfd_fft, but for ``fft_inv_sat``
slv_out_valid            in    1              counts ``slv_out_clamps`` for the status
slv_out_clamps           in    3
slv_q0_valid, slv_q0     in                   gains of the pass
ic_y_*, ic_sh_*          in                   combiner output and inverse shifts
map_var_*, map_sv_peak   in                   variance and soft-value peak per lane
ilv_assign_ready         in    1              for the lane on ``sch_assign_lane``
ilv_gather_*             in                   gather beats
dec_done_*               in                   decoded blocks
dec_bits_idle            in    1              packets have left
dec_bits_valid           in    1              ``m_axis_bits_tvalid`` of ``pfd_dec``
m_axis_bits_tready       in    1              the block port, for the words taken
fft_rx_beat              in    2              per slot, a beat of the unreported job's block
sch_job_waiting          out   1              ``ctl_job_valid`` of the previous cycle, a
                                              pushed job has not been taken
sch_rx_stop              out   1              pulse, stop a job's reception in pfd_fft
sch_rx_stop_slot         out   1              its sample slot
sch_dec_drop             out   1              pulse, drop the packets not yet started
sch_flush                out   1              high for ``PFD_FLUSH_CYCLES`` cycles, flush the
                                              processing units after a watchdog expiry
fft_perr                 in    1              parity error in pfd_fft
ic_perr                  in    1              parity error in pfd_ic
ilv_perr                 in    1              parity error in pfd_ilv
dec_perr                 in    1              parity error in pfd_dec
======================== ===== ============== ===============================================

Estimates framer
""""""""""""""""

The framer serves the oldest taken job that it has not finished, as the binding rules of the
interface specification state. ``ctl_enable`` is looked at on start beats only, as in the sample
framers: while it is clear, blocks are taken and discarded and no job is bound or ended. A start
beat that carries the job's number binds the block when an estimate slot is free, and otherwise
waits on the port with ``tready`` low. A start beat with a newer number ends the job with MISSING
and waits one cycle more, in which it is looked at against the next job. With no job to serve, a
valid start beat waits on the port while ``sch_job_waiting`` is high and is looked at against the
job once it is taken, and it is discarded with its block otherwise. During a capture a valid start
beat ends the job with MALFORMED and stays on the port for the next job. ``tlast`` before beat
32,768 also ends the job with MALFORMED, and so does beat 32,768 without ``tlast``, after which the
rest of the block is discarded up to the next start beat.

The start beat carries ``N0`` and ``eh``, which are kept per slot in registers. The 32 estimates of
subcarrier ``k`` are gathered in a shift register and written as one 768-bit word at address
``bitrev10(k)`` with the last of them, ``H[u][a]`` at bits ``24 (4u + a)`` as on ``sch_pass_h``.
The port passes through a ``pfd_skid`` buffer, so ``tready`` comes from a register and the framer
looks at a start beat before it takes it.

Jobs and retirement
"""""""""""""""""""

A job is taken when it is INVALID, or when fewer than two bound jobs wait for their antenna blocks
and fewer than four bound jobs have not retired, and at most 16 taken jobs wait for retirement.
``sch_job_waiting`` registers ``ctl_job_valid``, so it is high from the cycle after a job is
presented to the cycle after it is taken, which is the cycle of its ``sch_bind_valid``. The framers
hold a start beat on it, and neither condition for the take depends on a port held in this way,
because every bound job has already finished with that port. The hold therefore ends when the other
ports' blocks and the processing of earlier jobs move on. An INVALID job at the head of the queue
raises the signal for one cycle, which closes the gap in which a valid job behind it would otherwise
not be seen. Bound jobs take the sample slots in turn, so a job may be announced with a slot that an
earlier job still holds, and the sample framers hold its block until ``sch_slot_release`` frees the
slot, as they do for the estimates. A bound job is announced on ``sch_bind_*`` one cycle after
``sch_job_take`` and holds an estimate slot from its start beat on. The reception of the head job
ends when both ``fft_rx_done`` and the estimates framer have reported it. Its result is MALFORMED if
either port saw a wrong length, else MISSING if either saw a newer block, else OK. A job whose
reception failed releases its sample slot at once and retires with that code. An INVALID job retires
as soon as every job ahead of it has retired, with zero fields. A bound job retires in the cycle after
its finish, or later, in the cycle after the last job ahead of it retires.

The cycle count of a job (status word 3) runs from the cycle in which a port accepted the job's last
input beat to the cycle of its ``sch_retire_valid`` pulse, as the interface specification defines
it. No latency of the framers enters it. Each reception report carries the age of its last beat,
counted from the port's handshake (``fft_rx_age`` for the antennas, and the same from the estimates
framer's own skid buffer), and the job keeps the smaller of the two and ages it every cycle,
saturating. The retirement register adds the cycle between the retirement and its pulse. A job for
which no port captured a block reports zero. The sample slot is released when every active
antenna's spectrum is in ``R``, and the estimate slot when the job retires.

Buffers
"""""""

=================== ============================ ================================ ==========================
buffer              instances (words x bits)     word                             macros per instance
=================== ============================ ================================ ==========================
estimates           2 slots, 1,024 x 768         one subcarrier, all 32 pairs     16 ``fakeram7_256x256``
``R``               4 antennas, 256 x 128        positions ``4w`` to ``4w + 3``   1 ``fakeram7_256x256``
``Vbar``            8 users, 256 x 128           positions ``4w`` to ``4w + 3``   1 ``fakeram7_256x256``
``Y``               1, 512 x 768                 positions ``2w``, ``2w + 1`` of  8 ``fakeram7_256x256``
                                                 every user
soft symbols (time) 8 users, 256 x 128           beats ``2w`` and ``2w + 1``      1 ``fakeram7_256x256``
=================== ============================ ================================ ==========================

Every instance is a ``pfd_ram_sp``, 60 macros in all. The framer writes one estimate word every
32 beats and the pass reads one every 2 cycles, from different slots. The forward engine writes one
``R`` or ``Vbar`` word every 2 output beats, one cycle after its second beat, and a pass reads all
twelve every 4 positions (8 cycles) and uses the held read data in between. A write that meets a
pass read waits one cycle, which the spacing of the reads allows. A pass position reads a word
only when the word is complete or already written by the transform in progress, so the pass runs
behind the writer and stalls when it catches up. The writer fills a word every 2 cycles and the
pass reads one every 8, so the pass can only catch up with the first word of a transform, and waits
there. ``Y`` is written every 4 cycles during the pass and read one word per cycle afterwards, by a
user's slice of the word. The soft symbols of a user have their own instance, because the gather
of one user and the bias of another run at once at one beat per cycle each. Reads that could meet
a never-written word (an inactive antenna, a user without soft symbols) are not made, so every
``perr`` is genuine.

Pass and time pass
""""""""""""""""""

A pass position is issued at most every 2 cycles and reaches ``sch_pass_*`` 2 cycles later from
registers, with ``H`` forced to zero for inactive users and antennas, ``R`` for inactive antennas
and ``Vbar`` for users without soft symbols. The first iterating user's ``Y`` goes into the inverse
engine as the pass produces it. Its last beat is held until ``slv_q0_valid`` and ``ic_sh_valid``
have come, its lane assignment is taken and its context was loaded 16 cycles earlier. The contexts
of all iterating users are loaded in user order, one per cycle, once the gains and shifts are final.
Every later user is assigned while the previous one is read, and is read from ``Y`` at one beat per
cycle with one idle cycle between users. A last beat waits until the engine has begun the output of
the previous transform, so the engine has taken the previous ``sch_inv_sh``, and at most two
transforms are pending. Iterating users alternate between the lanes in user order, the first on
lane 0 in every iteration.

``sch_tz_*`` follows ``fft_inv_*`` by 2 cycles, with the previous soft symbols read from the user's
buffer beside each beat, or zero for a user without soft symbols.

Iterations
""""""""""

A decision leaves on ``sch_rel_*`` one cycle after ``dec_done_valid``. The user is released when its
CRC passed and its ``q0`` is not zero, or when the iteration number reaches its cap.

A decided user is gathered after its ``map_var_valid`` while any user of the iteration goes on or
may still go on (an undecided user below its cap). The gather cannot wait for the last decision,
because ``pfd_ilv`` reuses a user's soft-value buffer for the user two places later on the same
lane, so a user released early may be gathered in vain. Gathers are handed to ``pfd_ilv`` in the
order of readiness, the lowest user first, with at most one waiting beside the running one, and the
user's new ``var`` and ``sv`` (from ``map_sv_peak`` by the rule of the forward transform) are taken
over then. The forward engine is started for each gather when it is idle, which is no later than
the cycle of the previous gather's last beat and before the first beat of its own. The next pass
starts once every user of the iteration is decided and every gather has started in the forward
engine, and it reads behind the last one. When no user goes on, the job waits until at least 3
cycles after the last decision and ``dec_bits_idle`` is high, and retires with OK, or CRC when any
active user failed, without waiting for gathers in vain.

Failures
""""""""

A job being processed fails on a parity error, an abort that names it, or the expiry of the
processing watchdog, and the first of them sets its code (PARITY, ABORTED or WATCHDOG). The failure
is recorded in a register in the cycle after it is seen, so the OR of every unit's ``perr`` stays out
of the decision path. From the cycle after that, every decision releases its user with
``sch_rel_send`` low, no gather is handed out and no further pass starts, and ``sch_dec_drop`` pulses
once. A decision made up to the cycle of the record may still release a packet, but it leaves on
``sch_rel_*`` before the drop pulse, which drops that packet too unless its header word is already
valid. After a parity error or an abort, a job that fails before its first pass runs its first
iteration. Gathers already handed out, the users' decodes and the inverse transforms of the
iteration go on as for a clean job, so the lanes and the engines drain as usual, and the job retires
as a job with no user going on does. The next job is not affected.

The processing watchdog counts cycles without progress while a job is processed and
``ctl_proc_timeout`` is not zero. It restarts when the job leaves the head of the ring for
processing, when ``ctl_proc_timeout`` changes, and in every cycle with a pass position issued,
``fft_fwd_valid``, ``fft_inv_valid``, ``ilv_gather_valid``, ``dec_done_valid`` or a word taken on
``m_axis_bits`` (``dec_bits_valid`` with ``m_axis_bits_tready``). The scheduler takes that ready from
the block port itself, so that no path runs from a port through ``pfd_dec`` into its flops. It keeps
counting after a parity error or an abort, so a failed job whose pipeline is stuck is flushed as
well. An expiry in the cycle in which the job leaves its drain does not flush it.

The expiry is registered in ``proc_clear``, which stays high until the cycle after the job's
``sch_retire_valid``. While it is high, ``pfd_sch`` masks every valid and ready input of the
processing path and every ``perr``, starts no transform, pass, gather, lane assignment, context or
inverse read, and holds the control registers of ``pfd_sch_iter``, ``pfd_sch_feed``,
``pfd_sch_spectra``, ``pfd_sch_ybuf`` and ``pfd_sch_soft`` at their reset values. The forward
destination queue of ``pfd_sch_spectra`` is emptied by popping one entry a cycle. The users' CRC
results and iterations and the pivot count are kept for the record, and so are the buffer contents.
The sequencer then steps through the flush as below.

========== ======================================================================================
cycle      step
========== ======================================================================================
E          the watchdog counter reaches ``ctl_proc_timeout``
E + 1      failure recorded (WATCHDOG unless the job failed before), ``proc_clear`` high
E + 2      ``sch_dec_drop`` when the expiry is the first failure, the sequencer halts
E + 5      ``dec_bits_idle`` is looked at from this cycle on until it is high
F          first of the ``PFD_FLUSH_CYCLES`` cycles of ``sch_flush``, the cycle after
           ``dec_bits_idle`` was seen high
F + 7      last cycle of ``sch_flush``, the job finishes with its code and its sample slot is
           released if it is still held
F + 8      the estimate slot is freed and the job leaves the ring
F + 9      ``sch_retire_valid``
F + 10     ``proc_clear`` low, the next job may begin
========== ======================================================================================

A job whose own finish falls in the first cycles after ``E`` retires with its own code and no
flush, as the interface allows. The ``sch_dec_drop`` of ``E + 2`` can still pulse then, and it
finds no packet to drop, because the job finishes only while ``dec_bits_idle`` shows none of its
packets pending or in flight, and the next job releases none before its first pass.

With ``dec_bits_idle`` high throughout, ``F`` is ``E + 6`` and the job retires at ``E + 15``. The
units' registered copies of ``sch_flush`` are high from ``F + 1`` to ``F + 8``, so a late ``perr``
falls inside ``proc_clear``, and the next job's first forward start comes at ``F + 11`` at the
earliest.

An abort matches the jobs in the ring, and the job taken in the same cycle unless it is INVALID,
by tag or all of them. A job that ``pfd_fft`` has not reported gets ``sch_rx_stop`` for its sample
slot, in a cycle after its announcement, and the estimates
framer stops serving it in the same way (a capture ends and the port discards up to the next
valid start beat). A job announced behind one whose reception goes on is stopped as well, and its
framers finish it when they come to it. The job is then reported by both framers and leaves the
head with code ABORTED, which releases its slots at once and retires it as a failed reception
does. A job whose reception has ended waits in the ring with the abort recorded and retires ABORTED
when it reaches the head, unless its reception failed. The input watchdog counts for the oldest job
in the ring not yet reported by both framers. It restarts when that job changes, on a write of
``ctl_rx_timeout`` (a change of its value), on ``fft_rx_beat`` of the job's slot while ``pfd_fft``
has not reported the job, and when the estimates framer captures a beat for the job or holds its
start beat waiting for an estimate slot. On reaching ``ctl_rx_timeout`` it stops the job as an
abort does, with code TIMEOUT. A job stopped in reception
reports zero cycles.

The figures below come from a run of the whole block with 8 QPSK users on 4 antennas and caps of
2, with random samples and estimates, so every user ran to its cap.

=========================================================== ==========
figure                                                      cycles
=========================================================== ==========
last input beat to the first pass position                  2,093
pass, first to last position                                2,046
last position to the first user's last inverse input beat   about 90
inverse input of each further user                          513 to 560
iteration period                                            8,077
last input beat to retirement, two iterations               17,727
=========================================================== ==========

An inverse input takes more than 513 cycles when the user's lane has no free metric buffer yet.

Buffers
-------

Every buffer sits behind the RAM wrapper and carries parity.

===================== ======== ================================== ========================
buffer                owner    size                               access
===================== ======== ================================== ========================
samples, 2 slots      pfd_fft  2 x 4 x 1,024 x 32 bits            framers, forward engine
estimates, 2 slots    pfd_sch  2 x 1,024 x 768 bits, plus N0, eh  framer, pass
R                     pfd_sch  4 x 1,024 x 32 bits                forward engine, pass
Vbar                  pfd_sch  8 x 1,024 x 32 bits                forward engine, pass
Y                     pfd_sch  8 x 1,024 x 48 bits                combiner, inverse engine
soft symbols (time)   pfd_sch  8 x 1,024 x 32 bits                gather, bias
metric buffers        pfd_ilv  2 per lane, 2,048 x 8 bits         pfd_map, deinterleaver
soft-value buffers    pfd_ilv  2 per lane, 2,048 x 16 bits        pfd_map, gather
permutation banks     pfd_ilv  16 x 2 x 2,048 x 11 bits           table load, lanes, gather
hard decisions        pfd_dec  2 per lane, 1,024 x 3 bits         lane, m_axis_bits
===================== ======== ================================== ========================

``R`` and ``Vbar`` are read by the pass behind the forward engine, which writes two samples per
cycle, and the time-domain soft symbols are read by the bias of one user while the gather writes
another's, so these port maps give the reader and the writer their full rates.

The block places 173 macros. ``pfd_ctl``, ``pfd_slv`` and ``pfd_map`` keep their state in flops.

======== ====== ===================================================================
unit     macros shapes
======== ====== ===================================================================
pfd_fft  52     16 ``fakeram_256x128``, 36 ``fakeregfile_64x64``
pfd_ic   3      3 ``fakeregfile_64x64``
pfd_ilv  48     16 ``fakeram7_256x256``, 16 ``fakeram_256x64``, 16 ``fakeram7_2048x39``
pfd_dec  10     10 ``fakeregfile_64x64``
pfd_sch  60     60 ``fakeram7_256x256``
======== ====== ===================================================================

pfd_ilv buffers
---------------

Every array of ``pfd_ilv`` is a one-port ``pfd_ram_sp`` with one parity bit per byte. A reader that
needs several random entries in one cycle gets them from copies or from wide words, and no instance
is written and read by two clients in the same cycle.

====================== ========= ============ ====================================== ========================
array                  instances words x bits word holds                             macros per instance
====================== ========= ============ ====================================== ========================
permutation bank       16        256 x 176    16 entries of ``T`` or of the inverse  1 ``fakeram7_256x256``
metric buffer copy     2 x 2 x 2 512 x 32     symbols ``j`` and ``j + 512``          2 ``fakeram_256x64``
soft-value buffer copy 2 x 2 x 4 1,024 x 32   code positions ``2t`` and ``2t + 1``,  1 ``fakeram7_2048x39``
                                              or soft symbol ``t``
====================== ========= ============ ====================================== ========================

The unit holds 1,376,256 data bits (1,548,288 with parity) in 48 macros. Flops hold eight
prefetched table words of the read streams, the load word, the builder's two source words and its
last merged word, the builder's 128-bit touch register and 2,048-bit check register, and each lane's
8-entry output queue.

Permutation banks
~~~~~~~~~~~~~~~~~

A bank is one ``pfd_ram_sp`` of 256 words of 176 bits. Word ``w`` holds 16 entries of 11 bits, entry
``16w + i`` of its direction in bits ``11i + 10`` to ``11i``, and carries 22 parity bits. Words 0 to
127 hold ``T`` (channel position to code position) and words 128 to 255 the inverse (code position to
channel position), both in position order. A symbol table uses words 0 to 63 and 128 to 191.

Readers walk the tables in order, so each reads whole words ahead of use through a read stream. A
stream keeps up to two words in flops, the word in use and the next one, and reads another word
whenever it holds fewer than two (counting its read in flight) until its walk has read every word.

=========== ================ =========================================== ==========================
stream      first word       QPSK                                        16-QAM
=========== ================ =========================================== ==========================
lane 0, 1   128 (inverse)    step ``t`` takes ``2t`` and ``2t + 1``      step ``t`` takes ``t``
gather low  0 (``T``)        beat ``j`` takes ``2j`` and ``2j + 1``      beat ``j`` takes ``j``
gather high 64 or 32 (``T``) beat ``j`` takes ``2j + 1024`` and          beat ``j`` takes ``j + 512``
                             ``2j + 1025``
=========== ================ =========================================== ==========================

A QPSK walk reads 128 words (a lane) or 64 (each gather stream) and uses each word for 8 steps or
beats. A 16-QAM walk reads 64 or 32 words and uses each for 16. The four streams take turns on a
fixed 4-cycle rotation (lane 0, lane 1, gather low, gather high), and a stream reads at most one word
in its turn. The read reaches the macro in the cycle after the turn, and the word is usable two
cycles later, so a stream refills within 7 cycles, before the word in use runs out. The lanes keep
one step per cycle and the gather one beat per cycle. A lane issues a step only while its stream
holds the word, and a gather beat waits for both of its streams, which happens only at the start of
a walk. The rotation also keeps two streams from ever meeting on one port, so the read data of all
four return on one 176-bit bus.

The load writes ``T`` a word at a time. PERM_DATA entries arrive in position order, the unit collects
16 of them in a register and writes the word in the cycle after entry ``16w + 15`` arrives. A load
therefore needs no read-modify-write and takes no cycles beyond its PERM_DATA writes. Writes past the
table length are dropped. A build does not start while a load word waits to be written (from the
cycle of entry ``16w + 15`` to the cycle of its write), because the builder would take the port
from it.

The builder writes the other direction one entry at a time by read-modify-write. It walks the source
direction through a two-word stream of its own, and source entry ``i`` with value ``v`` writes ``i``
into slot ``v mod 16`` of destination word ``v / 16``. The builder makes a read request and a write
request in alternate cycles, so the bank's port alternates between reads and writes. A read request
fetches the next source word when the builder holds fewer than two (counting its read in flight),
and otherwise the destination word of the next entry. The read reaches the macro in the next cycle,
its data is registered in the cycle after, the merged word is registered in the write request one
cycle later, and the macro writes it in the following cycle, four cycles after the read request.

The read of entry ``i + 1`` therefore reaches the macro before the write of entry ``i``, while every
older write has already landed. An entry that falls in the same destination word as the entry before
it makes no read and merges into the builder's last merged word instead. An entry that is the first
of the build in its word makes no read either and merges into zeros. A 128-bit touch register,
cleared when a build starts, marks the destination words touched so far. A build therefore never
depends on the old contents of the destination, and it reads only words that it has written.

A build takes two cycles per entry and two per source word, 4,356 cycles for a bit table and 2,180
for a symbol table, whether it follows a commit or rebuilds a damaged direction. ``ilv_perm_busy``
is high from a PERM_COMMIT until the end of its build and never for a rebuild alone, so after a
commit that finds the builder free and its bank unread it stays high for the build time. The check fails on a position
hit twice, a position outside the table, a parity error on any read of the build, or a load count
other than the table length since ``PERM_CTRL``. A commit with the wrong count is checked when
``ctl_perm_commit`` arrives. It never becomes pending, starts no build and pulses ``ilv_perm_fail``
in the next cycle, whatever the builder is doing. An entry past the table length is dropped, and
it clears the valid and damage flags of the load's bank in the cycle after ``ctl_perm_wr_valid``,
as ``ctl_perm_cfg_valid`` does. The valid flag of the load's bank is therefore set only while the
load holds exactly the table length, so a commit with the wrong count always finds its bank
invalid. A rebuild already running on that bank is not stopped, and it leaves the bank invalid.

Each bank's port goes to the builder while it works on the bank, else to the load while it writes
the bank, else to the stream whose turn it is. The builder and the streams never share a bank, and
``pfd_ilv_perm`` keeps them apart by itself, whatever jobs ``pfd_ctl`` has accepted. It holds a bank
in the following cases:

- from the cycle after a PERM_COMMIT of the bank to the last cycle of ``ilv_perm_busy``, which
  covers the pending commit and its build up to the cycle of its end;
- from the cycle after a damaged read of the bank is marked until the end of its rebuild;
- while the builder works on the bank.

A lane or gather does not start on a held bank (``bank_hold``), and its pass or gather waits as
during a rebuild. A bank is in use from the cycle after a lane or gather starts on it until that
lane or gather goes idle (``lane_busy``, ``gather_busy``). The builder starts a build, for a commit
or for a rebuild, only on a bank that is not in use. A stream that starts in the cycle of the
PERM_COMMIT write is therefore in use when the commit could start, and the build waits for it to
end. A pending commit goes ahead of every rebuild of another bank that is due, so no such rebuild
starts while the commit is pending. A rebuild that is due on the committed bank itself goes ahead of
the commit, because the commit's build reads the forward direction and would fail on its damage.
The commit stays pending and the bank held during that rebuild, and the commit's build starts when
the rebuild has ended and no lane or gather is in use on the bank. A commit's build therefore never
starts on a bank with a damaged direction. The end of a commit's build clears both damage flags of
its bank. A parity error on the build's own read of the forward direction of a valid bank marks
that direction and fails the commit, and the commit's end then clears the mark with the valid flag.

The load writes only a bank that no queued or active job names. It never writes the bank under build
either, because a rebuilt bank is valid and the load of a valid bank has taken its full count, so
further entries are dropped (and clear the valid flag, as above). Banks have ports of their own, and
the builder and the load have separate write data, so a load runs during a rebuild of another bank
and a build runs while jobs read other banks.

A read with a parity error pulses ``ilv_perr``. In a valid bank it marks the direction that holds
the word as damaged. A bank with one damaged direction is rebuilt from the other by the same
builder, lowest bank first, as soon as no lane or gather is reading it. A lane or gather that needs
the bank waits until the rebuild ends. Damage to both directions clears the bank's valid flag, and
so does a rebuild that fails its check. A failed rebuild has already written most of its
destination words with fresh parity, so the bank's contents are wrong but read back clean.

A rebuild does not raise ``ilv_perm_busy``, so ``pfd_ctl`` accepts table writes during it under its
usual rules. It raises ``ilv_perm_rebuild`` instead, from its start until the cycle of its end, and
``ilv_build_bank`` names its bank, which STATUS shows. A PERM_COMMIT that arrives during a rebuild
is kept pending, and its build starts in the cycle after the rebuild ends unless a lane or gather is
still in use on the committed bank, in which case it starts in the cycle after that lane or gather
goes idle, or unless a rebuild of the committed bank is due, which then starts first. Until the
rebuild ends the commit is shown with the rebuild's bank, and from then on with its own bank. A
``PERM_CTRL`` to the bank under rebuild stops the rebuild and clears the bank's flags. ``pfd_ctl``
accepts that write only when no job names the bank.

A lane or gather that starts on a bank whose valid flag is clear still walks the table, but it sends
zero metrics or zero soft values and pulses ``ilv_perr`` two cycles after its start. This covers a
job that passed validation while the bank was valid, and the job ends with PARITY.

Metric buffers and lanes
~~~~~~~~~~~~~~~~~~~~~~~~

Each lane has two metric buffers, each kept as two copies. A ``map_llr`` beat is written to both
copies of the buffer assigned to its user, one word per cycle. While the lane reads a buffer, copy
0 returns the metrics of channel position ``T^-1[2t]`` and copy 1 those of ``T^-1[2t + 1]``, so a
step costs one read of each copy. A 16-QAM step reads the inverse entry of code symbol ``t`` and
returns the 16 bits of that channel symbol from copy 0.

An assignment is taken in a cycle in which ``sch_assign_valid`` and ``ilv_assign_ready`` are both
high. The lane's buffers are filled and read in assignment order, and every assigned user must
receive its 512 beats up to ``map_llr_last``, because only the lane's read frees a buffer. A lane
starts a full buffer when it is idle and the bank is not held, and issues a step whenever its output
queue has room for every step in flight and its read stream holds the table word. The first step
reaches ``ilv_dec_*`` 9 to 12 cycles after the user's last metric beat, depending on the stream's
turn. When ``ilv_dec_ready`` stays high the steps follow one per cycle, so step 1023 leaves 1,032 to
1,035 cycles after the last metric beat.

Soft-value buffers and gather
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each lane has two soft-value buffers, each kept as four copies. A ``map_sv`` beat of step ``t`` is
written to word ``t`` of all four copies of the buffer being filled. The ``n``-th user started on a
lane fills buffer ``n mod 2``, and the lane changes buffers after exactly 1,024 beats, so every
user started on a lane must deliver all of its soft values. A gather beat reads one copy for each
of its four code positions (two for a symbol table) and forms ``vbar`` from the half words. The
first beat leaves 10 to 12 cycles after ``sch_gather_start``, depending on the streams' turns, and
the others follow one per cycle. One
further start waits while a gather runs or while its bank is held.

A user's soft values are overwritten by the user started two places later on the same lane. The
lane does not start that user while a running or waiting gather still reads the buffer, so the
gather of a user must start before the lane starts the user two places after it.
