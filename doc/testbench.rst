Testbench
=========

The top-level testbench drives gw_top through its flat ports. An APB driver
stages and pushes descriptors and reads records, an AXI memory model serves the
manager port, and a scoreboard checks memory and records against the
expectations of the reference model. A cycle watchdog ends every run.

Stimulus file
-------------

Each test case is turned by the reference model's generator into one stimulus
file, which the testbench reads at start. The file is plain text with one
directive per line. Numbers are hexadecimal without a prefix except where the
table says decimal. Lines starting with ``#`` are comments.

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Directive
     - Meaning
   * - ``seed D``
     - Seed of the memory model's random choices (decimal).
   * - ``rd_latency MIN MAX``
     - Read latency per burst, drawn uniformly, in cycles (decimal). Data
       returns in order. Equal bounds give a fixed latency.
   * - ``wr_latency MIN MAX``
     - Write-response latency per burst (decimal).
   * - ``stall P``
     - Percent probability per cycle of stalling each AR, AW, R and W
       handshake (decimal).
   * - ``timeout N``
     - Watchdog limit in cycles (decimal). Reaching it fails the test.
   * - ``error LO HI KIND RESP``
     - Bursts that touch the closed byte range LO to HI get ``RESP``
       (``slverr`` or ``decerr``). ``KIND`` is ``read``, ``write`` or
       ``both``.
   * - ``mem ADDR BYTES``
     - Initial memory content, bytes in ascending address order, at most 256
       bytes a line. Memory not given reads as a fixed pseudo-random pattern.
   * - ``desc W0 ... W11``
     - The twelve staging words ``D_IN_BASE`` to ``D_TAG``, written and then
       pushed. Descriptors are pushed in file order. A push refused with check
       code 2 (no slot) is retried after records are popped.
   * - ``push_expect refused CODE``
     - The preceding push must be refused with ``pslverr`` and ``ERR_CHECK``
       equal to CODE (decimal). The testbench then clears ``ERR_STATUS``.
   * - ``out ADDR BYTES``
     - Expected final memory content. Each of these bytes must be written
       exactly once.
   * - ``may_write LO HI``
     - Bytes in the closed range that may be written any number of times with
       any value, such as the output of a failed layer.
   * - ``record TAG CAUSE SAT``
     - The next expected completion record: tag (hex), cause and saturation
       count (decimal). For a cause other than OK the count is an upper bound,
       because the count of a failed or cancelled layer depends on timing, and
       a count of ``-`` is not checked.
   * - ``error_bursts N``
     - The next record with cause SLVERR or DECERR must find exactly N bursts
       with an error response since the last wait for idle (decimal).
   * - ``abort_at N``
     - Write ``CTRL.ABORT`` N cycles after the last push (decimal).
   * - ``abort_in_burst N``
     - Wait N cycles after the last push, then write ``CTRL.ABORT`` in the
       first cycle in which a write burst has sent some but not all of its
       beats, or after 200,000 cycles without one.
   * - ``reset_at N``
     - Hold ``rst_n`` low for 2 to 12 cycles from N cycles after the last push
       (decimal), make an access in the first cycle after the reset and
       enable both interrupts again. Every layer pushed since the last
       ``wait_idle`` is lost and has no ``record`` line.
   * - ``record_abort TAG SAT``
     - The next record belongs to a layer pushed before an ``abort_at``. It
       is either OK with saturation count SAT, ABORT, or CANCELLED after an
       ABORT record, so the records of such a group read as OK records, one
       ABORT and CANCELLED records, in that order. SAT bounds the count of an
       ABORT or CANCELLED record.
   * - ``out_ok TAG ADDR BYTES``
     - Expected final memory content of layer TAG, checked only when its
       record was OK. A ``may_write`` range must cover the bytes.
   * - ``util_min I F``
     - The record of the I-th descriptor (decimal, from 0) must show
       ``REC_BUSY / REC_ACTIVE`` of at least F (decimal fraction).
   * - ``gap_max I J N``
     - ``REC_FIRST_BEAT(J) - REC_LAST_BEAT(I) - 1`` must be at most N.
   * - ``wait_idle``
     - Wait until every accepted descriptor has its record and the block is
       idle, then clear ``ERR_STATUS`` and ``IRQ_STATUS`` before the next
       directive.

