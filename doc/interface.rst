Grasswren-CNN interface specification
=====================================

Grasswren-CNN computes one INT8 convolution layer per descriptor. Software
stages a descriptor in the register block over APB and pushes it into an
eight-entry queue. The engine reads the layer's input tensor, weights and
per-channel parameters from memory through its AXI4 manager port, computes the
layer, writes the INT8 output tensor back, and posts a completion record.
Layers complete in push order.

This document specifies everything that is visible at the ports and in the
registers. It is the reference for the transaction-level model and the tests.

Ports
-----

All ports are synchronous to ``clk``. The reference implementation clock is
480 MHz, which also clocks the APB and AXI ports.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock for the whole block.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``paddr``
     - in
     - 12
     - APB4 byte address. Bits 1:0 are ignored.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control.
   * - ``pwdata``, ``pstrb``
     - in
     - 32, 4
     - APB4 write data and byte strobes.
   * - ``pprot``
     - in
     - 3
     - Ignored.
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 read data, ready and error.
   * - ``m_axi_aw*``
     - out/in
     - \
     - AXI4 write address channel: ``awid`` (4), ``awaddr`` (32), ``awlen``
       (8), ``awsize`` (3), ``awburst`` (2), ``awlock``, ``awcache`` (4),
       ``awprot`` (3), ``awqos`` (4), ``awvalid``, ``awready``.
   * - ``m_axi_w*``
     - out/in
     - \
     - AXI4 write data: ``wdata`` (128), ``wstrb`` (16), ``wlast``,
       ``wvalid``, ``wready``.
   * - ``m_axi_b*``
     - in/out
     - \
     - AXI4 write response: ``bid`` (4), ``bresp`` (2), ``bvalid``,
       ``bready``.
   * - ``m_axi_ar*``
     - out/in
     - \
     - AXI4 read address channel, with the same fields as the write address
       channel.
   * - ``m_axi_r*``
     - in/out
     - \
     - AXI4 read data: ``rid`` (4), ``rdata`` (128), ``rresp`` (2),
       ``rlast``, ``rvalid``, ``rready``.
   * - ``irq_done``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS.DONE`` and ``IRQ_ENABLE``
       bit 0 are both set.
   * - ``irq_error``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS.ERROR`` and ``IRQ_ENABLE``
       bit 1 are both set.

Reset
-----

``rst_n`` is sampled on the rising edge of ``clk``. While it is low the block
accepts no transfer on any port: ``pready``, ``m_axi_rready`` and
``m_axi_bready`` are low, and ``m_axi_awvalid``, ``m_axi_wvalid`` and
``m_axi_arvalid`` are low, from the first cycle in which ``rst_n`` is low. The
block has one clock and one reset, so no part of it can be reset alone.

A reset drops every transaction in flight, so the AXI interconnect and the APB
bridge are normally reset together with the block. Before the block is reset
alone, software must write ``CTRL.ABORT`` and wait for ``STATUS.BUSY`` to
clear, so that no AXI transaction is outstanding.

After reset the queue is empty, no record is held, ``ID`` reads its fixed
value, ``CYCLE`` counts from zero, every other register reads as zero, and the
block is idle. An APB access in the first cycle after ``rst_n`` rises is
served normally.

Data formats
------------

Tensors
~~~~~~~

Activations are signed INT8. Element (c, y, x) of a tensor lies at byte address

    base + c * CP + y * RP + x

where CP and RP are the descriptor's channel and row pitch for that tensor. Any
base and any pitch is legal, so rows can start at any byte. Planar (CHW) and
row-interleaved layouts are both expressed this way. Address arithmetic is
32-bit unsigned and a tensor may not wrap past the top of the address space
(see the push checks).

A tensor is dense when RP equals its row length and CP equals RP times its row
count. Dense and non-dense tensors are handled alike, only faster when dense.

Software must give an output layout in which distinct elements have distinct
addresses. The block does not check this.

