Nonlinear unit testbench
========================

The top-level testbench drives gw_nlu_top through its flat ports with the
convolution engine's testbench classes: the APB driver, the AXI memory model
with random latency, stalls and error ranges, the AXI protocol monitor, the
stimulus reader and the scoreboard. Classes of the nonlinear unit extend them
where the register map, the record or the descriptor differs. A scoreboard
compares every written byte and every completion record with the expectations
of a stimulus file, and a cycle watchdog ends every run.

Structure
---------

The testbench top ``tb_nlu_top`` instantiates gw_nlu_top with the engine's
APB and AXI interfaces and clocks one environment object. It takes the port
connections from ``dv/tb/gw_tb_ports.svh`` and the clock and start-up from
``dv/tb/gw_tb_start.svh``, which the engine's ``tb_top`` includes as well. The
classes live in ``gw_nlu_tb_pkg``, which imports the engine's ``gw_tb_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Class
     - Function
   * - ``gw_nlu_tb_env``
     - Extends ``gw_tb_env`` with the register map and record of the block,
       the abort rules of the specification, the directives of its stimulus
       file and the perf monitor.
   * - ``gw_nlu_tb_stim_reader``
     - Extends the engine's stimulus reader with the directives below that the
       engine lacks or reads differently.
   * - ``gw_nlu_tb_desc``
     - Descriptor fields, the staging words, the tensor ranges and the
       specification's ratio stage.
   * - ``gw_nlu_tb_perf``
     - Counts the beats of every descriptor at the AXI ports by their
       addresses, with the first AR, the last B and the idle cycles of each
       data channel.
   * - ``gw_nlu_tb_coverage``
     - Covergroups, sampled by the environment and the AXI monitor.
   * - ``gw_nlu_tb_rand_desc``, ``gw_nlu_tb_rand_seq``
     - Random descriptors and runs.
   * - ``gw_nlu_tb_directed``
     - Directed tests.

The engine's APB driver, AXI memory model, AXI monitor and scoreboard are used
as they are. The environment, the AXI monitor and the stimulus reader of the
engine have hooks for this block: the coverage is a ``gw_tb_sampler``, and
the record read, the record checks, the abort group, the error state, the
reader and the sequence are virtual methods.

Stimulus files
--------------

