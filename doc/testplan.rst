Test plan
=========

Grasswren-CNN is verified at the top level by one class-based testbench that
drives ``gw_top`` through its flat ports. Expected tensors and records come
from the transaction-level reference model, which the case generator runs on
each case file, or, for the directed tests, from the testbench itself on
layers whose outputs follow from the parameter records alone. Every run starts
from a random initial state with assertions on and the bound checkers
compiled in. The testbench, its checks and the stimulus format are described
in the testbench document. Unit testbenches, formal proofs and mutants are
described below.

A case passes when every expected record matched, every expected output byte
was written exactly once with its value, no byte outside the outputs changed,
no protocol check or assertion failed and the watchdog did not fire.

Features
--------

Case names refer to the files in ``dv/tests/cases``. Names starting with
``dir_`` are directed tests of the testbench, run on several seeds. The AXI
monitor, the scoreboard and the interrupt checks run in every case, so the
table names only the cases that aim at a feature.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Tests
   * - Register reset values, unlisted addresses, strobes, read-only and
       clear-on-write registers, ``CYCLE``
     - ``dir_regs``
   * - Access in the first cycle after reset
     - ``dir_regs``, ``dir_reset_mid``, every case (ID read at the start)
   * - Push checks 3 to 9 in check order
     - ``push_checks``, ``push_empty_output``, ``push_in_place``,
       ``dir_push_refusals``
   * - A descriptor that fails two checks is refused by the lower one,
       ranges that only touch are accepted, and a partial depthwise group
       counts a whole blob and 256 bytes of records
     - ``push_check_order``
   * - An input, output, weight blob or parameter table that ends on byte
       0xFFFF_FFFF is accepted and runs
     - ``push_top_input``, ``push_top_output``, ``push_top_weights``,
       ``push_top_params``
   * - Check 1 (error held or draining), ``ERR_LAYER`` and ``ERR_ADDR``
       zero after an idle abort, two error bits cleared one at a time
     - ``dir_push_refusals``, ``abort_idle``
   * - Check 2 and the eight completion slots
     - ``dir_push_refusals``, ``conv3x3_queue_full``
   * - 3×3 arithmetic, accumulation over many chunks
     - ``conv3x3_random_s101`` to ``s106``, ``conv3x3_cin1024``,
       ``conv3x3_cin1024_maxmag``, ``conv3x3_maxmag``, ``conv3x3_groups64``
   * - Terms that cancel, rounding ties, shifts 0 and 31, saturation, clamps
     - ``conv3x3_cancel``, ``conv3x3_round_ties``, ``conv3x3_shift0``,
       ``conv3x3_shift31``, ``conv3x3_saturate``, ``conv3x3_clamp``
   * - Ties next to -128 and 127, where the rounding direction decides the
       saturation count
     - ``conv3x3_tie_saturation``
   * - Ties, cancelling terms and maximum-magnitude weights on the largest
       input difference in depthwise and 1×1 layers
     - ``ties_dw_1x1``, ``cancel_maxmag_dw_1x1``
   * - 1×1 layers, partial chunks, stride 2
     - ``conv1x1_basic``, ``conv1x1_cin1024``, ``conv1x1_stride2``,
       ``conv1x1_single_pass_groups``
   * - Depthwise layers and partial groups
     - ``dw_c5``, ``dw_c20``, ``dw_odd_width``, ``dw_single_pass_groups``,
       ``dw_channel_counts`` (1, 49 and 1,000 channels), ``dw_c21_interleaved``,
       ``dw_nopad`` (no padding at both strides and with pooling), ``dir_flat``
   * - Stride 2 on odd widths whose last written column reads the right
       padding, also under pooling, and stride 2 layers that leave the last
       column or the right padding unread
     - ``stride2_odd_right_pad``, ``stride2_dw_odd_right_pad``,
       ``stride2_pool_odd_right_pad``, ``stride2_even_nopad``,
       ``stride2_narrow_right_pad``
   * - Padding on small maps and the widest map
     - ``conv3x3_map1x1_pad``, ``conv3x3_width512``, ``map_extremes``
       (512 wide in depthwise and 1×1, 511 wide at stride 2, 512 tall)
   * - Pooling, odd last row and column dropped
     - ``pool_conv3x3``, ``pool_1x1``, ``pool_dw``, ``pool_stride2``
   * - Unaligned bases and pitches, interleaved layouts
     - ``conv3x3_unaligned_pitch``, ``conv3x3_unaligned_blob``,
       ``conv3x3_interleaved``, ``unaligned_pitch_modes`` (depthwise, 1×1,
       stride 2, pitches below 16), ``dir_flat``
   * - Accumulator wrap on odd pixel counts
     - ``conv3x3_out7x7``, ``conv3x3_out10x5``
   * - Parameter hand-over at group changes of single-pass layers
     - ``conv3x3_single_pass_groups``, ``conv1x1_single_pass_groups``,
       ``dw_single_pass_groups``
   * - Illegal weight codes, including positions past C
     - ``err_weight_code_next``, ``err_weight_code_padding``, ``dir_flat``,
       ``wcode_illegal_kinds`` (exponents 5 and 7, also with magnitude 0,
       magnitudes 2 and 4, reserved bit, a depthwise lane past C)
   * - Malformed parameter records
     - ``err_param_malformed``, ``err_param_bounds``, ``dir_flat``,
       ``record_fault_kinds`` (every malformed field, one layer each)
   * - SLVERR and DECERR on reads and writes, ``ERR_ADDR``
     - ``err_slverr_read``, ``err_slverr_weights``, ``err_slverr_last_write``,
       ``err_decerr_read_next``, ``err_decerr_last_write``, ``dir_flat``
   * - ``ERR_ADDR`` equal to the address of the only burst that got an error
       response: a read SLVERR on input bytes that end one row and start the
       next at an unaligned base, a read DECERR inside a weight blob at an
       unaligned base, a write SLVERR on output bytes across a row end at an
       unaligned base, and a write DECERR inside a row of a pitched depthwise
       output. Each case also requires exactly one error burst.
     - ``err_addr_read_slverr``, ``err_addr_read_decerr``,
       ``err_addr_write_slverr``, ``err_addr_write_decerr``
   * - ``ERR_STATUS`` after a drain holds the bit of the failing cause and no
       other bit, except ``ABORT`` when an abort was written in the same
       segment, because that abort can find no layer left.
       ``ERR_LAYER`` holds the tag and cause, and ``ERR_ADDR`` is one of the
       segment's error bursts, or that burst when it is the only one.
     - every case and random segment with an error or abort, ``dir_flat``,
       ``dir_abort_write``
   * - Error charged to the oldest failing layer, later layers cancelled
     - ``err_oldest_wins``, ``err_weight_code_next``, ``dir_flat``,
       ``oldest_abort_over_younger_error`` (an abort of the oldest layer after
       a younger layer's illegal code)
   * - Abort while idle, while reads are outstanding and inside a write
       burst. ``abort_write_burst`` and ``abort_write_burst_late`` write the
       abort at a fixed cycle, which falls inside a write burst at the
       current timing.
     - ``abort_idle``, ``dir_push_refusals``, ``abort_chain_consumer``,
       ``abort_dw_interleaved``, ``dir_abort_write``, ``push_after_abort``,
       ``chain_abort_in_burst``, ``cancel_abort_write``,
       ``abort_write_burst``, ``abort_write_burst_late``
   * - Abort that meets the completion of a layer: written in each cycle of a
       seven-cycle window around the OK record of the only layer, and of the
       first of two layers, at fixed read and write latencies of 50 cycles and
       no stalls. Either outcome that the specification allows is accepted,
       the block must end idle with ``STATUS`` zero, and a layer pushed after
       the wait for idle must complete. A timing change can move the window
       away from the completion, which the case then no longer reaches.
     - ``abort_complete_one_852`` to ``_858``, ``abort_complete_two_800`` to
       ``_806``, unit sequencer tests 33 and 34
   * - Abort inside a write burst of a chained pair, and layers pushed after
       the abort and checked byte for byte
     - ``chain_abort_in_burst``, ``push_after_abort``
   * - Reset during traffic with the interconnect reset alongside
     - ``dir_reset_mid``, ``chain_reset_mid``
   * - No transfer taken in reset: the reset starts in the wait states of a
       push, and the push access, a write to ``IRQ_ENABLE`` and random AXI
       valids and readies are held through it
     - ``dir_reset_mid``
   * - An error or abort inside a chain: a failing consumer whose producer
       completes intact, a failing layer queued between a producer and its
       consumer, a failing producer of a concatenated tensor
     - ``err_chain_consumer_read``, ``err_chain_consumer_weight``,
       ``err_chain_between_write``, ``err_chain_concat_param``,
       ``abort_chain_consumer``, random runs (chain error, chain abort and
       chain reset segments)
   * - A failing producer whose output a queued layer reads, the error of an
       older producer arriving after its consumer's
     - random runs (chain error segments)
   * - Cancelled consumers that have read the output of a failed or aborted
       producer. The producer fails on a read SLVERR of its last weight
       block, on an illegal code in its last weight block, on a write SLVERR
       of its last output row, or by an abort inside its write bursts. One or
       two consumers follow it, 3×3 and 1×1, directly or through each other.
       Each case checks one record per layer in push order, the interrupt and
       error registers, that no byte outside the failed and cancelled
       outputs changes, and a layer pushed after the clear against the
       model, in three cases written over a cancelled consumer's output.
     - ``cancel_read_slverr_3x3``, ``cancel_read_slverr_two``,
       ``cancel_weight_code_1x1``, ``cancel_weight_code_two``,
       ``cancel_write_slverr_compute``, ``cancel_abort_write``,
       ``cancel_abort_write_two``
   * - Layers pushed after an abort in mid-layer or inside a write burst,
       reading and writing the tensors of the aborted layers
     - random runs (resume segments)
   * - Saturation counts of failed and cancelled layers, against bounds
       (see "Failed and cancelled layers")
     - every error and abort case, random runs, ``dir_flat``,
       ``dir_abort_write``, ``dir_push_after_error``
   * - Chained layers, reads that wait for acknowledged writes
     - ``conv3x3_chain``, ``conv3x3_chain_last_slot``, ``conv3x3_queue_full``
   * - Writes that wait for an older layer's reads
     - ``conv3x3_chain_pingpong``
   * - A weight blob or parameter table that an earlier layer writes is read
       after that layer completes
     - ``hazard_weights_from_output``, ``hazard_params_from_output``
   * - Writes over an earlier layer's last weight block and records wait for
       its reads, and writes over its output wait for it to complete, also
       when a matched reader follows
     - ``hazard_write_over_blob``, ``hazard_write_over_output``,
       ``hazard_two_writers_reader``
   * - No new burst and no strobed byte of the failing or a later layer from
       eight cycles after the first error response
     - ``dir_flat`` (seeds with a bus error), ``dir_abort_write`` (after an
       abort)
   * - Inputs that are a 16-channel slice of an earlier output, or that two
       earlier layers write in channel halves
     - ``conv3x3_slice_input``, ``conv3x3_concat_input``,
       ``conv3x3_concat_interleaved``, ``conv3x3_partial_produced_input``,
       ``conv3x3_concat_slot_reuse``, ``perf_concat_gap``
   * - Reads of an earlier output through a view that is not matched to it
     - ``conv3x3_unmatched_overlap``
   * - A push as early as the block allows after an error is cleared, with
       16 reads and 8 writes outstanding when the error arrived
     - ``dir_push_after_error``
   * - Interrupt levels and enables
     - every case, ``dir_push_refusals`` (``irq_error`` on a malformed push),
       ``dir_flat`` (random enables)
   * - AXI protocol, outstanding limits, 4 KiB rule, W bursts in AW order
     - every case
   * - No AR or AW handshake waits for an R or W handshake, against a
       subordinate that takes an address only while its response channel is
       free and data only for an accepted address (``+dependent_ready``)
     - ``axi_dependent_ready``
   * - W data does not wait for the AW handshake, against a subordinate that
       raises AWREADY only while WVALID is high or once beats of the burst
       were taken (``+aw_waits_w``). W bursts follow AW order, no W beat
       comes before its AWVALID and W runs at most one burst ahead of the
       AW handshakes
     - ``axi_aw_waits_w``, ``axi_aw_waits_w_outstanding`` (several write
       bursts outstanding under stalls), ``reduced/reduced_axi_aw_waits_w``,
       and ``rand_sN`` for N a multiple of 4
   * - Reads touch only 16-byte words that hold a byte of an input, weight
       blob or parameter table (``+read_words_check``)
     - ``read_words_only``
   * - No output byte written twice, no byte outside the outputs written
     - every case
   * - Constrained-random layers and sequences: every descriptor field,
       layouts, alignments, weight and record corners, malformed pushes, queue
       full, exact, concatenated and sliced chains, errors, aborts and resets
       in traffic and inside chains, layers run again after an abort
     - ``rand_s1`` to ``rand_s64`` (``make soak`` for more seeds)
   * - Random draws at the edges of the specification: input row and
       channel pitches below the row length and down to zero, maps of 73 to
       512 rows, odd maps under stride 2 with right padding, odd convolution
       outputs under pooling, chains of eight to ten layers that fill every
       queue slot (eight before a reset), tensors placed downwards from the
       top of the address space, the first ending on byte 0xFFFF_FFFF, and
       error bytes at the first and the last byte of an input, weight blob,
       parameter table or output
     - ``rand_s1`` to ``rand_s64``, ``make soak``
   * - The random layers and sequences on the reduced build of four lanes
     - ``make soak SOAK_CONFIG=reduced``, not part of CI
   * - The 40 accuracy layers with scales fitted to four terms, bit-exact
       against the model
     - ``accuracy/acc01`` to ``acc40`` (``dv/run_tests.py --accuracy``)
   * - The reduced build of four lanes: groups of four, 288-byte and 72-byte
       blocks, 64-byte parameter groups, checks 4, 5 and 9, every kernel,
       stride 2, pooling, errors and abort, inputs matched at a channel
       offset of 4 and 8
     - ``reduced/reduced_*``, run only against the reduced build

Corner cases
------------

The specification names six corner cases. Each is run by the cases below, and
those that the descriptor or the bus shows are also cover bins.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Corner case
     - Cases
     - Cover bin
   * - Stride 2 on an odd width with right padding
     - ``stride2_odd_right_pad``, ``stride2_dw_odd_right_pad``,
       ``stride2_pool_odd_right_pad``, ``dw_channel_counts``,
       ``dw_c21_interleaved``, ``unaligned_pitch_modes``, ``read_words_only``
     - ``layer_cg.odd_right_pad_cp``
   * - Terms that cancel to zero and maximum-magnitude weights
     - ``conv3x3_cancel``, ``conv3x3_maxmag``, ``conv3x3_cin1024_maxmag``,
       ``cancel_maxmag_dw_1x1``
     - not sampled
   * - Exact ±0.5 rounding ties
     - ``conv3x3_round_ties``, ``ties_dw_1x1``, ``conv3x3_tie_saturation``
     - not sampled
   * - Depthwise channel counts that are not a multiple of 16
     - ``dw_c5``, ``dw_c20``, ``dw_channel_counts``, ``dw_c21_interleaved``,
       ``dw_nopad``, ``stride2_pool_odd_right_pad``
     - ``layer_cg.partial_group_cp``
   * - Unaligned rows with a pitch that is not a multiple of 16
     - ``conv3x3_unaligned_pitch``, ``unaligned_pitch_modes``,
       ``dw_channel_counts``, ``stride2_pool_odd_right_pad``
     - ``layer_cg.in_unaligned_rows_cp``, ``layer_cg.out_unaligned_rows_cp``
   * - Abort during a write burst
     - ``push_after_abort``, ``chain_abort_in_burst``, ``cancel_abort_write``,
       ``cancel_abort_write_two``, ``abort_write_burst``,
       ``abort_write_burst_late``
     - ``event_cg`` kind 2

A stride 2 layer reads its right padding only when the window of its last
written column reaches column W. For an odd W this needs padding on the left
as well, because without it the last window ends on column W - 1. The layers
of ``stride2_narrow_right_pad`` at widths 3 and 9 and the 511-wide layer of
``map_extremes`` are of that kind and leave their right padding unread. Under
pooling the last column must also survive the pooling, which for W odd and
padding on both sides needs (W + 1) / 2 to be even.

Only depthwise layers can have a partial group, because push check 5
refuses a 3×3 or 1×1 layer whose Co is not a multiple of 16. The partial group
bin is therefore the depthwise corner case.

Ties, cancelling terms and maximum-magnitude weights are properties of the
data, so no covergroup samples them. A tie needs the accumulator, which only
the model computes. The generator writes the count of ties of each sign into
a comment of the stimulus file and fails a case with ``require_ties`` that
lacks ties of either sign. The weight codes are in the testbench's memory, but
the sampling hooks receive only the descriptor words, so cancelling and
maximum-magnitude codes are named by the cases' weight patterns (``cancel``,
``max``, ``max_positive``) and not counted.