Every write outside ``out`` and ``may_write`` bytes fails the test. A test
passes when every expected record has arrived and matched, every ``out`` byte
has been written once with its value, no check has failed and the watchdog has
not fired.

Directives act in file order where order matters: ``desc``, ``push_expect``,
``abort_at``, ``abort_in_burst``, ``reset_at`` and ``wait_idle`` form the
sequence that the testbench runs, and ``abort_at`` and ``reset_at`` count from
the completion of the last push before them. All other directives may stand
anywhere, except that ``record`` and ``record_abort`` lines are matched in
their file order.

Checks
------

Records are read from ``REC_INFO`` and the registers after it, popped, and
matched in push order against the ``record`` lines. The tag and the cause
must match. The saturation count must match for OK records and must not exceed
the expected bound for the others, and a record with ``REC_BUSY`` zero must
have a count of zero. The bound is given in the test plan, section "Failed and
cancelled layers". A push refused with check 1 while the
expected record at its place has cause CANCELLED stands for that record,
because the layer came after a failing one. Other refusals fail the test unless
``push_expect`` names them.

For every record with a cause from WEIGHT_CODE to ABORT, ``IRQ_STATUS.ERROR``
must be set and ``ERR_LAYER`` must hold the tag and cause. ``ERR_STATUS`` must
hold the bit of the cause and no other bit, except ``ABORT`` when an abort was
written since the last wait for idle, because that abort can find no layer
left. For SLVERR and DECERR, ``ERR_ADDR`` must be the address of a burst that
got an error response since the last wait for idle, and that burst's address
when it is the only one. For other causes it must be zero. ``irq_done`` and
``irq_error`` must equal the status bits under their enables, and they may
fall only after a write to ``IRQ_STATUS`` or ``IRQ_ENABLE``.

When the failing record is read and every later accepted layer is to be
cancelled, no AXI transaction may be outstanding and ``STATUS.DRAINING`` must
be clear. After an ``abort_at`` or ``abort_in_burst`` write to ``CTRL``, no AR
or AW valid may rise more than eight cycles later. The ``out_ok`` bytes of the
layers before each ``wait_idle`` are compared when the block goes idle, before
later layers can overwrite them, and again at the end. A failed layer may write
only inside its own output rows.

A byte in both an ``out`` and a ``may_write`` range may be written any number
of times, and only its value at the end is checked. At the end the testbench
waits for a quiet bus, reads ``STATUS``, which must be zero in bits 11:0, and
compares the memory with every ``out`` byte.

The AXI monitor checks every burst against the AXI behaviour of the
specification: INCR bursts of 16-byte beats with ID 0 and the fixed cache
attributes, aligned addresses, the burst length and outstanding limits, no
4 KiB crossing, WLAST and RLAST on the last beat, W bursts in AW order with
no W beat before its AWVALID and W at most one burst ahead of the AW
handshakes, and VALID with its payload held until READY. While ``rst_n`` has been low for more
than one edge, ``pready``, ``m_axi_rready``, ``m_axi_bready`` and every VALID
output must be low. The monitor does not check the first cycle of a reset,
although the specification requires these outputs to be low in that cycle as
well.

The monitor matches W bursts to write addresses in the order in which their
AWVALID rises, not in the order of the AW handshakes, because W data need not
wait for AWREADY. It fails the test on any of these:

* WVALID high while every AW presented so far already has its W burst, so a
  W beat comes before the AWVALID of its burst. A beat in the cycle in which
  AWVALID rises is allowed.
* WVALID high for a burst more than one ahead of the accepted AWs.
* WLAST on another beat than the AWLEN-th of the matched AW.
* A B response before the AW handshake or the last W beat of its burst.

