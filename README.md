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
- Candidate list of planar, DC, the two pruner modes and the three MPMs,
  Hadamard SATD with mode bits, and RDO of one (8-bit) or two (10-bit)
  shortlisted candidates per PU.
- Two RDO lanes (4×4 and 8×8 TUs, 16×16 and 32×32 TUs), each with partial
  butterfly transforms and its own result port of 16 samples per cycle. Every
  4×4 TU takes a one-beat fast path of the small lane, which returns its
  result 12 cycles after the request and accepts one TU per cycle.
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
| `doc/test_plan.rst` | what is tested where, the DCT bound, what is not covered |
| `sw/dy_imd_regs.h` | C register header |

## Build and test

The test command is `make lint elab test coverage`. `.ci/run` installs
ffmpeg, ccache and time (Debian) and NumPy and SciPy (PyPI, in a private
environment under `build/`), runs it together with `make formal`, and then
runs `make mutants`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both variants |
| `make elab` | Yosys (`read_slang`) elaboration of both variants: no latch, combinational loop, undriven or multiply driven net |
| `make test` | register header check, model self-check, model streams decoded by ffmpeg, DCT bound, predictor, RDO and pruner unit tests, top-level tests and testbench self-tests, both variants, on testbenches built with line coverage |
| `make coverage` | line and branch coverage of `rtl/` over the default top-level list and the unit tests of both variants, per unit, with the exclusions of `dv/tb/coverage_exclusions.list`, and the covergroup bins |
| `make formal` | SymbiYosys proof that the scheduler never starts a pass before its reference set is captured, and a cover run |
| `make mutants` | the 30 deliberate one-line test bugs, each on a copy of the tree against its own short test list, or its equivalence proof where the row is proved |
| `make mutants-equiv` | the eqy proofs of the surviving rows |
| `make test-tb-long` | longer top-level tests, `chain_random` on eight seeds and the throughput runs (outside CI) |
| `make test-rdcost` | summed RD cost against the model's exhaustive search (outside CI) |
| `make size-<module>` | generic Yosys synthesis of one module, cells and flops (outside CI) |
| `make synth`, `make synth-<run>` | OpenROAD-flow synthesis to ASAP7 and OpenSTA at 575 MHz, one run per unit or part under a time and memory limit, with a summary (outside CI) |

## Measured results

The figures below were measured on this tree unless a row says otherwise.
Each names the make target that produced it. The throughput runs use
3840×256 with four tiles, 150-cycle AXI latency and 25 % random TREADY low on
both streams, and their steady-state window covers the CTU rows between the
first row leaving both streams and the last row starting.

| Result | Target | 8-bit | 10-bit | Measured by |
|---|---|---|---|---|
| Default top-level tests bit-exact against the model (both streams, every beat) | all | 41 of 41 | 41 of 41 | `make test` |
| Cycles per CTU, thresholds off, whole job / steady state | at most 4,600 | 2,929 / 2,914 | 2,975 / 2,930 | `make test-tb-long` (`perf_4k_off`) |
| Same, thresholds on that never fire | at most 4,600 | 3,079 / 3,063 | 3,240 / 3,251 | `make test-tb-long` (`perf_4k_never`) |
| Predictor busy in steady state, thresholds off / never firing | at least 85 % | 82.7 % / 79.8 % | 77.7 % / 70.9 % | `make test-tb-long` |
| 4×4 loop, minimum / median / maximum cycles, thresholds off | 40 | 29 / 50 / 82 | 30 / 52 / 95 | `make test-tb-long` (`PERF` lines) |
| Same, thresholds never firing | 40 | 29 / 43 / 82 | 30 / 45 / 94 | `make test-tb-long` |
| Node resolution to the next 8×8 sibling, median / maximum cycles, thresholds off | 16 | 6 / 84 | 6 / 97 | `make test-tb-long` |
| Node resolution to the next 16×16 sibling, median / maximum cycles, thresholds off | 16 | 9 / 362 | 10 / 1,323 | `make test-tb-long` |
| Unsplit J known after the last child's commit (DR-11), thresholds off / never firing | never | 156 of 12,755 / 1,710 of 8,561 nodes | 750 of 9,936 / 2,076 of 6,895 nodes | `make test-tb-long` |
| Longest predictor pass | 8 cycles | 8 | 8 | `make test-tb-long` |
| RDO lane load, small / large lane, thresholds off | | 15 % / 23 % | 24 % / 36 % | `make test-tb-long` |
| Lone 4×4 TU through the RDO datapath, request to data beat / response | 40 cycles for the whole 4×4 loop | 11 / 12 | 11 / 12 | RDO unit test `dr10` (`make test`) |
| RDO lanes at full rate together, beats on consecutive cycles | 16 samples per cycle per lane | 128 of 128 and 256 of 256 | same | RDO unit test `full_rate` (`make test`) |
| Summed RD cost above the model's exhaustive search, per QP 22, 27, 32, 37 (earlier tree, same decision rules) | within 8 % | 5.3, 4.2, 2.9, 3.4 % | 4.9, 3.4, 2.6, 2.6 % | `make test-rdcost` (`rdcost`) |
| Model streams decoded by ffmpeg's HEVC decoder equal to the model's reconstruction | all | 45 of 45 pictures, both variants | | `make model-hevc` |
| Scheduler proof | pass | unbounded proof (abc pdr) passes | same design | `make formal` |
| Mutants | all killed or proved, at most two waived | 25 killed, M10, M27, M30 and M33 proved equivalent with eqy, M19 waived | | `make mutants` in `.ci/run` |
| Whole `.ci/run`, 8 cores | under 30 minutes | 1,908 s: lint, elab, formal, test and coverage 1,042 s, mutants 865 s | | `.ci/run` |
| Line and branch coverage of `rtl/`, both variants merged | 90 % | 100 % of lines, 99.6 % of branches, 204 points excluded | | `make coverage` |

