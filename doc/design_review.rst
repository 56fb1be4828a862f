Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. The plan was fixed for every case
below. The last column names the test or run that covers the case. Test names
are case files in ``dv/tests/cases`` run by ``make test``, or unit testbench
targets.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 26 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A single-pass layer with several groups (depthwise 56×56×64) changed
       group while the next group's parameter records were still behind
       activation bursts, so hundreds of pixels used the previous group's
       bias, scale and clamp.
     - high
     - The beat tag names a parameter slot, gw_post holds eight slots, and a
       segment issues only when its slot is loaded.
     - TBD
   * - 2
     - An illegal weight code in the next layer, fetched while the current
       layer computed, was charged to the current layer, and the next layer
       got no record. A write error on a layer's last burst likewise failed
       the next layer.
     - high
     - Errors are charged to the layer whose request caused them. Earlier
       layers complete normally, later ones are cancelled, and every accepted
       descriptor gets exactly one record.
     - TBD
   * - 3
     - 3×3 with padding 1 on a 1×1 map with pooling has an empty output. No
       write was issued, the layer never completed, and every later layer
       waited behind it.
     - high
     - An empty output is refused at push (check 7). Completion means last
       beat retired and all issued writes acknowledged.
     - TBD
   * - 4
     - After an R-channel SLVERR with 15 reads of 512 bytes outstanding,
       software cleared the error and pushed, and the old layer's beats and
       responses arrived among the new layer's.
     - high
     - Pushes are refused while draining, and records are written only when
       nothing is outstanding. A reset of the block alone is preceded by an
       abort.
     - TBD
   * - 5
     - On one-port macros with pixels interleaved over macros, a 10×5 output
       put pixel 48's write and pixel 0's read in one macro in the same cycle
       at the pass wrap.
     - medium
     - Pixel-pair words read once and written once per pass, with a one-pair
       write buffer covered by the bypass.
     - TBD
   * - 6
     - Chained 56×56 layers waited for the producer to complete, leaving about
       1,450 idle cycles against 64.
     - medium
     - Per-group row watermarks gate each line read of an exact chain.
     - TBD
   * - 7
     - Depthwise with a planar input fetched one 56-byte row per burst, which
       kept the array at most about 31% busy.
     - medium
     - Per-channel runs of 512 bytes or more, interleaved across channels,
       with a shorter first run and per-line readiness.
     - TBD
   * - 8
     - Depthwise output in two fixed halves left the writer idle at every
       fill and tile boundary, about 69% busy.
     - medium
     - The output buffer is a ring of row-group slots, drained as each
       completes, across tiles and layers.
     - TBD
   * - 9
     - Strict activation-first read priority fetched two depthwise tiles
       before the first weight block, so the first beat came at about cycle
       7,000.
     - medium
     - The fetch walker issues in need order, and depthwise weight blocks are
       288 bytes.
     - TBD