Every case of the nonlinear unit is turned by ``dv/nlu/model/gen.py CASE.json
OUTDIR`` into ``OUTDIR/stim.txt``, which the testbench reads at start. The
format is that of the convolution engine's stimulus file (see the engine's
testbench document, section "Stimulus file"): plain text, one directive per
line, ``#`` lines are comments, numbers are hexadecimal without a prefix
except where marked decimal, and byte strings are runs of hex digits in
ascending address order, at most 256 bytes a line. The directives below keep
their engine meaning unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Directive
     - Meaning
   * - ``seed D``
     - Seed of the memory model's random choices (decimal).
   * - ``rd_latency MIN MAX``, ``wr_latency MIN MAX``
     - Read latency and write-response latency per burst, drawn uniformly
       (decimal cycles).
   * - ``stall P``
     - Percent probability per cycle of stalling each AR, AW, R and W
       handshake (decimal).
   * - ``timeout N``
     - Watchdog limit in cycles (decimal). Unless a case gives it, it is
       computed as for random runs (see "Random runs").
   * - ``error LO HI KIND RESP``
     - Bursts that touch a byte of the closed range LO to HI get RESP
       (``slverr`` or ``decerr``). KIND is ``read``, ``write`` or ``both``.
       A read burst touches every byte of the 16-byte words it covers.
   * - ``mem ADDR BYTES``
     - Initial memory content.
   * - ``desc W0 ... W11``
     - The twelve staging registers ``D_IN_BASE``, ``D_OUT_BASE``,
       ``D_IN_ROW_PITCH``, ``D_IN_CH_PITCH``, ``D_OUT_ROW_PITCH``,
       ``D_OUT_CH_PITCH``, ``D_SHAPE``, ``D_CHANNELS``, ``D_FUNC``,
       ``D_SCALE``, ``D_OUT_ZERO`` and ``D_TAG``, in this order, written and
       then pushed with a write to ``PUSH``. Descriptors are numbered from 0
       in file order, refused ones included. A push refused with check 2 that
       no ``push_expect`` names is pushed again after the testbench has
       waited for one record and popped it.
   * - ``push_expect refused CODE [keep]``
     - The preceding push must answer with ``pslverr`` and ``ERR_CHECK`` must
       read CODE (decimal). For codes 3 to 9 ``ERR_STATUS.MALFORMED`` and
       ``IRQ_STATUS.ERROR`` must be set. For codes 1 and 2 ``ERR_STATUS`` and
       ``IRQ_STATUS.ERROR`` must keep the values they had before the push.
       The testbench then writes 1 to ``ERR_STATUS.MALFORMED`` alone, so that
       an error logged meanwhile by a running descriptor stays. With
       ``keep`` it writes nothing, and the next push finds ``ERR_STATUS`` set.
   * - ``hold_records``
     - Pop no record until the next ``wait_idle``, which waits until
       ``STATUS.PENDING`` is zero and then pops and matches the held records.
       Under ``hold_records`` a push finds every slot taken only where a
       ``push_expect refused 2`` follows it.
   * - ``out ADDR BYTES``
     - Expected final memory content. Each of these bytes must be written
       exactly once.
   * - ``may_write LO HI``
     - Bytes in the closed range may be written any number of times with any
       value.
   * - ``out_ok TAG ADDR BYTES``
     - Content of the output of descriptor TAG when the block is idle at the
       next ``wait_idle`` (or at the end), checked only when its record is
       OK. A ``may_write`` range covers the bytes. Bytes that a later
       descriptor of the same group also writes belong to that descriptor's
       ``out_ok`` lines alone.
   * - ``record TAG CAUSE SAT``
     - The next expected record: tag, cause (decimal) and saturation count
       (decimal). SAT is exact, and ``-`` leaves it unchecked. The generator
       gives an exact count for OK records, zero for CANCELLED records and
       ``-`` for SLVERR and DECERR records, whose counts the specification
       leaves open. An OK record also gets ``-`` when its descriptor reads
       bytes that an earlier failed, aborted or lost descriptor left open,
       and its output is then a ``may_write`` range. CAUSE can be ``3/4``
       for a descriptor that meets both an SLVERR and a DECERR range, and
       either cause is then accepted.
   * - ``record_abort TAG SAT [CAUSES]``
     - The next record belongs to a descriptor that an abort can reach. It
       is OK with count SAT (decimal), ABORTED with any count, or CANCELLED
       with count zero. SAT is ``-`` when the descriptor or one ahead of it
       in the run meets an error range, and the record must then not be OK.
       CAUSES (3, 4 or ``3/4``) are those of the descriptor's own error
       ranges, which it can take instead of ABORTED when the error response
       meets the abort. Within the run of ``record_abort`` lines before a
       ``wait_idle`` the records read as OK, ABORTED, at most one such
       failing record, and CANCELLED, in that order.
   * - ``errors STATUS DESC ADDR``
     - ``ERR_STATUS``, ``ERR_DESC`` and ``ERR_ADDR`` when the block is idle
       at the next ``wait_idle`` or at the end, before the testbench clears
       them. STATUS and DESC can each give two values joined by a slash,
       which are accepted in pairs (``8/10 30105/40105``). ADDR is a number,
       or ``burst`` for the address of a burst of the descriptor named by
       ``ERR_DESC`` whose response matches the cause in ``ERR_DESC``. The
       line stands in the sequence before its ``wait_idle``.
   * - ``errors_abort``
     - The same registers after an abort whose reach depends on timing,
       placed after the abort. They follow the records of the
       ``record_abort`` run. With a failing record, ``ERR_STATUS`` must hold
       the bit of its cause, ``ERR_DESC`` its tag and cause, and
       ``ERR_ADDR`` one of its bursts whose response matches that cause.
       Otherwise ``ERR_DESC`` must hold the tag of the first ABORTED record
       with cause 5, or zero when there is none, and ``ERR_ADDR`` must be
       zero. ``ERR_STATUS.ABORT`` is checked as described in "Checks".
   * - ``error_bursts N``
     - The next SLVERR or DECERR record must find exactly N bursts with an
       error response since the last ``wait_idle`` (decimal).
   * - ``abort_at N``
     - Write ``CTRL.ABORT`` N cycles after the last push (decimal).
   * - ``abort_in_burst N``
     - Wait N cycles after the last push, then write ``CTRL.ABORT`` in the
       first cycle in which a write burst has sent some but not all of its
       beats, or after 200,000 cycles without one.
   * - ``reset_at N``
     - Hold ``rst_n`` low for 2 to 12 cycles from N cycles after the last
       push. Every descriptor pushed since the last ``wait_idle`` is lost
       and has no record line.
   * - ``wait_idle``
     - Wait until every accepted descriptor has its record and the block is
       idle, check the ``errors`` line if any, then clear ``ERR_STATUS`` and
       ``IRQ_STATUS``.
   * - ``beat_cycles_max I F CH``
     - The cycles from the first AR to the last B of descriptor I must be
       at most F (decimal fraction) times the beats that descriptor I moves
       on channel CH, ``R`` or ``W``. The monitor counts the R beats of bursts in the 16-byte words
       of the descriptor's input range and the W beats of bursts in the
       words of its output range.
   * - ``beat_cycles I CH``
     - The same figure as ``beat_cycles_max``, printed without a limit.
   * - ``gap_max I J N CH``
     - On the busier data channel of descriptor J, the cycles without a
       beat between the last beat of descriptor I and the first beat of
       descriptor J must be at most N (decimal). The channel is given as for
       ``beat_cycles_max`` by a fourth token, ``R`` or ``W``.
   * - ``gap_min I J N``
     - The cycles between the last B response of descriptor I and the first
       AR of descriptor J must be at least N (decimal). J reads I's output.

