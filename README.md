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
| `make mutants` | the 33 deliberate one-line test bugs, applied to copies of the tree and run against each row's short test list, or its equivalence proof where the row is proved |
| `make mutants-equiv` | the eqy proofs of the surviving rows |
| `make test-tb-long` | longer top-level tests, `chain_random` on eight seeds, the default list from two more initial states and the throughput runs (outside CI) |
| `make test-rdcost` | summed RD cost against the model's exhaustive search (outside CI) |
| `make size-<module>` | generic Yosys synthesis of one module, cells and flops (outside CI) |
| `make synth`, `make synth-<run>` | OpenROAD-flow synthesis to ASAP7 and OpenSTA at 575 MHz, one run per unit or part under a time and memory limit, with a summary (outside CI) |
| `make sta-top` | whole-design timing of `dy_imd_10b` in OpenSTA from the unit netlists of `make synth` (outside CI) |
| `make pnr`, `make pnr-<unit>` | stock-flow layout of a unit through detailed route, with slow- and fast-corner timing, DRC, area and power read from the flow's reports (outside CI) |
| `make reset-check-<unit>` | the synthesized netlist from X in Icarus, every listed control output known after reset (outside CI) |
| `make test-netlist` | top-level `smoke 1` (10-bit) with the units of `NETLIST_UNITS` as synthesized netlists with the ASAP7 cell and macro models (outside CI) |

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
| Cycles per CTU, 3840×128, whole job / steady state | at most 4,600 | 3,450 / 3,448 | 3,715 / 3,734 | `make test-tb-long` (`perf_4k_two_rows`) |
| Predictor busy in steady state, same run | at least 85 % | 92.3 % | 91.6 % | `make test-tb-long` (`perf_4k_two_rows`) |
| 4×4 loop in the same run, minimum / median / maximum cycles | 40 | 34 / 60 / 85 | 35 / 64 / 92 | `make test-tb-long` (`perf_4k_two_rows`) |
| Cycles per CTU, 3840×256, thresholds off, whole job / steady state † | at most 4,600 | 3,411 / 3,401 | 3,705 / 3,706 | `make test-tb-long` (`perf_4k_off`) |
| Same, thresholds on that never fire † | at most 4,600 | 3,478 / 3,499 | 3,845 / 3,831 | `make test-tb-long` (`perf_4k_never`) |
| Predictor busy in steady state, thresholds off / never firing † | at least 85 % | 92.6 % / 92.3 % | 91.9 % / 89.8 % | `make test-tb-long` |
| 4×4 loop, minimum / median / maximum cycles, thresholds off † | 40 | 33 / 60 / 84 | 34 / 63 / 146 | `make test-tb-long` (`PERF` lines) |
| Same, thresholds never firing † | 40 | 33 / 47 / 85 | 34 / 51 / 253 | `make test-tb-long` |
| Node resolution to the next 8×8 sibling, median / maximum cycles, thresholds off † | 16 | 6 / 88 | 6 / 96 | `make test-tb-long` |
| Node resolution to the next 16×16 sibling, median / maximum cycles, thresholds off † | 16 | 9 / 323 | 9 / 534 | `make test-tb-long` |
| Unsplit J known after the last child's commit (DR-11), thresholds off / never firing † | never | 216 of 13,112 / 2,094 of 9,264 nodes | 436 of 12,935 / 2,392 of 9,686 nodes | `make test-tb-long` |
| Longest predictor pass † | 8 cycles | 10 | 10 | `make test-tb-long` |
| Shortlist to first RDO request, 4×4, median / maximum cycles, thresholds off † | | 1 / 7 | 1 / 113 | `make test-tb-long` |
| RDO lane load, small / large lane, thresholds off † | | 13 % / 20 % | 23 % / 32 % | `make test-tb-long` |
| Lone 4×4 TU through the RDO datapath, request to data beat / response | 40 cycles for the whole 4×4 loop | 12 / 14 | 12 / 14 | RDO unit test `dr10` (`make test`) |
| 4×4 request taken while the large lane's port is held | in its cycle | 0 cycles of wait | same | RDO unit test `dr20` (`make test`) |
| RDO lanes at full rate together, beats on consecutive cycles | 16 samples per cycle per lane | 128 of 128 and 256 of 256 | same | RDO unit test `full_rate` (`make test`) |
| Summed RD cost above the model's exhaustive search, per QP 22, 27, 32, 37 | within 8 % | 4.78, 3.54, 2.48, 3.40 % | 3.86, 2.64, 2.57, 2.78 % | `make test-rdcost` (`rdcost`, through the design) |
| Model streams decoded by ffmpeg's HEVC decoder equal to the model's reconstruction | all | 45 of 45 pictures, both variants | | `make model-hevc` |
| Covergroup bins of the luma mode at each PU size, both variants merged | every bin | 140 of 140 over the default list (261 of 261 bins in all) | | `make coverage` |
| Scheduler and commit proofs | pass | unbounded: abc pdr for the scheduler, k-induction for the commit proof | same design | `make formal` |
| Mutants | all killed or proved, at most two waived | 27 killed, M10, M27, M30 and M33 proved equivalent with eqy, M19 and M37 waived | | `make mutants` in `.ci/run` |
| Whole `.ci/run`, wall time and CPU seconds, 8 cores | under 30 minutes and 8,000 CPU seconds | 2,001 s and 10,278 CPU seconds on a loaded machine: setup 27 s, lint, elab and formal 833 s (755 CPU seconds) beside test and coverage 1,432 s (6,314), mutants 542 s (3,183) | | `.ci/run` |
| Line and branch coverage of `rtl/`, both variants merged | 90 % | 99.68 % of lines, 99.29 % of branches, 127 points excluded | | `make coverage` |

