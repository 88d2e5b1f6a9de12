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
     - ``top_harq``, ``top_t2``, ``unit_combine``
   * - L2
     - Base graph 1, Z = 384, KP = 8,000 (448 fillers), QPSK, E = 16,000,
       RV 0. Row 1 starts at e-index 8,000, which py3gpp places at position
       8,448, but k0 + row·E/QM gives 8,000.
     - serious
     - Row starts are computed in filler-free index space, wrapping at
       NCB − F, and mapped back past the filler range.
     - ``top_noiseless``, ``unit_combine``, ``unit_host``
   * - L3
     - Five decoded layers with even and odd record banks. Layers 4 and 0
       share the even bank, so the write of layer 4's record during layer 0's
       reads changes the single-port output that layer 0 holds.
     - serious
     - One single-port record bank. The old record is read once at the
       layer's start and held in lane flops, and a record write waits a
       cycle for a read.
     - ``top_t2``, ``top_noisy`` (odd layer counts over several
       iterations), ``unit_lanes``
   * - L4
     - A shift network for any Z up to 384 needs about 50,000 cells against
       30,000, and a flop transposition buffer about 4,500 flops. The total
       was about 157,000 cells against 140,000.
     - serious
     - Area table redone (160,000 cells), transposition buffer in a
       register-file macro, target under 165,000 cells, the shifter and one
       lane synthesized alone before the rest.
     - ``make synth BLOCK=ldpc``
   * - L5
     - Base graph 1 rows 0 to 3 share 12 or 13 of their 19 columns and every
       extension row holds column 0 or 1. A nine-cycle loop with two layers
       in flight costs about 175 stall cycles per iteration and puts the T1
       latency over 5,000 cycles.
     - serious
     - Three layers in flight, a seven-cycle loop, and the cycle bound
       derived from that depth.
     - ``top_t1``, ``top_latency``, the cycle bound on every CB
   * - l1
     - A length-error or rejected CB never loads, so a later combine into an
       overlapping region would wait for it forever.
     - minor
     - Such a CB leaves the overlap check when its error is known.
     - ``top_errors``, ``unit_host``
   * - l2
     - For Z below 8 a HARQ word holds fewer than 8 values, so combining
       runs below the stream rate.
     - minor
     - Stated in the specification as a throughput limit.
     - ``top_noiseless_small`` (Z = 2 to 7 under the cycle bound)
