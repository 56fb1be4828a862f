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
   * - Vector slots
     - 2 × 512 slots of maximum and sum
     - One 1R1W register file per lane, slot j in bank j mod 16.
   * - Output buffer
     - 8 slots × 64 words × 32 bytes
     - One single-port RAM per slot behind gw_ram_sp.
