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
| `doc/implementation.rst` | constraints, synthesis runs, whole-design timing, layout and the netlist checks |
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
| `make lint` | Verilator `-Wall` and slang `-Wextra -Werror` on both variants, and every RTL file unchanged by Verible's formatter |
| `make elab` | Yosys (`read_slang`) elaboration of both variants: no latch, combinational loop, undriven or multiply driven net |
| `make test` | register header check, model self-check, model streams decoded by ffmpeg, DCT bound, predictor, RDO and pruner unit tests, top-level tests and testbench self-tests, both variants, on testbenches built once with line coverage and random initial state (`--x-assign unique --x-initial unique`), the reset tests from three initial states |
| `make coverage` | line and branch coverage of `rtl/` over the default top-level list and the unit tests of both variants, per unit, with the exclusions of `dv/tb/coverage_exclusions.list`, and the covergroup bins |
| `make formal` | SymbiYosys proofs that the scheduler starts a pass only from a captured reference slot, and that no luma pass starts before every neighbor block its reference set reads is committed, each with a cover run |
| `make mutants` | the 39 deliberate one-line test bugs, applied to copies of the tree and run against each row's short test list, or its equivalence proof where the row is proved |
| `make mutants-equiv` | the eqy proofs of the surviving rows |
| `make test-tb-long` | longer top-level tests, `chain_random` on eight seeds, the default list from two more initial states and the throughput runs (outside CI) |
| `make test-rdcost` | summed RD cost against the model's exhaustive search (outside CI) |
| `make size-<module>` | generic Yosys synthesis of one module, cells and flops (outside CI) |
| `make synth`, `make synth-<run>` | OpenROAD-flow synthesis to ASAP7 and OpenSTA at 575 MHz of every unit, or of its parts where the unit is too large for one run, each under a time and memory limit, two runs at a time (`SYNTH_JOBS`), then the whole design timed by the link of those netlists (`make sta-top`), with a summary; 10-bit configuration, or the 8-bit one with `SYNTH_VARIANT=8b` (outside CI) |
| `make sta-top` | whole-design timing of `dy_imd_10b` in OpenSTA from the unit netlists of `make synth`, the quadtree, predictor, neighbor manager and RDO datapath joined from their part runs, with the paths between units below the margin listed (outside CI) |
| `make synth-check` | every synthesis run's module, top parameters and black boxes declared in the RTL |
| `make pnr`, `make pnr-<run>` | stock-flow layout of every unit, whole or in the parts of its synthesis runs, through detailed route, with slow- and fast-corner timing, routing, area and power read from the flow's reports and a summary; fails on any miss (outside CI) |
| `make reset-check-<unit>` | the synthesized netlist from X in Icarus, every listed control output known after reset, either configuration (outside CI) |
| `make irq-check` | each interrupt pin of the `dy_regs` netlist (synthesis or layout, as for the reset check) driven by one flop through buffers and inverters only (outside CI) |
| `make test-netlist` | top-level `smoke 1` (10-bit) with the units of `NETLIST_UNITS` as synthesized netlists with the ASAP7 cell and macro models, or beside their RTL with `NETLIST_BESIDE` (outside CI) |
| `make test-cell-models` | the Verilator models of the ASAP7 sequential cells against the platform's models in Icarus (outside CI) |

## Measured results

Each figure below names the make target that produced it. The rows of
`make test`, `make coverage`, `make formal`, `make mutants` and `.ci/run`
were measured on this tree. The rows of `make test-tb-long`,
`make test-rdcost` and `make model-hevc` were measured on the previous
release's RTL and not repeated after this release's changes to the
neighbor manager and the RDO datapath. With the neighbor manager's change
alone, `perf_4k_two_rows` seed 53 gave 3,466 / 3,472 (8-bit) and 3,719 /
3,744 (10-bit) cycles per CTU, whole job / steady state, and a 4×4 loop of
36 / 64 / 132 and 37 / 66 / 96 cycles. The throughput runs use four tiles, 150-cycle AXI latency
and 25 % random TREADY low on both streams. `perf_4k_two_rows` is the
requirements' own measurement, two CTU rows of a 3840-wide picture averaged
over the whole job. `perf_4k_off` and `perf_4k_never` use 3840×256, and
their steady-state window covers the CTU rows between the first row leaving
both streams and the last row starting.

