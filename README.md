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
- AXI4: 16 reads and 8 writes outstanding, bursts up to 32 and 64 beats,
  strobed partial writes, no 4 KiB crossing.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | the design, one folder per unit, with `.f` file lists (`rtl/gw.f` is the whole block) |
| `rtl/chk/` | bound checker modules with the concurrent assertions (`rtl/chk/chk.f`) |
| `include/gw_regs.h` | register header for software |
| `doc/` | `interface.rst` (ports, registers, behaviour), `architecture.rst`, `testbench.rst`, `testplan.rst`, `design_review.rst` |
| `dv/model/` | transaction-level reference model, case generator, accuracy check |
| `dv/tb/` | class-based top-level testbench |
| `dv/unit/` | unit testbenches (csr, dma, act_buf, datapath, acc_buf, post, seq) |
| `dv/tests/cases/` | the project's test cases, with the four-lane cases in `reduced/` |
| `dv/gate/` | gate-level testbenches (one layer, and reset from X), the converter from stimulus file to memory image, and a behavioural model of the RAM macros |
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
| `make pnr` | OpenROAD flow from synthesis to routing of every layout unit of the reduced configuration, then `syn/pnr_report.py` on each unit's reports; `make pnr-unit UNIT=<name>` runs one unit (not part of CI) |
| `make gate` | `gate-test` (one four-lane layer on the synthesized netlist in Icarus, flops starting at zero) and `gate-reset` (the netlist with the platform's cell models in Icarus, started from X), not part of CI. `make gate-test-x` runs the layer from X. |

## Reduced configuration and layout

`make pnr` runs the stock OpenROAD flow on ASAP7 at a reduced configuration,
unit by unit. Every unit is built from `syn/config.mk` and
`syn/constraints.sdc` with these defines:

| Define | Full size | Reduced |
|---|---|---|
| `GW_LANES` | 16 | 4 |
| `GW_ACT_WORDS` | 4,096 | 2,048 |
| `GW_WGT_WORDS` | 1,024 | 256 |
| `GW_OBUF_WORDS` | 1,024 | 256 |
| `GW_ACC_PIXELS` | 1,024 | 1,024 |

Four lanes is the smallest lane count the array supports, because a 3×3 beat
carries four input channels and a 1×1 beat 36 channels in four lane groups.
The stores are cut so that every activation bank, the weight ring and every
output buffer bank is one RAM macro. What changes for software is given in
the interface specification, section "Reduced configuration". Every mode runs
at this size, depthwise included, and the 21 four-lane cases in
`dv/tests/cases/reduced/` pass on it (`make reduced-test`, part of
`make test`).

The reduced block is still 863,942 cells (`make synth-reduced`), far more than
the 40,000 cells up to which the flow takes a block whole, because the line
readers of gw_act_buf (11,468 cells each) shrink only from 48 to 36 with the
lane count. A 1×1 beat needs 36 of them at any size. `make pnr` therefore
lays out the units listed in `syn/units.mk`, smallest first. The flow variant and the design
name are the unit's name, so every unit has its own results, reports and logs.
A module with interface ports is laid out through a wrapper with flat ports in
`syn/wrap/` (named `<module>_flat`). A module that repeats (gw_act_buf_line,
gw_pe_lane, gw_post_lane) is laid out once. Units whose ports would not fit
around a die sized for 40% utilization get a larger square die, set in
`syn/units.mk`. `make pnr-unit UNIT=<name>` lays out one unit, `make -j 2 pnr`
runs two at a time, and `syn/pnr_report.py` fails a unit on a missed criterion
or a missing report.

| Block unit | Layout units | Left out |
|---|---|---|
| gw_seq | gw_seq_track, _fetch, _write, _compute, _act, _plan, _hazard | the connecting logic of gw_seq |
| gw_act_buf | gw_act_buf_store, _plan, _issue, gw_act_buf_line | its own logic, 4,594 cells including the segment queue |
| gw_pe_array | gw_pe_lane | the weight-set select and tag pipeline, 5,639 cells |
| gw_dma | gw_dma_rd_flat, gw_dma_wr_beats, _range, _resp, _pack, gw_dma_wr_src_flat, gw_dma_wr_queue_flat | the error arbiter of gw_dma, and the own logic of gw_dma_wr without its W data queue (3,708 cells, `make synth-reduced`) |
| gw_post | gw_post_lane, gw_post_params_flat, gw_post_obuf_flat | its own logic |
| gw_csr, gw_wgt, gw_mult_bank, gw_acc_buf | the `_flat` wrapper of each | nothing |

gw_dma_wr is split because it is 59,285 cells as a whole. Its W data queue is
an instance of the library FIFO gw_fifo (32 entries of 148 bits, 26,111 cells
in `make synth-reduced`) and is laid out through gw_dma_wr_queue_flat. A
wrapper of a library module names the wrapped module and the folder of its
package in `syn/units.mk`. The rest of the own logic of gw_dma_wr (its job,
range, command and burst queues) has no flat boundary of its own, and gw_top
only wires the units together.

The units laid out so far have every net routed and no router DRC violation,
and none has negative setup or hold slack at WC or BC at 2,083 ps.
gw_acc_buf_flat, the only one with RAM macros so far, failed BC hold by 6.9 ps
in its first run and passed in its second, after hold repair was set to aim
20 ps above zero (`HOLD_SLACK_MARGIN` in `syn/config.mk`). Its BC hold slack
after routing is 0.7 ps. The first six units in the table were run with a
minimum input delay of 20 ps, before the constraints added the driving flops'
clock insertion delay (140 ps) to it. gw_seq_track, gw_act_buf_issue,
gw_act_buf_plan and gw_acc_buf_flat were laid out before their latest RTL
changes, which added resets to control registers and, in gw_seq_track, fixed
an abort that met a completion. `syn/pnr_report.py` prints, for
every port, the minimum and maximum delay and the worst hold and setup slack
through it at both corners.

| Unit | Cells after synthesis | Die edge (µm) | Setup WNS WC / BC (ps) | Hold WNS WC / BC (ps) | Runtime (min) | Peak memory (GB) | Target |
|---|---|---|---|---|---|---|---|
| gw_dma_wr_beats | 598 | 16.1 | 852.8 / 1,126.1 | 8.0 / 12.1 | 8.6 | 1.23 | `make pnr-unit` |
| gw_dma_wr_range | 1,587 | 24.3 | 890.6 / 1,307.0 | 5.9 / 10.4 | 13.0 | 1.40 | `make pnr-unit` |
| gw_seq_fetch | 4,013 | 90 | 851.1 / 1,098.8 | 44.6 / 18.1 | 70.6 | 4.74 | `make pnr-unit` |
| gw_dma_wr_resp | 4,028 | 39.5 | 607.8 / 990.5 | 9.7 / 9.7 | 25.5 | 2.16 | `make pnr-unit` |
| gw_seq_track | 5,740 | 46.8 | 766.4 / 1,046.9 | 33.5 / 15.1 | 66.9 | 2.58 | `make pnr-unit` |
| gw_post_lane | 6,264 | 45.0 | 680.8 / 1,226.6 | 27.8 / 16.4 | 34.9 | 2.62 | `make pnr-unit` |
| gw_act_buf_issue | 2,993 | 45.0 | 774.6 / 1,035.5 | 58.1 / 48.0 | 30.5 | 2.16 | `make pnr-unit` |
| gw_act_buf_plan | 6,818 | 50.1 | 864.4 / 1,136.5 | 53.6 / 51.6 | 47.1 | 3.67 | `make pnr-unit` |
| gw_acc_buf_flat (2 RAM macros) | 7,016 | 131.3 | 851.0 / 1,452.1 | 39.8 / 0.7 | 135.9 | 4.59 | `make pnr-unit` |

Runtimes are from a machine shared with other jobs (load average about 13).
`make pnr` as a whole has not been run. gw_csr_flat and gw_dma_rd_flat were
stopped in their first pass of detailed routing after about two and a half
hours, to free memory for other checks, so they have no figure.
gw_dma_wr_queue_flat (26,160 cells after synthesis in `make pnr-unit`) was
killed in detailed routing at about 8 GB after about an hour and a half of
it, and gw_post_params_flat was stopped in its first optimization pass of
detailed routing (2,814 violations after the initial pass) after an hour and
a half, both to free memory for other checks, so neither has a figure. The
other 13 units have not been laid out (see the known issues).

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
  exponentials e^−s·d for softmax) is filled at one entry per cycle while the
  previous descriptor streams, and 16 lanes look up one 16-byte beat per
  cycle. The exponential is a product of five constant-table factors joined
  by multiplies that each round once.
