Grasswren-CNN microarchitecture
===============================

The engine is nine units around one compute pipeline. gw_seq plans each layer
and runs three walkers over its loop nest: the fetch walker issues DMA reads in
the order in which compute needs the data, the compute walker sends output rows
to gw_act_buf, and the write walker drains written output rows to memory.
Everything from gw_act_buf's beat output to gw_post is a fixed-latency pipeline
with valid bits and no stall.

Block diagram
-------------

::

   APB4 --> gw_csr --descriptors--> gw_seq --requests, segments--> units
              ^  <---completions----   |
              |                        v
   AXI4 <--> gw_dma --act words--> gw_act_buf --beat--> gw_mult_bank
               |   --weight words--> gw_wgt --stationary codes--+   |
               |   --param words--> gw_post                     v   v multiples
               |                      ^                      gw_pe_array
               |                      | accumulators             | lane sums
               +<---- output words ---+<------ gw_acc_buf <-------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Unit
     - Role
     - Storage
   * - gw_csr
     - APB registers, descriptor staging and push checks, eight completion
       slots, record FIFO, interrupts, error log, abort request
     - flops
   * - gw_seq
     - planner, fetch, compute and write walkers, resource counters, hazard
       checks, completion order, error and abort sequencing
     - counters
   * - gw_dma
     - AXI4 manager, 2D read engine with realignment into store words, 2D
       write engine with strobed edges
     - burst FIFOs, realign buffers
   * - gw_act_buf
     - line store ring, bank arbitration, line readers, window forming,
       padding, stride 2 decimation, beat issue
     - 128 KiB, 8 banks of two 256 × 256 macros
   * - gw_wgt
     - weight ring, code validator, two stationary code sets
     - 32 KiB ring, 2 × 576 × 16 flops
   * - gw_mult_bank
     - 144 generators of d = x - zx, 3d, 5d, 7d
     - flops
   * - gw_pe_array
     - 16 lanes of 36 terms, term select, shift and sign, three-stage adder
       tree
     - pipeline flops
   * - gw_acc_buf
     - per-pixel read-modify-write of 16 accumulators, bypass
     - 1,024 pixels × 16 × 32 bits, pixel-pair words
   * - gw_post
     - parameter slots, bias, requant, rounding, zero point, clamp,
       saturation count, pooling, transposer, output buffer
     - 8 parameter groups, 32 KiB output buffer in 16 banks

Units connect through SystemVerilog interfaces with modports (``rtl/if``).
gw_top instantiates the units and brings the APB and AXI signals out as flat
ports. All RAMs are instances of ``gw_ram_sp``, a one-port RAM wrapper
whose read data is valid in the cycle after the read and undefined at other
times. In synthesis with ``GW_ASAP7_MACROS`` defined it maps arrays larger than
4,096 bits onto ``fakeram7_256x256`` or ``fakeram7_64x256`` macros.

Register block
~~~~~~~~~~~~~~

gw_csr and the nonlinear unit's gw_nlu_csr are built from the same modules in
``rtl/csr``. Each block keeps its own register map, staging registers, push
checks, descriptor and record formats, and the rules for which aborts and
failures are logged. Everything else is shared.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - gw_csr_pkg
     - Offsets and fields of the registers both blocks have, the push
       verdicts (pass, blocked, no slot) and the byte strobe merge of a
       staging write.
   * - gw_csr_apb
     - APB4 completer. Reads complete without a wait state from a flop
       loaded in the setup phase. A ``PUSH`` write waits for the push check
       and ends with PSLVERR when the push is refused.
   * - gw_csr_queue
     - Push commit against the slot count and the blocked state, the layer
       counter, ``ERR_CHECK``, and the descriptor, pending-tag and record
       FIFOs. A record is popped by a ``REC_POP`` write.
   * - gw_csr_status
     - Abort request and wait flag, ``ERR_STATUS`` with its log registers,
       ``IRQ_STATUS`` and ``IRQ_ENABLE``, and the cycle counter. The block
       supplies the abort bit and the log strobe.
   * - gw_csr_range
     - Last byte of a tensor range from its base, pitches, channel and row
       counts, with a wrap flag. Two shift-add multipliers (gw_csr_mul) form
       the channel and row offsets, and one 32-bit adder sums the terms over
       three cycles.

