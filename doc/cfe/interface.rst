Control-channel front end interface specification
=================================================

The control-channel front end (``sop_cfe_top``) turns the received resource
elements (REs) of one PDCCH control-resource set (CORESET) into the soft bits
of each PDCCH candidate of a blind search. For every candidate it estimates
the channel from the PDCCH DMRS, combines one or two receive antennas,
soft-demaps the QPSK symbols, removes the PDCCH scrambling and sends
E = 108 AL soft bits as one packet in the polar decoder's soft-bit format,
together with one descriptor in the polar decoder's descriptor format. The
job and LLR outputs can be wired straight to the polar decoder's job and LLR
ports. The block has one 320 MHz clock and one synchronous active-low reset.

The 3GPP rules applied are those of TS 38.211: the pseudo-random sequence
(section 5.2.1), the PDCCH scrambling (section 7.3.2.3), the CCE-to-REG
mapping (section 7.3.2.2), the mapping to physical resources (section
7.3.2.5) and the PDCCH DMRS sequence and mapping (section 7.4.1.3). They are
restated below where the block fixes a choice.

Ports
-----

========================= ====== ===== =========================================
Port                      Dir    Width Description
========================= ====== ===== =========================================
``i_clk``                 in     1     clock, 320 MHz
``i_rst_n``               in     1     synchronous reset, active low
``i_axil_aw*``            in/out       AXI4-Lite write address (valid, ready,
                                       8-bit addr, prot)
``i_axil_w*``             in/out       AXI4-Lite write data (valid, ready,
                                       32-bit data, strb)
``o_axil_b*``             out/in       AXI4-Lite write response (valid, ready,
                                       resp)
``i_axil_ar*``            in/out       AXI4-Lite read address (valid, ready,
                                       8-bit addr, prot)
``o_axil_r*``             out/in       AXI4-Lite read data (valid, ready,
                                       32-bit data, resp)
``i_job_tvalid``          in     1     descriptor beat valid
``o_job_tready``          out    1     descriptor beat ready
``i_job_tdata``           in     64    descriptor beat
``i_re_tvalid``           in     1     RE beat valid
``o_re_tready``           out    1     RE beat ready
``i_re_tdata``            in     64    one subcarrier of both antennas
``i_re_tlast``            in     1     last beat of a CORESET's packet
``o_job_tvalid``          out    1     polar decoder descriptor valid
``i_job_tready``          in     1     polar decoder descriptor ready
``o_job_tdata``           out    64    polar decoder descriptor
``o_llr_tvalid``          out    1     soft-bit beat valid
``i_llr_tready``          in     1     soft-bit beat ready
``o_llr_tdata``           out    64    eight soft bits
``o_llr_tlast``           out    1     last beat of a candidate's packet
``o_irq``                 out    1     interrupt, active high, level
========================= ====== ===== =========================================

AXI4-Lite ``prot`` inputs are ignored. The job input and job output carry no
TLAST.

Descriptors
-----------

The job input carries CORESET descriptors and candidate descriptors in one
ordered stream. Each descriptor is two beats, and bit 0 of its first beat
gives its kind (1 for a CORESET, 0 for a candidate). Reserved bits are
ignored. A candidate binds to the last CORESET descriptor accepted before it.

CORESET descriptor
~~~~~~~~~~~~~~~~~~

===== ========= ================ ==============================================
Beat  Bits      Field            Meaning
===== ========= ================ ==============================================
0     [0]       KIND             1
0     [3:1]     ---              reserved
0     [48:4]    BITMAP           bit g set when 6-RB group g belongs to the
                                 CORESET (g = 0 to 44)
0     [57:49]   RB_START         common RB index of the first RB of group 0
0     [59:58]   DURATION         CORESET symbols, 1 to 3
0     [60]      INTERLEAVED      1 interleaved, 0 non-interleaved mapping
0     [61]      DMRS_REF         0 DMRS referenced to common RB 0, 1 to the
                                 CORESET's first RB (CORESET 0)