- Every unsaturated output lies within 1/2 + ε of the exact value, with ε at
  most 0.0039 LSB for sigmoid and tanh and 0.102 LSB for softmax over 262,144
  elements (specification, section "Error bound").
- Softmax sums are exact (55 bits) in 2 × 512 vector slots. The next group's
  maximum and sum passes run while the current group's output pass runs.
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
| `make nlu-bound` | the error-bound stage checks: every table entry and every reciprocal mantissa against 60-digit values, the tables against their generator, and the evaluator's RTL against the model |
| `make nlu-model-test` | the model's self-tests, which also generate every case |
| `make nlu-mutants` | the block's own mutant table |
| `make synth-nlu` | OpenROAD flow synthesis of gw_nlu_top on ASAP7 and its slow-corner timing before placement (not part of CI) |

`make lint`, `make elab`, `make unit` and `make formal` cover the block as
well. Its unit testbenches are in `dv/nlu/unit/` (csr, seq, eval, datapath
for the table and reduce units, out).

Measured results of the nonlinear unit, under the convolution engine's test
conditions (read and write-response latency 50 to 300 cycles per burst, every
AXI handshake stalled with probability 0.1):

| Measure | Target | Measured | Target that measured it |
|---|---|---|---|
| Cycles per beat of the busier channel, 56×56×64, SIGMOID and TANH at 8-bit and 16-bit output, both layouts | ≤ 1.25 | 1.129 to 1.173 | `make nlu-perf` (`nlu_perf_sigmoid*`, `nlu_perf_tanh*`) |
| The same, every other softmax case (SOFTMAX_C at both widths and SOFTMAX_S at 8-bit output in both layouts, SOFTMAX_S at 16-bit output planar) | ≤ 1.25 | 1.129 to 1.238 | `make nlu-perf` (`nlu_perf_softmax_*`) |
| The same, SOFTMAX_S at 16-bit output, row-interleaved | ≤ 1.25 | 1.388 (missed, see the known issues) | `make nlu-perf` (`nlu_perf_softmax_s16_rows`) |
| Idle cycles of the busier channel between back-to-back independent descriptors, beyond the first table fill | ≤ 64 | 0 to 1 | `make nlu-perf` (`nlu_perf_back_to_back_*`) |
| Gap of a descriptor that reads the previous one's output | reported | 645 cycles | `make nlu-perf` (`nlu_perf_dependent`) |
| Error bound ε, largest over every descriptor | < 0.5 LSB | 0.1016 LSB (softmax, 262,144 elements, Q = 15), every table entry within 1/2 of its exact value, every reciprocal exact | `make nlu-bound` |
| Outputs of every case within 1/2 + ε of the exact value | all | all | `make nlu-test` (checked when each case is generated) |
| RTL line and branch coverage of `rtl/nlu/`, covergroup bins | ≥ 90%, all bins | 99.5% lines (3,184 of 3,200), 99.4% branches (847 of 852), 72 of 72 bins, 99 cases passed | `make nlu-coverage` |
| In-order completion | proof | bounded proof, 24 steps | `make formal` (`formal/nlu`) |
| Worst setup slack at 2,083 ps, slow corner (WC), before placement | ≥ 0 ps | 631.0 ps (27 cells, table beat valid to the row maximum of gw_nlu_reduce) | `make synth-nlu` |
| Netlist: cells, area, RAM and register-file macros | none | 443,107 cells, 95,283 µm², 120 macros | `make synth-nlu` |

