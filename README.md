# Grasswren-CNN

Grasswren-CNN is a multiplierless INT8 convolution engine. It forms 576
shift-add weight terms per cycle (16 output channels × 4 input channels × 3×3
taps) with exact 32-bit accumulation and per-channel shift-add requantization.
It runs 3×3, 1×1 and depthwise 3×3 convolution at stride 1 or 2, with optional
2×2 max pooling. Layer descriptors arrive over APB4 into an eight-entry queue,
and tensors move through the block's own 128-bit AXI4 manager.

The repository also holds the first companion block, the nonlinear unit
gw_nlu_top, which applies sigmoid, tanh or softmax to INT8 tensors in memory
with a proven error bound (see "Nonlinear unit" below). It has its own top
and ports, and gw_top contains nothing of it.

```
 APB4 --> gw_csr --descriptors--> gw_seq --requests, segments--> units
            ^  <---completions----   |
            |                        v
 AXI4 <--> gw_dma --act words--> gw_act_buf --beat--> gw_mult_bank
             |   --weight words--> gw_wgt --stationary codes--+   |
             |   --param words--> gw_post                     v   v multiples
             |                      ^                      gw_pe_array
             |                      | accumulators             | lane sums
             +<---- output words ---+<------ gw_acc_buf <-------+
```

## Features

- 3×3, 1×1 and depthwise 3×3 convolution, stride 1 or 2, zero padding of 0
  or 1 on each side, maps up to 512×512, 1 to 1,024 input channels, output
  channels in groups of 16 (depthwise: any count).
- Weight code w = s1·m1·2^e1 + s2·m2·2^e2 with m in {0, 1, 3, 5, 7} and e in
  0..4, checked as it is loaded. No multiplier in the datapath.
- Per-channel bias, four-term power-of-two scale, right shift, round half away
  from zero, output zero point, clamp, saturation count, 2×2 max pooling.
- Any byte alignment of bases and pitches, planar or row-interleaved tensors.
- A layer whose input is an earlier layer's output, a 16-channel-aligned
  slice of it, or a concatenation of several such outputs reads each input
  row as soon as its writes are acknowledged.
- Eight-entry descriptor queue with push-time checks, in-order completion
  records with cycle counts, done and error interrupts, error log and abort.
  The register blocks of both blocks are built from the same APB, queue,
  status and range modules in `rtl/csr/`, and each keeps its own register
  map, push checks and error-log rules.
- AXI4: 16 reads and 8 writes outstanding, bursts up to 32 and 64 beats,
  strobed partial writes, no 4 KiB crossing.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | the design, one folder per unit, with `.f` file lists (`rtl/gw.f` is the whole block) |
| `rtl/chk/` | bound checker modules with the concurrent assertions (`rtl/chk/chk.f`) |
| `include/gw_regs.h` | register header for software |
| `doc/` | `interface.rst` (ports, registers, behaviour), `architecture.rst`, `testbench.rst`, `testplan.rst`, `design_review.rst` |
| `doc/implementation.rst` | synthesis, layout and gate-level runs of both blocks, and the reduced configuration that the engine's layout uses |
| `dv/model/` | transaction-level reference model, case generator, accuracy check |
| `dv/tb/` | class-based top-level testbench |
| `dv/unit/` | unit testbenches (csr, dma, act_buf, datapath, acc_buf, post, seq) |
| `dv/tests/cases/` | the project's test cases, with the four-lane cases in `reduced/` |
| `dv/gate/` | gate-level testbenches (one layer, and reset from X) with the bench, reset and port connection includes that the nonlinear unit's gate testbenches share, the converter from stimulus file to memory image, behavioural models of the RAM and register-file macros and a check of both models |
| `dv/mutants/` | mutant table and runner |
| `formal/` | SymbiYosys proofs (`formal/nlu/` for the nonlinear unit) |
| `rtl/nlu/` | the nonlinear unit, one folder per unit, `rtl/nlu/nlu.f` the whole block and `rtl/nlu/chk/` its checkers |
| `include/gw_nlu_regs.h` | register header of the nonlinear unit |
| `doc/nlu/` | the nonlinear unit's `interface.rst`, `architecture.rst`, `testbench.rst` and `testplan.rst` |
| `dv/nlu/` | the nonlinear unit's model (`model/`), testbench (`tb/`), unit testbenches (`unit/`), cases (`tests/cases/`), mutant table (`mutants/`) and the generator of its exponential tables (`bound/`) |
| `syn/` | Yosys elaboration script, OpenROAD flow configuration and constraints, the layout unit list (`units.mk`) and the flat-port wrappers of the layout units (`wrap/`) |

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
Yices and ABC, eqy, and Python 3.11 with NumPy, mpmath, onnx, onnxruntime and
pytest (`dv/requirements.txt`). The flow targets also need OpenROAD-flow-scripts at
`$FLOW_HOME` and Icarus Verilog 13. The test command is

    make ci