| Result | Target | 8-bit | 10-bit | Measured by |
|---|---|---|---|---|
| Default top-level tests bit-exact against the model (both streams, every beat) | all | 57 of 58 runs (46 test and seed pairs, six of them from three initial states), `chain_nxn` seed 78 listed | 57 of 58, `chain_nxn` seed 84 listed | `make test` |
| Cycles per CTU, 3840×128, whole job / steady state | at most 4,600 | 3,467 / 3,439 | 3,756 / 3,719 | `make test-tb-long` (`perf_4k_two_rows`) |
| Predictor busy in steady state, same run | at least 85 % | 91.6 % | 91.1 % | `make test-tb-long` (`perf_4k_two_rows`) |
| 4×4 loop in the same run, minimum / median / maximum cycles | 40 | 36 / 63 / 134 | 37 / 66 / 96 | `make test-tb-long` (`perf_4k_two_rows`) |
| Cycles per CTU, 3840×256, thresholds off, whole job / steady state | at most 4,600 | 3,433 / 3,423 | 3,723 / 3,691 | `make test-tb-long` (`perf_4k_off`) |
| Same, thresholds on that never fire | at most 4,600 | 3,501 / 3,491 | 3,855 / 3,847 | `make test-tb-long` (`perf_4k_never`) |
| Predictor busy in steady state, thresholds off / never firing | at least 85 % | 91.9 % / 91.3 % | 91.0 % / 89.0 % | `make test-tb-long` |
| 4×4 loop, minimum / median / maximum cycles, thresholds off | 40 | 36 / 64 / 91 | 37 / 66 / 99 | `make test-tb-long` (`PERF` lines) |
| Same, thresholds never firing | 40 | 36 / 49 / 91 | 37 / 53 / 98 | `make test-tb-long` |
| Node resolution to the next 8×8 sibling, median / maximum cycles, thresholds off | 16 | 8 / 92 | 8 / 103 | `make test-tb-long` |
| Node resolution to the next 16×16 sibling, median / maximum cycles, thresholds off | 16 | 11 / 340 | 12 / 518 | `make test-tb-long` |
| Unsplit J known after the last child's commit (DR-11), thresholds off / never firing | never | 171 of 13,069 / 1,923 of 9,154 nodes | 393 of 12,889 / 2,193 of 9,607 nodes | `make test-tb-long` |
| Longest predictor pass | 8 cycles | 10 | 10 | `make test-tb-long` |
| Shortlist to first RDO request, 4×4, median / maximum cycles, thresholds off | | 1 / 7 | 1 / 19 | `make test-tb-long` |
| RDO lane load, small / large lane, thresholds off | | 13 % / 20 % | 23 % / 32 % | `make test-tb-long` |
| Lone 4×4 TU through the RDO datapath, request to data beat / response | 40 cycles for the whole 4×4 loop | 12 / 14 | 12 / 14 | RDO unit test `dr10` (`make test`) |
| 4×4 request taken while the large lane's port is held | in its cycle | 0 cycles of wait | same | RDO unit test `dr20` (`make test`) |
| RDO lanes at full rate together, beats on consecutive cycles | 16 samples per cycle per lane | 128 of 128 and 256 of 256 | same | RDO unit test `full_rate` (`make test`) |
| Summed RD cost above the model's exhaustive search, per QP 22, 27, 32, 37 | within 8 % | 4.78, 3.54, 2.48, 3.40 % | 3.86, 2.64, 2.57, 2.78 % | `make test-rdcost` (`rdcost`, through the design) |
| Model streams decoded by ffmpeg's HEVC decoder equal to the model's reconstruction | all | 45 of 45 pictures, both variants | | `make model-hevc` |
| Covergroup bins of the luma mode at each PU size, both variants merged | every bin | 140 of 140 over the default list (261 of 261 bins in all) | | `make coverage` |
| Scheduler and commit proofs | pass | unbounded: abc pdr for the scheduler, k-induction for the commit proof | same design | `make formal` |
| Mutants | all killed or proved, at most two waived | 33 killed, M10, M27, M30 and M33 proved equivalent with eqy, M19 and M37 waived | | `make mutants` in `.ci/run` |
| Whole `.ci/run`, wall time and CPU seconds, 8 cores | under 30 minutes and 8,000 CPU seconds | 504 s and 3,229 CPU seconds on a quiet machine: setup 8 s, lint, elab and formal 130 s (226 CPU seconds) beside test and coverage 312 s (2,043), mutants 183 s (951) | | `.ci/run` |
| Line and branch coverage of `rtl/`, both variants merged | 90 % | 99.53 % of lines, 99.44 % of branches, 140 points excluded | | `make coverage` |