0     [63:62]   ---              reserved
1     [2:0]     L                REG bundle size, the value 2, 3 or 6
1     [5:3]     R                interleaver size, the value 2, 3 or 6
1     [14:6]    SHIFT            shift index nshift, 0 to 274
1     [15]      ---              reserved
1     [31:16]   DMRS_NID         NID of the DMRS scrambling
1     [39:32]   SLOT             slot number in the frame, 0 to 159
1     [43:40]   FIRST_SYMBOL     first symbol of the CORESET in the slot
1     [63:44]   ---              reserved
===== ========= ================ ==============================================

Group g covers common RBs RB_START + 6g to RB_START + 6g + 5. The CORESET's
RBs are numbered 0 to NRB - 1 in increasing frequency over its groups, so
NRB = 6 times the number of set bits, and NREG = NRB times DURATION REGs. REG
j lies in CORESET RB j / DURATION (integer part) and CORESET symbol
j mod DURATION (time first, TS 38.211 section 7.3.2.2). The CORESET has
NCCE = NREG / 6 CCEs. For non-interleaved mapping L, R and SHIFT are
ignored and L = 6 is used.

A CORESET descriptor is bad when any of these holds:

- BITMAP is zero, or NREG is above 432.
- The common RB index of its last RB is above 274.
- DURATION is 0.
- FIRST_SYMBOL + DURATION is above 14, or SLOT is above 159.
- The mapping is interleaved and L is not in {2, 6} for DURATION 1 or 2, or
  not in {3, 6} for DURATION 3.
- The mapping is interleaved and R is not in {2, 3, 6}, NREG / L is not a
  multiple of R, or SHIFT is above 274.

A bad CORESET takes no buffer. Its RE packet is consumed up to its TLAST and
dropped, and every candidate bound to it fails.

Candidate descriptor
~~~~~~~~~~~~~~~~~~~~

===== ========= ================ ==============================================
Beat  Bits      Field            Meaning
===== ========= ================ ==============================================
0     [0]       KIND             0
0     [7:1]     FIRST_CCE        index of the candidate's first CCE
0     [12:8]    AL               aggregation level, 1, 2, 4, 8 or 16
0     [15:13]   ---              reserved
0     [31:16]   TAG              returned in the job-out descriptor
0     [47:32]   NID              scrambling nID
0     [63:48]   NRNTI            scrambling nRNTI
1     [7:0]     K                passed to the polar decoder unchecked
1     [15:8]    ---              reserved
1     [31:16]   RNTI             passed to the polar decoder unchecked
1     [63:32]   ---              reserved
===== ========= ================ ==============================================

A candidate fails, and gives a job-out descriptor with E = 0 and no soft-bit
packet, when it is bound to no CORESET since reset, when it is bound to a bad
CORESET, when AL is not one of 1, 2, 4, 8 and 16, when FIRST_CCE + AL is
above the CORESET's NCCE, or when it is bound to a CORESET whose RE packet
had a length error. Where several apply, the first in this order gives its
error kind. The first four are decided when the descriptor is accepted, and
the last when the candidate's turn comes after its CORESET has loaded.

Resource element packets
------------------------

The n-th packet on the RE port belongs to the n-th CORESET descriptor. A
packet holds the CORESET's symbols in order, and in each symbol the CORESET's
RBs in increasing frequency and in each RB subcarriers 0 to 11, so it has
12 NRB DURATION beats. Beat t is subcarrier t mod 12 of CORESET RB
(t / 12) mod NRB in CORESET symbol t / (12 NRB).

======== =============== ==================================================
Bits     Field           Meaning
======== =============== ==================================================
[15:0]   ANT0_I          antenna 0, in-phase, two's complement
[31:16]  ANT0_Q          antenna 0, quadrature
[47:32]  ANT1_I          antenna 1, in-phase
[63:48]  ANT1_Q          antenna 1, quadrature
======== =============== ==================================================

