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

Every write outside ``out`` and ``may_write`` bytes fails the test. A test
passes when every expected record has arrived and matched, every ``out`` byte
has been written once with its value, no check has failed and the watchdog has
not fired.