`make synth-nlu` ran on commit 4545117 (62 minutes, 1.4 GB), whose output
buffer had 8 slots. The RTL since then has 16 output slots (8 more
fakeram7_64x256 banks), the row-interleaved softmax group sizing and the
sequencer's checker assertion, and has not been synthesized. The macros are
8 RAM banks and 112 register files, counted when the timing step was run
again on that netlist after its macro count was extended to register files.
As for the engine, slack before placement is not a sign-off figure.

## Measured results

Figures are from the listed make targets under the specification's test
conditions: read latency 50 to 300 cycles per burst, write-response latency 50
to 300 cycles, and every AR, AW, R and W handshake stalled with probability 0.1.

| Measure | Target | Measured | Target that measured it |
|---|---|---|---|
| Array utilization, 3×3 stride 1, 56×56, 64 → 64 | ≥ 90% | 96.3% | `make perf` (`perf_conv3x3_56x56`) |
| Array utilization, depthwise 3×3, 56×56, 64 channels | ≥ 80% | 76.4% | `make perf` (`perf_dw_56x56`) |
| Array utilization, the same layer into a row-interleaved output | ≥ 80% | 78.9% | `make perf` (`perf_dw_56x56_interleaved`) |
| Array utilization, the depthwise layer with every read latency at 300 cycles | ≥ 80%, applied at the top of the latency range | 74.6% | `make perf` (`perf_dw_56x56_rd300`) |
| Gap, two independent 3×3 56×56 layers | ≤ 64 cycles | 0 | `make perf` (`perf_back_to_back`) |
| Gap, chained 3×3 56×56 layers | ≤ 64 cycles | 0 | `make perf` (`perf_chain_56x56`) |
| Gap, two depthwise 56×56 layers | ≤ 64 cycles | 0 | `make perf` (`perf_dw_back_to_back`) |
| Gap, two 1×1 14×14 layers of eight groups | ≤ 64 cycles | 0 | `make perf` (`perf_param_gap_1x1`) |
| Gap, reader of a tensor written by two layers | ≤ 64 cycles | 0 | `make perf` (`perf_concat_gap`) |
| Accuracy, 40 layers against onnxruntime float Conv, within 1 LSB | ≥ 99.5% | 100% (71,960 outputs) | `make accuracy` |
| RTL line coverage, top-level cases | ≥ 90% | 98.9% (3,316 of 3,353) | `make coverage` |
| RTL branch coverage, top-level cases | ≥ 90% | 97.3% (1,232 of 1,266) | `make coverage` |
| Covergroup bins of the test plan | all declared bins | 118 of 118 | `make coverage` |
| Mutants | 30 rows, at most 2 waived | 26 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Worst setup slack at 2,083 ps, slow corner (WC), before placement | ≥ 0 ps | 527.7 ps | `make synth` |
| Full-size netlist: cells, area, RAM macros | none | 1,575,905 cells, 295,334 µm², 44 macros | `make synth` |
| Reduced netlist: cells, area, RAM macros, worst setup slack before placement | none | 863,942 cells, 141,501 µm², 15 macros, 556.3 ps | `make synth-reduced` |

