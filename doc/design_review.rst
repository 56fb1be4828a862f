Design review
=============

Each row is a failing case that was worked through the plan before the design
or the change was built. Rows 1 to 9 come from the review of the plan before
design work, and rows 10 to 14 from a second reading of the plan against the
requirements. Rows 15 and 16 come from the review of the change that lets a
layer start on the row watermarks of channel slices and concatenated inputs,
rows 17 to 21 from the review of the change to the depthwise output path, and
rows 22 to 28 from the review of the change that lets W data go out without
waiting for AWREADY and reads a tile of a row-interleaved input by rows.

The plan was fixed for every case except where the fix column says otherwise.
The last column names the test or run for the case. Test names are case files
in ``dv/tests/cases`` run by ``make test`` (the ``perf_*`` cases also by
``make perf``), directed tests (``dir_*``, also run by ``make test``), or unit
testbench targets. A figure in a row is from the named target. A row whose
case fails says so, and the case is listed in ``dv/known_failures.txt`` and in
the known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 26 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A single-pass layer with several groups (depthwise 56×56×64) changed
       group while the next group's parameter records were still behind
       activation bursts, so hundreds of pixels used the previous group's
       bias, scale and clamp.
     - high
     - The beat tag names a parameter slot, gw_post holds eight slots, and a
       segment issues only when its slot is loaded.
     - ``conv3x3_single_pass_groups``, ``conv1x1_single_pass_groups``,
       ``dw_single_pass_groups`` (read latency 50 to 300, a different record
       per channel).
   * - 2
     - An illegal weight code in the next layer, fetched while the current
       layer computed, was charged to the current layer, and the next layer
       got no record. A write error on a layer's last burst likewise failed
       the next layer.
     - high
     - Errors are charged to the layer whose request caused them. Earlier
       layers complete normally, later ones are cancelled, and every accepted
       descriptor gets exactly one record.
     - ``err_weight_code_next``, ``err_slverr_last_write``,
       ``err_decerr_last_write``, ``err_oldest_wins``.
   * - 3
     - 3×3 with padding 1 on a 1×1 map with pooling has an empty output. No
       write was issued, the layer never completed, and every later layer
       waited behind it.
     - high
     - An empty output is refused at push (check 7). Completion means last
       beat retired and all issued writes acknowledged.
     - ``push_empty_output`` (every empty case refused with code 7, and a legal
       layer with a 1×1 pooled output).
   * - 4
     - After an R-channel SLVERR with 15 reads of 512 bytes outstanding,
       software cleared the error and pushed, and the old layer's beats and
       responses arrived among the new layer's.
     - high
     - Pushes are refused while draining, and records are written only when
       nothing is outstanding. A reset of the block alone is preceded by an
       abort.
     - ``err_slverr_read`` (error with reads outstanding, the later layer
       cancelled), ``dir_abort_write`` (abort during a write burst),
       ``dir_reset_mid`` (reset in traffic, then an access in the first cycle
       after reset). ``dir_push_after_error`` (16 reads and 8 writes
       outstanding when the error hits, the error cleared and a descriptor
       pushed as soon as the status shows it).
   * - 5
     - On one-port macros with pixels interleaved over macros, a 10×5 output
       put pixel 48's write and pixel 0's read in one macro in the same cycle
       at the pass wrap.
     - medium
     - Pixel-pair words read once and written once per pass, with a one-pair
       write buffer covered by the bypass.
     - ``make unit-acc_buf`` (1, 2, 3, odd and up to 1,024 pixels, random gaps,
       bypass), ``conv3x3_out7x7``, ``conv3x3_out10x5``.
   * - 6
     - Chained 56×56 layers waited for the producer to complete, leaving about
       1,450 idle cycles against 64.
     - medium
     - Per-group row watermarks gate each line read of an exact chain.
     - ``perf_back_to_back`` and ``perf_chain_56x56`` measure the gap
       (``make perf``), ``conv3x3_chain_last_slot`` checks the bytes.
   * - 7
     - Depthwise with a planar input fetched one 56-byte row per burst, which
       kept the array at most about 31% busy.
     - medium
     - Per-channel runs of 512 bytes or more, interleaved across channels,
       with a shorter first run and per-line readiness.
     - ``perf_dw_56x56`` (``make perf``). Fails, listed in the known issues.
   * - 8
     - Depthwise output in two fixed halves left the writer idle at every
       fill and tile boundary, about 69% busy.
     - medium
     - The output buffer is a ring of row-group slots, drained as each
       completes, across tiles and layers.
     - ``perf_dw_56x56`` (``make perf``) fails and is listed in the known
       issues. ``perf_dw_back_to_back`` passes with a gap of 0.
   * - 9
     - Strict activation-first read priority fetched two depthwise tiles
       before the first weight block, so the first beat came at about cycle
       7,000.
     - medium
     - The fetch walker issues in need order, and depthwise weight blocks are
       288 bytes.
     - ``perf_dw_56x56`` (``make perf``) fails and is listed in the known
       issues. ``perf_dw_back_to_back`` passes with a gap of 0.
   * - 10
     - A 3×3 layer whose output lies over its own input, 64 to 64 channels on
       56×56, overwrote the halo row of the next band before it was read. Read
       as a hazard against itself, the layer would wait for its own
       completion and hang.
     - high
     - An output range that overlaps the layer's own input, weight or
       parameter range is refused at push (check 9). The hazard rules look
       only at earlier layers.
     - ``push_in_place`` (refused with code 9), ``conv3x3_chain_pingpong``.
   * - 11
     - Layer N + 1 fails on an illegal weight code, and later a write of layer
       N returns SLVERR. Whether N or N + 1 is the failing layer, and which
       cause the log keeps, was open.
     - high
     - The failing layer is the oldest layer with an error, even when its
       error arrives later. Every younger layer is cancelled and the log is
       written from the failing layer when the drain ends.
     - ``err_oldest_wins``.
   * - 12
     - Two independent 1×1 layers on 14×14 with 32 to 128 channels. With two
       parameter sets, layer B's first records could be fetched only when A's
       last group was issuing, so the array idled for more than 120 cycles.
     - medium
     - gw_post holds eight parameter groups, fetched ahead in need order.
     - ``perf_param_gap_1x1`` (``make perf``). Gap 0.
   * - 13
     - Depthwise 56×56 with 64 channels. Read runs of at least 512 bytes and
       output slots of 14 rows leave a tail at the end of the last tile that
       uses up the margin of the 80% target.
     - medium
     - Partly fixed. Output slots are evened out to 14 rows and written as
       soon as they are complete (rows 17 to 21). Every tile after a layer's
       first starts with full read runs. Only the first tile of a layer starts
       at 2 rows, and runs are not tapered at the end of a layer.
     - ``perf_dw_56x56`` (``make perf``). Fails, listed in the known issues.
   * - 14
     - Two layers write the channel halves of one tensor, and a third reads
       it whole. The row watermarks apply only to an exact chain, so the third
       layer waits for the second to complete, about 1,000 idle cycles.
     - medium
     - A reader whose input is matched to the outputs of older layers gates
       each line on the row watermark of the producer of its channel (rows 15
       and 16).
     - ``perf_concat_gap`` (``make perf``). Gap 0.
   * - 15
     - A reader looks up the producer of its next line (channel 40, producer
       in plan slot 2) and then stalls. The producer completes and is
       released, and slot 2 takes a layer younger than the reader. The stale
       lookup finds the slot allocated and not retiring, so the reader waits
       for a layer that cannot retire before it, and the engine hangs.
     - high
     - The lookup keeps the producer's layer number. A line is gated only
       while the slot is allocated, still holds that layer, and the reader's
       slice entry for it is set (entries are cleared on release). An
       assertion checks that a gating lookup names an allocated layer older
       than the reader.
     - Unit sequencer test 27 (``make unit-seq``) holds the read port on the
       reader's first line until the producer's slot holds a new layer and the
       watermark has moved on. Run on a copy without the two checks, it
       hangs.
   * - 16
     - ``perf_concat_gap``. The second writer computes both of its output
       groups over the whole 28×28 map, so rows 0 to 4 of its last group are
       final only in its last pass. A reader whose first tile holds all 64
       channels waits for that slot to be written and read back, about 1,000
       idle cycles with watermarks alone.
     - medium
     - A 3×3 layer of one output group is planned in blocks of one group of
       input channels. Its tiles are fetched once either way, and the reader
       computes channels 0 to 47 while the last 16 wait on the watermark.
     - ``perf_concat_gap`` (``make perf``). Gap 0 (990 with watermarks
       alone). Unit sequencer test 23 (gap 924 before the change, 0 after,
       also 0 with read and write latency fixed at 50 and at 300).
   * - 17
     - Depthwise 56×56 with 64 channels in planar output, with 16-row slots.
       Each group ends with a short slot (16, 16, 16 and 8 rows), and the
       next group's first full slot waits until the last channel of the slot
       before it has been read, about 500 idle cycles at each group change.
     - medium
     - The planner evens the slots of a band out (``ceil(rows / n)`` rows for
       the ``n`` slots needed at the cap), 14 rows at Ho = 56.
     - ``perf_dw_56x56`` (``make perf``) with the idle cycles split by cause.
       Output-space idle went from 1,448 cycles before the change to 230.
       Fails on utilization, listed in the known issues.
   * - 18
     - The same layer at its start. The ramp slots of 1, 2, 4 and 8 rows give
       64 channel requests of 4 to 28 beats, and with 8 bursts outstanding the
       array waits for space behind them, about 240 cycles with latency drawn
       from 50 to 300, and longer with every write latency at 300.
     - medium
     - Not changed. The ramp is kept because it lets the first rows of a
       layer fit beside the slots of the layer before it. The measured cost
       is within the output-space idle of row 17.
     - ``perf_dw_56x56`` (``make perf``), idle cycles by cause. No case fixes
       the write-response latency at 300 cycles, and
       ``perf_dw_56x56_rd300`` fixes only the read latency.
       ``perf_dw_56x56`` fails on utilization, listed in the known issues.
   * - 19
     - The same layer at its end. Splitting the last slot into smaller pieces
       in channel mode gives 32 bursts of 11 to 18 beats, and every 8 of them
       cost a full response latency, so the tail grows.
     - medium
     - Channel mode writes whole slots only. Row mode writes each row as it is
       finished.
     - ``perf_dw_56x56`` and ``perf_dw_56x56_interleaved`` (``make perf``),
       tail after the last beat 1,120 cycles (2,012 before the change) and 371.
       Both fail on utilization, listed in the known issues.
   * - 20
     - A last slot of exactly the taper size formed a second piece of zero
       rows, a request that gw_dma cannot issue, and the layer hung.
     - high
     - No taper, so a piece always holds at least one written row. Checker
       assertions require at least one row in every piece and every write
       request.
     - ``dw_c5``, ``dw_c20``, ``dw_odd_width``, ``pool_dw`` and the gw_seq
       unit tests, with assertions on, among them tests 29 to 31, which sweep
       the last slot's size.
   * - 21
     - An abort or a failing layer in mid-slot, with rows counted for a piece
       that never forms and requests still in gw_dma. Clearing the request
       marks at the flush would let a drained request's response retire the
       next layer's slot early.
     - high
     - The flush comes only after gw_dma reports both sides idle and the
       compute pipeline has been quiet for 64 cycles, so every request has
       given both pulses and no row is still on its way. The flush then
       clears the row count, the slot ring and the marks. A checker asserts
       that the marks are empty and no piece is being issued at the flush.
     - ``abort_write_burst``, ``abort_write_burst_late``,
       ``abort_dw_interleaved`` (row mode), ``dir_abort_write`` seeds 1 to
       10 and the ``err_*`` cases. ``push_after_abort`` pushes two layers
       after an abort in a write burst and compares their output byte for
       byte.
   * - 22
     - A depthwise beat of 16 channels × 4 pixels makes 64 outputs, so a
       56×56×64 layer is 3,136 array cycles against 12,544 cycles of input at
       16 bytes per cycle, and no fetch order can keep the array more than 25%
       busy.
     - none
     - Not a fault of this design. A depthwise beat here is one pixel of 16
       channels (section "Compute modes"), so the layer is 12,544 beats and
       its ceiling is the port rate.
     - ``perf_dw_56x56_interleaved_input`` (``make perf``), 12,544 busy
       cycles.
   * - 23
     - With W allowed ahead of its AW handshake, a lone reset of the block
       after a whole W burst has been taken but before its AW leaves a W burst
       in the subordinate with no address, and the next AW after reset pairs
       with it.
     - high
     - Not changed. The AXI fabric is reset with the block (row 4 and the
       interface specification, section "Reset"), and a lone block reset must
       follow an abort that has drained, which leaves no burst open.
     - ``interleaved_in_reset``, ``chain_reset_mid`` and the other
       ``reset_at`` cases, in which the memory model is reset with the block,
       and ``dir_abort_write``.
   * - 24
     - A 1×1 stride-2 layer read by rows must skip every other input row. A
       row-wise walk that stepped rows by the row pitch would read odd rows
       into the lines that compute takes for even ones.
     - medium
     - The walker steps a row-wise run by the line pitch, which is the
       doubled row pitch for a 1×1 stride-2 layer, as a run by channel does.
     - ``interleaved_in_conv1x1_stride2`` and the gw_seq unit tests, which
       check every activation request's base, pitch and store step.
   * - 25
     - A row-interleaved input of width 1 holds 16 lines in one beat, and
       their words are ``chan_stride`` apart in the store, so a fill that made
       one store write per beat would lose 15 of them, and the writes could
       crowd one bank.
     - medium
     - The realigner already emits one store word per cycle and takes as many
       cycles as a beat has line pieces. A fill write takes its bank outright.
       At most 14 of the 16 fill words of a row with ``LW = 1`` fall in one
       bank (architecture, section "Activation lines"). The cost on narrow
       maps is not measured.
     - ``interleaved_in_width1_c400``, ``interleaved_in_dw_w37_offset`` and
       ``make unit-dma`` (``test_store_step``).
   * - 26
     - A squash in the cycle in which a write burst is decided could raise
       AWVALID without pushing its W plan entry, or the reverse, so the burst
       never completes and the abort never drains.
     - low
     - Not changed. One decision term drives the AW register, the W plan push
       and the outstanding count, and a burst squashed in its decision cycle
       is dropped from all three.
     - ``abort_write_burst``, ``abort_write_burst_late``, ``dir_abort_write``
       seeds 1 to 10, and ``make unit-dma`` (``test_aw_waits_for_w``, which
       squashes with W bursts ahead of their AW).
   * - 27
     - An abort after the first of the two or three bursts of an 896-byte
       row-wise request leaves the plan silent on the rest of the request and
       on its readiness milestone.
     - low
     - Not changed. A squashed request issues no further burst, R beats of
       issued bursts are taken and dropped without store writes, and the
       flush after the drain clears the milestones.
     - ``interleaved_in_abort`` and ``interleaved_in_read_slverr``.
   * - 28
     - A consumer tile whose channels come from several producer groups falls
       back to a request per channel, which brings back the short reads of a
       row-interleaved input for such a chained layer.
     - low
     - Not changed. A tile is read by rows when one producer and one of its
       groups cover its channels, which holds for every depthwise tile (16
       channels) of a chained depthwise layer. A 3×3 or 1×1 tile that spans
       producer groups is read by channel and is correct but slower. Listed
       in the known issues.
     - ``interleaved_in_chain_3x3_dw``, ``interleaved_in_concat_overwrite``
       (the fallback) and ``interleaved_in_chain_1x1_dw``. No perf case.