The directives ``hold_records``, ``errors``, ``errors_abort``,
``beat_cycles_max``, ``beat_cycles`` and ``gap_min`` and the ``keep`` form of
``push_expect`` are new against the engine's reader, ``gap_max`` takes a
fourth token, and
``util_min`` is not used. The count of a ``record`` line is exact where the
engine's is an upper bound, and the generator writes ``-`` for every failed
descriptor.

A case that runs descriptors on the same memory follows the specification's
ordering. Every ``out`` byte is the value after the last descriptor that
writes it, and a byte written by two descriptors of the file is also inside a
``may_write`` range. Output bytes that two elements of one descriptor share
(16-bit output under pitches that overlap) are given by ``may_write`` alone.
The output rows of a descriptor that does not complete OK are ``may_write``
ranges.

A push refused with check 1 while the expected record at its place has cause
CANCELLED stands for that record, as in the engine's testbench. An abort
while nothing is pending does nothing in this block, so unlike the engine an
idle abort is not followed by a refusal with check 1. The ``keep`` form of
``push_expect`` gives check 1 instead. No descriptor is pushed between an
abort that finds descriptors pending and the next ``wait_idle``, because
whether the drain refuses that push depends on timing.

An abort at an open time can reach a descriptor with an error range. Its
response can then come before the abort, during the abort drain or never,
so the generator writes ``-`` and the causes of its ranges on its
``record_abort`` line, and ``-`` on the lines behind it. The generator
refuses an abort that finds the CANCELLED records of an error drain still
owed, because the testbench would have to tell the drain's records from the
abort's, and an abort group whose descriptor reads bytes that a failed,
aborted or lost descriptor left open, because ``record_abort`` needs the
count of an OK record.

The generator takes the read bursts of a descriptor to cover the 16-byte
words of its input rows and its write bursts those of its output rows, so
error ranges must lie on element bytes, with unrelated tensors at least a
word away. The earliest accepted descriptor whose bursts meet a range fails,
every later one in the same ``wait_idle`` group is cancelled, and the earlier
ones complete OK.

Every ``out`` byte must be written exactly once, and every write outside the
``out`` and ``may_write`` bytes fails the test. A read may touch any byte of
a 16-byte word that holds an input byte of an accepted descriptor.