The RD-cost row comes from the `rdcost` test, which runs 16 pictures
through the design at the four QPs and compares the summed cost with the
model's exhaustive search. Its streams matched the model on every beat.
It ran on the tree before this release's re-timing of the quadtree,
predictor and RDO stages, whose changes keep every top-level test bit-exact,
so the costs are unchanged. The rows marked † come from `make test-tb-long`
on the previous release and were not re-run on this tree.

The following table gives the synthesis of each unit, or of its parts where
the whole run does not finish here, 10-bit variant, slow corner, data pins
only, before placement. A part run times its ports against the port delays
of the constraint file (30 % of the period on each side), and the last
column names the port where that sets the worst path. The implementation
document (section 6.1) gives what drives each such port.

| Unit or part | Cells | Area (µm²) | Flops | Macros | Worst setup slack at 575 MHz | Measured by |
|---|---|---|---|---|---|---|
| `dy_regs` | 18,893 | 2,521 | 3,200 | 0 | +505.6 ps | `make synth-dy_regs` |
| `dy_fetch` | 64,889 | 45,933 | 9,441 | 76 | +171.5 ps | `make synth-dy_fetch` |
| `dy_pruner` | 119,754 | 19,561 | 14,570 | 9 | +532.7 ps | `make synth-dy_pruner` |
| `dy_neighbor` (RTL unchanged since this run) | 395,126 | 55,684 | 54,238 | 16 | +15.0 ps | `make synth-dy_neighbor` |
| `dy_nbr_refs` | 216,210 | 28,823 | 31,614 | 0 | +160.6 ps at `ref_req_i`, +563.6 ps register to register | `make synth-dy_nbr_refs` |
| `dy_neighbor` own logic, slots as black boxes | 273,453 | 36,069 | 27,070 | 0 | −36.2 ps `open_i` to `prune_valid_o`, port to port, +483.3 ps register to register | `make synth-dy_neighbor_own` |
| `dy_pred_array` | 127,151 | 14,922 | 5,720 | 0 | +12.6 ps at the beat ports, +433.6 ps register to register | `make synth-dy_pred_array` |
| `dy_pred` own logic, array as a black box | 141,362 | 19,602 | 21,431 | 0 | +4.2 ps at `ref_rsp_i`, +378.2 ps register to register | `make synth-dy_pred_own` |
| `dy_qt_tile`, one of four | 168,143 | 32,466 | 25,111 | 42 | −44.5 ps at `thresh_i`, +54.8 ps register to register | `make synth-dy_qt_tile` |
| `dy_quadtree` own logic, tiles as black boxes | 22,197 | 2,455 | 1,746 | 0 | +263.0 ps | `make synth-dy_quadtree_own` |
| `dy_sched` | 2,199 | 258 | 125 | 0 | +134.1 ps | `make synth-dy_sched` |
| `dy_packer` | 23,689 | 3,779 | 3,956 | 7 | +507.9 ps | `make synth-dy_packer` |
| `dy_rdo_fast`, the 4×4 fast path | 180,260 | 22,605 | 9,021 | 0 | +3.3 ps, stage register to dequantization register | `make synth-dy_rdo_fast` |
| `dy_rdo` own logic, lanes as black boxes | 1,158 | 413 | 1,127 | 0 | +1,065.5 ps | `make synth-dy_rdo_own` |
| `dy_rdo_lane` own logic, small lane | 21,567 | 7,977 | 3,746 | 24 | +531.8 ps | `make synth-dy_rdo_lane_small_own` |
| `dy_rdo_lane` own logic, large lane | 10,423 | 17,413 | 1,019 | 59 | +551.2 ps | `make synth-dy_rdo_lane_large_own` |
| `dy_rdo_load`, small lane | 44,369 | 6,895 | 8,347 | 0 | −15.3 ps `job_i` to `ready_o`, port to port | `make synth-dy_rdo_load_small` |
| `dy_rdo_col`, small lane (rate units before their re-timing) | 148,519 | 21,588 | 21,916 | 0 | −132.4 ps, quantizer control register to product register | `make synth-dy_rdo_col_small` |
| `dy_rdo_rate`, 16 slots | 12,758 | 1,528 | 603 | 0 | −98.5 ps at `weights_i`, −89.7 ps at `mode_bits_i` | `make synth-dy_rdo_rate_small` |
| `dy_rdo_rate`, 3 slots (before its re-timing) | 11,631 | 1,443 | 561 | 0 | −83.1 ps at `lambda_i` | `make synth-dy_rdo_rate_large` |