Output shape
~~~~~~~~~~~~

With kernel size K (3 for 3×3 and depthwise 3×3, 1 for 1×1), stride s (1 or
2) and padding pt, pb, pl, pr (0 or 1 each), the convolution output has

    Hc = floor((H + pt + pb - K) / s) + 1
    Wc = floor((W + pl + pr - K) / s) + 1

rows and columns. Output element (oy, ox) reads input rows s*oy - pt + ky and
columns s*ox - pl + kx for ky, kx in 0..K-1. A position outside the input map
is padding and contributes x = zx, which is x - zx = 0.

With pooling enabled the written tensor has Ho = floor(Hc / 2) rows and
Wo = floor(Wc / 2) columns, and element (py, px) is the maximum of the four
clamped outputs (2py + i, 2px + j), i, j in 0..1. An odd last row or column
of the convolution output is dropped. Without pooling Ho = Hc and Wo = Wc.

Output channels
~~~~~~~~~~~~~~~

For 3×3 and 1×1 layers, the number of output channels Co is a multiple of 16
and each group of 16 is one output-channel group. For depthwise layers, Co
equals the number of input channels C and output channel c is computed from
input channel c alone. The last depthwise group can be partial, and only its
valid channels are written.

Weight code
~~~~~~~~~~~

A weight is a 16-bit little-endian code of two terms. Term 1 is bits 7:0 and
term 2 is bits 15:8. Each term has this layout:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Legal values
   * - 7
     - sign (1 is negative)
     - 0, 1
   * - 6
     - reserved
     - 0
   * - 5:3
     - magnitude m
     - 0, 1, 3, 5, 7
   * - 2:0
     - exponent e
     - 0 to 4

The weight is w = s1·m1·2^e1 + s2·m2·2^e2 with s = -1 when the sign bit is set,
so w lies in -224 to 224. A term with m = 0 is zero whatever its sign. Any
other magnitude or exponent value, or a set reserved bit, makes the code
illegal.

Weight blob
~~~~~~~~~~~

The weights of a layer are one contiguous blob at ``WGT_BASE``, read linearly.
It is a sequence of blocks ordered by output-channel group g and then by
input-channel chunk k. ``WGT_BASE`` and ``PARAM_BASE`` can be any byte
address.

.. list-table::
   :header-rows: 1

   * - Kernel
     - Chunk
     - Chunks per group
     - Block bytes
     - Code index in block
   * - 3×3
     - 4 input channels
     - ceil(C / 4)
     - 1152
     - ((lane * 4 + slot) * 9 + tap)
   * - 1×1
     - 36 input channels
     - ceil(C / 36)
     - 1152
     - ((lane * 4 + slot) * 9 + tap)
   * - depthwise 3×3
     - one group of 16 channels
     - 1
     - 288
     - (lane * 9 + tap)

Block (g, k) starts at ``WGT_BASE + (g * chunks + k) * block_bytes`` and code
index i lies at byte offset 2i in the block. The blob is groups · chunks ·
block_bytes long, with Co / 16 groups, or ceil(C / 16) for depthwise. Lane l is
output channel 16g + l. In a 3×3 block, slot s is input channel 4k + s and tap
t is kernel position (ky, kx) = (t / 3, t mod 3). In a 1×1 block, slot s and
tap t form input channel 36k + 9s + t. In a depthwise block, lane l is channel
16g + l and tap t is (ky, kx) as for 3×3. Positions for input channels at or
beyond C, and depthwise lanes at or beyond C, must hold zero codes, which are
legal. Every code in every block is checked.

Parameter record
~~~~~~~~~~~~~~~~