The RD-cost row comes from the `rdcost` test, which runs 16 pictures
through the design at the four QPs and compares the summed cost with the
model's exhaustive search. On the previous release's RTL its streams
matched the model on every beat in both variants.

The following table gives the synthesis runs of `make synth`, 10-bit
variant, slow corner, data pins only, before placement. A unit too large for
one run is synthesized in parts: its own logic with the large submodules as
black boxes, and each submodule in a run of its own. A part run times its
ports against the port delays of the constraint file (30 % of the period on
each side), and the last column names the port where that sets the worst
path. The RDO runs were made before the last change of the quantizer and the
transform's output select (absolute value ahead of the products, one-hot
output select), and the large lane's load and column runs (marked †) also before the
sequencer's registered ready. Those runs were not repeated.

| Unit or part | Cells | Area (µm²) | Flops | Macros | Worst setup slack at 575 MHz | Measured by |
|---|---|---|---|---|---|---|
| `dy_regs` | 18,287 | 2,469 | 3,202 | 0 | +428.1 ps | `make synth-dy_regs` |
| `dy_fetch` | 64,395 | 45,908 | 9,441 | 76 | +150.0 ps at `geom_i`, from a `dy_regs` register | `make synth-dy_fetch` |
| `dy_pruner` | 119,754 | 19,561 | 14,570 | 9 | +532.7 ps | `make synth-dy_pruner` |
| `dy_neighbor` own logic, reference logic as a black box | 146,629 | 23,565 | 22,271 | 16 | +404.7 ps at `geom_i` | `make synth-dy_neighbor_own` |
| `dy_nbr_refs`, the reference logic with its slots, hierarchical | 231,058 | 30,485 | 32,636 | 0 | +74.3 ps from `ref_req_i` to `ref_rsp_o`, port to port | `make synth-dy_nbr_refs` |
| `dy_pred_array` | 127,151 | 14,922 | 5,720 | 0 | +12.6 ps at the beat ports; +433.6 ps register to register | `make synth-dy_pred_array` |
| `dy_pred` own logic, array as a black box | 140,304 | 19,505 | 21,465 | 0 | +6.2 ps at `ref_rsp_i`; +338.0 ps register to register | `make synth-dy_pred_own` |
| `dy_qt_tile`, tiles 0 / 1 / 2 / 3 | 169,119 / 169,866 / 170,177 / 169,407 | 32,624 to 32,700 | 25,303 to 25,305 | 42 | +96.5 / +139.1 / +125.4 / +96.5 ps at `weights_i` | `make synth-dy_qt_tile`, `_1`, `_2`, `_3` |
| `dy_quadtree` own logic, tiles as black boxes | 22,197 | 2,455 | 1,746 | 0 | +263.0 ps | `make synth-dy_quadtree_own` |
| `dy_sched` | 2,199 | 258 | 125 | 0 | +134.1 ps | `make synth-dy_sched` |
| `dy_packer` | 23,689 | 3,779 | 3,956 | 7 | +507.9 ps | `make synth-dy_packer` |
| `dy_rdo` own logic, lanes as black boxes | 1,158 | 413 | 1,127 | 0 | +1,065.5 ps | `make synth-dy_rdo_own` |
| `dy_rdo_lane` own logic, small / large lane | 21,735 / 10,391 | 7,979 / 17,413 | 3,746 / 1,019 | 24 / 59 | +531.8 / +252.5 ps | `make synth-dy_rdo_lane_small_own`, `_large_own` |
| `dy_rdo_fast`, the 4×4 fast path | 177,336 | 22,265 | 8,012 | 0 | +177.2 ps at `data_o` | `make synth-dy_rdo_fast` |
| `dy_rdo_load`, small lane | 44,053 | 6,855 | 8,347 | 0 | +585.8 ps | `make synth-dy_rdo_load_small` |
| `dy_rdo_load`, large lane † | 70,722 | 10,209 | 12,704 | 0 | +479.3 ps | `make synth-dy_rdo_load_large` |
| `dy_rdo_col`, small lane, with quantizer and rate unit | 178,170 | 24,802 | 22,008 | 0 | +275.4 ps, quantizer | `make synth-dy_rdo_col_small` |
| `dy_rdo_col`, large lane † | 136,677 | 20,218 | 23,521 | 0 | +185.9 ps, dequantizer product | `make synth-dy_rdo_col_large` |
| `dy_rdo_out`, small / large lane | 66,493 / 66,720 | 10,306 / 10,457 | 12,460 / 14,473 | 0 | +192.7 / +349.5 ps | `make synth-dy_rdo_out_small`, `_large` |
| `dy_rdo_dct_fwd`, `dy_rdo_dct_inv`, 32-point engines | 110,319 / 100,612 | 17,391 / 16,157 | 18,161 / 17,569 | 0 | +317.4 / +275.8 ps | `make synth-dy_rdo_dct_fwd32`, `_inv32` |
| `dy_rdo_quant` | 52,350 | 6,544 | 3,350 | 0 | +495.0 ps | `make synth-dy_rdo_quant` |
| `dy_rdo_xform`, 32-point forward / inverse, engines as black boxes | 34,021 / 33,738 | 5,266 / 5,196 | 7,448 | 0 | +652.6 / +713.7 ps | `make synth-dy_rdo_xform_fwd32`, `_inv32` |