The generator checks its own expectations before it writes the file. Every
unsaturated output must lie within 1/2 + ε of the exact value f·2^Q + ZY,
with ε of the specification's error bound for the function, Q and vector
length, and a saturated output must be the clamp value with the exact value
at least 1/2 − ε beyond the clamp. A case that breaks the bound fails
generation, and the generator prints the largest distance found per
descriptor.

Checks
------

The checks are those of the engine's testbench (see its testbench document,
section "Checks") with these differences. A record is read from ``REC_INFO``,
``REC_SATURATED`` and ``REC_CYCLES`` and popped with ``REC_POP``. An OK record
must have a nonzero ``REC_CYCLES``, a CANCELLED record a saturation count of
zero, and a record with a count in its ``record`` line must match it exactly
whatever its cause.

The abort takes effect at the end of the cycle in which the write to
``CTRL.ABORT`` has ``pready`` high, which the testbench sees at the APB port.
A descriptor completes only after its last response, so an OK record of an
abort group whose descriptor got an R or B response after the cycle that
follows the abort fails the test. The records of an abort group must read as
OK, ABORTED, at most one SLVERR or DECERR record of the descriptor's own
ranges, and CANCELLED, in that order. A descriptor that issued a read burst
before the abort was written had started, so it must not get a CANCELLED
record unless a failing record comes before it. ``ERR_STATUS.ABORT`` must be
set when a record of the group is ABORTED, when the group has no failing
record and one that is not OK, or when any R or B response came after the
abort took effect, because a descriptor was then pending. It must be clear
when every record had been popped before the abort, and otherwise either
value is accepted.

At the first SLVERR or DECERR record between two waits for idle,
``IRQ_STATUS.ERROR`` must be set, ``ERR_STATUS`` must hold the bit of its
cause, and ``ABORT`` besides when an abort was written, ``ERR_DESC`` must
hold its tag and cause, and ``ERR_ADDR`` must be the address of one of its
bursts whose response matches that cause. The testbench takes the bursts
and their responses from the R and B channels and gives each to the
descriptors whose input or output words it covers. The ``errors`` and
``errors_abort`` lines check the registers again when the block is idle.

In a stimulus run every read burst must cover only 16-byte words that hold an
input byte of a pushed descriptor, which is the engine's ``+read_words_check``
turned on for this block.

The specification gives no latency from an abort to the last new burst, so
the testbench uses the engine's eight cycles. An abort written after every
accepted descriptor's record has been popped is not checked for new bursts,
because it does nothing.

The figure from ``REC_CYCLES`` is printed beside that of ``beat_cycles_max``
but not checked, because ``REC_CYCLES`` of a descriptor pushed behind others
includes their run.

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
* ``mem`` lines for input bytes that the drawn file does not give and that no
  earlier descriptor writes, such as the output of a refused descriptor that
  a chain reads. Their values are a hash of the address, so the reader's
  record and output are known.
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
or output element bytes, never gap bytes between rows. In a chain one
descriptor can meet both ranges, and when their responses differ its record
can have either cause. Output pitches never let
two output elements share a byte. Tags count the descriptors of a run, so each
is unique.

``gw_nlu_tb_rand_desc`` solves small control fields with ``randomize()`` and
draws the values from them in ``post_randomize`` with the run's own
generator. The fields cover:

* Every function, 8-bit and 16-bit output, and exactly in-place
  descriptors (one in ten).
* Planar, row-interleaved and padded layouts of input and output chosen
  separately, with pads of 1 to 40 bytes, and input pitches below the row
  length down to zero.
* Shapes in five profiles: small maps (up to 40x16x24), wide rows of 64 to
  512 elements, deep pixels of 17 to 1,024 channels, tall maps of 16 to 512
  rows, and single elements. A descriptor moves at most 6,000 elements, 600
  in a queue-full segment and 1,200 in a long chain.
* Scales that are tiny (M 1 to 8, K 24 to 31, so that every softmax term is
  equal), huge (M 20,000 to 65,535, K 0 to 2, so that every term but the
  maximum underflows), middling (K 14 to 22) or free.
* ``ZX`` and ``ZY`` at the limits of their range or at zero, and Q at 0, at
  15 or anywhere between.
