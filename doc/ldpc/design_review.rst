LDPC decoder design review
==========================

The plan of the LDPC decoder was reviewed before design work by a reviewer
who had no part in it and who worked concrete cases through it across
ordinary operation, limits, errors and budgets, and recomputed the budgets
with a small cycle model of the scoreboard. Each row gives the failing case,
its severity, the fix and the test or run that covers it. The test names are
``make test BLOCK=ldpc`` entries of ``dv/ldpc/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 28 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - Base graph 1, Z = 384, KP = 8,448, 256QAM, E = 9,392, RV 0, new data
       into a region used before. Row 1 starts at lane 22 of a word whose
       first 22 lanes come from the end of row 0. A whole-word write erases
       them, and a lane-only write leaves stale values in the last word of
       the transmission, which zero fill then skips.
     - serious
     - A first-touch bit per region word for a new-data CB. The first
       request writes its lanes and zeros in the others, later requests add,
       and zero fill writes only untouched words.
     - ``ldpc_harq``, ``ldpc_t2``, ``ldpc_unit_combine``
   * - L2
     - Base graph 1, Z = 384, KP = 8,000 (448 fillers), QPSK, E = 16,000,
       RV 0. Row 1 starts at e-index 8,000, which py3gpp places at position
       8,448, but k0 + row·E/QM gives 8,000.
     - serious
     - Row starts are computed in filler-free index space, wrapping at
       NCB − F, and mapped back past the filler range.
     - ``ldpc_noiseless``, ``ldpc_unit_combine``, ``ldpc_unit_host``
   * - L3
     - Five decoded layers with even and odd record banks. Layers 4 and 0
       share the even bank, so the write of layer 4's record during layer 0's
       reads changes the single-port output that layer 0 holds.
     - serious
     - One single-port record bank. The old record is read once at the
       layer's start and held in lane flops, and a record write waits a
       cycle for a read.
     - ``ldpc_t2``, ``ldpc_noisy`` (odd layer counts over several
       iterations), ``ldpc_unit_lanes``
   * - L4
     - A shift network for any Z up to 384 needs about 50,000 cells against
       30,000, and a flop transposition buffer about 4,500 flops. The total
       was about 157,000 cells against 140,000.
     - serious
     - Area table redone (160,000 cells), transposition buffer in a
       register-file macro, target under 165,000 cells, the shifter and one
       lane synthesized alone before the rest.
     - ``make synth BLOCK=ldpc`` (the shifter and one lane were synthesized alone first; the block still misses its area target, README known issues)
   * - L5
     - Base graph 1 rows 0 to 3 share 12 or 13 of their 19 columns and every
       extension row holds column 0 or 1. A nine-cycle loop with two layers
       in flight costs about 175 stall cycles per iteration and puts the T1
       latency over 5,000 cycles.
     - serious
     - Three layers in flight, a seven-cycle loop, and the cycle bound
       derived from that depth.
     - ``ldpc_t1``, ``ldpc_latency``, the cycle bound on every CB
   * - l1
     - A length-error or rejected CB never loads, so a later combine into an
       overlapping region would wait for it forever.
     - minor
     - Such a CB leaves the overlap check when its error is known.
     - ``ldpc_errors``, ``ldpc_unit_host``
   * - l2
     - For Z below 8 a HARQ word holds fewer than 8 values, so combining
       runs below the stream rate.
     - minor
     - Stated in the specification as a throughput limit.
     - ``ldpc_noiseless_small`` (Z = 2 to 7 under the cycle bound)

Review of the design as built
-----------------------------

