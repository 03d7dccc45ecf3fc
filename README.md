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
  butterfly transforms and its own result port of 16 samples per cycle.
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

The test command is `make lint elab test`. `.ci/run` installs ffmpeg and
ccache (Debian) and NumPy and SciPy (PyPI, in a private environment under
`build/`), runs it together with `make formal`, and then runs `make mutants`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both variants |
| `make elab` | Yosys (`read_slang`) elaboration of both variants: no latch, combinational loop, undriven or multiply driven net |
| `make test` | register header check, model self-check, model streams decoded by ffmpeg, DCT bound, predictor, RDO and pruner unit tests, top-level tests and testbench self-tests, both variants |
| `make formal` | SymbiYosys proof that the scheduler never starts a pass before its reference set is captured, and a cover run |
| `make mutants` | the 30 deliberate one-line test bugs, each on a copy of the tree against its own short test list |
| `make test-tb-long` | longer top-level tests and the throughput runs (outside CI) |
| `make test-rdcost` | summed RD cost against the model's exhaustive search (outside CI) |
| `make test-tb-cov` | covergroups over the default list, with the empty bins (outside CI) |
| `make size-<module>` | generic Yosys synthesis of one module, cells and flops (outside CI) |
| `make synth` | OpenROAD-flow synthesis to ASAP7 and OpenSTA at 575 MHz, unit by unit (outside CI) |

## Measured results

The figures below were measured on this tree, except that the throughput,
latency and RD-cost rows were measured just before the last merges, which
added the error registers and changed how a 4×4 pass writes its two
predictions (one beat instead of two). Each figure names the make target that produced it. The throughput runs
use 3840×256 with four tiles, 150-cycle AXI latency and 25 % random TREADY
low on both streams, and their steady-state window covers the CTU rows
between the first row leaving both streams and the last row starting.

| Result | Target | 8-bit | 10-bit | Measured by |
|---|---|---|---|---|
| Default top-level tests bit-exact against the model (both streams, every beat) | all | 33 of 33 | 33 of 33 | `make test` |
| Cycles per CTU, thresholds off, whole job / steady state | at most 4,600 | 4,532 / 4,491 | 3,845 / 3,739 | `make test-tb-long` (`perf_4k_off`) |
| Same, thresholds on that never fire | at most 4,600 | 4,090 / 4,085 | 3,627 / 3,629 | `make test-tb-long` (`perf_4k_never`) |
| Predictor busy in steady state, thresholds off / never firing | at least 85 % | 53 % / 57 % | 58 % / 59 % | `make test-tb-long` |
| 4×4 loop, minimum / median / maximum cycles, thresholds off | 40 | 79 / 82 / 310 | 80 / 89 / 325 | `make test-tb-long` (`PERF` lines) |
| Node resolution to the next 8×8 sibling, median / maximum cycles | 16 | 9 / 211 | 9 / 204 | `make test-tb-long` |
| Unsplit J known after the last child's commit (DR-11) | never | 0 of 9,264 nodes | 0 of 7,243 nodes | `make test-tb-long` |
| RDO lane load, small / large lane, thresholds off | | 9 % / 15 % | 17 % / 27 % | `make test-tb-long` |
| Summed RD cost above the model's exhaustive search, per QP 22, 27, 32, 37 | within 8 % | 5.3, 4.2, 2.9, 3.4 % | 4.9, 3.4, 2.6, 2.6 % | `make test-rdcost` (`rdcost`) |
| Model streams decoded by ffmpeg's HEVC decoder equal to the model's reconstruction | all | 45 of 45 pictures, both variants | | `make model-hevc` |
| Lone 4×4 TU through the RDO datapath, request to response | 40 cycles for the whole 4×4 loop | 56 | 56 | RDO unit test `dr10` (`make test`) |
| RDO lanes at full rate together, beats on consecutive cycles | 16 samples per cycle per lane | 128 of 128 and 256 of 256 | same | RDO unit test `full_rate` (`make test`) |
| Scheduler proof | pass | unbounded proof (abc pdr) passes | same design | `make formal` |
| Mutants killed | all but two waived | 25 killed, M10, M19, M27, M30 and M33 survive | | `make mutants` in `.ci/run` |
| Whole `.ci/run`, 8 cores | under 30 minutes | 2,828 s (47 minutes): lint, elab, formal and test 762 s, mutants 2,039 s | | `.ci/run` |

The following sizes were measured in the 10-bit variant on earlier states of
these units during this work, and were not repeated on the final tree.

