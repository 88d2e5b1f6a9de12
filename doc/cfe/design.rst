Control-channel front end design manual
=======================================

The front end is built from seven units around two CORESET buffers. The
loader writes each CORESET's REs into a free buffer as they arrive, with the
least-squares (LS) estimate of every pilot already formed. Candidates then
run in descriptor order through two datapath stages: the mapper and the
estimator find the candidate's REG bundles and write one smoothed channel
word per RB into a two-candidate estimate memory, and the equalizer reads the
candidate's data REs in the order of TS 38.211 section 7.3.2.5, combines the
antennas, scales, rounds, descrambles and packs the soft bits. The host owns
the registers, the queues, the CORESET setup and the candidate sequencer.

.. code-block:: none

   job in ─► sop_cfe_host: CORESET queue (2), candidate queue (16), setup, ──► job-out queue (4) ─► job out
   AXI-Lite ◄► registers, o_irq      │ load jobs        │ candidates           ▲ start
                                     ▼                  ▼                      │
   RE in ──► sop_cfe_load ──► sop_cfe_buffer    sop_cfe_est ◄─► sop_cfe_map    │
             (sop_cfe_prbs)   (data, pilots,     │ estimate memory     │ RB walk
                               states, counts)   ▼                     ▼       │
                                     └────────► sop_cfe_eq (sop_cfe_prbs) ─────┴─► LLR out

Unit interfaces
---------------

Every valid and ready pair follows the AXI4-Stream rule: a transfer happens
in a cycle where both are high, and a valid payload is held until it is
taken. Pulses are one cycle long. Memory reads return their data exactly
``READ_LATENCY`` (2) cycles after the cycle of the request.

Addressing
~~~~~~~~~~

REG j of a CORESET (time first, j = rb DURATION + s) has pilot-memory address
j and data-memory addresses 9j to 9j + 8, one per data RE in increasing
subcarrier. The estimate memory has two halves of 128 words. Word
``{half, slot}`` holds the smoothed pilots of the candidate's RB number
``slot``, counting the candidate's RBs from 0 in increasing frequency.

Load jobs (host to loader)
~~~~~~~~~~~~~~~~~~~~~~~~~~

The host offers one load job per CORESET descriptor, in descriptor order,
with the CORESET's setup (``coreset_t``), the buffer and ``drop`` for a bad
CORESET. For a good CORESET the host asserts ``take`` towards the buffer unit
in the cycle of the load-job transfer. The loader takes a job when the
previous packet's TLAST has been taken, prepares the DMRS sequence of the
first group and then accepts RE beats. ``o_load_done`` pulses once per job
after the packet's TLAST beat. Every memory write of the packet is presented
no later than that cycle. ``o_load_length_err`` is valid with it and is never
set for a dropped packet.

Buffer ownership
~~~~~~~~~~~~~~~~

Each buffer has a state, a count of unfinished bound candidates and a
superseded flag. ``take`` moves a free buffer to loading and sets its count
and flag from the host. The host never binds a candidate to a buffer in the
cycle of its take, and folds such a candidate into the take count instead. A
CORESET descriptor accepted in the cycle of a take sets ``take_superseded``,
because ``supersede`` reaches only buffers that are not free.
``bind`` adds one to the count. ``supersede`` sets the flag of every buffer
that is not free. ``load_done`` of a kept packet moves the buffer to ready,
or to bad on a length error. A candidate's ``done`` with ``counted`` set
subtracts one. A ready or bad buffer that is superseded with a count of zero
becomes free in the next cycle, unless a candidate binds to it in that cycle.
The host never binds to a superseded CORESET, and the unit keeps the buffer
held all the same, so the ownership proof needs no rule about that cycle. Reads and writes of one buffer never meet in
one cycle.

Candidates (host to estimator)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The host offers the head of the candidate queue once its CORESET has loaded
whole, with its CORESET's geometry (``geom_t``) and the gain register. A
candidate that failed on acceptance is offered at once with its error kind
in ``err`` and ``counted`` low. A candidate bound to a buffer that is bad
after its load is offered with ``ERR_CAND_CORESET`` and ``counted`` high, so
that its end still releases the count. The estimator passes a failed
candidate to the equalizer without mapping or estimating it.

Mapping (estimator and equalizer to mapper)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The estimator hands a good candidate's mapping job to the mapper, which
returns the candidate's 6 AL / L REG bundles in increasing bundle index (and
so in increasing frequency), one a transfer, with ``last`` on the final one.
The equalizer's ``advance`` pulse, in the cycle after it takes that
candidate, moves the mapping to stage 2. The mapper then returns the RB walk: for each CORESET
symbol s in turn, the candidate's RBs in increasing frequency, each as its
REG index ``rb DURATION + s`` and its estimate slot, 6 AL entries in all,
with ``last`` on the final one. ``advance`` comes only after the bundle walk
of that candidate and the RB walk of the previous one have ended.

Estimates (estimator to equalizer)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The estimator offers a candidate to the equalizer once every estimate word
of the candidate has been written and its gain (``est_result_t``) is known.
Good candidates use the two halves of the estimate memory in turn, from
half 0 after reset. The equalizer issues the estimate read of every RB of a
candidate no later than the cycle in which it takes the next candidate, so
the estimator may overwrite a half as soon as it has taken a new candidate.

Job-out descriptors and completion (equalizer to host and buffer)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equalizer takes a candidate only if ``jobout_room`` was high in the
previous cycle, takes at most one candidate in three cycles, and pulses
``start`` in the cycle after the take with the job-out descriptor and the
error kind. These pulses are registered, because a path from a unit's input
pin to its output pin has no time left under the timing of the pins between
units. The host writes the descriptor into the job-out queue and counts the
candidate's error there. ``done`` pulses when a candidate has finished: in the
cycle after the handshake of its last soft-bit beat, or for a failed
candidate together with its ``start``. ``done`` carries ``counted`` and the
buffer, and the buffer unit releases the count.

Host
----

The host (``sop_cfe_host``) takes the descriptor stream, checks and sets up
every CORESET, keeps the CORESET and candidate queues, hands out the load
jobs and the buffer bookkeeping, issues the candidates to stage 1 in
descriptor order and holds the job-out queue and the registers. It is split
into four modules.

================================ ===============================================
Module                           Contents
================================ ===============================================
``sop_cfe_host_intake``          descriptor beats, CORESET checks and setup,
                                 candidate checks
``sop_cfe_host_seq``             CORESET queue, load jobs, take, bind and
                                 supersede, candidate queue and sequencer
``sop_cfe_host_jobout``          job-out queue
``sop_cfe_host_regs``            AXI4-Lite slave, registers, counters, error
                                 capture and interrupt
================================ ===============================================

Descriptor intake
~~~~~~~~~~~~~~~~~

The first beat of a descriptor is always taken while no setup runs and is
held in a register. The second beat is taken when the queue that the
descriptor needs has room: the CORESET queue for a CORESET, the candidate
queue (16 entries, counted up to the issue to stage 1) for a candidate. In the
cycles below, A is the cycle in which the second beat of a CORESET is taken.
The job input is not ready from A + 1 to A + 13.

