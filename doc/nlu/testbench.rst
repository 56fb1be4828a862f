Nonlinear unit testbench
========================

The top-level testbench drives gw_nlu_top through its flat ports with the
convolution engine's testbench classes: the APB driver, the AXI memory model
with random latency, stalls and error ranges, the AXI protocol monitor, the
stimulus reader and the scoreboard. Classes of the nonlinear unit extend them
where the register map, the record or the descriptor differs. A scoreboard
compares every written byte and every completion record with the expectations
of a stimulus file, and a cycle watchdog ends every run.

Random runs
-----------

Random runs use the engine's generate-then-check flow in three steps. The
testbench first runs with ``+draw=FILE`` and ``+seed=N``, keeps the block in
reset, draws descriptors and their sequence with its constraint classes, and
writes them to FILE (the drawn file). ``dv/nlu/model/rand_expect.py DRAWN
STIM`` then runs the reference model over the drawn file and writes a
stimulus file with every expectation. The testbench finally runs that
stimulus file like any other case.

The drawn file is a stimulus file without expectations. It holds these
directives, with the meaning and number format of the stimulus file:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Line
     - Meaning
   * - ``seed D``
     - First line. Seed of the drawing, also used for the memory model.
   * - ``rd_latency MIN MAX``, ``wr_latency MIN MAX``, ``stall P``
     - Memory model settings, copied to the stimulus file.
   * - ``# segment KIND count N delay D``
     - Start of a segment of the sequence (KIND and N decimal, see below).
   * - ``desc W0 ... W11``
     - The twelve staging words ``D_IN_BASE`` to ``D_TAG`` in register
       order, pushed in file order.
   * - ``abort_at N``, ``abort_in_burst N``, ``reset_at N``, ``wait_idle``
     - Sequence points, as in the stimulus file.
   * - ``error LO HI KIND RESP``
     - Error range, as in the stimulus file. KIND is ``read`` or ``write``,
       never ``both``.
   * - ``mem ADDR BYTES``
     - Memory image, at most 256 bytes a line, in ascending address order.
   * - other lines starting with ``#``
     - Comments, which the model ignores.

``rand_expect.py`` copies ``seed``, ``rd_latency``, ``wr_latency``,
``stall``, the segment comments, the ``desc`` lines, the sequence points and
the ``mem`` and ``error`` lines in their order, and adds:

* ``timeout N`` of 100,000 cycles plus ten times an estimate of the run
  (per accepted descriptor 400 cycles, plus its input words once for SIGMOID
  and TANH or three times for softmax, plus its output words, plus the delay
  of every ``abort_at``, ``abort_in_burst`` and ``reset_at``), plus 200,000
  cycles for every ``abort_in_burst``.
* ``push_expect refused CODE`` after every push that must be refused.
* ``out`` lines for the output bytes of every descriptor that completes OK,
  with the memory written by the descriptors before it in push order.
* ``may_write`` ranges for the output rows of every descriptor that fails, is
  cancelled or is lost to a reset.
* ``record`` lines in push order, and for abort segments ``record_abort`` and
  ``out_ok`` lines.

The model follows the testbench's record pops to know when a push finds every
completion slot taken. The testbench pops records only in two places: at
``wait_idle`` it pops every record owed, and after a push refused with check
2 it pops exactly one record, waiting for it, and pushes the same descriptor
again. Between a segment comment and the next ``wait_idle`` or ``reset_at``
the slots taken are therefore the accepted pushes minus those pops, and a
malformed push that finds eight slots taken is refused with check 2 and not
pushed again. A segment starts with no slot taken.

For a descriptor that does not complete OK the record line carries the
cause and ``-`` for the saturation count, which the specification leaves
open. The testbench itself requires a count of zero for CANCELLED records.
For ``record_abort`` the count is that of the full run, which applies when the
record is OK. A push refused with check 1 after a failing descriptor stands
for a CANCELLED record, as in the engine's testbench.

The segment kinds are numbered as in the engine's drawn file:

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - KIND
     - Segment
     - Traffic
   * - 0
     - clean
     - One to five independent descriptors. One in eight is broken for one
       of the push checks 3 to 9 and must be refused.
   * - 1
     - queue full
     - Nine to eleven short independent descriptors, so that pushes find
       every slot taken.
   * - 2
     - chain
     - Two or three descriptors, or eight to ten short ones, in which each
       reads the previous one's output, runs exactly in place on the same
       tensor, or writes over the previous one's input.
   * - 3
     - error
     - One to four descriptors, one with an SLVERR or DECERR range on an
       input or output byte, and in one segment of four a second range on a
       later descriptor.
   * - 4
     - abort
     - One to four descriptors and ``abort_at D`` or ``abort_in_burst D``.
   * - 5
     - reset
     - One to four descriptors and ``reset_at D``, with no ``wait_idle``
       after it.
   * - 6
     - idle abort
     - ``abort_at 0`` with nothing pending, which does nothing, then one
       descriptor that must complete normally.
   * - 7
     - chain error
     - A chain with one error range, and in one segment of four a second.
   * - 8
     - chain abort
     - A chain and an abort, then a ``wait_idle`` and a resume segment.
   * - 9
     - chain reset
     - A chain of at most eight descriptors and ``reset_at D``.
   * - 10
     - resume
     - The aborted chain pushed again with new tags, and sometimes one more
       independent descriptor.

Every segment except a reset ends with ``wait_idle``. Tensors are allocated
afresh with at least 48 bytes between them, so that no two tensors share a
16-byte word and an error range touches the bursts of one descriptor only,
except where a chain shares a tensor on purpose. Error bytes are always input
or output element bytes, never gap bytes between rows. Output pitches never
let two output elements share a byte. Tags count the descriptors of a run, so
each is unique.