| Unit | Cells | Flops | Macros | Worst setup slack at 575 MHz, slow corner | Measured by |
|---|---|---|---|---|---|
| `dy_fetch` | 64,614 (45,914 µm²) | 9,490 | 76 | +196 ps | `make synth-dy_fetch` |
| `dy_packer` | 24,007 (3,793 µm²) | 3,963 | 7 | +402 ps | `make synth-dy_packer` |
| `dy_regs` | 17,822 (2,406 µm²) | 3,092 | 0 | +624 ps | `make synth-dy_regs` |
| `dy_sched` | 2,394 (252 µm²) | 89 | 0 | −350 ps (input to output, unit alone) | `make synth-dy_sched` |
| `dy_quadtree` | 198,829 generic | 36,224 | 160 | not finished | `make size-dy_quadtree` |
| `dy_pruner` | 73,674 generic | 14,570 | 9 | not run | `make size-dy_pruner` |

## Known issues

Each line gives the issue and its reason. Failing tests that stay in the
suite are listed in `dv/tb/known_issues.list`, and the run counts them apart.

- Predictor busy is 53 to 59 % in steady state (target 85 %), so
  `perf_4k_off` and `perf_4k_never` fail in both variants. The CTU period is
  set by each tile's chain of 4×4 loops, not by the predictor.
- The 4×4 loop takes a median of 82 to 96 cycles (budget 40). The RDO
  datapath alone takes 56 cycles for a lone 4×4 TU, because it runs four
  transform passes of 8 cycles and the quantizer at the pace of the 8×8 path.
- The longest predictor pass measures 10 cycles (limit 8), because the
  monitor counts stall cycles inside a pass. No pass has more than 8 beats.
- Node resolution to the next sibling has a median of 9 cycles but a
  maximum of about 300 (budget 16), when the next sibling waits behind other
  tiles' passes.
- Mode 34 is never chosen at the top level. The pruner maps the 45° edge to
  mode 2, and an MPM is 34 only when a neighbor chose 34, so mode 34 is
  covered by the predictor unit test only. `edge_modes` counts it but does
  not require it.
- The summed RD cost meets the 8 % target per QP, but single pictures do not:
  smptehdbars is 20.6 % (8-bit) and 15.9 % (10-bit) above the exhaustive
  search at QP 22, and testsrc2 10.6 % and 9.2 %.
- Synthesis is incomplete. `make synth` has figures for the fetch, packer,
  register and scheduler units only. The quadtree run was stopped after 37
  minutes, the generic synthesis of the RDO datapath ran out of 10 GB even
  with the butterfly transforms, the neighbor manager's size check ran past
  ten minutes, and the predictor and the whole design were not run. There is
  no whole-design area or timing figure, no `make pnr` and no netlist reset
  check.
- The scheduler misses timing by 350 ps when synthesized alone, on its input
  to output grant path, which the unit-alone constraints give 40 % of the
  cycle.
- Area is above the plan. The eight RDO transform instances take 1.47 million
  generic cells after the partial butterflies (2.71 million before), and the
  large lane's engines are busy only a quarter of the time for 32-point
  transforms. The RDO lane buffers grew by about 112,000 bits for the full-rate
  result ports. The pruner takes 73,674 generic cells, mostly multiplexers of
  its band and histogram buffers.
- A request waiting for a full RDO lane queue holds back requests for the
  other lane, because both lanes share one request port.
- The fetch's assertion that every RDO read hits a live region slot matches
  slots by z-order index, so it cannot tell region k from region k + 2 of a
  two-region CTU.
- No line or branch coverage is collected. The covergroups run outside CI
  (`make test-tb-cov`), and bins of modes that the fast search never chooses
  stay empty.
- Of the 30 mutants in `dv/mutants/mutants.tsv`, M21, M23 and M26 left the
  table because their lines are gone, and M31 to M33 were drawn in their
  place. M10 and M27 survive and are waived as equivalent by reasoning (a
  loop iteration beyond the arrays). M19, M30 and M33 survive and are argued
  equivalent the same way, which exceeds the limit of two waivers. An eqy
  run on M30 did not finish in 40 minutes, and none is proved. All five are
  named in `dv/mutants/survivors.list`.
- `.ci/run` takes longer than 30 minutes on this 8-core machine. Lint, elab,
  formal and test took 762 s, and the mutant table 2,039 s more (2,828 s in all), because most
  rows rebuild the top-level testbench and the five survivors run their whole
  test lists.