* Inputs that are random, all at ``ZX``, near ``ZX``, or at −128 and 127.
* Bases at any byte, at 16 bytes, at a page, just below a page, and one
  tensor in 25 from the top of the address space.

A chain descriptor reads the previous output (a 16-bit output as two bytes an
element), runs exactly in place on it, reads some of its channels or rows, or
writes over the previous descriptor's input. A chain that is pushed again
after an abort only reads outputs, so that its first input stays intact.
Segment kinds are drawn with ``randomize()`` on ``gw_nlu_tb_rand_segment``,
whose state follows ``+verilator+seed``, which the runner sets from the seed.
A descriptor or segment that ``randomize()`` cannot solve is an error, and
the drawing then fails the run.

Directed tests
--------------

The plusarg ``+test=NAME`` runs a directed test instead of a stimulus file.
Their descriptors need no model: K is 0 and M at least 32, so that every
nonzero distance underflows, and each output follows from the sign of
x − ``ZX`` (SIGMOID and TANH) or from the number of maxima of its vector
(softmax) through the specification's ratio stage.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Sequence
   * - ``nlu_regs``
     - Reset values after an ID read in the first cycle after reset, reads
       and writes of every unlisted address, strobed writes to every staging
       register and ``IRQ_ENABLE``, writes to read-only and write-only
       registers and to ``REC_POP`` with no record, W1C writes without
       strobes, ``CYCLE`` against the testbench's count, and a second reset
       ended by a write.
   * - ``nlu_push_checks``
     - Every malformed check 3 to 9 on a legal descriptor, check 1 while
       ``MALFORMED`` is set (also ahead of a malformed descriptor), and check
       2 with eight slots taken (also ahead of a malformed one), with
       ``ERR_CHECK``, ``ERR_STATUS``, ``IRQ_STATUS`` and ``STATUS.FULL``.
   * - ``nlu_reset_mid``
     - Two descriptors pushed, reset during reads, inside a write burst or
       at a random time while a third push is held in its wait states with
       random AXI inputs, an access in the first cycle after reset, reset
       values, then a descriptor that must complete correctly.
   * - ``nlu_abort_write``
     - Two descriptors and an abort, inside a write burst on even seeds and
       at the first read of the second descriptor on odd seeds, so that both
       can be running. The drain, the records in the order OK, ABORTED and
       CANCELLED, ``ERR_STATUS``, ``ERR_DESC``, ``ERR_ADDR``, the outputs of
       OK records, and a descriptor after the error is cleared.
   * - ``nlu_abort_error``
     - A write-bound descriptor, a descriptor with an SLVERR (odd seeds
       DECERR) range on its first input byte and a third one queued. The
       abort is written while ``STATUS.DRAINING`` is set after the error
       response. Once ``DRAINING`` falls, ``ERR_DESC`` must name the failing
       descriptor with its cause, ``ERR_STATUS`` must hold its bit and
       ``ABORT``, and ``ERR_ADDR`` must be one of its bursts whose response
       matches that cause. The
       records are OK or ABORTED, the error cause, then CANCELLED.
   * - ``nlu_irq``
     - ``irq_done`` and ``irq_error`` against ``IRQ_STATUS`` and
       ``IRQ_ENABLE``: enabled while set, disabled and enabled again, cleared,
       rising with a record, raised by a malformed push and by an SLVERR
       record.
   * - ``nlu_perf``
     - A perf case, see below.

Performance
-----------