Row-interleaved inputs
~~~~~~~~~~~~~~~~~~~~~~

In an input whose channel pitch equals its width, one input row of
consecutive channels is a single contiguous range of bytes, which a fetch can
read as one request. The cases below aim at such inputs. Each is checked byte
for byte against the model at read and write latency of 30 to 150 cycles
(50 to 300 in ``interleaved_in_abort`` and ``interleaved_in_reset``) and a
stall probability of 10%.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Layers and placement
   * - ``interleaved_in_dw_c24``
     - depthwise, 24 channels, so the second group's row is 8 channels long
   * - ``interleaved_in_dw_stride2_odd``
     - depthwise at stride 2 on widths 23 and 9 with right padding, the first
       without left padding, the second at a base 5 bytes past a 16-byte
       boundary
   * - ``interleaved_in_dw_w37_offset``
     - depthwise, width 37, 32 channels, base 3 bytes past a 16-byte boundary
   * - ``interleaved_in_not_dense``
     - depthwise and 3×3 with the channel pitch equal to the width and a row
       pitch 40 and 7 bytes above the channels' span
   * - ``interleaved_in_overlapped``
     - depthwise with the channel pitch equal to the width and row pitches
       of three widths and of zero, so that rows of different channels share
       bytes
   * - ``interleaved_in_conv3x3_c20``
     - 3×3, 20 input channels in five chunks, 32 output channels
   * - ``interleaved_in_conv1x1_stride2``
     - 1×1 at stride 2 on odd and even maps, the second at an unaligned base
   * - ``interleaved_in_width1_c400``
     - width 1 with a channel pitch of 1, a 1×1 layer of 400 channels and a
       depthwise layer of 300
   * - ``interleaved_in_dw_wide``
     - depthwise, width 301, 40 channels, unaligned base, input lines of
       4,800 store words, so the activation ring wraps
   * - ``interleaved_in_pool``
     - pooling after depthwise at stride 1 and after 3×3 at stride 2
   * - ``interleaved_in_chain_3x3_dw``
     - a 3×3 layer writes three groups of a row-interleaved output that a
       depthwise layer reads while the 3×3 layer still writes it
   * - ``interleaved_in_chain_1x1_dw``
     - the same with a 1×1 producer, an output base 5 bytes past a 16-byte
       boundary and a depthwise consumer at stride 2
   * - ``interleaved_in_concat_dw``
     - a 3×3 and a 1×1 layer write channels 0 to 15 and 16 to 31 of one
       tensor, which a depthwise layer reads whole
   * - ``interleaved_in_concat_partial``
     - a depthwise reader of 40 channels, of which a 3×3 layer writes 0 to 15,
       a depthwise layer 16 to 23 and memory holds the rest
   * - ``interleaved_in_concat_overwrite``
     - a depthwise layer writes channels 0 to 7 over a 3×3 layer's output, so
       the reader's first group takes its channels from two producers
   * - ``interleaved_in_abort``
     - abort 3,000 cycles after the last push, while the first of two
       depthwise layers reads its input
   * - ``interleaved_in_reset``
     - reset 2,500 cycles after the push of a depthwise layer, then a second
       depthwise layer that must complete
   * - ``interleaved_in_read_slverr``
     - SLVERR on one input byte in the middle of a channel's row, away from
       the words that the row shares with the neighbouring channels, so that
       exactly one burst fails
   * - ``reduced/reduced_interleaved_in_dw_c22``
     - four lanes, depthwise, 22 channels
   * - ``reduced/reduced_interleaved_in_chain``
     - four lanes, a 3×3 layer writes three groups of a row-interleaved output
       that a depthwise layer reads while it is written

