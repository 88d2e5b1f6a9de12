Soursop-SCL microarchitecture
=============================

Soursop-SCL decodes one candidate at a time with a list of eight paths. The
candidate passes a load stage (rate recovery and leaf-pattern setup), a decode
stage (SC tree walk, list selection, CRC pruning and traceback) and a report
stage (result formatting). Two channel buffers and two leaf-type tables let the
next candidate load while the current one decodes. Shared widths and types are
in ``sop_pkg``. The constant tables taken from py3gpp are in
``sop_tables_pkg``, which ``scripts/gen_tables.py`` writes.

Units
-----

=============== ==============================================================
Unit            Contents
=============== ==============================================================
``sop_host``    AXI4-Lite registers, descriptor queue, descriptor check, code
                length and mode, job sequencer, ready queue, result queue and
                formatter, interrupt, counters
``sop_ratercv`` LLR stream port, rate recovery, two channel buffers
``sop_pattern`` reliability ROMs, leaf-pattern setup, two leaf-type tables
``sop_scu``     tree-walk schedule, 64 f/g elements, internal LLR banks,
                partial sums, read crossbar
``sop_pathmem`` row-pointer table, survivor history, traceback
``sop_select``  path metrics, order values, live mask, selection network
``sop_crc``     running CRC syndrome per slot, CRC-leaf pruning, winner
=============== ==============================================================

Unit interfaces
---------------

The signal names below are those of ``sop_top``. Cycle *t* is the cycle in
which a pulse is high, and "at the edge" means the rising edge that ends that
cycle.

Load stage
~~~~~~~~~~

The host offers one candidate at a time to the load stage. For an accepted
descriptor it raises ``rx_cmd_valid`` (with ``rx_cmd_drop`` low) and
``pat_cmd_valid`` with the same buffer index and ``load_job``. Each command is
held until its own ready is seen. For a rejected descriptor with a nonzero E
field only ``rx_cmd_valid`` is raised, with ``rx_cmd_drop`` high. A rejected
descriptor with E equal to zero has no packet and no command. The host does
not offer the next candidate until ``rx_done_valid`` (and, for an accepted
descriptor, ``pat_done``) of the current one has been seen, so both units see
candidates strictly in descriptor order.

``sop_ratercv`` is ready for a command only when no packet is in progress. After
a command it consumes LLR beats up to and including TLAST. For a drop command
the beats are discarded. For a load it writes the channel buffer and pulses
``rx_done_valid`` once every position below N has been written, so a decode may
read the buffer in the next cycle. ``rx_done_len_err`` is high with the pulse
when TLAST came on a beat other than beat ceil(E/8), in which case the buffer
content is undefined. ``pat_done`` pulses when the leaf-type table of the
command's buffer is complete, at most 100 cycles after the command was taken.

The host never loads a buffer that is being decoded and never decodes a buffer
that is being loaded.

Channel buffer reads
~~~~~~~~~~~~~~~~~~~~

A channel buffer holds the N channel LLRs of a candidate in natural order
(after sub-block deinterleaving) as 8-bit values saturated to [-127, 127].
Position p below N/2 is lane p mod 8 of word p/8 of the lower half, and
position p at or above N/2 is lane (p - N/2) mod 8 of word (p - N/2)/8 of the
upper half. Lane i is bits [8i+7:8i]. A read with ``chan_rd_en`` in cycle t
returns ``chan_rd_data_lo`` and ``chan_rd_data_hi``, the addressed word of each
half, in cycle t+1.

Decode start
~~~~~~~~~~~~

``dec_start`` pulses once per decoded candidate. ``dec_buf`` and ``dec_job``
are valid in that cycle and held until the cycle after ``dec_done``. At the
edge every decode unit initializes its per-candidate state:

- ``sop_select``: every metric zero, only slot 0 live, order value of slot s
  equal to s.
- ``sop_crc``: every syndrome register to its initial value (see below). The
  value is stepped in from the start, eight zero bits per cycle, and is final
  K/8 + 1 cycles after ``dec_start``. The first leaf never comes earlier,
  because the walk to leaf 0 takes at least six cycles at N = 32, where K is
  at most 8, and longer at larger N. ``sop_crc`` asserts it.