Each output channel has a 16-byte record. The table at ``PARAM_BASE`` holds one
record per channel of every group, 16 records per group, with the record of
output channel c at ``PARAM_BASE + 16c``. A partial depthwise group still has
16 records, and the records of its channels at or beyond C are read but not
used or checked.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Bits
     - Field
   * - 0 to 2
     - 23:0
     - bias, signed 24-bit
   * - 3
     - 4:0
     - right shift r, 0 to 31
   * - 3
     - 7:5
     - reserved, 0
   * - 4 + t, t = 0..3
     - 7
     - scale term t enable
   * - 4 + t
     - 6
     - scale term t sign (1 is negative)
   * - 4 + t
     - 5
     - reserved, 0
   * - 4 + t
     - 4:0
     - scale term t exponent, 0 to 23
   * - 8
     - 7:0
     - output zero point zy, signed
   * - 9
     - 7:0
     - clamp lower bound lo, signed
   * - 10
     - 7:0
     - clamp upper bound hi, signed
   * - 11 to 15
     - \
     - reserved, 0

A record is malformed when a reserved bit is set, an enabled or disabled term
has an exponent above 23, or lo > hi. Every used record is checked.

Arithmetic
~~~~~~~~~~

For output channel c at output position (oy, ox), with x the input activation
and w the weight of each term,

    acc = bias + sum over all terms of (x - zx) * w

is exact. The largest magnitude is 255 · 224 per term over 9 · 1024 terms
plus the bias, below 2^30, so acc fits 32 bits. For 3×3 layers the sum runs
over all C input channels and the nine taps, for 1×1 over all C input
channels, and for depthwise over the nine taps of channel c.

The scale is S = sum over enabled terms of (-1)^sign · 2^exponent, and
p = acc · S is exact in 56 bits. With r the right shift,

    v = round_half_away(p / 2^r) + zy
    y = min(max(v, lo), hi)

where round_half_away(p / 2^r) is p for r = 0 and otherwise ``sign(p) ·
floor((abs(p) + 2^(r-1)) / 2^r)``. An output is saturated when v lies outside
[-128, 127]. Clamping to lo and hi alone does not make an output saturated.

The layer's saturation count is the number of saturated outputs among the
outputs that reach the written tensor: every (c, oy, ox) with c < Co, and with
pooling only oy < 2·Ho and ox < 2·Wo.

Registers
---------

