Test plan
=========

Grasswren-CNN is verified at the top level by one class-based testbench that
drives ``gw_top`` through its flat ports. Expected tensors and records come
from the transaction-level reference model, which the case generator runs on
each case file, or, for the directed tests, from the testbench itself on
layers whose outputs follow from the parameter records alone. Every run starts
from a random initial state with assertions on and the bound checkers
compiled in. The testbench, its checks and the stimulus format are described
in the testbench document. Unit testbenches and formal proofs are planned
separately for the units that carry them.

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
   * - Check 1 (error held or draining)
     - ``dir_push_refusals``, ``abort_idle``
   * - Check 2 and the eight completion slots
     - ``dir_push_refusals``, ``conv3x3_queue_full``
   * - 3×3 arithmetic, accumulation over many chunks
     - ``conv3x3_random_s101`` to ``s106``, ``conv3x3_cin1024``,
       ``conv3x3_cin1024_maxmag``, ``conv3x3_maxmag``, ``conv3x3_groups64``
   * - Terms that cancel, rounding ties, shifts 0 and 31, saturation, clamps
     - ``conv3x3_cancel``, ``conv3x3_round_ties``, ``conv3x3_shift0``,
       ``conv3x3_shift31``, ``conv3x3_saturate``, ``conv3x3_clamp``
   * - 1×1 layers, partial chunks, stride 2
     - ``conv1x1_basic``, ``conv1x1_cin1024``, ``conv1x1_stride2``,
       ``conv1x1_single_pass_groups``
   * - Depthwise layers and partial groups
     - ``dw_c5``, ``dw_c20``, ``dw_odd_width``, ``dw_single_pass_groups``,
       ``dir_flat``
   * - Stride 2 on odd widths with right padding
     - ``stride2_odd_right_pad``, ``stride2_dw_odd_right_pad``,
       ``stride2_even_nopad``
   * - Padding on small maps and the widest map
     - ``conv3x3_map1x1_pad``, ``conv3x3_width512``
   * - Pooling, odd last row and column dropped
     - ``pool_conv3x3``, ``pool_1x1``, ``pool_dw``, ``pool_stride2``
   * - Unaligned bases and pitches, interleaved layouts
     - ``conv3x3_unaligned_pitch``, ``conv3x3_unaligned_blob``,
       ``conv3x3_interleaved``, ``dir_flat``
   * - Accumulator wrap on odd pixel counts
     - ``conv3x3_out7x7``, ``conv3x3_out10x5``
   * - Parameter hand-over at group changes of single-pass layers
     - ``conv3x3_single_pass_groups``, ``conv1x1_single_pass_groups``,
       ``dw_single_pass_groups``
   * - Illegal weight codes, including positions past C
     - ``err_weight_code_next``, ``err_weight_code_padding``, ``dir_flat``
   * - Malformed parameter records
     - ``err_param_malformed``, ``err_param_bounds``, ``dir_flat``
   * - SLVERR and DECERR on reads and writes, ``ERR_ADDR``
     - ``err_slverr_read``, ``err_slverr_weights``, ``err_slverr_last_write``,
       ``err_decerr_read_next``, ``err_decerr_last_write``, ``dir_flat``
   * - Error charged to the oldest failing layer, later layers cancelled
     - ``err_oldest_wins``, ``err_weight_code_next``, ``dir_flat``
   * - Abort while idle, while computing and inside a write burst
     - ``abort_idle``, ``abort_write_burst``, ``abort_write_burst_late``,
       ``dir_abort_write``, ``dir_push_refusals``
   * - Reset during traffic with the interconnect reset alongside
     - ``dir_reset_mid``
   * - Chained layers, reads that wait for acknowledged writes
     - ``conv3x3_chain``, ``conv3x3_chain_last_slot``, ``conv3x3_queue_full``
   * - Writes that wait for an older layer's reads
     - ``conv3x3_chain_pingpong``
   * - Interrupt levels and enables
     - every case, ``dir_push_refusals`` (``irq_error`` on a malformed push),
       ``dir_flat`` (random enables)
   * - AXI protocol, outstanding limits, 4 KiB rule, W after AW
     - every case
   * - No output byte written twice, no byte outside the outputs written
     - every case
   * - The 40 accuracy layers with scales fitted to four terms, bit-exact
       against the model
     - ``accuracy/acc01`` to ``acc40`` (``dv/run_tests.py --accuracy``)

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
``dv/run_tests.py --coverage`` and read from the merged coverage data.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Covergroup
     - Cover points and bins
     - Hit by
   * - ``layer_cg``, at every accepted push
     - kernel (3×3, 1×1, depthwise), stride, pooling, padding (none, some,
       all), width (1, 2 to 15, 16 to 63, 64 to 511, 512), odd width, height
       (1, 2 to 15, 16 and more), input channels (1, 2 to 3, 4, 5 to 35, 36,
       37 to 1023, 1024), output-channel groups (1, 2 to 63, 64), partial
       group, dense input and output, 16-byte aligned input and output base.
       Crosses of kernel with stride, pooling and padding, and of stride with
       odd width.
     - the layer cases, ``dir_flat``
   * - ``push_cg``, at every push
     - check code 0 to 9, slots in use 0 to 8
     - push cases, ``dir_push_refusals``, ``conv3x3_queue_full``
   * - ``record_cg``, at every record
     - cause 0 to 6, saturation count zero or not
     - error and abort cases, ``dir_flat``
   * - ``read_cg``, at every AR handshake
     - burst length (1, 2 to 31, 32), reads outstanding (1, 2 to 8, 9 to 15,
       16), burst ending on a 4 KiB boundary
     - large layers, performance cases
   * - ``write_cg``, at every AW handshake
     - burst length (1, 2 to 63, 64), writes outstanding (1, 2 to 7, 8),
       burst ending on a 4 KiB boundary
     - large layers, performance cases
   * - ``strobe_cg``, at every W beat
     - no strobe, partial strobe, full strobe
     - unaligned cases, abort and error cases
   * - ``response_cg``, at every last R beat and B response
     - OKAY, SLVERR, DECERR
     - error cases, ``dir_flat``
   * - ``event_cg``
     - abort while idle, while reading, inside a write burst, reset in
       traffic
     - abort cases, ``dir_abort_write``, ``dir_push_refusals``,
       ``dir_reset_mid``

Known failures
--------------

A case that fails stays in the suite and is listed in
``dv/known_failures.txt`` with its reason until it passes. The runner reports
such a case as XFAIL and does not fail the run for it, and reports a listed
case that passes as XPASS so that the line can be removed.