The large lane's stages leave their 32-point engines as black boxes, and the
join of the RDO datapath links the engine runs under every instance. The
whole lanes, the whole units and the whole design are not synthesized in one
run: none finished within the run limits of 2,400 s and 12 GB (the whole
design stopped at the memory limit after 902 s, hierarchical), and the large
lane alone holds eight 32-point engines. Their logic is timed by the part
runs above and by the link.

The following table gives the same runs under the 8-bit configuration
(`make synth-<run> SYNTH_VARIANT=8b`, which passes `Cfg=dy_pkg::DyCfg8bit`
to the unit). `dy_sched`, the 8-point transforms and the reference slots
have no `Cfg` parameter, so their 10-bit runs above stand for both variants.
Section 6.7 of the implementation document gives every 8-bit run. The
rows other than the small lane's load, column and output stages and the
large lane's output stage were made before this release's changes to the
neighbor manager and the RDO datapath, and were not repeated.

| Unit or part, 8-bit | Cells | Area (µm²) | Flops | Macros | Worst setup slack at 575 MHz | Measured by |
|---|---|---|---|---|---|---|
| `dy_regs` | 18,425 | 2,479 | 3,202 | 0 | +544.5 ps | `make synth-dy_regs SYNTH_VARIANT=8b` |
| `dy_fetch` | 57,594 | 36,062 | 8,176 | 32 | +72.1 ps at `geom_i`, from a `dy_regs` register | `make synth-dy_fetch SYNTH_VARIANT=8b` |
| `dy_pruner` | 107,375 | 17,455 | 13,686 | 5 | +583.8 ps | `make synth-dy_pruner SYNTH_VARIANT=8b` |
| `dy_neighbor` own logic, slots as black boxes | 274,239 | 36,145 | 27,084 | 16 | +279.3 ps at `geom_i`, from a `dy_regs` register | `make synth-dy_neighbor_own SYNTH_VARIANT=8b SYNTH_TIMEOUT=5400` |
| `dy_pred_array` | 132,382 | 15,483 | 5,720 | 0 | +109.7 ps at `dc_value_i`, from `s_beat_q` | `make synth-dy_pred_array SYNTH_VARIANT=8b` |
| `dy_pred` own logic, array as a black box | 139,582 | 19,320 | 21,283 | 0 | −22.8 ps at `ref_rsp_i`, from the neighbor manager's `ref_q`; +273.5 ps register to register | `make synth-dy_pred_own SYNTH_VARIANT=8b` |
| `dy_qt_tile`, tile 0 | 241,112 | 38,893 | 39,824 | 24 | +56.2 ps at `weights_i`, from `weights_q`; `rdo_data_i` +92.9 ps | `make synth-dy_qt_tile SYNTH_VARIANT=8b` |
| `dy_quadtree` own logic, tiles as black boxes | 22,197 | 2,455 | 1,746 | 0 | +263.0 ps | `make synth-dy_quadtree_own SYNTH_VARIANT=8b` |
| `dy_packer` | 23,515 | 3,753 | 3,947 | 7 | +432.0 ps | `make synth-dy_packer SYNTH_VARIANT=8b` |
| `dy_rdo_fast`, the 4×4 fast path | 161,862 | 20,304 | 7,368 | 0 | +262.0 ps | `make synth-dy_rdo_fast SYNTH_VARIANT=8b SYNTH_TIMEOUT=5400` |
| `dy_rdo` own logic, lanes as black boxes | 1,158 | 413 | 1,127 | 0 | +1,065.5 ps | `make synth-dy_rdo_own SYNTH_VARIANT=8b` |
| `dy_rdo_quant` | 50,929 | 6,437 | 3,440 | 0 | +345.1 ps | `make synth-dy_rdo_quant SYNTH_VARIANT=8b` |
| `dy_rdo_load`, small lane | 40,333 | 6,251 | 7,627 | 0 | +675.6 ps | `make synth-dy_rdo_load_small SYNTH_VARIANT=8b` |
| `dy_rdo_col`, small lane, with quantizer and rate unit | 178,514 | 24,838 | 22,008 | 0 | +272.7 ps, quantizer | `make synth-dy_rdo_col_small SYNTH_VARIANT=8b` |
| `dy_rdo_out`, small / large lane | 62,225 / 61,286 | 9,772 / 9,828 | 12,280 / 14,501 | 0 | +379.4 ps at `side_raddr_o` / +465.6 ps | `make synth-dy_rdo_out_small SYNTH_VARIANT=8b`, `_large` |