The bound checkers follow the same split. ``gw_csr_apb_chk``,
``gw_csr_queue_chk`` and ``gw_csr_status_chk`` are bound to the shared
modules, and ``gw_csr_order_chk``, which checks that descriptors leave and
records return in push order, is bound to each block by the block's own
checker file.

Local stores
------------

Every local store is addressed in 32-byte words. The activation store, the
weight store and the output buffer are rings, and gw_seq owns the allocation of
all three. A unit writes or reads a ring only where gw_seq has told it to, so
none of them tracks free space itself.

Activation lines
~~~~~~~~~~~~~~~~

The store has eight banks. Word a is in bank
``(a[2:0] + a[5:3] + 2 * a[8:6] + 3 * a[11:9]) mod 8`` at row ``a[11:3]``.
Lines are placed at a fixed word pitch, and with low-bit banking every reader
of a window column would fall in one bank whenever that pitch is a multiple
of eight words. The weighted sum spreads them over the banks.

A line is one input row of one channel. It occupies ``LW = ceil(W / 32)``
consecutive words with byte x of the row at byte x mod 32 of word x / 32. The
bytes after the row's end in its last word are undefined. A tile is a block of
lines placed channel-major, so line (c, r) of a tile with base T and R rows per
channel is at word ``T + (c * R + r) * LW`` modulo the store size. A tile
never exceeds half of the store.

The fetch walker (gw_seq_act) reads a tile in runs of rows. By default it
issues one request per channel of a run, whose rows are the run's lines at the
line pitch with a store step of ``LW``. When the input's channel pitch equals
its width, one input row of consecutive channels is a single byte range, and
the walker issues one request per input row of the run instead. Such a
row-wise request starts at the tile's first channel in that row and has one row
per channel at the channel pitch, with a store step of ``chan_stride = R * LW``,
so every line lands where a request per channel would put it. A request holds at
most 1,023 rows, so a row of a tile with more channels, which only a narrow 1×1
layer reaches, is read in requests of 512 channels. A tile of one channel is
read by channel. A run's readiness milestone is pushed with its last request,
or with the last request of each row in a row-wise tile whose rows are at least
497 bytes long, so a tile row is ready once every line of the tile up to that
row has arrived.

A row-wise fill writes the words of one line and then moves ``chan_stride``
words on to the next channel, so it visits the banks less evenly than the fill
of a channel's run. Over every ``chan_stride`` that fits a tile, at most 12 of
the 32 words of a 16-channel row with ``LW = 2`` fall in one bank, and at most
14 of 16 with ``LW = 1``. The fill is never held, because a fill write takes its
bank outright, and a line reader held out of its bank for those cycles falls
back on its margin of several words.

Weight blocks
~~~~~~~~~~~~~

A weight block occupies 36 words (3×3 and 1×1) or 9 words (depthwise) of the
weight ring, in blob order. Code i of a block is bits ``16*(i mod 16)`` up of
word ``i / 16``. With fewer lanes a block takes ``LANES * 9 / 4`` words, and a
depthwise block ``ceil(LANES * 9 / 16)`` words. Below 16 lanes a depthwise
block ends inside its last word, and the rest of that word is undefined, so
gw_wgt neither checks nor copies it.

Parameter groups
~~~~~~~~~~~~~~~~

gw_post holds eight parameter group slots of eight words each. Slot p is at
fill addresses ``8p`` to ``8p + 7``. Record 2w is bits 127:0 of word w and
record 2w + 1 is bits 255:128.

Output slots
~~~~~~~~~~~~

The output buffer is one bank per lane, each of ``OBUF_BANK_WORDS`` words, so
gw_post writes the same word of all 16 channels in one cycle. A buffer word
address is ``{bank, local}``. An output slot holds a few whole output rows of
one group. Each output row starts at a word, so row r of a slot with local base
B and ``OW = ceil(Wo / 32)`` words per row is at local word ``B + r * OW``,
modulo the bank size, in the bank of each channel. Here Wo is the written
width, after pooling.

The planner caps a slot at half a bank, at the output rows of the band and at
the rows that reach 1,024 bytes per channel, and then evens the slots of a band
out. With ``n`` slots needed at the cap, each slot holds
``ceil(rows / n)`` rows, so a 56-row band at Wo = 56 gets four slots of 14
rows rather than 16, 16, 16 and 8. A short slot behind a full one would wait
for the full one's space, which comes back only when its last channel has been
read. The buffer space reserved for a slot is its row count times ``OW`` words.