which runs `lint`, `test`, `elab`, `coverage`, `nlu-coverage`, `formal`,
`mutants` and `nlu-mutants`, up to `CI_JOBS` (default 4) of them at a time. The top-level cases
of `test` and of the nonlinear unit's `nlu-test` run once, in the coverage
builds, and `make coverage` and `make nlu-coverage` report each case's result
as well as the coverage. The other parts of `test` (`CI_TEST` in the Makefile) run
on their own. `bash .ci/run` installs any missing system packages with apt and
the Python packages into `build/venv`, and then runs `make ci`. It uses nothing
from the home folder.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the block, with and without the checkers. Waivers are in `rtl/lint/gw.vlt`, each with its reason. |
| `make test` | unit testbenches, model self-checks, every top-level case through `dv/run_tests.py` including 64 constrained-random seeds (`rand_s1` to `rand_s64`), the four-lane cases (`make reduced-test`), and the nonlinear unit's `nlu-model-test`, `nlu-bound` and `nlu-test` |
| `make soak` | 200 constrained-random seeds from 1000 (`SOAK_SEEDS`, `SOAK_BASE`), at full size or with `SOAK_CONFIG=reduced` on the reduced build, not part of CI |
| `make elab` | Yosys reads the whole block and checks for latches, loops, undriven and multiply driven nets |
| `make coverage` | every top-level case and the accuracy layers in a coverage build, with line and branch coverage of `rtl/` against 90% and every declared covergroup bin hit |
| `make perf` | the utilization and gap cases only, each printing its idle array cycles by cause and the busy fraction of each AXI channel |
| `make accuracy` | the 40 accuracy layers on the RTL, compared against onnxruntime |
| `make formal` | SymbiYosys proofs, the cover tasks that check their depths, and Verilator runs of the same properties |
| `make mutants` | the mutant table against each row's test, several rows at a time |
| `make synth` | OpenROAD flow synthesis of the full-size block on ASAP7 (not part of CI) |
| `make synth-reduced` | OpenROAD flow synthesis of the reduced configuration (not part of CI) |
| `make pnr` | OpenROAD flow from synthesis to routing of every layout unit of the reduced configuration and of the nonlinear unit, then `syn/pnr_report.py` on each unit's reports; `make pnr-unit UNIT=<name>` runs one unit and `make pnr-nlu` the nonlinear unit's units (not part of CI) |
| `make gate` | `gate-test` (one four-lane layer on the synthesized netlist in Icarus, flops starting at zero) and `gate-reset` (the netlist with the platform's cell models in Icarus, started from X), not part of CI. `make gate-test-x` runs the layer from X. |

The flow targets, the reduced configuration with its defines, the layout units
and the gate-level testbenches are described in `doc/implementation.rst`.

## Nonlinear unit

The nonlinear unit (gw_nlu_top) is a companion block with its own top, APB4
port, 128-bit AXI4 manager and interrupts. It applies sigmoid, tanh or
softmax to an INT8 tensor in memory and writes an 8-bit or 16-bit result. It
shares no state with gw_top, and gw_top contains nothing of it. Its
specification is `doc/nlu/interface.rst` and its design
`doc/nlu/architecture.rst`.

```
 APB4 --> gw_nlu_csr --descriptors--> gw_nlu_seq --read, write requests--> gw_dma
             ^  <------records------     |  commands, table fills              |
             |                           v                                     | input words
             |                 gw_nlu_eval --entries--> gw_nlu_table <---------+
             |                     ^  reciprocals          | beats, lookups
             |                     +----------------> gw_nlu_reduce
             |                                             | beats
 AXI4 <--> gw_dma <------------ output words ------- gw_nlu_out --retire--> gw_nlu_seq
```

- SIGMOID, TANH, SOFTMAX_C (over the channels of a pixel) and SOFTMAX_S (over
  the plane of a channel), on maps up to 512×512 with 1 to 1,024 channels,
  any byte alignment and any pitches, and exactly in place at 8-bit output.
- Input scale s = M·2^−K with a 16-bit M and K from 0 to 31, input zero point,
  output with Q from 0 to 15 fraction bits, 16-bit zero point, round half away
  from zero, saturation and its count.
- A descriptor's 256-entry table (finished codes for sigmoid and tanh, the
  exponentials e^−s·d for softmax) is filled at one entry per cycle, into one
  of four table sets, while earlier descriptors stream, and 16 lanes look up
  one 16-byte beat per cycle. The exponential is a product of five constant-table factors joined
  by multiplies that each round once.
- Every unsaturated output lies within 1/2 + ε of the exact value, with ε at
  most 0.0039 LSB for sigmoid and tanh and 0.102 LSB for softmax over 262,144
  elements (specification, section "Error bound").
- Softmax sums are exact (55 bits) in 2 × 512 vector slots. The commands of
  a group's output pass are issued between those of the next group's sum
  pass, after that group's maximum pass.
- Eight-entry descriptor queue with push checks, in-order completion records
  with saturation and cycle counts, hazards between descriptors on their byte
  ranges, done and error interrupts, error log and abort, with the engine's
  error policy.
- The engine's gw_dma, gw_fifo, RAM wrapper and interfaces are reused as they
  are, with one read client.

