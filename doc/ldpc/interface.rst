Soursop-SCL LDPC decoder interface specification
================================================

The LDPC decoder decodes 5G NR LDPC code blocks of base graphs 1 and 2 for
every lifting size Z from 2 to 384 by layered normalized min-sum, and keeps
the soft bits of every code block (CB) in an on-chip HARQ buffer, so that a
retransmission is combined with what was received before. It takes one
descriptor and one packet of soft bits per CB and returns one result packet
per CB. The block has one clock and one synchronous active-low reset, and it
is usable without the polar decoder.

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

AXI4-Lite ``prot`` inputs are ignored. The job port carries no TLAST. The
parameter ``HARQ_WORDS`` sets the HARQ buffer capacity in words of 32 soft
values and is 8,192 by default. The build define ``SOP_LDPC_LANES`` sets the
number of check-node lanes, 384 by default, and the largest accepted Z.

Code blocks
-----------

Descriptor
~~~~~~~~~~

A descriptor takes two beats of the job port, beat 0 first.

====== ========= ========== ===============================================
Beat   Bits      Field      Meaning
====== ========= ========== ===============================================
0      [15:0]    TAG        returned with the result
0      [16]      BG         0 for base graph 1, 1 for base graph 2
0      [17]      MODE       0 new data, 1 combine with the stored region
0      [19:18]   RV         redundancy version
0      [21:20]   CRC        0 none, 1 CRC16, 2 CRC24A, 3 CRC24B
0      [25:22]   QM         bits per symbol, 2, 4, 6 or 8
0      [34:26]   Z          lifting size
0      [48:35]   KP         CB bits K' including the CB's CRC, excluding
                            fillers
0      [63:49]   NCB        circular-buffer length
1      [16:0]    E          number of received soft bits
1      [22:17]   LAYERS     base-graph rows to decode
1      [28:23]   ITER_MAX   iteration limit
1      [31:29]   ---        ignored
1      [47:32]   REGION     HARQ word address of the region's first word
1      [63:48]   ---        ignored
====== ========= ========== ===============================================

The following values are derived from a descriptor. ``kb`` is 22 for base
graph 1 and 10 for base graph 2, the CB length with fillers is K = kb·Z, and
the coded length is N = 66Z or 50Z. The CRC length L is 0, 16, 24 and 24 for
CRC 0 to 3. W = ceil(Z/32) is the number of HARQ words per column. The
filler positions of the circular buffer are [FS, FE) with
FS = max(KP − 2Z, 0) and FE = K − 2Z, and F = FE − FS. The set index is the
set of 3GPP TS 38.212 Table 5.3.2-1 that contains Z.

A descriptor is rejected when any of the following holds:

- Z is not a lifting size of Table 5.3.2-1, or Z exceeds the lane count,
- KP > K or KP <= L,
- QM is not 2, 4, 6 or 8,
- E = 0, E > 131,064 or E is not a multiple of QM,
- NCB <= FE, NCB > N or NCB − F < 32,
- LAYERS < 4, or LAYERS above 46 (base graph 1) or 42 (base graph 2),
- ITER_MAX = 0,
- REGION + ceil(NCB/Z)·W > HARQ_WORDS.

A rejected descriptor gives a bad-descriptor result in its place in the
result order and never touches the HARQ buffer.

Soft-bit packets
~~~~~~~~~~~~~~~~

The n-th packet on the LLR port belongs to the n-th descriptor that has a
packet. Every descriptor has a packet except a rejected descriptor whose E
field is 0. A packet has ceil(E/8) beats. Lane i of beat b (bits
[8i+5:8i]) is received soft bit t = 8b + i, a 6-bit two's-complement LLR
that is positive for a 0 bit. Bits [8i+7:8i+6] of every lane and the lanes
with t >= E in the last beat are ignored.

The packet of a rejected descriptor is consumed up to its TLAST and dropped.
A packet whose TLAST comes on another beat than beat ceil(E/8) − 1 (counting
from 0) is consumed up to its TLAST, and its CB gives a length-error result
without being decoded. The words of its region are then undefined.

Results
~~~~~~~

Every descriptor gives exactly one result packet, and results leave in
descriptor order. The first beat is the header.

