Nonlinear unit test plan
========================

The nonlinear unit is verified at three levels. The arithmetic of the
specification's "Evaluation" section is modelled bit for bit in
``dv/nlu/model/nlu_num.py``, which the evaluator's unit tests import, and the
enumerations behind the error bound run in ``dv/nlu/model/bound.py``
(``make nlu-bound``). The transaction-level model in
``dv/nlu/model/nlu_model.py`` turns a memory image and a sequence of pushes,
aborts and error ranges into the expected refusals, records, error registers
and output bytes. The top-level testbench runs directed cases from
``dv/nlu/tests/cases`` and random runs drawn by its own classes, both turned
into stimulus files by the model, as described in the testbench document.

Every stimulus file is checked against the specification's error bound when
it is generated. For SIGMOID and TANH every one of the 256 table entries of a
descriptor is compared with the exact value f·2^Q + ``ZY`` at 40 significant
digits, and for softmax every element of every vector is, with ε taken for the
function, Q and vector length. An unsaturated output must lie within 1/2 + ε
of the exact value, and a saturated one must be the clamp value with the exact
value at least 1/2 − ε beyond the clamp. A case whose expected outputs break
the bound fails generation. Softmax elements are first screened in double
precision with a margin above its rounding error, and only the elements that
the screen cannot settle are computed at full precision.

Model checks
------------

``python3 -m pytest -q dv/nlu/model`` runs the model's self-tests and
generates every case. The self-tests compare the model with values worked by
hand from the specification.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Expected value
   * - SIGMOID at t = 0
     - 2^(Q−1) + ``ZY`` for Q from 1 to 15, and 1 + ``ZY`` at Q = 0
   * - Softmax of one element
     - 2^Q + ``ZY``, saturated to 127 at 8-bit output with Q = 7
   * - Classifier, 1,000 equal terms at Q = 15
     - 33 for every element, with S, e, Mn, R and r worked out by hand
   * - Ties for the maximum
     - equal outputs for the tied elements, each ratio(2^36, S)
   * - Saturation at 8 bits
     - SIGMOID clamps to 127, TANH reaches −128 unsaturated at Q = 7 and
       saturates with ``ZY`` = −1
   * - Push checks
     - each check 1 to 9 on the first failing condition, with the legal
       neighbour of every limit accepted
   * - Stage functions
     - exp(0) = 2^36, exp(2^36) = 0, recip at both ends of S, the table
       entry format with its sign extension

``make nlu-bound`` checks every table entry against its exact factor, the
figures δ, ρ and ε of the specification, R for every Mn, exp over 8.4
million arguments in all 32 chunks of i against an extended-precision
reference, and 20,000 sampled ratio stages. The specification gives the
number of table entries as 927, but T0 to T4 hold 32 + 3·256 + 128 = 928, so
the count check fails until the specification is corrected. The failure is
listed in ``dv/known_failures.txt``.

Features
--------