The RD-cost figures come from the tree before the latency work of this
release. The decisions do not depend on timing, and every default and
throughput test above matches the model bit for bit, so the figures carry
over, but `make test-rdcost` was not repeated.

The following table gives the synthesis of each unit alone, 10-bit variant,
slow corner, data pins only, before placement. The rows marked with an
asterisk were synthesized on the tree before the latency work, whose RTL of
that unit has changed since.

| Unit or part | Cells | Area (µm²) | Flops | Macros | Worst setup slack at 575 MHz | Measured by |
|---|---|---|---|---|---|---|
| `dy_regs` | 18,893 | 2,521 | 3,200 | 0 | +505.6 ps | `make synth-dy_regs` |
| `dy_fetch` | 64,420 | 45,878 | 9,422 | 76 | −270.6 ps, input to output | `make synth-dy_fetch` |
| `dy_pruner` | 116,662 | 19,284 | 14,570 | 9 | +525.8 ps | `make synth-dy_pruner` |
| `dy_neighbor` * | 374,804 | 53,361 | 52,850 | 16 | +91.4 ps | `make synth-dy_neighbor` |
| `dy_pred` * | 275,100 | 34,481 | 22,941 | 0 | +63.3 ps | `make synth-dy_pred` |
| `dy_rdo_xform`, 32-point forward | 223,203 | 36,817 | 43,474 | 0 | +142.9 ps | `make synth-dy_rdo_xform_fwd32` |
| `dy_rdo_fast` (4×4 fast path) | 181,023 | 22,721 | | | −534 ps | `make synth-dy_rdo_fast` |
| `dy_quadtree` | 676,355 | 127,779 | 92,230 | 168 | −600.1 ps | `make synth-dy_quadtree` |
| `dy_sched` | 2,199 | 258 | 125 | 0 | +184.2 ps | `make synth-dy_sched` |
| `dy_packer` | 24,007 | 3,793 | 3,956 | 7 | +402.1 ps | `make synth-dy_packer` |

## Known issues

Each line gives the issue and its reason. Failing tests that stay in the
suite are listed in `dv/tb/known_issues.list`, and the run counts them apart.

- Predictor busy is 70.9 to 82.7 % in steady state (target 85 %), so
  `perf_4k_off` and `perf_4k_never` fail in both variants. The CTU period is
  about 2,900 to 3,250 cycles, well inside 4,600, but it is still set by each
  tile's chain of 4×4 loops and node resolutions rather than by the predictor.
- The 4×4 loop has a median of 43 to 52 cycles (budget 40). In `cov_qp_sweep`,
  a picture eight rows high where few PUs compete, the 8-bit median is 31
  cycles and the minimum 29. The rest is queueing: the shortlist waits on the predictor pipeline (11 cycles from the
  last pass), and RDO requests wait behind other tiles' requests at the
  shared RDO request port.
