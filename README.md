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
| `dv/model/` | transaction-level reference model, case generator, accuracy check |
| `dv/tb/` | class-based top-level testbench |
| `dv/unit/` | unit testbenches (csr, dma, act_buf, datapath, acc_buf, post, seq) |
| `dv/tests/cases/` | the project's test cases, with the four-lane cases in `reduced/` |
| `dv/gate/` | gate-level testbenches (one layer, and reset from X) with the bench and reset includes that the nonlinear unit's gate testbenches share, the converter from stimulus file to memory image, behavioural models of the RAM and register-file macros and a check of both models |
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
| gw_seq_compute | 13,306 | 90 | 391.1 / 1,098.4 | 58.4 / 39.7 | 167.0 | 5.89 | `make pnr-unit` |
| gw_seq_plan | 14,431 | 70.9 | 750.2 / 1,046.5 | 56.8 / 47.6 | 195.0 | 5.41 | `make pnr-unit` |

Runtimes are from a machine shared with other jobs (load average about 13,
and about 20 for gw_seq_compute and gw_seq_plan, which were laid out on the
RTL of fd62bf5, the current RTL of both units). `make pnr` as a whole has not
been run. gw_csr_flat and gw_dma_rd_flat were
stopped in their first pass of detailed routing after about two and a half
hours, to free memory for other checks, so they have no figure.
gw_dma_wr_queue_flat (26,160 cells after synthesis in `make pnr-unit`) was
killed in detailed routing at about 8 GB after about an hour and a half of
it, and gw_post_params_flat was stopped in its first optimization pass of
detailed routing (2,814 violations after the initial pass) after an hour and
a half, both to free memory for other checks, so neither has a figure. The
other 11 units have not been laid out (see the known issues).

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
| Cycles per beat of the busier channel, 56×56×64, SIGMOID and TANH at 8-bit and 16-bit output, both layouts | ≤ 1.25 | 1.129 to 1.173 | `make nlu-perf` (`nlu_perf_sigmoid*`, `nlu_perf_tanh*`) |
| The same, every other softmax case (SOFTMAX_C at both widths and SOFTMAX_S at 8-bit output in both layouts, SOFTMAX_S at 16-bit output planar) | ≤ 1.25 | 1.129 to 1.186 | `make nlu-perf` (`nlu_perf_softmax_*`) |
| The same, SOFTMAX_S at 16-bit output, row-interleaved | ≤ 1.25 | 1.250, 47,894 cycles for 38,304 read beats, 14 cycles over (missed, see the known issues) | `make nlu-perf` (`nlu_perf_softmax_s16_rows`) |
| Idle cycles of the busier channel between back-to-back independent descriptors, beyond the first table fill | ≤ 64 | 0 to 3 | `make nlu-perf` (`nlu_perf_back_to_back_*`) |
| The same, a 1×1×1 descriptor between two 56×56×64 ones | ≤ 64 | 181 planar, 246 row-interleaved (missed, see the known issues) | `make nlu-perf` (`nlu_perf_short_between_*`) |
| Gap of a descriptor that reads the previous one's output | reported | 645 cycles | `make nlu-perf` (`nlu_perf_dependent`) |
| Error bound ε, largest over every descriptor | < 0.5 LSB | 0.1016 LSB (softmax, 262,144 elements, Q = 15), every table entry within 1/2 of its exact value, every reciprocal exact | `make nlu-bound` |
| Outputs of every case within 1/2 + ε of the exact value | all | all | `make nlu-test` (checked when each case is generated) |
| RTL line and branch coverage of `rtl/nlu/`, covergroup bins | ≥ 90%, all bins | 99.5% lines (3,215 of 3,230), 99.5% branches (870 of 874), 72 of 72 bins, 112 cases passed | `make nlu-coverage` |
| In-order completion | proof | bounded proof, 24 steps | `make formal` (`formal/nlu`) |
| Mutants of the block's own table | 30 rows, at most 2 waived | 26 killed, 2 proved equivalent, 2 waived (21 minutes in `make ci`) | `make nlu-mutants` |
| Worst setup slack at 2,083 ps, slow corner (WC), before placement | ≥ 0 ps | 601.7 ps (37 cells, from the rows per command of the sequencer's pass cursor to the OUT lead of gw_nlu_seq_walk) | `make synth-nlu` |
| Netlist: cells, area, RAM and register-file macros | none | 463,342 cells, 109,811 µm², 128 macros | `make synth-nlu` |
| Four descriptors (SIGMOID, TANH, SOFTMAX_C, SOFTMAX_S) pushed over APB and served over AXI from a memory image, every flop starting at zero, records and all 174 output bytes compared with the model | pass | passed (1,407 cycles) | `make nlu-gate-test` |
| The netlist from X with the platform's cell models, every valid, ready, interrupt and APB response output known in reset and for 32 cycles after, then an `ID` read | pass | passed | `make nlu-gate-reset` |
| The four descriptors started from X | pass | failed, `m_axi_rready` unknown from cycle 387 (see the known issues) | `make nlu-gate-test-x` |

`make synth-nlu` ran on commit a82a0b1 (42 minutes in Yosys, 1.2 GB, on the
shared machine), which has the interleaved pass order, the shared register
modules and the reset of the sequencer cursor's position, but not the split
of gw_nlu_reduce into banks. The macros are 16 RAM banks of the output buffer
and 112 register files. As for the engine, slack before placement is not a
sign-off figure. A run on fd62bf5, before these changes, gave 452,293 cells,
108,475 µm² and 668.0 ps, and the layer test and the reset check first
passed on that netlist (3 minutes 41 seconds and 4.3 GB for the layer test,
2 minutes 18 seconds and 4.6 GB for the reset check). The gate-level rows are from the netlist of
a82a0b1. Started from X, the same case failed at cycle 96 on the netlist of
fd62bf5, where synthesis had built the hold term of the walker's unreset
loop counter from its own output. The cursor's position registers now have a
reset, and the case then runs to cycle 387, where the walker's unreset
group-fit counter stops it the same way. That counter has a reset now too, on
RTL that has not been synthesized since. The register files have no usable Verilog model
in the platform, because its models use pin names that do not match the
Liberty files, so `dv/gate/gw_gate_regfile.v` models them from the Liberty pin
names. Both macro models turn every word that a write with an unknown enable
or address could reach into X.

### Layout of the nonlinear unit

The nonlinear unit is far past 40,000 cells, so `make pnr` lays it out unit by
unit as well, from `NLU_PNR_UNITS` in `syn/units.mk`, with the same config and
SDC. It has no reduced size, because its 16 lanes are the 16 bytes of a beat,
so its units are built at the block's own parameters. A unit whose stores map
to macros names them in `syn/units.mk` (`<unit>_MACROS`), and gw_nlu_recip is
built with the tag width that gw_nlu_eval gives it (`<unit>_PARAMS`).
gw_nlu_reduce and gw_nlu_reduce_sum (66,952 and 46,323 cells) are split by
stage and by bank (`doc/nlu/architecture.rst`, section "Datapath pipeline"),
and their 16 slot banks and 16 sum banks are laid out once each.

| Block unit | Layout units | Left out |
|---|---|---|
| gw_nlu_seq | gw_nlu_seq_track, _progress, _write, _admit, _walk | the connecting logic of gw_nlu_seq and its request and command queues |
| gw_nlu_eval | gw_nlu_ratio, gw_nlu_recip, gw_nlu_exp_step | the own logic of gw_nlu_eval and gw_nlu_exp (2,772 cells), and gw_nlu_exp_tables (3,628 cells), which has no clock |
| gw_nlu_reduce | gw_nlu_reduce_bank, _sum_bank, _tree, _lookup | the hold and slot stages of gw_nlu_reduce, and the beat fields, reciprocal stream and stream queue of gw_nlu_reduce_sum |
| gw_nlu_out | gw_nlu_ratio, gw_nlu_out_buf_flat | its own logic, 8,828 cells |
| gw_nlu_table, gw_nlu_csr | the `_flat` wrapper of each | nothing |
| gw_dma | none, the engine's gw_dma units stand for it | all of it |
| gw_nlu_top | none | its own logic, 2,068 cells |

The block's gw_dma differs from the engine's reduced one only in the output
buffer address, 10 bits rather than 8, which widens the request's source
field by two bits and the bank counter of gw_dma_wr_src from 2 to 4 bits. Its
read side, with the word FIFO and the read geometry FIFO, is the same logic at
both sizes, so the engine's gw_dma_rd_flat, gw_dma_wr_* and
gw_dma_wr_queue_flat units stand for it (the W queue is 26,111 cells in the
engine and 26,113 here). The descriptor queue is laid out inside
gw_nlu_csr_flat. gw_nlu_exp_tables was laid out once, with every net routed,
no router DRC violation and positive slack against its port budgets, and then
taken off the list, because `syn/pnr_report.py` fails a unit without a clock.

| Unit | Cells after synthesis | Die edge (µm) | Setup WNS WC / BC (ps) | Hold WNS WC / BC (ps) | Runtime (min) | Peak memory (GB) | Target |
|---|---|---|---|---|---|---|---|
| gw_nlu_reduce_sum_bank (1 register file) | 1,790 | 36.9 | 758.0 / 1,035.0 | 20.0 / 14.4 | 24.8 | 1.73 | `make pnr-unit` |
| gw_nlu_seq_track | 2,790 | 32.4 | 731.6 / 1,041.4 | 50.6 / 48.2 | 50.0 | 1.78 | `make pnr-unit` |
| gw_nlu_reduce_bank (2 register files) | 3,206 | 42.3 | 1,040.5 / 1,154.4 | 25.4 / 51.5 | 42.5 | 2.03 | `make pnr-unit` |
| gw_nlu_seq_progress | 4,339 | 55 | 703.2 / 1,139.8 | 74.3 / 50.9 | 28.9 | 2.41 | `make pnr-unit` |
| gw_nlu_ratio | 5,195 | 42.5 | 810.9 / 1,450.9 | 34.8 / 29.0 | 48.8 | 2.28 | `make pnr-unit` |
These units have every net routed and no router DRC violation, and
`syn/pnr_report.py` passes them. Each was laid out on its current RTL. gw_nlu_seq_write was stopped once in detailed
routing (2,338 violations after the first pass) and, started again, was still
in detailed routing, as was gw_nlu_out_buf_flat in placement, when these
figures were entered. The other eight units have not been laid out.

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
| RTL line coverage, top-level cases | ≥ 90% | 98.9% (3,308 of 3,345) | `make coverage` |
| RTL branch coverage, top-level cases | ≥ 90% | 97.3% (1,239 of 1,273) | `make coverage` |
| Covergroup bins of the test plan | all declared bins | 118 of 118 | `make coverage` |
| Mutants | 30 rows, at most 2 waived | 26 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Worst setup slack at 2,083 ps, slow corner (WC), before placement | ≥ 0 ps | 527.7 ps | `make synth` |
| Full-size netlist: cells, area, RAM macros | none | 1,575,905 cells, 295,334 µm², 44 macros | `make synth` |
| Reduced netlist: cells, area, RAM macros, worst setup slack before placement | none | 864,742 cells, 141,607 µm², 15 macros, 504.1 ps | `make synth-reduced` |

The RTL output of every accuracy layer is compared byte for byte with the
reference model by the testbench, and the model's output is compared with
onnxruntime.

`make soak` last ran on commit f77660a with `JOBS=2`, 120 seeds at full size
from seed 5000 (3,114 descriptors, 28 minutes) and 80 seeds of the reduced
configuration from seed 7000 (2,093 descriptors, 10 minutes). Every seed
passed.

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

`make synth-reduced` was run on commit fd62bf5 (1 hour 49 minutes in Yosys,
2.5 GB, on the shared machine), which has the split of gw_seq_plan into its
steps and the reset of the compute walker's band row address but not the
shared register modules. Its worst path before placement, 504.1 ps, runs
through 36 cells from the hazard index of gw_seq_hazard to the state of
gw_seq_plan.

Gate level, on that netlist:

| Check | Result | Target that measured it |
|---|---|---|
| One four-lane 3×3 layer (`reduced_gate_conv3x3`) in Icarus started from X with the platform's cell models, pushed over APB, served over AXI from a memory image, record and all 128 output bytes compared with the model | passed (535 cycles) | `make gate-test-x` |
| The same layer with every flop starting at zero | passed | `make gate-test` |
| Reset from X in Icarus with the platform's cell models and a behavioural RAM model, every valid, ready, interrupt and APB response output known in reset and for 32 cycles after, then an `ID` read | passed | `make gate-reset` |

The three checks passed with the testbenches of fd62bf5 and again with the
current ones, whose bench and reset code is shared with the nonlinear unit's
and whose RAM model turns every word that a write with an unknown enable or
address could reach into X. Synthesis had mapped the zero load
of the compute walker's `band_row_addr` as x & ~x on the old value of one bit
(an OA21 cell whose inputs are the bit and, through an OR3, its inverse), so
the layer failed from X before that register got its reset.

## Known issues

Each line is a missed target, a failing test kept in the suite, a feature not
yet built, or a weakness found by review. Failing cases are also listed in
`dv/known_failures.txt`, so they run in every `make test` without failing it.

- `make pnr` has laid out 11 of the engine's 26 layout units and 5 of the
  nonlinear unit's 15, and has not been run as a whole. Every unit laid out
  passes. gw_acc_buf_flat passes with 0.7 ps of BC hold slack after routing.
  The other units, among them the RAM macro units gw_act_buf_store,
  gw_wgt_flat and gw_post_obuf_flat, have no layout yet. gw_csr_flat and
  gw_dma_rd_flat (about 34,000 and 32,000 cells) needed 7.5 to 8 GB each in
  detailed routing and were stopped before it ended. gw_dma_wr_queue_flat
  and gw_post_params_flat were stopped in detailed routing without a result
  (see above). On the shared machine units of 13,000 to 14,000 cells took
  close to three hours each, so the whole list takes well over a day of
  machine time at two units at a time. Six passing units were laid out with
  the old 20 ps minimum input delay, and four before their latest RTL changes
  (see above). The logic of gw_seq, gw_act_buf, gw_pe_array, gw_dma,
  gw_dma_wr and gw_post outside their layout units has no layout of its own.
  No release is declared while `make pnr` does not pass.
- Two weaknesses of the layout setup have not been looked into. The BC library
  set of the flow mixes FF libraries of 2025 with SS libraries of 2021, so
  OpenSTA warns that some XNOR, XOR and half-adder arcs of one are missing
  from the other (STA-1111), and what that does to BC timing is not known. The
  minimum input delay carries a fixed 140 ps for the clock insertion delay of
  the driving flops, while gw_csr_flat showed hold violations of up to 114 ps
  before repair after CTS, which suggests a deeper clock tree there.
- `make synth` was last run on commit fba211f, before the resets of control
  registers, the abort fix, the channel blocks of narrow 1×1 layers and the
  register modules shared with the nonlinear unit. The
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
  row-interleaved tensor takes 1.250 cycles per read beat, 47,894 cycles for
  38,304 read beats where 1.25 allows 47,880 (`nlu_perf_softmax_s16_rows`,
  `make nlu-perf`). The target has been attempted twice, so this is the best
  figure that keeps every other target. The first attempt (16 output slots
  and channel groups of one full OUT command) took it from 1.520 to 1.388.
  The second issues a group's OUT commands between the next group's SUM
  commands, which brought it to 1.250 and SOFTMAX_C at 16-bit output on a
  planar tensor from 1.238 to 1.186. The last group's OUT pass has no SUM
  pass beside it and runs at the write channel's rate, so writes go on for
  1,805 cycles after the last read beat. A short last group (16, 16, 16, 8
  and 8 channels) gave 1.318, groups of 8 channels 1.709 and groups of 32
  channels 1.342, because shorter groups shorten the read commands and the
  read channel then idles longer.
- The nonlinear unit's layout is incomplete. Five of its 15 layout units are
  laid out and pass (`make pnr-unit`). gw_nlu_seq_write and
  gw_nlu_out_buf_flat have no figure yet, and gw_nlu_table_flat,
  gw_nlu_seq_admit, gw_nlu_recip, gw_nlu_exp_step, gw_nlu_reduce_tree,
  gw_nlu_reduce_lookup, gw_nlu_seq_walk and gw_nlu_csr_flat have not been
  laid out. The block is therefore not part of any release.
- Started from X (`make nlu-gate-test-x`), the nonlinear unit's gate case
  fails on the netlist of a82a0b1: `m_axi_rready` becomes unknown at cycle
  387, then `m_axi_arvalid` and both interrupts. A dump of that run traces
  it to bit 0 of the walker's group-fit counter `fit_bit`, which had no
  reset and whose load synthesis built from its own output (AO21 with
  A1 = ~Q and B = Q & 1, unknown although both selects are 1). It stays
  unknown from power-up and spreads into the walker's state once a second
  descriptor's group is fitted (cycle 381). `fit_bit` now has a reset, and
  the netlist has not been synthesized and run again since. On the netlist of fd62bf5 it failed at cycle 96, because synthesis
  built the hold term of the walker's unreset loop counter `outer_left` from
  its own output (D = AO21(A1 = Q, A2, B = OA211(..., C = ~Q))), so its load
  stayed unknown although both terms were 1. The cursor's position registers
  now have a reset. The same case passes with every flop starting at zero
  (`make nlu-gate-test`), and the reset check from X passes
  (`make nlu-gate-reset`).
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
- Two rows of the nonlinear unit's mutant table (`make nlu-mutants`, part of
  CI) are waived (`dv/nlu/mutants/`). They need an invariant that the bounded
  induction of the equivalence scripts does not reach, and no PDR proof was
  tried.
