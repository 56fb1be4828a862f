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
       returns in order.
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
       count (decimal).
   * - ``abort_at N``
     - Write ``CTRL.ABORT`` N cycles after the last push (decimal).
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
``abort_at`` and ``wait_idle`` form the sequence that the testbench runs, and
``abort_at`` counts from the completion of the last push before it. All other
directives may stand anywhere.

Checks
------

Records are read from ``REC_INFO`` and the registers after it, popped, and
matched in push order against the ``record`` lines. The tag, the cause and the
saturation count must all match. A push refused with check 1 while the
expected record at its place has cause CANCELLED stands for that record,
because the layer came after a failing one. Other refusals fail the test unless
``push_expect`` names them.

For every record with a cause from WEIGHT_CODE to ABORT, ``IRQ_STATUS.ERROR``
and the bit of the cause in ``ERR_STATUS`` must be set, and ``ERR_LAYER`` must
hold the tag and cause. ``ERR_ADDR`` must be the address of a burst that got
the error response for SLVERR and DECERR, and zero otherwise. ``irq_done`` and
``irq_error`` must equal the status bits under their enables, and they may
fall only after a write to ``IRQ_STATUS`` or ``IRQ_ENABLE``.

A byte in both an ``out`` and a ``may_write`` range may be written any number
of times, and only its value at the end is checked. At the end the testbench
waits for a quiet bus, reads ``STATUS``, which must be zero in bits 11:0, and
compares the memory with every ``out`` byte.

The AXI monitor checks every burst against the AXI behaviour of the
specification: INCR bursts of 16-byte beats with ID 0 and the fixed cache
attributes, aligned addresses, the burst length and outstanding limits, no
4 KiB crossing, WLAST and RLAST on the last beat, W only after its AW, and
VALID with its payload held until READY. While ``rst_n`` has been low for more
than one edge, ``pready``, ``m_axi_rready``, ``m_axi_bready`` and every VALID
output must be low. The first edge of a reset is not checked, because the
reset is synchronous.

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
   * - ``reset_mid``
     - Two layers pushed, reset during reads, inside a write burst or at a
       random time, an access in the first cycle after reset, reset values,
       then a new layer that must complete correctly.
   * - ``abort_write``
     - Two layers pushed and an abort inside a write burst. No new burst may
       start more than four cycles after the abort completes. The records,
       ``ERR_STATUS``, ``ERR_LAYER`` and the drain are checked, and a new
       layer runs after the error is cleared.
   * - ``flat``
     - Random layers back to back (``+layers=N``, 5 by default). Most seeds
       plant one fault in one layer (illegal weight code, malformed record,
       SLVERR or DECERR on one of its tensors), expect the later layers to be
       cancelled, and run one more layer after the error is cleared.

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
     - Layer count of the ``flat`` test.
   * - ``+trace``
     - Print every AXI address handshake, W beat, last R beat and B
       response.
   * - ``+rd_min=N``, ``+rd_max=N``, ``+wr_min=N``, ``+wr_max=N``,
       ``+stall=N``, ``+timeout=N``
     - Override the memory model and the watchdog.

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