Case names refer to the files in ``dv/nlu/tests/cases``. The AXI monitor,
the scoreboard and the register checks run in every case, so the table names
only the cases that aim at a feature.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - Cases
   * - Every function in both layouts at both output widths
     - ``sigmoid_8``, ``sigmoid_16``, ``tanh_8``, ``tanh_16``,
       ``softmax_c_8``, ``softmax_c_16``, ``softmax_s_8``, ``softmax_s_16``
   * - Unaligned bases, pitches that are not multiples of 16
     - ``unaligned_pitched``
   * - Exactly in-place descriptors
     - ``in_place``, ``chain_reads_output``, ``abort_chain``
   * - A descriptor that reads an earlier output or writes over an earlier
       input
     - ``chain_reads_output``, ``dependent_gap``
   * - Shapes 1×1×1, 1×1×1000, 1,024 channels and 512-wide rows
     - ``shape_1x1x1``, ``classifier``, ``channels_1024``, ``wide_rows``
   * - Scale limits
     - ``scale_tiny``, ``scale_huge``
   * - Zero points at their limits, Q = 0 and Q = 15
     - ``zero_points``, ``q_limits``
   * - Softmax of one element, ties for the maximum
     - ``softmax_one_element``, ``softmax_ties``, ``classifier``
   * - Saturation and its count
     - ``saturation_8bit``, ``zero_points``, ``softmax_one_element``
   * - The largest softmax vector and error bound
     - ``softmax_s_512x512``
   * - SLVERR and DECERR on reads and writes, cancellation of later
       descriptors, ``ERR_STATUS``, ``ERR_DESC`` and ``ERR_ADDR``
     - ``slverr_read``, ``decerr_read``, ``slverr_write``, ``decerr_write``
   * - An error right behind an earlier descriptor's last reads
     - ``error_behind_reads_slverr``, ``error_behind_reads_decerr``
   * - Abort in a write burst, with several descriptors running or queued
     - ``abort_in_write_burst``, ``abort_two_running``, ``abort_chain``,
       ``abort_queued``
   * - An error response that can meet an abort drain, and one descriptor
       with both SLVERR and DECERR ranges
     - ``abort_meets_error``, ``slverr_decerr_one_desc``
   * - Softmax at 16-bit output over several groups, with a read error, an
       abort with descriptors queued, and readers of its output
     - ``softmax_s16_groups``, ``softmax_c16_groups``,
       ``softmax16_read_slverr``, ``softmax16_abort_queued``,
       ``softmax16_abort_at``, ``softmax16_chain``
   * - Push checks 3 to 9 and their order
     - ``malformed_checks``
   * - Refusals with checks 1 and 2
     - ``refusals_1_2``
   * - W data that does not wait for the AW handshake, against a
       subordinate that raises AWREADY only while WVALID is high or once
       beats of the burst were taken (``+aw_waits_w``), with one small
       descriptor and with every function under stalls and long latencies
     - ``axi_aw_waits_w``, ``axi_aw_waits_w_functions``, and
       ``nlu_rand_sN`` for N a multiple of 4
   * - Throughput and the gap between descriptors
     - ``perf_planar``, ``perf_interleaved``, ``perf_back_to_back``,
       ``dependent_gap``

