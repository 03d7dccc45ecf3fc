# Deyang-IMD

Deyang-IMD is an HEVC Main and Main 10 intra mode-decision and reconstruction
engine for an all-intra 4:2:0 encoder. It reads a picture through one 128-bit
AXI4 read master, decides the CU quadtree (32×32 down to 8×8 with the 4×4
split), the luma and chroma modes and the quantized coefficients of every
64×64 CTU with closed-loop reconstruction, and writes a syntax record and a
recon record per CTU to two 128-bit AXI4-Streams. Software programs it over
APB.

## Block diagram

```
            APB                                 AXI4 read (128 b)
             |                                        |
         +---v----+   descriptor   +------------------v------------------+
         | regs   |--------------->| fetch + original stores             |
         +---+----+                | MD store | pruner store | RDO store |
             | irq                 +----+-----------+---------------+----+
             v                          |           |               |
                                        |      +----v-----+         |
           +----------------------------|------| pruner   |         |
           | pruner modes               |      +----------+         |
   +-------v----+  reference sets  +----v-----------------+         |
   | neighbor   |----------------->| predictor + SATD     |         |
   | manager    |  candidate lists | RMD, shortlist       |         |
   +-----^------+                  +----------+-----------+         |
         | commits                            | predictions         |
   +-----+------+   results        +----------v-----------+         |
   | quadtree   |<-----------------| RDO datapath         |<--------+
   | + sched    |  RDO requests -->| small and large lane |
   +-----+------+                  +----------------------+
         | regions
   +-----v--+---> AXI4-Stream syntax (TDEST = tile)
   | packer |---> AXI4-Stream recon  (TDEST = tile)
   +--------+
```

## Features

- Four tile contexts in flight, uniform tile columns, records of one tile in
  CTU raster order and tiles interleaved at 32×32 region boundaries.
- Quadtree of 32×32, 16×16 and 8×8 CUs and the 8×8 NxN split, with forced
  splits at the right and bottom picture edges and bottom-up decisions on the
  luma RD cost.
- Closed-loop reconstruction, bit-exact to H.265: reference substitution,
  [1 2 1] and strong smoothing, planar, DC and 33 angular modes with the edge
  filters, DST 4 and DCT 4 to 32, flat quantization and dequantization.
- Gradient-histogram mode pruner: Sobel gradients at 4 samples per cycle,
  direction bins by shift-and-add comparisons, 8×8 to 32×32 histograms and
  the top two modes per block, one pruner for the four tiles.
- Candidate list of exactly six modes per PU: planar, DC, the pruner modes
  (mode 34 after a pruner mode of 2), the three MPMs, the adjacent modes of
  the pruner modes and MPM 0, then modes 26, 10, 18, 2 and 34. Hadamard SATD
  with mode bits, and RDO of one (8-bit) or two (10-bit) shortlisted
  candidates per PU.
- Predictor passes start on their first original word, so a long pass after
  a short one does not wait for all its words.
- Two RDO lanes (4×4 and 8×8 TUs, 16×16 and 32×32 TUs), each with its own
  request port, partial butterfly transforms and its own result port of 16
  samples per cycle. Every 4×4 TU takes a one-beat fast path of the small
  lane, with registered ports, which returns its data beat 12 cycles and its
  result 14 cycles after the request and accepts one TU per cycle.
- Chroma decided per final CU between DM and planar, Cb and Cr together, and
  overlapping the luma of the next region of the same tile.
- Early-termination thresholds per level and the running-sum stop, with
  epochs cancelling work in flight.
- Per-CTU QP from an optional delta-QP map, the decoder's QpY of every CU in
  the recon record, and the job tag in every packet header.
- AXI4 bursts split at 4 KB boundaries, up to 16 outstanding, read data of
  other IDs dropped.
- A tile never runs more than one CTU row ahead of the slowest tile.
- Descriptor check at START, error status with the first failing burst
  address, and job-cycle and predictor-busy counters.

## Variants

Both variants are built from the one configuration struct of `dy_pkg`.