Failed and cancelled layers
---------------------------

When a layer fails, the testbench checks the specification's drain rules on
top of the records. When the failing layer's record is read and every later
accepted layer is to be cancelled, no AXI transaction may be outstanding and
``STATUS.DRAINING`` must be clear. After an abort from the stimulus file, no
read or write address may be raised as a new request more than eight cycles
after the ``CTRL`` write, because every accepted layer is then aborted or
cancelled. Every byte that a failed or cancelled layer may write lies in its
output rows, so a write into the pitch gaps of its tensor fails the test. The
outputs of layers that completed before the failure are compared once their
segment is idle, before a later segment can write the same tensor again.

After a chain is aborted, the random runs clear ``ERR_STATUS`` and push the
same chain again with new tags, weight blobs and parameter tables, and
sometimes one more independent layer. The new layers read and write the
tensors that the aborted layers were using, so a consumer that read its
producer's output too early would see the values left by the abort. Their
outputs are compared byte for byte with the model at the end of the run.

The saturation count of a failed or cancelled layer is not checked exactly,
because the specification does not give it exactly. Its section "Completion
records and interrupts" says that the counts of these layers cover what ran
before the drain and depend on timing. Its section "Arithmetic" fixes the
outputs that can count, but nothing states whether an output taken from a
partial accumulator at the drain is counted. The testbench therefore checks
two bounds:

* It must be zero when ``REC_BUSY`` is zero, because no beat of the layer
  entered the array.
* It must not exceed the count of the layer's full run, computed by the model
  as if every earlier layer of its segment had written its whole output. An
  output channel with an illegal code in its own lane of any weight block,
  or with a malformed record, may count every output position (Ho·Wo, or
  4·Ho·Wo with pooling), because the specification gives no value for its
  outputs. A code of lane l weighs only output channel l of its group, so
  the other channels of the group keep their full-run count.

The second bound rests on two assumptions that the specification neither
states nor rules out. A counted output is taken to hold its full-run value,
so an output counted from a partial accumulator could exceed the bound. A
consumer is taken to finish no output from bytes whose write got an error
response, which the memory model leaves unchanged. Read data that gets an
error response is still the memory's data and adds no assumption. A record
that breaks only this bound must be judged against these two points before
it is reported as a design fault.

The directed tests ``flat``, ``abort_write`` and ``push_after_error`` check
the same bounds without either assumption. Their inputs hold only the zero
point, so a partial accumulator equals the whole one, and no layer reads
another layer's output. Their bound is the full-run count, with every
output position counted for the channel of a planted illegal code or
malformed record.

The random runs give the bound in the count field of the failed layer's
``record`` line and the full-run count in ``record_abort``. The generated
error cases use records that saturate no output, so their bound is zero
apart from the output positions of the channels of an illegal code or a
malformed record. The generator gives a cancelled layer that reads a failed
layer's output the bound of its run on that layer's whole output.