========= =========== ======================================================
Bits      Field       Meaning
========= =========== ======================================================
[2:0]     STATUS      0 pass, 1 fail, 2 bad descriptor, 3 length error
[7:3]     ---         0
[13:8]    ITERATIONS  iterations run, 0 for status 2 and 3
[15:14]   ---         0
[29:16]   LENGTH      payload bits KP − L for status 0 and 1, otherwise 0
[31:30]   ---         0
[47:32]   CYCLES      clock cycles from the start of the CB's load to the
                      cycle in which its header is first offered,
                      saturating at 65,535, and 0 for status 2 and 3
[63:48]   TAG         TAG field of the descriptor
========= =========== ======================================================

A pass or fail result has ceil(LENGTH/64) payload beats after the header.
Payload bit j is bit j mod 64 of payload beat j div 64, where bit 0 is the
first bit of the CB. Unused bits are 0. Every other result is the header
alone. TLAST marks the last beat.

The statuses mean the following:

- Pass: the stop rule held after the last iteration run, and the KP hard
  decisions have a CRC remainder of zero or the CRC field is 0.
- Fail: the iteration limit was reached without the stop rule holding, or
  the CRC remainder is not zero. The payload beats carry the hard decisions.
- Bad descriptor and length error as described above.

Flow control
~~~~~~~~~~~~

The descriptor queue holds 16 descriptors. A CB then passes four stages:
combine, in which its packet is rate-recovered into its HARQ region, then
load, decode and readout, which hold the decoder's APP memory and run back
to back. The combine of one CB overlaps the load, decode and readout of the
CB before it. A CB leaves the combine stage only when the decoder takes it.
The LLR port is ready only while the packet's descriptor is in the combine
stage. A stalled result port fills the two output buffers and then holds
the decoder, the combine stage and both input ports, and nothing is
dropped.

The combine of a CB waits only while an earlier CB whose region overlaps its
own (as word address ranges) is being loaded. A rejected CB and a CB with a
length error never load, so they never hold a later CB.

The combining rate is eight soft bits per cycle for Z >= 16 while no CB is
loading. The load of the CB ahead takes every other cycle of each HARQ bank,
so the LLR port can be held off to about half that rate during it. For smaller Z a HARQ word holds fewer values
than a row run covers, and the LLR port can be held off below that rate.

HARQ buffer and rate recovery
-----------------------------

Region layout
~~~~~~~~~~~~~

The HARQ buffer has HARQ_WORDS words of 32 six-bit two's-complement values.
A CB's region holds its circular buffer column by column: circular-buffer
position p is lane (p mod Z) mod 32 of region word
(p div Z)·W + (p mod Z) div 32, at HARQ word address REGION plus that word.
A region has ceil(NCB/Z)·W words. Lanes at or above Z mod 32 of a column's
last word are unused when Z is not a multiple of 32. A new-data CB writes them
with zeros and a combine leaves them as they are.

Bit selection
~~~~~~~~~~~~~