======= =========================================================================
Cycle   Registered at the end of the cycle
======= =========================================================================
A       L, R, SHIFT, DMRS_NID, SLOT, FIRST_SYMBOL, CTRL.TWO_ANT, the number of
        6-RB groups in the bitmap and the index of the highest one
A + 1   supersede pulse and CNT_CORESETS; n = groups x DURATION (this is NCCE),
        NRB = 6 groups, the common RB index of the last RB, and the two
        operands 14 SLOT + FIRST_SYMBOL + 1 and 2 DMRS_NID + 1 modulo 2^14
A + 2   NREG = 6 n and NREG / L = (6 / L) n, first of seven multiply steps
A + 3   both dividers loaded
A + 4   first of nine restoring division steps, to A + 12
A + 13  checks, push into the CORESET queue with the bad flag, CORESET_DESC
        error when bad, state of the last CORESET for the candidate checks
======= =========================================================================

Because NREG is always 6 n, NCCE and NREG / L come without a division. The
columns C = (NREG / L) / R and the remainder that decides the multiple-of-R
check come from a restoring division by R, and ``shift_mod`` = SHIFT mod
(NREG / L) from a restoring division by NREG / L, both one quotient bit a
cycle. ``dmrs_x0`` is the product of the two 14-bit operands modulo 2^14,
accumulated two multiplier bits a cycle. For non-interleaved mapping
``bundle`` is ``SIZE_6`` and ``rows``, ``columns`` and ``shift_mod`` are 0.
With an idle block the load job of a CORESET is offered 14 cycles after A.

A candidate's checks use the first beat and the state of the last CORESET,
all registered, and give its error kind in the order unbound, bad CORESET,
AL, CCE range. The candidate is written into the candidate queue in the
cycle its second beat is taken. It is marked ``counted`` when its CORESET is
good, whatever its AL and CCE checks gave, so that a length error of that
CORESET still decides its kind. In the next cycle its count is placed in
exactly one of three ways:

=================================================== ===========================
Where the candidate's CORESET is                    Action
=================================================== ===========================
held in a buffer                                    ``bind`` to that buffer
at the head of the CORESET queue, taken this cycle  folded into ``take_count``
waiting in the CORESET queue                        count of that queue entry
=================================================== ===========================

CORESET queue and load jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The CORESET queue is a two-entry ``sop_fifo`` of the ``coreset_t``, the bad
flag and a 3-bit CORESET number (``SEQ_W``). Beside it, by position, each
entry has its candidate count and superseded flag. A supersede pulse sets the
flag of every waiting entry and is also folded into ``take_superseded`` when
it meets the take.

The head is offered as a load job at once when bad (``drop``), and when good
once a buffer is free. The buffer is chosen when the offer starts and held
until the transfer. In the transfer cycle of a good CORESET the host asserts
``take`` with the entry's count and flag, and stores the CORESET number and
its ``geom_t`` in the copy of that buffer.

The buffer states are registered in the host before they are used. A buffer
taken in the previous cycle still reads free in that register, so the take
is remembered for one cycle and the buffer counts as held. A free is seen
one cycle late.

Sequencer
~~~~~~~~~

The candidate queue is a pair of ``sop_fifo`` instances with ``IN_RAM`` set,
each a ``fakeregfile_64x64`` macro holding half of the 89-bit entry (the
``cand_t`` without its buffer bit, and the CORESET number). The macro output
goes into a head register before any decision, so a candidate is offered two
cycles after its push at the earliest.

The head is offered to stage 1 as follows.

=============================================== ================================
Head candidate                                  Offer
=============================================== ================================
not counted (unbound or bad CORESET)            at once, its error, ``counted``
                                                low, no geometry
counted, its buffer ready                       its own error kind (none, AL or
                                                CCE), ``counted`` high, buffer
                                                and geometry of that buffer
counted, its buffer bad                         ``ERR_CAND_CORESET``,
                                                ``counted`` high
counted, its CORESET queued or loading          waits
=============================================== ================================

The buffer is found by comparing the candidate's CORESET number with the
numbers of the held buffers. ``o_gain`` is the GAIN register itself, so G is
sampled by stage 1 when it takes the candidate.

Job-out queue and registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The job-out queue is a four-entry flop ``sop_fifo`` of the 56 defined bits
of the descriptor. A ``start`` in cycle S is offered on the job output from
S + 1, and ``jobout_room`` is high while the queue is not full. The error
kinds 3 to 6 are counted from ``start``.

The register block follows the polar decoder's. The counters are gated by a
clock gate each. RE_LENGTH is counted on a kept load's ``done`` with the
length error, and its capture tag is the count of ``done`` pulses before it,
which is the CORESET's number because load jobs finish in descriptor order.
The STATUS busy bits come from occupancy counters: LOAD_BUSY from load jobs
taken and not done, STAGE1_BUSY from candidates issued and not started,
STAGE2_BUSY from candidates started and not done.

Storage
~~~~~~~

=============================== ===================================================
Item                            Size
=============================== ===================================================
first beat                      64 flops, clock gated
CORESET setup                   about 180 flops
CORESET queue                   2 x 168 flops in ``sop_fifo``, 2 x 10 flops beside
candidate queue                 16 x 89 bits in two ``fakeregfile_64x64``, with the
                                89-flop bypass register of ``sop_fifo``
head register                   89 flops, clock gated
per-buffer copies               2 x (3 + 31) flops
job-out queue                   4 x 56 flops
registers                       8 counters of 32 bits and about 115 other flops
=============================== ===================================================

Area and timing
~~~~~~~~~~~~~~~

Synthesized alone with ``NUM_CORES=2 bash syn/run_synth.sh build cfe
sop_cfe_host``, the host has 7,039 standard cells (budget 7,500) and two
``fakeregfile_64x64`` macros, 1,550.7 um^2 with the macros. The worst setup
slack is -81.5 ps, on the path from ``i_load_ready`` to ``o_take_valid``.
That path is the AND of the load-job handshake, which the unit contract
requires, and the unit-alone constraints leave it no time because they
budget 1,500 ps of input delay and 1,625 ps of output delay. In the block
both ends are registers. Every path that starts or ends at a register has
at least 974 ps of slack.

Hazards
~~~~~~~

CORESET numbers are 3 bits wide. A CORESET descriptor is held at the job
input while a buffer still holds a CORESET with the number it would get,
which needs seven later CORESETs to be loaded or dropped while that buffer
is held. Without the stall a candidate could find the wrong buffer.

A candidate that fails its AL or CCE check but is bound to a good CORESET
waits for that CORESET's load like a good candidate and is offered with
``counted`` high, because a length error of the CORESET must give it
``ERR_CAND_CORESET``. This is the only case in which a candidate that failed
on acceptance is not offered at once.

A bad CORESET's CORESET_DESC error is counted and captured at A + 13, when
its checks end, and not in the cycle its second beat is taken.

Loader
------