With one antenna configured (CTRL.TWO_ANT = 0 when the CORESET descriptor is
accepted), bits [63:32] are ignored and antenna 1 is taken as zero
throughout.

Subcarriers 1, 5 and 9 of every RB carry the DMRS (pilots k' = 0, 1 and 2),
and the nine others carry data (data RE index 0 to 8 in increasing
subcarrier).

A packet whose TLAST comes on another beat than its last is consumed up to
its TLAST. Its CORESET gets the length error, its candidates fail, and beats
after the expected last one are not stored.

Processing
----------

The steps below define every soft bit exactly. round(x / 2^s) is
(x + 2^(s-1)) >> s with an arithmetic shift for s >= 1 and x for s = 0.
sat(x, lo, hi) clips x to [lo, hi].

Pseudo-random sequence
~~~~~~~~~~~~~~~~~~~~~~

c(n) is the Gold sequence of TS 38.211 section 5.2.1 with Nc = 1600 and the
initial value c_init of x2.

DMRS and least-squares estimates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every input component is first rounded to 10 bits: d = sat(round(v / 2^6),
-511, 511). Data REs are stored as d. The symmetric range keeps every LS
estimate within 11 bits.

For CORESET symbol s (absolute symbol l = FIRST_SYMBOL + s), the DMRS
sequence uses c_init = (2^17 (14 SLOT + l + 1)(2 DMRS_NID + 1) +
2 DMRS_NID) mod 2^31. The pilot k' of an RB with common RB index n_CRB uses
sequence index m = 3 n + k', where n = n_CRB for DMRS_REF = 0 and
n = n_CRB - (RB_START + 6 g_first) for DMRS_REF = 1, where g_first is the
lowest set bit of BITMAP (the first RB of the CORESET, which is RB_START only
when bit 0 of BITMAP is set).
With a = 1 - 2 c(2m) and b = 1 - 2 c(2m + 1), the DMRS symbol is
(a + jb) / sqrt(2), and the least-squares estimate of a pilot with rounded
input (y_I, y_Q) is the 11-bit pair

  h_I = a y_I + b y_Q,  h_Q = a y_Q - b y_I

which is y (a - jb), sqrt(2) times the channel. The factor is absorbed by the
gain. The power of a REG is POWER = the sum over its three pilots and both
antennas of h_I^2 + h_Q^2 (24 bits, exact).

Channel estimate of a candidate
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The estimate is formed per REG bundle of the candidate (precoder granularity
of one REG bundle). A CORESET configured for all contiguous RBs is accepted
and estimated the same way, which is correct but leaves the extra averaging
unused.

1. For every RB of the bundle and every pilot k', the LS estimates of the
   CORESET's symbols are summed: p = sum over s of h (exact, 13 bits). The
   sum is not divided by DURATION.
2. The bundle's pilots in increasing frequency, q_0 to q_(P-1) with
   P = 3 L / DURATION, are smoothed per antenna and component:
   q'_i = round((q_(i-1) + 2 q_i + q_(i+1)) / 4) inside,
   q'_0 = round((3 q_0 + q_1) / 4) and
   q'_(P-1) = round((3 q_(P-1) + q_(P-2)) / 4) at the ends.
3. The channel at data subcarrier k of an RB with smoothed pilots
   (e_0, e_1, e_2) at subcarriers 1, 5 and 9 is
   round((w_0 e_a + w_1 e_b) / 4) with these weights:

   ============ ====== ====== ===== =====
   Subcarrier   e_a    e_b    w_0   w_1
   ============ ====== ====== ===== =====
   0            e_0    e_1    4     0
   2            e_0    e_1    3     1
   3            e_0    e_1    2     2
   4            e_0    e_1    1     3
   6            e_1    e_2    3     1
   7            e_1    e_2    2     2
   8            e_1    e_2    1     3
   10, 11       e_1    e_2    0     4
   ============ ====== ====== ===== =====

Combining and gain
~~~~~~~~~~~~~~~~~~

For each data RE with stored data y and channel g per antenna, z is the sum
over the antennas of conj(g) y:

  z_I = sum (g_I y_I + g_Q y_Q),  z_Q = sum (g_I y_Q - g_Q y_I)

The gain of the candidate comes from P_SUM, the sum of the POWER fields of
its 6 AL REGs (32 bits), the duration factor F = 18, 9 and 6 for DURATION 1,
2 and 3, and the register G:

1. P = max(P_SUM, 1), e = floor(log2 P), and idx = the six bits below the
   leading one of P (bits e-1 to e-6, with zeros below bit 0).
2. RECIP(idx) = round(2^23 / (129 + 2 idx)), a 16-bit table.
3. t = G F RECIP(idx). If t = 0, every soft bit is 0. Otherwise
   u = floor(log2 t), the mantissa M is the 12 bits of t from bit u down
   (t >> (u - 11), or t << (11 - u) for u < 11), and
   S = 35 + e - log2 AL - u.
4. S is clipped to [0, 48].

This gives a soft bit of about G / 256 times z 18 AL / (DURATION P_SUM), so
G scales the soft bits of a noiseless QPSK RE to about G / 512. The reset
value gives about 12 there. Noise in the pilots lowers the mean magnitude to
about 4 and 7 at the two points of ``make accuracy BLOCK=cfe``, and G = 6144
lies in the middle of the range of G that loses nothing measurable at both.

Soft bits
~~~~~~~~~

Data RE i of the candidate in the order of TS 38.211 section 7.3.2.5 (by
increasing subcarrier, then increasing symbol, over the candidate's REGs)
gives soft bits 2i from z_I and 2i + 1 from z_Q:

  v = sat(round(z M / 2^S), -31, 31)

and soft bit j is v negated when c(j) = 1 for the scrambling sequence of
c_init = (NRNTI 2^16 + NID) mod 2^31 (TS 38.211 section 7.3.2.3). A soft bit
is positive for a 0 bit.

Candidate REGs
~~~~~~~~~~~~~~

REG bundle i holds REGs iL to iL + L - 1. CCE j holds the bundles
f(6j / L) to f(6j / L + 6 / L - 1). For non-interleaved mapping f(x) = x. For
interleaved mapping, with C = NREG / (L R), x = c R + r (r = 0 to R - 1,
c = 0 to C - 1), f(x) = (r C + c + SHIFT) mod (NREG / L). The candidate holds
CCEs FIRST_CCE to FIRST_CCE + AL - 1. Every bundle of a candidate lies in one
6-RB group.

Outputs
-------

Job-out descriptor
~~~~~~~~~~~~~~~~~~

Every candidate gives exactly one job-out descriptor, in candidate descriptor
order.

========= ======= ==========================================================
Bits      Field   Meaning
========= ======= ==========================================================
[7:0]     K       K field of the candidate descriptor
[15:8]    ---     0
[31:16]   E       108 AL, or 0 for a failed candidate
[47:32]   RNTI    RNTI field of the candidate descriptor
[63:48]   TAG     TAG field of the candidate descriptor
========= ======= ==========================================================

Soft-bit packet
~~~~~~~~~~~~~~~

Every candidate with E above 0 gives one packet of ceil(E / 8) beats on the
LLR output, in candidate order. Lane i of beat b (bits [8i+7:8i]) holds soft
bit 8b + i sign-extended to 8 bits. The lanes past soft bit E - 1 of the last
beat (lanes 4 to 7 of beat 13 at AL 1) are 0. TLAST marks the last beat.

A candidate's job-out descriptor is written into the job-out queue no later
than the first beat of its packet, and the packet does not wait for the
descriptor to be taken.

Flow control and buffers
------------------------

The candidate queue holds 16 candidates and the CORESET queue 2 CORESET
descriptors whose load has not started. The job input stalls while the
queue that the next descriptor needs is full, and while a CORESET
descriptor's setup runs. The setup takes 13 cycles. A CORESET descriptor also
waits while a buffer still holds the CORESET accepted eight CORESET
descriptors before it, because the block numbers CORESETs modulo 8 to find
their buffers. This needs seven later CORESETs to be loaded or dropped while
that buffer is held. Both waits of a CORESET descriptor, for room in its
queue and for its buffer, hold the descriptor's second beat.

The block holds two CORESET buffers. A good CORESET takes a free buffer when
its load starts, which is after the previous packet's TLAST. The load first
prepares the DMRS sequence of the CORESET's first group, and the RE port then
takes one beat a cycle up to the packet's TLAST. The packet of a bad CORESET
is taken at once when its turn comes, without a buffer. A buffer is
freed once a later CORESET descriptor has been accepted and every candidate
bound to it has finished its output, so at most two CORESETs are held.
Candidates bound to a CORESET that waits for a buffer are counted with it and
are never lost.

Candidates run in descriptor order through three stages of one candidate
each: map and estimate, equalize and output, and the four-entry job-out
queue. A candidate starts once its CORESET has loaded whole. A stalled job or
LLR output backs up through the stages into the candidate queue and the job
input, and nothing is dropped.

A candidate's job-out descriptor enters the job-out queue when its equalize
stage starts. Chained to the polar decoder this cannot deadlock: the polar
decoder takes packet n only after descriptor n, descriptor n is in the
job-out queue no later than packet n's first beat, every descriptor ahead of
it in that queue belongs to a packet that has already been sent, and the
polar decoder's descriptor queue drains by decoding packets that came
earlier.

Registers
---------

The registers are 32 bits wide at byte offsets in an 8-bit address space.

======= ================ ======= ============ ==================================
Offset  Name             Access  Reset        Fields
======= ================ ======= ============ ==================================
0x00    ID               RO      0x534F4345   identification
0x04    VERSION          RO      0x00000100   version
0x08    CTRL             RW      0x00000002   [0] CNT_CLEAR, writing 1 clears
                                              every counter, reads 0;
                                              [1] TWO_ANT, two receive antennas
0x0C    GAIN             RW      0x00001800   [15:0] G
0x10    STATUS           RO      0            [1:0] CORESETs whose load has
                                              not started; [6:2] candidates
                                              in the queue; [9:8] buffer 0
                                              state;
                                              [11:10] buffer 1 state;
                                              [12] LOAD_BUSY; [13] STAGE1_BUSY;
                                              [14] STAGE2_BUSY; [17:15] job-out
                                              queue entries
0x14    IRQ_STATUS       W1C     0            [0] DONE; [6:1] one bit per
                                              error kind 1 to 6
0x18    IRQ_ENABLE       RW      0            [6:0] enable per IRQ_STATUS bit
0x1C    CNT_CORESETS     RO      0            CORESET descriptors accepted
0x20    CNT_CANDIDATES   RO      0            candidates finished
0x24    CNT_ERR_1        RO      0            errors of kind 1
...     ...              RO      0            ...
0x38    CNT_ERR_6        RO      0            errors of kind 6
0x3C    ERR_CAPTURE      RO/W1C  0            [15:0] TAG, [18:16] KIND of the
                                              first error while VALID is 0;
                                              [31] VALID, W1C
======= ================ ======= ============ ==================================

Buffer states are 0 free, 1 loading, 2 ready and 3 bad. TWO_ANT is sampled
when a CORESET descriptor is accepted. G is sampled when a candidate enters
the map and estimate stage.

========= ================ =========================================================
Kind      Name             Event
========= ================ =========================================================
1         CORESET_DESC     the setup of a bad CORESET descriptor ends, 13 cycles after
                           its second beat is accepted
2         RE_LENGTH        the load of a good CORESET ends, 7 cycles after a TLAST
                           that came on another beat than the packet's last
3         CAND_CORESET     a candidate bound to a bad CORESET or to one with a length
                           error writes its job-out descriptor
4         CAND_UNBOUND     a candidate bound to no CORESET writes its job-out
                           descriptor
5         CAND_AL          a candidate with a bad AL writes its job-out descriptor
6         CAND_CCE         a candidate whose CCEs pass the CORESET's last writes its
                           job-out descriptor
========= ================ =========================================================

An error is counted, sets its status bit and can be captured in the cycle of
its event in this table, which is the cycle that the table of simultaneous
requests refers to. A candidate finishes when the last beat of its packet is
taken, or when its E = 0 descriptor is written into the job-out queue. Each
finished candidate counts in CNT_CANDIDATES and sets DONE in the cycle after
its last beat is taken, or in the cycle in which its E = 0 descriptor is
written. For kinds 3 to 6 ERR_CAPTURE.TAG is the candidate's tag, and for
kinds 1 and 2 it is the CORESET's number (the count of CORESET descriptors
accepted before it since reset, modulo 2^16). The first error is the first in
time. Where the flow does not order two errors, such as the E = 0 descriptor
of an unbound candidate and the acceptance of a later bad CORESET descriptor,
the one captured depends on timing. Writing 1 to ERR_CAPTURE.VALID clears
VALID and keeps TAG and KIND. Counters are 32 bits and wrap. ``o_irq`` is high
while any IRQ_STATUS bit and its enable are both set.

Bus rules
~~~~~~~~~

- AWREADY and WREADY are independent. A write takes effect in the cycle
  after the later of its address and data transfers or, while an earlier
  write response is still waiting then, in the cycle in which that response
  is taken. Its response follows.
- RVALID is asserted in the cycle after the read address is taken.
- Byte lanes whose WSTRB bit is 0 are not written.
- An access to an unmapped offset returns SLVERR. A read of it returns 0 and a
  write to it has no effect.
- A write to a read-only register has no effect and returns OKAY.

Simultaneous requests
~~~~~~~~~~~~~~~~~~~~~

=============================================== ===============================
Requests in one cycle                           Outcome
=============================================== ===============================
read and write of one register                   the read returns the value
                                                before the write
W1C write and a hardware set of one IRQ_STATUS  the bit stays set
bit
CNT_CLEAR and a counter increment               the counter becomes 1
clear of ERR_CAPTURE.VALID and a new error      the new error is captured and
                                                VALID stays set
two errors of different kinds                   both count, the lower kind is
                                                captured
=============================================== ===============================

Reset
-----

A reset drops every CORESET and candidate in the block without output, clears
every queue, buffer state, counter and register, ends a soft-bit packet in
mid-transfer without its TLAST, and drops the rest of an RE packet in flight.
While ``i_rst_n`` is low every TREADY, AWREADY, WREADY and ARREADY output and
every TVALID, BVALID and RVALID output is low. In the first cycle after reset
the AXI4-Lite port and the job input accept a transfer. The RE port accepts
the first beat of a packet within 200 cycles after the later of its CORESET
descriptor's acceptance and the previous packet's TLAST, when a buffer is
free.

The streams carry no start marker, so the block that feeds the RE port and
the consumer of both outputs (in a chain, the polar decoder) must be reset
with the front end. The RE source must start again at a packet boundary, and
the consumer must discard a partial soft-bit packet.

Cycle bound
-----------

With both outputs ready, a candidate's last soft-bit beat (or its E = 0
descriptor) leaves at most B cycles after the later of its descriptor's
acceptance and its CORESET's last RE beat, where

.. code-block:: none

   B = 18 (54 AL_MAX + 64) + 256 = 16,960 cycles, AL_MAX = 16

because up to 17 candidates can be ahead of it and each occupies the
equalize stage for at most 54 AL + 64 cycles. The bound holds under gaps on
both inputs and after a reset.
