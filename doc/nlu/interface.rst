Grasswren nonlinear unit interface specification
================================================

The nonlinear unit (gw_nlu_top) applies sigmoid, tanh or softmax to an INT8
tensor in memory and writes the result back as an 8-bit or 16-bit tensor. It
is a companion block of the convolution engine with its own APB4 port, its own
128-bit AXI4 manager port and its own interrupts, and it shares no state with
gw_top. Software stages a descriptor in the register block and pushes it into
an eight-entry queue. Descriptors complete in push order, each with a
completion record.

This document specifies everything that is visible at the ports and in the
registers. It is the reference for the transaction-level model and the tests.

Ports
-----

The ports are those of gw_top, with the same names, widths and functions: the
clock ``clk``, the synchronous active-low reset ``rst_n``, an APB4 completer
(``paddr`` of 12 bits, ``psel``, ``penable``, ``pwrite``, ``pwdata``,
``pstrb``, ``pprot``, ``prdata``, ``pready``, ``pslverr``), an AXI4 manager
with 128-bit data (``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``,
``m_axi_r*``), and the level interrupts ``irq_done`` and ``irq_error``. Every
port is synchronous to ``clk``, whose reference frequency is 480 MHz.

Reset
-----

While ``rst_n`` is low the block accepts no transfer on any port: ``pready``,
``m_axi_rready`` and ``m_axi_bready`` are low, and ``m_axi_awvalid``,
``m_axi_wvalid`` and ``m_axi_arvalid`` are low, from the first cycle in which
``rst_n`` is low. The block has one clock and one reset, so no part of it can
be reset alone. A reset drops every transaction in flight. Before the block is
reset alone, software must write ``CTRL.ABORT`` and wait for ``STATUS.BUSY``
to clear.

After reset the queue is empty, no record is held, ``ID`` reads its fixed
value, ``CYCLE`` counts from zero, every other register reads as zero, and the
block is idle. An APB access in the first cycle after ``rst_n`` rises is
served normally.

Tensors
-------

Both tensors have C channels of H rows of W elements. Input element (c, y, x)
is the signed byte at ``IN_BASE + c·ICP + y·IRP + x``. Output element
(c, y, x) is at ``OUT_BASE + c·OCP + y·ORP + b·x`` with b = 1 for 8-bit
output and b = 2 for 16-bit output, where a 16-bit element is little-endian.
Bases and pitches can take any byte alignment. A planar tensor has
``IRP = W`` and ``ICP = H·IRP``, and a row-interleaved tensor has
``ICP = W`` and ``IRP = C·ICP``, but any pitches are accepted. Output
pitches under which two output elements share a byte leave those bytes
unspecified.

The real value of input code x is

    t = s·(x − zx),    s = M·2^−K

with ``ZX`` a signed byte, M a 16-bit unsigned integer from 1 to 65,535 and K
from 0 to 31. Each output code is

    y = sat(round(f·2^Q) + ZY)

where f is the function's value, Q from 0 to 15 is the number of fraction
bits of the output, ``ZY`` is a signed output zero point, round is round half
away from zero and sat clamps to −128..127 (8-bit output) or −32,768..32,767
(16-bit output). An output that sat changes is saturated and counted in the
record.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Function
     - f at element (c, y, x)
   * - SIGMOID
     - 1 / (1 + e^−t)
   * - TANH
     - tanh t
   * - SOFTMAX_C
     - e^t / Σ e^t' over the C elements (c', y, x) of the same pixel
   * - SOFTMAX_S
     - e^t / Σ e^t' over the H·W elements (c, y', x') of the same channel

A softmax vector is the set of elements of one sum. The specification of the
output is the fixed-point computation given under "Evaluation", which every
implementation must match bit for bit. The real values above bound its error
(see "Error bound").

Evaluation
----------

All quantities are integers. ``>>`` is a right shift that discards bits, and
bitlen(n) is the number of bits of n without leading zeros.

Exponential
~~~~~~~~~~~

exp(U) takes an argument U ≥ 0 in units of 2^−31 and returns E in units of
2^−36, an approximation of 2^36·e^−u with u = U·2^−31. If U ≥ 2^36
(u ≥ 32), E is 0. Otherwise U is cut into five fields: i = U[35:31],
c1 = U[30:23], c2 = U[22:15], c3 = U[14:7] and c4 = U[6:0]. Five constant
tables hold factors in units of 2^−40, each rounded to the nearest integer:

.. list-table::
   :header-rows: 1

   * - Table
     - Index
     - Entry
   * - T0
     - i, 0 to 31
     - round(2^40·e^−i)
   * - T1
     - c1, 0 to 255
     - round(2^40·e^−(c1·2^−8))
   * - T2
     - c2, 0 to 255
     - round(2^40·e^−(c2·2^−16))
   * - T3
     - c3, 0 to 255
     - round(2^40·e^−(c3·2^−24))
   * - T4
     - c4, 0 to 127
     - round(2^40·e^−(c4·2^−31))

The product is formed in this order, each step rounding once:

    p1 = (T0[i]·T1[c1] + 2^39) >> 40
    p2 = (p1·T2[c2] + 2^39) >> 40
    p3 = (p2·T3[c3] + 2^39) >> 40
    p4 = (p3·T4[c4] + 2^39) >> 40
    E = (p4 + 8) >> 4

Every factor and product is at most 2^40, and E is at most 2^36. For U = 0
every factor is exactly 2^40 and E is exactly 2^36.

Ratio
~~~~~

ratio(N, S, neg) turns a numerator N and a denominator S, with
0 ≤ N ≤ S and 2^36 ≤ S < 2^55, into an output code. The denominator is
normalized to a 24-bit mantissa and inverted:

    e = max(bitlen(S), 37) − 24                     (13 to 31)
    Mn = S >> e                                      (2^23 to 2^24 − 1)
    R = floor(2^48 / Mn)                             (2^24 + 1 to 2^25)

and the numerator is scaled and multiplied:

    A = N >> (e − 2)                                 (below 2^26)
    P = A·R                                          (below 2^51)
    r = (P + 2^(49−Q)) >> (50 − Q)
    v = −r if neg, else r
    y = sat(v + ZY)

r is round(2^Q·A·R·2^−50), rounded half away from zero.

Functions
~~~~~~~~~

SIGMOID and TANH use the difference D = x − ZX (−255 to 255) and the
product P = M·\|D\| (below 2^24):

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Function
     - Argument
     - Output
   * - SIGMOID
     - U = P·2^(31−K)
     - E = exp(U), y = ratio(2^36, 2^36 + E, 0) if D ≥ 0, else
       ratio(E, 2^36 + E, 0)
   * - TANH
     - U = P·2^(32−K)
     - E = exp(U), y = ratio(2^36 − E, 2^36 + E, D < 0)

Each softmax vector first finds its maximum code x_max. Element x then has
d = x_max − x (0 to 255), U = M·d·2^(31−K) and E_x = exp(U), and the vector's
sum is S = Σ E_x, exact. Each output is y = ratio(E_x, S, 0). S is at least
2^36 because the maximum element has E = 2^36, and below 2^55 because a
vector has at most 262,144 elements. The softmax output does not depend on
``ZX``.

Error bound
-----------

Every unsaturated output y satisfies

    \|y − (f·2^Q + ZY)\| ≤ 1/2 + ε

where f is the exact function of the exact t, and

.. list-table::
   :header-rows: 1

   * - Function
     - ε
     - Largest ε (Q = 15)
   * - SIGMOID
     - 2^Q·(δ·2^−36 + ρ)
     - 0.00391
   * - TANH
     - 2^Q·(2δ·2^−36 + ρ)
     - 0.00391
   * - SOFTMAX_C, SOFTMAX_S, vector of n elements
     - 2^Q·(n·δ·2^−36 + ρ)
     - 0.1016 at n = 262,144

with δ = 25/32 and ρ = 2^−23·(1 + 2^−22). ε does not depend on the output
width, ``ZY``, M, K or the input codes, and it stays below 1/2 for every
descriptor, so every unsaturated output is one of the two integers nearest to
the exact value. The bound is derived from the stages below. Each stage is
either a single rounding or is checked by enumerating its whole domain against
values computed to 60 significant digits, and ``make nlu-bound`` runs every
enumeration.

Tables
~~~~~~