``sop_cfe_load`` owns the RE port. It takes one load job at a time from the
host, writes every data RE of a kept packet into the job's buffer as it
arrives, forms the least-squares (LS) estimate of every pilot and writes one
pilot word per REG once the REG's power is known. A dropped packet is
consumed up to its TLAST without writes. The DMRS bits come from one
``sop_cfe_prbs`` of ``WIDTH`` 64 that works one group of 6 RBs ahead of the
stream, so a kept packet is taken at one beat a cycle.

Jobs
~~~~

``o_load_ready`` is high while no job is open. A kept job first prepares the
DMRS bits of its first group and then holds ``o_re_tready`` high until TLAST.
A drop job holds ``o_re_tready`` high from the cycle after its acceptance.
The TLAST beat closes the job. ``o_load_done`` pulses 7 cycles after the
TLAST beat, which is the cycle of the latest possible pilot write of the
packet, and ``o_load_ready`` rises in the same cycle, so the next job can be
taken then. ``o_load_done_buffer``, ``o_load_done_drop`` and
``o_load_length_err`` are held from the job's registers and are valid with
the pulse.

================ ==========================================================
Cycle            Event
================ ==========================================================
t                load job taken
t + 1 to t + 32  look-ahead places the first group's 36 DMRS bits
t + 33 at most   first RE beat can be taken (``o_re_tready`` high)
T                TLAST beat taken, ``o_re_tready`` low from T + 1
T + 7            ``o_load_done`` pulse, ``o_load_ready`` high
================ ==========================================================

The preparation takes 5 + W cycles, where W = floor(6 n / 64) is the
generator word of the first group's first bit (W is at most 25). A kept
packet whose TLAST comes on another beat than 12 NRB DURATION - 1 sets the
length error. Beats after the expected last one are taken and not stored,
and an early TLAST ends the job with the REs written so far.

Stream position
~~~~~~~~~~~~~~~

Counters of subcarrier, CORESET RB, RB within its group and CORESET symbol
follow the packet order. The REG index j = rb DURATION + s and the data base
address 9 j are kept as running sums (plus DURATION and 9 DURATION per RB,
reset to s + 1 and 9 (s + 1) at a new symbol), so no multiplier is needed.

DMRS look-ahead
~~~~~~~~~~~~~~~

The 36 DMRS bits of the streaming group sit in a shift register that drops
two bits at every pilot beat, giving c(2m) and c(2m + 1) of that pilot. A
second 36-bit register holds the next group. It moves into the first at the
last beat of a group, or at once while the first is empty, and
``o_re_tready`` of a kept job is low only while the streaming group has no
bits, which at one beat a cycle never happens after the first group.

The look-ahead runs through these states for every group:

=========== ================================================================
State       Action
=========== ================================================================
FIND        next set bit above the last group (45-bit priority encoder over
            the bitmap masked from the last group up), or the first set
            group of the next symbol with x_s advanced by 2 DMRS_NID + 1
ORIGIN      n of the group's first RB (RB_START + 6 g, or 6 (g - g_first)
            for DMRS_REF = 1), and a generator load with
            c_init = (x_s << 17) | (2 DMRS_NID) at a new symbol
SPLIT       6 n split into word W and even offset
SEEK        step the generator one word a cycle, keeping the previous word,
            until the kept word is W, then take the 36 bits at the offset
            from the 128-bit window of the kept word and the generator's
WAIT        until the next-group register has moved on
=========== ================================================================

Within a symbol the generator only moves forward, so the next group starts
from where the last one left it. The longest preparation, a new symbol with
W = 25, is 31 cycles, well inside the 72 beats of a group. The window shift
is built as five steps with the largest first, so every later step is
narrower.

Beat pipeline
~~~~~~~~~~~~~

============ ====================================================== =========
Cycle        Logic                                                  Registers
============ ====================================================== =========
A            beat taken, each component rounded to 10 bits          stage 1
             (antenna 1 forced to 0 for one antenna), data address
             9 j + data RE index, the pilot's two DMRS bits
A + 1        data word written (data beats), LS estimate y (a - jb) LS
             of a pilot from the shared sums y_I + y_Q, y_I - y_Q
             and their negatives
A + 2 to 5   one square a cycle (antenna 0 I and Q, antenna 1 I     square
             and Q) of the latest pilot's LS values
A + 3 to 6   squares summed into the 24-bit power, restarted at     power
             pilot k' = 0
A + 7        pilot word written after pilot k' = 2                  output
============ ====================================================== =========

The first pilot of the next REG can arrive 4 beats after the last pilot of a
REG, so its LS values land one cycle before that REG's word is written. They
are kept in their own register and move into the pilot word together with
the second pilot.

Storage
~~~~~~~

All storage is in flops, 701 in the synthesized netlist: the CORESET fields
of the job (85), the generator state (62) and its kept word (64), the two
36-bit group registers, the look-ahead and stream counters, stage 1 (65), the
pilot word being built (132 plus 22 for the held first pilot) and the square
and power registers.

Area and timing
~~~~~~~~~~~~~~~

``bash syn/run_synth.sh <build> cfe sop_cfe_load`` (the unit-alone form of
the script behind ``make synth-cfe``) gives 5,938 cells and a worst setup
slack of 1,206 ps at 320 MHz before placement, including the generator. The
unit's budget is 6,000 cells. The same command with ``sop_cfe_prbs`` gives
782 cells and 1,149 ps for the generator alone at ``WIDTH`` = 64.

Verification
~~~~~~~~~~~~

The generator has its own unit testbench (see its section). The loader was
checked with a scratch harness that is not committed. A Python model built on
``nrPRBS`` of py3gpp 0.6.0 gave the expected data and pilot words of random
CORESETs (sparse and dense bitmaps, RB_START up to 269, DURATION 1 to 3, both
DMRS_REF values, one and two antennas, full-scale inputs) with exact, early
and late TLAST and drop jobs. Seeds 2 to 7 and 11 to 13, 30 or 40 jobs each,
at full rate and with 10 to 50 % gaps on the RE port, matched every write,
gave one done per job with the right length error, never stalled a kept
packet after its first beat, and took the first beat at most 32 cycles after
the job. The assertions of the unit were on in these runs.

Pseudo-random sequence generator
--------------------------------

``sop_cfe_prbs`` produces the Gold sequence c(n) of TS 38.211 section 5.2.1
(Nc = 1600) ``WIDTH`` bits at a time. It holds the two 31-bit m-sequence
states x1 and x2 at position n + Nc, where n is the index of the first output
bit. A load jumps both states straight to n = 0 and a step moves them on by
``WIDTH`` positions, each in one cycle, through fixed XOR maps. The loader
instantiates it with ``WIDTH`` = 64 and the equalizer with ``WIDTH`` = 8.

=========== ====== ======= ================================================
Port        Dir    Width   Description
=========== ====== ======= ================================================
``i_load``  in     1       put the generator at n = 0 for ``i_cinit``
``i_cinit`` in     31      initial value of x2, sampled with ``i_load``
``i_step``  in     1       advance n by ``WIDTH``
``o_bits``  out    WIDTH   ``o_bits[i]`` = c(n + i)
=========== ====== ======= ================================================