``make nlu-perf`` runs the directed perf cases under read and write-response
latency 50 to 300 and stall probability 0.1, and the case files with perf
lines. The perf monitor assigns every beat to a descriptor by its address.
It takes a write burst's address when its AWVALID rises, because the W beats
of the burst can come before the AW handshake.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Measure
     - Goal
   * - ``nlu_perf_FUNCTIONWIDTH_LAYOUT``, every function at 8-bit and 16-bit
       output, planar and rows, 56x56x64
     - Cycles from the first AR to the last B per beat of the busier data
       channel (``cycles_per_beat_0``)
     - At most 1.25
   * - ``nlu_perf_back_to_back_read_LAYOUT``, ``..._write_LAYOUT``, four
       independent 56x56x16 descriptors
     - Cycles without a beat on the busier channel between the last beat of
       one descriptor and the first of the next (``gap_I_J``)
     - At most 64
   * - ``nlu_perf_short_between_LAYOUT``, 56x56x64 SIGMOID, 1x1x1 SIGMOID and
       56x56x64 SIGMOID, independent
     - Idle cycles of the read channel between each pair (``gap_0_1``,
       ``gap_1_2``), and from the first to the third (``gap_0_2``, printed
       only)
     - At most 64 for each pair
   * - ``nlu_perf_two_short_between_LAYOUT``,
       ``nlu_perf_three_short_between_LAYOUT``, the same with two or three
       1x1x1 SIGMOID descriptors between the long ones
     - Idle cycles of the read channel between each pair (``gap_I_J``), and
       from the first to the last (printed only)
     - At most 64 for each pair
   * - ``nlu_perf_dependent``, a 56x56x16 descriptor that reads the output of
       the one before
     - Idle cycles of the read channel between them (``gap_0_1``), and the
       cycles from the last B of the first to the first AR of the second
     - The AR after the B, and the gap at least the least read plus
       write-response latency

A perf case that misses its goal fails and is listed in
``dv/known_failures.txt`` with its measured figure.

Coverage
--------

``make nlu-coverage`` builds with ``--coverage-line`` and
``--coverage-user``, runs the cases of ``nlu-test``, and reports the line
and branch coverage of ``rtl/nlu/`` against 90% and the hit count of every
covergroup bin, which must all be hit. Lines left out of the figure are listed
with their reasons in ``dv/nlu/tb/coverage_waivers.txt`` and printed with the
report.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Covergroup
     - Bins
   * - ``desc_cg``
     - Function by layout (planar, rows, other) by output width, Q at 0, 1 to
       6, 7, 8 to 14 and 15, M at 1, 2 to 65,534 and 65,535, K at 0, 1 to 30
       and 31, ``ZX`` at −128, 127 and between, ``ZY`` at the 8-bit and
       16-bit limits, in place, chained (input over one of the last four
       outputs), width 1, 2 to 15, 16 to 511 and 512, height 1, 2 to 511 and
       512, channels 1, 2 to 63, 64 to 1,023 and 1,024, and softmax vector
       length (C for SOFTMAX_C, W·H for SOFTMAX_S) 1, 2 to 1,024, 1,025 to
       262,143 and 262,144. The input base, output base, input row pitch and
       output row pitch are each binned as a multiple of 16 or not. Sampled
       at every accepted push.
   * - ``push_cg``
     - Accepted and every refusal code 1 to 9, the slots taken at the push
       (0 to 8), and a malformed push refused with check 2. The slots are
       the accepted descriptors whose records the testbench has not popped.
       A push counts as malformed when its staging words fail one of the
       checks 3 to 7.
   * - ``record_cg``
     - Every record cause crossed with the function of its descriptor, and
       OK records with and without saturation.
   * - ``refusal_cancel_cg``
     - A push refused with check 1 that stands for a CANCELLED record.
   * - ``error_cg``
     - SLVERR and DECERR responses on reads and on writes, and an error
       response while a descriptor pushed earlier still has bursts in
       flight. Sampled at every R beat and B response with an error.
   * - ``cancel_cg``
     - The CANCELLED records behind the first SLVERR or DECERR record
       before a wait for idle (0, 1, 2 or more).
   * - ``order_cg``
     - At every accepted push, a descriptor whose input overlaps the output
       of one of the last four, one whose output overlaps the input of one
       of the last four, and one that overlaps neither while bursts are in
       flight. The ports show when a descriptor is pushed, not when it
       starts, so the last bin stands for a descriptor that runs beside
       independent traffic.
   * - ``read_cg``, ``write_cg``
     - At every AR and AW handshake, the burst length (1, 2 to 31 or 63, 32
       or 64), the bursts in flight with it (1, 2 to 15 or 7, 16 or 8), and
       a read burst that ends on a 4 KiB boundary.
   * - ``strobe_cg``
     - A write burst whose first or last beat has a partial strobe.
   * - ``irq_cg``
     - Every change of ``irq_done`` and ``irq_error``, rising with only its
       own enable set and with both set, and falling because its status bit
       was cleared or because its enable was.
   * - ``abort_cg``
     - One and two ABORTED records in one abort, so one and two descriptors
       running when it came, an abort written during an error drain, an
       abort written inside a write burst, the descriptors pending at an
       abort (0, 1, 2 or more) and an abort that finds descriptors queued.
       The testbench takes a drain from the ports: an SLVERR or DECERR
       response with no abort written before it, then a ``STATUS`` read with
       ``DRAINING`` set, until a ``STATUS`` read shows ``BUSY`` and
       ``DRAINING`` clear or the block is reset. A write burst is open when
       some but not all of its W beats have passed in the cycle in which the
       write to ``CTRL.ABORT`` completes. Pending and queued descriptors are
       counted from the records popped between the abort and the next wait
       for idle, as those with a cause other than OK and those with cause
       CANCELLED. An abort during an error drain is not counted for queued
       descriptors, because the drain cancels descriptors of its own.