| Target | What it runs |
|---|---|
| `make nlu-test` | every case of `dv/nlu/tests/cases`, the kept random runs, 32 constrained-random seeds and the testbench's directed tests |
| `make nlu-coverage` | the same runs in a coverage build, with line and branch coverage of `rtl/nlu/` against 90% and every covergroup bin (part of CI) |
| `make nlu-perf` | the throughput cases, each printing cycles per beat of its busier channel or its gap (not part of CI) |
| `make nlu-soak` | `NLU_SOAK_SEEDS` (200) constrained-random seeds of 16 descriptors from `NLU_SOAK_BASE` (1000) in place of the 32 of `nlu-test`, not part of CI |
| `make nlu-bound` | the error-bound stage checks: every table entry and every reciprocal mantissa against 60-digit values, the tables against their generator, and the evaluator's RTL against the model |
| `make nlu-model-test` | the model's self-tests, which also generate every case |
| `make nlu-mutants` | the block's own mutant table (part of CI) |
| `make nlu-gate` | `gate-models` (the two macro models on their own), `nlu-gate-test` (one descriptor of each function on the `make synth-nlu` netlist in Icarus, flops starting at zero) and `nlu-gate-reset` (the netlist from X, outputs known in and after reset, then an `ID` read), not part of CI. `make nlu-gate-test-x` runs the case from X, and `NLU_GATE_NETLIST` selects the netlist. |
| `make synth-nlu` | OpenROAD flow synthesis of gw_nlu_top on ASAP7 and its slow-corner timing before placement (not part of CI) |

`make lint`, `make elab`, `make unit` and `make formal` cover the block as
well. Its unit testbenches are in `dv/nlu/unit/` (csr, seq, eval, datapath
for the table and reduce units, out).

Measured results of the nonlinear unit, under the convolution engine's test
conditions (read and write-response latency 50 to 300 cycles per burst, every
AXI handshake stalled with probability 0.1):

