Grasswren nonlinear unit architecture
=====================================

The nonlinear unit streams its input through a lookup table. Because the input
is INT8, the function of a descriptor takes at most 256 values, so the
evaluator computes a 256-entry table once per descriptor and the 16 lanes look
up one input beat per cycle. Sigmoid and tanh tables hold finished output
codes. Softmax tables hold the exponentials E[d] of the distance d from the
vector's maximum code, and the softmax passes accumulate exact sums of them
per vector.

::

  APB4 --> gw_nlu_csr --descriptors--> gw_nlu_seq --read and write requests--> gw_dma
              ^   <-----records-------   |   |  commands                          |
              |                          |   v                                    | input words
              |                 table fills  gw_nlu_table (beats, lookup) <--------+
              |                          |        |  ^ slot values
              |                          v        v  |
              |                      gw_nlu_eval <--> gw_nlu_reduce (max, sum, reciprocals)
              |                                   |
  AXI4 <--> gw_dma <------ output words ------ gw_nlu_out <--beats--+
                                                  | retire
                                                  +--> gw_nlu_seq

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Function
   * - gw_nlu_csr
     - APB registers, staging, push checks, the descriptor queue, completion
       records, interrupts, error log and abort. The bus interface, queues,
       status registers and range arithmetic are the engine's register block
       modules, described in the engine's microarchitecture document under
       "Register block".
   * - gw_nlu_seq
     - Walks each descriptor as commands over runs of rows, issues the read
       and write requests, allocates output buffer slots, requests table
       fills, checks hazards between descriptors, completes descriptors in
       order and drains on error and abort.
   * - gw_dma
     - The convolution engine's DMA, with the input fill as its only read
       client and the output buffer as its write source.
   * - gw_nlu_eval
     - Exponential, reciprocal and ratio pipelines. Fills a table set at one
       entry per cycle and returns the reciprocals of softmax sums.
   * - gw_nlu_table
     - Splits input words into beats under the command stream, and holds four
       table sets with a read port per lane.
   * - gw_nlu_reduce
     - Vector slots with the running maximum and the exact sum, in two sets
       of 512, and the reciprocals of a group.
   * - gw_nlu_out
     - Per-lane ratio for softmax outputs, saturation count, packing of 8-bit
       or 16-bit elements, the output buffer and command retirement.

Internal interfaces
-------------------