Gate level
----------

The synthesized netlist of ``gw_nlu_top`` is simulated in Icarus with the
platform's standard-cell models and behavioural models of its four macro
types. ``dv/gate/gw_gate_fakeram.v`` models ``fakeram7_64x256`` and
``dv/gate/gw_gate_regfile.v`` models ``fakeregfile_128x64``,
``fakeregfile_64x64`` and ``fakeregfile_32x46`` with the pin names of their
Liberty files, because the platform's Verilog models of the register files use
other pins. In both models a word never written reads as X, and a write with
an unknown enable or address makes every word that it may reach X. An unknown
read enable or read address makes the output X, and the output holds between
reads. ``make gate-models`` checks these rules on the two models alone.

The netlist is named by ``NLU_GATE_NETLIST``, which defaults to
``build/syn/results/asap7/grasswren_nlu/nlu/1_2_yosys.v`` as written by
``make synth-nlu``. A missing netlist fails the target, which never starts a
synthesis. Builds and runs are capped at ``GATE_MEM_KB`` of virtual memory,
as for the engine's gate-level targets, and write into ``build/nlu_gate``.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Target
     - Start
     - Run
   * - ``make nlu-gate-test``
     - Every flop at zero, macros unknown
     - The case ``nlu_gate_mix``, checked as below
   * - ``make nlu-gate-test-x``
     - Every flop and macro unknown
     - The same case
   * - ``make nlu-gate-reset``
     - Every flop and macro unknown
     - 16 reset cycles and 32 cycles after, then an ``ID`` read

The zero start replaces the model of the flop cell with
``dv/gate/gw_gate_dff_zero.v`` and takes the other cells from the platform.
The unknown start uses the platform's cell models as they are.
``make nlu-gate`` runs ``gate-models``, ``nlu-gate-test`` and
``nlu-gate-reset``.
``nlu-gate-test-x`` does not pass yet and is listed in
``dv/known_failures.txt``.

The case ``dv/nlu/tests/cases/gate/nlu_gate_mix.json`` holds one small
descriptor of each function: SIGMOID at 8-bit output on a planar 6×3×2
tensor at odd bases, with saturated outputs, TANH at 16-bit output on a
row-interleaved 5×2×3 tensor, SOFTMAX_C at 8-bit output on a planar 3×2×5
tensor and SOFTMAX_S at 16-bit output on a row-interleaved 4×3×2 tensor.
``dv/nlu/model/gen.py`` writes its stimulus file, and the engine's
``dv/gate/gate_case.py`` turns that into ``case.hex`` (window base,
watchdog, descriptor count, and per descriptor the twelve staging words and
the expected tag, cause and saturation count), ``mem.hex`` (the input image)
and ``expect.hex`` (the expected output bytes). The converter refuses
directives that this testbench cannot check, such as error ranges, aborts and
``errors`` lines other than all zero. The memory answers every burst after a
fixed latency and never stalls.