The specification and the design manual were then given, with the
requirements, to a second reviewer who had not read the RTL. The review
worked through the overlap rule with three CBs in flight, the rotation table
written at write-back, readout after an early stop, the three-slot rule at
LAYERS = 4, odd layer counts with the single record bank, rows that share a
first-touch word, fillers inside the punctured columns, the order of additions
when E > NCB − F, a length error followed by a retransmission, reset during a
combine, Z = 2 and Z = LANES, the bound B against the pipeline and the T1
budget, and found no fault in them. Its findings are below.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 28 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - The flip check needs the hard decision of the APP value as read, but
       the manual's V2C FIFO held only V2C. APP +10, C2V_old +20 gives V2C
       −10, and with C2V_new +5 the new APP is −5, a flip that the V2C sign
       does not show.
     - serious
     - The FIFO entry carries the read hard decision beside V2C, nine bits
       per lane (54 register-file macros at LANES = 384). The manual's storage
       map now says so.
     - ``ldpc_unit_lanes``, ``ldpc_noisy`` (ITERATIONS compared with the model)
   * - D2
     - NCB − F below 32 lets one row run of 32 positions wrap more than once.
       Base graph 2, Z = 2, KP = 20, NCB = 17, QM = 2, E = 128: row 1 of block
       0 covers positions 13 to 16, 0 to 16 and 0 to 10.
     - serious
     - Such a descriptor is rejected (NCB − F < 32). NCB = N always gives
       NCB − F >= 42Z, so no real configuration is lost.
     - ``ldpc_errors``, ``ldpc_unit_host``
   * - D3
     - A first-touch write of −32 must store −31, and a combine of stored 31
       with −32 must give −1, so neither a plain write nor a clamp at the LLR
       port is right.
     - serious
     - First-touch lanes pass through the saturating adder with a zero
       operand.
     - ``ldpc_harq`` (noisy soft bits of −32 in new data, region checked),
       ``ldpc_unit_combine``
   * - D4
     - The manual placed zero fill after the packet. For T2 that is about 498
       words per CB, so the combine of about 1,680 cycles would set the CB
       period, close to the 1,800-cycle limit.
     - minor
     - Zero fill starts with the combine in bank cycles that nothing else
       uses, which the first-touch rule allows, and the manual says so. T2
       measures 24,192 cycles for 16 CBs against 28,800, and the T1 latency
       4,392 against 5,000.
     - ``ldpc_t2``, ``ldpc_latency``
   * - D5
     - The specification said the cycle bound holds under backpressure on
       every stream, but a small CB behind a 132-beat result whose port is
       ready every other cycle cannot offer its header within B.
     - minor
     - B is stated for a result port that is ready from the CB's load start.
       Backpressure on the job and LLR streams does not change it.
     - the bound check on every CB of every ``ldpc_`` test
   * - D6
     - Eight soft bits per cycle for Z >= 32 fails while the CB ahead loads,
       because the loader takes every bank cycle for about 800 cycles.
     - minor
     - The specification states the lower rate during a load.
     - ``ldpc_t2`` (the CB period includes the loads)
   * - D7
     - Scoreboard marks, slots and the in-flight count left by an abandoned
       phase 1 would hold the next CB's first read of column 0 forever.
     - minor
     - The core clears the scoreboard, slots, replay queue and in-flight
       counts at decode start, and the manual says so.
     - ``ldpc_noiseless`` (back-to-back CBs that stop after one iteration),
       ``ldpc_unit_core``
   * - D8
     - The specification left open whether the descriptor queue counts a
       descriptor in setup, when RESULT_PENDING falls, what an unaligned
       offset returns and what writing ERR_CAPTURE.VALID does to its fields.
     - minor
     - One sentence each in the specification, as the host behaves.
     - ``ldpc_regs``, ``ldpc_result_stall``

Review of the area changes
--------------------------

The second attempt at the area target changed the HARQ write-back, the lanes'
record sets, the rotation table, the shift network and the output CRC. The
design manual with these changes was given, with the requirements and the
specification, to a third reviewer who had not read the RTL. The review
worked through back-to-back combine requests to one word and to alternating
banks, a load starting in the middle of a combine, one to three layers in
flight with layers of degree 3, an abandoned phase 1, reads and write-backs of
one column in the same and in adjacent cycles, the CRC fold, the loop depth
and the bound B, and found no fault in them. Its findings are below.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 28 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D9
     - The manual gave no rule for reading, setting and clearing the
       first-touch bits, which share macro rows. Words 10, 11 and 12 of one
       row requested in three successive cycles, or a word that zero fill
       picks just after its first request, would go wrong if a set reached
       the macro late or collided with a read.
     - serious (manual only)
     - The manual now gives the rule as built: pending sets seen by every
       lookup, a valid bit per row cleared at the combine start, and zero fill
       with its own scan row that merges the sets. An assertion forbids a
       read and a write of one row in one cycle.
     - ``ldpc_unit_combine``, ``ldpc_harq``, ``ldpc_random_3``, ``_4``, ``_6``
       (new data at Z = 2 to 64 against the model)
   * - D10
     - If the written bit of a column were applied to the bypassed shift, a
       column written at W = 120 and read at 121 in the first iteration would
       read r_c = 0, and if the clear at decode start came after the first
       table read, the first edge would see the previous CB's r_c.
     - minor (manual only)
     - The manual states that the bypass takes precedence, that the written
       bit is taken in the cycle of the read, and that the clear precedes the
       first issue. An assertion in the core compares every read's r_c with a
       flop copy of the table.
     - the core assertion in ``ldpc_unit_core`` and every ``ldpc_`` top-level
       test
   * - D11
     - The manual used write-back both for the phase-2 edge and for W, so the
       record write of a layer of degree 3 could be read as taking the
       previous layer's minima.
     - minor (manual only)
     - The manual states that the record is written from the head set in a
       cycle P+1 of one of the layer's own phase-2 edges.
     - ``ldpc_unit_lanes`` (degree-3 layers behind long ones),
       ``ldpc_noiseless`` (BG2)
   * - D12
     - The area table gave 173 macros where the storage map added up to 171
       before the rotation table moved into a macro and 172 after it.
     - minor
     - The storage map and the table now give the macros that the block
       synthesis reports.
     - ``make synth BLOCK=ldpc``
   * - D13
     - The timing section stated the slack of a block synthesis that
       predates the changes, which add logic to the issue cycle (rotation
       select) and to the HARQ write data.
     - minor
     - The whole block was synthesized again after the changes, and the
       timing section gives that run.
     - ``make synth BLOCK=ldpc``