Performance targets
-------------------

The targets are the specification's. Each case runs under its stated memory
conditions and prints its figures as ``PERF`` lines. ``dv/run_tests.py --perf``
runs only these cases.

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Case
     - Layers
     - Target
   * - ``perf_conv3x3_56x56``
     - 3×3 stride 1, 56×56, 64 to 64 channels
     - utilization at least 0.90
   * - ``perf_dw_56x56``
     - depthwise 3×3, 56×56, 64 channels
     - utilization at least 0.80
   * - ``perf_dw_56x56_interleaved``
     - depthwise 3×3, 56×56, 64 channels, output row-interleaved (channel
       pitch 56, row pitch 3,584)
     - utilization at least 0.80
   * - ``perf_dw_56x56_interleaved_input``
     - depthwise 3×3, 56×56, 64 channels, input row-interleaved (channel
       pitch 56, row pitch 3,584), output planar
     - utilization at least 0.80
   * - ``perf_dw_56x56_rd300``
     - depthwise 3×3, 56×56, 64 channels, every read latency 300 cycles
     - a measurement at the worst latency of the range, checked against 0.80
   * - ``perf_back_to_back``
     - two independent 3×3 56×56 layers
     - gap at most 64 cycles
   * - ``perf_chain_56x56``
     - two chained 3×3 56×56 layers
     - gap at most 64 cycles
   * - ``perf_dw_back_to_back``
     - two independent depthwise 56×56 layers
     - gap at most 64 cycles
   * - ``perf_param_gap_1x1``
     - two 1×1 layers with eight single-chunk groups each
     - gap at most 64 cycles

Cover points
------------