The following table gives the layouts that have run, from `make pnr-<unit>`,
at the slow (WC) and fast (BC) corners after detailed route.

| Unit | Core area (µm²) | Utilization | Setup WNS, WC / BC | Hold WNS, WC / BC | Router violations | Power, WC | Measured by |
|---|---|---|---|---|---|---|---|
| `dy_sched` | 635.9 | 51 % | +65.4 / +687.5 ps | +19.1 / +44.7 ps | 0 | 0.60 mW | `make pnr-dy_sched` |

The `dy_regs` layout (`make pnr-dy_regs`, four threads) finished
placement, clock tree and global route, then ran detailed route for 122
minutes at up to 9.0 GB and was stopped for lack of time at 80 % of
its second iteration, with 553 violations left of 3,902 after the first.

The netlist reset check passes on the synthesized netlists of `dy_sched`
(21 control bits known on the 32 cycles after reset), `dy_regs` (3,100),
`dy_packer` (34), `dy_fetch` (20) and `dy_pruner` (5), each with
`make reset-check-<unit> PNR_DIR=build/synth`. `make test-netlist` runs
`smoke 1` on the 10-bit top with `dy_sched`, `dy_regs` and `dy_packer` as
synthesized netlists with the ASAP7 cell models, bit-exact against the
model (5,499 beats, none differing). Every other unit stayed RTL in that
run: the fetch's netlist fails (known issues), the pruner's was not tried,
and the four largest units have no whole netlist.

The whole design's size, summed from the runs above, and the flop arrays of
more than 1,024 bits are given in section 7 of the implementation document.

## Known issues

Each line gives the issue and its reason. Failing tests that stay in the
suite are listed in `dv/tb/known_issues.list`, and the run counts them apart.

