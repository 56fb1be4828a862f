# Grasswren-CNN

Grasswren-CNN is a multiplierless INT8 convolution engine. It forms 576
shift-add weight terms per cycle (16 output channels × 4 input channels × 3×3
taps) with exact 32-bit accumulation and per-channel shift-add requantization.
It runs 3×3, 1×1 and depthwise 3×3 convolution at stride 1 or 2, with optional
2×2 max pooling. Layer descriptors arrive over APB4 into an eight-entry queue,
and tensors move through the block's own 128-bit AXI4 manager.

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
| `dv/tests/cases/` | the project's test cases |
| `dv/mutants/` | mutant table and runner |
| `formal/` | SymbiYosys proofs |
| `syn/` | Yosys elaboration script, OpenROAD flow configuration and constraints |

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, Python 3.11 with
NumPy, onnx and onnxruntime (`dv/requirements.txt`). The test command is

    make ci

which runs `lint`, `test` and `elab`. `bash .ci/run` installs the Python
packages into `build/venv` and then runs the same command.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the block, with and without the checkers. Waivers are in `rtl/lint/gw.vlt`, each with its reason. |
| `make test` | unit testbenches, model self-checks, and every top-level case through `dv/run_tests.py` |
| `make elab` | Yosys reads the whole block and checks for latches, loops, undriven and multiply driven nets |
| `make perf` | the utilization and gap cases only |
| `make accuracy` | the 40 accuracy layers on the RTL, compared against onnxruntime |
| `make formal` | SymbiYosys proofs |
| `make mutants` | the mutant table against each row's test |
| `make synth`, `make pnr` | OpenROAD flow on ASAP7 (not part of CI) |

## Measured results

Figures are from the listed make targets under the specification's test
conditions: read latency 50 to 300 cycles per burst, write-response latency 50
to 300 cycles, and every AR, AW, R and W handshake stalled with probability 0.1.

| Measure | Target | Measured | Target that measured it |
|---|---|---|---|
| Array utilization, 3×3 stride 1, 56×56, 64 → 64 | ≥ 90% | 96.3% | `make perf` (`perf_conv3x3_56x56`) |
| Array utilization, depthwise 3×3, 56×56, 64 channels | ≥ 80% | 66.7% | `make perf` (`perf_dw_56x56`) |
| Gap, two independent 3×3 56×56 layers | ≤ 64 cycles | 0 | `make perf` (`perf_back_to_back`) |
| Gap, chained 3×3 56×56 layers | ≤ 64 cycles | 0 | `make perf` (`perf_chain_56x56`) |
| Gap, two depthwise 56×56 layers | ≤ 64 cycles | 0 | `make perf` (`perf_dw_back_to_back`) |
| Gap, two 1×1 14×14 layers of eight groups | ≤ 64 cycles | 0 | `make perf` (`perf_param_gap_1x1`) |
| Gap, reader of a tensor written by two layers | ≤ 64 cycles | 3,637 | `make perf` (`perf_concat_gap`) |
| Accuracy, 40 layers against onnxruntime float Conv, within 1 LSB | ≥ 99.5% | 100% (71,960 outputs) | `make accuracy` |
| RTL line coverage, top-level cases | ≥ 90% | 98.6% (2,926 of 2,969) | `make coverage` |
| RTL branch coverage, top-level cases | ≥ 90% | 97.2% (1,127 of 1,159) | `make coverage` |
| Mutants | 30 rows, at most 2 waived | 25 killed, 3 proved equivalent, 2 waived | `make mutants`, run unit by unit |
| Worst setup slack at 2,083 ps, slow corner (WC), before placement | ≥ 0 ps | 483.2 ps | `make synth` |
| Full-size netlist: cells, area, RAM macros | none | 1,568,393 cells, 294,256 µm², 44 macros | `make synth` |

The RTL output of every accuracy layer is compared byte for byte with the
reference model by the testbench, and the model's output is compared with
onnxruntime.

Formal proofs (`make formal`) are bounded except one. The DMA read and write
tasks reach 10 to 12 steps, the completion-order tasks 20 and 26 steps, and
the 4 KiB rule for read bursts is proved unbounded. The same properties run as
concurrent assertions in Verilator simulations of the formal harnesses.

`make synth` runs the OpenROAD flow's Yosys step on the full-size design and
then times the netlist with OpenSTA (`syn/timing.tcl`) at 2,083 ps with the
slow-corner libraries and `syn/constraints.sdc`. Paths from `rst_n` are left
out, because synthesis leaves the reset net unbuffered. Every other net of more
than 16 loads is timed a second time as a buffer tree of four loads per buffer,
with a 10 fF load on its driver and 50 ps per tree level. Both analyses give a
worst slack of 483.2 ps, and no endpoint fails. The worst path runs through 33
cells from the compute walker's layer number (`cur` in gw_seq_compute) through
the plan select to the band's top row. That select has been registered since
the run, so the next path, 504.9 ps in gw_seq_act, is expected to be the worst.
`syn/timing_summary.py` prints these figures and fails when a section of the
report is missing or the slack is negative.

Not run yet: `make pnr` (OpenROAD flow on ASAP7) and the gate-level check of
the netlist in Icarus.

## Known issues

Each line is a missed target, a failing test kept in the suite, a feature not
yet built, or a weakness found by review. Failing cases are also listed in
`dv/known_failures.txt`, so they run in every `make test` without failing it.

- Depthwise 3×3 56×56 with 64 channels keeps the array 66.7% busy against the
  80% target (`perf_dw_56x56`). Output writes limit it: a write request is one
  channel of one output slot, 448 to 784 bytes, and eight outstanding write
  bursts cannot cover 300 cycles of response latency at that size. Ramped
  output slots and AW issue ahead of the W data were tried and moved it by
  about one point. Longer requests, or tapered read runs and slots at the end
  of the layer, are the next steps.
- A layer that reads a tensor assembled by several earlier layers waits until
  the last of them completes, because the row watermarks apply only to an
  exact chain (`perf_concat_gap`, 3,637 cycles against 64).
- Cover points: 115 of 120 covergroup bins are hit. Widths 64 to 511, C = 1
  and 64-beat write bursts are not reached by the current cases, and two
  crosses of 1×1 with padding can never be hit because such pushes are
  refused. Verilator ignores `binsof`, so the unreachable bins cannot be
  excluded in the covergroup.
- The formal proofs are bounded at shallow depths (10 to 12 steps for the DMA,
  20 and 26 for completion order). They do not reach a write request's
  completion or a two-row read request, which the Verilator runs cover.
- No test yet pushes a descriptor as early as the block allows after an error
  is cleared with the maximum reads and writes outstanding.
- `make pnr` and the gate-level check have not been run. The slack from
  `make synth` is measured before placement, with no wires and an estimate for
  the buffering of high-fanout nets, so it is not a sign-off figure.
- With `GW_LANES` below 16 a depthwise weight block is not a whole number of
  store words, so reduced layout configurations cannot run depthwise layers.
- Two mutants are waived (`dv/mutants/waived.txt`), both reset values that no
  port can observe: the push-check done strobe and the accumulator store's
  tail flag. Three more are proved equivalent (`dv/mutants/equivalent.txt`),
  two with eqy and one, in the adder tree, with Yosys's equiv passes directly,
  because eqy's per-partition SAT did not finish on the 145-row tree within
  eight minutes.