Review findings
---------------

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Finding
     - Subject
     - Cases and checks
   * - N1
     - Throughput of every walk
     - ``perf_planar`` and ``perf_interleaved`` run every function at 8-bit
       output and SIGMOID and TANH at 16-bit output on 56×56×64 tensors
       under read and write-response latency of 50 to 300 cycles and 10 %
       stalls, one at a time, with ``beat_cycles_max`` of 1.25 on the busier
       channel. ``perf_back_to_back`` runs the same descriptors back to back
       with ``gap_max`` of 64 cycles.
   * - N2
     - An error behind an earlier descriptor's last reads
     - ``error_behind_reads_slverr`` and ``error_behind_reads_decerr``
       put the error on the first input byte of the second descriptor. The
       first descriptor's bytes and record must be exact and the third is
       cancelled. In the DECERR case the first descriptor writes 16-bit
       output, so its writes are still due when the error arrives.
   * - N3
     - Dependent gap
     - ``dependent_gap`` and ``chain_reads_output`` require with
       ``gap_min`` that a reader issues its first read no earlier than the
       last write response of its producer, and ``dependent_gap`` also
       places an output over the producer's input.
   * - N4
     - Classifier
     - ``classifier`` runs SOFTMAX_C on 1,000 contiguous channels of one
       pixel at both widths, and the self-tests work its ratio by hand.
   * - N5
     - Exhaustive stage checks
     - ``make nlu-bound`` enumerates the tables and the reciprocal, and the
       evaluator's unit tests compare the RTL stages with ``nlu_num.py``.
   * - N7
     - Pass order of softmax at 16-bit output
     - The ``softmax16_*`` cases, ``softmax_s16_groups`` and
       ``softmax_c16_groups`` run softmax at 16-bit output on tensors of more
       than 512 channels, planes of over 1 KiB or more than 512 pixels, so
       that a descriptor takes several groups. Their expectations come from
       the specification alone and hold for either pass order. The ports do
       not show how many groups a run took, so that is not checked.
   * - N12
     - A short descriptor between two long ones
     - ``nlu_perf_short_between_planar`` and ``..._rows`` (``make
       nlu-perf``) hold the read channel's idle cycles between each pair of
       56×56×64 SIGMOID, 1×1×1 SIGMOID and 56×56×64 SIGMOID to the
       specification's 64 cycles. The sequencer unit test ``fill_ahead``
       (``make unit-nlu-seq``) requires the third descriptor's fill to be
       accepted before the first descriptor's last retirement.
   * - N13
     - Softmax groups at 16-bit output sized by input bytes
     - ``softmax16_plane_1025`` runs SOFTMAX_S on planar and
       row-interleaved 41×25×64 tensors, whose channels hold 1,025 input
       bytes, and SOFTMAX_C on the same planar shape and on row-interleaved
       41×64×25 tensors, whose rows hold 1,025 input bytes. Each is paired with the same function on exactly 1 KiB
       (32×32×64 and 32×64×32), all at 16-bit output, one descriptor at a
       time under the performance test conditions. Every output is checked
       against the model. The cycles per read beat are printed with
       ``beat_cycles`` but not checked, because the specification's 1.25
       applies to 56×56×64 tensors. The ports do not show how many OUT
       commands a channel took.
   * - N14
     - ``ERR_DESC`` after an abort that meets an error drain
     - ``dir_nlu_abort_error_s1`` to ``_s6`` write the abort while
       ``STATUS.DRAINING`` is set after a read error and require the failing
       descriptor in ``ERR_DESC`` once it falls. The cycles before are not
       checked, because the specification leaves them open.
   * - N20
     - Each descriptor reads its own table set
     - The sequencer unit test ``own_tables`` runs L0 S1 S2 L3 L4 S5 S6 L7
       (L a 56×56×64 SIGMOID, S a 1×1×1 one, each with its own scale) and
       requires every command to name the set last filled for its own
       descriptor. ``table_sets`` (``make nlu-test``) runs the same order at
       top level and compares every output with the model. The datapath and
       evaluator unit tests use all four sets.
   * - N21
     - Several short descriptors between long ones
     - ``nlu_perf_two_short_between_planar`` and ``..._rows`` hold each gap
       of long, short, short, long to 64 cycles.
       ``nlu_perf_three_short_between_planar`` and ``..._rows`` do the same
       for long, three short and long, which the four plan entries cannot
       meet, and are listed in ``dv/known_failures.txt``.
   * - N22
     - Checkers around a squash
     - The table checker's rule that no lookup meets a write of its set, and
       the sequencer checker's set rules, run in every unit and top-level
       run, including the squash phase of ``unit-nlu-datapath`` and the abort
       and error runs of ``unit-nlu-seq`` and ``make nlu-test``.

Cover points
------------

The testbench is expected to declare these covergroups. The column on the
right names the cases that aim at a bin, and the random runs are meant to hit
every bin as well.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Covergroup
     - Cover points and bins
     - Hit by
   * - ``desc_cg``, at every accepted push
     - function (4), output width (2) and their cross, layout (planar,
       interleaved, other) crossed with function, Q (0, 1 to 6, 7, 8 to 14,
       15), M (1, 2 to 65,534, 65,535), K (0, 1 to 30, 31), ``ZX`` (−128,
       inside, 127), ``ZY`` (each limit of the output width, inside), W (1,
       2 to 15, 16 to 511, 512), H (1, 2 to 511, 512), C (1, 2 to 63, 64 to
       1,023, 1,024), softmax vector length (1, 2 to 1,024, 1,025 to
       262,143, 262,144), input and output base 16-byte aligned or not, row
       pitch a multiple of 16 or not, exactly in place
     - the function cases, ``unaligned_pitched``, ``in_place``,
       ``classifier``, ``channels_1024``, ``wide_rows``, the limit cases,
       ``softmax_s_512x512``
   * - ``push_cg``, at every push
     - check code 0 to 9, slots in use 0 to 8, malformed push with every
       slot taken
     - ``malformed_checks``, ``refusals_1_2``
   * - ``record_cg``, at every record
     - cause (OK, SLVERR, DECERR, ABORTED, CANCELLED) crossed with function,
       saturation count zero or not, CANCELLED given by a refusal with
       check 1
     - the error and abort cases, ``saturation_8bit``
   * - ``error_cg``, at every SLVERR or DECERR record
     - response (SLVERR, DECERR) crossed with direction (read, write),
       earlier descriptor still running at the error, later descriptors
       cancelled (0, 1, 2 or more)
     - the error cases
   * - ``abort_cg``, at every write to ``CTRL.ABORT``
     - descriptors pending (0, 1, 2 or more), inside a write burst, queued
       descriptors at the abort, abort during an error drain
     - the abort cases (``abort_queued`` for queued descriptors), random
       runs
   * - ``order_cg``, at every accepted push
     - reads an earlier output, writes over an earlier input, runs while an
       independent descriptor has bursts outstanding
     - ``chain_reads_output``, ``dependent_gap``, ``abort_two_running``
   * - ``read_cg``, at every AR handshake
     - burst length (1, 2 to 31, 32), reads outstanding (1, 2 to 15, 16),
       burst ending on a 4 KiB boundary
     - the performance cases, ``softmax_s_512x512``
   * - ``write_cg``, at every AW handshake
     - burst length (1, 2 to 63, 64), writes outstanding (1, 2 to 7, 8),
       first or last beat with a partial strobe
     - the performance cases, ``unaligned_pitched``
   * - ``irq_cg``, at every change of an interrupt
     - ``irq_done`` and ``irq_error`` rising and falling under each enable
     - every case

