Soursop-SCL LDPC decoder microarchitecture
==========================================

The LDPC decoder runs one code block (CB) at a time through its decoder and
overlaps the rate recovery of the next CB with it. A CB passes a combine
stage, in which ``sop_ldpc_ratercv`` turns its soft bits into HARQ word
requests and ``sop_ldpc_harq`` adds them into the CB's region, and an APP
stage, in which ``sop_ldpc_harq`` loads the region into the APP memory of
``sop_ldpc_core``, the core decodes layer by layer with ``sop_ldpc_graph``,
``sop_ldpc_shift`` and ``sop_ldpc_lanes``, and the information columns are read
out into ``sop_ldpc_output``. The output unit holds two result buffers, so a
result drains while the next CB decodes. Shared widths and types are in
``sop_ldpc_pkg``. The base graphs, the lifting sizes and the CRC polynomials
taken from py3gpp are in ``sop_ldpc_tables_pkg``, which
``scripts/gen_ldpc_tables.py`` writes.

Units
-----

==================== =========================================================
Unit                 Contents
==================== =========================================================
``sop_ldpc_host``    AXI4-Lite registers, descriptor queue, descriptor check,
                     per-CB setup, stage sequencer, region-overlap check,
                     result order and formatter, interrupt, counters
``sop_ldpc_ratercv`` LLR stream port, transposition buffer, row runs in
                     circular-buffer order, HARQ word requests
``sop_ldpc_harq``    HARQ buffer banks, read-modify-write combining,
                     first-touch bits, zero fill, loader
``sop_ldpc_graph``   base-graph ROM, shift value modulo Z, edge sequence
``sop_ldpc_shift``   cyclic shift of Z values within LANES lanes
``sop_ldpc_lanes``   LANES check-node lanes, V2C FIFO, C2V record memory,
                     edge sign memory, parity check per layer
``sop_ldpc_core``    APP memory, rotation table, scoreboard, layer slots,
                     iteration count, stop rule, readout
``sop_ldpc_output``  packing, CRC check, two output buffers
==================== =========================================================

``LANES`` comes from the define ``SOP_LDPC_LANES`` (384 in the shipped build)
and must be a multiple of 32. A build with fewer lanes accepts Z up to LANES
and serves the reduced-size tests.

Stages
------

The host checks one descriptor at a time and computes its derived values with
one shared shift-and-subtract unit, while the CB ahead of it combines. The
values are k0, the fillers below k0, the row length E/QM, the beat count, the
start position of every interleaver row, each start split into a column and
a lane, the region size and the loaded and read-out column counts.

The combine stage holds one CB. It enters when the stage is free and its
region does not overlap the region of a CB whose load has started and not
finished. The host hands ``sop_ldpc_ratercv`` one job per packet (a drop job
for a rejected descriptor with a packet) and pulses ``comb_start`` to
``sop_ldpc_harq`` for a CB that writes its region. The stage is done when the
rate recovery has taken the packet's TLAST and, for a CB that writes, when the
HARQ unit has written its last request and its zero fill. A rejected CB or a
length error leaves the stage as a result-only token. A good CB waits in the
stage until the APP stage is free.

The APP stage runs load, decode and readout back to back. The loader writes
the APP memory one 32-lane group a cycle. The core then decodes until the stop
rule or the iteration limit, and reads the information columns out through the
shifter into the output unit. The stage is free again when the last column has
been taken.

Results leave in the order in which CBs leave the combine stage, which is the
descriptor order. The formatter takes decoded results from the output unit
and places result-only tokens between them.

Rate recovery and the HARQ buffer
---------------------------------

``sop_ldpc_ratercv`` collects blocks of 32 symbols in a double-buffered
transposition buffer and emits, per block, the run of row 0, then row 1 and so
on. A group of QM beats is staged as it arrives and copied to a hold register,
from which one row of 8 values is written into the buffer each cycle. The hold
register shifts down by one value after each row, so every row is taken from
the offsets that are multiples of QM. A run covers up to 32 consecutive
e-indices, so up to 32 consecutive circular-buffer positions that skip the
filler range and wrap at NCB. Each run is cut into requests of one HARQ word
each, with a lane mask and the values rotated onto their word lanes by four
stages that move 0, 1 or 2 times 1, 3, 9 and 27 lanes. The request carries the
region-relative word index, and the HARQ unit adds the region base.