The following table gives the layouts that have run, from `make pnr-<run>`,
at the slow (WC) and fast (BC) corners after detailed route.

| Unit | Core area (µm²) | Utilization | Setup WNS, WC / BC | Hold WNS, WC / BC | Router violations | Power, WC | Measured by |
|---|---|---|---|---|---|---|---|
| `dy_sched` | 635.9 | 51 % | +65.4 / +687.5 ps | +19.1 / +44.7 ps | 0 | 0.60 mW | `make pnr-dy_sched` |
| `dy_regs` | 8,195.9 | 36 % | +268.9 / +763.2 ps | +23.2 / +28.8 ps | 0 | 3.52 mW | `make pnr-dy_regs PNR_CORES=5` |
| `dy_packer` | 9,744.0 | 45 % | +69.8 / +672.6 ps | +14.1 / +0.9 ps | 0 | 31.8 mW | `make pnr-dy_packer PNR_CORES=5` |

`make pnr` lays out every unit. `dy_regs`, `dy_sched`, `dy_packer`,
`dy_fetch` and `dy_pruner` are laid out whole. The neighbor manager,
predictor, quadtree and RDO datapath are laid out in the parts of their
synthesis runs, with the same modules, parameters, config and SDC: the
neighbor manager's own logic and reference logic, the prediction array and
the predictor's own logic, the four quadtree tiles and the quadtree's own
logic, and the RDO datapath's own logic, lane logic, the three stages of
each lane, the 4×4 fast path and the two 32-point engines. An own-logic part
is laid out with its black-box submodules removed and their pins as ports,
timed against the port delays of the SDC. A run whose synthesized netlist
exceeds `PNR_MAX_CELLS` (70,000 cells, because about 60,000 ASAP7 cells take
18 GB in detailed route) stops after synthesis and fails with its cell
count. `make pnr` goes on after a failed run and fails at its end if any run
failed or missed, with a summary in `build/pnr/summary.txt`. A run fails on
a flow error, an unrouted net, a router violation, a negative setup or hold
slack or total at either corner, a corner with no timed path, and a missing
or unparsed report figure.

Every layout uses a clock pin in the middle of the bottom edge and a clock
tree of `BUFx12f` in clusters of 30. With the pin near a corner and the
flow's default tree, the packer's clock insertion delay reached 310 ps at
the slow corner, every input port's minimum delay of 87 ps fell short of
the hold check behind it by up to 190 ps, and the hold repair stopped at the
flow's buffer limit. The fetch's macros have halos of 4 µm, because with
2 µm the channels of its macro arrays held no placement rows and detailed
placement could not legalize a repeater there.