The ports show ``STATUS.PENDING`` only when software reads it, and a read at
the moment of an abort would move the abort. The pending and queued
descriptors of ``abort_cg`` are therefore counted from the records of the
abort, because every descriptor pending when an abort takes effect gets a
record other than OK, and only those still queued get CANCELLED. An abort
that meets an error drain is not counted for queued descriptors, because the
drain cancels the descriptors behind the failing one whether they were
queued or not. In ``abort_two_running`` and ``softmax16_abort_queued`` every
pending descriptor gets ABORTED, so neither finds one queued, and
``abort_queued`` aborts a chain of eight for that bin.

Mutants
-------

``dv/nlu/mutants/mutants.tsv`` holds 30 one-line faults of the unit. They are
deliberate test faults, and each is applied to a copy of the tree, never to
the design. The rows were drawn with ``dv/mutants/mutants.py --block nlu
draw``, the engine's script working on this unit's table, folders and tests.
The script draws the lines with ``shuf``, five in each of the six units below,
and 15 of the 30 on lines that it counts as control logic (a line naming a
valid, ready, state, count, flush or similar signal). Each fault is the first
operator of the script's fixed list that applies to the line. The generated
constant table ``rtl/nlu/eval/gw_nlu_exp_tables.sv`` is not drawn from. The
rows are numbered N01 to N30, which keeps their work folders apart from the
engine's rows.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Unit
     - RTL
     - Test
   * - csr
     - ``rtl/nlu/csr``, and the register block modules of ``rtl/csr`` that
       gw_nlu_csr instantiates
     - ``unit-nlu-csr``
   * - seq
     - ``rtl/nlu/seq``
     - ``unit-nlu-seq``
   * - eval
     - ``rtl/nlu/eval``
     - ``unit-nlu-eval``
   * - table
     - ``rtl/nlu/table``
     - ``unit-nlu-datapath``
   * - reduce
     - ``rtl/nlu/reduce``
     - ``unit-nlu-datapath``
   * - out
     - ``rtl/nlu/out``
     - ``unit-nlu-out``