``sop_ldpc_harq`` holds the buffer in two banks of single-port macros,
interleaved by word address (bank = address bit 0). A request is held in an
accept register until its bank is free, then read, added with saturation to
[−31, 31] and written back. The write-back normally takes the cycle after the
read, directly from the adders. When the loader reads that bank in that cycle,
the sum is held for one cycle and written in the next, and a request is issued
only if one of the two cycles is free. A later request to the same word can
only be read after the write, so the additions happen exactly in request order
without forwarding. For new data a first-touch bit per region word (at most
792), held in a register-file macro, makes the first request to a word add its
lanes to zeros, through the same saturating adders, and write zeros in the
other lanes. Zero fill starts with the combine and writes, in bank cycles that
neither the loader nor combining uses, the words whose bit is still clear. A
word that zero fill reaches before its first request ends the same, because
the first request writes zeros in its other lanes. The combine is done when
the last request is written and zero fill has passed every word of the region.
The loader has priority over combining, which has priority over zero fill.

The first-touch bits are kept 32 words to a row of their macro. A request
looks its word up in the cycle it reads its bank, and the answer arrives with
the bank data. A set waits in one of two pending entries until the macro's
write port finds its row not being read, and every lookup sees the pending
entries as well, so requests one or two cycles apart to words of one row see
each other's sets. A valid bit per row, cleared at the combine start, makes a
row not written since then read as zeros, which clears the region without
writing the macro. Zero fill loads one row at a time into its own scan
register, merges into it every set of that row and its own writes, and offers
the lowest open word of each bank parity. A request's write takes its bank in
the cycle after the read or in the cycle after that, and the bank is busy in
both, so no zero write can follow the write of a touched word. A zero write
ahead of the first request is harmless, because that request writes zeros in
its other lanes.

Decode pipeline
---------------

Storage and rotation
~~~~~~~~~~~~~~~~~~~~

The APP memory holds column c as one word of LANES 8-bit values, rotated by
r_c, so lane i holds CB bit c·Z + (i + r_c) mod Z. The loader writes every
column with r_c = 0, and the core clears its 68-entry rotation table at decode
start. A read for an edge of shift s applies only the difference
delta = (s − r_c) mod Z, after which lane i holds the value of check row i of
the layer. The write-back needs no shifter, because the value is stored
rotated by s and r_c takes s.

The rotation table is a register-file macro. It is read every cycle at the
address that the APP read address register takes next, so r_c is available in
the cycle of the APP read. A write-back to that column in the same cycle
suppresses the table read, because the macro returns undefined data for a read
and a write of one address, and its shift is taken from a bypass register
instead. The clear at decode start resets one written bit per column, and a
column whose bit is clear reads as r_c = 0. The bypass takes precedence over
the written bit, which is taken in the cycle of the APP read. The clear acts
in the cycle after the decode start, ahead of the first issue. An assertion
in the core compares the selected r_c of every read with a flop copy of the
table.

Cycle by cycle
~~~~~~~~~~~~~~

One edge is issued per cycle at best. The cycles of one edge are:

======= ======================================================================
Cycle   Work
======= ======================================================================
I       The core takes the edge from the graph unit if its column is not
        marked in the scoreboard, computes delta, issues the APP read, marks
        the column and passes the edge to the lanes.
I+1     The read data leaves the macro into the shifter's input register.
I+2     The shift stages rotate the vector into the shifter's output register.
V = I+3 The shifted vector reaches the lanes: V2C, min tracking, parity and
        the V2C FIFO push. The old V2C sign and the old record were read
        ahead of V.
P       Phase 2 replays the layer's edges in the same order, at the earliest
        in the cycle after the layer's last V. The lanes pop the V2C FIFO.
P+1     C2V_new and APP_new in the lanes.
W = P+2 The core writes APP_new at the edge's column, sets r_c to the edge's
        shift and clears the column's scoreboard bit.
======= ======================================================================

A column read at I of layer l can be read again by layer l+1 at W+1. When the
last edge of layer l issues at T, the first write of layer l is at T+6 and a
read that waits for it issues at T+7, so the read-to-visible-write loop is
seven cycles.

Up to three layers are in flight, and the core does not issue the first edge
of a fourth layer before the oldest layer's last write. Every lane holds three
sets of min state for them: the set that tracks the layer being read, the head
set of the layer being written back, and one finished layer queued between
them. A finished layer always passes through the queue, and the head always
loads from the queue, so a lane needs no select between the sets. The queue
loads the next tracking state at the layer's last V, or, if the queue is still
occupied then, in the cycle the head is released. In that case the tracking set
waits with the layer, and no V can occur before the release because three
layers are in flight. A lane holds its tracking state in every cycle without a
V, which makes the next state equal to the held one. The head is loaded one
cycle after the last V at the earliest, in time for a write-back that starts in
the cycle after that V.