- ``sop_pathmem``: every row pointer R[l][v] to l, history row counter to zero.
- ``sop_pattern``: leaf-type stream of ``dec_buf`` from leaf 0.
- ``sop_scu``: schedule at the first operation of the tree.

Leaf-type stream
~~~~~~~~~~~~~~~~

``leaf_type_valid`` and ``leaf_type_head`` give the type of the next leaf in
decoding order, leaf 0 first. A pop in cycle t (only while valid) presents the
next leaf's type in cycle t+1, so the stream sustains one leaf per cycle. The
type of leaf 0 is valid at most four cycles after ``dec_start``. After the Nth
pop the stream stays invalid until the next ``dec_start``, which restarts it at
any time. A leaf type is frozen, payload with its bit index j, or CRC with its
parity index m.

Row pointers
~~~~~~~~~~~~

``row_ptr`` is the registered table R[l][v], the row that slot l reads for
LLR level v (v from 0 to 8) and for partial-sum level v. A ``ptr_set_valid``
pulse with ``ptr_set_level`` v sets R[l][v] to l for every slot at the edge.
It is never high in the same cycle as ``surv_valid``. A survivor update copies
R[s] = R[parent(s)] for every slot s at the edge.

Leaf events
~~~~~~~~~~~

``sop_scu`` pulses ``leaf_valid`` once for each leaf, in order, with the leaf
LLR of every slot in ``leaf_llr`` (8-bit, saturated) and the leaf's type in
``leaf_type``. The hard decision of a leaf LLR is its sign bit.

- Frozen leaf at t: ``sop_select`` charges |LLR| to the metric of every slot
  whose leaf LLR is negative, at the edge, saturating at 4095.
- CRC leaf at t: ``sop_crc`` raises ``kill_valid`` at t+1 with ``kill`` set for
  every live slot whose hard decision differs from its predicted parity bit.
  ``sop_select`` clears those live bits at the edge ending t+1. If no live slot
  is left, ``sop_crc`` also raises ``early_stop`` at t+1.
- Payload leaf at t: ``sop_select`` raises ``surv_valid`` for one cycle at
  t+1, with the parent slot and the bit of every new slot. At the
  edge ``sop_select`` updates live, metric and order, ``sop_crc`` updates its
  syndromes, ``sop_pathmem`` copies the pointer rows and writes one history
  row, and ``sop_scu`` takes the new bits as each slot's last leaf bit.

``sop_scu`` spaces the events so that every update is in place before the
next leaf needs it: after a frozen leaf at t the next leaf comes at t+1 or
later, after a CRC leaf at t+2 or later, and after a payload leaf at the
``surv_valid`` cycle plus 2 or later. ``tree_done`` pulses once after the last
leaf, no earlier than t+2 after a frozen or CRC leaf and no earlier than the
``surv_valid`` cycle plus 1 after a payload leaf.

``early_stop`` aborts the decode. ``sop_scu`` issues no leaf event and no
``tree_done`` from the next cycle on, and ``sop_crc`` ignores later leaf
events of that candidate.

Syndromes and the outcome
~~~~~~~~~~~~~~~~~~~~~~~~~

Parity bit m (m from 0 to 23) is the mth CRC bit appended after the payload,
as py3gpp's ``nrCRCEncode`` appends them. Bit m of ``CRC_COLUMN[d]`` is the
change of parity bit m caused by a message bit d places before the end of the
message, and ``CRC_ONES[K]`` is the parity of 24 leading ones followed by K
zeros. The RNTI changes parity bit m (m from 8 to 23) by RNTI bit 23 - m.

Each slot holds a 24-bit syndrome S. At ``dec_start`` it is ``CRC_ONES[K]``
with the RNTI bits applied. At a payload leaf with index j a new slot takes
its parent's S, XORed with ``CRC_COLUMN[K - 1 - j]`` when its bit is 1. At a
CRC leaf with index m a live slot is killed when its hard decision differs
from bit m of S, and bit m of S is then XORed with the hard decision. After
``tree_done`` a live slot passes when S is zero. The winner is the passing
slot with the smallest metric, and between equal metrics the smaller order
value. ``sop_crc`` pulses ``outcome_valid`` once per decode with
``outcome_status`` pass (with the winner's slot and metric), fail (no passing
slot) or early stop.