The RTL output of every accuracy layer is compared byte for byte with the
reference model by the testbench, and the model's output is compared with
onnxruntime.

Formal proofs (`make formal`) are bounded except three. The DMA read task
reaches 11 steps, enough for a two-row request with a burst per row to be
accepted, read and stored to its last word (step 10). The write task reaches
14 steps. That is enough for a write request to be accepted, written and
reported done (step 11), and for a two-row request across output buffer banks
to be reported done, with separate rows (step 12) and merged (step 13), the
form gw_seq issues. The checks of W strobes and of each request's strobed byte
count reach 12 steps, which include the last W beat of a merged request across
banks (step 11). The squash variants reach 12 steps for reads and 14 for
writes. The completion-order tasks reach 26 and 20 steps, enough for two
layers to be pushed, completed and popped in order (step 18). A cover task for
each scenario fails `make formal` if its depth no longer reaches it. The 4 KiB
rule for read bursts and the counts of outstanding read and write bursts are
proved unbounded. The same properties run as concurrent assertions in
Verilator simulations of the formal harnesses. The test plan lists the
request sizes that the proofs allow.

`make synth` runs the OpenROAD flow's Yosys step on the full-size design and
then times the netlist with OpenSTA (`syn/timing.tcl`) at 2,083 ps with the
slow-corner libraries and `syn/constraints.sdc`. Paths from `rst_n` are left
out, because synthesis leaves the reset net unbuffered. Every other net of more
than 16 loads is timed a second time as a buffer tree of four loads per buffer,
with a 10 fF load on its driver and 50 ps per tree level. The last run took
3 hours 16 minutes and 5.8 GB on the shared machine, on commit fba211f. That
RTL has the registered reads-done flags, the full read runs and the slot
sizing fix, but not the later resets of control registers, the abort fix in
gw_seq_track and the channel blocks of narrow 1×1 layers in gw_seq_plan. Both
analyses give a worst slack of 527.7 ps, and no endpoint fails. The worst path
runs through 33 cells from the hazard index of gw_seq_hazard to the state of
gw_seq_plan. The run before the registered reads-done flags had 30.2 ps on a
47-cell path from the read counters of gw_seq_hazard to the cursor address of
gw_seq_write. `syn/timing_summary.py`
prints these figures and fails when a section of the report is missing or the
slack is negative.