The `dy_packer` layout took 3,414 s at a peak of 9.7 GB on five threads, and
its router's violations fell from 6,158 after the first iteration to 620,
299, 2 and none. The reset check (34 control bits) passes on its synthesis
and final netlists (`make reset-check-dy_packer`, with `RESET_NETLIST=6_final.v`
for the latter), and `make test-netlist NETLIST_DIR=build/pnr
NETLIST_FILE=6_final.v NETLIST_UNITS=dy_packer` passes `smoke 1` with its
final netlist, bit-exact against the model (5,499 beats, none differing,
36,404 cycles). The `dy_regs` layout took 2,266 s at a peak of 9.3 GB on
five threads. The unit has 3,201 ports. `make irq-check` finds each
interrupt pin driven by one flop through an inverter and a buffer in its
final netlist, and the reset check passes on that netlist. The `dy_regs` and
`dy_sched` layouts were not run again after this release's layout settings
(clock pin and clock tree). The `dy_fetch` layout is given in the known
issues, and the other units and parts were not laid out.

On the previous release's netlists, `make test-netlist` ran `smoke 1` on the 10-bit top with `dy_sched`,
`dy_regs`, `dy_packer` and `dy_fetch` as synthesized netlists with the ASAP7
cell models, bit-exact against the model (5,499 beats, none differing,
35,440 cycles), and passes with `dy_pruner` as a netlist in a run of its
own. The registers' netlist of that run came before their interrupt-pin
flops, and their current netlist passes `smoke 1` in a run of its own
(`make test-netlist NETLIST_UNITS=dy_regs`). The other units stay RTL, because they have no whole netlist. Verilator
updates the platform's sequential cell models with blocking assignments, so
one flop could take another's new value at the same edge. The Verilator
builds therefore use models of the sequential cells written as ordinary
flops (`syn/models/cells`), which `make test-cell-models` checks against the
platform's models in Icarus. The netlist reset check passes on `dy_sched`
(21 control bits known on the 32 cycles after reset), `dy_regs` (3,100),
`dy_packer` (34), `dy_fetch` (20) and `dy_pruner` (5), and on the RDO parts
`dy_rdo_load_small` (7) and `dy_rdo_col_small` (7) of this tree and
`dy_rdo_quant` (2) on RTL from before the quantizer's re-timing, each with
`make reset-check-<unit>`. The same check passes on the 8-bit netlists
(`make reset-check-<unit> PNR_DIR=build/synth SYNTH_VARIANT=8b`) of
`dy_regs` (3,100), `dy_packer` (34), `dy_fetch` (20), `dy_pruner` (5),
`dy_rdo_load_small` (7), `dy_rdo_quant` (2), `dy_rdo_col_small` (7),
`dy_rdo_fast` (5) and `dy_qt_tile` (13). Section 5 of the implementation
document gives the checks.

`make sta-top` linked the whole design from the unit and part netlists of
the synthesis table above, with no unit open, no empty cell and no port-size
warning. Each quadtree tile came from its own run, and the RDO datapath was
joined from its own logic, lane logic, stages, fast path and 32-point
engines. It took 1,154 s at a peak of 9.7 GB. Its worst slack is +65.1 ps
and its total negative slack 0, but 20 paths between units are below the
174 ps margin, all from the predictor's output queue read pointer
(`u_out_fifo.rd_ptr_q`) to the write address of the small lane's prediction
RAM macros in the RDO datapath (+65.1 to +120.7 ps), so the link fails, and
with it `make synth`, whose last step it is. The worst path through each
other boundary is +328.5 ps (`dy_regs` to the quadtree), +448.5 ps
(`dy_regs` to the fetch), +541.3 ps (pruner to the fetch), +446.2 ps
(neighbor manager to the predictor), +244.4 ps (quadtree through the RDO
datapath back to the quadtree) and +279.7 ps (packer to the quadtree). The
netlists were those of the table, so the RDO parts predate the last
quantizer and transform change, as given there. The quadtree's commit paths
into the neighbor manager, at +160.2 ps in a partial link made before this
release, now end at the neighbor manager's commit register (`write_q`) and
are no longer below the margin.

Section 7 of the implementation document gives the whole design's size
without the RDO datapath, summed from unit runs of earlier releases, and
lists the flop arrays of more than 1,024 bits.

## Known issues

Each line gives the issue and its reason. Failing tests that stay in the
suite are listed in `dv/tb/known_issues.list`, and the run counts them apart.