Traceback and decode done
~~~~~~~~~~~~~~~~~~~~~~~~~

History row r (r from 0 to K-1) is written at the rth payload leaf. It holds
the parent slot and the bit of every slot, and a separate store holds the
payload index j of the row. After a pass outcome ``sop_pathmem`` reads the rows
from K-1 down to 0, starting at the winner slot, and sets bit j of the payload
to the slot's bit before following its parent pointer. ``dec_done`` pulses once
per decode with ``dec_status``, ``dec_metric`` and ``dec_payload`` (bit j is
payload bit a_j). For fail and early stop the metric and payload are zero.

Storage
-------

Every RAM sits behind ``sop_ram_1r1w`` or ``sop_ram_1rw``. In simulation the
wrappers hold a behavioural array written in the project, and with
``SOP_ASAP7_MACROS`` defined they instantiate the ASAP7 macros. A read and a
write of one address in one cycle is not allowed (the wrapper asserts it),
because the macro returns undefined data then.

===================== ================================ ===== ====================
Storage               Organization                     Port  ASAP7 macro
===================== ================================ ===== ====================
channel buffers       2 buffers x 2 halves x 32 x 64   1R1W  4 fakeregfile_64x64
internal LLR banks    8 rows x 2 halves x 64 x 64      1R1W  16 fakeregfile_64x64
                      (34 words used)
pi(k) tables          2 x 21 x 64 (8 entries a word)   1R1W  1 fakeregfile_64x64
survivor history      256 x 32 (140 used)              1RW   1 fakeram7_256x32
payload index of rows 256 x 8 (140 used)               1RW   1 fakeram_512x8
partial sums 0 to 3   8 rows x 15 bits                 flops level-gated
partial sums 4 to 7   2 + 4 + 8 + 16 words x 64        1R1W  4 fakeregfile_64x64
                      (a byte a row)
descriptor queue      16 x 56 bits                     1R1W  1 fakeregfile_64x64
===================== ================================ ===== ====================

The block has 28 macros. Row-written flop arrays and the row-pointer levels are clocked through ``sop_clock_gate`` (a latch-based
gate in simulation, ``ICGx1_ASAP7_75t_R`` in synthesis), which removes the hold
multiplexer of every flop.

Load stage
----------

``sop_ratercv`` turns every beat into a chunk of eight recovered positions in
y order. Repetition folds beat k onto chunk k mod N/8 by reading the stored
word and adding with saturation. Puncturing shifts the stream by N - E
positions and shortening pads it, and the zero or +127 chunks are written in
cycles without an incoming beat, so the first beat is accepted within two
cycles of the command. A chunk of eight y positions lands in one word for
N >= 256, because a sub-block then holds at least eight positions. For N <= 128
a chunk splits into two, four or eight lane-masked pieces written one per
cycle. Lanes at index E or above are masked. A read of the word being written
in the same cycle is skipped and the written word is forwarded instead.

``sop_pattern`` walks ``RELIABILITY`` four entries per cycle, counts the
eligible u indices and records the rank of the (K + 24)th most reliable one.
Shortening keeps exactly E indices and repetition keeps N, so for shortening,
and for repetition with 2(K + 24) > N + 1, the walk starts at the least
reliable end and counts to E - (K + 24) + 1 or N - (K + 24) + 1. Otherwise it
starts from the most reliable end at the first step that holds an index below
N. The longest
walk takes 85 steps (N = 256, K = 104, repetition).

An index is eligible when it is below N, not below the extra puncturing bound,
and its interleaver position lies on the kept side of the rate-matching
bound. The position is formed with the inverse sub-block pattern on the index
scaled to 512, so one 9-bit comparison against the scaled bound decides it.

In the same setup the 164-entry CRC interleaver table is filtered two entries
per cycle in 82 cycles, and the kept entries are packed into the pi(k) table.
Setup takes at most 89 cycles (unit test). During a decode a three-stage
pipeline and a four-entry FIFO produce one leaf type per cycle. Each pi(k) word
is read one cycle before the leaf that needs it.

