Soursop-SCL interface specification
===================================

Soursop-SCL is a CRC-aided successive-cancellation list decoder for the polar
codes of 5G NR downlink control information. It takes one descriptor and one
packet of soft bits per candidate, decodes with a list of eight paths and
returns one result packet per candidate. Mother codes of 32 to 512 bits, rate
recovery from up to 2,048 soft bits, the RNTI-masked CRC and pruning on the
distributed CRC bits are supported. The block has one clock and one
synchronous active-low reset.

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
``i_job_tvalid``          in     1     descriptor valid
``o_job_tready``          out    1     descriptor ready
``i_job_tdata``           in     64    descriptor
``i_llr_tvalid``          in     1     soft-bit beat valid
``o_llr_tready``          out    1     soft-bit beat ready
``i_llr_tdata``           in     64    eight soft bits
``i_llr_tlast``           in     1     last beat of a packet
``o_res_tvalid``          out    1     result beat valid
``i_res_tready``          in     1     result beat ready
``o_res_tdata``           out    64    result header or payload
``o_res_tlast``           out    1     last beat of a result
``o_irq``                 out    1     interrupt, active high, level
========================= ====== ===== =========================================

AXI4-Lite ``prot`` inputs are ignored. The job port carries no TLAST.

Candidates
----------

Descriptor
~~~~~~~~~~

========= ======= ==========================================================
Bits      Field   Meaning
========= ======= ==========================================================
[7:0]     K       payload size in bits, 1 to 140
[15:8]    ---     ignored
[31:16]   E       number of received soft bits, K + 24 to 2,048
[47:32]   RNTI    mask applied to the last 16 CRC bits
[63:48]   TAG     returned with the result
========= ======= ==========================================================

A descriptor is accepted when 1 <= K <= 140 and K + 24 <= E <= 2048. Any other
descriptor is rejected and gives a bad-descriptor result in its place in the
result order.

Soft-bit packets
~~~~~~~~~~~~~~~~

The n-th packet on the LLR port belongs to the n-th descriptor that has a
packet. Every descriptor has a packet except a rejected descriptor whose E
field is zero. A packet has ceil(E/8) beats. Lane i of beat b (bits
[8i+5:8i]) is soft bit e = 8b + i of the rate-matched sequence, a 6-bit
two's-complement LLR that is positive for a 0 bit. Bits [8i+7:8i+6] of every
lane and the lanes with e >= E in the last beat are ignored.

The packet of a rejected descriptor is consumed up to its TLAST and dropped. A
packet whose TLAST comes on another beat than beat ceil(E/8) - 1 (counting from
0) is consumed up to its TLAST, and its candidate gives a length-error result
without being decoded.

Results
~~~~~~~

Every descriptor gives exactly one result packet, and results leave in
descriptor order. The first beat is the header.

========= ======== =========================================================
Bits      Field    Meaning
========= ======== =========================================================
[2:0]     STATUS   0 pass, 1 fail, 2 early stop, 3 bad descriptor,
                   4 length error
[7:3]     ---      0
[15:8]    K        K field of the descriptor
[27:16]   METRIC   path metric of the winning path for a pass, otherwise 0
[31:28]   ---      0
[47:32]   CYCLES   clock cycles from the start of the candidate's decode to
                   the write of its result into the result queue, saturating
                   at 65,535, and 0 for status 3 and 4
[63:48]   TAG      TAG field of the descriptor
========= ======== =========================================================

A pass result has ceil(K/64) payload beats after the header. Payload bit a_j
is bit j mod 64 of beat 1 + j/64, where a_0 is the first payload bit (the
first bit after the 24 leading ones in the CRC calculation). Unused bits are
0. Every other result is the header alone. TLAST marks the last beat.

The statuses mean the following:

- Pass: after the last leaf at least one path passed the RNTI-masked CRC.
- Fail: the decode ran to the end and no path passed. Every parity bit is
  checked after the payload bits that it depends on, so a path that reaches
  the end has matched its CRC and this status does not occur. It is kept as a
  guard.
- Early stop: every path was pruned at a CRC bit, and decoding stopped there.
- Bad descriptor and length error as described above.

Flow control
~~~~~~~~~~~~

The descriptor queue holds 16 descriptors. The LLR port is ready only while the
packet's descriptor is in the load stage and a channel buffer is free. A
stalled result port fills the result queue and then holds the decoder, the
load stage and both input ports, and nothing is dropped. Up to two candidates
are in the block beyond the descriptor queue (one loading, one decoding) and
two results can wait in the result queue.

Decoding
--------

Code parameters
~~~~~~~~~~~~~~~

With KC = K + 24, the mother code length N = 2^n is chosen as in 3GPP TS 38.212
section 5.3.1 with nmin = 5 and nmax = 9:

- m = ceil(log2 E),
- n1 = m - 1 when 8E <= 9 * 2^(m-1) and 16 KC < 9E, otherwise n1 = m,
- n2 = ceil(log2(8 KC)),
- n = max(min(n1, n2, 9), 5).

The rate-matching mode is repetition when E >= N. Otherwise it is puncturing
when 16 KC <= 7E and shortening in every other case.

Rate recovery
~~~~~~~~~~~~~

Channel LLRs are 8-bit and saturated to [-127, 127]. For repetition the soft
bits at positions k, k + N, k + 2N and so on are added in arrival order, with
saturation after every addition. For puncturing the first N - E positions of
the recovered sequence are 0. For shortening positions E to N - 1 are +127.
The recovered sequence is then deinterleaved with the sub-block interleaver of
38.212 section 5.4.1.1.

