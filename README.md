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
| `dv/gate/` | gate-level testbench, netlist script and behavioural models of the RAM macros |
| `dv/mutants/` | mutant table and runner |
| `formal/` | SymbiYosys proofs |
| `syn/` | Yosys elaboration script, OpenROAD flow configuration and constraints |

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with
Yices and ABC, eqy, and Python 3.11 with NumPy, onnx, onnxruntime and pytest
(`dv/requirements.txt`). The flow targets also need OpenROAD-flow-scripts at
`$FLOW_HOME` and Icarus Verilog 13. The test command is

    make ci

which runs `lint`, `test`, `elab`, `coverage`, `formal` and `mutants`, up to
`CI_JOBS` (default 4) of them at a time. The top-level cases of `test` run
once, in the coverage build, and `make coverage` reports each case's result as
well as the coverage. The other parts of `test` (`CI_TEST` in the Makefile) run
on their own. `bash .ci/run` installs any missing system packages with apt and
the Python packages into `build/venv`, and then runs `make ci`. It uses nothing
from the home folder.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the block, with and without the checkers. Waivers are in `rtl/lint/gw.vlt`, each with its reason. |
| `make test` | unit testbenches, model self-checks, every top-level case through `dv/run_tests.py` including 64 constrained-random seeds (`rand_s1` to `rand_s64`), and the four-lane cases (`make reduced-test`) |
| `make soak` | 200 more constrained-random seeds from 1000 (`SOAK_SEEDS` sets the count), not part of CI |
| `make elab` | Yosys reads the whole block and checks for latches, loops, undriven and multiply driven nets |
| `make coverage` | every top-level case and the accuracy layers in a coverage build, with line and branch coverage of `rtl/` against 90% and every declared covergroup bin hit |
| `make perf` | the utilization and gap cases only, each printing its idle array cycles by cause and the busy fraction of each AXI channel |
| `make accuracy` | the 40 accuracy layers on the RTL, compared against onnxruntime |
| `make formal` | SymbiYosys proofs, the cover tasks that check their depths, and Verilator runs of the same properties |
| `make mutants` | the mutant table against each row's test, several rows at a time |
| `make synth` | OpenROAD flow synthesis of the full-size block on ASAP7 (not part of CI) |
| `make synth-reduced` | OpenROAD flow synthesis of the reduced configuration (not part of CI) |
| `make pnr` | OpenROAD flow from synthesis to routing of the reduced configuration, then `syn/pnr_report.py` on its reports (not part of CI) |
| `make gate` | `gate-test` (one four-lane case on the synthesized netlist in Verilator) and `gate-reset` (the netlist with the platform's cell models in Icarus, started from X) (not part of CI) |

## Reduced configuration for layout

`make pnr` runs the stock OpenROAD flow on ASAP7 with the `reduced` variant
block at the end of `syn/config.mk` and the same constraints file as the
full-size run. The variant builds the block with these defines:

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
at this size, depthwise included, and the 19 four-lane cases in
`dv/tests/cases/reduced/` pass on it (`make reduced-test`, part of
`make test`).

The reduced block is still far larger than the 40,000 cells up to which the
flow takes a block whole. `make synth-reduced` gives 844,145 cells and
139,050 µm² including 15 RAM macros, split by unit as follows.

| Unit | Cells |
|---|---|
| gw_act_buf | 451,021 (36 line readers of 11,468 cells) |
| gw_pe_array | 105,287 |
| gw_dma | 90,949 |
| gw_seq | 71,585 |
| gw_post | 46,695 |
| gw_csr | 34,004 |
| gw_wgt | 24,125 |
| gw_mult_bank | 12,546 |
| gw_acc_buf | 7,068 |

The line readers do not shrink with the lane count, because a 1×1 beat needs
36 of them at any size. The layout of this netlist has not been run (see the
known issues).

## Measured results

Figures are from the listed make targets under the specification's test
conditions: read latency 50 to 300 cycles per burst, write-response latency 50
to 300 cycles, and every AR, AW, R and W handshake stalled with probability 0.1.

| Measure | Target | Measured | Target that measured it |
|---|---|---|---|
| Array utilization, 3×3 stride 1, 56×56, 64 → 64 | ≥ 90% | 96.3% | `make perf` (`perf_conv3x3_56x56`) |
| Array utilization, depthwise 3×3, 56×56, 64 channels | ≥ 80% | 71.1% | `make perf` (`perf_dw_56x56`) |
| Array utilization, the same layer into a row-interleaved output | ≥ 80% | 73.3% | `make perf` (`perf_dw_56x56_interleaved`) |
| Gap, two independent 3×3 56×56 layers | ≤ 64 cycles | 0 | `make perf` (`perf_back_to_back`) |
| Gap, chained 3×3 56×56 layers | ≤ 64 cycles | 0 | `make perf` (`perf_chain_56x56`) |
| Gap, two depthwise 56×56 layers | ≤ 64 cycles | 8 | `make perf` (`perf_dw_back_to_back`) |
| Gap, two 1×1 14×14 layers of eight groups | ≤ 64 cycles | 0 | `make perf` (`perf_param_gap_1x1`) |
| Gap, reader of a tensor written by two layers | ≤ 64 cycles | 0 | `make perf` (`perf_concat_gap`) |
| Accuracy, 40 layers against onnxruntime float Conv, within 1 LSB | ≥ 99.5% | 100% (71,960 outputs) | `make accuracy` |
| RTL line coverage, top-level cases | ≥ 90% | 98.8% (3,111 of 3,149) | `make coverage` |
| RTL branch coverage, top-level cases | ≥ 90% | 97.2% (1,194 of 1,229) | `make coverage` |
| Covergroup bins of the test plan | all declared bins | 118 of 118 | `make coverage` |
| Mutants | 30 rows, at most 2 waived | 26 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Worst setup slack at 2,083 ps, slow corner (WC), before placement | ≥ 0 ps | 483.2 ps | `make synth` |
| Full-size netlist: cells, area, RAM macros | none | 1,568,393 cells, 294,256 µm², 44 macros | `make synth` |

The RTL output of every accuracy layer is compared byte for byte with the
reference model by the testbench, and the model's output is compared with
onnxruntime.

Formal proofs (`make formal`) are bounded except one. The DMA read task reaches
11 steps, enough for a two-row request with a burst per row to be accepted,
read and stored to its last word (step 10). The write task reaches 12 steps,
enough for a write request to be accepted, written and reported done (step
11). The squash variants reach 12 steps. The completion-order tasks reach 26
and 20 steps, enough for two layers to be pushed, completed and popped in
order (step 18). A cover task for each scenario fails `make formal` if its
depth no longer reaches it. The 4 KiB rule for read bursts is proved
unbounded. The same properties run as concurrent assertions in Verilator
simulations of the formal harnesses. The test plan lists the request sizes
that the proofs allow.

`make synth` runs the OpenROAD flow's Yosys step on the full-size design and
then times the netlist with OpenSTA (`syn/timing.tcl`) at 2,083 ps with the
slow-corner libraries and `syn/constraints.sdc`. Paths from `rst_n` are left
out, because synthesis leaves the reset net unbuffered. Every other net of more
than 16 loads is timed a second time as a buffer tree of four loads per buffer,
with a 10 fF load on its driver and 50 ps per tree level. On the RTL as it
stood before the changes to the output path, the slice hazards and the
lane-count sizing, both analyses give a worst slack of 483.2 ps, and no
endpoint fails. The worst path runs through 33 cells from the compute walker's
layer number (`cur` in gw_seq_compute) through the plan select to the band's
top row. That select has been registered since the run, so the next path,
504.9 ps in gw_seq_act, is expected to be the worst. `syn/timing_summary.py`
prints these figures and fails when a section of the report is missing or the
slack is negative.

Gate level, on the netlist of `make synth-reduced`:

| Check | Result | Target that measured it |
|---|---|---|
| Reset from X in Icarus with the platform's cell models and behavioural RAM models, every valid, ready, interrupt and APB response output known in reset and for 32 cycles after, then an `ID` read | passed | `make gate-reset` |
| One four-lane case (`reduced_conv3x3_c4`) on the netlist in Verilator | not completed, see the known issues | `make gate-test` |

Not run yet: placement and routing in `make pnr`, and `make synth` on the
RTL as it now stands.

## Known issues

Each line is a missed target, a failing test kept in the suite, a feature not
yet built, or a weakness found by review. Failing cases are also listed in
`dv/known_failures.txt`, so they run in every `make test` without failing it.

- `make pnr` has not been run past synthesis. The reduced configuration, at
  the smallest lane count the array supports, synthesizes to 844,145 cells
  (`make synth-reduced`, 52 minutes on the shared machine), 21 times the size
  up to which the stock flow takes a block whole, and placement and routing
  were not started on it. The layout criteria (every net routed, no router
  DRC violation, no negative setup or hold slack at WC and BC at 2,083 ps)
  therefore have no figure, and `syn/pnr_report.py` has not yet read real
  reports. The 36 line readers of gw_act_buf are 451,021 cells and do not
  depend on the lane count. A layout needs either unit-by-unit runs, each unit
  behind a wrapper with flat ports and from the same config and constraints,
  or a much smaller line reader.
- The gate-level top-level test (`make gate-test`) has not completed. Yosys
  maps the 844,145-cell netlist onto its own gates from the cell libraries in
  about seven minutes (8.4 GB peak), and Verilator translates it in about 25
  minutes with 11.2 GB, but compiling the generated C++ exhausted the shared
  machine's memory and was stopped. The Icarus reset check on the same
  netlist passes.
- Depthwise 3×3 56×56 with 64 channels keeps the array 71.1% busy in planar
  output (`perf_dw_56x56`) and 73.3% into a row-interleaved output
  (`perf_dw_56x56_interleaved`), against the 80% target. Output rows are now
  written whole slots at a time per channel, or row by row across the
  channels where they are contiguous, in evenly sized slots. The perf monitor
  of `make perf` now puts most idle cycles on missing line data (3,274 and
  3,672 cycles): every tile of the layer starts its reads with runs of 2 and 4
  rows, whose small bursts leave the read channel latency-bound, and the
  array ends about one run set after the last read. In planar output the tail
  after the last beat is 1,120 cycles, the drain of the last 14-row slot plus
  one response latency. Starting the tiles after a layer's first with full
  runs, and tapering the last runs of a layer, are the next steps. The target
  has been attempted four times (ramped output slots, AW ahead of W, the
  output path above, and read runs of 8 and 18 rows or full first runs, which
  either moved it by less than a point or broke the 64-cycle gap), so these
  are the best figures that keep every other target.
- Layers that write channel slices of one row-interleaved tensor have
  overlapping byte ranges, so the second writes only after the first
  completes. The reader of such a tensor still starts on the row watermarks.
- `bash .ci/run` took 32 minutes 28 seconds on this 8-core machine with
  nothing else running, against an aim of 30 minutes. The coverage build and
  its 228 top-level cases are the longest check (1,933 s), and its
  simulations run four at a time while the other checks finish. A second run
  with the coverage build and simulations on all eight cores was slower (its
  coverage build had not finished after 29 minutes), so that change was not
  kept.
- The formal proofs are bounded (11 and 12 steps for the DMA, 20 and 26 for
  completion order) except the 4 KiB rule. They reach one whole request of
  each kind and two queued layers, but not a full set of outstanding bursts or
  a full descriptor queue, which only the Verilator runs reach. The proofs
  allow requests of at most two rows of 32 bytes. k-induction and PDR on the
  completion-order harness, with queue-content invariants added, stayed
  undecided in runs of 5 to 15 minutes.
- `make synth` (2 hours on the shared machine) was last run before the
  current output path, slice hazards, lane-count sizing and registered plan
  select in the compute walker, so its figures describe that earlier RTL.
  Its slack is measured before placement, with no wires and an estimate for
  the buffering of high-fanout nets, so it is not a sign-off figure.
- Two mutants are waived (`dv/mutants/waived.txt`), both reset values that no
  port can observe: the push-check done strobe and the accumulator store's
  tail flag. Two more are proved equivalent (`dv/mutants/equivalent.txt`), one
  with eqy and one, in the adder tree, with Yosys's equiv passes directly,
  because eqy's per-partition SAT did not finish on the 145-row tree within
  eight minutes. The file still names M29, whose row was dropped when its line
  changed.
- The DMA proofs tie the write request's `across` bit low, so reads of a
  request across output buffer banks are checked only in simulation
  (`make unit-dma` and the row-interleaved top-level cases).
- Test gaps known from writing the tests: the random sequences put aborts and
  resets only among independent layers, never inside a chain, and do not check
  the saturation counts of failed or cancelled layers. No case pushes a
  descriptor after an abort and checks its output byte for byte. The last
  output slot's size is not swept in the sequencer unit test, and the
  depthwise utilization cases run only with latency drawn from 50 to 300, not
  at a fixed 300. The early-push test relies on the design reaching 16 reads
  and 8 writes outstanding with a later layer's read first, which it did on
  every seed tried, and fails with a message when it does not.