The bus counts as quiet only when no AW is presented without its W burst, no
W burst is complete without its AW and no response is due.

An APB access other than a push must complete without wait states, and a push
within 64 wait states. The driver sets ``paddr`` bits 1:0 and ``pprot`` at
random, gives writes to W1C and WO registers random strobes, and drives noise
on the bus while ``psel`` is low.

Memory model
------------

Read data is taken from memory when each R beat is sent. The data of a write
burst becomes visible when its B response is handshaken, and a burst answered
with SLVERR or DECERR changes nothing. A layer that reads too early therefore
sees stale data, and one that writes too early changes what an older layer
still reads. Each of ``arready``, ``awready`` and ``wready`` is low, and an R
beat is held back, with the ``stall`` probability in every cycle. B responses
are not stalled. While ``rvalid`` is low the R payload lines carry noise.
W beats are taken ahead of their AW as AXI4 allows. They are queued and
assigned to the next accepted AW in order, and each counts from the cycle of
its own handshake for the checks that follow an error response.

Memory that no ``mem`` line gives reads as a function of its address alone, so
it does not change between runs or seeds. When ``rst_n`` is low, the memory
model drops every transaction in flight, including writes not yet answered,
and keeps the memory content.

Directed tests
--------------

The plusarg ``+test=NAME`` runs a directed test instead of a stimulus file.
These tests build their own layers and need no reference model. Their input
tensors hold only the zero point, so every term is zero and each output
channel is the requantized bias of its parameter record, which the testbench
computes itself. Weights are random legal codes, and the unused records of a
partial depthwise group are random bytes.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Sequence
   * - ``regs``
     - Reset values of every register after an ID read in the first cycle after
       reset, reads and writes of every unlisted address, strobed writes to
       the staging registers and ``IRQ_ENABLE``, writes to read-only
       registers, ``CYCLE`` against the testbench's cycle count, and a second
       reset ended by a write.
   * - ``push_refusals``
     - Check 1 after an abort with nothing in flight, check 2 with eight slots
       taken (also for a malformed descriptor), every malformed check 3 to 9
       on a fixed legal descriptor, and check 1 ahead of a malformed one.
       After the idle abort ``ERR_LAYER`` and ``ERR_ADDR`` must read zero.
       ``MALFORMED`` and ``ABORT`` are then held together and cleared one at
       a time, with check 1 in between.
   * - ``reset_mid``
     - Two layers pushed, reset during reads, inside a write burst or at a
       random time, an access in the first cycle after reset, reset values,
       then a new layer that must complete correctly. The reset starts in the
       wait states of the push of a third staged layer. That access, writes to
       ``IRQ_ENABLE`` and ``PUSH``, and random AXI valids, readies and payloads
       are held through the reset and go quiet only in its last cycle, so a
       transfer taken in reset fails the test.
   * - ``abort_write``
     - Two layers pushed and an abort inside a write burst. No new burst may
       start more than eight cycles after the abort completes. The records,
       ``ERR_STATUS``, ``ERR_LAYER`` and the drain are checked, and a new
       layer runs after the error is cleared.
   * - ``push_after_error``
     - Three layers pushed with long latencies. Every B response is held,
       and once 8 writes are outstanding the oldest read of a later layer is
       held as well, until 16 reads are outstanding. That read is then
       answered with SLVERR or DECERR, and B responses are held until it is
       taken. When the limits are not full after 50,000 cycles of holding,
       the latencies return to normal and the test waits up to 350,000 more
       cycles for the same state to come about by itself. A push while
       draining must be refused with check 1. As soon as ``ERR_STATUS``
       reads nonzero it is cleared and the staged layer is pushed at once
       (odd seeds first check ``ERR_LAYER``, ``ERR_ADDR``, ``IRQ_STATUS`` and
       ``STATUS``). The records, the bytes of the earlier layer and the new
       layer are checked.
   * - ``flat``
     - Random layers back to back (``+layers=N``, 5 by default). Most seeds
       plant one fault in one layer (illegal weight code, malformed record,
       SLVERR or DECERR on one of its tensors), expect the later layers to be
       cancelled, and run one more layer after the error is cleared. On
       seeds with SLVERR or DECERR, no burst that touches the failing or a
       later layer's ranges may start, and no strobed beat may land in their
       outputs, more than eight cycles after the first error response is
       taken.