``make nlu-mutants`` runs the table with the engine's runner, which elaborates
each mutated copy with slang from ``rtl/nlu/nlu.f`` before running the row's
test. A row whose test is written ``top:NAME`` runs that case through
``dv/nlu/tb/run_nlu.py``. The engine's rules apply unchanged. A failing test or
a fired testbench watchdog kills a row, and a build error or a wall-clock
time-out does not. A row whose line has moved is applied where its old text is
found nearest to the recorded line. Rows leave the table only when they do not
build or their line is gone, and are then kept in
``dv/nlu/mutants/dropped.tsv``. Later draws only add rows. The proofs of
equivalent rows are run from ``dv/nlu/mutants/equivalent.txt``, and waived
rows are listed in ``dv/nlu/mutants/waived.txt``.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - Result
     - Rows
   * - Killed
     - 26
   * - Proved equivalent
     - 2
   * - Waived
     - 2
   * - Survived
     - 0
   * - Dropped
     - 0

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Row
     - Result
     - Reason
   * - N05
     - equivalent
     - ``bad_shape`` of ``gw_nlu_csr_check`` resets to one. The flag is
       loaded in the first multiply step of every check and read only in the
       compare step after it. ``dv/nlu/mutants/eqy/N05.ys`` leaves the flag
       unmatched and proves the rest with Yosys's equivalence induction over
       24 cycles, longer than any path from a state to a compare that skips
       the load.
   * - N09
     - equivalent
     - The cast of the one-bit ``per_row`` into ``chan_slot_step`` of
       ``gw_nlu_seq_walk`` narrows from ``SLOT_W + 1`` to ``SLOT_W - 1``
       bits. Both zero-extend the same bit, and
       ``dv/nlu/mutants/eqy/N09.ys`` shows the elaborated netlists equal.
   * - N08
     - waived
     - Neither reset nor flush clears the open-command, open-write and walked
       counters of ``gw_nlu_seq_progress``. They are stale only while their
       plan is free, and the allocation that sets the plan's ``alloc`` bit
       clears them in the same cycle. Completion is gated by ``alloc``, and so
       is the table fill of a plan.
   * - N19
     - waived
     - ``word_high`` of ``gw_nlu_table`` is set instead of cleared when a
       word is consumed with no new fill. It stays set only while no word is
       held, every use of it is gated by ``word_valid``, and the next fill
       clears it.

By the reasoning in the table, neither waived row can change an output. A
proof would need an invariant that holds while a plan or the word register is
empty, which can last any number of cycles, so induction of bounded depth does
not reach it. No PDR proof of these rows was run.

Two testbench faults were found by the first run of the table. The
``unit-nlu-datapath`` build read every checker of ``rtl/nlu/chk/chk.f``,
including the sequencer's, which imports a package that the build does not
read, so the target did not build. It now reads the table and reduce checkers
only. Its phase watchdog reported a timed-out phase and then waited for the
drivers, which can wait forever on a ready, so a hanging fault reached the
wall-clock limit. The watchdog now ends the run, and so do 1,000 errors,
because a fault that breaks every beat otherwise kept the run formatting
messages for more than six minutes without reaching the watchdog. The counts
above are from the table and reduce rows run after these changes, which alter
only failing runs, and from the other rows run before them on their own
testbenches.

Every row builds its test afresh in its own copy of the tree, so most of a
row's time is the Verilator build of its testbench. The register, datapath and
output testbenches compile their C++ at ``-O0``, because each of their runs
takes seconds. The register testbench gains the most, since Verilator inlines
every call of its test tasks into about 12 MB of C++. The sequencer and
evaluator testbenches keep Verilator's default ``-Os`` because their passing
runs are long. The sequencer's 17 runs took about six minutes at ``-O0``
against 30 seconds at ``-Os``. The evaluator's vectors depend only on the model
and the seed, so the runner makes them once in ``build/mutants`` and every row
reads them.

A row's test may be followed by make variables that shorten its run. Rows N14
and N15 end ``unit-nlu-eval`` at the first error
(``NLU_EVAL_ARGS=+error_limit=1``), and both are killed by that shorter run.
``unit-nlu-eval`` also ends a run once its fill and sum traffic has stalled for
20,000 cycles. This kills N12 and N13 at cycle 20,000, where they used to run to
the time-out at three times the length of a passing run.

The times below are from ``make nlu-mutants JOBS=2`` before and after these
changes, with the same results (26 killed, 2 proved equivalent, 2 waived). Both
runs shared the machine with synthesis, layout and other simulations at a load
average of about 20 on 8 cores, and the load was somewhat lower in the second
run. The sequencer rows, whose build did not change, took about a third less
time in it. ``nlu-mutants`` is one of the checks of ``make ci``.