A layer's first slots hold 1, 2, 4 and so on rows, doubling until twice the
current size reaches the planned size, and every later slot has the planned
size. The ramp lets the first rows of a layer fit beside the slots of the
layer before it that are still draining. It runs once per layer, across bands
and groups. A slot never crosses the end of a band, so the last slot of a band
holds only the rows left and still reserves the full slot's space.

The write walker turns slots into write requests piece by piece, counting the
rows that gw_post reports written. A layer is written in one of two modes.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Mode
     - Used when
     - Piece and requests
   * - channel
     - ``out_ch_pitch`` differs from Wo, or the slot has one channel
     - The whole slot, once all its rows are written. One request per channel
       covers the slot's rows, which gw_dma merges into one range when
       ``out_row_pitch`` equals Wo.
   * - row
     - ``out_ch_pitch`` equals Wo and the slot has more than one channel
       (row-interleaved output)
     - One output row, as soon as it is written. One request covers that row
       of every channel of the slot, read across the banks.

Buffer words come back to the compute walker in ring order as the requests
that read them report ``src_done``. A row-mode piece returns its row's words,
and the last piece of a slot returns what is left of the slot. A slot retires
when the responses of all its requests have arrived, in push order, and only
then moves the row watermark of its group.

Stores kept in flops
~~~~~~~~~~~~~~~~~~~~

Two stores larger than 4,096 bits are flops by choice. The DMA W queue holds
32 beats of 148 bits (4,736 bits). ``gw_fifo`` presents its head without a
read cycle, the ASAP7 RAM macros have one port, and a register file macro
reads in the cycle after its address, so a macro would need a prefetch
register and a write bypass in front of the W channel. Yosys infers the queue
as a memory, and ``SYNTH_MEMORY_MAX_BITS`` in ``syn/config.mk`` is raised to
8,192 bits for it. gw_post's eight parameter groups hold 16 records of 81 bits
each (10,368 bits). The lanes read all 16 records of one group in every
cycle, a 1,296-bit row, so a RAM would take six 64 × 256 macros with eight of
their 64 rows used. Every other memory that Yosys infers holds at most 2,984
bits (the descriptor queue in gw_csr).

Interfaces between units
------------------------