Random layers
-------------

Random runs use a generate-then-check flow. The testbench first runs with
``+draw=FILE``, which keeps the block in reset, draws the layers and their
sequence with its constraint classes, and writes them as a stimulus file
without expectations: the memory image, the ``desc`` lines, the error ranges
and the abort, reset and ``wait_idle`` points.
``dv/model/rand_expect.py DRAWN STIM`` then runs the reference model on that
file and adds the push refusals, the records and the expected output bytes.
The third step runs the completed file like any other case. Expected values
therefore come from the model alone, and the testbench needs no model at run
time.

``gw_tb_rand_layer`` holds the descriptor as random fields with constraints.
Pitches follow in ``post_randomize``, and the sequence class fills tensors,
weight blobs and parameter tables with the testbench's own generator, because
``randomize()`` is slow in Verilator and mishandles constraints on array
sizes. The fields cover:

* Kernel, stride, pooling, padding per side (none, some or all) and zero
  point.
* Width and height from 1 to 512, drawn small in most layers and from 64 to
  512 in wide ones, input channels from 1 to 1,024, 1 to 64 output-channel
  groups, and partial depthwise groups.
* Dense, pitched and row-interleaved layouts of input and output, pitches
  that are not a multiple of 16, and bases at any byte, at 16 bytes, at a page
  and just below a page.
* Input row and channel pitches below the row length and down to zero
  (overlapping rows and channels, legal for an input only).
* Heights of 73 to 512 rows in one tall map in five, with at most six
  columns.
* In half the layers, odd width and height under stride 2 with right
  padding, and an odd convolution output under 2×2 pooling.
* One tensor allocation in 25 placed downwards from the top of the address
  space, the first ending on byte 0xFFFF_FFFF.
* Weights that are random, of maximum magnitude (±224), of cancelling terms or
  small, with zero codes past the last input channel.
* Records with a scale placed to the expected accumulator spread, exact ties
  (one term 2^a and a shift of a + 1 or more), saturating scales, shift 0,
  shift 31 with a 2^23 term, full, ReLU, ReLU6 and tight clamps, and disabled
  terms that carry an exponent.

The simulator picks the bucket of every ``dist`` before it solves the other
constraints, so a weight is given only where any pick of the other buckets
leaves the layer solvable. Kernels are weighted 5 to 3 to 3 (3×3, 1×1,
depthwise), without depthwise in the page-boundary profile. Padding is
weighted 3 to 4 to 3 (none, some, all) on 3×3 and depthwise layers of at
least three rows and columns. A 1×1 layer has no padding, a 3×3 layer of the
page-boundary profile pads every side, and smaller maps take the padding
that the solver finds. Pooling has no weight. The odd shapes are drawn only
on maps below 512 on both sides.

A layer or segment that ``randomize()`` cannot solve is an error, as is a
layer whose work stays above its limit after 40 draws, and the drawing then
fails the run. Before the weights were arranged this way, 1,216 of the
2,990 ``randomize()`` calls of seeds 1 to 64 failed and were drawn again, so
1×1 layers made up 13.5% of the layers and pooled layers 17.5%. In the
draws of seeds 1 to 64 every call is solved, and of the 1,668 layers 28.8%
are 1×1, 42.8% 3×3 and 28.4% depthwise (27%, 46% and 27% by weight), and
16.5% pooled, where the weight that was dropped asked for 30%. Of the 496
segments 24.2% are clean, 4.0% queue full, 13.5% chain, 9.1% error, 7.5%
abort, 8.5% reset, 5.2% idle abort, 13.9% chain error, 10.1% chain abort
and 4.0% chain reset, against weights of 24%, 4%, 16%, 12%, 8%, 8%, 4%,
12%, 8% and 4%.