- Timing at 575 MHz is not closed with the 174 ps of margin (10 % of the
  period) that units too large to lay out here must have before placement.
  Below it, in `make synth-<run>`: the quadtree's candidate pick from one PU
  engine to another (+54.8 ps, `dy_qt_tile`); the neighbor manager's open
  handshake, `open_i` to `prune_valid_o` (−36.2 ps port to port in
  `dy_neighbor_own`) and to `open_ready_o` (+108.2 ps); the whole neighbor
  manager at +15.0 ps; the 4×4 fast path (+3.3 ps); the column stage of the
  small lane (−132.4 ps, quantizer control to product); the RDO rate unit's
  weight and mode-bit ports (−98.5 ps, 16 slots, after its λ select moved a
  stage ahead of the multiply, where it was −666.7 ps); and the scheduler at
  +134.1 ps (laid out, +65.4 ps after route).
  Paths that start at a part's input port are judged from the register that
  drives that port in the parent and are not measured in one run.
- The RDO datapath has no whole figure. Its 4×4 fast path is at +3.3 ps
  register to register, the small lane's column stage at −132.4 ps in the
  quantizer, and the small lane's load stage at −15.3 ps from `job_i` to
  `ready_o`, port to port. The runs of the small lane's output stage, the
  large lane's load, column and output stages, the quantizer and the
  transforms alone, and the lanes and the datapath whole, did not finish on
  this tree: they were stopped for lack of time, except the flat fast
  path, which stopped at its 5,400 s limit in ABC and was then run
  hierarchically.
- `make sta-top` was not run on this tree. The quadtree, predictor, neighbor
  manager and RDO datapath have part netlists only, and joining parts into
  a unit netlist is defined for the RDO datapath alone. No path across a
  unit boundary is timed on this tree.
- Layout: `dy_sched` is the only unit laid out to the end. The `dy_regs`
  layout was stopped in its second detailed-route iteration with 553
  violations, for lack of time.
  `dy_packer` and `dy_fetch` were not laid out, because one layout runs at a
  time. The pruner, predictor, neighbor manager, quadtree and RDO datapath
  are too large to lay out on a 24 GB machine.
- `make test-netlist NETLIST_UNITS=dy_fetch` fails `smoke 1` on the
  predictor's assertion `a_md_answer`. Beside the fetch's RTL the netlist's
  `prune_wr_addr_o` leads by one word within each group of four while every
  other output matches. The cause is not known. Verilator's evaluation of
  the ASAP7 cells' table primitives is suspected but not shown, and the same
  netlist passes the Icarus reset check.
- The flop-array list of the implementation document (section 7.3) was made
  with a Yosys elaboration whose script is not in the repository, so no make
  target reproduces it. The quadtree's 16 held reconstruction banks of
  64 × 40 bits are built from flops by the RAM wrapper, because each is
  below its 4,096-bit limit, at about 1,890 µm² each against 229 µm² for one
  `fakeregfile_64x64`.
- The 4×4 loop has a median of 60 (8-bit) and 64 (10-bit) cycles in
  `perf_4k_two_rows` on this tree (budget 40), and the previous release's
  runs reached a maximum of 253 cycles (10-bit, thresholds never firing).
  The loop's steps add up to 34 cycles in the 8-bit variant and 35 in the
  10-bit variant (design review DR-28), the minimums of that run; the rest
  is waiting. A pass that pauses can add up to two cycles (DR-23),
  passes of other tiles queued in the predictor ahead of a 4×4 pass can add
  20 to 40 (DR-24), and the 10-bit wait from shortlist to RDO request
  reaches 113 cycles without a shown cause (DR-25). This release's quadtree
  re-timing adds one cycle per commit, which is counted in those sums.
- The longest predictor pass is 10 cycles, against 8 in the plan. A pass
  starts on its first original word and pauses while the MD store refuses a
  later word (design review DR-23).
- Node resolution to the next 16×16 sibling reaches 323 to 1,179 cycles
  (budget 16), and unsplit J arrives after the last child's commit (DR-11)
  for up to 2,392 of 9,686 nodes in `perf_4k_never` (10-bit). The
  children of a 16×16 node finish before its unsplit TU returns from the
  large lane.
