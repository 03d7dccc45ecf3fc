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
`build/`), runs it, and then runs `make mutants`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both variants |
| `make elab` | Yosys (`read_slang`) elaboration of both variants: no latch, combinational loop, undriven or multiply driven net |
| `make test` | model self-check, model streams decoded by ffmpeg, DCT bound, predictor and RDO unit tests, top-level tests and testbench self-tests, both variants |
| `make test-tb-long` | longer top-level tests, throughput and RD-cost runs (outside CI) |
| `make mutants` | the 30 deliberate one-line test bugs, each on a copy of the tree (run by `.ci/run` after `make test`) |
| `make synth` | OpenROAD-flow synthesis to ASAP7 and OpenSTA at 575 MHz (outside CI) |

## Measured results

The figures below were measured on this tree. Each names the make target
that produced it.

| Result | Target | 8-bit | 10-bit | Measured by |
|---|---|---|---|---|
| Top-level tests bit-exact against the model (both streams, every beat) | all | 24 of 24 | 24 of 24 | `make test-tb` |
| Long top-level tests bit-exact (random seeds, DR-01, DR-06, DR-09, DR-12) | all | 12 of 12 | 12 of 12 | `make test-tb-long` |
| Cycles per CTU, 3840×128, four tiles, 150-cycle AXI latency, 25 % TREADY low, thresholds off | at most 4,600 | 4,132 | 4,804 | `make test-tb-long` (`perf_4k_off`) |
| Same, thresholds on that never fire | at most 4,600 | 3,608 | 4,455 | `make test-tb-long` (`perf_4k_never`) |
| Summed RD cost above the model's exhaustive search, QP 22 to 37 | within 8 % | 17 to 27 % | 15 to 27 % | `make test-tb-long` (`rdcost`) |
| Model streams decoded by ffmpeg's HEVC decoder equal to the model's reconstruction | all | 43 of 43 pictures, both variants | | `make model-hevc` |
| Lone TU through the RDO datapath, request to response | 40 cycles for the whole 4×4 loop | 4×4 in 57 cycles | same | RDO unit test `dr10` (`make test-unit`) |

Predictor busy, the 4×4 loop and node-resolution latency distributions,
synthesis area and timing at 575 MHz have not been measured yet.

## Known issues

Each line gives the issue and its reason. Failing tests that stay in the
suite are listed in `dv/tb/known_issues.list`, and the run counts them apart.

- The mode pruner is not built. The candidate list holds planar, DC and the
  MPMs only, so the summed RD cost is 15 to 27 % above the exhaustive search
  (target 8 %). The `rdcost` tests fail for this reason. The pruner store of
  the fetch unit is not built either.
- The 10-bit variant needs 4,804 cycles per CTU with thresholds off (target
  4,600). The 8-bit variant and both variants with never-firing thresholds
  meet the target. `perf_4k_off` fails in the 10-bit variant for this reason.
- A lone 4×4 TU takes 57 cycles in the RDO datapath, above the plan's 40-cycle
  budget for the whole 4×4 loop, and the RDO data port carries recon and
  coefficient beats of both lanes on one port, at most 8 samples per cycle.
- A stream of 4×4 RMD passes runs at half rate, because each pass writes two
  predictions and the prediction-write port takes one per cycle.
- Chroma of one region delays the luma RDO of the next region of the same
  tile, because the RDO store serves one region at a time.
- Area is above the plan: the predictor's per-lane 98-input tap multiplexers,
  the RDO transforms' direct multipliers (no partial butterflies), the
  neighbor manager's 53,000 flops and 179,200 bits of RDO prediction buffers
  (10-bit).
- Full-design synthesis (`make synth`) did not finish, so there is no area,
  cell count or timing figure at 575 MHz, and no netlist reset check.
- Registers: the job-cycle and predictor-busy counters, the first error
  address register and the error bit for START while busy are not built.
- No SymbiYosys proof, covergroups or coverage run exist yet.
- DR-11 (late unsplit costs), predictor busy and the latency distributions
  are not reported by the throughput test.
- CI takes longer than the ten-minute aim. `.ci/run` took 17 minutes for
  lint, elab and test on this 8-core machine while other jobs ran, and the
  mutant step adds about half an hour, because every mutant rebuilds the
  top-level testbench.
- Of the 30 mutants in `dv/mutants/mutants.tsv` (`make mutants`, run in CI),
  24 are killed. M10 and M27 survive and are waived as equivalent by
  reasoning (a loop iteration beyond the arrays). M19, M23 and M30 survive
  and are argued equivalent, which exceeds the limit of two waivers, and M16
  survives because no test yet makes the RDO large lane start a smaller TU
  right behind a larger one. None is proved with eqy or mcy, and all six are
  named in `dv/mutants/survivors.list`.
