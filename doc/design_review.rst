Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and who worked concrete cases through it. A second reading of the plan
added the cases S1 onward. The later move of LLR levels 1 to 3 and partial-sum
levels 4 and 5 into macros was reviewed in the same way, from the
requirements and the design manual alone, and gave the cases C1 to C3. That
review worked through a bank read of a word written in the cycle before at
every N, a level read after a survivor copy, N = 32 directly after N = 512,
reset during a decode and the bubble count at E = 257, and found no fault in
them. Each row gives the failing case, its
severity, the fix and the test or run that covers it. The test names are
``make test`` entries of ``dv/tests.list``, where a top-level test ``x`` is
the entry ``top_x``.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 28 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - N = 512 with K + 24 = 164 has 348 frozen leaves. At one extra cycle
       each the latency is about 2,497 cycles against 2,400.
     - serious
     - A frozen leaf costs no extra cycle, because its bit is known before
       its LLR arrives and its metric charge is off the loop.
     - top ``latency`` and ``throughput``
   * - R2
     - Partial sums, CRC, the source multiplexer and the scu sequencer were
       under-budgeted, giving 56,700 to 58,500 cells against 55,000.
     - serious
     - Re-budgeted. Row-written flop arrays are clocked through
       ``sop_clock_gate`` and the pi(k) tables sit in a macro.
     - ``make synth``, which still misses the target (see the README)
   * - R3
     - N = 32 starts while the traceback of an N = 512 candidate still reads
       the single-port history RAM, and its setup overwrites the pi(k) table
       in use.
     - serious
     - The decode stage stays busy until the payload is in the result queue.
     - top ``n32_after_n512``
   * - R4
     - With every sibling pair entering uncharged child first, the L = 4
       network keeps {1, 5, 2, 3} of (1,5), (2,6), (3,4), (9,9).
     - serious
     - Pairs that the dropped first stage would have sorted descending enter
       charged child first.
     - ``make formal`` (select_net, L = 4, 4-bit metrics) and the network
       unit testbench (``unit_select``) at L = 8 and L = 4
   * - R5
     - With the result port stalled, the buffer-swap rule loaded a third
       candidate over a loaded but undecoded one.
     - serious
     - Buffer states (free, loading, loaded, decoding) and an in-order ready
       queue from which the decoder takes only when it starts.
     - top ``result_stall``
   * - R6
     - The error result of a rejected descriptor would leave before the
       result of the good candidate ahead of it.
     - serious
     - Rejected and length-error candidates enter the ready queue as
       result-only tokens, and the decode stage writes every result.
     - top ``errors``
   * - R7
     - The padding lanes of the last, partial beat were folded into the
       recovered sequence.
     - serious
     - Lanes at index E or above are ignored.
     - ``unit_ratercv`` in all three modes with random padding, and the
       top-level LLR source, which always randomizes padding
   * - R8
     - A reset in mid-packet left the rest of the packet to pair with the
       next descriptor.
     - serious
     - The reset contract requires the stream partners to restart at a packet
       boundary.
     - top ``reset_mid_traffic``
   * - m1
     - The read-after-write rule missed the level 5 to level 4 hazard.
     - minor
     - An operation reads word c only after both halves' word c are written.
     - ``unit_scu`` at every N, and the per-candidate watchdog
   * - m2
     - The start budget ignored setup or shortening fill after the last beat
       (E = 257).
     - minor
     - Budget row added.
     - top ``latency`` at E = 257
   * - m3
     - A byte-wide pi(k) macro took 164 cycles to fill against a 100-cycle
       setup.
     - minor
     - Eight entries per word in one 1R1W macro.
     - ``unit_pattern``, which measures setup cycles (at most 68)
   * - m4
     - The payload index of a history row did not fit beside the 32-bit row.
     - minor
     - A separate store of the payload index per row.
     - top ``latency``, ``throughput`` and ``noiseless`` at K = 140
   * - m5
     - sop_crc lacked hard decisions and order values, and sop_pathmem lacked
       the payload index.
     - minor
     - Inputs added.
     - top ``equal_metrics``
   * - m6
     - The LLR port cannot accept in the first cycle after reset.
     - minor
     - The specification states which ports accept then and the delay to the
       first LLR beat.
     - top ``reset_mid_traffic``
   * - m7
     - The order of saturating repetition additions was not fixed.
     - minor
     - Arrival order, saturating after every addition.
     - ``unit_ratercv`` (five passes of +31, then three of -32, give 31)
   * - m8
     - Setup can delay a short N = 32 candidate by about 50 cycles.
     - minor
     - The cycle bound includes the setup term.
     - the per-candidate watchdog at N = 32
   * - S1
     - A rejected descriptor with E = 0 has no LLR packet, but the drop rule
       consumed the next candidate's packet and shifted every later pairing.
     - serious
     - A rejected descriptor with E = 0 has no packet and consumes no beat.
       Its result is returned in order.
     - top ``errors``
   * - C1
     - With the macro levels the bound B(N, K) of the interface grew to 2,524
       cycles at N = 512 and K = 140, above the 2,400-cycle latency target,
       because its 5K term allowed ``surv_valid`` as late as t+3.
     - minor
     - ``surv_valid`` comes at t+1 exactly, and B(N, K) uses 3K (2,244 at
       N = 512 and K = 140).
     - the per-candidate bound check of every top-level test, and top
       ``latency``
   * - C2
     - One row select per slot cannot serve a partial-sum read, which needs a
       different row for every level (N = 64, slot 1 forked from slot 0 in
       leaves 16 to 23, root g operation).
     - minor
     - The selects are decoded once per slot and level, as the design does.
     - ``unit_scu`` at every N against the Python SC reference
   * - C3
     - The bank-write rule for levels 2 to 4 also named level 1, whose output
       is the leaf LLR and is not stored.
     - minor
     - An operation at level 1 writes no bank.
     - ``unit_scu`` at every N against the Python SC reference