| Variant | Top | File list | Bit depth | RDO candidates per PU | QP range |
|---|---|---|---|---|---|
| 8-bit | `dy_imd_8b` | `rtl/dy_imd_8b.f` | 8 | 1 | 0 to 51 |
| 10-bit | `dy_imd_10b` | `rtl/dy_imd_10b.f` | 10 | 2 | −12 to 51 |

## Documents

| Document | Contents |
|---|---|
| `doc/specification.rst` | processing order and every decision rule, to the bit |
| `doc/interface.rst` | ports, registers, record formats, AXI behaviour, ordering |
| `doc/microarchitecture.rst` | units and inter-unit channels |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/test_plan.rst` | what is tested where, the DCT bound, the proofs, CI, what is not covered |
| `doc/implementation.rst` | constraints, synthesis runs, whole-design timing, layout and the netlist reset check |
| `sw/dy_imd_regs.h` | C register header |

## Build and test

The test command is `make lint elab test coverage`. `.ci/run` installs
ffmpeg, ccache and time (Debian) and NumPy and SciPy (PyPI, in a private
environment under `build/`). It runs `make lint elab formal` beside
`make test coverage`, then `make mutants` without the tests of the waived
row. Each stage runs under a time-out of the time left before 7,200 s, a
stage that cannot start or is cut fails the run, and the closing lines give
the wall time and CPU seconds of each stage and of the whole run.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both variants |
| `make elab` | Yosys (`read_slang`) elaboration of both variants: no latch, combinational loop, undriven or multiply driven net |
| `make test` | register header check, model self-check, model streams decoded by ffmpeg, DCT bound, predictor, RDO and pruner unit tests, top-level tests and testbench self-tests, both variants, on testbenches built once with line coverage and random initial state (`--x-assign unique --x-initial unique`), the reset tests from three initial states |
| `make coverage` | line and branch coverage of `rtl/` over the default top-level list and the unit tests of both variants, per unit, with the exclusions of `dv/tb/coverage_exclusions.list`, and the covergroup bins |
| `make formal` | SymbiYosys proofs that the scheduler starts a pass only from a captured reference slot, and that no luma pass starts before every neighbor block its reference set reads is committed, each with a cover run |
| `make mutants` | the 30 deliberate one-line test bugs, applied to copies of the tree and run against each row's short test list, or its equivalence proof where the row is proved |
| `make mutants-equiv` | the eqy proofs of the surviving rows |
| `make test-tb-long` | longer top-level tests, `chain_random` on eight seeds, the default list from two more initial states and the throughput runs (outside CI) |
| `make test-rdcost` | summed RD cost against the model's exhaustive search (outside CI) |
| `make size-<module>` | generic Yosys synthesis of one module, cells and flops (outside CI) |
| `make synth`, `make synth-<run>` | OpenROAD-flow synthesis to ASAP7 and OpenSTA at 575 MHz, one run per unit or part under a time and memory limit, with a summary (outside CI) |
| `make sta-top` | whole-design timing of `dy_imd_10b` in OpenSTA from the unit netlists of `make synth` (outside CI) |
| `make pnr`, `make pnr-<unit>` | stock-flow layout of a unit through detailed route, with slow- and fast-corner timing, DRC, area and power read from the flow's reports (outside CI) |
| `make reset-check-<unit>` | the synthesized netlist from X in Icarus, every listed control output known after reset (outside CI) |

## Measured results

The figures below were measured on this tree unless a row says otherwise.
Each names the make target that produced it. The throughput runs use four
tiles, 150-cycle AXI latency and 25 % random TREADY low on both streams.
`perf_4k_two_rows` is the requirements' own measurement, two CTU rows of a
3840-wide picture averaged over the whole job. `perf_4k_off` and
`perf_4k_never` use 3840×256, and their steady-state window covers the CTU
rows between the first row leaving both streams and the last row starting.

| Result | Target | 8-bit | 10-bit | Measured by |
|---|---|---|---|---|
| Default top-level tests bit-exact against the model (both streams, every beat) | all | 53 of 54 runs (44 test and seed pairs, five of them from three initial states), `chain_nxn` seed 78 listed | 53 of 54, `chain_nxn` seed 84 listed | `make test` |
| Cycles per CTU, 3840×128, whole job / steady state | at most 4,600 | 3,447 / 3,455 | 3,709 / 3,732 | `make test-tb-long` (`perf_4k_two_rows`) |
| Predictor busy in steady state, same run | at least 85 % | 92.2 % | 91.9 % | `make test-tb-long` (`perf_4k_two_rows`) |
| Cycles per CTU, 3840×256, thresholds off, whole job / steady state | at most 4,600 | 3,411 / 3,401 | 3,705 / 3,706 | `make test-tb-long` (`perf_4k_off`) |
| Same, thresholds on that never fire | at most 4,600 | 3,478 / 3,499 | 3,845 / 3,831 | `make test-tb-long` (`perf_4k_never`) |
| Predictor busy in steady state, thresholds off / never firing | at least 85 % | 92.6 % / 92.3 % | 91.9 % / 89.8 % | `make test-tb-long` |
| 4×4 loop, minimum / median / maximum cycles, thresholds off | 40 | 33 / 60 / 84 | 34 / 63 / 146 | `make test-tb-long` (`PERF` lines) |
| Same, thresholds never firing | 40 | 33 / 47 / 85 | 34 / 51 / 253 | `make test-tb-long` |
| Node resolution to the next 8×8 sibling, median / maximum cycles, thresholds off | 16 | 6 / 88 | 6 / 96 | `make test-tb-long` |
| Node resolution to the next 16×16 sibling, median / maximum cycles, thresholds off | 16 | 9 / 323 | 9 / 534 | `make test-tb-long` |
| Unsplit J known after the last child's commit (DR-11), thresholds off / never firing | never | 216 of 13,112 / 2,094 of 9,264 nodes | 436 of 12,935 / 2,392 of 9,686 nodes | `make test-tb-long` |
| Longest predictor pass | 8 cycles | 10 | 10 | `make test-tb-long` |
| Shortlist to first RDO request, 4×4, median / maximum cycles, thresholds off | | 1 / 7 | 1 / 113 | `make test-tb-long` |
| RDO lane load, small / large lane, thresholds off | | 13 % / 20 % | 23 % / 32 % | `make test-tb-long` |
| Lone 4×4 TU through the RDO datapath, request to data beat / response | 40 cycles for the whole 4×4 loop | 12 / 14 | 12 / 14 | RDO unit test `dr10` (`make test`) |
| 4×4 request taken while the large lane's port is held | in its cycle | 0 cycles of wait | same | RDO unit test `dr20` (`make test`) |
| RDO lanes at full rate together, beats on consecutive cycles | 16 samples per cycle per lane | 128 of 128 and 256 of 256 | same | RDO unit test `full_rate` (`make test`) |
| Summed RD cost above the model's exhaustive search, per QP 22, 27, 32, 37 | within 8 % | 4.78, 3.54, 2.48, 3.40 % | 3.86, 2.64, 2.57, 2.78 % | `make test-rdcost` (`rdcost_model`) |
| Model streams decoded by ffmpeg's HEVC decoder equal to the model's reconstruction | all | 45 of 45 pictures, both variants | | `make model-hevc` |
| Covergroup bins of the luma mode at each PU size, both variants merged | every bin | 140 of 140 over the default list | | `make coverage` |
| Scheduler and commit proofs | pass | unbounded: abc pdr for the scheduler, k-induction for the commit proof | same design | `make formal` |
| Mutants | all killed or proved, at most two waived | 25 killed, M10, M27, M30 and M33 proved equivalent with eqy, M19 waived | | `make mutants` in `.ci/run` |
| Whole `.ci/run`, wall time and CPU seconds, 8 cores | under 30 minutes and 8,000 CPU seconds | 1,391 s and 7,488 CPU seconds: setup 22 s, lint, elab and formal 419 s (576 CPU seconds) beside test and coverage 807 s (4,900), mutants 562 s (1,990) | | `.ci/run` |
| Line and branch coverage of `rtl/`, both variants merged | 90 % | 99.67 % of lines, 99.22 % of branches, 126 points excluded | | `make coverage` |

The RD-cost figures come from `rdcost_model`, which runs the fast and the
exhaustive search on the model alone. The design is bit-exact against the
fast model in every default and throughput test above. The `rdcost` test,
which also runs the pictures through the design, was not run on this tree.

The following table gives the synthesis of each unit alone, 10-bit variant,
slow corner, data pins only, before placement. The rows marked with an
asterisk were synthesized on an earlier tree, whose RTL of that unit has
changed since.

| Unit or part | Cells | Area (µm²) | Flops | Macros | Worst setup slack at 575 MHz | Measured by |
|---|---|---|---|---|---|---|
| `dy_regs` | 18,893 | 2,521 | 3,200 | 0 | +505.6 ps | `make synth-dy_regs` |
| `dy_fetch` | 64,889 | 45,933 | 9,441 | 76 | +171.5 ps | `make synth-dy_fetch` |
| `dy_pruner` | 118,844 | 19,459 | 14,570 | 9 | +476.4 ps | `make synth-dy_pruner` |
| `dy_neighbor` | 395,126 | 55,684 | 54,238 | 16 | +15.0 ps | `make synth-dy_neighbor` |
| `dy_pred` | 301,765 | 37,792 | 27,379 | 0 | +21.9 ps | `make synth-dy_pred` |
| `dy_rdo_xform`, 32-point forward * | 223,203 | 36,817 | 43,474 | 0 | +142.9 ps | `make synth-dy_rdo_xform_fwd32` |
| `dy_quadtree` * | 676,355 | 127,779 | 92,230 | 168 | −600.1 ps | `make synth-dy_quadtree` |
| `dy_sched` | 2,199 | 258 | 125 | 0 | +134.1 ps | `make synth-dy_sched` |
| `dy_packer` | 23,689 | 3,779 | 3,956 | 7 | +507.9 ps | `make synth-dy_packer` |

The following table gives the layouts that have run, from `make pnr-<unit>`,
at the slow (WC) and fast (BC) corners after detailed route.

| Unit | Core area (µm²) | Utilization | Setup WNS, WC / BC | Hold WNS, WC / BC | Router violations | Power, WC | Measured by |
|---|---|---|---|---|---|---|---|
| `dy_sched` | 635.9 | 51 % | +65.4 / +687.5 ps | +19.1 / +44.7 ps | 0 | 0.60 mW | `make pnr-dy_sched` |

The netlist reset check passes for `dy_sched` (21 control bits known on the
32 cycles after reset, `make reset-check-dy_sched`) and `dy_regs` (3,100
bits, `make reset-check-dy_regs`).

## Known issues

Each line gives the issue and its reason. Failing tests that stay in the
suite are listed in `dv/tb/known_issues.list`, and the run counts them apart.

- The 4×4 loop has a median of 47 to 64 cycles in the throughput runs
  (budget 40), and a maximum of 253 cycles (10-bit, thresholds never
  firing). With six candidates per PU the predictor is busy 90 to 92 % of
  the cycles and sets the CTU period, so a 4×4 PU waits a median of 9 to 12
  cycles (8-bit) for its first pass. The RDO part of the loop is 14 cycles, two more
  than before, because the fast path registers its ports for timing.
- The longest predictor pass is 10 cycles, against 8 in the plan. A pass
  starts on its first original word and pauses while the MD store refuses a
  later word, which removes the gap after a short pass. This change has not
  been through a separate design review.
- Node resolution to the next 16×16 sibling reaches 323 to 1,179 cycles
  (budget 16), and unsplit J arrives after the last child's commit (DR-11)
  for up to 2,392 of 9,686 nodes in `perf_4k_never` (10-bit). The
  children of a 16×16 node finish before its unsplit TU returns from the
  large lane, although the large lane now has its own request port.
- `chain_nxn` fails its reach rule at seed 78 (8-bit, 404 of 812 8×8 nodes go
  NxN) and seed 84 (10-bit, 495 of 992), just under the majority that the
  test asks for. Every beat matches the model. The six-entry candidate list
  moved these decisions.
- Synthesis is incomplete on this tree. The quadtree's timing changes
  (registered picture size, forced levels and candidate pick, RDO requests
  from registers) have no figure: `make synth-dy_quadtree` stopped at its
  2,400 s limit in ABC on a loaded machine, so the −600.1 ps in the table is
  that of the earlier tree, from the job descriptor to the scheduler's burst
  lock.
  The re-timed 4×4 fast path (`make synth-dy_rdo_fast`) stopped at its
  2,400 s limit in ABC on a loaded machine, so it has no figure. The RDO
  part runs and the lanes and `dy_rdo` whole were not run, so apart from the
  32-point forward transform (earlier tree) the RDO datapath has no
  synthesis figure. `make sta-top` ran only with `dy_neighbor`, `dy_rdo` and
  `dy_quadtree` left open, on netlists from the working trees of this
  release: worst slack +21.9 ps inside `dy_pred`, and the worst path that
  crosses a unit boundary +424.0 ps (`u_pred` to `u_regs`).
- Layout has completed for `dy_sched` only. The `dy_regs` layout was stopped
  by the kernel for lack of memory in detailed route, while other heavy runs
  shared the machine. `dy_packer` has not been laid out, and `dy_fetch`
  (64,889 cells) is above the flow's guide of 60,000 cells for this
  machine. The pruner, predictor, neighbor manager, quadtree and RDO
  datapath are too large to lay out on a 24 GB machine, and the whole
  design, about 3 million cells, would need several hundred GB.
- The flow's limit on flop memories is raised from 4,096 to 4,864 bits for
  the pruner, the predictor and the top, because the pruner's 8×8 histogram
  accumulators (2 × 2,432 bits) and the predictor's reference-set queue (3 ×
  1,440 bits) are flop arrays by design and are read and written in parallel.
- Area is above the plan. The 4×4 fast path takes 177,370 generic cells, the
  four small-lane transform instances 198,452 after the 4-point outputs and
  the DST were removed (DR-21), and the large lane's engines are busy only a
  fifth of the time.
- The summed RD cost meets the 8 % target per QP, but single pictures do
  not: smptehdbars is 17.0 % (8-bit) and 8.2 % (10-bit) above the exhaustive
  search at QP 22, and testsrc2 8.9 % (8-bit) at QP 22.
- The fetch's assertion that every RDO read hits a live region slot matches
  slots by z-order index, so it cannot tell region k from region k + 2 of a
  two-region CTU.
- Coverage is 99.67 % of lines and 99.22 % of branches of `rtl/` after 126
  excluded points (`make coverage`), and every covergroup bin is hit. Unhit
  are the retire of a larger shortlist in the cycle of a 4×4 shortlist, two
  `open_done` else arms and a commit branch of the quadtree, the PU engine's
  guard for an empty candidate list, which the six-entry list never gives,
  and four lines and six branches of constant functions of `dy_rdo_xform`
  that run at elaboration only. The coverage of a test that stops as a
  listed known issue is not counted.
- M19 survives and is waived: the mutated bound also gathers column 16 of a
  16×16 TU, which the 16-point transform does not read. The proofs of M30 and
  M19 are two-state with registers starting at zero. The mutant table has no
  rows yet in the RTL changed by this release (the candidate list, the RDO
  request ports, the fast path's registers).
- The commit proof covers the luma walk of one tile and one CTU. Chroma,
  tiles 1 to 3 (proved at slot level only), line-buffer neighbors from
  earlier CTUs and the sample values themselves are outside it.
- Per variant, a few mode bins stay empty (8-bit: 16×16 mode 23 and 32×32
  mode 6; 10-bit: 16×16 mode 26 and 32×32 mode 25). Every bin is hit with
  both variants merged.
- `chain_nxn` and `chain_reset` run at QP 16 and below in the 8-bit variant,
  because above that fewer than half of the 8×8 CUs of their content choose
  NxN.
- `.ci/run` on a clean clone with an empty HOME took 1,391 s and 7,488 CPU
  seconds on this 8-core machine, within both limits but with under 7 % to
  spare on CPU. Its closing line counts the two listed `chain_nxn` runs as
  failed, and the run passes. An equivalence proof whose inputs change
  reruns in CI (up to about 1,000 CPU seconds for M10, M27, M30 and M33)
  until `make mutants-equiv` records it again.