Tree walk
---------

``sop_scu`` walks the SC tree in the standard order. An operation at level s
reads word c of both halves of level s and produces word c of level s - 1 for
all eight slots in lockstep, in max(1, 2^(s-4)) cycles. Each slot has eight
f/g elements. Internal LLRs are stored in sign-magnitude form, and the leaf
LLR is converted back to two's complement at the leaf event. An element forms
|a| + |b| or |a| - |b| on one ripple carry chain, and the carry out is the
magnitude compare of both f and g. A second chain marks where the difference is
nonzero, for the negation. The bit stages of the chain and of the output are
kept as blocks of their own in synthesis, because the mapper rebuilds a
flattened ripple chain as a lookahead tree of more than twice the cells.

The schedule has an issue stage and a compute stage. Bank, channel and
partial-sum macro reads are issued in the issue stage. In the compute stage the
data passes the 8-to-1 crossbar, the partial-sum XOR and the f/g elements into
the bank write ports. A frozen leaf costs no cycle, a CRC leaf costs one and a
payload leaf costs the survivor latency of ``sop_select`` plus one, which is
two cycles.

Internal LLR levels
~~~~~~~~~~~~~~~~~~~

Every internal level 1 to 8 of a row is held in the row's two banks, the lower
half of the level in one and the upper half in the other. Level n is the
channel buffer and level 0 is the leaf LLR, which is not stored.

========= ========================== ===========================================
Level v   Word of each bank          Content of a word
========= ========================== ===========================================
1 to 3    32 + v                     2^(v-1) LLRs in lanes 0 up, the other
                                     lanes unused
4 to 8    2^(v-4) + c, c from 0 to   LLRs 8c to 8c + 7 of the half
          2^(v-4) - 1
========= ========================== ===========================================

Words 0, 32 and 36 to 63 are not used. The word of a level is an OR of a base
and the word index, never an add. An operation at level s of at least 5
produces word c of level s - 1 in its word c. It is word c of the lower half
for c below 2^(s-5) and word c - 2^(s-5) of the upper half otherwise. An
operation at level s from 2 to 4 produces the whole level s - 1 in lanes 0 to
2^(s-1) - 1 of one word. Both banks are written in that cycle at word 32 + s - 1, the lower
bank with the word as it is and the upper bank with the word shifted down by
2^(s-2) lanes, so that lane i of both halves meets in f/g element i. An
operation at level 1 yields the leaf LLR and writes no bank.

Read after write
~~~~~~~~~~~~~~~~

A bank read issued in cycle t takes the word at the edge that ends cycle t, and
the macro does not allow a write of the same word at that edge. The operation
after an operation at level s is an f operation at level s - 1, which reads
word c of both halves in its word c. For s of at least 6 the upper word c is
written 2^(s-5) - 1 cycles or more before that read. For s of at most 5 the
last written word would be read in its write cycle, so the walk leaves one
issue cycle idle (a bubble) before every f operation at levels 1 to 4. That is

.. code-block:: none

   N/2 + N/4 + N/8 + N/16 = 15N/16

bubbles per decode, 480 at N = 512, for every K and E. No other operation reads
a level written in the cycle before. A g operation at level s reads level s,
which was written before the f operation of the same node, and the operation
after a leaf is a g operation.

The cycles from ``dec_start`` to ``tree_done`` are

.. code-block:: none

   (N/8)(n + 11) + 15N/16 + P(d + 1) + C + 4 - x

where n = log2 N, P is the number of payload leaves, C the number of CRC
leaves, d the survivor latency (1) and x is 0, 1 or 2 when the last leaf is
frozen, CRC or payload. The first term counts one cycle per word of every f
and g operation. The fixed part is 94, 196, 408, 848 and 1,760 cycles for
N = 32 to 512. At N = 512 with K = 140 the walk takes at most 2,068 cycles.

Crossbar
~~~~~~~~