The register block is 4 KiB of 32-bit registers. Reads of unlisted addresses
return zero and writes to them are ignored, without an error. Writes honour
``pstrb`` on RW registers only. Writes to W1C and WO registers act on the whole
word. Only a push can answer with ``pslverr``. Every access completes without
wait states, so ``pready`` is high in the first access-phase cycle, except a
write to ``PUSH``, which can take up to 64 wait states while the descriptor is
checked. A read returns the value that the register held in the setup cycle
of the access (``psel`` high, ``penable`` low). A write other than a push
takes effect at the end of the cycle in which ``pready`` is high, and an
accepted push enters the queue one cycle earlier. When the hardware sets a
status bit in the cycle in which software clears it, the bit stays set.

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
     - 0x4757_0100.
   * - 0x004
     - ``CTRL``
     - WO
     - Bit 0 ``ABORT``: writing 1 aborts every layer not yet completed.
       Reads as zero.
   * - 0x008
     - ``STATUS``
     - RO
     - Bit 0 ``BUSY``: an accepted layer has no record yet. Bit 1
       ``DRAINING``: the engine is draining after an error or abort. Bit 2
       ``FULL``: no completion slot is free. Bits 7:4 ``PENDING``: accepted
       layers without a record yet. Bits 11:8 ``RECORDS``: records waiting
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
     - Bit 0 ``MALFORMED``, bit 1 ``WEIGHT_CODE``, bit 2 ``PARAM``, bit 3
       ``SLVERR``, bit 4 ``DECERR``, bit 5 ``ABORT``. While any bit is set,
       pushes are refused.
   * - 0x018
     - ``ERR_LAYER``
     - RO
     - Bits 15:0 tag and bits 19:16 cause of the failing layer, written when
       draining ends. Cleared when ``ERR_STATUS`` becomes zero.
   * - 0x01C
     - ``ERR_ADDR``
     - RO
     - The AXI address of the failing burst for SLVERR and DECERR, otherwise
       zero. Cleared with ``ERR_LAYER``.
   * - 0x020
     - ``ERR_CHECK``
     - RO
     - Code of the check that refused the last refused push (see the push
       checks). Zero until a push is refused.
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
     - ``D_WGT_BASE``
     - RW
     - Weight blob base address.
   * - 0x04C
     - ``D_PARAM_BASE``
     - RW
     - Parameter table base address.
   * - 0x050
     - ``D_IN_ROW_PITCH``
     - RW
     - Input row pitch in bytes.
   * - 0x054
     - ``D_IN_CH_PITCH``
     - RW
     - Input channel pitch in bytes.
   * - 0x058
     - ``D_OUT_ROW_PITCH``
     - RW
     - Output row pitch in bytes.
   * - 0x05C
     - ``D_OUT_CH_PITCH``
     - RW
     - Output channel pitch in bytes.
   * - 0x060
     - ``D_SHAPE``
     - RW
     - Bits 9:0 input width W, bits 25:16 input height H, 1 to 512 each.
   * - 0x064
     - ``D_CHANNELS``
     - RW
     - Bits 10:0 input channels C, 1 to 1024. Bits 26:16 output channels Co,
       1 to 1024.
   * - 0x068
     - ``D_MODE``
     - RW
     - Bits 1:0 kernel (0 is 3×3, 1 is 1×1, 2 is depthwise 3×3). Bit 4
       stride 2. Bit 5 pooling. Bits 8, 9, 10, 11 pad top, bottom, left,
       right. Bits 23:16 input zero point zx, signed.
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
     - Saturation count of the head record.
   * - 0x088
     - ``REC_ACTIVE``
     - RO
     - Active cycles: from the layer leaving the queue to its completion.
   * - 0x08C
     - ``REC_BUSY``
     - RO
     - Array-busy cycles: cycles in which a beat of this layer entered the
       array.
   * - 0x090
     - ``REC_FIRST_BEAT``
     - RO
     - ``CYCLE`` value when the layer's first beat entered the array.
   * - 0x094
     - ``REC_LAST_BEAT``
     - RO
     - ``CYCLE`` value when the layer's last beat entered the array.
   * - 0x098
     - ``REC_POP``
     - WO
     - Any write removes the head record. Ignored when no record is held.

The staging registers hold their values after a push, so software rewrites only
the fields that change. All staging bits not named above are reserved and must
be zero. Bits that no field names read as zero, and so do the WO registers.
The staging registers store all 32 bits, reserved bits included. Record
registers read as zero when no record is held.

Descriptor push
---------------

A write to ``PUSH`` is refused, with ``pslverr`` high, in these cases, checked
in this order. ``ERR_CHECK`` takes the code of the refusing check. Only the
checks marked malformed set ``ERR_STATUS.MALFORMED`` and ``IRQ_STATUS.ERROR``.
Checks 1 and 2 look at the state in the last wait state of the push, the cycle
before ``pready`` rises, so a drain that starts or a record that is written
during the wait states counts.

.. list-table::
   :header-rows: 1

   * - Code
     - Check
     - Malformed
   * - 1
     - ``ERR_STATUS`` is not zero, or the engine is draining.
     - no
   * - 2
     - All eight completion slots are taken (accepted layers plus unread
       records).
     - no
   * - 3
     - A reserved bit of ``D_SHAPE``, ``D_CHANNELS``, ``D_MODE`` or
       ``D_TAG`` is set, or the kernel field is 3.
     - yes
   * - 4
     - W or H is 0 or above 512, C or Co is 0 or above 1024.
     - yes
   * - 5
     - For 3×3 and 1×1, Co is not a multiple of 16. For depthwise, Co is not C.
     - yes
   * - 6
     - A 1×1 layer has a padding bit set.
     - yes
   * - 7
     - The written output has no rows or no columns (Hc, Wc, Ho or Wo is zero
       or negative).
     - yes
   * - 8
     - A tensor, the weight blob or the parameter table runs past address
       0xFFFF_FFFF.
     - yes
   * - 9
     - The output range overlaps the layer's own input, weight or parameter
       range.
     - yes