Cycle behaviour
~~~~~~~~~~~~~~~

``o_bits`` is combinational from the state registers, so it shows the
current position in the same cycle the state holds it.

================================== =========================================
Inputs in cycle t                  ``o_bits`` in cycle t + 1
================================== =========================================
``i_load``                         c(0) to c(WIDTH - 1) of ``i_cinit``
``i_step``                         c(n + WIDTH) to c(n + 2 WIDTH - 1)
``i_load`` and ``i_step``          as ``i_load`` alone, the step is ignored
neither                            unchanged
================================== =========================================

Under reset both states are zero and ``o_bits`` is 0. Before the first load
``o_bits`` is 0 and a step leaves it at 0.

Maps
~~~~

The maps are built at elaboration by constant functions that run the two
recurrences, x1(k + 31) = x1(k + 3) + x1(k) and x2(k + 31) = x2(k + 3) +
x2(k + 2) + x2(k + 1) + x2(k), on symbolic states, where every bit is the set
of state bits whose sum it is. The function gives, for an offset d, the set
of every bit from x(p + d) on.

========== ==================================================================
Map        Use
========== ==================================================================
x1 load    the constant x1 state at Nc from x1 = 1, 0, ..., 0
x2 load    31 x 31 map from ``i_cinit`` to the x2 state at Nc
x1, x2     31 x 31 maps from a state at p to the state at p + ``WIDTH``
step
output     ``WIDTH`` x 31 maps from a state at p to x(p) to
           x(p + ``WIDTH`` - 1), identity for the first 31 bits
========== ==================================================================

Each map bit becomes an XOR tree over the state bits in its set. The x1 maps
are sparse (its trinomial makes a 64-bit step a sum of two state bits), and
the densest path is the x2 load map of at most 31 inputs, five XOR levels.

Area and timing
~~~~~~~~~~~~~~~

``bash syn/run_synth.sh <build> cfe sop_cfe_prbs`` (the unit-alone form of
the script behind ``make synth-cfe``) gives 782 cells and a worst setup
slack of 1,149 ps at 320 MHz before placement at ``WIDTH`` = 64.

Verification
~~~~~~~~~~~~