Enumeration of the 928 entries of T0 to T4 shows that each entry differs from
2^40 times its exact factor by at most 1/2 (no entry is a tie, and entry 0 of
each table is exactly 2^40). Every factor is at most 1 in units of 2^40.

Exponential
~~~~~~~~~~~

Write a_j for the exact factors and b_j for the table values, both in units
of 2^−40, so \|b_j − a_j\| ≤ 1/2 and b_j ≤ 2^40. Each product step rounds half
up once, adding at most 1/2. With P_j the exact partial product of the first
j + 1 factors (at most 2^40) and p_0 = b_0,

    \|p_j − P_j\| ≤ \|p_(j−1) − P_(j−1)\|·b_j/2^40 + P_(j−1)·\|b_j − a_j\|/2^40 + 1/2
               ≤ \|p_(j−1) − P_(j−1)\| + 1

so \|p4 − 2^40·e^−u\| ≤ 1/2 + 4 = 9/2. The final step rounds to units of 2^−36
and adds at most 1/2 of those, so

    \|E − 2^36·e^−u\| ≤ 1/2 + 9/32 = 25/32 = δ.

For u ≥ 32 the error is 2^36·e^−32, below 0.001.

Ratio
~~~~~

The ratio stage turns exact integers N and S into v = A·R·2^−50, which
approximates f' = N/S. Three truncations act: Mn·2^e ≤ S < (Mn + 1)·2^e,
R ≤ 2^48/Mn < R + 1 and A·2^(e−2) ≤ N < (A + 1)·2^(e−2), with
Mn ≥ 2^23. From above, v ≤ N/(Mn·2^e) < N/(S − 2^e), and 2^e/S ≤ 2^−23, so
v − f' < f'·2^−23/(1 − 2^−23) ≤ 2^−23·(1 + 2^−22). From below,
v > (N − 2^(e−2))·(1 − 2^−24)/S, so f' − v < 2^−24 + 2^−25. Hence
\|v − f'\| ≤ ρ. The output rounding is r = round(2^Q·v) exactly, because r is
computed from the whole product P, so \|r − 2^Q·f\| ≤ 1/2 + 2^Q·(\|v − f'\| +
\|f' − f\|). Adding ``ZY`` is exact when the output is not saturated.

Composition
~~~~~~~~~~~

Let g = e^−u and g' = E·2^−36, so \|g' − g\| ≤ δ·2^−36.

* SIGMOID: f' is 1/(1 + g') or g'/(1 + g'), whose derivatives in g have
  magnitude at most 1 on 0 ≤ g ≤ 1, so \|f' − f\| ≤ δ·2^−36.