The ranges of checks 8 and 9 are closed byte intervals.

.. list-table::
   :header-rows: 1

   * - Range
     - First byte
     - Last byte
   * - input
     - ``IN_BASE``
     - ``IN_BASE + (C-1)·ICP + (H-1)·IRP + W - 1``
   * - output
     - ``OUT_BASE``
     - ``OUT_BASE + (Co-1)·OCP + (Ho-1)·ORP + Wo - 1``
   * - weights
     - ``WGT_BASE``
     - ``WGT_BASE`` plus the blob length, minus 1
   * - parameters
     - ``PARAM_BASE``
     - ``PARAM_BASE + 256·groups - 1``

An accepted descriptor takes a completion slot at once, so its record cannot
be lost.

Execution and ordering
----------------------

Layers start in push order and complete in push order. A layer completes when
its last beat has left the array and every write it issued is acknowledged.
Several layers can be in flight: one draining its writes, one computing and one
fetching.

Layers that touch the same memory meet in these ways, with these outcomes.
Two ranges overlap when their closed byte ranges, as defined for the push
checks, intersect.

* A layer that reads bytes which an earlier layer writes reads the earlier
  layer's output. If the read is of the layer's input tensor and the input is
  matched to the earlier layer's output (below), each input row of a channel
  that the earlier layer writes is read once the earlier layer's writes of
  that row are acknowledged, without waiting for the earlier layer to
  complete. Any other overlap of the input, weight or parameter range with an
  earlier in-flight layer's output waits until that layer completes.
* A layer that writes bytes which an earlier in-flight layer reads writes them
  only after that layer has received all its read data.
* A layer that writes bytes which an earlier in-flight layer writes writes
  them only after that layer completes, so the later layer's value remains.
* Reads of the same bytes by several layers are unordered.

A layer's input (width W, height H, channel pitch CP, row pitch RP) is
matched to the output of an earlier layer P (Co channels) when all of the
following hold:

* P's output has the same W, H, CP and RP.
* The input base is P's output base plus k·CP, where k is a multiple of 16
  and lies between -1,024 and 1,024, exclusive (k is 0 when the bases are
  equal). Input channel c is then P's output channel c + k.
* Either every input channel is one of P's channels (0 ≤ k and
  k + C ≤ Co), or the tensor of N channels from the lowest to the highest
  channel of the two is planar (RP ≥ W and CP ≥ (H - 1)·RP + W) or row
  interleaved (CP ≥ W and RP ≥ (N - 1)·CP + W).

This covers a layer that reads its producer's output exactly, one that reads
a 16-channel-aligned slice of it, and one whose input is concatenated from
the outputs of several earlier layers. Input channels that a matched layer
does not write are read from memory without waiting for it. When several
matched in-flight layers write the same input channel, the read of a row
waits for the writes of the latest of them, whose own writes of those bytes
wait for the earlier ones to complete.

Within a layer every output byte is written exactly once, and no byte outside
the output tensor is changed.

AXI behaviour
-------------

* Every burst is INCR with size 16 bytes, ID 0, ``AxLOCK`` 0, ``AxCACHE``
  0b0011, ``AxPROT`` 0 and ``AxQOS`` 0. Addresses are 16-byte aligned.
* Read bursts are at most 32 beats and at most 16 are outstanding. Write
  bursts are at most 64 beats and at most 8 are outstanding.
* No burst crosses a 4 KiB boundary.
* A tensor is read and written in runs of rows, and a run whose rows are
  contiguous (each starting at the byte after the end of the one before) is
  moved as one byte range, with bursts that run across row ends and a
  16-byte word shared by two rows transferred in one beat. When the input's
  channel pitch equals its width, a run can be one input row of several
  channels. Beyond these rules, where bursts start and end is left to the
  block, and software must not depend on it.