`make synth-reduced` was run on the RTL before the split of gw_seq_plan into
its steps and the reset of the compute walker's band row address (58 minutes,
3.2 GB). Its
worst path before placement, 556.3 ps, runs through 35 cells from the hazard
index of gw_seq_hazard to the state of gw_seq_plan.

Gate level, on the netlist of `make synth-reduced` of that RTL:

| Check | Result | Target that measured it |
|---|---|---|
| Reset from X in Icarus with the platform's cell models and a behavioural RAM model, every valid, ready, interrupt and APB response output known in reset and for 32 cycles after, then an `ID` read | passed | `make gate-reset` |
| One four-lane 3×3 layer (`reduced_gate_conv3x3`) in Icarus with every flop starting at zero, pushed over APB, served over AXI from a memory image, record and all 128 output bytes compared with the model | passed | `make gate-test` |

The layer test took 4 minutes 36 seconds and 8.4 GB (535 cycles), and the
reset check 3 minutes 34 seconds and 8.8 GB, both on this netlist.

## Known issues

Each line is a missed target, a failing test kept in the suite, a feature not
yet built, or a weakness found by review. Failing cases are also listed in
`dv/known_failures.txt`, so they run in every `make test` without failing it.

- `make pnr` has laid out 9 of the 26 layout units and has not been run as a
  whole. All nine pass. gw_acc_buf_flat passes with 0.7 ps of BC hold slack
  after routing. The other units, among them the RAM macro units
  gw_act_buf_store, gw_wgt_flat and gw_post_obuf_flat, have no layout yet.
  gw_csr_flat and gw_dma_rd_flat (about 34,000 and 32,000 cells) needed 7.5 to
  8 GB each in detailed routing and were stopped before it ended.
  gw_dma_wr_queue_flat and gw_post_params_flat were stopped in detailed
  routing without a result (see above). On the
  shared machine a unit of 7,000 cells took 2 h 18 min, so the whole list
  takes well over ten hours. Six passing units were laid out with the old 20
  ps minimum input delay, and four before their latest RTL changes (see
  above). gw_seq_plan, now split into its steps and with read runs of one
  burst, and gw_seq_compute, with its band row address reset, have not been
  laid out since. The logic of gw_seq, gw_act_buf, gw_pe_array, gw_dma,
  gw_dma_wr and
  gw_post outside their layout units has no layout of its own. No release is
  declared while `make pnr` does not pass.
- Two weaknesses of the layout setup have not been looked into. The BC library
  set of the flow mixes FF libraries of 2025 with SS libraries of 2021, so
  OpenSTA warns that some XNOR, XOR and half-adder arcs of one are missing
  from the other (STA-1111), and what that does to BC timing is not known. The
  minimum input delay carries a fixed 140 ps for the clock insertion delay of
  the driving flops, while gw_csr_flat showed hold violations of up to 114 ps
  before repair after CTS, which suggests a deeper clock tree there.