.. list-table::
   :header-rows: 1
   :widths: 44 28 28

   * - Rows
     - Before
     - After
   * - ``unit-nlu-csr`` (N01 to N04), each
     - 544 to 582 s
     - 126 to 149 s
   * - ``unit-nlu-seq`` (N06 to N08, N10), each
     - 136 to 218 s
     - 99 to 143 s
   * - ``unit-nlu-eval`` (N11 to N15), each
     - 88 to 292 s
     - 42 to 63 s
   * - ``unit-nlu-datapath`` (N16 to N25), each
     - 196 to 264 s
     - 65 to 87 s
   * - ``unit-nlu-out`` (N26 to N30), each
     - 85 to 178 s
     - 57 to 65 s
   * - Equivalence proofs (N05, N09)
     - 59 and 125 s
     - 42 and 95 s
   * - Sum of the 30 rows
     - 7,113 s
     - 2,443 s
   * - Whole table, two rows at a time
     - 59 min 49 s
     - 20 min 50 s

Formal proofs
-------------

``make formal`` runs two SymbiYosys harnesses of the unit from
``formal/nlu``. Both drive gw_nlu_csr over APB from free inputs, with the
push checker replaced by a free choice of delay, verdict and tag, and follow
every accepted push in a ring. Each harness is also built as a Verilator
simulation, in which the same properties run as concurrent assertions over
random traffic with a reset every 5,000 cycles.

The register block harness (``gw_nlu_csr``) hands every descriptor to an abstract sequencer that
returns records in the order taken, with free causes. It proves that records
come in push order, one per accepted descriptor, that every queue entry
matches its push, and that PENDING plus RECORDS never exceeds eight.

The drain harness (``gw_nlu_drain``) keeps the admission and completion units of gw_nlu_seq
(gw_nlu_seq_admit and gw_nlu_seq_track). The walker, the progress and write
units and gw_dma are replaced by free inputs: the completion of a held
descriptor, SLVERR and DECERR reports of gw_dma and of the write unit that
name a held descriptor, and the idle flags that end a drain. An abort is a
write to ``CTRL.ABORT`` at any time. Besides the order checks above, the
harness proves that every record has the cause that the specification gives
in "Errors and abort". The first row below that applies to a descriptor gives
the cause of its record.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Descriptor
     - Cause of its record
   * - Behind a record with SLVERR or DECERR, in the same drain
     - CANCELLED
   * - With an error first reported before any abort took effect
     - the cause of that error
   * - With an error first reported after an abort took effect
     - the cause of that error, or ABORTED
   * - Pending when an abort took effect
     - ABORTED when it had left the queue, CANCELLED when it had not
   * - Any other, including one ahead of the failing descriptor of an error
       drain
     - OK, and only after its completion was reported

Three of these outcomes are the meeting points given in "Errors and abort".
A descriptor with SLVERR and DECERR reported in the same cycle can get either.
The record written in the cycle after an abort takes effect can still be OK.
When an error reported during an abort drain gives its descriptor the error
cause, the descriptors behind it are CANCELLED, as in an abort that meets an
error drain.

The free inputs follow two rules of the units left out. An error is reported
no later than the completion of its descriptor, since a descriptor completes
only once every response is in. The write unit's report of a bad write
response meets a gw_dma report for another descriptor only once its own
descriptor has failed, because gw_dma reports every bad write response no
later than the write unit does.

Each scenario below has a cover task, which fails ``make formal`` when its
scenario is not reached within the depth of the proof.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Task
     - Depth
     - Scenario reached within the depth
   * - ``gw_nlu_csr`` ``order``
     - 24 steps
     - two descriptors pushed, handed over, completed and popped in order
       (cover ``reach``, step 18)
   * - ``gw_nlu_drain`` ``order``
     - 22 steps
     - an error drain with an OK record released during the drain ahead of
       the failing descriptor (step 19), an error drain in which a running
       descriptor behind the failing one is CANCELLED (step 18), both in
       cover ``reach_error``, and an abort that ends two running
       descriptors with ABORTED records (cover ``reach_abort``, step 21)

22 steps is the least depth at which ``reach_abort`` is reached. In 22
steps at most four descriptors are pushed and three records written, so the
drain proof never fills or reuses the sequencer's four descriptor entries.
Its Verilator run does both. That run takes 500,000 cycles and fails unless
each cover scenario is reached. The proofs show that
no record is skipped, repeated or out of order, but not that every descriptor
eventually gets one. The covers show drains that end.

No unbounded proof finished. On the drain harness PDR (``abc pdr``) was
still undecided after 15 minutes, and k-induction without added invariants
failed its induction step at 30 steps.