Shapes are drawn within profiles so that no layer runs more than about
24,000 beats and 16-byte words. The profiles are small maps, wide maps of few
channels, deep layers of small maps, many output groups, tall maps, and dense
outputs of 505 to 511 columns at a page boundary, whose first two rows form
one 64-beat write burst. A chained layer takes its shape from its producer. Tags
count the layers of a run, so each is unique.

``gw_tb_rand_seq`` draws segments with ``gw_tb_rand_segment``. Each segment
except a reset ends with ``wait_idle``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Segment
     - Traffic
   * - clean
     - One to five independent layers back to back. One descriptor in eight
       is broken for a push check from 3 to 9 and must be refused.
   * - queue full
     - Nine to eleven short layers, so that pushes find all eight slots taken.
       A malformed push that finds them taken is refused with check 2.
   * - chain
     - An exact chain of two or three layers, or in one such segment in seven
       a chain of eight to ten short layers (at most 3,000 beats and words
       each, and at most eight in a chain reset segment, so that no record is
       popped before the reset) so that pushes find every slot taken, two
       producers writing the
       channel halves of one tensor and its reader, a reader of some channels
       or some rows of a producer's output, or a layer whose output lies over
       the input of the layer before it.
   * - error
     - One to four layers, one with an illegal weight code, a malformed
       record, or an SLVERR or DECERR range on its input, weights, records or
       output, and in one segment of four a second fault in a later layer.
   * - abort
     - One to four layers and an abort 0 to 6,000 cycles after the last push,
       or inside the first write burst after up to 1,000 cycles.
   * - reset
     - One to four layers and a reset 0 to 6,000 cycles after the last push.
   * - chain error
     - A chain as above with one fault in the producer or the consumer
       (illegal weight code, malformed record, or SLVERR or DECERR on input,
       weights, records or output), and in one segment of four a second fault
       in a later layer.
   * - chain abort
     - A chain as above and an abort 0 to 6,000 cycles after the last push or
       inside the first write burst. A resume segment follows, which pushes
       the same chain again with new tags, weights and records over the same
       tensors, and in one of two cases one more independent layer.
   * - chain reset
     - A chain as above and a reset 0 to 6,000 cycles after the last push.
   * - idle abort
     - An abort with nothing in flight and a push that is refused with
       check 1.

The model follows the testbench's slot count, so it knows when a push finds
the queue full. Layers of an error segment that come after the failing layer
are cancelled, or refused with check 1 once the error is logged, which the
testbench accepts in place of the CANCELLED record. An abort can reach any
layer of its segment, so those layers get ``record_abort`` and ``out_ok``
lines. Memory is allocated afresh for every tensor with 48 bytes between
tensors, so an error range touches only the layer it was drawn for. Input
error bytes are drawn from rows and columns that a written output reads,
because stride 2 and pooling leave the last ones unread. The error byte of
an error or chain error segment is the first byte of its tensor in one case
in four, the last byte that the layer reads or writes in one in four, and any
used byte otherwise. The watchdog of a random run adds 200,000 cycles for each
``abort_in_burst``, the wait after which the abort is written without a burst.

The drawn file carries a line ``# lanes N`` with the lane count of the build
(``GW_LANES``, 16 when undefined), which ``rand_expect.py`` reads, so the
random classes also run on the reduced build.