The testbench samples these covergroups. They are collected with
``dv/run_tests.py --coverage`` and read from the merged coverage data, because
``get_coverage()`` returns zero in Verilator. ``make coverage`` prints the hit
bins of every covergroup out of its declared bins and fails unless every
declared bin is hit. The random runs of ``make test`` (``rand_s*``) are meant
to hit every bin on their own, and the column on the right names the cases
that aim at a bin as well.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Covergroup
     - Cover points and bins
     - Hit by
   * - ``layer_cg``, at every accepted push
     - kernel (3×3, 1×1, depthwise), stride (1, 2), pooling (off, on),
       padding (none, some, all), width (1, 2 to 15, 16 to 63, 64 to 511,
       512), odd width, height (1, 2 to 15, 16 to 512), input channels (1, 2
       to 3, 4, 5 to 35, 36, 37 to 1023, 1024), output-channel groups (1, 2 to
       63, 64), partial group, dense input and output, 16-byte aligned input
       and output base, the seven possible pairs of kernel and padding.
       Crosses of kernel with stride and of kernel with pooling, six bins
       each, and of stride with odd width, four bins. One bin each for a
       stride 2 layer on an odd width whose last written column reads the
       right padding (``odd_right_pad_cp``), and for an input and an output
       whose base is not 16-byte aligned and whose row pitch is not a
       multiple of 16 (``in_unaligned_rows_cp``, ``out_unaligned_rows_cp``).
     - random runs, the layer cases, ``dir_flat``
   * - ``push_cg``, at every push
     - check code 0 to 9, slots in use before the push 0 to 8
     - random runs (malformed, queue-full and idle-abort segments),
       ``dir_push_refusals``, ``push_checks``, ``push_check_order``,
       ``conv3x3_queue_full``
   * - ``record_cg``, at every record
     - cause 0 to 6, saturation count zero or not
     - random runs (error and abort segments), ``dir_flat``, the error and
       abort cases
   * - ``read_cg``, at every AR handshake
     - burst length (1, 2 to 31, 32), reads outstanding (1, 2 to 8, 9 to 15,
       16), burst ending on a 4 KiB boundary or not
     - random runs, most layer cases
   * - ``write_cg``, at every AW handshake
     - burst length (1, 2 to 63, 64), writes outstanding (1, 2 to 7, 8),
       burst ending on a 4 KiB boundary or not
     - random runs (64 beats from the dense 32-row outputs), most layer cases
   * - ``strobe_cg``, at every W beat
     - no strobe, partial strobe, full strobe
     - random runs, unaligned cases, abort and error cases
   * - ``response_cg``, at every last R beat and B response
     - OKAY, SLVERR, DECERR
     - random runs (error segments), ``dir_flat``, the error cases
   * - ``event_cg``, at an abort or a reset from the stimulus or a directed
       test
     - abort while idle, while reading, inside a write burst, reset in
       traffic, abort on a quiet bus with slots taken
     - random runs (abort, idle-abort and reset segments), the abort cases,
       ``dir_reset_mid``

In the merged data an array bin is numbered from zero, so ``refused[0]`` to
``refused[8]`` are check codes 1 to 9, and ``depth[N]`` is N slots in use.
Slots in use are the testbench's count of accepted layers whose records it
has not yet popped, taken before the push, so eight slots go with a refusal
by check 2.

The event bins describe the bus when the ``CTRL`` write starts, as the AXI
monitor sees it. An abort counts as inside a write burst when a burst has
sent some but not all of its beats, as while reading when a read burst is
outstanding. When no AXI transaction is outstanding, it counts as idle if
every accepted layer's record has been popped, and as an abort on a quiet bus
with slots taken (``kind[4]``) otherwise. That bin holds aborts that find a
layer in flight between its bursts as well as aborts that find only unread
records, because the testbench's slot count cannot tell the two apart. An
abort while only B responses are outstanding is not sampled. No bin is an
abort while the array computes, because the array's state is not visible at
the ports and the model is not timed. ``dir_abort_write`` samples its abort
after the monitor has counted the W beat it waited for, so the abort is
classified by the handshakes of that edge. A reset counts when a layer is
pending or an AXI transaction is outstanding.

A coverage build of ``dir_abort_write`` seeds 1 to 10 counted the abort
inside a write burst on seeds 2 to 10. Seed 1 found no burst in progress
after its wait and sampled nothing. In the same run ``abort_idle``,
``oldest_abort_over_younger_error`` and ``abort_complete_one_856`` to
``_858`` reached the bin with slots taken, and ``dir_push_refusals`` seed 1
the idle bin.