The row selects are decoded to one-hot once per slot and level in ``sop_scu`` and enter
``sop_scu_llrmem`` and ``sop_scu_psum`` as separate wires, and every crossbar
is an AND-OR of them. The flow maps an 8-to-1 AND-OR of one-hot selects to
about six cells per output bit. The library has no multiplexer cell, and a
multiplexer on the three pointer bits maps to about twelve. The channel words
enter the crossbar as row 0, which every slot selects at level n.

Lazy copy and partial sums
~~~~~~~~~~~~~~~~~~~~~~~~~~

Slot l reads level s from row R[l][s] and always writes its own row, after
``ptr_set`` has pointed R[l][s-1] at itself. A survivor update copies the whole
pointer row of the parent. Because every slot writes level s - 1 in the same
operation, a live path never writes a row that another live path still reads.
``sop_scu`` asserts this one cycle after every write, when the pointer update
of that edge is visible.

A bank is read in the issue cycle and its row is chosen in the compute cycle
with the pointers of that cycle. The pointers change between the two only by a
survivor update, at the edge that ends the issue cycle of the g operation after
a payload leaf. That update moves pointers and no data. No bank is written at
that edge, because the operation then in the compute stage is the leaf
operation. The word read is therefore the one that the new pointer names.

Row l holds beta_left[j] for levels 0 to n - 2, the re-encoded bits of the
last left child at level j. Levels 0 to 2 are flops with one clock gate per
level, and level 3 is one byte of flops per row. Levels 4 to 7 are four
register-file macros, one per level, and word c of level j holds byte c of
every row (bits 8l to 8l + 7 for row l). A g operation at level s + 1 forms
eight bits of beta(s) per cycle as the slot's last leaf bit XORed with the bits
of the lower levels selected by the bit pattern of the position, reading each
level through R[l][j], and writes them into its own row in the same cycle.

The macros are read one cycle ahead, at issue of every word of a g operation.
The first word of a g operation at level 9 reads levels 4 to 7 together, so
each level needs its own read port. The spare words of the LLR banks and
channel buffers cannot hold them, because those macros are read in every cycle
of an operation. Level j is written only by a g operation at
level j + 1, which is followed by an f operation, and is read only by g
operations at level j + 2 and above, so it is never read in its write cycle or
the cycle after.

List selection
--------------