* A read may cover bytes outside a tensor within the 16-byte words that hold
  tensor bytes. Writes strobe only output bytes.
* W bursts are sent in AW order and do not wait for AWREADY. No W beat is
  sent before the AWVALID of its burst, so W runs at most one burst ahead of
  the AW handshakes.
* ``rready`` and ``bready`` can be low at times. The block never waits for a
  W or R channel handshake before completing an AW or AR handshake.

Errors and abort
----------------

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Detected
     - Layer charged
   * - OK
     - 0
     - \
     - \
   * - WEIGHT_CODE
     - 1
     - when the block with the illegal code arrives
     - the layer whose blob holds it
   * - PARAM
     - 2
     - when the malformed record arrives
     - the layer whose table holds it
   * - SLVERR
     - 3
     - on the R or B channel
     - the layer whose burst got it
   * - DECERR
     - 4
     - on the R or B channel
     - the layer whose burst got it
   * - ABORT
     - 5
     - ``CTRL.ABORT`` written
     - the oldest layer not yet completed
   * - CANCELLED
     - 6
     - \
     - every layer after the failing layer

The failing layer is the oldest layer with an error, even when its error
arrives after a younger layer's. Layers before it complete normally and their
output is intact. From eight cycles after the first error, or after the
``CTRL.ABORT`` write, no new burst is issued for the failing layer or any later
layer and no new beat of theirs starts. Outstanding
reads are received and discarded. Write bursts already issued complete with
their remaining beats strobed off, for the failing and later layers only.
``STATUS.DRAINING`` is set until no AXI transaction is outstanding. Then the
records are written in order: the failing layer's with its cause, and one
for every later accepted layer with cause CANCELLED. ``ERR_STATUS`` gets the
bit of the failing cause and no other bit, ``ERR_LAYER`` and ``ERR_ADDR`` are
written, and ``IRQ_STATUS.ERROR`` is set. Error responses to bursts of
cancelled layers, illegal weight codes or malformed records of cancelled
layers, and errors of the failing layer after its first set no bit.

An abort with no layer in flight only sets ``ERR_STATUS.ABORT``. Software
clears ``ERR_STATUS`` to resume pushing. The content of the failing and
cancelled layers' output tensors is undefined, but no byte outside them is
changed.

Requests that meet in the error logic have these outcomes.

* A layer that completes while a ``CTRL.ABORT`` write is taking effect can
  get either OK or ABORT. A layer whose record is written on the edge on
  which the write takes effect has completed. One whose record is written in
  either of the two cycles after that can get either OK or ABORT, and an
  earlier write gives ABORT. With OK, the abort is charged to the next layer
  not yet completed, and when no accepted layer is left it acts as an abort
  with no layer in flight.
* An abort written while the engine drains after an error or an earlier abort
  is charged to the oldest layer not yet completed when that layer is older
  than the failing layer, which it then replaces. Otherwise it has no
  effect.
* A layer that meets several errors is charged with the one detected first.
  With errors of different kinds in one layer, the cause therefore depends on
  timing, and any of them is correct.
* When several bursts of the failing layer get SLVERR or DECERR,
  ``ERR_ADDR`` holds the address of the one reported first, which depends on
  timing.

Completion records and interrupts
---------------------------------

Every accepted descriptor gets exactly one record, in push order. A record
holds the tag, the cause, the saturation count, the active and busy cycle
counts and the first and last beat times. For the failing and the cancelled
layers the counts cover what ran before the drain, so they depend on timing.
A layer with no beat has ``REC_BUSY``, ``REC_FIRST_BEAT`` and
``REC_LAST_BEAT`` zero, and one that never left the queue also has
``REC_ACTIVE`` zero.
``IRQ_STATUS.DONE`` is set when any record is written. The interrupt outputs
are level signals that stay high while the status bit and its enable are set.