``dv/nlu/gate/tb_nlu_gate_case.v`` takes its AXI memory, APB tasks, reset,
push and poll steps, record check and output comparison from
``dv/gate/gw_gate_bench.vh``, which the engine's ``tb_gate_case`` includes as
well. The gate-level testbenches of both blocks connect the netlist through
``dv/gate/gw_gate_ports.vh``. After reset the testbench reads ``ID``, enables
both interrupts, pushes the descriptors and polls ``STATUS`` until ``BUSY`` is
clear. It then checks:

* every push and register access is answered without ``pslverr`` and with
  known data,
* ``irq_done`` is high and ``irq_error`` low, ``STATUS`` shows one record per
  descriptor, and ``ERR_STATUS``, ``ERR_DESC`` and ``ERR_ADDR`` read zero,
* each record has the expected tag and cause, the exact saturation count and,
  when OK, a nonzero ``REC_CYCLES``, and after the pops ``STATUS`` and
  ``REC_INFO`` read zero,
* clearing ``IRQ_STATUS`` drops ``irq_done``,
* every expected byte is written exactly once with the model's value, and no
  other byte is written,
* every burst is INCR of 16-byte beats at an aligned address with ID 0,
  ``AxCACHE`` 0b0011 and ``AxLOCK``, ``AxPROT`` and ``AxQOS`` zero, every
  write strobe and written byte is known, and ``wlast`` marks the last beat,
* no valid, ready, interrupt or APB response output is unknown after reset.

The test stops at the case's watchdog or after 20 errors.

``dv/nlu/gate/tb_nlu_reset_x.v`` shares ``dv/gate/gw_gate_reset.vh`` with the
engine's ``tb_reset_x``. With the bus inputs idle and known from the first
edge, every valid, ready, interrupt and APB response output must be known at
the end of the 16 reset cycles and at each of the 32 cycles after, and an
``ID`` read must then answer at once with ``pready`` high, ``pslverr`` low and
the ID value.

Running
-------

``dv/nlu/tb/run_nlu.py`` runs the cases with the functions of the engine's
``dv/run_tests.py`` and takes its options. It builds into
``build/nlu_tb`` (``build/nlu_tb_cov`` with ``--coverage``) from
``rtl/nlu/nlu.f``, ``rtl/nlu/chk/chk.f`` and ``dv/nlu/tb/tb.f`` with
assertions on and a random initial state. Case names carry the prefix
``nlu_``, so that they share ``dv/known_failures.txt`` with the engine.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - Cases
   * - ``make nlu-test``
     - Every case file of ``dv/nlu/tests/cases`` through
       ``dv/nlu/model/gen.py``, random seeds ``nlu_rand_s1`` to
       ``nlu_rand_s32`` of 16 descriptors each (those with a seed that is a
       multiple of 4 with ``+aw_waits_w``), the drawn runs kept in
       ``dv/nlu/tests/cases/drawn`` (``nlu_drawn_NAME``), and the directed tests
       ``dir_nlu_TEST_sN``. A missing case folder fails.
   * - ``make nlu-perf``
     - The perf cases (``--perf``).
   * - ``make nlu-soak``
     - ``NLU_SOAK_SEEDS`` random seeds (200 by default) from
       ``NLU_SOAK_BASE`` (1000) in place of ``nlu_rand_s1`` to
       ``nlu_rand_s32``, and no other case. Not part of CI.
   * - ``make nlu-coverage``
     - ``nlu-test`` in the coverage build (``--coverage``).

A random run that finds a failure is kept as its drawn file in
``dv/nlu/tests/cases/drawn``, because a later change of the random classes draws
another run from the same seed. The testbench wrote these files, and the
model turns them into stimulus files at every run.

``NLU_JOBS`` (2 by default) sets the simulations run at once and the build
jobs. The engine's plusargs apply, and these are added:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Plusarg
     - Meaning
   * - ``+perf=KIND``
     - ``rate``, ``back_to_back``, ``short_between``, ``two_short_between``,
       ``three_short_between`` or ``dependent``, for ``+test=nlu_perf``.
   * - ``+perf_func=N``, ``+perf_out16=N``, ``+perf_layout=N``
     - Function code, 16-bit output, and layout (0 planar, 1 rows) of a perf
       case.
   * - ``+layers=N``
     - Descriptors drawn with ``+draw``, 16 by default.
