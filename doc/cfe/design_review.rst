Control-channel front end design review
=======================================

The plan of the front end was reviewed before any design work by a reviewer
who had no part in it and read only the requirements and the plan. Each row
gives the failing case, its severity, the fix that the design carries and
the test or run that covers it.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - An LS estimate formed by sign changes and an I/Q swap turns the channel
       by 45 degrees. With h = 1 and no noise, every QPSK point lands on an
       axis and one soft bit of every pair is zero.
     - serious
     - The LS estimate is y (a - jb), one add and one subtract a component,
       and the factor sqrt(2) is folded into the gain.
     - ``cfe_system`` (noiseless candidates of every AL through the polar
       decoder), ``cfe_accuracy_p1`` and ``cfe_accuracy_p2``
   * - C2
     - A Gold generator started from c_init at every group cannot keep the RE
       port at one beat a cycle (2,176 bits of advance between two pilots four
       beats apart at a new symbol), and a descrambler reloaded per candidate
       adds 25 cycles to every AL-1 candidate (F2 missed).
     - serious
     - The generator loads c_init straight onto bit 1,600 through a constant
       XOR map and steps 64 bits a cycle. The loader prepares the next group's
       DMRS bits while the current group streams, and the equalizer's own
       generator is seeded in one cycle at the candidate's start.
     - ``cfe_f5``, ``cfe_gaps``, ``cfe_f2``, ``cfe_unit_prbs``
   * - C3
     - Forming |h0|^2 + |h1|^2 at the candidate's data REs before its first
       soft bit takes about 288 cycles for AL 16, so F4 (200) and F3 (1,100)
       are missed.
     - serious
     - P is the mean power of the LS pilot estimates, summed per REG by the
       loader as pilots arrive and stored with the REG's pilots. The
       estimator reads one REG word a cycle and writes one smoothed word an
       RB, and the equalizer interpolates with shifts and adds.
     - ``cfe_f3``, ``cfe_f4`` (1- and 3-symbol CORESETs), the accuracy runs
   * - C4
     - In the job stream A, a1 to a10 (AL 16), B, b1, C, c1, counting c1 on
       the buffer that C will receive keeps it busy forever, and counting only
       at the sequencer frees B's buffer while b1 waits, so C's packet
       overwrites B's REs.
     - serious
     - Candidates are counted in their CORESET's queue entry while it waits,
       and the count moves into the buffer's state with the take.
     - ``cfe_binding`` under output backpressure, buffer assertions
   * - C5
     - A front-end reset in mid-packet leaves the polar decoder waiting for
       the rest of a packet, and later packets pair with the wrong
       descriptors.
     - serious
     - The specification requires the RE source and the output consumer to be
       reset with the front end and states what a reset does to packets in
       flight.
     - ``cfe_system_reset``, ``cfe_reset_load``, ``cfe_reset_output``,
       ``cfe_reset_candidates``
   * - c1
     - A register-file estimate memory of 82,944 bits alone exceeds the area
       target.
     - minor
     - Macros, and C3 cuts the memory to a third.
     - ``make synth BLOCK=cfe``
   * - c2
     - The multiple-of-R check rejects a valid non-interleaved 6-RB 1-symbol
       CORESET.
     - minor
     - The check applies to interleaved mapping only.
     - ``cfe_errors``
   * - c3
     - A bad CORESET's packet is held at the RE port until a buffer comes
       free, although it needs none.
     - minor
     - It is consumed and dropped at once.
     - ``cfe_errors``

Review of the specification and unit interfaces
-----------------------------------------------

The specification and the unit interfaces were then given, with the
requirements, to a second reviewer who had not read the RTL. Its findings and
their fixes follow.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A pilot received at full negative scale on both components rounds to
       (-512, -512), and with a = b = -1 the LS estimate h_I = 1,024 wraps to
       -1,024 in 11 bits, which flips the RB's channel.
     - serious
     - Stored REs saturate to [-511, 511], so every LS estimate fits 11 bits.
     - ``cfe_saturation`` (inputs 18 dB above nominal, clipped at full scale)
   * - D2
     - A candidate with AL = 3 bound to a CORESET whose packet later has a
       length error fails on acceptance with kind 5, while the stated order
       put the length error first.
     - serious
     - The length error comes last in the order, because it is known only
       after the load. The first four kinds are decided on acceptance.
     - ``cfe_errors``
   * - D3
     - The cycle bound 18 (54 x 16 + 64) + 256 was stated as 17,056; it is
       16,960.
     - minor
     - Corrected.
     - the testbench's bound check on every candidate
   * - D4
     - The stated stage-2 occupancy of 54 AL + 64 cycles gives 5,192 cycles
       for F2 against 3,520, so F2 to F4 rest on figures the manual did not
       give.
     - minor
     - The design manual gives the overlap of candidates in stage 2 and the
       stage-1 time of each unit, from which F1 to F4 follow.
     - ``cfe_f1`` to ``cfe_f4``
   * - D5
     - The RE port was said to be ready as soon as a CORESET waits and a
       buffer is free, but the loader first prepares the DMRS sequence after
       the previous packet's TLAST.
     - minor
     - The specification states that the buffer is taken when the load
       starts and gives the 200-cycle bound from the later of the descriptor
       and the previous TLAST.
     - ``cfe_f5``
   * - D6
     - With only groups 0 and 44 set, 1,548 sequence positions must be
       skipped between two pilots four beats apart.
     - minor
     - The loader's look-ahead generator prepares the next group's 36 DMRS
       bits while the current group streams (at least 72 beats), both after a
       bitmap gap and at a new symbol.
     - ``cfe_f5``, ``cfe_gaps``
   * - D7
     - With the job output stalled, packet n can start while descriptor n is
       still behind n - 1 in the job-out queue, so "offered no later than the
       first beat" was false.
     - minor
     - The specification says "written into the job-out queue no later than"
       and gives the deadlock argument on that basis.
     - ``cfe_gaps``, ``cfe_system``
   * - D8
     - A CORESET descriptor accepted in the cycle of another CORESET's take
       reaches no buffer, because ``supersede`` acts only on buffers that are
       not free, and the taken buffer is never freed.
     - minor
     - The host sets ``take_superseded`` for a descriptor accepted in the
       cycle of a take.
     - ``cfe_binding``, the buffer's ownership assertions
   * - D9
     - For DMRS_REF = 1 with bitmap bit 0 clear, "the CORESET's first RB"
       could mean RB_START or the first RB of the lowest set group.
     - minor
     - It is RB_START + 6 g_first, the first RB of the lowest set group.
     - ``cfe_coreset0``