Before the bin of an abort on a quiet bus with slots taken was declared, a
coverage run of 84 cases hit all 121 declared bins, and the 82 of them
other than ``rand_s1`` and ``rand_s2`` hit every bin on their own. The run held
every case named in this section and in the corner-case table, the
``abort_complete`` cases, and seeds of the directed tests: 1, 2 and 10 to 12
of ``dir_flat``, 1 to 3 and 10 of ``dir_abort_write``, 1 and 10 of
``dir_reset_mid``, and 1 of ``dir_push_refusals`` and
``dir_push_after_error``. For the bins that few cases reach, the table names
the cases that reached them, leaving out the random runs and ``dir_flat``.
Layer bins were also computed from the descriptors of every case file, which
found no further case for them. Bus and event bins were measured only on the
cases of the run.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bin
     - Cases
   * - width 1, height 1
     - ``conv3x3_map1x1_pad``, with width 1 also ``conv1x1_width1_c400`` and
       ``hazard_params_from_output``
   * - width 64 to 511
     - ``map_extremes``
   * - input channels 1
     - ``dw_channel_counts``, ``dir_push_refusals``
   * - input channels 2 to 3
     - ``conv3x3_shift0``, ``conv3x3_random_s103``, ``dir_push_refusals``,
       ``dir_abort_write`` (seed 2)
   * - input channels 36
     - ``conv1x1_single_pass_groups``
   * - input channels 1024
     - ``conv1x1_cin1024``, ``conv3x3_cin1024``, ``conv3x3_cin1024_maxmag``
   * - 64 output-channel groups
     - ``conv3x3_groups64``
   * - 3×3 without padding
     - ``stride2_even_nopad``, ``push_empty_output``, ``conv3x3_random_s102``,
       ``dir_abort_write`` (seed 1)
   * - depthwise without padding
     - ``dw_nopad``, ``dir_reset_mid`` (seed 10)
   * - ``odd_right_pad_cp``
     - the cases of the corner-case table
   * - check code 1
     - ``dir_push_refusals``, ``dir_push_after_error``
   * - check code 2, eight slots in use
     - ``conv3x3_queue_full``, ``dir_push_refusals``
   * - write burst of 64 beats
     - ``abort_write_burst``, ``abort_write_burst_late``, ``map_extremes``
   * - W beat with no strobe
     - ``abort_write_burst``, ``abort_write_burst_late``,
       ``push_after_abort``, ``chain_abort_in_burst``,
       ``cancel_abort_write_two``, ``dir_abort_write``
   * - abort while idle
     - ``dir_push_refusals``
   * - abort on a quiet bus with slots taken
     - ``abort_idle``, ``oldest_abort_over_younger_error``,
       ``abort_complete_one_856`` to ``_858``
   * - abort while reading
     - ``abort_chain_consumer``, ``abort_dw_interleaved``
   * - abort inside a write burst
     - ``abort_write_burst``, ``abort_write_burst_late``,
       ``push_after_abort``, ``chain_abort_in_burst``, ``cancel_abort_write``,
       ``cancel_abort_write_two``, ``dir_abort_write`` (seeds 2 to 10)
   * - reset in traffic
     - ``chain_reset_mid``, ``dir_reset_mid``

Verilator ignores ``binsof``, so a cross cannot exclude bins. Pairs that the
specification makes impossible are therefore left out by sampling one
combined value with a bin for each possible pair instead of a cross. Only
kernel with padding needs this. A 1×1 layer with some or all padding is
refused by push check 6, so it never reaches ``layer_cg``, and those two pairs
are not declared. The corner-case bins are single bins for the same reason.

Known failures
--------------

A case that fails stays in the suite and is listed in
``dv/known_failures.txt`` with its reason until it passes. The runner reports
such a case as XFAIL and does not fail the run for it, and reports a listed
case that passes as XPASS so that the line can be removed.

Unit testbenches
----------------

Each unit testbench is self-checking against a model written in the
testbench, runs on fixed seeds with assertions on, and is a make target.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - What it covers
   * - ``unit-csr``
     - register reset values, every push check code, slot exhaustion, record
       FIFO, interrupts, abort with and without pending layers, reset during a
       push
   * - ``unit-dma``
     - realignment for every base offset, dense and pitched rows, row
       merging, 4 KiB splits, outstanding limits, write strobes, squash in a
       write burst, SLVERR and DECERR, short rows on page boundaries, write
       throughput
   * - ``unit-act_buf``
     - windows in all modes and strides, padding on every side, partial
       chunks, widths 1 to 512, flush and reset with segments in flight, beat
       rate
   * - ``unit-datapath``
     - weight store, multiple generators and shift-add array against the
       weight formula, illegal codes, maximum-magnitude and cancelling terms
   * - ``unit-acc_buf``
     - 1, 2, 3, odd and up to 1,024 pixels, 1 to 5 passes, random gaps,
       bypass, accumulators at the 32-bit bound
   * - ``unit-post``
     - requant, rounding ties, shifts 0 and 31, clamp, saturation count,
       pooling, partial channel counts, buffer read-back
   * - ``unit-seq``
     - planner, segment fields, store addressing, hazard order, error and
       abort sequencing, with the other units modelled. Tests 23 to 28 cover
       matched inputs: a planar concatenation with a slice reader across both
       producers, a row-interleaved concatenation with channels no producer
       writes, a contained slice beside a slice offset by 8 channels that must
       wait, a write error of the second producer while the reader waits on
       it, a producer slot reused while the reader holds a lookup naming it,
       and a slice past a row-interleaved producer whose row pitch leaves no
       room for the extra channels, which must wait, beside one past a dense
       planar producer, which matches. Tests 29 to 31 sweep the last output
       slot from one row to a full slot (16 rows, 8 with pooling) for
       depthwise and 3×3 layers into planar and row-interleaved outputs. They
       check the planned slot rows and words against the rule in the
       architecture, that every channel-mode write request is one whole slot,
       and that every row-mode request is one row of all the slot's channels

Formal proofs
-------------

``make formal`` runs SymbiYosys on two harnesses that build a legal
environment from free inputs. The gw_dma harness proves that every R beat
belongs to an outstanding burst, that the outstanding counts stay within 16
reads and 8 writes, that the bursts of a request add up to its beats, that
WLAST and the strobed byte count match each request, that every W beat
strobes exactly the byte lanes of its row, and that no burst crosses 4 KiB. It also proves that every output buffer read of a write request is at
the bank and word of its row and column, so that a request across banks reads
row i from bank ``src`` + i, and that ``src_done`` comes only after the last
read of its request has been issued. The gw_csr harness proves that records come in push
order, one per accepted descriptor, with PENDING plus RECORDS never above
eight. The gw_dma harness also proves that the count of outstanding write
bursts equals the bursts accepted on AW and not yet answered on B, plus one
while AWVALID is high, and never exceeds eight. Each property also runs as a concurrent assertion in a Verilator
simulation of its harness, with the full request sizes of the simulation
build. The DMA simulation fails when no merged write request across banks
has completed.