Frozen set and CRC interleaving
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pre-frozen set follows 38.212 section 5.4.1.1. With J the sub-block
interleaver, for puncturing every u index with J^-1(u) < N - E is pre-frozen,
and so is every u below ceil(3N/4 - E/2) when E >= 3N/4, or below
ceil(9N/16 - E/4) otherwise. For shortening every u with J^-1(u) >= E is
pre-frozen. The KC most reliable remaining u indices of the reliability
sequence carry the CRC-interleaved block (38.212 section 5.3.1.1), in
ascending u order, and every other u is frozen to 0. The CRC is CRC24C over 24
leading ones followed by the payload. The RNTI is XORed onto the last 16
parity bits, most significant bit first.

List decoding
~~~~~~~~~~~~~

The decoder is bit exact with the reference model. Its rules are:

- Internal LLRs are 8-bit, saturated to [-127, 127]. The f function is
  min-sum, f(a, b) = sign(a) sign(b) min(\|a\|, \|b\|). The g function is
  sat(b + a) for a partial sum of 0 and sat(b - a) for 1.
- The hard decision of an LLR is 1 when it is negative.
- Path metrics are 12-bit, start at 0 and saturate at 4,095. A decision that
  disagrees with the hard decision is charged \|LLR\|.
- Every path has a distinct order value from 0 to 7. Decoding starts with one
  path of order 0.
- At a frozen bit every path takes 0 and is charged when its LLR is negative.
- At a payload bit each path has an uncharged child (its hard decision) and a
  charged child. The candidate index of a child is twice its parent's order
  value plus 1 for the charged child. The eight survivors are the eight
  smallest of the 16 children under the key (dead, metric, candidate index),
  where children of missing paths are dead and sort last. The new order value
  of a survivor is its rank among the survivors by candidate index.
- At a CRC bit every path takes its hard decision. A path whose decision
  differs from the parity bit that its own payload decisions predict (RNTI
  mask included) is pruned. When no path is left decoding stops with an early
  stop.
- After the last bit a path passes when its CRC matches. The winner is the
  passing path with the smallest metric, and between equal metrics the
  smaller order value.

Registers
---------

The registers are 32 bits wide at byte offsets in an 8-bit address space.

======= ============== ======= ============ ==================================
Offset  Name           Access  Reset        Fields
======= ============== ======= ============ ==================================
0x00    ID             RO      0x534F5053   identification
0x04    VERSION        RO      0x00010000   version
0x08    CTRL           WO      0            [0] CNT_CLEAR, writing 1 clears
                                            every counter, reads 0
0x0C    STATUS         RO      0            [4:0] DESC_COUNT, descriptors in
                                            the queue; [8] LOAD_BUSY;
                                            [9] DECODE_BUSY;
                                            [10] RESULT_PENDING, a result
                                            whose last beat has not been
                                            taken
0x10    IRQ_STATUS     W1C     0            [0] DONE, a pass, fail or early
                                            stop result was written;
                                            [1] ERROR, a bad-descriptor or
                                            length-error result was written
0x14    IRQ_ENABLE     RW      0            [1:0] enable per IRQ_STATUS bit
0x18    CNT_RESULTS    RO      0            results written
0x1C    CNT_PASS       RO      0            pass results
0x20    CNT_FAIL       RO      0            fail results
0x24    CNT_EARLY_STOP RO      0            early-stop results
0x28    CNT_ERROR      RO      0            bad-descriptor and length-error
                                            results
0x2C    ERR_CAPTURE    RO/W1C  0            [15:0] TAG and [18:16] STATUS of
                                            the first error result while
                                            VALID is 0; [31] VALID, W1C
======= ============== ======= ============ ==================================

Counters are 32-bit and wrap. A result counts when it is written into the
result queue, which is also when its interrupt status bit is set. ``o_irq`` is
high while any IRQ_STATUS bit and its enable are both set. Writing 1 to
ERR_CAPTURE.VALID clears VALID and keeps TAG and STATUS.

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
=============================================== ===============================

Reset
-----

A reset drops every candidate in the block without a result, clears every
queue, buffer state, counter and register, and ends a result packet in
mid-transfer without completing it. While ``i_rst_n`` is low every TREADY,
AWREADY, WREADY and ARREADY output and every TVALID, BVALID and RVALID output
is low, so no port accepts or offers a transfer. In the first cycle after reset
the AXI4-Lite port and the job port accept a transfer. The LLR port accepts the
first beat of a packet within 8 cycles after its descriptor is accepted when
the block is otherwise idle.

The streams carry no start marker, so the partners of the LLR and job ports
must start again at a packet boundary after a reset, and the result sink must
discard a partial result packet.

Cycle bound
-----------

A candidate's result header is offered at most ``B(N, K)`` cycles after its
decode starts when the result port is ready, where n = log2 N:

.. code-block:: none

   B(N, K) = (N/8)(n + 11) + 15N/16 + 3K + 64

At N = 512 and K = 140 this is 2,244 cycles, and at N = 32 and K = 1 it is 161.
The CYCLES field of the result never exceeds it.

Before its decode starts a candidate waits for at most one decode ahead of it
and for its own load, which ends at most 100 cycles after its packet's last
beat. The bound holds under backpressure on both streams and after a reset.