| Measure | Target | Measured | Target that measured it |
|---|---|---|---|
| Cycles per beat of the busier channel, 56×56×64, SIGMOID and TANH at 8-bit and 16-bit output, both layouts | ≤ 1.25 | 1.132 to 1.173 | `make nlu-perf` (`nlu_perf_sigmoid*`, `nlu_perf_tanh*`) |
| The same, every other softmax case (SOFTMAX_C at both widths and SOFTMAX_S at 8-bit output in both layouts, SOFTMAX_S at 16-bit output planar) | ≤ 1.25 | 1.129 to 1.184 | `make nlu-perf` (`nlu_perf_softmax_*`) |
| The same, SOFTMAX_S at 16-bit output, row-interleaved | ≤ 1.25 | 1.250 on the case's own seed (47,870 cycles for 38,304 read beats), 1.241 to 1.253 with the input base at a byte offset (47,528 to 47,979 cycles for 38,304 read beats), 1.258 to 1.268 with a 16-byte-aligned input base (47,350 to 47,716 cycles for 37,632 read beats), 21 of 112 draws above 1.25 (missed, see the known issues) | `make nlu-perf` (`nlu_perf_softmax_s16_rows`) |
| Idle cycles of the busier channel between back-to-back independent descriptors, beyond the first table fill | ≤ 64 | 0 to 3 | `make nlu-perf` (`nlu_perf_back_to_back_*`) |
| The same, a 1×1×1 descriptor between two 56×56×64 ones | ≤ 64 | 0 in both layouts | `make nlu-perf` (`nlu_perf_short_between_*`) |
| The same, two 1×1×1 descriptors between two 56×56×64 ones | ≤ 64 | 0 in both layouts | `make nlu-perf` (`nlu_perf_two_short_between_*`) |
| The same, three 1×1×1 descriptors between two 56×56×64 ones | ≤ 64 | at most 10 before each of the first four descriptors and at most 1,560 before the fifth, bounds for every latency in the range (missed, see the known issues) | `make nlu-perf` (`nlu_perf_three_short_between_*`) |
| Gap of a descriptor that reads the previous one's output | reported | 645 cycles | `make nlu-perf` (`nlu_perf_dependent`) |
| Cycles per read beat, softmax at 16-bit output, 1,025 input bytes a plane (41×25×64) or a row-interleaved row (41×64×25) against exactly 1 KiB (32×32×64, 32×64×32) | reported | SOFTMAX_S planar 1.299 against 1.211, row-interleaved 1.567 against 1.340, SOFTMAX_C planar 1.456 against 1.380, row-interleaved 1.382 against 1.223 | `make nlu-test` (`softmax16_plane_1025`) |
| Error bound ε, largest over every descriptor | < 0.5 LSB | 0.1016 LSB (softmax, 262,144 elements, Q = 15), every table entry within 1/2 of its exact value, every reciprocal exact | `make nlu-bound` |
| Outputs of every case within 1/2 + ε of the exact value | all | all | `make nlu-test` (checked when each case is generated) |
| Constrained-random runs outside CI, seeds 2001 to 2150 | all pass | 150 passed, 2,589 descriptors accepted and 96 pushes refused, no draw left unsolved | `make nlu-soak NLU_SOAK_SEEDS=150 NLU_SOAK_BASE=2001` |
| RTL line and branch coverage of `rtl/nlu/`, covergroup bins | ≥ 90%, all bins | 99.5% lines (3,254 of 3,270), 99.3% branches (878 of 884), 173 of 173 bins, every covergroup of the test plan declared, 120 cases passed | `make nlu-coverage` |
| In-order completion, and the causes of the records of error and abort drains | proof | bounded proofs, 24 steps for the order and 22 steps for the drains | `make formal` (`formal/nlu`) |
| Mutants of the block's own table | 30 rows, at most 2 waived | 26 killed, 2 proved equivalent, 2 waived (11 minutes in `make ci`) | `make nlu-mutants` |
| Worst setup slack at 2,083 ps, slow corner (WC), before placement | ≥ 0 ps | 536.9 ps (38 cells, from the rows per command of the sequencer's pass cursor to the OUT lead of gw_nlu_seq_walk), 254.8 ps with high-fanout nets unbuffered, 928.9 ps from `rst_n` to an output (`pslverr`) | `make synth-nlu` |
| Netlist: cells, area, RAM and register-file macros | none | 468,118 cells, 128,241 µm², 192 macros | `make synth-nlu` |
| Layout units that pass | all 15 | 6 pass with the current constraints, 6 more passed only with the earlier minimum output delay of +20 ps, gw_nlu_out_buf_flat fails hold repair in CTS after two attempts, gw_nlu_csr_flat and gw_nlu_table_flat have no figure (see the known issues) | `make pnr-unit` |
| Four descriptors (SIGMOID, TANH, SOFTMAX_C, SOFTMAX_S) pushed over APB and served over AXI from a memory image, every flop starting at zero, records and all 174 output bytes compared with the model | pass | passed (1,407 cycles) | `make nlu-gate-test` |
| The netlist from X with the platform's cell models, every valid, ready, interrupt and APB response output known in reset and for 32 cycles after, then an `ID` read | pass | passed | `make nlu-gate-reset` |
| The four descriptors started from X | pass | passed (1,407 cycles, all 174 bytes) | `make nlu-gate-test-x` |

The row-interleaved SOFTMAX_S row counts cycles from the first AR to the
last B, over the case's own seed and seeds 301 to 411, of which 11 drew a
16-byte-aligned input base. The figures of the row of three short
descriptors are upper bounds. The idle time grows with both latencies, so
each bound is the largest of 1,150 draws of each of the two cases with
`+rd_min=300 +rd_max=300 +wr_min=300 +wr_max=300` (seeds 500 to 1,649) plus
10%, rounded up to a multiple of 10 cycles. The largest were 1,414 cycles
before the fifth descriptor, against 937 over the same seeds with latencies
drawn from the range, and 3 before each earlier descriptor. The two layouts
moved the same bursts on equal seeds. These draws ran on commit e9e582c,
whose RTL is that of 300eb5f. Seeds other than the case's own were run on
the testbench that `make nlu-perf` builds, with the case's plusargs and
`+seed=N`. The other rate and gap rows are from `make nlu-perf` on commit
300eb5f (28 passed, 2 known failures), and the row
of 1,025-byte planes from `softmax16_plane_1025` alone on the same commit,
run through `dv/nlu/tb/run_nlu.py` as `make nlu-test` runs it.

The `make synth-nlu` rows are from commit 2b44836, which has the current RTL
of the block, and the gate-level rows from its netlist with the current
testbenches. As for the engine, slack before placement is not a sign-off
figure.
`doc/implementation.rst` gives the synthesis runs, the layout units with their
results, and the gate-level runs with the traces of the failures from X.

The outcomes of the specification's "Errors and abort" section where a
completion meets an abort, an error meets an abort drain and SLVERR meets
DECERR were checked with `make nlu-model-test` (170 passed), `make nlu-test`
(118 passed, with the new cases `abort_meets_error` and
`slverr_decerr_one_desc`) and `make nlu-coverage` (118 passed). In the run of
`abort_meets_error` the DECERR response came 475 cycles after the abort, so
the descriptor took the error cause and the one behind it was cancelled.
`make nlu-soak NLU_SOAK_SEEDS=40 NLU_SOAK_BASE=3001` passed all 40 seeds, and
none of them drew a descriptor that meets both responses. `make nlu-perf` was
not run on this change, and `make formal` and both mutant tables ran on it in
the last `bash .ci/run`.

The coverage, formal and mutant rows are from the last `bash .ci/run`, on
commit 4fe5776. The four table sets add 64 register-file macros (192 macros
and 176 register files in all, about 17,612 µm² of macro area by the macro
sizes in `gw_ram_rf`).

## Measured results

Figures are from the listed make targets under the specification's test
conditions: read latency 50 to 300 cycles per burst, write-response latency 50
to 300 cycles, and every AR, AW, R and W handshake stalled with probability 0.1.

| Measure | Target | Measured | Target that measured it |
|---|---|---|---|
| Array utilization, 3×3 stride 1, 56×56, 64 → 64 | ≥ 90% | 96.3% | `make perf` (`perf_conv3x3_56x56`) |
| Array utilization, depthwise 3×3, 56×56, 64 channels | ≥ 80% | at least 73.5% (a bound) | `make perf` (`perf_dw_56x56`) |
| Array utilization, the same layer with input and output bases at byte offsets | ≥ 80% | at least 72.0% (a bound) | `dv/run_tests.py --perf` (`perf_dw_56x56` with `"offset": "random"` on input and output) |
| Array utilization, the same layer into a row-interleaved output | ≥ 80% | at least 78.0% (a bound) | `make perf` (`perf_dw_56x56_interleaved`) |
| Array utilization, the same layer from a dense row-interleaved input | ≥ 80% | at least 74.5% (a bound) | `make perf` (`perf_dw_56x56_interleaved_input`) |
| Array utilization, the depthwise layer with every read latency at 300 cycles | ≥ 80%, applied at the top of the latency range | at least 73.0% (a bound) | `make perf` (`perf_dw_56x56_rd300`) |
| Gap, two independent 3×3 56×56 layers | ≤ 64 cycles | 0 | `make perf` (`perf_back_to_back`) |
| Gap, chained 3×3 56×56 layers | ≤ 64 cycles | 0 | `make perf` (`perf_chain_56x56`) |
| Gap, two depthwise 56×56 layers | ≤ 64 cycles | 0 | `make perf` (`perf_dw_back_to_back`) |
| Gap, two 1×1 14×14 layers of eight groups | ≤ 64 cycles | 0 | `make perf` (`perf_param_gap_1x1`) |
| Gap, reader of a tensor written by two layers | ≤ 64 cycles | 0 | `make perf` (`perf_concat_gap`) |
| Accuracy, 40 layers against onnxruntime float Conv, within 1 LSB | ≥ 99.5% | 100% (71,960 outputs) | `make accuracy` |
| RTL line coverage, top-level cases | ≥ 90% | 98.8% (3,431 of 3,474) | `make coverage` |
| RTL branch coverage, top-level cases | ≥ 90% | 97.5% (1,272 of 1,305) | `make coverage` |
| Covergroup bins of the test plan | all declared bins | 122 of 122 | `make coverage` |
| Mutants | 30 rows, at most 2 waived | 26 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Worst setup slack at 2,083 ps, slow corner (WC), before placement | ≥ 0 ps | 498.0 ps, and 934.6 ps from `rst_n` to an output (`m_axi_bready`), on commit 2b44836 (see `doc/implementation.rst`) | `make synth` |
| Full-size netlist: cells, area, RAM macros | none | 1,587,985 cells, 296,583 µm², 44 macros on commit 2b44836 | `make synth` |
| Reduced netlist: cells, area, RAM macros, worst setup slack before placement | none | 864,742 cells, 141,607 µm², 15 macros, 504.1 ps on commit fd62bf5 (see `doc/implementation.rst`) | `make synth-reduced` |
| Layout units of the reduced configuration that pass | all 26 | 11 pass with the current constraints, 3 more passed only with the earlier minimum output delay of +20 ps, the rest not laid out or stopped (see `doc/implementation.rst`) | `make pnr-unit` |
| Constrained-random runs, seeds 1 to 64 of 24 layers, every `randomize()` call solved | all pass | 64 passed, 1,668 layers drawn with 73 malformed pushes, no draw left unsolved (segment and layer mix in `doc/testbench.rst`, section "Random layers") | `dv/run_tests.py "rand_s*"` |
| One four-lane layer on the reduced netlist of fd62bf5, started from X and with every flop at zero, and reset from X | pass | passed, the layer in 535 cycles (see `doc/implementation.rst`) | `make gate-test-x`, `make gate-test`, `make gate-reset` |

The depthwise rows are for dense tensors with 16-byte-aligned bases, except
where a row names byte offsets. Each depthwise figure is a lower bound: the
worst of 500 latency draws (seeds 400 to 899) less 0.5 points, rounded down
to a half point. The worst draws were 74.49% planar, 72.55% at byte offsets,
78.55% into a row-interleaved output, 75.43% from a row-interleaved input and
73.81% with every read latency at 300 cycles, with `REC_BUSY` 12,544 on every
draw. The draws are copies of the case that differ only in `seed`, run
through `dv/run_tests.py --perf --cases`, the command of `make perf`, on
commit e9e582c, whose RTL is that of 300eb5f. The other utilization and gap
rows are from commit 300eb5f.

The RTL output of every accuracy layer is compared byte for byte with the
reference model by the testbench, and the model's output is compared with
onnxruntime.

`make soak` last ran on commit f77660a with `JOBS=2`, 120 seeds at full size
from seed 5000 (3,114 descriptors, 28 minutes) and 80 seeds of the reduced
configuration from seed 7000 (2,093 descriptors, 10 minutes). Every seed
passed.

Formal proofs (`make formal`) are bounded except the 4 KiB rule for read
bursts and the counts of outstanding read and write bursts. A cover task for
each scenario fails `make formal` if its depth no longer reaches it, and the
same properties run as concurrent assertions in Verilator simulations of the
formal harnesses. The test plan, section "Formal proofs", gives the depths and
the request sizes that the proofs allow.

## Known issues

Each line is a missed target, a failing test kept in the suite, a feature not
yet built, or a weakness found by review. Failing cases are also listed in
`dv/known_failures.txt`, so they run in every `make test` without failing it.

- `make pnr` has not been run as a whole. With the current constraints, whose
  minimum output delay of −20 ps checks that every output holds for the 20 ps
  that the inputs assume, 11 of the engine's 26 layout units pass (`make
  pnr-unit`), among them gw_seq_act, gw_seq_fetch and gw_dma_wr_resp on the
  current RTL and gw_mult_bank_flat for the first time. gw_acc_buf_flat passes
  with a hold repair margin of its own of 40 ps, after a first run at 20 ps
  left one path into a RAM data pin 1.4 ps short at BC. gw_seq_compute,
  gw_seq_plan and gw_dma_wr_src_flat passed only with the earlier +20 ps,
  which checks no output hold, and gw_seq_compute is not of its current RTL.
  gw_csr_flat, gw_dma_rd_flat, gw_dma_wr_queue_flat, gw_post_params_flat,
  gw_dma_wr_pack and gw_act_buf_line were stopped without a figure, and
  gw_seq_write, gw_seq_hazard, gw_act_buf_store, gw_wgt_flat, gw_pe_lane and
  gw_post_obuf_flat have not been laid out. The logic outside the layout units
  has no layout of its own (`doc/implementation.rst`, section "Layout"). No
  release is declared while `make pnr` does not pass.
- The BC library set of the layout flow mixes FF libraries of 2025 with SS
  libraries of 2021 (OpenSTA warning STA-1111), and what that does to BC
  timing has not been looked into. The input delays of a layout unit now
  follow the clock at one of its registers, and units laid out before that
  change used a fixed 140 ps for the driving flops' insertion delay
  (`doc/implementation.rst`, section "Corners and input delays").
- Synthesis slack (`make synth`, `make synth-nlu`) is measured before
  placement, with no wires and an estimate for the buffering of high-fanout
  nets, the reset net included, so it is not a sign-off figure. No layout
  holds the reset net of a whole block, so its distribution is not timed
  after placement by any run (`doc/implementation.rst`, section "Timing
  before placement"). The reduced netlist (`make synth-reduced`) and the
  engine's gate-level runs are from commit fd62bf5 and were not run on the
  current RTL.
- Depthwise 3×3 56×56 with 64 channels on dense tensors with 16-byte-aligned
  bases keeps the array at least 73.5% busy in planar output (`perf_dw_56x56`),
  at least 78.0% into a row-interleaved output (`perf_dw_56x56_interleaved`,
  where about one draw in four reaches 80%) and at least 74.5% from a
  row-interleaved input (`perf_dw_56x56_interleaved_input`), against the 80%
  target, and at least 73.0% with every read latency at 300 cycles
  (`perf_dw_56x56_rd300`, a measurement listed with them). These are lower
  bounds from 500 latency draws of each case through `make perf` (see "Measured
  results"). With the input and output bases at byte offsets the planar bound is
  72.0%. The read channel runs close to the rate that the handshake stalls
  allow, and most idle cycles fall at the start of the layer, in waits for
  output buffer space and after the last read. The target has been attempted
  seven times, so these are the best figures that keep every other target
  (`doc/architecture.rst`, section "Depthwise throughput").
- The nonlinear unit's SOFTMAX_S at 16-bit output on a dense 56×56×64
  row-interleaved tensor takes 1.241 to 1.253 cycles per read beat from the
  first AR to the last B with the input base at a byte offset (47,528 to
  47,979 cycles for 38,304 read beats), and 1.258 to 1.268 with a
  16-byte-aligned input base (47,350 to 47,716 cycles for 37,632 read beats),
  against 1.25 (`nlu_perf_softmax_s16_rows`, `make nlu-perf`, 112 latency
  draws, 21 of them above 1.25). The case itself passes at 1.250 on its own
  seed (47,870 cycles), so it is not listed in `dv/known_failures.txt`. The
  last group's OUT pass has no SUM pass beside it and runs at the write
  channel's rate. The target has been attempted twice, so these are the best
  figures that keep every other target (`doc/nlu/architecture.rst`, section
  "Sequencer").
- The nonlinear unit's layout is incomplete. Six of its 15 layout units pass
  with the current constraints (`make pnr-unit`). gw_nlu_recip,
  gw_nlu_seq_admit, gw_nlu_seq_write, gw_nlu_reduce_tree,
  gw_nlu_reduce_lookup and gw_nlu_seq_walk passed only with the earlier
  minimum output delay of +20 ps, and gw_nlu_seq_walk is not of its current
  RTL. gw_nlu_out_buf_flat fails (see below), gw_nlu_csr_flat was stopped in
  detailed routing without a figure, and gw_nlu_table_flat has not been laid
  out. The block is therefore not part of any release.
- gw_nlu_out_buf_flat, the 16 RAM banks of the nonlinear unit's output
  buffer, fails its layout in CTS, where hold repair stops at its buffer
  limit with 1,223 endpoints below zero and a worst hold slack of −262.0 ps
  (−477.7 ps and 3,738 endpoints in the first attempt). The macros' clock
  tree ends about 250 ps later than the registers' after CTS has balanced
  them. After two attempts, both with the earlier constraints, this is
  listed as a miss with that figure (`make pnr-unit
  UNIT=gw_nlu_out_buf_flat`). The engine's macro units are likely to meet the
  same problem.
- The nonlinear unit's in-order completion is proved to 24 steps only, and
  the records of its error and abort drains to 22 steps (`make formal`,
  `formal/nlu`). PDR and k-induction with queue-entry invariants did not
  finish within 10 to 25 minutes on the order proof. On the drain proof PDR
  was still undecided after 15 minutes, and k-induction without added
  invariants failed its induction step at 30 steps. In 22 steps at most four
  descriptors are pushed, so the drain proof never fills or reuses the
  sequencer's four descriptor entries. Its Verilator run does both. The drain
  proof keeps only the admission and completion units of gw_nlu_seq, and it
  assumes that an error response is reported no later than the completion of
  its descriptor. Both proofs check that no record is skipped, repeated or out
  of order, but not that every descriptor eventually gets one.
- The error bound of the nonlinear unit rests on enumeration for the tables
  and the reciprocal (`make nlu-bound` runs every table entry and every
  mantissa through the RTL), but the four product steps of the exponential
  and the ratio stage are single roundings whose RTL is compared with the
  model on samples only (200,935 exponential arguments and 200,720 ratio
  cases per seed), because their inputs are 82 and 52 bits wide. Every output
  of every top-level case is also compared bit for bit with the model.
- Two rows of the nonlinear unit's mutant table (`make nlu-mutants`, part of
  CI) are waived (`dv/nlu/mutants/`). They need an invariant that the bounded
  induction of the equivalence scripts does not reach, and no PDR proof was
  tried.
- Review finding N21: three 1×1×1 SIGMOID descriptors between two 56×56×64
  SIGMOID ones leave the read channel idle for at most 1,560 cycles before
  the fifth descriptor in either layout, a bound for every latency in the
  range, against the specification's 64
  (`nlu_perf_three_short_between_planar` and `_rows`, `make nlu-perf`, known
  failures). The fifth descriptor needs the plan entry of the first, which is
  freed only by the first one's record after its last write response, and
  its table fill starts only then. The idle time is therefore the drain of
  the first descriptor's writes after its last read, its last write-response
  latency, and then the longer of the table fill and the fifth descriptor's
  first read latency, so it grows with both latencies. Four plan entries bound
  this case for any number of table sets. Two short descriptors between long
  ones pass.
- Review finding N13: at 16-bit output a softmax group is sized by its input
  bytes, so a plane of just over 1 KiB takes two OUT commands per channel and
  more output slots than intended. This costs throughput only. In
  `softmax16_plane_1025` (`make nlu-test`) every output is correct, and
  a read beat takes 6% to 17% more cycles on planes and rows of 1,025 input
  bytes than on exactly 1 KiB (see the measured results).
- The nonlinear unit's testbench declares every covergroup of the test
  plan's "Cover points" section, and `make nlu-coverage` hits all 173 bins.
  Three bins are taken from what the ports show rather than from the block's
  state. The slots of `push_cg` are the records that the testbench has not
  popped, a descriptor of `order_cg` that runs beside independent traffic is
  one pushed while bursts are in flight that overlaps none of the last four
  descriptors, and the error bins of `error_cg` count every R beat with an
  error. Some bins are split into covergroups of their own (`cancel_cg`,
  `refusal_cancel_cg` and `strobe_cg`), as the nonlinear unit's testbench
  document lists.
- Review finding N14: in an abort that meets an error drain, `ERR_DESC`
  names the first ABORTED descriptor for a few cycles before the failing
  descriptor's record replaces it. It is final once `STATUS.DRAINING` falls,
  which `dir_nlu_abort_error_s1` to `_s6` (`make nlu-test`) check.
- A reading of every RTL file against the house rules left these points
  open. Some control registers still have no reset, though each is written
  before it is used: in gw_seq_compute `block_first`, `block_count`,
  `rep_end`, `band_first`, `chunk_size`, `chan_count`, `row_words` and
  `chunk_stride`, and the address registers of gw_seq_act. gw_seq_range
  sizes weight and parameter ranges with shifts for 16 lanes, so at four
  lanes its hazard ranges are four times longer than needed, which is safe
  but slower. gw_mult_bank has no bound checker, and the error arbiter of
  gw_dma no assertion that each error is reported once. Some sizes are
  written as literals where a named width exists (kernel rows in
  gw_seq_plan, gw_seq_compute and gw_csr_check, the ×36 and ×4 chunk sizes,
  two-bit counters in gw_wgt, gw_act_buf and gw_dma_rd). The paths to watch
  in timing are the hazard index of gw_seq_hazard into its compare and
  subtract, the cursor address of gw_seq_write, the 48-reader arbitration of
  gw_act_buf_store, the read-compare-write loop through the RAM of
  gw_post_obuf and the burst sizing of gw_dma_rd_burst.
- Layers that write channel slices of one row-interleaved tensor have
  overlapping byte ranges, so the second writes only after the first
  completes. The reader of such a tensor still starts on the row watermarks.
- A 1×1 layer of width 1 (400 channels of 16 rows, `conv1x1_width1_c400`)
  issues one single-beat read per channel and writes one store word per 1-byte
  line, so it takes far more cycles than its 192 array beats. Such a layer is
  now planned in channel blocks and reads every input word once, where it read
  each about six times before. A dense input could be read in long bursts only
  if the fetch walker merged the requests of a block's channels into one.
  Narrow inputs that are not dense, or read at stride 2, still take one burst
  per row.
- `bash .ci/run` takes somewhat more than its aim of 30 minutes. The last
  run, on a clean clone of commit 4fe5776 with an empty home folder, took 33
  minutes 42 seconds beside a full-size synthesis and two layout runs. The
  engine's coverage build and its 309 top-level cases (34 minutes) are the
  longest check, and the nonlinear unit's coverage cases (17 minutes) and
  both mutant tables (14 and 18 minutes) ran beside it.
- The formal proofs are bounded (11 to 14 steps for the DMA, 20 and 26 for
  completion order) except the 4 KiB rule and the read and write burst counts.
  They reach one whole request of each kind and two queued layers, but not a
  full set of outstanding bursts or a full descriptor queue, which only the
  Verilator runs reach. The proofs allow requests of at most two rows of 32
  bytes. Unbounded runs with PDR and k-induction stayed undecided or failed
  induction (test plan, section "Formal proofs").
- The W strobe and byte-count checks of the DMA proofs are bounded at 12
  steps. These reach every W beat of a merged request across banks but not its
  done (step 13), which the other write checks reach at 14 steps. At 14 steps
  neither check finished within 10 minutes.
- Two mutants are waived (`dv/mutants/waived.txt`), both reset values that no
  port can observe: the push-check done strobe and the accumulator store's
  tail flag. Two more are proved equivalent (`dv/mutants/equivalent.txt`), one
  with eqy and one, in the adder tree, with Yosys's equiv passes directly,
  because eqy's per-partition SAT did not finish on the 145-row tree within
  eight minutes.
- Pooling in the random layers has no weight, because a weighted pool made
  about one layer in 40 unsolvable. The solver then pools 16.5% of the
  layers of seeds 1 to 64 where the dropped weight asked for 30%.
- Test gaps known from writing the tests: `ERR_ADDR` is checked exactly only
  where one burst got an error response, because with several the
  specification lets it hold any of them. The saturation count of a failed or
  cancelled layer is checked against bounds, not exactly, because the
  specification leaves it to timing and does not say whether an output taken
  from a partial accumulator counts. In the random runs and the generated
  cases the upper bound assumes that it does not, and that no consumer
  finishes an output from bytes whose write got an error response (test plan,
  section "Failed and cancelled layers"). `dir_flat`, `dir_abort_write` and
  `dir_push_after_error` check it without these assumptions, because their
  inputs hold only the zero point. The early-push test
  (`dir_push_after_error`) holds B responses and a later layer's oldest read
  to fill both outstanding limits, but it still needs the design to have 16
  reads and 8 writes outstanding at once, which the specification allows and
  does not require, and it fails with a message when they are not.
- A tile of a row-interleaved input is read one input row at a time only when
  one producer layer and one of its output groups cover its channels. A 3×3
  or 1×1 tile whose channels come from several producer groups is read by
  channel, with the short reads that keep a row-interleaved input
  latency-bound. Such chains are correct (`interleaved_in_chain_3x3_dw`,
  `interleaved_in_concat_overwrite`) but no perf case measures them (review
  row 28).
- A row-wise fill of a narrow row-interleaved input writes its lines
  `chan_stride` words apart, so up to 14 of the 16 fill words of a row with
  one-word lines fall in one bank. What that costs the line readers on narrow
  maps is not measured (review row 25).
- The rule that W runs at most one burst ahead of the AW handshakes is proved
  only to the 14 steps of the `write` and `write_squash` tasks of
  `make formal`, and checked by the bound checker and in simulation. An
  unbounded PDR run on it had not finished after about 20 minutes. The
  memory model raises AWREADY from a register, so an AW taken in the very
  cycle in which WVALID first rises is not exercised.
- About 5% of the random layers of seeds 1 to 64 read a row-interleaved input
  whose channel pitch equals its width, and only 15 of them read an earlier
  layer's output. A heavier weight for that layout made seed 63 unsolvable
  within its work limit, so the weights were left as they are and the
  row-wise reads are covered by the `interleaved_in_*` cases.