- The gate-level layer test (`make gate-test`) starts every flop at zero.
  Started from X with the platform's cell models (`make gate-test-x`), the
  same layer fails on the netlist of the RTL before the reset of the compute
  walker's band row address: the AW address of the first write burst (between
  cycles 300 and 400) is unknown, and the testbench stops after 20 writes to
  unknown addresses (5 minutes 11 seconds, 8.8 GB). The cause was traced with
  the unit netlists of gw_seq_compute and gw_dma_wr_pack from the flow's Yosys
  step, simulated in the same testbench from X with the cell models and with
  the rest of the block as an RTL-level Yosys netlist, a run that no make
  target repeats. Synthesis maps the load
  of zero of `band_row_addr` in the walker's layer state as x & ~x on the old
  value of bit 27 (an OA21 cell whose inputs are the bit and, through an OR3,
  its inverse), so the bit never becomes known, and `row_addr_out`, which is
  loaded from it, carries the X into the slot row address. The column count of
  the beat issue had the same loss. `band_row_addr` now has a reset, and with
  it the same mixed simulation passes the layer in 535 cycles. `band_row_addr`
  and the DMA write packer's `occupied` count are then known from reset on,
  and `row_addr_out` from its first load.
  The earlier report of `occupied` going unknown one cycle after reset does not
  appear with the unit netlist of the packer, and no RTL change was made
  there. A netlist of the current RTL has not been run at gate level yet
  (`make synth-reduced`, then `make gate-test-x`, `make gate-test` and
  `make gate-reset`). The reset check from X (`make gate-reset`) passes on the
  earlier netlist.
- `make synth` was last run on commit fba211f, before the resets of control
  registers, the abort fix and the channel blocks of narrow 1×1 layers. The
  reset added to the cursor registers of gw_seq_write puts one more gate on
  the path that was worst before the registered reads-done flags. Synthesis
  slack is measured before placement, with no wires and an estimate for the
  buffering of high-fanout nets, so it is not a sign-off figure.
- Depthwise 3×3 56×56 with 64 channels keeps the array 76.4% busy in planar
  output (`perf_dw_56x56`) and 78.9% into a row-interleaved output
  (`perf_dw_56x56_interleaved`), against the 80% target, and 74.6% with every
  read latency at 300 cycles (`perf_dw_56x56_rd300`, a measurement listed with
  them), all from `make perf`. Read runs now fit one read burst at any byte
  offset (8 rows at this width), so a run is one burst of 28 or 29 beats
  except where it crosses a 4 KiB page. The read channel is no longer short of
  reads in flight. A trace of `perf_dw_56x56` (`+perf_trace`) shows R moving
  its 12,680 beats between about cycle 300 and cycle 14,690, 0.88 beats per
  cycle against the 0.9 that the handshake stalls allow. The other idle cycles
  (3,871 in all) are at the ends and on the write side. The array is busy for
  56 of the first 1,024 cycles, while the planner runs (194 cycles) and the
  first runs arrive. It waits 766 cycles for output buffer space, because W
  moves at about the array's rate and a bank holds only two slots of 14 rows.
  After the last read it computes the last run set (about 560 cycles) and
  then, in planar output, waits 1,160 cycles for the last slot to drain (511
  in row-interleaved output). Up to the last beat the array is 82.2% busy.
  Writing the last group of a layer in slots of 8 rows rather than 14 (28-beat
  write bursts) kept 8 writes outstanding 38% of the time and gave 72.0%,
  78.9% and 70.0%, raised the depthwise back-to-back gap to 23 cycles and
  slowed the 1×1 gap case. Reading the last full run of a layer as two halves
  of 4 rows gave 75.8%, 79.3% and 74.8%, with a planar drain of 1,278 cycles.
  Neither was kept. Earlier attempts tapered the last read runs of a layer
  (73.9% and 77.5%, with a back-to-back gap of 38 cycles) and used runs of 18
  rows (72.9% and 76.4%). The target has been attempted seven times, so these
  are the best figures that keep every other target.
- The nonlinear unit's SOFTMAX_S at 16-bit output on a 56×56×64
  row-interleaved tensor takes 1.388 cycles per read beat
  (`nlu_perf_softmax_s16_rows`, `make nlu-perf`) against the specification's
  1.25. The sequencer issues a group's passes one after the other, and an OUT
  pass writes twice what it reads, so its reads run at half the write
  channel's rate. Only the output held in the 16 output slots runs under the
  next group's reads, and the last group's OUT pass has no reads to run
  under. The figure was 1.520 with 8 slots and the whole tensor as one group.
  16 slots and channel groups of one full OUT command (16 channels) give
  1.388, and the sequencer's unit model gave about the same with groups of 8
  channels (1.356 against 1.364). Issuing a group's OUT commands between the
  next group's MAX and SUM commands has not been tried. SOFTMAX_C on a planar
  tensor meets the goal at 1.238 since the slot count went from 8 to 16.