- `make synth` and `make pnr` were not run end to end on this tree. Each
  synthesis run of the tables above was made alone with `make synth-<run>`,
  on the RTL named there, and `make pnr` has laid out `dy_sched`, `dy_regs`
  and `dy_packer` only. `make pnr` therefore fails: `dy_fetch` misses (next
  line), and `dy_pruner` (119,754 cells), the neighbor manager's own logic
  (146,629) and reference logic (231,058), the prediction array (127,151) and
  the predictor's own logic (140,304), the four quadtree tiles (about 170,000
  each), the 4×4 fast path (177,336), the column stages (178,170 and 136,677)
  and the 32-point engines are above `PNR_MAX_CELLS` and stop after
  synthesis. The parts of the RDO datapath and the quadtree's, neighbor
  manager's and lanes' own logic below that size were not run for the time.
- The `dy_fetch` layout (`make pnr-dy_fetch PNR_CORES=4`) got through
  placement, the clock tree and global route, and its detailed route was
  stopped in the first iteration at 21.3 GB, 20 % through with 3,274
  violations, so it gives no routed figure. After global route its setup
  slack was −161.6 ps at the slow corner on 17 endpoints, all at the
  `prune_wr_data_o` port. The port is driven by one register of `dy_fetch_r`
  that also drives the 40 store macros across the 345 µm core, so after the
  clock tree's insertion delay and the 522 ps output delay the path is too
  long. A copy of that register for the port alone is the expected cure and
  was not made.
- Timing at 575 MHz is not closed for the whole design by the margin rule.
  The link of every unit (`make sta-top`) has +65.1 ps worst slack and no
  negative slack, but 20 paths between units below the 174 ps margin, from
  the predictor's output queue read pointer to the write address of the
  small RDO lane's prediction RAM macros. They were not re-timed. The link
  also times the load, column and output stages of both RDO lanes on RTL
  from before the last quantizer and transform change.
- Below the 174 ps margin (10 % of the period) that units too large to lay
  out must have before placement, in `make synth-<run>`: the predictor's
  `ref_rsp_i` (+6.2 ps) and the array's beat ports (+12.6 ps), the quadtree
  tiles' `weights_i` (+96.5 ps in tiles 0 and 3), the fetch's `geom_i`
  (+150.0 ps), all input ports driven by a register in the neighbouring unit,
  so they are judged from that register in the link; the reference logic's
  `ref_req_i` to `ref_rsp_o` (+74.3 ps, port to port, charged the port
  delays on both sides); and the scheduler at +134.1 ps (laid out, +65.4 ps
  after route).
- Two port-to-port paths remain through each quadtree tile into the
  scheduler, `cand_num_i` to `pass_o` (+210.3 ps in the tile run) and
  `pass_grant_i` to `pass_o` (+339.0 ps).