The minima are kept already scaled to floor(3m/4), which keeps their order, so
one scaler per lane serves both C2V_old and C2V_new. A layer's record is
written from the head set in the cycle after one of the layer's phase-2 edges
(P+1), the first such cycle that no record read takes. At most two layers can
start during the phase 2 of one layer, so the row degree of at least three
guarantees a free cycle. The V2C FIFO has 64
entries and holds three layers of degree 19. The edge signs are kept in three
banks of 128 edges, selected by a registered one-hot bank and an and-or per
lane. The lanes are built in groups of 32 with one register copy of the lane
controls per group, to bound the fan-out at 384 lanes. The used-lane mask of
the parity and flip checks is decoded from one compare per group and one per
lane position within a group.

Edge order
~~~~~~~~~~

The edges of every layer are stored in the order in which they are read and
written back. ``scripts/gen_ldpc_tables.py`` starts from an order that puts the
columns shared with the next layer first and those shared with the previous
layer last, then improves it by simulated annealing over moves of one edge
within its layer (40,000 moves per base graph, fixed seed). Each order is scored
by the cycle model ``scripts/ldpc_schedule.py``. The model issues one edge a
cycle in ROM order. A read of a column waits until the cycle after its write
(W + 1). Phase 2 of a layer starts in the cycle after its last V and after the
phase 2 of the layer before, and at most three layers are in flight. The score
is the steady-state cycles per iteration at the full layer count, with base
graph 1 also weighed at 5 layers. Layer 0 waits for the last decoded layer, so
other layer counts give other figures, which the model prints.

=========== ====== ===== ========== ====== =====================
Base graph  Layers Edges Cycles per Stall  Cycles for 8
                         iteration  cycles iterations
=========== ====== ===== ========== ====== =====================
1           46     316   416        100    3,337
1           5      79    109        30     878
2           42     197   291        94     2,336
=========== ====== ===== ========== ====== =====================

The first-cut order gave 445, 123 and 308 cycles per iteration. Cycles for 8
iterations run from the first issue to the last write-back, without the graph
unit's start or the stop decision.

Stop rule and speculation
~~~~~~~~~~~~~~~~~~~~~~~~~

The core ANDs the parity results of every layer of an iteration and ORs the
hard-decision flips of every write. The rule is decided after the last write
of the iteration's last layer. Phase 1 of the next iteration has usually
started by then. Reads do not change the APP memory, and the rotation table
changes only at W, so an abandoned phase 1 leaves both correct. The core then
lets the reads in flight leave the pipe, stops the graph unit and starts the
readout. Write-backs of the abandoned iteration are dropped. The scoreboard,
the slots, the replay queue and the lanes' state left by abandoned reads are
cleared at the next decode start.

Readout
~~~~~~~

The core reads information columns 0 to ceil(KP/Z) − 1 through the shifter
with delta = (0 − r_c) mod Z, so lane i holds CB bit c·Z + i, and hands the
sign bits to the output unit one column per transfer. The output unit keeps
the first KP bits, checks the CRC with a 64-bit parallel step per packed
word, and writes the first KP − L bits into one of its two buffers.

The CRC register is 24 bits wide for all three polynomials. CRC16 runs with its
polynomial multiplied by x^8, which leaves its remainder in the upper 16 bits
and zeros in the lower 8, so the zero check is the same for every CRC. The
remainder is added to the first 24 bits of the next word before the step,
because a register that starts from R gives the same result as a zero register
fed with R ahead of the data. Each step matrix is then taken over 64 data bits
instead of 88 terms. The packer rotates each 64-bit chunk in three radix-4
stages under one-hot selects.

Area
----

The block's area budget is 160,000 standard cells outside macros at
LANES = 384, split over the units as in the Budget column below, with the
lanes and the shift network carrying most of it. Each unit was synthesized
alone with the project's flow settings (``SYNTH_ARGS = -noabc``),
and ``make synth BLOCK=ldpc`` synthesized the whole block at LANES = 384. The
table gives both, after a second round of area work on every unit but the
graph and the host. The block misses its area target of 165,000 cells
(README, known issues). The first round gave 247,128 cells in the block.

==================== ======== ========= ========= =====================================
Unit                 Budget   Alone     In block  Largest items
==================== ======== ========= ========= =====================================
``sop_ldpc_lanes``   87,000   338 a     135,165   81 flops a lane, V2C and APP_new
                              lane                arithmetic, min tracking