- The nonlinear unit has no layout and no gate-level check. `make pnr` does
  not include it, and neither the one-layer gate-level test nor the reset
  check from X has been written for gw_nlu_top. Its register-file macros
  (fakeregfile) have no simulation model, because the platform's Verilog
  models of them use single-port pin names that do not match their Liberty
  files. The block is therefore not part of any release.
- The nonlinear unit's in-order completion is proved to 24 steps only
  (`make formal`, `formal/nlu`). PDR and k-induction with queue-entry
  invariants did not finish within 10 to 25 minutes. The completion of an
  abort or an error drain is not in the proof.
- The error bound of the nonlinear unit rests on enumeration for the tables
  and the reciprocal (`make nlu-bound` runs every table entry and every
  mantissa through the RTL), but the four product steps of the exponential
  and the ratio stage are single roundings whose RTL is compared with the
  model on samples only (200,935 exponential arguments and 200,720 ratio
  cases per seed), because their inputs are 82 and 52 bits wide. Every output
  of every top-level case is also compared bit for bit with the model.
- The nonlinear unit's mutant table (`make nlu-mutants`, 30 rows: 26
  killed, 2 proved equivalent, 2 waived) is not run in CI, because one run
  took 32 minutes with three rows at a time, most of it Verilator builds of
  the register block's testbench. The two waived rows (`dv/nlu/mutants/`)
  need an invariant that the bounded induction of the equivalence scripts
  does not reach, and no PDR proof was tried.
- Review finding N12: a short descriptor between two long ones (56×56×64
  SIGMOID, 1×1×1, 56×56×64 SIGMOID) leaves the read channel idle for about
  300 cycles, because the third descriptor's table fill waits until the
  first has retired every command. The gap goal of 64 cycles holds for
  back-to-back descriptors that each run longer than a table fill. No case
  measures it yet.
- Review finding N13: at 16-bit output a softmax group is sized by its input
  bytes, so a plane of just over 1 KiB takes two OUT commands per channel and
  more output slots than intended. This costs throughput only.
- Review finding N14: in an abort that meets an error drain, `ERR_DESC`
  names the first ABORTED descriptor for a few cycles before the failing
  descriptor's record replaces it. It is final once `STATUS.DRAINING` falls.
- `nlu_rand_s1113` (a soak seed, not in `make nlu-test`) draws a write SLVERR
  and a write DECERR range on one byte in a chain-error segment, which the
  model refuses because the cause would depend on timing. The random draw
  should keep error ranges apart.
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
- `bash .ci/run` takes more than its aim of 30 minutes. The last run, with
  the nonlinear unit's checks, took 45 minutes 34 seconds on this 8-core
  machine, for its first 13 minutes beside another CI run. The engine's
  coverage build and its 286 top-level cases (45 minutes in that run) are the
  longest check, and the nonlinear unit's coverage cases took 19 minutes
  beside it. A run with the coverage build and simulations on all eight cores
  was slower, so that change was not kept.
- The formal proofs are bounded (11 to 14 steps for the DMA, 20 and 26 for
  completion order) except the 4 KiB rule and the read and write burst counts.
  They reach one whole request of each kind and two queued layers, but not a
  full set of outstanding bursts or a full descriptor queue, which only the
  Verilator runs reach. The proofs allow requests of at most two rows of 32
  bytes. PDR on the DMA read and write tasks stayed undecided after 15
  minutes. PDR and k-induction on R-beat ownership, with harness and
  tracking-queue invariants, stayed undecided or failed induction within 10
  minutes each. k-induction and PDR on the completion-order harness, with
  queue-content invariants added, stayed undecided in runs of 5 to 15 minutes.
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
- Test gaps known from writing the tests: `ERR_ADDR` is checked exactly only
  where one burst got an error response, because with several the
  specification lets it hold any of them. The saturation count of a failed or
  cancelled layer is checked against a bound that assumes no partial
  accumulator and no write with an error response is counted. The early-push
  test relies on the design reaching 16 reads and 8 writes outstanding with a
  later layer's read first, which it did on every seed tried, and fails with a
  message when it does not.