- The 8-bit configuration is timed unit by unit only (`make synth-<run> SYNTH_VARIANT=8b`). It has no whole-design link (`make sta-top` links the 10-bit variant only), no netlist top-level test, and no run of the neighbor manager's reference logic, quadtree tiles 1 to 3, the large lane's load and column stages or the 32-point engines (implementation section 6.7).
- 8-bit run below zero against the port delays of its part run: the predictor's own logic, −22.8 ps at `ref_rsp_i`, driven by the neighbor manager's `ref_q` (+6.2 ps at 10 bits). The 8-bit large column stage had +80.7 ps before this release's quantizer and transform changes and was not run after them.
- 8-bit runs below the 174 ps margin: the fetch's `geom_i` (+72.1 ps), the prediction array's `dc_value_i` (+109.7 ps) and the quadtree tile's `weights_i` (+56.2 ps) and `rdo_data_i` (+92.9 ps), all input ports driven by a register of the neighbouring unit.
- The 8-bit quadtree tile builds its held reconstruction stores from flops (half the 10-bit depth, under the wrapper's 4,096-bit macro threshold): 241,112 cells and 39,824 flops against 169,119 and 25,303 at 10 bits, which section 7's area sums do not include.
- The neighbor manager holds an accepted open for a cycle before its
  capture, and any commit now waits while any tile changes CTU, not only
  the changing tile. The pruner read of a held open is repeated every cycle
  it is held. A commit is written one cycle after its accept, and a held
  open of its tile waits for that write, so an open accepted before a commit
  of its own tile is captured one cycle later.
- The flop-array list of the implementation document (section 7.3) was made
  with a Yosys elaboration whose script is not in the repository, so no make
  target reproduces it. It predates the re-timing of the quadtree, neighbor
  manager, predictor and RDO datapath, and its 4×4 fast-path and RDO output
  stage rows were not recounted after their later changes. The quadtree's
  16 held reconstruction banks of 64 × 40 bits are built from flops by the
  RAM wrapper, because each is below its 4,096-bit limit, at about
  1,890 µm² each against 229 µm² for one `fakeregfile_64x64`.
- The 4×4 loop misses its budget of 40 cycles: its median is 63 (8-bit) and 66 (10-bit) cycles in `perf_4k_two_rows`, and its maximum over the throughput runs is 134 (8-bit) and 99 (10-bit) cycles (`make test-tb-long`). Its steps
  add up to 36 cycles in the 8-bit variant and 37 in the 10-bit variant
  (design review DR-28), the commit register, the held open and the
  registered reference read included; the rest is waiting. A pass that
  pauses can add up to two cycles (DR-23), and passes of other tiles queued
  in the predictor ahead of a 4×4 pass can add 20 to 40 (DR-24). The wait
  from shortlist to RDO request reaches 99 (8-bit, `perf_4k_two_rows`) and 20 (10-bit) cycles without a shown
  cause (DR-25).
- The longest predictor pass is 10 cycles, against 8 in the plan. A
  pass starts on its first original word and pauses while the MD store
  refuses a later word (design review DR-23).
- Node resolution to the next 16×16 sibling misses its budget of 16
  cycles (maximum 1,266 cycles in `perf_4k_never`, 10-bit), and unsplit J arrives after the last child's
  commit (DR-11) for up to 2,193 of 9,607 nodes in `perf_4k_never`. The children
  of a 16×16 node finish before its unsplit TU returns from the large lane.
- `chain_nxn` fails its reach rule at seed 78 (8-bit, 404 of 812 8×8 nodes go
  NxN) and seed 84 (10-bit, 495 of 992), just under the majority that the
  test asks for. Every beat matches the model.
- The flow's limit on flop memories is raised from 4,096 to 4,864 bits for
  the pruner, the predictor and the top, because the pruner's 8×8 histogram
  accumulators (2 × 2,432 bits) and the predictor's reference-set queue (3 ×
  1,440 bits) are flop arrays by design and are read and written in parallel.
- Area is above the plan. The RDO datapath holds 273,488 flop bits at
  elaboration (a Yosys elaboration without a make target), the 4×4 fast path
  takes 177,336 ASAP7 cells (`make synth-dy_rdo_fast`), and the large lane's
  engines are busy only a fifth to a third of the time.
- The summed RD cost meets the 8 % target per QP, but single pictures do
  not: smptehdbars is 17.0 % (8-bit) and 8.2 % (10-bit) above the
  exhaustive search at QP 22 and 8.6 % (10-bit) at QP 37, and testsrc2 8.9 %
  (8-bit) at QP 22 (`make test-rdcost`, per-picture lines).
- The fetch's assertion that every RDO read hits a live region slot matches
  slots by z-order index, so it cannot tell region k from region k + 2 of a
  two-region CTU.
- `reset_midway`, `qpmap_reset` and `chain_reset` pulse the reset while no
  read burst is outstanding, so they reset under stream traffic only. Resets
  under read traffic are those of `stale_beats` (at least four bursts
  outstanding) and the second reset of `reset_twice` (16).
- A job cut by a reset loses its scoreboard's errors. Every finished job's
  errors count toward the test's verdict.
- The reset synchronizer's release is not timed across the units by
  `make sta-top` (design review DR-15), because the link leaves out the
  synchronized reset net, which only a layout of the whole design would
  time. A reset released close to a clock edge is not simulated. The
  whole-design timing holds the unbuffered reset net's slew at the Liberty
  maximum of 320 ps.
- Coverage is 99.53 % of lines and 99.44 % of branches of `rtl/` after 140 excluded points (`make coverage`), and every covergroup bin is hit. Unhit are the retire of an RMD shortlist in the cycle in which a 4×4 shortlist is done, a commit branch of the quadtree walk, and the lines and branches of constant functions of `dy_rdo_fast` and `dy_rdo_xform` that run at elaboration only. The coverage of a test that stops as a listed known issue is not counted.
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
- Release 1.0 is not made, because timing and layout are not closed.