Descriptors and records (``gw_nlu_desc_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gw_nlu_csr holds accepted descriptors in an eight-entry queue and offers them
to gw_nlu_seq in push order. The push checks have already worked out the last
byte of each range, so ``in_last`` and ``out_last`` give the closed input and
output ranges that gw_nlu_seq compares between descriptors. ``layer`` counts
accepted pushes modulo eight.

gw_nlu_seq answers every accepted descriptor with exactly one record, in push
order, as a one-cycle ``done_valid`` pulse. That includes the CANCELLED
records of descriptors still in the queue, which gw_nlu_seq takes from the
queue while it drains. gw_nlu_csr adds the tag from its own list of pending
descriptors, so the record carries only the fields below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``layer``
     - The descriptor's ``layer``, checked against push order.
   * - ``cause``
     - OK, SLVERR, DECERR, ABORTED or CANCELLED.
   * - ``err_addr``
     - Address of a failing burst, used only with SLVERR and DECERR.
   * - ``saturated``
     - Saturated outputs, zero with CANCELLED.
   * - ``cycles``
     - ``REC_CYCLES``, from the cycle in which the descriptor left the queue
       to the cycle of ``done_valid``, counted on ``cycle``.

``abort_req`` is a one-cycle pulse, sent the cycle after a ``CTRL.ABORT``
write that found a descriptor pending. It can therefore arrive just after the
last pending record, and gw_nlu_seq must then ignore it when it holds no
descriptor and the queue is empty. gw_nlu_csr shows ``STATUS.DRAINING`` and
refuses pushes from the write until a record other than OK arrives or nothing
is pending, and after that for as long as ``draining`` is high. ``idle`` is
not used by gw_nlu_csr.

Commands (``gw_nlu_cmd_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gw_nlu_seq sends one command for every read request, in the same order, and
gw_dma returns the words of every request in that order on the input fill.
A request has ``rows`` rows of ``row_bytes`` bytes. The fill gives each row
as ceil(row_bytes/32) words, byte 0 of the row in byte 0 of the first word,
with ``line_end`` on the last word of a row and ``req_end`` on the last word
of the request. gw_nlu_table cuts each word into a low beat (bytes 0 to 15)
and a high beat (bytes 16 to 31) and drops a beat that holds no byte of the
row, so lane j of the k-th beat of a row holds row byte 16·k + j, and
``lane_valid`` marks the lanes below ``row_bytes``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``pass``
     - ELEM (sigmoid or tanh lookup and output), MAX, SUM or OUT (softmax
       output).
   * - ``tset``
     - Table set of the descriptor, the low two bits of its layer number.
   * - ``sset``
     - Slot set of the group (MAX, SUM and OUT).
   * - ``per_lane``
     - Slot addressing. Set: lane j of beat k of row i uses slot
       ``slot_base + i·slot_step + 16·k + j``, and ``slot_base`` and
       ``slot_step`` are multiples of 16, so lane j always uses a slot whose
       low four bits are j. Clear: every lane of row i uses slot
       ``slot_base + i·slot_step``.
   * - ``group_first``, ``group_last``
     - First and last command of this pass over the group. A MAX command with
       ``group_first`` starts the group on its slot set, so every slot of the
       set reads as maximum −128 and sum 0 until written. A SUM command with
       ``group_last`` is followed by the reciprocals of slots 0 to
       ``group_slots`` − 1 of the set.
   * - ``group_slots``
     - Number of slots of the group, 1 to 512.
   * - ``oslot``
     - Output buffer slot of an ELEM or OUT command.
   * - ``out16``, ``q``, ``zy``
     - Output format of an OUT command.

The softmax passes of one descriptor follow this order, where g is a group
and G the number of groups: MAX(0), SUM(0), then for every later group MAX(g)
followed by OUT(g − 1) and SUM(g) side by side, and last OUT(G − 1) alone.
Groups alternate between the two slot sets. After the last MAX(g) command,
gw_nlu_seq issues the next command of whichever of OUT(g − 1) and SUM(g) has
issued fewer input bytes since (the sum of ``rows`` · ``row_bytes`` over its
commands), and the OUT command on a tie. Each pass keeps its own command
order, and once one pass has issued its last command the other finishes alone.
MAX(g + 1) is issued only after the last commands of both.

The two passes of such a phase use different slot sets. Running them side by
side lets the writes of OUT(g − 1), which at 16-bit output carry twice the
bytes of its reads, share the channels with the reads of SUM(g). The first
command of a phase is always an OUT(g − 1) command, and an OUT beat waits for
every reciprocal of its set, so the reciprocal stream of group g − 1 has
returned its last result before any SUM(g) beat passes the hold stage. Only
one stream is therefore active at a time. A set's OUT pass still ends before
the MAX pass that starts the same set again. Commands reach the datapath and
retire in issue order, so a SUM command issued between two OUT commands also
retires between them.

A beat of a SUM or OUT command reads its slot's maximum, a beat of an OUT
command also its slot's reciprocal, and the datapath holds such a beat until
the values it needs are written. A beat waits the same way for its table set
(``set_ready``). Every other stage after the lookup runs without stalls.

Commands of a layer whose ``squash`` bit is set are dropped, and so are fill
words of that layer. gw_dma may drop the words of a squashed layer itself, so
the datapath never waits for them. ``flush`` is pulsed by gw_nlu_seq when a
drain ends, after every earlier descriptor has completed, and returns every
datapath unit to its reset state except the table contents.

Beats and retirement (``gw_nlu_beat_if``, ``gw_nlu_retire_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The datapath hands gw_nlu_out one beat per cycle at most, in command order,
without back-pressure. ELEM beats carry finished codes (bit 16 is the
saturation flag, bits 15:0 the code), and OUT beats carry E with the
normalization and reciprocal of each lane's slot. A MAX or SUM command
reaches gw_nlu_out as one beat with no valid lane and ``cmd_last`` set, so
that gw_nlu_out retires every command in order. ``row_last`` marks the last
beat of a row and ``cmd_last`` the last beat of a command.

gw_nlu_out writes the outputs of an ELEM or OUT command into its output
buffer slot from word 0, each row starting at a new 32-byte word, and retires
the command once its last word is written. The retirement carries the number
of saturated outputs of the command. gw_nlu_seq issues the write request of
the command only after its retirement, so gw_dma never reads a word before it
is written.

Table fill (``gw_nlu_eval_if``, ``gw_nlu_twrite_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gw_nlu_seq requests one table fill per descriptor into the set given by the
low two bits of its layer number (``tset``). The set's previous user is the
descriptor four layers earlier, whose commands have all retired by then. The
set's ``set_ready`` falls when the request is accepted and rises when the last
of its 256 entries is written. The index is the input code x (its eight bits
as written) for SIGMOID and TANH and the distance d for softmax.

Beats and lookups (``gw_nlu_slot_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gw_nlu_table hands each beat to gw_nlu_reduce with a valid and ready
handshake, together with the command fields that the later stages need. The
beat carries the 16 input codes, ``lane_valid``, ``row_last``, ``cmd_last``
and one slot number: the slot of lane 0 for per-lane commands and the row
slot otherwise. ``group_start`` marks the first beat of a MAX command with
``group_first``. gw_nlu_reduce lowers ``ready`` only for a beat that waits for
its table set or its reciprocals, and never for a beat of a squashed layer.
A beat whose layer is squashed after it has left the hold stage makes no
table read, because gw_nlu_out drops it anyway.

The same interface carries the table lookup. gw_nlu_reduce drives one index
per lane and the table set, and gw_nlu_table returns the entries in the next
cycle from its per-lane copies. ``set_ready`` is passed through from the table
fill.

Datapath pipeline
~~~~~~~~~~~~~~~~~

Every beat passes the same stages in order, so the beat order on
``gw_nlu_beat_if`` is the command order. Only the first stage can hold a beat.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Cut
     - gw_nlu_table takes a word and gives its low beat and, when the row
       reaches it, its high beat in the next cycle.
   * - Hold
     - The beat waits for ``set_ready`` of its table set (all but MAX) and
       for the reciprocals of its slot set (OUT). The slot maxima and the
       reciprocals are read, and a group start clears its set's flags.
   * - Slot
     - The maxima are forwarded from the two writes that the read missed.
       MAX beats write the new maxima. Other beats form the table index, the
       code x for ELEM and d = max − x for SUM and OUT.
   * - Lookup
     - The table copies are read.
   * - Out
     - The beat goes to gw_nlu_out, with its entries, or with no valid lane
       for the last beat of a MAX or SUM command.
   * - Tree
     - SUM beats only, four stages. A per-row beat adds its valid lanes in a
       tree, one level per stage. A per-lane beat passes its lanes unchanged.
   * - Accumulate
     - Read, low half, high half and write stages on the sum banks. The 55-bit
       addition is split at bit 28, and each half takes the result of the beat
       ahead by forwarding, so a slot can be hit on every cycle and the sum
       stays exact.

After the write of the last SUM beat of a command with ``group_last``, the
stream reads the sums of slots 0 to ``group_slots`` − 1 of the set through a
four-entry queue, on cycles when the sum bank is not read by a SUM beat.

gw_nlu_reduce is split by stage and by bank, so that every part can be laid
out on its own. The hold and slot stages and the maximum writes in flight stay
in gw_nlu_reduce, and the fields of a SUM beat through the accumulate stages
and the stream stay in gw_nlu_reduce_sum.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - Module
     - Instances
     - Contents
   * - gw_nlu_reduce_bank
     - 16
     - One bank of the maximum and reciprocal stores, its written flags and
       the forwarding of the two maximum writes.
   * - gw_nlu_reduce_lookup
     - 1
     - Table index, reciprocal select, the lookup and out stages.
   * - gw_nlu_reduce_tree
     - 1
     - The tree stages.
   * - gw_nlu_reduce_sum_bank
     - 16
     - One sum bank with its written flags and its low half, high half and
       write stages.

Reciprocals (``gw_nlu_recip_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the last SUM beat of a group, gw_nlu_reduce sends the sums of slots 0
to ``group_slots`` − 1 of the set, and gw_nlu_eval returns e and R of each in
the same order. A slot that no beat touched has sum 0, and its result is
never used. Table fills and reciprocals share the reciprocal pipeline of
gw_nlu_eval, which takes them in turns.

Output buffer slots
~~~~~~~~~~~~~~~~~~~

The output buffer has one slot for every bank that gw_dma addresses
(``OBUF_BANKS``), 16 slots of 64 words of 32 bytes at full size. Each slot is
one bank, so a slot being written by gw_nlu_out and another being read by
gw_dma never meet in one bank. gw_nlu_seq reserves a slot for every ELEM and
OUT command before it issues the read, sizes the command so that its output
(each row rounded up to whole words) fits the slot, and frees the slot at the
write request's ``src_done``. The write request has the command's rows, the output
row bytes, the output pitch, and ``src`` at word 0 of the slot's bank.

Walks
-----

Every walk follows the address order of the input as far as its function
allows, and a range that is contiguous in both tensors is walked as one run.
A run is cut into commands whose output fits an output buffer slot.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Function
     - Walk
   * - SIGMOID, TANH
     - Address order. A dense tensor whose output has the same shape of
       contiguity is one run, a dense channel plane is one run, and other
       tensors run row by row.
   * - SOFTMAX_C
     - Bands of whole rows with at most 512 pixel slots. Planar: the band's
       rows of each channel in turn, one run when the rows are contiguous.
       Row-interleaved: each row of the band across all channels. Slots are
       per lane.
   * - SOFTMAX_S
     - Groups of up to 512 channels. Planar: each channel's plane in turn.
       Row-interleaved: each row across the group's channels. One slot per
       row of a command.
   * - SOFTMAX_C on a 1×1 map with ``ICP`` = 1 and ``OCP`` = b
     - One linear vector of C elements on the SOFTMAX_S path.

Evaluator
---------

gw_nlu_eval is built from three pipelines that never stall: the exponential
(gw_nlu_exp), the reciprocal (gw_nlu_recip) and the ratio (gw_nlu_ratio). A
table fill issues one index per cycle into three argument stages ahead of the
exponential, and every later stage is a fixed delay, so the entries of a fill
are written in index order. The pipelines compute exactly the arithmetic of
"Evaluation" in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Stage
     - Cycles
     - Work
   * - Argument
     - 3
     - D = x − ``ZX`` and its magnitude, or d for softmax. The product P
       of M and the magnitude. U = P·2^(31−K), or P·2^(32−K) for TANH, and
       the test U ≥ 2^36.
   * - gw_nlu_exp
     - 14
     - T0 and T1 read. Four product steps of three cycles. The final
       rounding to units of 2^−36, or 0 when U ≥ 2^36.
   * - Fraction
     - 1
     - S = 2^36 + E and the numerator N of SIGMOID or TANH.
   * - gw_nlu_recip
     - 15
     - e and Mn. 3·Mn. Thirteen radix-4 restoring division steps.
   * - gw_nlu_ratio
     - 5
     - A = N >> (e − 2). Four 13 × 13 partial products of A·R. Their sum P.
       The rounding at bit 50 − Q. Sign, ``ZY`` and clamp.
   * - Write
     - 1
     - Entry register on ``gw_nlu_twrite_if``.

A product step of the exponential cuts the 41-bit table factor into six
digits of 7 bits. Its first cycle forms the six 41 × 7 partial products, the
second adds them in pairs, and the third adds the three pairs and 2^39 and
keeps bits 80 to 40. The table of each step is read in the cycle before the
step from the chunk fields carried along the pipeline. The tables are
constant logic in gw_nlu_exp_tables, which dv/nlu/bound/gen_exp_tables.py
generates with mpmath at 60 digits.

The reciprocal divides 2^48 by Mn two quotient bits per stage. Each stage
compares four times the remainder with Mn, 2·Mn and 3·Mn in parallel and
keeps the largest multiple that fits, so R is the exact floor for every Mn
and no correction step is needed.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Operation
     - Latency
   * - SIGMOID or TANH fill
     - ``done`` 296 cycles after the request handshake, without sums
   * - SOFTMAX_C or SOFTMAX_S fill
     - ``done`` 275 cycles after the request handshake
   * - Reciprocal
     - ``res_valid`` 15 cycles after the sum handshake
   * - gw_nlu_ratio alone
     - ``out_valid`` 5 cycles after ``in_valid`` (``RATIO_STAGES``)

Fills run one at a time. ``req_ready`` is high while no fill is under way.
The cycle after the request handshake, ``set_ready`` of the requested set is
low, and the cycle after the write of entry 255, ``done`` pulses, the set's
``set_ready`` rises and ``req_ready`` returns. Every ``set_ready`` bit is
low after reset and after ``flush``, and a flush abandons the fill under way
and every reciprocal in flight.

The reciprocal pipeline takes one input per cycle. A SIGMOID or TANH entry
that reaches the fraction stage always takes it, and ``sum_ready`` is low in
that cycle. While ``sum_valid`` is high such a fill issues an index only
every other cycle, so the sums get every other slot once the entries issued
before them have passed. A softmax fill does not use the reciprocal or ratio
pipelines, and the sums run at full rate beside it. The ratio pipeline of
gw_nlu_eval serves the fills only.

``make nlu-bound`` runs the model's enumerations against 60-digit values and
then the evaluator's unit tests against the model's stage functions. They
compare all 928 entries of T0 to T4 and the reciprocal of every Mn from 2^23
to 2^24 − 1. The exponential, the ratio and the table fills take arguments
from domains far too wide to enumerate (2^36 exponential arguments, and
numerators, denominators and output formats for the ratio), so they are
compared on corner arguments and random draws only.
Sequencer
---------

gw_nlu_seq holds up to four descriptors at once, told apart by the low two
bits of their layer number, and walks them one after the other in push order.
The next descriptor's walk starts as soon as the current one has issued its
last command, its table fill has been accepted and its reads are free of
hazards, so its reads follow the current ones without a gap. A descriptor
has started once gw_nlu_seq has taken it from the queue, and ``REC_CYCLES``
counts from that cycle.

Descriptor n uses table set n mod 4, which is also the number of its plan
entry. The previous user of that set is descriptor n − 4, which released the
same plan entry only after its record, and so after every one of its commands
had retired. The fill of a descriptor is therefore requested as soon as it
holds its plan entry, in push order and one at a time, and none of its
commands is issued before the fill request is accepted. While one long
descriptor runs, the fills of the next three are accepted as the evaluator
becomes free, so short descriptors between long ones cost no fill time. A
fifth descriptor waits for the first one's record to get its plan entry, and
its fill starts only then. Softmax groups alternate slot sets across
descriptors as well as within one, so the first group of a descriptor takes
the set after the last group of the previous one.

A walk is a nest of up to two dimensions over runs of bytes that are
contiguous in both tensors. The inner dimension is the one with the smaller
input pitch, and a command takes consecutive rows of it.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Walk
     - Used for
     - Run and dimensions
   * - Whole
     - SIGMOID and TANH on a tensor that is one range in both tensors, and the
       1×1 classifier case
     - One run of C·H·W bytes.
   * - Plane
     - Rows contiguous in both tensors (``IRP`` = W and ``ORP`` = b·W, or H = 1)
     - One run per channel, of the group's rows (a softmax band or all H
       rows), over the channels.
   * - Rows
     - Every other tensor
     - One run per row of W bytes, over the group's rows and channels.

A run that fits an output slot is sent as commands of up to
floor(64 / ceil(b'·length / 32)) rows, where b' is b for ELEM and OUT commands
and 1 for MAX and SUM commands. A longer run is cut into pieces of 2,048/b'
bytes, one row each. A command therefore has at most 64 rows, and a row has at
most 2,048 bytes. The read request of a command has the inner dimension's
input pitch, and its write request the output pitch.

A SOFTMAX_C band has floor(32 / ceil(W / 16)) rows, so that it needs at most
512 pixel slots. In the plane walk pixel p of the band is slot p, and in the
rows walk pixel x of band row r is slot 16·ceil(W / 16)·r + x. A SOFTMAX_S
group has up to 512 channels, channel c of the group in slot c.

At 16-bit output an OUT pass writes twice as many bytes as it reads. Every OUT
pass but the last shares the channels with the next group's SUM pass, and the
last one runs alone at the rate of the write channel. Groups are therefore cut
to at most 8,192 input bytes, which keeps the last OUT pass short. Planar
SOFTMAX_C bands keep their full size, because there the band also sets the
length of each read and shorter reads cost more than the lone last OUT pass.
A SOFTMAX_S tensor walked row by row across channels sets its read length by
the group as well, so its groups are cut instead to the channels of one full
OUT command, floor(64 / ceil(2·W / 32)) of them (16 for W = 56). Smaller
channel groups shorten the commands, which slows the reads by more than the
shorter last OUT pass saves, and larger ones lengthen the last OUT pass.

``make nlu-perf`` gives these figures on the 56×56×64 tensor of the
performance figure at 16-bit output, against the specification's 1.25.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Function
     - Layout
     - Cycles per read beat
   * - SOFTMAX_C
     - Planar
     - 1.184
   * - SOFTMAX_C
     - Row-interleaved
     - 1.178
   * - SOFTMAX_S
     - Planar
     - 1.137
   * - SOFTMAX_S
     - Row-interleaved
     - 1.250 on the case's own seed, 1.241 to 1.268 over 112 latency draws,
       21 of them above 1.25

SOFTMAX_S at 16-bit output on the row-interleaved tensor took 1.520 cycles
per read beat before two changes. The first, 16 output slots and channel
groups of one full OUT command, took it to 1.388. The second issues a group's
OUT commands between the next group's SUM commands, which brought it to 1.250
and SOFTMAX_C at 16-bit output on a planar tensor from 1.238 to 1.186. The
last group's OUT pass has no SUM pass beside it and runs at the write
channel's rate, so writes go on for 1,701 cycles after the last read beat.
These group sizes were also tried on the row-interleaved SOFTMAX_S case and
not kept, because shorter groups shorten the read commands and the read
channel then idles longer.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Channel groups
     - Cycles per read beat
   * - A short last group (16, 16, 16, 8 and 8 channels)
     - 1.318
   * - Groups of 8 channels
     - 1.709
   * - Groups of 32 channels
     - 1.342

An ELEM or OUT command takes the lowest free output slot when it is issued.
Its write request waits for the command's retirement and, when an older
descriptor still held overlaps its output range, for that descriptor's
completion. Write requests are issued in retirement order. The slot is freed
at ``src_done``. A descriptor completes when it has issued its last command,
every command has retired and every write request has given ``done``. When no
slot is free and the next command by the pass order is an OUT command, the SUM
pass beside it waits as well, because commands are issued in order.

The drain follows the engine's gw_seq, with the records that this
specification gives an abort. An error squashes the failing descriptor and
every later one, and an abort squashes every layer. gw_nlu_seq then issues no
command, read, write or fill for a squashed descriptor and drops the writes of
squashed commands that retire. An error drain lets the descriptors ahead of
the failing one complete. The drain ends once gw_dma has been idle, and
gw_nlu_seq's own request queues empty with no table fill in progress, for four
cycles in a row. The records follow in push order, one a cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Descriptor
     - Error drain
     - Abort, or abort during an error drain
   * - Held, ahead of the failing one
     - OK, completed normally
     - ABORTED
   * - The failing one
     - SLVERR or DECERR
     - SLVERR or DECERR
   * - Held, after the failing one
     - CANCELLED
     - CANCELLED
   * - Held, with no failing one
     - \
     - ABORTED
   * - Still in the queue
     - CANCELLED
     - CANCELLED

A descriptor whose completion meets the abort can get either OK or ABORTED.
During an error drain the descriptors before the failing one keep getting
their OK records as they complete, and the drain ends only once the failing
descriptor is the oldest held and gw_dma and the sequencer have been idle for
a few cycles. ``flush`` is pulsed after the last record. Besides the datapath
it returns the sequencer's own state to reset: the output slot map, the fill
position, the pending write requests, the retirement counts and the walk,
so that no slot held by a squashed command stays taken. A plan entry freed
by an ABORTED or CANCELLED record before the flush takes no new descriptor
until after it, so its table set is not refilled before the flush.

Output unit
-----------

gw_nlu_out gives every lane a gw_nlu_ratio. An OUT beat enters the ratio of
each valid lane with N = E, ``neg`` clear, and the beat's ``q``, ``zy`` and
``out16``. An ELEM beat already holds its codes and waits the same
``RATIO_STAGES`` cycles in a delay line beside the ratios, so beats leave in
the order in which they came. The stages after that run without stalls.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle after the beat
     - Stage
   * - 1 to ``RATIO_STAGES``
     - Ratio, or delay of the finished codes. The last of these cycles
       selects the codes and counts the beat's saturated valid lanes.
   * - ``RATIO_STAGES`` + 1
     - Packing, word address and the command's running count.
   * - ``RATIO_STAGES`` + 2
     - Buffer write.
   * - ``RATIO_STAGES`` + 3
     - Retirement, for the last beat of a command.

An 8-bit word holds two beats of a row, so lane j of beat k lands in byte
16·k + j of the row's words. A 16-bit word holds one beat, lane j in bytes
2·j and 2·j + 1 with the low byte first. Every row starts a new word, and the
words of a command follow each other from word 0 of its slot. Bytes of lanes that are not valid,
and the high half of a word whose row ends in a low beat, are unspecified.
gw_dma strobes only the bytes of the row, so they never reach memory.

The read port behaves as the convolution engine's output buffer does.
``req_ready`` is low in reset and high from the first cycle after it, a
response follows its request by two cycles, and every bank is one output
slot. A write and a read in the same cycle always address different banks, so
neither waits for the other.

A beat whose layer has its ``squash`` bit set is dropped at the packing
stage. When the layer of a command that is being packed is squashed, its
partial word and count are dropped as well, so the next command starts at
word 0 with a count of zero. A command whose last beat was packed before the
squash still retires. ``flush`` clears the pipeline and the packing state but
not the read responses in flight, because gw_dma waits for a response to
every request it made. The buffer contents are kept.

Stores
------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Implementation
   * - Table sets
     - 4 × 256 entries × 37 bits, 16 read ports
     - One 1R1W register file per lane, each holding all four sets, because
       sixteen 1,024-way read multiplexers of 37 bits in flops would cost
       more than the copies.
   * - Slot maxima
     - 2 × 512 × 8 bits
     - Flops, in 16 banks of 64 with slot j in bank j mod 16. A bank of
       512 bits would fill an eighth of the smallest register-file macro.
   * - Slot sums
     - 2 × 512 × 55 bits
     - One 1R1W register file per bank, slot j in bank j mod 16.
   * - Normalizations and reciprocals
     - 2 × 512 × 32 bits
     - One 1R1W register file per bank, slot j in bank j mod 16.
   * - Slot flags
     - 2 × 512 × 2 bits
     - Flops, because a group start clears a whole set in one cycle.
   * - Output buffer
     - 16 slots × 64 words × 32 bytes (32 KiB)
     - One single-port RAM per slot behind gw_ram_sp.
   * - Exponential tables
     - 928 entries × 41 bits, constant
     - Logic in gw_nlu_exp_tables, one case statement per table, each read
       by its own product step.

The maximum, the sum and the reciprocal of a slot are kept in separate stores
because each has its own writer: MAX beats at the slot stage, SUM beats after
the adder tree, and the reciprocal results. Register files are instances of
``gw_ram_rf``, whose read data is valid in the cycle after the read. A read of
the word written in the same cycle returns the old word, and the datapath
forwards around it. With ``GW_ASAP7_MACROS`` defined, arrays of at least
1,024 bits map onto the ``fakeregfile_128x64``, ``fakeregfile_64x64`` or
``fakeregfile_32x46`` macro that covers them in the least area: eight
128 × 64 macros per table copy, one 64 × 64 per sum bank and two 32 × 46 per
reciprocal bank. Smaller arrays stay in flops.

A table copy of 1,024 words of 37 bits stays on ``fakeregfile_128x64`` (eight
macros, against 16 of 64 × 64 or 32 of 32 × 46). The 16 copies take 128
macros, twice the 64 of two sets, which adds 64 × 275.188 µm² = 17,612 µm² of
macro area. That is 16% of the 109,811 µm² that ``make synth-nlu`` reported
for two sets on a82a0b1. The block then has 176 register files and 192 macros
in all. The read data of a copy passes an 8-to-1 select of macro rows, steered
by the row bits of the read address as registered with the read, where two
sets needed a 4-to-1 select. That is 16 selects of 37 bits after the macros'
clock-to-output. ``make synth-nlu`` was not run on this change, so neither the
area nor the timing of the wider select has been measured.