Nonlinear unit
--------------

Rows N1 to N5 come from the review of the nonlinear unit's plan before its
design, rows N6 to N14 from the review of its flow-control rules as built (the
input stream, the output slots, the pass order, squash and flush, and the
error outcomes), rows N15 to N19 from the review of the change that runs a
group's OUT pass beside the next group's SUM pass, and rows N20 to N23 from
the review of the plan for more table sets. Their tests are case files in
``dv/nlu/tests/cases`` run by ``make nlu-test``, the ``nlu_perf_*`` cases of
``make nlu-perf``, and the stage checks of ``make nlu-bound``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 26 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - N1
     - SOFTMAX_C on a dense planar 56×56×64 tensor walked one row of every
       channel at a time, 64 separate reads of 56 bytes per row, so only
       about 64 beats were in flight against a 300-cycle latency and a read
       beat took about 2.7 cycles. SOFTMAX_S on a row-interleaved tensor and
       channel-first walks of SIGMOID and TANH had the same fault.
     - high
     - Every walk follows address order. SOFTMAX_C works on bands of whole
       rows with up to 512 pixel slots, SOFTMAX_S on groups of up to 512
       channels, and a dense range is one run.
     - ``perf_planar`` and ``perf_interleaved`` (``make nlu-test``), and the
       ``nlu_perf_*`` cases of ``make nlu-perf``, which run every function
       in both layouts at 8-bit and 16-bit output on 56×56×64 tensors.
   * - N2
     - The last write bursts of a TANH descriptor were still to be issued
       when the next descriptor's first read got DECERR. Stopping all new
       bursts at the error would hang the earlier descriptor, complete it
       with missing rows, or fail it for an error it never had.
     - high
     - An error fails the descriptor that issued the burst. Earlier
       descriptors run to completion, later ones are cancelled, and the
       earliest failing descriptor is logged. An abort ends every descriptor
       not completed.
     - ``error_behind_reads_slverr``, ``error_behind_reads_decerr`` and
       ``abort_two_running``.
   * - N3
     - A SIGMOID descriptor that reads the output of the TANH before it must
       wait for that output's write responses, so the read channel idles for
       a write-response latency and a read latency, about 350 cycles, against
       the 64-cycle gap goal.
     - medium
     - The gap goal applies to independent descriptors. The specification
       states the longer gap of a dependent pair.
     - ``dependent_gap`` and ``chain_reads_output`` check that a reader
       waits for its producer's last write response, and
       ``nlu_perf_dependent`` (``make nlu-perf``) reports the gap.
   * - N4
     - A softmax over channels of a 1×1×1,000 classifier output with
       contiguous channels ran one 1-byte row per word, one element per
       cycle, with a read-modify-write of one slot every cycle.
     - low
     - A SOFTMAX_C descriptor on a 1×1 map with contiguous input and output
       channels runs as one linear vector on the SOFTMAX_S path.
     - ``classifier`` at 8-bit and 16-bit output.
   * - N5
     - The exponential needs about 36 bits of accuracy, so a polynomial on
       its 36-bit argument could not be enumerated to prove the bound.
     - medium
     - e^−u is a product of five factors from tables indexed by chunks of
       the argument, joined by multiplies that each round once, so each
       table is enumerated and each multiply is a single rounding.
     - ``make nlu-bound``, which enumerates every table entry and every
       reciprocal mantissa and runs the evaluator's RTL against the model.
   * - N6
     - A slot hit two or three beats apart (row-interleaved SOFTMAX_S with
       two channels of 16 pixels, or SOFTMAX_C 17 pixels wide) reads its sum
       before the earlier beat's write, if the accumulator forwards only from
       the beat just ahead, so a term is lost from the sum.
     - high
     - None needed in the RTL: the case runs bit-exact. The architecture's
       text on forwarding was incomplete.
     - ``sum_hazard`` (read latency of one cycle, no stalls).
   * - N7
     - SOFTMAX_S at 16-bit output on a row-interleaved 56×56×64 tensor takes
       1.388 cycles per read beat against 1.25, because an OUT pass writes
       twice what it reads and only the output held in the slots runs under
       the next group's reads.
     - high
     - Partly fixed. A group's OUT commands are now issued between the next
       group's SUM commands, which brings the figure to 1.250. The last
       group's OUT pass still runs alone, so 21 of 112 latency draws miss
       the goal. Listed in the known issues.
     - ``nlu_perf_softmax_s16_rows`` (``make nlu-perf``), which passes on
       its own seed.
   * - N8
     - An error while all 16 output slots are reserved, then new pushes: the
       slots and table sets of squashed commands would stay taken and the
       new descriptors would wait forever.
     - high
     - None needed in the RTL: the flush returns the sequencer's slot map,
       set owners and queues to reset. The architecture now says so.
     - ``err_*`` and ``abort_*`` cases followed by more descriptors, and the
       random runs with error and abort segments (``make nlu-test``).
   * - N9
     - A push accepted after ``STATUS.DRAINING`` fell but before the drain's
       CANCELLED records were written would be cancelled or flushed.
     - medium
     - None needed in the RTL: draining stays high until the last record.
       The specification now says so.
     - ``unit-nlu-csr`` (commit point swept across the end of a drain) and
       the testbench's push-after-error runs.
   * - N10
     - The error drain ending before a descriptor ahead of the failing one
       has written its output, so that it gets OK without its output.
     - medium
     - None needed in the RTL: the drain ends only once the failing
       descriptor is the oldest held. The architecture now says so.
     - ``error_behind_reads_slverr``, ``error_behind_reads_decerr``.
   * - N11
     - An abort during an error drain marking a descriptor ahead of the
       failing one ABORTED after it had completed and had its OK record.
     - medium
     - None needed in the RTL: records ahead of the failing one are written
       as they complete during the drain, and only a completion that meets
       the abort can get either outcome.
     - The sequencer unit tests of an abort during an error drain
       (``make unit-nlu-seq``), and at top level ``dir_nlu_abort_error_s1``
       to ``_s6`` (``make nlu-test``), where the abort meets the error drain
       with the descriptor ahead ABORTED.
   * - N12
     - A short descriptor between two long ones (56×56×64 SIGMOID, 1×1×1,
       56×56×64 SIGMOID): the first and the third shared a table set, so
       the third's fill started only after the first had retired every
       command. In the planar case the span from the short descriptor's last
       read beat (cycle 14,440) to the end of the third's fill (14,755) was
       315 cycles: 16 to the retirement, 3 of hand-off and the 296-cycle
       fill. The read channel was idle for about 306 of them, the span less
       the beats that arrived before the hold stage backed up. The gap that
       the perf case measures to the third's first read beat was 181 cycles
       (246 row-interleaved).
     - medium
     - Fixed. Four table sets, chosen by the low two bits of the layer
       number, so the third's fill is accepted while the first still runs.
     - ``nlu_perf_short_between_planar`` and ``_rows`` (``make nlu-perf``),
       0 idle read cycles in both layouts, and the sequencer unit test
       ``fill_ahead`` (``make unit-nlu-seq``), which requires the third fill
       before the first descriptor's last retirement. The 315 and 306 cycle
       figures were taken before the fix with a cycle observer bound into
       gw_nlu_top in ``nlu_perf_short_between_planar``, which is not kept.
   * - N13
     - At 16-bit output a softmax group sized by input bytes can need more
       output slots than intended (a 1,025-byte plane takes two OUT commands
       a channel), which slows but does not stop the block.
     - low
     - Not fixed. Listed in the known issues.
     - ``softmax16_plane_1025`` (``make nlu-test``) checks every output of
       SOFTMAX_S and SOFTMAX_C at 16-bit output on planes and rows of 1,025
       input bytes and prints the cycles per read beat beside the same
       functions on exactly 1 KiB.
   * - N14
     - In an abort that meets an error drain the ABORTED records ahead of the
       failing one reach the register block first, so ``ERR_DESC`` shows the
       first ABORTED descriptor for a few cycles before the failing one
       replaces it.
     - low
     - Not fixed. Software reads ``ERR_DESC`` after ``STATUS.DRAINING``
       falls, when it holds the failing descriptor. Listed in the known
       issues.
     - ``unit-nlu-csr`` and ``dir_nlu_abort_error_s1`` to ``_s6``
       (``make nlu-test``) check the value once ``STATUS.DRAINING`` falls.
       No check of the cycles in between.
   * - N15
     - SOFTMAX_C row-interleaved, W = 56, H = 57, C = 2: the last group is one
       row, so its only SUM command (with ``group_last``) can follow the first
       OUT command of the group before and ask for a second reciprocal stream
       while the first still runs, which the reduce unit cannot hold.
     - high
     - None needed in the RTL: every phase starts with an OUT command, and an
       OUT beat waits for every reciprocal of its set, so the earlier stream
       has ended before any SUM beat passes the hold stage. The one-stream
       rule is now asserted in the reduce unit's checker and stated in the
       architecture.
     - ``softmax_short_last_group`` (``make nlu-test``) and the reduce
       checker's stream assertion in every run.
   * - N16
     - SOFTMAX_S at 16-bit output on a row-interleaved 56×56×64 tensor: the
       last group's OUT pass still runs alone at the write channel's rate, so
       the budget gives about 1.251 cycles per read beat.
     - high
     - Not fixed. Measured 1.250 on the case's own seed, 10 cycles under
       the limit, and 1.241 to 1.268 over 112 latency draws. A short last
       group (16, 16, 16, 8, 8 channels) gave 1.318 and groups of 8 or 32
       channels were worse, because shorter commands slow the reads. Listed
       in the known issues.
     - ``nlu_perf_softmax_s16_rows`` (``make nlu-perf``), which passes on
       its own seed.
   * - N17
     - The change's group sizing text, read literally, would cut planar
       SOFTMAX_C bands at 16-bit output to two rows, whose short reads cannot
       keep 16 reads in flight.
     - medium
     - Documentation fixed. Planar SOFTMAX_C bands keep their full size.
     - ``nlu_perf_softmax_c16_planar`` (``make nlu-perf``), 1.184.
   * - N18
     - The pass-order text still said that the next MAX pass gives a group's
       reciprocals time to finish, which no longer holds when a group is
       short.
     - low
     - Documentation fixed. The architecture states the one-stream rule
       instead.
     - As N15.
   * - N19
     - The order of OUT and SUM commands was open in three places (the
       phase of the last group, how input bytes are counted, and a SUM
       command behind an OUT command that waits for an output slot).
     - low
     - Fixed in the architecture: the last group's OUT pass follows both of
       its passes, bytes are rows times row bytes at issue, and the SUM
       command waits behind the OUT command.
     - The sequencer unit testbench's order model (``make unit-nlu-seq``).
   * - N20
     - L0 S1 S2 L3 L4 S5 S6 L7 (L a 56×56×64 SIGMOID, S a 1×1×1 one, each
       with its own scale) under the plan's three sets, rotated in fill order
       and recorded per plan entry at the fill handshake: D7 holds plan entry
       3, whose recorded set is still D3's 0, and when D7's handshake meets
       its walk start its commands carry that set and read D6's table.
     - high
     - Fixed by the set choice. With four sets the set is the low two bits of
       the layer number, which the command already carries, so there is no
       per-entry set register to go stale. The sequencer checker asserts
       ``tset`` equal to those bits at every fill and command.
     - The sequencer unit test ``own_tables`` (``make unit-nlu-seq``), which
       runs that sequence and requires every command to name the set last
       filled for its own descriptor, and ``table_sets`` (``make nlu-test``),
       the same order at top level with every output compared with the
       model.
   * - N21
     - Three sets still miss long, short, short, long by about 300 cycles,
       because the fourth refills the first one's set. Long, three short and
       long misses with any number of sets, because the fifth descriptor
       needs the plan entry that the first holds until its record.
     - medium
     - Four sets fix long, short, short, long. The case with three short
       descriptors is not fixed, since it would need more plan entries as
       well as more sets. Listed in the known issues.
     - ``nlu_perf_two_short_between_planar`` and ``_rows`` (``make
       nlu-perf``), 0 idle read cycles, and
       ``nlu_perf_three_short_between_planar`` and ``_rows``, known failures
       at 518 and 632 idle read cycles before the fifth descriptor.
   * - N22
     - The planned checker properties fire falsely around a squash. A beat
       that has passed the hold stage still reads its table set after its
       layer is squashed, so a property that forbids a lookup of the set
       being written could fire during a drain. An ABORTED record frees a
       plan entry before the flush, so a property that the owner of a set
       in use holds its plan entry fails until the flush.
     - low
     - gw_nlu_reduce makes no table read for a beat whose layer is squashed,
       which gw_nlu_out drops in any case, so the table checker's rule that
       no lookup meets a write of the same set holds in every cycle. The
       sequencer checker's owner property is off while the unit drains.
     - The table and sequencer checkers in every run, among them the squash
       phase of ``make unit-nlu-datapath``, the abort and error runs of
       ``make unit-nlu-seq`` and the abort cases of ``make nlu-test``.
   * - N23
     - The plan's runs left out ``make lint`` and ``make elab``, and the
       wider read select after the table macros was neither sized nor timed.
     - low
     - ``make lint`` and ``make elab`` are run on the change. The select is
       sized in the architecture (section "Stores"): 8-to-1 over the macro
       rows of each of the 16 copies, 37 bits each. It is not timed, because
       ``make synth-nlu`` was not run on this change.
     - ``make lint`` and ``make elab``. No synthesis.