``sop_ldpc_shift``   50,000   44,019    43,951    24,912 AO222, 10,163 AO22,
                                                  6,596 flops, 462 buffers
``sop_ldpc_ratercv`` 3,000    8,041     7,858     1,152 staging and run flops,
                                                  cursors, run rotator
``sop_ldpc_harq``    3,000    10,156    10,148    three 192-bit pipeline stages,
                                                  loader, bank row selects (892)
``sop_ldpc_graph``   5,000    8,638     8,784     shift-value ROM of 36,936 bits
``sop_ldpc_core``    4,000    6,799     6,787     APP write-port select (3,072),
                                                  readout and loader registers
``sop_ldpc_output``  3,000    5,775     6,097     three 64-bit CRC steps (1,129),
                                                  result queue, rotator
``sop_ldpc_host``    5,000    5,997     5,198     setup registers, counters
``sop_ldpc_top``     0        ---       953       wiring buffers
total                160,000            224,941   174 macros
==================== ======== ========= ========= =====================================

The alone figure of the lanes is one ``sop_ldpc_lane``. The lanes unit
synthesized alone at LANES = 32 has 11,445 cells, 346 a lane (229 in
``sop_ldpc_lane`` and 117 in its adder, compare and select blocks), and the
block gives about 352 a lane at 384. The lanes' budget comes to about 226
cells a lane, which the four 18-bit record sets and the two adders of a lane
exceed in this flow. Dropping a record set would need a second record-memory read
per layer and two more cycles before phase 2.

The rotation table moved from flops into a register-file macro, which adds
one macro to the block. Synthesized alone, the core has about the same area
in µm² with the macro as before without it (14,603 against 14,631).

ABC's area script was tried on the block at LANES = 64 and gave more cells
than the speed script (an and-or select block of 10 cells became 30, a 3-bit
ripple block of 9 became 20), so the flow keeps the speed script.

The shift network was chosen from eight forms synthesized alone at
LANES = 384. Two binary rotations with a merge, the form the budget assumed,
gave 143,329 cells, because a 2:1 multiplexer maps to about two cells in this
flow. The form kept shifts the lanes below Z − delta down by delta and the lanes above
it up by Z − delta, without wrap-around, in stages that move 0, 1 or 2 times
a power of three under one-hot selects held in flops, which map to one AO222
per bit. Placing the first register between stage groups instead of at the
input doubled the count (111,572 cells).

In that form synthesized flat, ABC placed about one buffer for every nine
select pins, 10,391 of 52,170 cells alone, because it limits a net to ten
loads. Every lane is therefore its own block (``sop_ldpc_shift_lane``, kept
in synthesis), and every group of 32 lanes has its own copy of the select
flops (``sop_ldpc_shift_hold``). Inside a lane block a select drives the
eight bits of the lane, and outside the blocks the 256 pins of a group hang
on one flop, so synthesis adds no buffer tree on either side. Layout will
still buffer the group nets where their placement needs it. The value that a stage
keeps enters the lane block through a port wired to the output of the stage
before, because ABC splits every stage of a chain that runs inside the block
into an AO22 and an AO21 to shorten it (80,610 cells). The Alone figure of
the table is the unit synthesized alone at LANES = 384 in this form, with
+560 ps at the slow corner.

Timing
------

The whole block meets 3,125 ps at the slow corner before layout with
+391 ps (``make synth BLOCK=ldpc``), on the path from the lanes' issue
register to the 27 record macros, and so does every unit synthesized alone with the project's SDC, which cuts the pins between units at 1,500 ps.
Alone, the smallest margin is the lanes' V cycle (APP in, V2C add, magnitude,
scale and compare, +350 ps at 32 lanes). The shift network has +560 ps, the
core +784 ps, the host +828 ps, the HARQ unit +970 ps (read data through the
adders into the bank write data) and the rate recovery +1,037 ps.

Layout
------

Layout runs unit by unit, with the pins between units cut at 1,500 ps as in
synthesis and the chip pins at 600 ps maximum and 50 ps minimum delay, each
timed from the clock at one flop of the unit. The shift network is laid out
at LANES = 96 and the lanes at LANES = 32 (README, Physical design). Most
units take the flow's own floorplan at the project's utilization. The HARQ
unit and the core do not, because of their macro arrays.