- `chain_nxn` fails its reach rule at seed 78 (8-bit, 404 of 812 8×8 nodes go
  NxN) and seed 84 (10-bit, 495 of 992), just under the majority that the
  test asks for. Every beat matches the model.
- The flow's limit on flop memories is raised from 4,096 to 4,864 bits for
  the pruner, the predictor and the top, because the pruner's 8×8 histogram
  accumulators (2 × 2,432 bits) and the predictor's reference-set queue (3 ×
  1,440 bits) are flop arrays by design and are read and written in parallel.
- Area is above the plan. The RDO datapath holds 273,488 flop bits at
  elaboration, the 4×4 fast path takes 177,370 generic cells, and the large
  lane's engines are busy only a fifth of the time.
- The summed RD cost meets the 8 % target per QP, but single pictures do
  not: smptehdbars is 17.0 % (8-bit) and 8.2 % (10-bit) above the
  exhaustive search at QP 22 and 8.6 % (10-bit) at QP 37, and testsrc2 8.9 %
  (8-bit) at QP 22.
- The fetch's assertion that every RDO read hits a live region slot matches
  slots by z-order index, so it cannot tell region k from region k + 2 of a
  two-region CTU.
- The top-level testbench counted only the last job's scoreboard errors
  toward a test's verdict until this release. Every finished job's errors
  now count. A job cut by a reset still loses its scoreboard's errors.
- Coverage is 99.68 % of lines and 99.29 % of branches of `rtl/` after 127
  excluded points (`make coverage`), and every covergroup bin is hit. Unhit
  are the retire of an RMD shortlist in the cycle in which a 4×4 shortlist
  is done, the `else` arms of two `open_done_i` tests and a commit branch of
  the quadtree, and four lines and six branches of constant functions of
  `dy_rdo_xform` that run at elaboration only. The coverage of a test that
  stops as a listed known issue is not counted.
- M19 and M37 survive and are waived, the table's two waivers. M19's
  mutated bound also gathers column 16 of a 16×16 TU, which the 16-point
  transform does not read. M37 adds a register with no reader. Neither is
  proved. The proofs of M30 and M19 are two-state with registers starting at
  zero.
- The commit proof covers the luma walk of one tile and one CTU. Chroma,
  tiles 1 to 3 (proved at slot level only), line-buffer neighbors from
  earlier CTUs, the tile link's commit register and the sample values
  themselves are outside it.
- Per variant, a few mode bins stay empty (8-bit: 16×16 mode 23 and 32×32
  mode 6; 10-bit: 16×16 mode 26 and 32×32 mode 25). Every bin is hit with
  both variants merged.
- `chain_nxn` and `chain_reset` run at QP 16 and below in the 8-bit variant,
  because above that fewer than half of the 8×8 CUs of their content choose
  NxN.
- `.ci/run` on a clean clone with an empty HOME passed but took 2,001 s and
  10,278 CPU seconds on this 8-core machine, over both limits. It shared the
  machine with a layout run and a second `.ci/run` for its first 16 and 31
  minutes and with two throughput runs later, so these figures are
  inflated by the load, and the run was not repeated alone. The changes of
  this release to the mutant builds (no line coverage and grouped C++ for
  copies that miss the compiler cache, the runtime objects compiled once)
  were estimated to save about 1,000 CPU seconds, and the three new rows to
  add about 330 (M36 on a copy of its own). Its closing line counts the two
  listed `chain_nxn` runs as failed, and the run passes. Since then a
  top-level bench joins its C++ into 16 compiler inputs, which cut a cold
  8-bit build from 995 to 672 CPU seconds (`make tb-build-8b`, measured alone
  on the loaded machine), and a proof whose compared netlists are unchanged
  is not run again (the proofs of M30 and M33 took 1,045 CPU seconds). The whole
  run was not repeated, so it is not known to meet either limit. The test
  lists and the proofs of changed netlists remain the largest pieces
  (test plan section 10.5).
- Release 1.0 is not made, because timing and layout are not closed.