The unit testbench (``cfe_unit_prbs`` in the block's test list) draws random
c_init values, with 0, 1, 2^30 and 2^31 - 1 among them, and random step
counts, and compares every output after a load and after each run of steps
with ``nrPRBS`` of py3gpp 0.6.0 at ``WIDTH`` = 64 and 8. It loads with a
random ``i_step`` in the same cycle, holds idle cycles between steps with a
changing ``i_cinit``, and checks that ``o_bits`` does not move while idle.

CORESET buffers (sop_cfe_buffer)
--------------------------------

The buffer unit holds the two CORESET buffers and their ownership state. Each
buffer has a data memory of ``DATA_DEPTH`` (3,888) words of ``data_word_t``
(40 bits) and a pilot memory of ``REG_MAX`` (432) words of ``pilot_word_t``
(156 bits). Every memory is a single-port ``sop_ram_1rw``, because the loader
and the readers never use the same buffer at once. The loader writes one
buffer while the estimator reads pilot words and the equalizer reads data
words of the other, and the two readers can use the same buffer in one cycle
because they use different memories.

Memory access
~~~~~~~~~~~~~

Each memory is enabled by a write to its buffer or by a read of its buffer,
and the write address takes precedence on the shared port. A write and a read
of one memory never meet in a cycle, which is asserted. Read data is returned
``READ_LATENCY`` (2) cycles after the request.

===== ======================= =============================================
Cycle Register                Content
===== ======================= =============================================
R     (inputs)                read request, enable and address to the macro
R+1   macro output,           macro output, and the buffer of the request
      ``data_rd_buffer_r``,
      ``pilot_rd_buffer_r``
R+2   ``data_rd_data_r``,     the selected macro output, loaded only after
      ``pilot_rd_data_r``     a read
===== ======================= =============================================

The output registers hold their value until the next read, so the two readers
see a stable word between reads.

Ownership
~~~~~~~~~

Every buffer has a state (``buf_state_e``), a count of unfinished candidates
bound to it and a superseded flag. The state is visible on ``o_state``. In
each cycle the events act as follows, with take taking precedence over the
others for its buffer.

====================== ======================================================
Event                  Effect on the buffer it names
====================== ======================================================
take                   free to loading, count and flag set from the host
bind                   count plus one
done with counted      count minus one (bind and done together leave it)
load_done, not dropped loading to ready, or to bad on a length error
supersede              flag set on every buffer that is not free
release                a ready or bad buffer with the flag set and a count of
                       zero becomes free in the next cycle
====================== ======================================================

A dropped packet (a bad CORESET) has no buffer, so its ``load_done`` is
ignored here. The count needs ``CAND_COUNT_W`` (5) bits, because it never
exceeds ``CAND_DEPTH`` + 2 (18).

Assertions
~~~~~~~~~~

The assertions below are written to serve as the unit's formal property.

- A data or pilot write goes to a buffer that is loading.
- A data or pilot read goes to a buffer that is ready.
- A read and a write never meet in one memory.
- Take names a free buffer with a count of at most 18.
- Bind names a buffer that is not free and is not being taken.
- ``load_done`` of a kept packet names a loading buffer.
- The count never underflows and never exceeds 18.
- A free buffer has a count of zero, and a buffer that becomes free has a count
  of zero after the transition.

Storage and area
~~~~~~~~~~~~~~~~

Under ``SOP_ASAP7_MACROS`` the wrapper tiles every memory with
``fakeram7_2048x39`` macros. The 40-bit data word needs two 39-bit columns and
the 3,888 words two rows, so a data memory takes four macros, and one column
of them holds a single bit. A pilot memory takes four macros side by side and
uses 432 of their 2,048 rows. The unit has 16 macros in all. The logic outside
the macros is the two output registers (196 flops), the port selection and the
ownership state.

The unit was synthesized alone with
``NUM_CORES=2 bash syn/run_synth.sh <build> cfe sop_cfe_buffer``, which
reports the netlist before placement at the slow corner.

====================================== ==================================
Figure                                 Value
====================================== ==================================
cells, with the 16 macros              1,133
standard cells outside the macros      1,117 (216 flops, 2 clock gates)
budget                                 1,500 standard cells
worst setup slack                      +1,135 ps
====================================== ==================================

The output registers are clocked through ``sop_clock_gate`` instances enabled
one cycle after a read, which keeps a hold multiplexer off each of the 196
bits. The unit was checked with a scratch testbench that drives random legal
ownership events, writes and reads against a reference model for 200,000
cycles with the assertions enabled.

Mapper (``sop_cfe_map``)
------------------------

The mapper turns a candidate's mapping job into its REG bundles. It holds two
candidates: stage 1 builds the bundle mask of the candidate being estimated and
walks it for the estimator, and stage 2 walks the RB list of the candidate being
equalized. The bundles are found as a 216-bit mask over the CORESET's bundles
and read out in increasing order by a priority encoder, so no sorting is
needed.

Ports
~~~~~

======================= ====== =================================================
Port                    Dir    Description
======================= ====== =================================================
``i_map_valid/ready``   in/out mapping job (``map_job_t``), taken while stage 1
                               is free
``o_bundle_valid/...``  out    bundle walk: ``o_bundle``, ``o_bundle_last``
``i_advance``           in     moves the stage 1 mapping to stage 2
``o_rb_valid/...``      out    RB walk: ``o_rb_reg``, ``o_rb_slot``,
                               ``o_rb_last``
======================= ====== =================================================

An ``i_advance`` while stage 1 is free is ignored, because it belongs to a
failed candidate that was never mapped.

Bundle positions
~~~~~~~~~~~~~~~~

For interleaved mapping the position of x = cR + r in the interleaver is
v = rC + c, and f(x) = (v + SHIFT) mod NREG/L. Stepping x by one adds C to v,
except in the last row, where v wraps to the next column:

  v(x + 1) = v + C, or v + C - NREG/L + 1 when v + C >= NREG/L

so every step and the final modulo are a compare and a conditional
subtraction against constants formed once per job (NREG/L - C, C - NREG/L + 1,
NREG/L - SHIFT mod NREG/L). The start (c, r) of x0 = FIRST_CCE 6/L comes from
eight restoring compare-and-subtract steps by R. Non-interleaved mapping uses
the same datapath with R = 1, C = 1 and no wrap, which gives f(x) = x with
L = 6 whatever the other geometry fields hold.

Stage 1
~~~~~~~

Cycle 0 is the job transfer.

========== =====================================================================
Cycle      Work
========== =====================================================================
0          job fields, x0 and the bundle count 6 AL / L registered
1          restoring division of x0 by R, wrap constants registered
2          start position r C + c registered
3 to 2 + n two f(x) a cycle (n = ceil(count / 2)) into two bundle registers
3 + n      the last two bundles set in the mask
4 + n on   walk: the encoder's lowest set bit is loaded into the bundle output
           register, written to the list memory and cleared from the mask,
           whenever the output register is empty or being taken
========== =====================================================================

The first bundle is offered in cycle 5 + n and the bundles follow one a cycle
while the estimator takes them. ``o_bundle_last`` comes from a down-counter of
the bundles, not from the mask. The walk leaves the mask empty, which is the
state after reset, so the mask needs no clear between candidates. Stage 1 then
waits for ``i_advance``.

An AL 16 candidate with L = 2 has 48 bundles and offers its first bundle 29
cycles after the job, and one with L = 6 has 16 bundles and 13 cycles.

Stage 2
~~~~~~~

The bundle list has two halves of 64 entries. Stage 1 writes the walked
bundles into one half, and ``i_advance`` swaps the halves, so stage 2 reads the
list of its candidate while stage 1 fills the other. Stage 2 reads the list
once per CORESET symbol, a read a cycle while its four-entry queue has room for
the reads in flight, with the memory output registered (two cycles). For each
bundle taken from the queue it sends L/DURATION entries

  REG = bundle L + i DURATION + s,   slot = running RB count of the symbol

with i = 0 to L/DURATION - 1 and s the symbol. The REG index is kept as
``bundle L`` plus an offset that steps by DURATION inside a bundle and
restarts at s. The slot restarts at 0 for every symbol, and ``o_rb_last`` marks
the 6 AL-th entry. Entries leave through an output register, at most one a
cycle. The first entry is offered five cycles after ``i_advance``.

Storage
~~~~~~~

=================== ========================= ==================================
Item                Size                      Kind
=================== ========================= ==================================
bundle mask         216 bits                  flops
bundle list         2 x 64 x 8 bits           ``sop_ram_1r1w``, one 128 x 64
                                              register-file macro
list queue          4 x 8 bits                ``sop_fifo``, flops
=================== ========================= ==================================

Area and timing
~~~~~~~~~~~~~~~

``bash syn/run_synth.sh build cfe sop_cfe_map`` gives 3,996 cells outside the
macro (the budget is 4,000) and a worst setup slack of +1,273 ps at 320 MHz
before placement. The priority encoder, a tree of eight-way nodes, takes 633
cells. The mask with its two set decoders, the first of which also clears the
walked bit, is most of the rest.

Hazards
~~~~~~~

- The list halves of the two stages never meet, because ``i_advance`` comes
  only after the bundle walk of the candidate and the RB walk of the one before
  have ended. An assertion checks this, and the list queue is empty then.
- A third f(x) a cycle would add a third 216-output decoder to the mask. With
  two, an AL 16 candidate with L = 2 needs eight more cycles than with three.

Verification
~~~~~~~~~~~~

``bash dv/cfe/unit/map/run.sh <build>`` (``cfe_unit_map`` in the test list)
checks the bundle walk and the RB walk of every candidate that fits in every
legal CORESET geometry with 1 to 45 groups and NREG up to 432 (durations 1 to
3, interleaved with every legal L and R and shifts 0, 137 and 274, and
non-interleaved with random unused geometry fields). That is 43,015 candidates
against the reference model's ``candidate_bundles``, run back to back with
random ready and advance gaps. It takes about 40 s.

Estimator (``sop_cfe_est``)
---------------------------

The estimator is the first datapath stage. It takes one candidate at a time
from the host, has the mapper find its REG bundles, reads the LS estimates of
the bundles' REGs from the pilot memory, sums them over the CORESET's symbols,
smooths them across each bundle and writes one estimate word per RB into the
estimate memory. It also sums the POWER fields of the candidate's REGs and turns
the sum into the gain (M, S). The candidate is then offered to the equalizer
with its ``est_result_t``. The estimate memory is held here, and the equalizer
reads it through the estimator's read port.

A candidate with ``err`` other than ``ERR_NONE`` is offered in the cycle after
it is taken, with a zero gain and half 0. It is not mapped and does not use a
half of the estimate memory.

Ports
~~~~~

======================== ====== ================================================
Port                     Dir    Description
======================== ====== ================================================
``i_cand_valid/ready``   in/out candidate, ``geom_t`` and G, taken while the
                                stage is free
``o_map_valid/ready``    out/in mapping job, offered in the cycle after the
                                take
``i_bundle_valid/...``   in     bundle walk from the mapper
``o_pilot_rd_*``         out    pilot memory read, one REG a cycle, data
                                ``READ_LATENCY`` cycles later
``i_est_rd_*``           in     estimate memory read port of the equalizer
``o_est_rd_data``        out    estimate word, ``READ_LATENCY`` cycles after
                                the read
``o_eq_valid/ready``     out/in candidate and ``est_result_t`` to the
                                equalizer
======================== ====== ================================================

Reads and sums
~~~~~~~~~~~~~~

A bundle is taken when no more than one read of the previous bundle is left,
so the reads of consecutive bundles follow without a gap. Each bundle gives L
reads at REGs bundle L to bundle L + L - 1, which is time first: the DURATION
REGs of one RB, then the next RB. A tag travels with every read for
``READ_LATENCY`` cycles and marks the first and last symbol, the first and last
RB of the bundle and the last REG of the candidate.

========== =====================================================================
Cycle      Work (t is the cycle of a read)
========== =====================================================================
t          read address and tag issued
t + 2      data arrives, added into the symbol sums (12 x 13 bits) and P_SUM
t + 3      after the last symbol of an RB: the RB's sums move to the current
           RB register, and the estimate word of the RB before it in the same
           bundle is written
t + 4      the estimate word of a bundle's last RB is written
========== =====================================================================

The symbol sums are updated every cycle without a hold, because the REGs of an
RB come back in consecutive cycles and the finished sum is used in the
following cycle. An assertion checks that every symbol after the first follows
a read return directly.

Smoothing
~~~~~~~~~

The estimate word of an RB needs its own three summed pilots, the last pilot
of the RB before it and the first pilot of the RB after it, as far as these lie
in the same bundle. The word is written when the next RB of the bundle
arrives, or in the cycle after the RB arrives if it is the bundle's last. At
the bundle's ends, the outer pilot is replaced by the end pilot itself, which
gives the (3, 1) weights. One word a cycle can be written, enough for one REG a
cycle at DURATION 1. Words go to address ``{half, slot}``, where the slot
counts the candidate's RBs from 0 in increasing frequency.

A smoothed pilot x(i-1) + 2 x(i) + x(i+1) + 2 is formed as the sum of the two
pair sums x(i-1) + x(i) + 1 and x(i) + x(i+1) + 1, so every pair sum serves two
pilots and the two ones give the rounding. A word needs three new pair sums per
antenna and component. The pair across the boundary to the next RB is kept in
``previous_r`` for the next RB's pilot 0, and at a bundle's start that pair is
2 x(0) + 1. The symbol sums, the pair sums and the smoothed sums use the ripple
adders of ``sop_cfe_eq_sum``.

Gain
~~~~

The gain runs once per candidate and is finished eight cycles after the
candidate's last read.

============ ===================================================================
Cycle        Work
============ ===================================================================
take         G F registered (F by shift and add)
take + 1     G F normalized, its leading one at bit 20, with its shift
last + 3     P = max(P_SUM, 1): e, the six bits below the leading one and RECIP
last + 4..7  t = G F RECIP, four bits of RECIP a cycle from the lowest
last + 8     M and S formed from the product and offered
============ ===================================================================

RECIP(idx) = round(2^23 / (129 + 2 idx)) is a constant table built at
elaboration by a constant function. Since every RECIP value has bit 15 set,
the product of the normalized G F and RECIP has its leading one at bit 35 or
36, so M is one of two 12-bit fields of the product and
S = e + shift - log2 AL - (1 if the leading one is at bit 35). S is clipped to
[0, 48]. G = 0 gives M = 0 and S = 0. The bits shifted out of the serial
product lie below M and are dropped. Each multiply step ends in a register,
and its four rows and the running product are added in one carry-save sum.
M and S are formed combinationally from registers that hold while the offer
waits.

Latency
~~~~~~~

A good candidate taken in cycle 0 is offered in cycle 14 + n + 6 AL, with
n = ceil(6 AL / 2 L) the mapper's generation cycles. That is 21 cycles for
AL 1 with L = 6 and 134 for AL 16 of a one-symbol CORESET with L = 2 (118 with
L = 6). The targets are about 40 and about 130 cycles. The estimator takes the
next candidate in the cycle after the equalizer takes this one.

Storage
~~~~~~~

==================== ============================ ==============================
Item                 Size                         Kind
==================== ============================ ==============================
estimate memory      256 x 156 bits, two halves   ``sop_ram_1r1w``, six 128 x 64
                     of 128 words                 register-file macros, output
                                                  registered
symbol sums, current 2 x 12 x 13 bits             flops
RB
previous pair sum    4 x 14 bits                  flops
candidate            ``cand_t``, ``geom_t``, G F  flops
==================== ============================ ==============================

Good candidates use the halves in turn, from half 0 after reset. The equalizer
reads the other half, so a read and a write never meet at one address.

The registers that hold between loads (the candidate, the current RB with its
previous pair sum, P_SUM and the serial product) are clocked through
``sop_clock_gate`` instances instead of hold multiplexers. P_SUM has no reset,
because every take clears it before the candidate's first read returns.

Area and timing
~~~~~~~~~~~~~~~

``NUM_CORES=2 bash syn/run_synth.sh build cfe sop_cfe_est`` gives 5,209 cells,
six of them the register-file macros, with 821 flops and 4 clock gates, and a
worst setup slack of +881 ps at 320 MHz before placement. This is within the
5,500-cell budget. The memory wrapper's output multiplexer over its two macro
rows takes 357 standard cells.

Hazards
~~~~~~~

- The estimator may overwrite a half as soon as it has taken a new candidate,
  because the equalizer has issued every read of the previous candidate of that
  half by then.
- ``o_pilot_rd_addr`` comes from a register. Starting a bundle's reads in the
  cycle of its transfer would save one cycle per candidate but would put a
  combinational path from the mapper through this unit to the pilot memory.

Verification
~~~~~~~~~~~~

The estimator has no committed unit testbench. A harness in the build folder
(not committed) ran it with the mapper and a behavioural pilot memory against
values computed from the specification: 3,000 candidates over every legal
geometry, pilots at the extremes (-1024 and 1023) and at random, POWER fields
at 0, small, random and maximum, G at 0, 1, 3,072, 65,535 and random, and
failed candidates. Every estimate word, M, S, half and tag matched (39,479
checks).

Equalizer (sop_cfe_eq)
----------------------

The equalizer is stage 2 of the candidate pipeline. It takes a candidate from
the estimator, reads the candidate's data REs in the order of the mapper's RB
walk, one RE a cycle, and turns each RE into two soft bits. A pipeline that
never stalls interpolates the channel, combines the antennas, applies the
gain, rounds, saturates and descrambles, and a packing register collects eight
soft bits into a beat for the output queue. Backpressure on the LLR port is
handled with credits: a data read that starts a beat is issued only while a
queue entry is free for that beat, so every beat in flight has room and the
memory outputs never have to be held.

Candidates
~~~~~~~~~~

``o_eq_ready`` is formed from registers alone, because the unit's inputs
arrive late in the cycle. It is high when all of the following hold:

- ``i_jobout_room`` was high in the previous cycle (``room_r``).
- No candidate was taken in the two previous cycles.
- The RB walk of the previous good candidate has been taken whole.
- The context that the next good candidate would use is free, that is, the
  good candidate two places earlier has sent its last beat.
- No last beat is offered on the LLR port.

The same conditions apply to good and failed candidates, since the payload
cannot be looked at in time. The start registers are loaded in the cycle of
the take, so ``o_start_valid``, ``o_start_jobout``, ``o_start_err`` and, for a
good candidate, ``o_map_advance`` are pulsed in the next cycle. Because the
host writes the descriptor one cycle after the take and ``room_r`` is one cycle
old, takes are at least three cycles apart, which keeps the job-out queue from
overflowing. E is 108 AL for a good candidate and 0 for a failed one.

A failed candidate has no soft bits. Its ``o_done_valid`` is pulsed together
with its start. A good candidate's ``o_done_valid`` is pulsed in the cycle
after the handshake of its last beat. The two never meet, because a failed
candidate is not taken while a last beat is offered.

Good candidates use two contexts in turn. A context holds the gain mantissa M,
the shift S, the buffer and the ``counted`` flag, and has its own
``sop_cfe_prbs`` instance (``WIDTH`` = 8), which is loaded with
c_init = {NRNTI[14:0], NID} in the cycle of the take. The RB walk state (half,
buffer, context) is loaded at the same time.

Read issue
~~~~~~~~~~

An RB entry is accepted when no RE of the previous RB remains to be read. In
that cycle the estimate read at {half, slot} and the read of data RE 0 at
9 REG are requested, and data REs 1 to 8 follow at consecutive addresses, one
a cycle. The read request registers drive the memory ports, so the requests
appear one cycle after the decision. The next candidate can be taken in the
cycle after its predecessor's last RB entry, while that RB's data REs are
still being read, so the estimate read of every RB is issued before the next
candidate is taken.

Each RE carries a tag down the pipeline with its index in the RB, the end of
the candidate, its context and whether it is the first RE of its RB. Its lane
pair in the beat (the RE's index in the candidate modulo 4) is counted at the
read issue for the credits and counted again at the shift stage, because the
pipeline keeps the REs in issue order. A beat ends with lane pair 3 or with
the candidate's last RE.

Credits
~~~~~~~

The credit counter starts at the queue depth (4). A read of an RE in lane pair
0 takes a credit and a beat leaving the queue returns one. Reads stop while a
credit is needed and none is left, in the middle of an RB if need be. A beat's
credit is held for 14 cycles at full rate, and beats start every 4 cycles, so
four credits are enough for one RE a cycle. A fifth entry does not shorten the
F1 or F2 runs of the top-level testbench, while a depth of 3 lengthens both.

Pipeline
~~~~~~~~

Cycle C is the cycle of the read decision.

======= ============================= =========================================
Cycle   Registers                     Content
======= ============================= =========================================
C+1     ``data_rd_*_r``,              read requests, RE tag
        ``est_rd_*_r``, ``tag_r[0]``
C+3     ``est_hold_r`` (loaded)       data word and, for the first RE of an RB,
                                      the estimate word arrive
C+4     ``channel_r``, ``data_r``     channel g at the RE's subcarrier for both
                                      antennas, data y
C+5     ``products_r``                the products k1, k2 and k3 of each
                                      antenna
C+6     ``z_re_r``, ``z_im_r``        z_I and z_Q summed over the antennas
C+7     ``gained_re_r``,              z M (37 bits)
        ``gained_im_r``
C+8     ``clamped_re_r``,             2 z M shifted right by S and clamped to
        ``clamped_im_r``              [-64, 63]
C+9     ``soft_re_r``, ``soft_im_r``  rounded, saturated to [-31, 31] and
                                      descrambled soft bits
C+10    ``pack_r``, output queue      beat with its lanes, pushed at the end of
                                      a beat
======= ============================= =========================================

The interpolation adds w_0 e_a + w_1 e_b + 2 as three shifted copies of e_a
and e_b, chosen by the RE's position (4 e_a, 2 e_a + e_a + e_b, 2 e_a + 2 e_b,
e_a + 2 e_b + e_b or 4 e_b), and shifts the sum right by two, so it needs no
multiplier. The constant enters as two ones, one in the empty lowest bit of
the carry row and one as the carry into the final adder. The first RE of an RB
sits next to pilot 0 and uses no other pilot, so pilot 0 of the estimate word
is taken directly from the memory for that RE. Every other pilot and RE uses
``est_hold_r``.

With g = a + jb and y = c + jd, conj(g) y is formed from three products per
antenna, k1 = c (a - b), k2 = a (d - c) and k3 = b (c + d). The real part of z
is the sum of k1 + k3 over the antennas and the imaginary part the sum of
k1 + k2. The products are exact, so z is the same as with four products.

Rounding is split over two registers. Shifting twice the product right by S
gives floor(x / 2^(S-1)) for S of 1 or more and 2x for S = 0, and adding one
and halving that gives round(x / 2^S) in both cases. Values outside [-64, 63]
after the shift saturate to the same soft bit as the clamped value, so only
seven bits are kept. The shift is built from its largest step down, so that
each step holds only the bits that can still reach those seven. The value
fits when every bit of twice the product from position S + 6 up equals its
sign, and this is read from a running AND of those bits.

Descrambling uses bits 2p and 2p + 1 of the context's PRBS output for lane
pair p, and the generator steps by eight bits with the RE that ends a beat.
A beat's lanes start at zero with lane pair 0, so the lanes past soft bit
E - 1 of the last beat of an AL 1 candidate stay zero. The queue stores six
bits a lane and the last-beat flag, and the lanes are sign-extended to eight
bits at the output.

The first beat of a candidate leaves about 15 cycles after the take, and a
candidate occupies the unit for 54 AL cycles plus the mapper's latency after
``o_map_advance``.

Arithmetic
~~~~~~~~~~

The flow maps a multiply operator to a chain of lookahead adders, so the
arithmetic is written out in three sub-modules.

======================== =====================================================
Module                   Function
======================== =====================================================
``sop_cfe_eq_mult``      signed by signed or unsigned multiply, one radix-4
                         Booth row per digit of the second operand and one
                         constant row for the inverted row signs and the plus
                         one of negative rows
``sop_cfe_eq_sum``       sum of several terms modulo 2^WIDTH, reduced three
                         rows to two in carry-save levels, then one final
                         adder, with an optional one as its carry in and
                         another in the lowest bit of the first carry row
``sop_cfe_eq_ripple``    three-bit ripple block of the final adder, kept as its
                         own block so the mapper cannot rebuild the chain as a
                         lookahead tree
======================== =====================================================

The six products (14 by 10 for k1, 13 by 11 for k2 and k3), the differences
a - b and d - c and the sum c + d ahead of them, the interpolation, the
antenna sums and the two 25 by 12 gain products use them. A difference is
added as the inverted operand with a carry into the final adder.

Storage
~~~~~~~

============================== ====== =========================================
Storage                        Bits   Use
============================== ====== =========================================
output queue (``sop_fifo``)    4 x 49 beats, six bits a lane and the last flag
``est_hold_r``                 156    estimate word of the current RB
contexts                       2 x 20 M, S, buffer, counted
pipeline registers             about  channel, data, products, sums, gain,
                               430    shift, soft bits, tags, lane pairs
start registers                67     job-out descriptor and error kind
============================== ====== =========================================

Hazards
~~~~~~~

- A context and its PRBS instance are reloaded only when no RE of the
  candidate that used them is left in the pipeline. This follows from the
  context being free, and is asserted.
- The estimator may overwrite an estimate half once it has taken a new
  candidate. Every estimate read of a candidate is requested no later than the
  cycle of the next take.
- ``sop_cfe_prbs`` must present c(n) to c(n + 7) on ``o_bits`` within a few
  cycles of ``i_load`` and one cycle after each ``i_step``. The first soft bits
  of a candidate reach the descrambler at least nine cycles after the load.
- In reset and in the first cycle after it, every valid and ready output is
  low. A beat in mid-packet is lost without its TLAST.

Assertions
~~~~~~~~~~

- The LLR payload is held while valid and not ready.
- Credits and queue entries together never exceed the queue depth, and a beat
  is never pushed into a full queue.
- Every take gives one start in the next cycle, and takes are at least three
  cycles apart.
- TLAST is set exactly on the last beat of each packet.
- Every good candidate gives one done, at most two are open at a time, and a
  packet's done never meets a failed candidate's done.
- A context is never loaded while one of its REs is in the pipeline.
- The gain shift of a good candidate is at most 48.

Area and timing
~~~~~~~~~~~~~~~

The unit was synthesized alone with
``NUM_CORES=2 bash syn/run_synth.sh <build> cfe sop_cfe_eq``, which reports
the netlist before placement at the slow corner. The two ``sop_cfe_prbs``
generators are counted.

================================ ==========================================
Figure                           Value
================================ ==========================================
standard cells                   13,414 (1,107 flops, 9 clock gates)
budget                           9,500 standard cells
worst setup slack                +614 ps (tag register to the gain product)
================================ ==========================================

The unit is over its budget. The six products and the two 25 by 12 gain
products take most of the logic, and about 1,600 cells are buffers and
inverters, most of them on the wide fan-out of the Booth digit selects.

The unit was checked with a scratch testbench that drives candidates, RB walks
and memories per the unit interfaces, with random gaps, random LLR
backpressure, failed candidates and a reset in mid-packet, and compares every
beat, descriptor and done with values computed from the interface
specification. With no gaps and a ready output, 44 AL 1 candidates leave in
2,389 cycles, measured from the first take to the last beat.

Storage
-------

================== ============================ ===================== ==============================
Memory             Size                         Wrapper               Macros (``SOP_ASAP7_MACROS``)
================== ============================ ===================== ==============================
data, per buffer   3,888 x 40 bits              ``sop_ram_1rw``       4 x ``fakeram7_2048x39``
pilots, per buffer 432 x 156 bits               ``sop_ram_1rw``       4 x ``fakeram7_2048x39``
estimates          256 x 156 bits               ``sop_ram_1r1w``      6 x ``fakeregfile_128x64``
candidate queue    16 x 89 bits                 ``sop_ram_1r1w``      2 x ``fakeregfile_64x64``
RB walk list       2 x 64 x 8 bits              ``sop_ram_1r1w``      1 x ``fakeregfile_128x64``
job-out queue      4 x 64 bits                  flops                 none
================== ============================ ===================== ==============================

The one-port buffer memories are enough because the loader writes only a
loading buffer and the estimator and equalizer read only a ready one. The
wrapper tiles every one-port memory deeper than 256 words with
``fakeram7_2048x39``, so the 40-bit data word uses a second column for one bit
and the pilot memory uses 432 of 2,048 rows. The block has 25 macros.

Cycle budget
------------

The targets follow from the rates of the two candidate stages. The estimator
reads one REG word a cycle, so a candidate spends about 6 AL cycles there plus
a pipeline and gain tail (21 cycles from take to offer at AL 1, 118 to 134 at
AL 16 of a 1-symbol CORESET). The equalizer reads one data RE a cycle, 54 AL
cycles a candidate, and takes the next candidate as soon as the current one's
RB walk has been taken, so a candidate's stage-2 time overlaps the tail of the
one before. The estimate of candidate n + 1 runs under the equalization of
candidate n.

=========== ==================================================== ==============
Figure      Derivation                                           Target
=========== ==================================================== ==============
F1          32 x 864 RE cycles plus the first estimate and the   32,000
            pipeline tail
F2          44 x 54 RE cycles plus a few cycles between          3,520
            candidates and the first estimate
F3          host intake, one AL-16 estimate, 864 RE cycles and   1,100
            the pipeline tail
F4          load done 7 cycles after TLAST, the estimate, the    200
            first beat's four REs and the pipeline
F5          host setup of 13 cycles and the loader's first       200
            group preparation
=========== ==================================================== ==============

The measured figures are in the README, from ``make test``.

Area
----

``make synth BLOCK=cfe`` synthesizes the whole block. The budget per unit is
the one in ``syn/report.py``.

=================== ======== ========== ==========
Unit                Budget   First      Second
=================== ======== ========== ==========
``sop_cfe_host``    7,500    6,221      6,216
``sop_cfe_load``    6,000    5,986      6,048
``sop_cfe_buffer``  1,500    198        198
``sop_cfe_map``     4,000    3,952      3,986
``sop_cfe_est``     5,500    8,178      5,226
``sop_cfe_eq``      9,500    15,203     14,001
``sop_cfe_top``     500      1,685      1,688
total               34,500   41,423     37,363
=================== ======== ========== ==========

The two columns are the block as first built and after a second round of
area work on the equalizer and the estimator (three products per antenna
for the combining, pilot 0 alone read from the memory at an RB's first RE, a
four-entry output queue, a narrower shift and clamp, shared pair sums in the
smoothing and clock-gated hold registers). The block misses its target of
under 35,000 cells after the two attempts (README, known issues). The
equalizer's multiplies remain the largest item, and ``sop_cfe_top`` holds
about 1,700 cells of buffers on the nets between units. The loader's 48
cells over its budget come from the generator in the whole-block netlist.
The worst setup slack at the slow corner before placement is +666 ps.

Layout
------

``make pnr BLOCK=cfe`` lays out the whole block with every port timed from
the clock at ``i_clk``, so the clock tree's insertion delay is taken from the
inputs' hold and the outputs' setup. With the flow's own floorplan (45 %
utilization, a 373 um die) the macro placer put the 16 buffer macros in rows
at the die edges and the pin placer put ``i_clk`` far from the clock root.
Hold before repair was -1,237 ps at registers fed by the AXI4-Lite inputs,
repair after clock-tree synthesis stopped with -1,052 ps left, and setup
after global routing was -167 ps.

The floorplan is therefore fixed in ``syn/config.mk`` and two scripts. The die
is 231 um by 388 um. ``syn/cfe_macros.tcl`` places the eight pilot-store
macros in a row at the bottom and the eight data-store macros in a row at the
top, both turned so that their clock and address ends face a 50 um cell strip
between the rows, and paired so that the pin edges of a pair face one 6 um
channel. The nine register files stand in a column beside the last pair,
with their pins toward a 26 um cell column at the right edge.
``syn/cfe_pins.tcl`` places ``i_clk`` on the right edge at the end of the
strip, and the pin placer keeps the other pins off the edges beside the macro
rows. The clock tree uses sink clustering without dummy loads, which could not
be legalized next to the macros.

With this floorplan the run meets setup and hold after global routing. The
README gives the state of the layout (Physical design).