In the proofs a read or write request has one or two rows of 1 to 32 bytes, a
pitch below 32 bytes or equal to the row, and a base either low in memory or
within 32 bytes of a 4 KiB boundary. A write request may set ``across``, and
its first bank is then low enough that the bank of its last row exists, as
gw_dma requires. gw_seq also gives such a request a pitch equal to its row,
but the proofs allow any pitch. The DMA model keeps only the cone of the
checks. Each scenario below has a cover task,
which fails when the scenario is not reached within a depth no greater than
that of the proofs listed with it. The squash tasks allow every behaviour of
the plain tasks, so the plain covers hold for them as well.

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - Task
     - Depth
     - Scenario reached within the depth
   * - ``gw_dma`` ``read``
     - 11 steps
     - a two-row request with a burst per row, from acceptance to its last
       stored word (cover ``read_reach``, step 10)
   * - ``gw_dma`` ``read_squash``
     - 12 steps
     - as ``read``, with layers squashed at any time
   * - ``gw_dma`` ``write``
     - 14 steps
     - a write request from acceptance to its done (cover ``write_reach``,
       step 11), and a two-row request across banks from acceptance to its
       done, with separate rows (cover ``across_reach``, step 12) and merged
       (step 13)
   * - ``gw_dma`` ``write_squash``
     - 14 steps
     - as ``write``, with layers squashed at any time
   * - ``gw_dma`` ``write_strobes``
     - 12 steps
     - the strobes of every W beat are the byte lanes of its row, through the
       last W beat of a merged two-row request across banks (cover
       ``write_reach``, step 11)
   * - ``gw_dma`` ``write_bytes``
     - 12 steps
     - the strobed bytes of each request add up to its size, with the same
       cover
   * - ``gw_dma`` ``ar_page``
     - unbounded (PDR)
     - no read burst crosses 4 KiB
   * - ``gw_dma`` ``read_count``
     - unbounded (PDR)
     - gw_dma's count of outstanding read bursts equals the bursts accepted
       on AR and not yet ended by RLAST, plus one while ARVALID is high, never
       exceeds 16, and is zero when ``rd_idle`` is high
   * - ``gw_dma`` ``write_count``
     - unbounded (PDR)
     - the count of outstanding write bursts as above, proved together with
       two invariants that make it inductive: at most eight bursts
       outstanding, and bursts accepted on AW equal those still in W plus
       those awaiting B, with W bursts matched to AWs in order whichever
       handshake comes first
   * - ``gw_csr`` ``order``
     - 26 steps
     - two layers pushed, handed over, completed and popped in order (cover
       ``reach``, step 18)
   * - ``gw_csr`` ``registers``
     - 20 steps
     - as ``order``, with STATUS and REC_INFO reads checked

The bounded tasks do not reach a full queue of outstanding bursts or eight
queued layers. Those states are reached only by the Verilator runs. The
checks that follow each request (bursts, buffer reads and the order of
``done``) run in ``write`` to 14 steps, which reach the done of a merged
request across banks, the form that gw_seq issues. The strobe and byte-count
checks run in their own tasks to 12 steps, which reach every W beat of such a
request but not its done.

Unbounded proofs of the bounded tasks were tried without a result. PDR on
the DMA read and write tasks stayed undecided after 15 minutes. PDR and
k-induction on R-beat ownership, with harness and tracking-queue invariants,
stayed undecided or failed induction within 10 minutes each. k-induction and
PDR on the completion-order harness, with queue-content invariants added,
stayed undecided in runs of 5 to 15 minutes.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults, drawn with ``shuf`` as an
even share per unit with half of them in control logic, and each fault taken
from a fixed list of operators. ``make mutants`` applies each row to a copy of
the tree, checks that slang elaborates the block, and runs the row's test,
with several rows running at a time. A row's test may be followed by make
variables that shorten the run, and such a row is kept only if that shorter
run kills it. Each row's result is printed with its time, split into the build
and the run of its test. A Verilator error in the test's own build
counts as a build error. When other changes have moved a row's line, the row is
applied where its old text is found nearest to the recorded line number. A row
whose old text is gone fails the run and is named, to be dropped and redrawn.
A failing test or a fired watchdog kills the mutant. A build error or a wall-clock time-out does
not. Rows leave the table only when they do not build or their line is gone.
They are then kept in ``dv/mutants/dropped.tsv`` with the reason, and later
draws, which only add rows, never take their lines again. A survivor that no input can
expose is proved equivalent by the script named in
``dv/mutants/equivalent.txt``, which the runner executes. At most two
survivors are waived, in ``dv/mutants/waived.txt`` with their reasons.


Mutant M35 (the channel term of a reader's input span in gw_seq_hazard) was
killed by sequencer unit test 28 until read runs were sized to one read burst.
With the shorter runs the reader in test 28 no longer reaches the producer's
output before the producer completes, so the mutant survived. Unit test 35, a
1×1 reader of a channel slice of a 40-row producer, kills it again.