- Review finding N12: a 1×1×1 SIGMOID descriptor between two 56×56×64
  SIGMOID ones leaves the read channel idle for 181 cycles before the third
  (246 in the row-interleaved layout) against the specification's 64
  (`nlu_perf_short_between_planar` and `_rows`, `make nlu-perf`, known
  failures). The review puts it down to the third descriptor's table fill,
  which waits until the first has retired every command because the block
  has two table sets. A third table set is the proposed fix and has not been
  tried.
- Review finding N13: at 16-bit output a softmax group is sized by its input
  bytes, so a plane of just over 1 KiB takes two OUT commands per channel and
  more output slots than intended. This costs throughput only.
- Review finding N14: in an abort that meets an error drain, `ERR_DESC`
  names the first ABORTED descriptor for a few cycles before the failing
  descriptor's record replaces it. It is final once `STATUS.DRAINING` falls,
  which `dir_nlu_abort_error_s1` to `_s6` (`make nlu-test`) check.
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
  the nonlinear unit's mutants added, took 63 minutes 51 seconds on this
  8-core machine beside two layout runs and the gate-level simulations. The
  engine's coverage build and its 286 top-level cases (63 minutes in that
  run) are the longest check, and the nonlinear unit's coverage cases (28
  minutes) and both mutant tables (21 and 31 minutes) ran beside it. A run
  with the coverage build and simulations on all eight cores was slower, so
  that change was not kept.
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