Descriptors and records (``gw_desc_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gw_csr hands accepted descriptors to gw_seq in push order with a valid and
ready handshake. ``desc.layer`` is the completion slot, which is the push count
modulo 8, so consecutive descriptors have consecutive layer numbers. The output
shape fields are filled in by gw_csr during the push checks. gw_seq returns
exactly one ``done`` pulse per descriptor, in push order, with the record.
``abort_req`` is a one-cycle pulse from a ``CTRL.ABORT`` write while a layer is
pending. ``draining`` is high from the first error until the last record of the
drain has been sent. ``idle`` is high when gw_seq holds no layer. While
draining, gw_seq also takes the descriptors still queued in gw_csr and returns
CANCELLED records for them. ``cycle`` is the ``CYCLE`` register.

Read requests (``gw_rd_req_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read request moves ``rows`` rows of ``row_bytes`` bytes, row i starting at
``base + i * pitch``, into the client's store. Row i lands at word
``dest + i * store_step``, byte 0 of the row at byte 0 of that word, and
addresses wrap at the store size. Weight, parameter and the nonlinear unit's
requests and activation requests by channel set ``store_step`` to
``ceil(row_bytes / 32)``, so their rows follow one another, and row-wise
activation requests set it to the tile's ``chan_stride``. When ``pitch``
equals ``row_bytes`` the rows are one linear range, so bursts run across row
ends and a beat shared by two rows is read once. gw_seq issues a request only
for store space that is free. Weight requests are one block each and parameter
requests one group (256 bytes) each.

Fill (``gw_fill_if``)
~~~~~~~~~~~~~~~~~~~~~

gw_dma delivers each client's words in request order with a valid and ready
handshake. ``line_end`` marks the last word of a row and ``req_end`` the last
word of a request. ``layer`` is the request's layer, and ``err`` is set when
any beat of the word came back with SLVERR or DECERR. Words of a squashed
layer may be dropped. gw_seq watches all three fills and counts lines, blocks
and groups as they arrive.

Write requests (``gw_wr_req_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write request moves ``rows`` rows of ``row_bytes`` bytes from the output
buffer, row i read from bank ``src[OBUF_AW-1:OBUF_LAW]`` at local word
``src[OBUF_LAW-1:0] + i * ceil(row_bytes / 32)`` modulo the bank size, to
``base + i * pitch``. With ``across`` set, row i is instead read from bank
``src[OBUF_AW-1:OBUF_LAW] + i`` at local word ``src[OBUF_LAW-1:0]``, which
writes one output row of consecutive channels, and the request has at most as
many rows as there are banks from the first one. When ``pitch`` equals
``row_bytes`` the rows are merged into one linear range as for reads, and each
row is still read from its own buffer words. gw_dma strobes exactly the
bytes of the rows. Every accepted request gives exactly one ``src_done`` pulse
when all its words have been read from the buffer and one ``done`` pulse when
all its write responses have arrived, each in request order. ``done_err`` goes
with ``done`` when a response was an error. Requests of a squashed layer still
give both pulses.

DMA control (``gw_dma_ctl_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``squash`` has one bit per layer. For a squashed layer gw_dma issues no new
burst, drops its queued requests, discards its read data and sends the
remaining beats of its issued write bursts with all strobes off.
``squash`` bits stay set until both ``rd_idle`` and ``wr_idle`` are high.
``rd_idle`` and ``wr_idle`` are high when nothing is queued, in progress or
outstanding on that side. ``err_valid`` pulses once for every burst that gets
SLVERR or DECERR, with the burst's layer, response and address. For a write
burst it comes no later than the ``done`` pulse of its request.

Segments (``gw_seg_if``)
~~~~~~~~~~~~~~~~~~~~~~~~

A segment is one output row of one chunk. gw_act_buf emits ``out_width`` beats
for it, one per output column ox from 0, in order and after the beats of
earlier segments. For 3×3 and depthwise segments, group i and tap t of the beat
carry the byte at column ``(stride2 ? 2*ox : ox) - pad_left + t mod 3`` of the
line at ``row_addr[t / 3] + i * chan_stride``. For 1×1 segments, group s and
tap t carry channel j = 9s + t, from column ``stride2 ? 2*ox : ox`` of the line
at ``row_addr[0] + j * chan_stride``. A byte is padding when its row is flagged
in ``row_pad``, its column is negative or at least ``in_width``, or its channel
index is at least ``chan_count``. Groups that the mode does not use are
padding.

The beat tag is ``seg.tag`` with ``pixel`` increased by ox and ``out_col`` set
to ox. ``chunk_first`` is kept on the first beat only. ``pslot_end`` and
``slot_end`` are kept on the last beat only, and ``row_end`` is set on the last
beat. ``done`` pulses once the segment's last beat has issued and its lines are
no longer read. gw_seq sends a segment only when its lines have arrived, its
weight block is in a stationary set, its parameter group is loaded, and, on the
last pass, its output slot space is reserved. ``flush`` empties gw_act_buf's
queues after a drain.

Beat pipeline (``gw_beat_if``, ``gw_mult_if``, ``gw_lane_if``, ``gw_acc_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each of these carries at most one beat per cycle with its tag, and every unit
on the path has a fixed latency and no stall. gw_mult_bank forms, for generator
g = 9i + t, d = x - zx (zero when padded) and 3d, 5d, 7d. In gw_pe_array, lane
l term j (slot s = j / 9, tap t = j mod 9) takes generator 9s + t, or in
depthwise mode generator 9l + t for slot 0. Its code is
``wset.code[tag.wset][l][j]``, sampled in the cycle in which the beat is valid
on ``gw_mult_if``. gw_acc_buf stores the first pass without reading, adds the
stored value on later passes, and sends the last pass to gw_post without
storing. A beat that is both first and last passes straight through. Within
a band every pass visits the band's pixels 0 to N - 1 in increasing order, N
from 1 to 1,024, and beats can have gaps between them. gw_acc_buf relies on
that order to read and write each pixel pair once per pass. Beats that are both
first and last pass, as in depthwise tiles of more than 1,024 pixels, carry a
pixel index that wraps and is not used.

Weights (``gw_wset_if``, ``gw_wgt_ctl_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gw_wgt checks every code as it is written into the ring. It copies blocks in
fill order into the stationary sets, block j into set j mod 2, counting from
reset or flush. A depthwise block fills slot 0 of every lane and zeroes slots 1
to 3. Block j is copied once it is complete in the ring and, for j >= 2, once
the first beat of block j - 1 has been seen on ``gw_mult_if`` (tag
``chunk_first``). ``block_loaded`` then pulses, with ``block_bad`` when any
code of the block was illegal. gw_seq frees the block's ring words on that
pulse, issues no beat of a bad block, and tags the beats of block j with ``wset
= j mod 2``.

Post-processing (``gw_post_ctl_if``, ``gw_obuf_rd_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gw_post pulses ``pslot_loaded`` when a group's last word has arrived, with one
``pslot_bad`` bit per malformed record. gw_seq decides which records count. A
beat uses the slot named by ``tag.pslot``. ``pslot_released`` pulses once the
beat tagged ``pslot_end`` has its outputs in the buffer. ``row_done`` pulses
once per output row, in the cycle after the word that holds the row's last
column is written (with pooling, only for the odd row of each pair).
``sat_valid`` carries the saturated outputs of one beat among its ``out_chans``
channels. Without pooling output ox of channel l goes to byte ox mod 32 of
local word ``out_addr + ox / 32`` in bank l. With pooling, gw_seq computes only
the even part of the map, so every column and row has a partner, and gw_post
writes the maximum of each 2×2 block at column ``out_col / 2`` of the row at
``tag.out_addr`` when ``pool_row_odd`` is set. The output buffer port gives
gw_post's own writes priority. Reads from gw_dma return in order with any
latency and are never back-pressured.

Datapath
--------

Line readers
~~~~~~~~~~~~

gw_act_buf accepts a fill word in every cycle out of reset, so the DMA never
waits on the activation store. Segments wait in a four-entry queue. The planner
(gw_act_buf_plan) turns each segment into the word requests of its line
readers, and the store (gw_act_buf_store) serves them from the eight banks,
oldest request first in each bank, lowest reader first among equals. A fill
write takes its bank outright in the cycle it arrives. Each reader
(gw_act_buf_line) holds up to three words of its line and presents the bytes of
its three tap columns. The beat walker (gw_act_buf_issue) steps one output
column per cycle, moves the tap columns by one or two bytes for stride 1 or 2,
and frees a word once no later column needs it.

There are ``max(3 · LANES, 36)`` readers, 48 at full size. A 3×3 or depthwise
beat uses three readers per input-channel group (one per kernel row), and a
1×1 beat uses 36, one per input channel, so 36 readers remain in the reduced
build. Padded bytes leave the walker as zero, so stale ring data never toggles
the array.

Array and accumulators
~~~~~~~~~~~~~~~~~~~~~~

gw_mult_bank registers d = x - zx and its odd multiples for all 144
generators one cycle after the beat. gw_pe_array has three register stages
per lane. Each of the 36 codes gives two parts (one per weight term), picked
from the multiples, shifted and signed. A negative part enters the tree as a
one's complement with its carry-in as a separate row, and every part is
offset to an unsigned row, so the tree takes 145 rows (72 parts, 72 carry-in
bits and one row that removes the offsets). The first stage compresses them
to seven rows, the second to two, and the third is the final add. The tree is
23 bits wide and works modulo 2^23, which is exact for 72 parts of at most
16 bits, and the lane sum is sign-extended to 32 bits.

gw_acc_buf has four stages. Stage a issues the read of a pixel pair on the
even pixel of a later pass, stage b takes the read data or, when the pair has
been written since, the pending write, stage c adds, and stage d registers
the result. The RAM has one port, so a pair is read once and written once per
pass, the pending-write register holds the last pair until a cycle without a
read. Stage c takes its prior value from the previous beat's result when two
beats in a row hit the same pixel, and from the even half of the pair being
built when that half has not reached the RAM yet. The unpaired
even pixel at the end of an odd pass stays in a tail register instead of the
RAM. Last-pass results go to gw_post and are not stored.

Post-processing
~~~~~~~~~~~~~~~

Each of the 16 gw_post lanes adds the bias, forms the four scale terms of the
biased accumulator as shifts, sums them into the 56-bit product, and shifts and
rounds it. It keeps a ten-bit window of the result, beyond which the output
saturates whatever the zero point, then adds the zero point and clamps. The
arithmetic right shift floors, so the lane adds one to a positive result when
the half bit is set, and to a negative one only when a bit below the half bit
is set as well. Both give round half away from zero. An adder tree counts the
saturated outputs of the channels in use. The transposer collects the 16
channel outputs of each beat into the output words of their banks. With pooling
the even column waits in a hold register, and the odd row reads back the maxima
of the even row in the cycle of a word's last column and writes the merged word
in the next.

Layer planning
--------------

gw_seq_plan takes one descriptor at a time and works out its plan in a fixed
sequence of steps. The steps share one shift-and-add multiplier, which takes
one cycle per significant bit of the count it multiplies by. A search for the largest row, channel
or slot count that fits tries one bit per two cycles, from the top bit down.
gw_seq_plan holds the step sequence, the multiplier and the registered
descriptor, and each group of steps keeps its own search registers and plan
fields in a module of its own.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Module
     - Steps
     - Plan fields
   * - gw_seq_plan_shape
     - layer shape, band rows
     - fields copied from the descriptor, line and output words, groups,
       line pitch, ``band_rows``
   * - gw_seq_plan_block
     - channel blocks
     - ``block_chans``, ``chan_stride``
   * - gw_seq_plan_run
     - tile and pitches, read runs, output slots
     - ``tile_words``, ``band_pitch``, ``block_pitch``, the run fields,
       ``slot_rows``, ``slot_words``, ``band_out_pitch``, ``slot_pitch``

gw_seq_range works out the layer's byte ranges beside the steps, and the plan
is published after gw_seq_hazard has compared the layer with every older layer
in flight, or as soon as the steps end when no other layer is in flight.

Ordering between layers
-----------------------

Up to four layers are in flight, each in the plan slot given by the low two
bits of its layer number. When a layer is planned, gw_seq_hazard compares it
with every older layer in flight, one layer at a time, and records the
result in per-pair state that stays fixed until the older layer is released.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Pair state
     - Set when the new layer
     - Effect
   * - ``read_wait``
     - reads the older layer's output range without a match, or its weight or
       parameter range meets that output range
     - no read of the new layer before the older layer is released
   * - slice entry
     - reads the older layer's output range with a match
     - line reads of the covered channels gated by row watermarks
   * - ``write_done_wait``
     - writes the older layer's output range
     - no write before the older layer is released
   * - ``write_read_wait``
     - writes the older layer's input, weight or parameter range
     - no write before the older layer has all its read data

A slice entry holds the input channels ``[lo, hi)`` that the older layer
writes and the group offset ``k / 16``, so input channel c reads output group
``c / 16 + k / 16`` of the producer (16 is the lane count, 4 in the reduced
build). The exact chain is the entry with k = 0 and all channels.

Match test
~~~~~~~~~~

A compare takes one cycle when the ranges do not meet or the widths, heights
and pitches differ. Otherwise it takes 14 cycles. The first registers the
base difference and its sign. Eleven shift-and-subtract steps then divide its
magnitude by the channel pitch, and in the same steps two shift-and-add
products form Co·CP and H·RP for the layout test. The last two cycles check
that the remainder is zero, that k is a multiple of the lane count below
1,024 in magnitude, and that the consumer's channels are inside the
producer's or the joint tensor is planar (output span ≤ Co·CP) or row
interleaved (joint span ≤ H·RP). The spans come from the closed ranges of
the push checks, which gw_seq_range works out again when the layer is planned,
so no other product is needed. With three older layers in flight the checks
add at most 42 cycles to planning, which overlaps the older layers' work.

A compare whose older layer is released before it ends is dropped, because
the slot can be reused by a younger layer that must never gate this one.

Watermark gate
~~~~~~~~~~~~~~

gw_seq_write publishes, for the layer whose output slots are retiring, one
watermark per output group: the output rows of that group whose write
responses have all arrived. Slots retire in push order, so every layer older
than the one retiring has completed.

gw_seq_act issues the line requests of a run channel by channel. For the
channel of the next request it looks up the youngest layer whose slice
entry covers the channel and registers that plan slot, the producer's layer
number and its output group, so the gate in the issue cycle is one watermark
read and one compare. A request waits while the producer is still in flight
and either is not the layer retiring or has a watermark for the group below
the run's last input row. Channels with no entry are not gated.

A row-wise request covers every channel of its tile, so the walker looks the
tile up once, while it allocates the tile's store space. The tile is read by
rows only when at most one older layer's slice entry meets its channels and
those channels lie in one output group of it, and that producer and group then
gate every request of the tile. Channels of the tile with no entry wait with the
others, as they would behind a gated channel in channel order. A tile whose
channels meet two producers or two groups is read by channel.

The registered lookup can outlive its producer, for example while the request
before it waits for the read port, and the slot can by then hold a younger
layer. The lookup therefore gates only while its slot is allocated, holds the
same layer number, and still has the reader's slice entry, which is cleared
in the cycle the producer is released.

Lines are issued in tile order, so a line held by the gate also holds the
lines behind it. A 3×3 layer of one output group is therefore planned in
channel blocks of one group. Its tiles are fetched once either way, and a
reader of a concatenated input computes the blocks whose producers are done
while the last producer's rows are still being written.

A failing producer is squashed together with every later layer, so its
consumers are cancelled. A walker waiting on a watermark holds no request that
the drain waits for, and the flush at the end of the drain clears entries,
watermarks and walkers.

Performance
-----------

Depthwise throughput
~~~~~~~~~~~~~~~~~~~~

Depthwise maps the 16 channels of a group onto the 16 lanes and issues one
output pixel per beat, using only input-channel slot 0 of each lane. Each beat
then reads one 16-byte input column of the group and writes 16 output bytes,
exactly one 128-bit AXI beat each way. Gathering 4 adjacent pixels into the 4
input-channel slots would fill the array, but every beat would then need 64
input bytes and produce 64 output bytes, four AXI beats each way, while each
direction of the port moves at most one beat per cycle. The array could then be
busy for at most 25% of the cycles, and 22.5% under the specification's 10%
handshake stall rate, against 90% with one pixel per beat.

The budget of a depthwise 3×3 layer on a 56×56 map with 64 channels, stride 1
and padding 1, as built, is given below. Each data channel carries at most 0.9
beats per cycle under the specification's test conditions, so the read channel
sets the floor.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Item
     - Beats or cycles
     - Note
   * - Array beats (4 groups × 56 × 56)
     - 12,544
     -
   * - Read beats (input, weights, parameters)
     - 12,680
     - 12,544 + 72 + 64
   * - Write beats
     - 12,544
     - 16 bytes per array beat
   * - Read floor at 0.9 beats per cycle
     - 14,089 cycles
     - ceiling of 89.0% utilization
   * - Cycles allowed at 80%
     - 15,680
     -
   * - Left for start, end and read idle
     - 1,591 cycles
     -

A read run holds the most rows of a channel that fit one 32-beat read burst at
any byte offset, which is 497 bytes (8 rows, 448 bytes, at this width). A run
is then one burst of 28 or 29 beats, or two where it crosses a 4 KiB page. The
16 reads that may be outstanding carry about 450 beats, well above the 270
that a 300-cycle read latency needs at 0.9 beats per cycle. A run just over 512
bytes, such as 10 rows at this width, goes out as a 32-beat and a 3- or 4-beat
burst, so half the outstanding reads would carry only a few beats.
A row can be computed only once the run holding it has arrived for all 16
channels, so at the end of the layer the array finishes about one run set
(16 runs) after the last read. The first tile of a layer starts its reads
with runs of 2, 4 and 8 rows (the first run is 3 rows without top padding,
then doubles), so that compute can start early. Every later
tile is read while the array computes the tile before it, and its runs start
at the full size, because runs of 2 and 4 rows would leave the read channel
latency-bound at every tile start.

Output slots of 14 rows give 784-byte channel requests (49 beats), and the 8
writes that may be outstanding carry 392 beats against 319 at the longest
response latency. Row-interleaved output writes 896-byte rows of 16 channels
(56 beats). The start costs the first read latency and the first runs of the
16 channels. The end costs the drain of the last slot and the last response
latency in channel mode, or one row and one latency in row mode. Shorter slots
at the end of a layer would shorten the drain, but their shorter write bursts
leave W bound by the 8 outstanding writes while the array still runs at the
read rate, so the last slots keep the planned size.

``make perf`` gives the figures below for this layer against the 80% target,
with the plans that were tried and not kept. The last row is a measurement
listed with the others, with every read latency at 300 cycles. The tensors
are dense with 16-byte-aligned bases. The figures as built are lower bounds,
each the worst of 500 latency draws of the case (seeds 400 to 899) less 0.5
points, rounded down to a half point. The others are from the case's own
seed.

.. list-table::
   :header-rows: 1
   :widths: 34 12 14 12 28

   * - Plan
     - Planar (``perf_dw_56x56``)
     - Row-interleaved (``perf_dw_56x56_interleaved``)
     - Read latency 300 (``perf_dw_56x56_rd300``)
     - Other effects
   * - As built
     - at least 73.5%
     - at least 78.0%
     - at least 73.0%
     -
   * - The last group of a layer written in slots of 8 rows rather than 14
       (28-beat write bursts)
     - 72.0%
     - 78.9%
     - 70.0%
     - 8 writes outstanding 38% of the time, depthwise back-to-back gap of
       23 cycles, 1×1 gap case slower
   * - The last full run of a layer read as two halves of 4 rows
     - 75.8%
     - 79.3%
     - 74.8%
     - planar drain of 1,278 cycles
   * - Earlier attempt, the last read runs of a layer tapered
     - 73.9%
     - 77.5%
     - not recorded
     - back-to-back gap of 38 cycles
   * - Earlier attempt, runs of 18 rows
     - 72.9%
     - 76.4%
     - not recorded
     -

The read channel is no longer short of reads in flight. A trace of
``perf_dw_56x56`` (``+perf_trace``) shows R moving its 12,680 beats between
about cycle 300 and cycle 14,770, 0.88 beats per cycle against the 0.9 that
the handshake stalls allow. The other idle cycles (4,009 in all) are at the
ends and on the write side. The array is busy for 56 of the first 1,024
cycles, while the planner runs (194 cycles) and the first runs arrive. It
waits 486 cycles for output buffer space, because W moves at about the
array's rate and a bank holds only two slots of 14 rows. After the last read
it computes the last run set (about 540 cycles) and then, in planar output,
waits 1,241 cycles for the last slot to drain (511 in row-interleaved output).
Up to the last beat the array is 81.9% busy.

A dense row-interleaved input (channel pitch 56, row pitch 3,584) holds the 16
channels of a group side by side in every input row, so the fetch walker reads
a group row by row, 896 bytes (56 beats) per request. Read by channel, each
request would be separate 56-byte rows of 4 or 5 beats, and the 16 reads in
flight would carry about 70 beats against the 270 that a 300-cycle latency
needs, which holds the array at about 21%. A row-wise tile whose rows are at least
497 bytes long (the run limit above) marks each row ready as its request
arrives rather than each run, so compute follows the reads row by row. Sixteen
such rows in flight still carry more than 270 beats, so the sixteen-entry
milestone queue never holds the reads back.

``make perf`` (``perf_dw_56x56_interleaved_input``) keeps the array at least
74.5% busy, a lower bound set as above from 500 latency draws, whose worst
had ``REC_ACTIVE`` 16,630 for ``REC_BUSY`` 12,544. The layer then ends up
where it does with a planar input, bound by output buffer space and the
drain of the last slot rather than by its reads.

Narrow 1×1 layers
~~~~~~~~~~~~~~~~~

Every line takes at least one store word, so a narrow map with many channels
fills half the store with few rows. A 1×1 layer of one output group and more
than 36 input channels is planned in channel blocks (multiples of 36
channels) when a band holding all its channels would stop short of the map
height on store space while the accumulators could take another row. Each line is still read once, because a
layer of one group reads each tile once in either plan, and every band saved
also saves one read request per channel and one pass over the weights. Such a
layer is bound by its reads, so its first tile is read in full runs, like
every later tile.

A 1×1 layer of width 1 with 400 channels of 16 rows is then planned as one
band of four tiles (108, 108, 108 and 76 channels) and issues one 16-byte read
request per channel. A plan of all channels would give four bands of at most
5 rows and six requests per channel, and would read the weights once per band.