Plusargs
--------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Meaning
   * - ``+stim=FILE``
     - Stimulus file, ``stim.txt`` by default.
   * - ``+test=NAME``
     - Directed test.
   * - ``+seed=N``
     - Seed of a directed test.
   * - ``+layers=N``
     - Layer count of the ``flat`` test, and the least number of layers drawn
       with ``+draw``.
   * - ``+draw=FILE``
     - Draw a random run from ``+seed`` and write it to FILE.
   * - ``+trace``
     - Print every AXI address handshake, W beat, last R beat and B
       response.
   * - ``+perf_trace``
     - In a case with ``util_min`` or ``gap_max``, print every 256 cycles
       the busy array cycles, the idle cycles waiting for lines and for
       output space, the R beats and the cycles with no read outstanding.
   * - ``+rd_min=N``, ``+rd_max=N``, ``+wr_min=N``, ``+wr_max=N``,
       ``+stall=N``, ``+timeout=N``
     - Override the memory model and the watchdog.
   * - ``+dependent_ready``
     - The memory model takes AR only while no R beat waits, AW only while no
       B response waits, and W only for an accepted AW, so a block that held
       an address handshake on a data or response handshake would hang. A
       case selects it with its ``plusargs`` key.
   * - ``+aw_waits_w``
     - The memory model raises ``awready`` only in a cycle in which
       ``wvalid`` is high for the burst of the waiting AW, or once W beats of
       that burst have been taken. ``arready`` and ``wready`` keep only the
       ``stall`` draws, so a block whose W data waits for the AW handshake
       hangs. With ``+dependent_ready`` as well, ``wready`` no longer waits
       for an accepted AW, because the two rules together would deadlock any
       manager.
   * - ``+read_words_check``
     - Fail a read of any 16-byte word that holds no byte of a pushed layer's
       input, weight blob or parameter table.

Running
-------

``dv/run_tests.py`` builds the testbench once with Verilator into
``build/tb``, with assertions on and a random initial state, and runs each
selected case. A case file is turned into ``stim.txt`` in the case's run
folder by ``dv/model/gen.py CASE OUTDIR``. Every simulation gets
``+verilator+rand+reset+2`` and a seed derived from the case. Cases listed in
``dv/known_failures.txt`` (a name and a reason per line) that fail count as
XFAIL and do not fail the run. The runner ends with the line
``N passed, N failed`` and exits non-zero when any other case failed, could
not be generated or built, or ended without a result line.

Random runs are the cases ``rand_sN``, where N is the seed of the drawing and
of the simulation. ``make test`` runs seeds 1 to 64 with at least 24 layers
each. Seeds that are a multiple of 4 are simulated with ``+aw_waits_w``,
which changes no drawn layer. ``make soak`` runs 200 seeds from 1000 instead
of the fixed ones (``SOAK_SEEDS`` and ``SOAK_BASE`` set the count and the
first seed), and ``SOAK_CONFIG=reduced`` runs them on the reduced build with
the reduced case folder. It is not part of CI. A random case is selected by its exact name, so any
seed can be rerun alone, and for every failing random case the runner prints
the command that reruns it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Option
     - Meaning
   * - ``PATTERN ...``
     - Run the cases whose names contain the text or match the glob.
   * - ``--perf``
     - Run only the cases with ``util_min`` or ``gap_max`` targets.
   * - ``--accuracy``
     - Add the accuracy layers.
   * - ``--jobs N``
     - Parallel simulations, the number of CPUs by default.
   * - ``--coverage``
     - Build into ``build/tb_cov`` with line and functional coverage and
       merge the results of every case.
   * - ``--stim FILE``
     - Run a stimulus file as a case.
   * - ``--no-build``
     - Reuse the last build.
   * - ``--soak N``
     - Run N random seeds from ``--soak-base`` instead of ``rand_s1`` to
       ``rand_s64``.
   * - ``--soak-base SEED``
     - First seed of ``--soak``, 1000 by default.
   * - ``--layers N``
     - Layers drawn per random seed, 24 by default.
   * - ``--timeout S``
     - Wall-clock limit per case in seconds, 3,600 by default.
   * - ``--define NAME=VALUE``
     - Verilog define for the build, which then goes to its own folder under
       ``build/``. ``make reduced-test`` builds the reduced configuration this
       way.
   * - ``--design FILE``
     - File list or source to build instead of ``rtl/gw.f`` and
       ``rtl/chk/chk.f``.
   * - ``--cases DIR``
     - Case folder to use instead of ``dv/tests/cases``.
   * - ``--list``
     - Print the selected case names and stop.