* TANH: f' = (1 − g')/(1 + g') with derivative magnitude at most 2, so
  \|f' − f\| ≤ 2δ·2^−36. The sign is applied after rounding, so negative
  outputs round half away from zero as well.
* Softmax with n elements: with exact terms E_i = 2^36·e^−u_i and computed
  terms E'_i, the maximum element has no error, so the sums S and S' differ
  by at most (n − 1)·δ, and both are at least 2^36. Then
  \|E_i/S − E'_i/S'\| ≤ ((n − 1)·δ·E_i/S + δ)/S' ≤ n·δ·2^−36.

Adding 2^Q·ρ from the ratio stage gives the table above.

Registers
---------

The register block follows the convolution engine's scheme. It is 4 KiB of
32-bit registers. Reads of unlisted addresses return zero and writes to them
are ignored, without an error. Writes honour ``pstrb`` on RW registers only.
Writes to W1C and WO registers act on the whole word. Only a push can answer
with ``pslverr``. Every access completes without wait states, except a write
to ``PUSH``, which can take up to 64 wait states while the descriptor is
checked. A read returns the value that the register held in the setup cycle
of the access. A write other than a push takes effect at the end of the cycle
in which ``pready`` is high, and an accepted push enters the queue one cycle
earlier. When the hardware sets a status bit in the cycle in which software
clears it, the bit stays set.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Function
   * - 0x000
     - ``ID``
     - RO
     - 0x4757_2100.
   * - 0x004
     - ``CTRL``
     - WO
     - Bit 0 ``ABORT``: writing 1 aborts every descriptor not yet completed.
   * - 0x008
     - ``STATUS``
     - RO
     - Bit 0 ``BUSY``: an accepted descriptor has no record yet. Bit 1
       ``DRAINING``: the block is draining after an error or abort. Bit 2
       ``FULL``: no completion slot is free. Bits 7:4 ``PENDING``: accepted
       descriptors without a record. Bits 11:8 ``RECORDS``: records waiting
       to be read.
   * - 0x00C
     - ``IRQ_STATUS``
     - W1C
     - Bit 0 ``DONE``: a record was written. Bit 1 ``ERROR``: a push was
       refused as malformed, or a record with a cause other than OK or
       CANCELLED was written.
   * - 0x010
     - ``IRQ_ENABLE``
     - RW
     - Bit 0 enables ``irq_done``, bit 1 enables ``irq_error``.
   * - 0x014
     - ``ERR_STATUS``
     - W1C
     - Bit 0 ``MALFORMED``, bit 3 ``SLVERR``, bit 4 ``DECERR``, bit 5
       ``ABORT``. While any bit is set, pushes are refused.
   * - 0x018
     - ``ERR_DESC``
     - RO
     - Bits 15:0 tag and bits 19:16 cause of the logged descriptor (see
       "Errors and abort"). Cleared when ``ERR_STATUS`` becomes zero.
   * - 0x01C
     - ``ERR_ADDR``
     - RO
     - The AXI address of the failing burst for SLVERR and DECERR, otherwise
       zero. Cleared with ``ERR_DESC``.
   * - 0x020
     - ``ERR_CHECK``
     - RO
     - Code of the check that refused the last refused push. Zero until a
       push is refused.
   * - 0x024
     - ``CYCLE``
     - RO
     - Free-running cycle counter, zero at reset, wrapping.
   * - 0x040
     - ``D_IN_BASE``
     - RW
     - Input tensor base address.
   * - 0x044
     - ``D_OUT_BASE``
     - RW
     - Output tensor base address.
   * - 0x048
     - ``D_IN_ROW_PITCH``
     - RW
     - Input row pitch IRP in bytes.
   * - 0x04C
     - ``D_IN_CH_PITCH``
     - RW
     - Input channel pitch ICP in bytes.
   * - 0x050
     - ``D_OUT_ROW_PITCH``
     - RW
     - Output row pitch ORP in bytes.
   * - 0x054
     - ``D_OUT_CH_PITCH``
     - RW
     - Output channel pitch OCP in bytes.
   * - 0x058
     - ``D_SHAPE``
     - RW
     - Bits 9:0 width W, bits 25:16 height H.
   * - 0x05C
     - ``D_CHANNELS``
     - RW
     - Bits 10:0 channels C.
   * - 0x060
     - ``D_FUNC``
     - RW
     - Bits 2:0 function (0 SIGMOID, 1 TANH, 2 SOFTMAX_C, 3 SOFTMAX_S).
       Bit 4 ``OUT16``, 16-bit output. Bits 12:8 Q. Bits 23:16 ``ZX``,
       signed.
   * - 0x064
     - ``D_SCALE``
     - RW
     - Bits 15:0 M. Bits 21:16 K.
   * - 0x068
     - ``D_OUT_ZERO``
     - RW
     - Bits 15:0 ``ZY``, signed.
   * - 0x06C
     - ``D_TAG``
     - RW
     - Bits 15:0 tag, returned in the completion record.
   * - 0x070
     - ``PUSH``
     - WO
     - Any write checks the staged descriptor and pushes it into the queue.
   * - 0x080
     - ``REC_INFO``
     - RO
     - Head record. Bits 15:0 tag, bits 19:16 cause, bit 31 valid.
   * - 0x084
     - ``REC_SATURATED``
     - RO
     - Saturated outputs of the head record.
   * - 0x088
     - ``REC_CYCLES``
     - RO
     - Cycles from the descriptor leaving the queue to its record.
   * - 0x08C
     - ``REC_POP``
     - WO
     - Any write removes the head record. Ignored when no record is held.

The staging registers hold their values after a push. Staging bits not named
above are reserved and must be zero. Bits that no field names read as zero,
and so do the WO registers. The staging registers store all 32 bits, reserved
bits included. Record registers read as zero when no record is held. The
causes are those of the convolution engine: 0 OK, 3 SLVERR, 4 DECERR,
5 ABORTED, 6 CANCELLED.

Descriptor push
---------------

A write to ``PUSH`` is refused, with ``pslverr`` high, in these cases,
checked in this order. ``ERR_CHECK`` takes the code of the refusing check.
Only the checks marked malformed set ``ERR_STATUS.MALFORMED`` and
``IRQ_STATUS.ERROR``. Checks 1 and 2 look at the state in the last wait state
of the push.

.. list-table::
   :header-rows: 1

   * - Code
     - Check
     - Malformed
   * - 1
     - ``ERR_STATUS`` is not zero, or the block is draining.
     - no
   * - 2
     - All eight completion slots are taken (accepted descriptors plus unread
       records).
     - no
   * - 3
     - A reserved bit of ``D_SHAPE``, ``D_CHANNELS``, ``D_FUNC``,
       ``D_SCALE``, ``D_OUT_ZERO`` or ``D_TAG`` is set.
     - yes
   * - 4
     - The function code is 4 to 7.
     - yes
   * - 5
     - W or H is 0 or above 512, or C is 0 or above 1,024.
     - yes
   * - 6
     - M is 0, K is above 31 or Q is above 15.
     - yes
   * - 7
     - The output is 8-bit and ``ZY`` is outside −128..127.
     - yes
   * - 8
     - The input or output range runs past address 0xFFFF_FFFF.
     - yes
   * - 9
     - The input and output ranges overlap, and the descriptor is not
       exactly in place.
     - yes

The ranges are closed byte intervals. A descriptor is exactly in place when
``IN_BASE = OUT_BASE``, ``IRP = ORP``, ``ICP = OCP`` and the output is 8-bit.

.. list-table::
   :header-rows: 1

   * - Range
     - First byte
     - Last byte
   * - input
     - ``IN_BASE``
     - ``IN_BASE + (C−1)·ICP + (H−1)·IRP + W − 1``
   * - output
     - ``OUT_BASE``
     - ``OUT_BASE + (C−1)·OCP + (H−1)·ORP + b·W − 1``

An accepted descriptor takes a completion slot at once, so its record cannot
be lost.

Execution and ordering
----------------------

Descriptors start in push order and complete in push order. A descriptor
completes when every read it issued has returned and every write it issued is
acknowledged. Within a descriptor the order of reads and writes is free, with
one rule: an output element is written only after every input element that
it depends on has been read for the last time. An exactly in-place descriptor
therefore reads correct inputs. A softmax descriptor reads its input three
times (maximum, sum and output) and writes its output once. Every output byte
of a descriptor that completes OK is written exactly once.

Descriptors that touch the same memory meet in these ways:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - A later descriptor's input range overlaps an earlier one's output
       range.
     - The later descriptor reads nothing before every write of the earlier
       one is acknowledged, so it reads the earlier output.
   * - A later descriptor's output range overlaps an earlier one's input or
       output range.
     - The later descriptor writes nothing before the earlier one has
       returned every read and had every write acknowledged.
   * - Ranges that do not overlap.
     - The descriptors can run at the same time.

Errors and abort
----------------

A malformed push is refused as described above, and nothing is queued.

An SLVERR or DECERR response on any beat of a burst fails the descriptor
that issued the burst, with that cause. Descriptors pushed before it run to
completion and get their own records. From the failing descriptor on, no new
burst is issued, and the block drains until every outstanding burst has
returned its data or response and every descriptor before the failing one
has its record. The failing descriptor then gets a record with its cause, and
every later accepted descriptor, including those still in the queue, gets a
CANCELLED record. ``STATUS.DRAINING`` is set from the error until the last
record of the drain is written, and pushes are refused while it is set.
Where several descriptors get errors, the earliest in push order is the
failing one, and a later descriptor that saw an error of its own is
CANCELLED. This holds as well when their responses arrive in the same cycle.
A descriptor that gets both SLVERR and DECERR responses, in the same cycle
or not, takes the cause of the one reported first, which depends on timing.
Its record can therefore be either SLVERR or DECERR, and software must accept
both.

Writing ``CTRL.ABORT`` while any descriptor is pending issues no new burst,
drains in the same way, and then ends every descriptor not yet completed:
those that had left the queue with an ABORTED record and those still in it
with a CANCELLED record. From eight cycles after the error response, or after
the ``CTRL.ABORT`` write, no new burst is issued and no new beat starts.
``ERR_STATUS.ABORT`` is set when the write takes effect. An abort while
nothing is pending, which includes a write in the cycle in which the last
pending descriptor gets its record, does nothing. The record
written in the cycle after the write takes effect can still be OK, so a
descriptor that completes as the abort is written gets either OK or ABORTED,
and software must accept both. No later record of the drain is OK. When the
OK record belongs to the last pending descriptor, the abort sets
``ERR_STATUS.ABORT`` and writes no record.

An abort that meets an error drain ends it as an abort drain, in which the
failing descriptor keeps its error cause, the descriptors before it that had
not completed are ABORTED and every descriptor after it is CANCELLED,
including those that had left the queue. An SLVERR or DECERR that arrives
during an abort drain gives its descriptor either that cause or ABORTED, and
software must treat both as a failure of that descriptor. With that cause,
the descriptor is the failing one and the drain ends as an abort that meets
an error drain, so the descriptors after it are CANCELLED. With ABORTED, the
drain ends as if the response had not arrived.

Every record with the cause SLVERR, DECERR or ABORTED sets the matching bit
of ``ERR_STATUS`` and ``IRQ_STATUS.ERROR``, so an abort that meets an error
drain leaves two bits set. A CANCELLED record sets neither, even when its
descriptor got an error response. ``ERR_DESC`` and ``ERR_ADDR`` log the
failing descriptor of an error drain, with the address of one of its bursts
whose response matches its cause, even when descriptors ahead of it got
ABORTED records. In a drain without a bus error they log the first ABORTED
record, and when the drain writes no ABORTED record they stay zero. They are
written with the logged descriptor's record. They are final once
``STATUS.DRAINING`` has fallen.

Outputs already written by a descriptor that does not complete OK are
unspecified, and so is its saturation count. A CANCELLED record has a
saturation count of zero. Pushes are refused while ``ERR_STATUS`` is not zero,
so software clears it before pushing again.

Completion records and interrupts
---------------------------------

Records are written in push order. ``IRQ_STATUS.DONE`` is set for every
record. ``REC_CYCLES`` counts the cycles from the cycle in which the
descriptor left the queue to the cycle in which its record was written.

AXI behaviour
-------------

* Every burst is INCR with size 16 bytes, ID 0, ``AxLOCK`` 0, ``AxCACHE``
  0b0011, ``AxPROT`` 0 and ``AxQOS`` 0. Addresses are 16-byte aligned.
* Read bursts are at most 32 beats and at most 16 are outstanding. Write
  bursts are at most 64 beats and at most 8 are outstanding.
* No burst crosses a 4 KiB boundary.
* A read may cover bytes outside the input tensor within the 16-byte words
  that hold input bytes. Writes strobe only output bytes.
* W bursts are sent in AW order and do not wait for AWREADY. No W beat is
  sent before the AWVALID of its burst, so W runs at most one burst ahead of
  the AW handshakes. A write burst is issued only when all its data is in the
  block.
* ``rready`` and ``bready`` can be low at times.

Performance
-----------

The block processes one 16-byte input beat per cycle. Under the convolution
engine's test conditions (read and write-response latency drawn from 50 to
300 cycles per burst, and every AXI handshake stalled with probability 0.1),
on a 56×56 tensor of 64 channels in either layout, a descriptor takes at most
1.25 cycles per beat of its busier data channel. That channel is the read
channel for SIGMOID and TANH at 8-bit output and for both softmax functions,
and the write channel for SIGMOID and TANH at 16-bit output.

A descriptor first fills a 256-entry table for its function and scale, which
takes about 300 cycles. The table of the next descriptor fills while the
current one runs, so between two back-to-back independent descriptors the
busier channel idles for at most 64 cycles beyond the first table fill. A
descriptor that reads an earlier one's output waits for that output's write
responses, so between such a pair the read channel idles for at least one
write-response latency and one read latency.