The fake macros of the platform carry every pin on one vertical edge, with
the clock and address pins at one end of it. Left to the macro placer, the 20
bank tiles of ``sop_ldpc_harq`` stood in two rows at the bottom and top of a
394 um die, with their clock pins at the die edges and the cells in a strip
between the rows. Clock-tree synthesis placed the macro clock buffers next to
those pins, inside the macro halos, and detailed placement then moved them
about 170 um into the strip. The macro clock arrived about 1.9 ns after the
edge, against 0.64 ns at the registers, and hold repair stopped at its buffer
limit with -1,240 ps left at the banks' write data. ``syn/sop_ldpc_harq_macros.tcl``
now places the banks in a 286 um by 376 um die, bank 0 below a 36 um cell
strip and bank 1 above it, both turned so that their clock and address pins
face the strip. The two tiles of a column share their write data and face
one 12 um channel, and the back edges of neighbouring pairs are 4 um apart.
The first-touch table sits in the strip. Hold before repair is then -56 ps
at worst, between two registers, and the routed unit misses hold at BC by
4.2 ps into a bank's write data (README, known issues).

The 48 APP tiles of ``sop_ldpc_core`` are placed by
``syn/sop_ldpc_core_macros.tcl`` in four rows of twelve, in pairs whose pin
edges face an 18 um channel, and ``syn/sop_ldpc_core_pins.tcl`` puts the pins
of the clock-gated hard-decision and loader registers on one stretch of edge
each, because spread over the die edge their subtrees delayed the whole tree.
Clock-tree synthesis then finishes, but hold repair still leaves the APP
tiles' write data short (README, known issues). The macro clock arrives
about 100 ps after the register tree that the pin delays are timed from,
because the three clock gates hang in the macro tree, whose leaves are
padded to match them, and because the root wire of that tree is longer than
clock-tree synthesis estimates. Every path from ``i_lane_app`` to the tiles'
write data then needs hold buffers.

Four units repair hold after clock-tree synthesis and global routing with a
margin (``HOLD_SLACK_MARGIN``), because extraction after detailed routing
takes slack from their short paths: the host and the HARQ unit 20 ps, the
rate recovery 40 ps and the lanes 50 ps. Routing took about 24 ps in the
HARQ unit and 21 ps in the lanes, so the HARQ unit's margin is short, and
the lanes' 50 ps has not been through a routed run (README, known issues).
The lanes also repair setup with a 40 ps margin, for the path from the APP
input through a lane's V2C adder.

Storage map
-----------

=================== ================================== ====== =========================
Storage             Organization                       Ports  ASAP7 macros (LANES=384)
=================== ================================== ====== =========================
APP memory          68 x LANES x 8 bits, 32-lane group 1R1W   48 fakeregfile_128x64
                    write enables
V2C FIFO            64 x LANES x 9 bits (V2C and the   1R1W   54 fakeregfile_64x64
                    read hard decision)
C2V records         46 x LANES x (2·MSG_W + 6) bits    1RW    27 fakeram7_64x256
edge signs          3 banks of 128 x LANES bits        1R1W   18 fakeregfile_128x64
HARQ buffer         8,192 x 32 x 6 bits, two banks     1RW    20 fakeram7_2048x39
output buffers      2 x 132 x 64 bits                  1RW    2 fakeram_256x64
transposition       one block of symbols per row,      1R1W   1 fakeregfile_64x64
                    double-buffered
first-touch bits    792 bits                           1R1W   1 fakeregfile_64x64
rotation table      68 x 9 bits                        1R1W   1 fakeregfile_128x64
phase-2 replay      64 edges                           1R1W   1 fakeregfile_64x64
queue
descriptor queue    16 descriptors of two 64-bit beats 1R1W   1 fakeregfile_64x64
base-graph ROM,     constants and flops                       none
scoreboard
=================== ================================== ====== =========================

Every RAM is instantiated through ``sop_ram_1r1w`` or ``sop_ram_1rw``. For
sizes that no single macro covers, the wrappers tile one macro kind in columns
of its width and rows of its depth and pick the row with the top address
bits, registering the read row for the output select.

Deviations from the plan
------------------------

- The filler positions of the circular buffer are [max(KP − 2Z, 0), K − 2Z).
  The plan wrote K' − 2Z for the start, which is negative when a CB's fillers
  reach into the punctured columns. The loader writes +127 for filler bits in
  columns 0 and 1 too.
- NCB must exceed K − 2Z, so every filler position lies below NCB and F' of the
  plan equals F.
- The rotation table is written when a column is written back, not when it is
  read. This lets phase 1 of the next iteration start before the stop rule is
  decided, and an abandoned phase 1 leaves nothing to undo.
- A fail result carries the hard decisions as its payload, so the RTL and the
  model are compared on the payload of every decoded CB.
