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
       records, interrupts, error log and abort.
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
     - Splits input words into beats under the command stream, and holds two
       table sets with a read port per lane.
   * - gw_nlu_reduce
     - Vector slots with the running maximum and the exact sum, in two sets
       of 512, and the reciprocals of a group.
   * - gw_nlu_out
     - Per-lane ratio for softmax outputs, saturation count, packing of 8-bit
       or 16-bit elements, the output buffer and command retirement.

Internal interfaces
-------------------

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
     - Table set of the descriptor.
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

The softmax passes of one descriptor follow this order, where g is a group:
MAX(0), SUM(0), then for every later group MAX(g), OUT(g − 1), SUM(g), and
last OUT(G − 1). Groups alternate between the two slot sets. The order gives
the reciprocals of a group the length of the next group's MAX pass to finish
before its OUT pass arrives, and it keeps a set's OUT pass ahead of the next
MAX pass that starts the same set again.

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

gw_nlu_seq requests one table fill per descriptor into the set that the
descriptor will use, and only once every command of the set's previous
descriptor has retired. The set's ``set_ready`` falls when the request is
accepted and rises when the last of its 256 entries is written. The index is
the input code x (its eight bits as written) for SIGMOID and TANH and the
distance d for softmax.

Beats and lookups (``gw_nlu_slot_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

gw_nlu_table hands each beat to gw_nlu_reduce with a valid and ready
handshake, together with the command fields that the later stages need. The
beat carries the 16 input codes, ``lane_valid``, ``row_last``, ``cmd_last``
and one slot number: the slot of lane 0 for per-lane commands and the row
slot otherwise. ``group_start`` marks the first beat of a MAX command with
``group_first``. gw_nlu_reduce lowers ``ready`` only for a beat that waits for
its table set or its reciprocals, and never for a beat of a squashed layer.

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

Reciprocals (``gw_nlu_recip_if``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the last SUM beat of a group, gw_nlu_reduce sends the sums of slots 0
to ``group_slots`` − 1 of the set, and gw_nlu_eval returns e and R of each in
the same order. A slot that no beat touched has sum 0, and its result is
never used. Table fills and reciprocals share the ratio and reciprocal
pipelines of gw_nlu_eval, which takes them in turns.

Output buffer slots
~~~~~~~~~~~~~~~~~~~

The output buffer is eight slots of 64 words of 32 bytes, one slot per bank,
so a slot being written by gw_nlu_out and another being read by gw_dma never
meet in one bank. gw_nlu_seq reserves a slot for every ELEM and OUT command
before it issues the read, sizes the command so that its output (each row
rounded up to whole words) fits the slot, and frees the slot at the write
request's ``src_done``. The write request has the command's rows, the output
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

Stores
------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Implementation
   * - Table sets
     - 2 × 256 entries × 37 bits, 16 read ports
     - One 1R1W register file per lane, each holding both sets, because
       sixteen 256-way read multiplexers of 37 bits in flops would cost more
       than the copies.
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
     - 8 slots × 64 words × 32 bytes
     - One single-port RAM per slot behind gw_ram_sp.

The maximum, the sum and the reciprocal of a slot are kept in separate stores
because each has its own writer: MAX beats at the slot stage, SUM beats after
the adder tree, and the reciprocal results. Register files are instances of
``gw_ram_rf``, whose read data is valid in the cycle after the read. A read of
the word written in the same cycle returns the old word, and the datapath
forwards around it. With ``GW_ASAP7_MACROS`` defined, arrays of at least
1,024 bits map onto the ``fakeregfile_128x64``, ``fakeregfile_64x64`` or
``fakeregfile_32x46`` macro that covers them in the least area: four
128 × 64 macros per table copy, one 64 × 64 per sum bank and two 32 × 46 per
reciprocal bank. Smaller arrays stay in flops.