``sop_select`` keeps a 12-bit metric, a live bit and an order value per slot.
The 16 children then pass the unordered network of the
reference paper ("Efficient Sorting Architecture for Successive-Cancellation
List Decoding of Polar Codes", section III and Figure 3): two bitonic sorters
without their first stage, one ascending and one descending, and a final
compare-select stage, 48 cells in six stages at L = 8. Sibling pairs that the
dropped stage would have sorted descending enter charged child first. The key
is (dead, metric, candidate index), where the candidate index is the parent's
order value with a low bit of 1 for the charged child. The charged metric is
computed in the leaf cycle, and one register after the third stage gives
``surv_valid`` one cycle after the leaf. Network output s becomes slot s, and
its new order value is the rank of its candidate index among the eight
survivors.

No payload passes the network. Each element carries the number of its input
pair, which is the parent slot. The number is a constant at the input, so
logic is spent only on the bits that the stages have mixed: bit 0 from the
first stage on, bit 1 from the third, and bit 2 is the select of the final
stage. The bit of a survivor is the parent's hard decision, registered in the
leaf cycle, inverted for the charged child.

CRC and winner
--------------

``sop_crc`` holds the 24-bit syndrome of every slot. The column of a payload
leaf is found at the leaf event from a table of every eighth column and a few
steps of the CRC register, and applied at the survivor update. The survivor
copy, the CRC-leaf update and the initial stepping share one copy path. A CRC
leaf kills in the next cycle. The winner is picked two cycles after
``tree_done`` by a pipelined comparison of (metric, order) over the passing
slots.

Traceback
---------

``sop_pathmem`` reads history rows from K - 1 down to 0. The read address is
the row counter, and only the field select depends on the previous row, so
one row is read per cycle. ``dec_done`` follows K + 3 cycles after a pass
outcome and one cycle after a fail or early stop.

Host
----

``sop_host`` keeps the descriptor queue in a register-file macro with a
bypass register for the head, so the job port still accepts in the first
cycle after reset. It computes N and the mode at the head of the queue and
registers them into the load slot. The sequencer offers one candidate at a
time to the load stage, keeps the state of both buffers and an in-order ready
queue of four entries (decode entries and result-only tokens), and starts a
decode only when the decoder is idle and the result queue has room. The
result queue holds two results, and the formatter has a registered output
stage. AXI4-Lite writes and reads each take at most one transfer every two
cycles. Address bits [1:0] are ignored.

Area budget
-----------

Every unit has a budget of standard cells outside the macros, and the budgets
add up to 53,500 against the requirement of under 55,000. ``make synth``
prints the count of every unit beside its budget. The measured column is from
``make synth`` on the RTL of this manual.

=============== ====== =Unit            Budget Measured
=============== ====== ========
``sop_scu``     19,500 17,156
``sop_select``   9,800 8,950
``sop_pattern``  6,000 5,396
``sop_host``     5,500 5,022
``sop_ratercv``  4,800 4,341
``sop_crc``      4,200 3,730
``sop_pathmem``  3,500 3,043
``sop_top``        200 180
total           53,500 47,818
=============== ====== ========
=======

Layout constraints
------------------

Layout runs on one unit at a time, each unit being the top of its own run, at
a clock period of 3,125 ps at the WC and BC corners. The pins of ``sop_top``
keep the delays used in synthesis, 600 ps maximum and 50 ps minimum for both
inputs and outputs. A unit that carries such a pin (the AXI4-Lite, job,
result and interrupt pins of ``sop_host``, the LLR stream pins of
``sop_ratercv`` and ``i_rst_n`` of every unit) uses the same figures. The
reset is synchronous, so layout times it as a data input. In a unit run every
pin delay is taken from the clock edge at one flop of the unit rather than at
its clock pin, because the flops at the other end of the pin sit on branches
of the same balanced clock tree. Timed from the clock pin, every input would
need hold buffers as long as the insertion delay of the unit's own tree.

A signal between two units is cut at a point S of the cycle. The driving unit
must deliver it by S, so it sees an output delay of 3,125 ps - S, and the
receiving unit sees an input delay of S. S lies near the middle of the slack
that the signal had with both units synthesized alone at the WC corner, and a
signal with several receivers takes the point of its tightest receiver.
``leaf_type_pop`` is later, because it follows ``surv_valid`` through logic of
``sop_scu`` in the same cycle. For hold, every receiving unit assumes that its
inputs change no earlier than 50 ps after the clock edge (a minimum input
delay of 50 ps), and every driving unit is held to that by a minimum output
delay of -50 ps.

======================================== =============== ============================================ ====== =================
Signal                                   Driver          Receivers                                    S (ps) Output delay (ps)
======================================== =============== ============================================ ====== =================
``leaf_llr``                             ``sop_scu``     ``sop_select``, ``sop_crc``                  800    2,325
``row_ptr``                              ``sop_pathmem`` ``sop_scu``                                  800    2,325
``chan_rd_data_lo``, ``chan_rd_data_hi`` ``sop_ratercv`` ``sop_scu``                                  1,100  2,025
``leaf_type_valid``                      ``sop_pattern`` ``sop_scu``                                  1,100  2,025
``dec_job``                              ``sop_host``    ``sop_scu``, ``sop_pathmem``, ``sop_crc``    1,100  2,025
``leaf_type``                            ``sop_scu``     ``sop_pathmem``, ``sop_select``, ``sop_crc`` 1,100  2,025
``surv_valid``                           ``sop_select``  ``sop_scu``, ``sop_pathmem``, ``sop_crc``    1,100  2,025
``metric``, ``order``                    ``sop_select``  ``sop_crc``                                  1,100  2,025
``early_stop``                           ``sop_crc``     ``sop_scu``                                  1,100  2,025
``surv_parent``, ``surv_bit``            ``sop_select``  ``sop_scu``, ``sop_pathmem``, ``sop_crc``    2,000  1,125
``leaf_type_pop``                        ``sop_scu``     ``sop_pattern``                              2,000  1,125
every other signal between units                                                                      1,500  1,625
======================================== =============== ============================================ ====== =================