Soft bit t of the packet belongs to row r = t mod QM of the bit interleaver
at e-index j = r·(E/QM) + t div QM. E-index j is placed at the circular
buffer position that 3GPP TS 38.212 section 5.4.2.1 selects, as py3gpp's
``nrRateMatchLDPC`` does, with the descriptor's NCB. The start is
k0 = floor(c·NCB/N)·Z, where c is 0, 17, 33 and 56 for RV 0 to 3 of base
graph 1 and 0, 13, 25 and 43 for base graph 2. Positions count up from k0,
skip the filler positions [FS, FE) and wrap from NCB − 1 to 0. In
filler-free index space this is u = (k0' + j) mod (NCB − F), where k0' is k0
less the fillers below k0, and the position is u + F when u >= FS, otherwise
u.

Combining
~~~~~~~~~

For new data (MODE 0) every word of the region counts as zero before the
first soft bit. Every soft bit is added to the value at its position and the
sum is saturated to [−31, 31]. After the packet, every word of the region
that no soft bit reached is written with zeros, so the whole region is
defined. For MODE 1 the additions start from the stored values and untouched
words keep their values.

When one transmission reaches a position more than once (E > NCB − F), the
additions are made in this order, with saturation after each: the stored
value first, then the soft bits in blocks of 32 consecutive symbols in
arrival order, where a symbol is QM consecutive soft bits, and within a
block the 32 values of row 0 in order, then those of row 1 and so on to row
QM − 1. The last block can have fewer than 32 symbols.

Load
~~~~

The decoder's APP values are 8-bit and lie in [−127, 127]. For CB bit
x = c·Z + i of column c < kb + LAYERS, the loaded value is +127 when
KP <= x < K (a filler, also inside columns 0 and 1), 0 when x < 2Z (the
punctured columns), 0 when x − 2Z >= NCB, and otherwise the region value at
position x − 2Z, sign-extended.

Decoding
--------

The decoder is bit exact with the reference model. Its rules are:

- The base graph and the shift values of the CB's set index are those of
  py3gpp's ``bg1.csv`` and ``bg2.csv``. Layer l is base-graph row l, and
  layers 0 to LAYERS − 1 in order make one iteration. Lifted row i of layer
  l connects, for each base-graph entry (l, c) with shift value V, to CB bit
  c·Z + (i + (V mod Z)) mod Z.
- For every edge of the layer, V2C = sat(APP − C2V_old), where sat
  saturates to [−127, 127].
- For every lifted row the layer keeps min1 and min2, the smallest and
  second smallest of min(\|V2C\|, 63) over its edges, the edge that gave
  min1, and the sign product. Both minima start at 63. A value below min1
  moves min1 into min2 and takes its place, and a value equal to or above
  min1 and below min2 replaces min2, so the first of equal minima keeps
  min1. Only floor(3m/4) of the minima reaches a C2V value, so which of two
  edges with equal scaled minima keeps min1 changes no result. The sign bit of a value is 1 when it is negative, and the sign
  product is the XOR of the sign bits of the V2C values.
- C2V_new of an edge has the magnitude floor(3m/4), where m is min2 for the
  edge that gave min1 and min1 for every other edge, and it is negative
  when the sign product XOR the edge's own V2C sign bit is 1.
- APP_new = sat(V2C + C2V_new). C2V_old is 0 in the first iteration and
  afterwards the C2V_new of the same edge in the previous iteration.
- The columns of one layer are distinct, so the order of the edges within a
  layer changes no value.

The hard decision of a value is 1 when it is negative. A layer's parity
check holds when, for every lifted row, the XOR of the hard decisions of the
layer's APP values as read for that layer (before its update) is 0. After
every iteration, decoding stops when every layer's check held during that
iteration and no APP value changed its hard decision in any update of that
iteration. Otherwise it stops after ITER_MAX iterations. ITERATIONS is the
number of iterations run, and the stop rule holds when the condition was
met in the last of them.

The CRC is checked over hard decisions 0 to KP − 1 with the polynomials of
py3gpp's ``nrCRCEncode`` (16, 24A, 24B), and it holds when the remainder of
the KP bits is zero. The payload is the first KP − L bits.

Registers
---------

The registers are 32 bits wide at byte offsets in an 8-bit address space.

======= ============== ======= ============ ==================================
Offset  Name           Access  Reset        Fields
======= ============== ======= ============ ==================================
0x00    ID             RO      0x534F504C   identification
0x04    VERSION        RO      0x00000100   version
0x08    CTRL           WO      0            [0] CNT_CLEAR, writing 1 clears
                                            every counter, reads 0
0x0C    STATUS         RO      0            [4:0] DESC_COUNT, descriptors in
                                            the queue; [8] COMBINE_BUSY, a CB
                                            in the combine stage;
                                            [9] DECODE_BUSY, a CB in load,
                                            decode or readout;
                                            [10] RESULT_PENDING, a result not
                                            yet sent
0x10    IRQ_STATUS     W1C     0            [0] DONE, a pass or fail result
                                            was sent; [1] ERROR, a
                                            bad-descriptor or length-error
                                            result was sent
0x14    IRQ_ENABLE     RW      0            [1:0] enable per IRQ_STATUS bit
0x18    CNT_RESULTS    RO      0            results sent
0x1C    CNT_PASS       RO      0            pass results
0x20    CNT_FAIL       RO      0            fail results
0x24    CNT_ERROR      RO      0            bad-descriptor and length-error
                                            results
0x28    CNT_ITERATIONS RO      0            sum of ITERATIONS of the results
0x2C    ERR_CAPTURE    RO/W1C  0            [15:0] TAG and [18:16] STATUS of
                                            the first error result while
                                            VALID is 0; [31] VALID, W1C
0x30    HARQ_WORDS     RO      HARQ_WORDS   HARQ buffer capacity in words
======= ============== ======= ============ ==================================

Counters are 32-bit and wrap. A result counts in the cycle in which its header
is taken, which is also when its interrupt status bit is set. ``o_irq`` is
high while any IRQ_STATUS bit and its enable are both set. DESC_COUNT counts
the descriptors in the queue. A 17th descriptor can be taken while one waits
in setup, and an 18th while a CB waits in the combine stage for its packet,
so with no packet sent the job port takes 18 descriptors before it stalls.
RESULT_PENDING is 1 while a result whose last beat has not been taken is in
the block. Writing 1 to ERR_CAPTURE.VALID clears VALID and keeps TAG and
STATUS.

Bus rules
~~~~~~~~~

- AWREADY and WREADY are independent. A write takes effect in the cycle
  after the later of its address and data transfers or, while an earlier
  write response is still waiting then, in the cycle in which that response
  is taken. Its response follows.
- Address bits [1:0] are ignored.
- RVALID is asserted in the cycle after the read address is taken.
- Byte lanes whose WSTRB bit is 0 are not written.
- An access to an unmapped offset returns SLVERR. A read of it returns 0 and a
  write to it has no effect.
- A write to a read-only register has no effect and returns OKAY.

Simultaneous requests
~~~~~~~~~~~~~~~~~~~~~

In the table below a write meets a hardware event when it takes effect in the
cycle of that event.

=============================================== ===============================
Requests in one cycle                           Outcome
=============================================== ===============================
read and write of one register                  the read returns the value
                                                before the write
W1C write and a hardware set of one IRQ_STATUS  the bit stays set
bit
CNT_CLEAR and a counter increment               the counter becomes 1, or the
                                                ITERATIONS of the result for
                                                CNT_ITERATIONS
clear of ERR_CAPTURE.VALID and a new error      the new error is captured and
                                                VALID stays set
combine of a CB and load of another CB whose    the combine waits until the
regions overlap                                 load has finished
=============================================== ===============================

Reset
-----

A reset drops every CB in the block without a result, clears every queue,
stage, counter and register, and ends a result packet in mid-transfer
without completing it. The HARQ buffer is not cleared, and the regions of
the CBs that were in the combine stage are undefined afterwards. While
``i_rst_n`` is low every TREADY, AWREADY, WREADY and ARREADY output and every
TVALID, BVALID and RVALID output is low, so no port accepts or offers a
transfer. In the first cycle after reset the AXI4-Lite port and the job port
accept a transfer. The LLR port accepts the first beat of a packet within 256
cycles after the second beat of its descriptor is accepted when the block is
otherwise idle.

The streams carry no start marker, so the partners of the LLR and job ports
must start again at a packet boundary after a reset, and the result sink must
discard a partial result packet.

Cycle bound
-----------

A decoded CB's result header is offered at most ``B`` cycles after its load
starts when the result port is ready from that cycle on:

.. code-block:: none

   B = C·W + ITER_MAX · sum(2·d_l + 8) + I·(W + 8) + ceil(KP/64) + 128

Here C = kb + LAYERS is the number of loaded columns, d_l is the number of
edges of base-graph row l and the sum runs over the decoded layers, and
I = ceil(KP/Z) is the number of columns read out. The CYCLES field of the
result never exceeds it then. Before its load starts a CB waits for at most
the readout of the CB ahead of it and for its own combine, which ends at most
19·ceil(R/32) + 18·ceil(32/Z) + 170 cycles after its last LLR beat, or after
the end of the load of the CB ahead when that load ends later. Here
R = ceil(NCB/Z)·W is the number of region words. Backpressure on the
job and LLR streams does not change the bound, and it holds after a reset.