Performance
-----------

Array utilization of a layer is ``REC_BUSY / REC_ACTIVE``. The gap between two
back-to-back layers A and B, pushed before A's first beat, is
``REC_FIRST_BEAT(B) - REC_LAST_BEAT(A) - 1``.

Utilization and gap are measured under these test conditions: read latency
drawn uniformly from 50 to 300 cycles per burst, data returned in order,
write-response latency drawn from the same range, and each R, W, AR and AW
handshake stalled with probability 0.1 per cycle. Latency counts from a
burst's address handshake to its first data beat. The figures are for dense
tensors with 16-byte-aligned bases unless a row names another layout.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
   * - 3×3 stride 1, 56×56, 64 to 64 channels
     - utilization at least 90%
   * - depthwise 3×3 stride 1, 56×56, 64 channels
     - utilization at least 80%
   * - two back-to-back independent layers
     - gap at most 64 cycles
   * - two back-to-back chained layers (the first writes the second's input)
     - gap at most 64 cycles
   * - a layer whose input is matched to the outputs of the two layers before
       it, gap from the second of them
     - gap at most 64 cycles

The last two targets have one exception. When the consumer's first input
rows come from the producer's last output slot, as when the producer is a
single band of a single output-channel group, the gap is one write drain plus
one read latency.

Reduced configuration
---------------------

The block can be built with fewer lanes and smaller local stores, which is how
the layout flow runs it (``make pnr``). Everything above describes the
full-size block of 16 lanes. The reduced build sets these defines:

.. list-table::
   :header-rows: 1

   * - Define
     - Full size
     - Reduced
     - Meaning
   * - ``GW_LANES``
     - 16
     - 4
     - lanes, which is the output channels of one group
   * - ``GW_ACT_WORDS``
     - 4,096
     - 2,048
     - activation line store, in 32-byte words
   * - ``GW_WGT_WORDS``
     - 1,024
     - 256
     - weight ring, in 32-byte words
   * - ``GW_OBUF_WORDS``
     - 1,024
     - 256
     - output buffer, in 32-byte words (64 per lane in both)
   * - ``GW_ACC_PIXELS``
     - 1,024
     - 1,024
     - accumulator store, in pixels

With L lanes the interface differs from the full-size block in these points
only. The store sizes are not visible at the ports and change only the
performance.

* An output-channel group is L channels. For 3×3 and 1×1 layers Co must be a
  multiple of L (push check 5). A depthwise layer has ceil(C / L) groups, and
  the last can be partial.
* Co is at most 64·L, which is 256 with four lanes. A larger Co is refused by
  push check 4, so a depthwise layer also has C at most 64·L. C of a 3×3 or
  1×1 layer can still be up to 1,024.
* A weight block holds the codes of L lanes. It is L·72 bytes for 3×3 and 1×1
  (288 with four lanes) and L·18 bytes for depthwise (72 with four lanes).
  The chunks, the code index within a block and the order of the blocks are
  as in the full-size table, and lane l of group g is output channel L·g + l.
  Blocks are packed back to back, so block (g, k) starts at
  ``WGT_BASE + (g * chunks + k) * block_bytes`` and the blob is
  groups · chunks · block_bytes long.
* The parameter table holds L records per group, L·16 bytes (64 with four
  lanes). The record of output channel c stays at ``PARAM_BASE + 16c``. A
  partial depthwise group still has L records, and the range used by push
  checks 8 and 9 is L·16 bytes per group.
* The channel offset k of a matched input (see "Execution and ordering") must
  be a multiple of L rather than of 16.
* The array forms L·36 weight terms per cycle, so a layer takes about 16 / L
  times as many beats. The performance targets apply to the full-size block
  only.

Below 16 lanes a depthwise block is not a whole number of 32-byte store
words. The block is fetched as one read of exactly its own bytes into whole
words of the weight ring, and the rest of its last word is neither checked
nor used, so the blob needs no padding between blocks.