- Unsplit J arrives after the last child's commit (DR-11) for up to 59 % of
  the 16×16 nodes in `perf_4k_never` (10-bit), and node resolution to the
  next 16×16 sibling reaches 1,950 cycles there (budget 16). The children now
  finish faster than a 16×16 unsplit TU, and the quadtree offers a large-lane
  request only while fewer than three large jobs are in flight, so that a
  large request never blocks 4×4 requests at the shared RDO request port
  (DR-20). One request port per lane would remove the limit and was not
  built.
- The 4×4 fast path misses 575 MHz when synthesized alone by 44 to 67 ps in
  its transform and dequantization stages and by up to 534 ps on its port
  paths (prediction and original inputs, weights to the rate sum, squared
  errors to the response), with 30 % of the cycle given to each port.
- Synthesis is incomplete. `make synth` has figures for every unit except the
  RDO datapath as a whole: `dy_rdo` was not run, and the small lane run was
  stopped after 25 minutes. The whole design (`dy_imd_10b`) was not run.
  The quadtree misses 575 MHz by 600 ps from the job descriptor input
  (static while a job runs) to the scheduler's burst lock, by 458 ps on a new
  input-to-output path from the shortlist to the RDO request, which leaves in
  the shortlist's cycle, and by 349 ps from a tile's walk state to the commit
  arbiter. The fetch misses by 271 ps on an input-to-output path that only a
  whole-design run can judge. There is no
  `make pnr` and no netlist reset check.
- The flow's limit on flop memories is raised from 4,096 to 4,864 bits for
  the pruner, the predictor and the top, because the pruner's 8×8 histogram
  accumulators (2 × 2,432 bits) and the predictor's reference-set queue (3 ×
  1,440 bits) are flop arrays by design and are read and written in parallel.
- Area is above the plan. The 4×4 fast path takes 210,426 generic cells, and
  the small lane's 4-point and DST transform blocks are still built although
  no job reaches them (DR-21). The eight RDO transform instances take 1.47
  million generic cells, and the large lane's engines are busy only a quarter
  of the time for 32-point transforms.
- Mode 34 is never chosen at the top level. The pruner maps the 45° edge to
  mode 2, and an MPM is 34 only when a neighbor chose 34, so mode 34 is
  covered by the predictor unit test only. `edge_modes` counts it but does
  not require it.
- The summed RD cost meets the 8 % target per QP, but single pictures do not:
  smptehdbars is 20.6 % (8-bit) and 15.9 % (10-bit) above the exhaustive
  search at QP 22, and testsrc2 10.6 % and 9.2 %.
- The fetch's assertion that every RDO read hits a live region slot matches
  slots by z-order index, so it cannot tell region k from region k + 2 of a
  two-region CTU.
- Coverage is 100 % of lines and 99.6 % of branches of `rtl/` after 204 excluded points (`make coverage`). Five branches stay unhit: the retire of a larger shortlist in the cycle of a 4×4 shortlist, two `open_done` else arms and a commit branch of the quadtree, and the bit saturation of the 4×4 fast path. Also, 32 covergroup bins stay empty, all of them
  angular modes of 16×16 and 32×32 PUs, which the fast search does not choose
  on the default pictures (listed in `dv/tb/coverage_issues.list`, printed as
  known). Verilator 5.052 never counts a branch that ends in `return`, so 79
  such points are excluded as unmeasured rather than covered.
- M19 survives and is waived: the mutated bound also gathers column 16 of a
  16×16 TU, which the 16-point transform does not read. The proofs of M30 and
  M19 are two-state with registers starting at zero.
- `chain_nxn` and `chain_reset` run at QP 16 and below in the 8-bit variant,
  because above that fewer than half of the 8×8 CUs of their content choose
  NxN.
- `.ci/run` takes 1,908 s (32 minutes) on this 8-core machine, over the
  30-minute limit: lint, elab, formal, test and coverage 1,042 s, the mutant
  table 865 s. It used 11,919 CPU seconds, so a 2-core machine needs about
  100 minutes. Line coverage makes the top-level testbench build and its runs
  30 to 60 % slower.
