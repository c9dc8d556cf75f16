# Gabardine-BF

Gabardine-BF is a volumetric ultrasound receive beamformer for 32x32 matrix
probes, written in Verilog-2005. It takes 14-bit echoes from 16 link ports,
weights them, keeps a sliding window per channel, forms one 1024-channel focal
point per clock by delay-and-sum with steering-based delays, demodulates and
log-compresses each line, compounds and stitches volumes in external memory
over AXI4, and scan-converts the two center planes to AXI4-Stream.

```
 lnk_clk | clk
 PHY x16 -> gbf_lnk -> gbf_wgt -> gbf_win (banks) <- gbf_rxd <- gbf_txd
               |                     |   commit, erasure      ^
               v                     v                        |
            gbf_hlth -----mask---> gbf_das -> gbf_env -> gbf_cmp -> AXI4 master
                                               |           |
 AXI4-Lite -> gbf_reg (tables, faults, irq)    |           v
                 gbf_seq (events, trigger, retry)       gbf_scv -> AXI4-Stream
```

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, registers, tables, frame format, arithmetic of the datapath, channel health, live view, memory layout, fault records, resets |
| doc/design.rst | How the units are split, how they talk to each other, and the worst-case fault record paths |
| doc/wrappers.rst | RAM, SECDED, synchronizer and FIFO wrappers |
| doc/compounding_protocol.rst | The compounding read-modify-write protocol and its model checking |
| doc/design_review.rst | Review findings and later design faults, their fixes and the tests that cover them |
| doc/test_plan.rst | Unit, top-level and model tests |
| doc/formal.rst | The proofs of `make formal` and `make rstfault` |
| syn/README.rst | Synthesis and timing of the units and of the whole 64-channel top, gate-level checks, and place and route |
| sw/gbf_regs.h | Register header for software, generated from rtl/include/gbf_regs.vh |

## Features

- Link ports: header parsing, CRC-32, stripping of header and trailer on the
  link side, one asynchronous FIFO of 32 words per port (a frame that loses
  words to an overflow is erased as a wrong length, and its opening and its
  close still reach the core side), the expected-slot rule,
  absolute frame deadlines, erasure of failed, missing and late slots, deskew
  by sample index, per-port counters and fault records. A control word of
  another type outside a frame opens a frame that is judged malformed, and
  each reset enters the other clock domain of the FIFO on an edge of that
  domain's clock. A port keeps
  verifying, erasing and counting an event's frames after its last window
  read, without writing the window, until the next trigger, so every slot is
  counted once per event.
- Weighting by a 16-bit apodization per element and a time-gain table, with
  rounding and saturation to 18 bits.
- The window: one SECDED-protected bank per channel of depth 256, 512 or 1024,
  written a sample at a time into its half of the macro row through the write
  mask, an erasure map indexed by slot modulo 2D/16, window safety with
  overrun detection, and the commit pointer.
- Transmit delays computed exactly with a pipelined square root for
  diverging-wave, zone and compound origins, and the focal point issue gate.
- Steering-based receive delays for every element in every clock, with the
  quadrant-symmetric reference table prefetched 16 entries per clock into
  three row buffers, the window check and the constant f-number aperture.
- Delay-and-sum with SECDED correction, the include mask (window, aperture,
  host mask, health mask, erasure, uncorrectable words), a pipelined adder
  tree and gain renormalization by included apodization weight, with the
  reciprocal refined by one Newton-Raphson step on a 16-bit mantissa.
- Envelope detection by programmable I and Q FIRs along each line, log
  compression from the leading one, gain, offset and the end-of-event flush.
- The memory writer: brick placement, full 256-byte bursts, the in-flight
  write table, the volume header, SIRI, zone and compound volumes with the
  average excluding the brightest, maximum and minimum operators at one voxel
  per clock in every pass, compounding reads that all carry one ARID, so the
  memory returns them in chunk order, with up to 16 outstanding and an
  in-order queue of the table entry each one fills, event and volume ends
  that follow the sequencer
  (no timeout), the abort and drain on SLVERR or DECERR, and a voxels-lost
  record when a later event's voxel ends a compounding event.
- Channel health: per-channel sum, energy of the upper 8 bits, saturation
  count and stuck-at-0 and stuck-at-1 masks over a window of 2^K samples of
  verified frames, kept in RAMs by a pipelined read-modify-write, checked
  after every completed event against the threshold registers. A failing
  channel is masked from the next event and writes a record, a port with an
  incomplete or erased window is not checked, and the host reads the
  statistics and clears the mask per channel or whole.
- Live view: the azimuth and elevation center planes of every volume are
  captured into double-buffered, parity-banked plane buffers and converted to
  512x512 pixels by a 16-stage CORDIC and bilinear interpolation at one pixel
  per clock on AXI4-Stream (TLAST per row, TUSER per plane, TID per plane).
  A line is drawn only while its group is valid in the volume header, so the
  lines of a group whose last event failed are drawn as zero, and a volume
  that completes while the previous one is being sent is dropped and counted. The 1x64 build sends
  the azimuth plane only.
- The sequencer: event lists, line groups, SIRI, zone and compound pass
  loops, the transmit request (held until every focal point already issued
  has read the window, however the event ended), trigger and event
  watchdogs, two retries with
  new event IDs, invalid line groups, configuration checks of every field and
  of the issue and window budgets (the tables are read only when every field
  is valid) that report every failing rule and take a time that depends on
  the configuration alone, and the stop on a table double-bit error.
- The register file: AXI4-Lite with backpressure, shadow registers with a
  commit bit, table loading with a CRC check, SECDED on every table with
  write-back at the next read of a corrected word, a 32-entry fault queue,
  interrupts, and a count of every record that a unit, the health unit or the
  queue drops.
  Every fault record is queued within 64 clocks by design (doc/design.rst
  gives the worst case of each source), and checker assertions bound each
  source's wait.

## Status

This revision is feature complete, and it is not yet release 1.0. Every
feature above is in the RTL and runs in `make test`, and none of the known
issues at the end of this file corrupts data or hangs the block. A release
also needs every unit through `make pnr` under one set of constraints, or
listed with its miss after two attempts, and every figure of the results
table measured on the RTL of the release.

The earlier RTL named in the results table is the RTL of commit `a32b37c`.
Since then the sequencer holds the transmit request until every focal point
already issued has read the window (gbf_seq, and its wiring in gbf_top), the
link receiver opens a malformed frame on a control word of another type
outside a frame and sends its first entry after eight quiet link clocks,
sends a close that finds the port FIFO full again ahead of every later
entry and keeps a refused first flag for the frame's next entry
(gbf_lnk_rx), each reset enters the other clock domain of the link FIFOs and
of the high-water mark through the synchronizer `gbf_rst_cross` (gbf_afifo,
gbf_lnk), the link receivers are held in the core reset as well as in
the link reset (gbf_lnk), and the health unit selects the mask word that the
host reads by its index, as a tree of selects instead of a chain (gbf_hlth).
The other units are unchanged since it.

The constraints give a net between two units 25% of the period at both ends,
so the logic at its two ends fits one period, and nets that pass through a
unit, leave long logic or pass the OR gates of gbf_top are due later
(syn/README.rst, Constraints). The ports of `gbf_top` keep 20% on each side.
Every input is taken to change 2% of its clock period after the edge (62.5 ps
on `clk`, 58.8 ps on `lnk_clk`), as every output holds.
Every crossing path between `clk` and `lnk_clk` has a maximum delay of one
`lnk_clk` period without clock latency, which the layout check and the unit
and top timing require. From the clock tree step on, every port delay refers
to the clock pin of the register nearest the median latency of the unit's
own tree.

Under these constraints ten units pass `make pnr`: `gbf_env`, `gbf_seq`,
`gbf_lnk`, `gbf_wgt`, `gbf_reg`, `gbf_cmp`, `gbf_rxd` (8x8 array, which
syn/config.mk now gives it) and `gbf_txd` on their first attempts, `gbf_das`
on a die cut from 205 to 140 um so that its detailed router fits the
machine (15.8 GiB), and `gbf_hlth` on its first attempt, on the RTL before the mend of its mask read. A layout of `gbf_hlth` on the mended RTL did not finish in the time it had (known issues). `gbf_lnk` meets the crossing bound
with 2013.6 ps of slack at WC. `gbf_scv` and `gbf_win` have no routed
layout, because by the router's measured memory their macro-sized dies
need more memory than the machine has, so a plain `make pnr` fails on them
(known issues). `make synth-units` passes on all twelve units, and on the
mended link receiver `make synth-top` passes with every one of the 207
crossing endpoints of `gbf_top` on its bound and `make gate` passes on that
netlist. Every unit of the 1024-channel build meets timing in `make synth`,
where gbf_hlth missed by 83.5 ps on its mask read before the mend, but the
plain target has not been run whole since the mend (known issues).

On commit `dd23986`, whose RTL, tests and scripts are those of this
revision, `.ci/run` ran in one piece on two cores (`taskset -c 0,1`) with an
empty HOME while layouts and full-size synthesis ran on the other six, and
passed in 92.7 minutes (73.7 minutes in the previous run, on a less loaded
machine). `make test` passed with 260 tests and the 9 failures listed in
dv/known_issues.list, coverage reached 99.0% of lines and 98.0% of branches
with all 57 cover points, elab found 1318 flops reset through 11
synchronizers, every proof passed, and `make mutants` passed with 52 killed
and 2 waived. The later commits change documents only.

`make test-full` ran on commit `8ed2dc5`, whose RTL is the earlier RTL. Of
its tests only three ran on this revision: `link_lone_request_32x32` passed
on commit `0425093`, and `link_overrate_32x32` (seeds 1 to 4) and
`link_reset_word_32x32` (seeds 1 to 8) passed on the RTL of commit
`beb0b98`. The figures of the results table that `make
test` prints were measured on commit `1bf1bf3`, whose RTL is the earlier
RTL, and each row names that commit. In the CI run on commit `dd23986`
every one of those tests passed on its default seed, except
`model_snr_target` (known issues), and no figure was read from that run. The coverage and mutant
figures come from that CI run, and the full-size synthesis, whole-top
synthesis and `make gate` figures from the commits their rows name.

## Build and test

You need Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang and
Python 3.11. The test command is:

```
make ci
```

It runs `make lint` (Verible formatting of every RTL file, then Verilator
-Wall and slang on the 1024-channel and the 64-channel builds), `make test`
(every test in dv/tests.list, built with line, branch and user coverage
except the 58 rows marked `nocoverage`, which are `siri_32x32`, `tb_selftest`
and 56 top-level tests of the 1x64 and 8x8 builds, see below),
`make coverage` (merges the coverage of that run and checks it against the
targets and the cover points of dv/cover_points.list), `make elab` (Yosys
elaboration checks, and the reset structure check of syn/reset_structure.py
on the 64-channel build, doc/test_plan.rst), `make formal` and `make mutants`
(the mutation table in dv/mutants/), and prints the wall and CPU time of each. `bash .ci/run`
installs the Debian packages time and ccache when they are missing and NumPy
into build/pydeps, and then runs `make ci`. Coverage counts the
files of rtl/gbf.f from Verilator's points. A line is a source line inside
the span of a line or branch point and is covered when one of those points was
hit in any instance and any test, and a branch is an `if` or `else` arm or a
`case` item (doc/test_plan.rst). Other targets:

| Command | What it does |
| --- | --- |
| `make test TESTS=a,b` | Runs the named tests only |
| `COVERAGE=0 make test` | Builds and runs the tests without coverage |
| `make coverage` | Merges the coverage of the last full `make test` and checks 90% of lines and branches per unit and in total, and the cover points |
| `make test-full` | Runs the top-level tests of the 1024-channel build and the size sweep (dv/tests_full.list, outside CI) |
| `make synth-units` | Synthesizes and times each unit of the 64-channel build (outside CI) |
| `make synth` | Synthesizes and times each unit of the 1024-channel build with its RAM macros as black boxes, then runs `make synth-top` (outside CI, hours) |
| `make synth-top` | Synthesizes the whole 64-channel top as one netlist and times it, with the worst path between two units (outside CI, 1237 s of synthesis and 231 s of timing on four cores on commit `893a204`) |
| `make gate` | Runs the synthesized 64-channel top, flattened by Yosys with the Liberty function of each cell, through `siri_1x64` in Verilator, and the netlist through a reset test from unknown values in Icarus (outside CI) |
| `bash dv/gate/reset_rtl.sh` | Writes the case of the reset test (dv/tests/cases/reset/reset_1x64.json) with the model and runs the reset test of `make gate` on the 64-channel RTL in Icarus, in two to five minutes on two cores of a loaded machine (outside CI). `bash dv/gate/reset_faults.sh` runs it on each deliberate reset fault of dv/gate/reset_faults.tsv, planted in a copy of the RTL, and passes only if every fault is planted and gets the verdict that the table expects |
| `bash dv/gate/reset_structure_faults.sh` | Runs the reset structure check of `make elab` on rtl/ and on copies with `f01`, `f02` and the faults of dv/gate/reset_structure_faults.tsv planted, and passes if rtl/ passes and every copy fails (outside CI) |
| `make pnr` | Lays out every unit of the 64-channel build, one after another, with the OpenROAD flow, and checks routing, DRC and setup and hold at both corners (outside CI, about eight hours for the ten units that pass, syn/README.rst). `gbf_rxd` is laid out in the 8x8 array, as syn/config.mk sets, and the others in 1x64. `PNR_UNITS="reg lnk"` lays out only the named units. The target fails while `gbf_scv` and `gbf_win` miss (known issues) |
| `make pnr-standin` | Lays out two small stand-ins, one with `clk` and `lnk_clk` and one with `clk`, and checks that the repair step refers the port delays of each clock to a register of that clock and that the layout check passes them and fails planted SDC faults (outside CI, about 15 minutes on two cores, syn/README.rst) |
| `UNIT=rxd FLOW_VARIANT=64_8x8 PNR_WORK=<folder> bash syn/pnr_check_faults.sh` | Plants deliberate test faults in copies of a finished layout's reports and constraints and requires the layout check to fail on each and pass the unchanged copy (outside CI, about 45 minutes on `gbf_lnk`, syn/README.rst) |
| `make rstfault` | Proves with a miter that reset fault f11 of dv/gate/reset_faults.tsv cannot change the ports, and for f14 and f16 that the planted register is written before it is read after a reset. Faults that the reset test catches check the miters (also run by `make formal`, 38 s on two cores, doc/formal.rst). `make rstfault.f07` proves f07 with a miter of gbf_lnk (about half a minute), and `make rstfault.f14` and `make rstfault.f16` run the two miters that have not closed (outside CI) |
| `make model` | Model-checks the compounding protocol with Rumur (outside CI) |
| `make equiv` | Proves the refactors listed in dv/equiv/proofs.list equivalent with eqy, each commit before the change against the one after it (outside CI, doc/test_plan.rst) |
| `UNITS="a b" bash dv/mutants/draw.sh N` | Draws N mutant lines of the named units into dv/mutants/mutants.tsv (rows are only ever added) |
| `bash dv/mutants/run.sh --repoint` | Sets every mutant row on its current line after code has changed or moved (doc/test_plan.rst) |
| `bash dv/mutants/run.sh --update` | Writes the verdicts of the last full `make mutants` run into the table's status column |

The 64-channel build is `+define+GBF_ARRAY_ROWS=1 +define+GBF_ARRAY_COLS=64`,
and the window depth is set with `GBF_WIN_DEPTH`. In `make test` the top-level
tests run the 1x64 and 8x8 builds (one port) for most cases, 8x16 (two ports)
for the health tests that need them, and 16, 64 and 128 lines per group on
8x8. The runner keys a build on its file list, top module and Verilator
arguments, so the 1x64 top-level tests of `make test` share two builds, one
with coverage (22 tests) and one without (36 tests and `tb_selftest`). Both
hold the RAM error taps of the window and table double-bit-error tests, and
a test turns the taps on with `+ram_inject`. The shipped 32x32 build (16 ports) runs
`siri_32x32` in `make test`, so every CI run builds and simulates it. `make
test-full` (dv/tests_full.list) runs `siri_32x32`, `compound_32x32`,
`zone_32x32`, `lines64_32x32`, `link_lone_request_32x32`,
`link_overrate_32x32` and `link_reset_word_32x32`, the size sweep at 16x16 (`siri_16x16`, `zone_16x16`,
`compound_16x16`) and at window depths 256 and 1024 (`siri_8x8_d256`,
`siri_8x8_d1024`), whose cases repeat cases of the 1x64 and 8x8 builds at
other sizes (doc/test_plan.rst). The 32x32 build of `make test` is made without coverage
(`nocoverage` in its row of dv/tests.list, while `make test-full` builds its
32x32 rows with coverage unless `COVERAGE=0`), which nearly halves both its build and its run
time. The runner compiles the code of every testbench that runs each clock
at `-O1` and the rest at `-O0` (`CXX_OPT` sets both). The 32x32
testbench and the unit testbenches whose tests run for seconds are compiled
wholly at `-O0`, where a large unit build takes a quarter to a half of its
CPU time at `-O1` (doc/test_plan.rst). Verilator is told not to group its C++ files
(`--output-groups 0`), because `-O1` or `-Os` on a few large grouped files
takes several times longer than on the files one by one. After a build only
the simulator is kept. Every testbench build may take up to `BUILD_TIMEOUT`
seconds (3600 unless set) or the test's own timeout, whichever is longer.
At the end `make test` prints the CPU time of each build, with the tests
that share it, and of each run, and `make mutants` prints the CPU time of
each mutant.

## Measured results

Each figure was printed by the test or target named beside it. The layout
check of `make pnr` prints every figure of a layout row. The rows of the
layouts with the port delays on the ideal clock came from an earlier check,
and their die, hold buffer, router and memory figures were read from the
flow logs. The synthesis rows time the netlist
before placement, and the layout rows time the routed layout.

The rows of `make test` on commit `1bf1bf3` were run with `COVERAGE=0`. A
unit test built with coverage draws other random stimulus (Known issues), so
every test of these rows that `make test` builds with coverage was run again
with coverage (`cmp_rate` on each of its 16 seeds), and all of them passed
with the same figures.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Top-level SIRI volume of the shipped 32x32 build (16 ports) bit for bit against the model | every voxel, header and record | match, on commit `1bf1bf3` | `make test` (`siri_32x32`) |
| Top-level three-origin compound, 2x2 zone and one 64-line group volumes of the 32x32 build, and the size sweep at 16x16 and at window depths 256 and 1024 | every voxel, header and record | all nine tests match on commit `8ed2dc5` (`COVERAGE=0 make test-full`, 10 of 10 passed), whose RTL is the earlier RTL (Status) | `make test-full` (`compound_32x32`, `zone_32x32`, `lines64_32x32`, `siri_32x32`, `siri_16x16`, `zone_16x16`, `compound_16x16`, `siri_8x8_d256`, `siri_8x8_d1024`) |
| Live view of three compound volumes of the 1x64 build sent in turn under random TREADY, with a buffer swap and stale samples read as zero | every pixel, status and counter | match on commit `1bf1bf3`, both with coverage (as `make test` builds it) and with `COVERAGE=0` | `make test` (`lv_swap_1x64`) |
| Steering-based indices within one sample of the exact index beyond 2 cm (32x32, full sector) | at least 95% | 98.28%, on commit `1bf1bf3` | `make test` (`model_index_target`) |
| Beamformed SNR against the double-precision sum with the same indices, overall | at least 60 dB | 81.0 dB (1x64), 79.0 dB (16x16), 83.7 dB (16x16 near field), on commit `1bf1bf3`, in the run where `model_snr_target` fails on the worst class (next row) | `make test` (`model_snr_target`) |
| Same, worst class of focal point by the share of elements included | at least 63 dB (60 dB and 3 dB margin) | 78.8 dB (1x64), 52.1 dB (16x16, below 5% of elements included), 79.7 dB (16x16 near field), on commit `1bf1bf3`. The 16x16 class misses the target, so `model_snr_target` fails (Known issues) | `make test` (`model_snr_target`) |
| Log output within one code | 99.9% of voxels | 100.000% (1x64, 16x16 and 16x16 near field, as printed to three decimals), on commit `1bf1bf3`, in the same failing run of `model_snr_target`. Commit `a65c628` gave 99.998% for 16x16 | `make test` (`model_snr_target`) |
| Live view pixels within one code of the double-precision conversion | 99.9% of in-sector pixels | 99.999% (1x64), 99.993% and 99.991% (16x16), on commit `1bf1bf3` | `make test` (`model_scv_target`) |
| TVALID high with TREADY held high, per plane | at least 99% | 99.99% (worst plane of `scv_rate_8x8` and `scv_rate_1x64`) and 100% (both planes of `scv_siri_8x8`), on commit `1bf1bf3` | `make test` (`scv_rate_8x8`, `scv_rate_1x64`, `scv_siri_8x8`) |
| Beamformer busy on budgeted cycles, 128 lines and 400 nappes | at least 95% | 100% (SIRI and a five-origin compound volume), on commit `1bf1bf3` | `make test` (`busy_1x64`, `compound_busy_1x64`) |
| Memory writer voxels per clock after the first voxel of a pass | 1 | 1.0000 (first and middle passes) and 0.9964 (last pass, one turnaround per output chunk) on every seed of 1 to 16, with a wait of 0 to 2 clocks for the first voxel of a pass, on commit `1bf1bf3` | `make test` (`cmp_rate`, `SEED=1` to `SEED=16`) |
| Window overruns in a 32-event volume with 50% AXI backpressure | none | none (SIRI and compound), on commit `1bf1bf3` | `make test` (`overrun_1x64`, `compound_overrun_1x64`) |
| Fault record latency (CRC, gap, index, stale ID, lost and unexpected trigger, window and table double-bit errors, SLVERR, DECERR, retry exhaustion) | 64 clocks | 5 to 26 clocks, on commit `1bf1bf3` | `make test` (`faults_1x64`, `axi_*`, `cpd_*_rmw_1x64`, `win_dbe_1x64`, `tbl_dbe_*_1x64`) |
| Health record after the event end | 64 clocks after the check | 21 to 47 clocks after the event end, including the check, on commit `1bf1bf3` | `make test` (`hlth_*` unit tests) |
| Row wait per nappe with 16 lines per group | 4 clocks | 0 clocks, on commit `1bf1bf3` | `make test` (`rxd_l16_16x16`, `rxd_l16_32x32`) |
| Near-field gain error with a Hann apodization, 32x32, F = 2 | none | 0.0003 dB, on commit `1bf1bf3` | `make test` (`das_hann_32x32`) |
| Worst setup slack of each unit, 64-channel build, ASAP7 slow corner, 3.125 ns (clk) and 2.941 ns (lnk_clk), under the port budgets and crossing bounds of syn/constraint.sdc, before placement, after gain-based buffering | 0 ps or more | 227.1 ps (gbf_reg, from `cmp_rec_valid` through the record arbiter to `seq_rec_ready`) to 683.3 ps (gbf_wgt), all twelve units pass, on commit `afc3799`, whose RTL is that of this revision except gbf_lnk and its receiver (`gbf_lnk_rx`) and the mask read of gbf_hlth, which changed after it. gbf_reg ran again on commit `ff675f0`, which gave its table error inputs a later share, with the same cells and worst slack. gbf_lnk ran again on commit `ad60fd4`, whose RTL of gbf_lnk is that of this revision, with 30,968 cells and 646.3 ps, and its 207 crossing endpoints are all timed against the bound, the worst with 2262.7 ps. gbf_seq has 371.4 ps (syn/README.rst) | `make synth-units` |
| Worst setup slack of each unit, 1024-channel build, ASAP7 slow corner, 3.125 ns (clk) and 2.941 ns (lnk_clk), macros as black boxes, before placement, after gain-based buffering | 0 ps or more | 114.9 ps (gbf_das) to 656.2 ps (gbf_env), all twelve units pass, 3.36 million cells and 2,992 macros in all, on the commits named in the table below, whose RTL is that of this revision. A plain `make synth` on commit `026fd90` failed on gbf_hlth (-83.5 ps, the read of one of the 32 mask words, mended on commit `d18c842`) and on gbf_das (stopped for memory beside a router experiment), and both were synthesized again alone (syn/README.rst) | `make synth` |
| Worst setup slack of the whole 64-channel top, ASAP7 slow corner, 3.125 ns (clk) and 2.941 ns (lnk_clk), before placement, after gain-based buffering | 0 ps or more | 877.1 ps (inside gbf_env, FIR product to its low sum, 51 levels), worst path between two units 1176.1 ps (gbf_reg to gbf_env), all 207 crossing endpoints on the 2941 ps bound with 2065.7 ps of slack at worst, 517,407 cells and 333 macros, on commit `8576402`, whose RTL is that of this revision except the mask read of gbf_hlth (synthesis 1628 s and timing 334 s on six cores of a machine whose other two cores ran simulations). On commit `0fcf985`, whose RTL is that of this revision, it passed again with 904.0 ps (inside gbf_env), 1156.6 ps between units, 2020.8 ps on the worst crossing, 518,980 cells and 333 macros (synthesis 2333 s and timing 446 s on six cores). `make gate` was not run on that netlist | `make synth-top` |
| Layout of `gbf_reg`, 64-channel build, ASAP7, under the current constraints (port budgets, hold rule, port delays on the clock tree), every net routed, router DRC, setup and hold at WC and BC against 3125 ps (clk) and 2941 ps (lnk_clk) | routed, 0 violations, no negative slack | routed, 0 violations after five router iterations, setup 220.4 ps (WC) and 497.4 ps (BC), hold 59.3 ps (WC) and 10.9 ps (BC), 32,481 cells on a 190 um die, 1755 hold buffers (1628 after the clock tree, 127 after global route), register clock latency 217.4 to 272.5 ps (WC, median 238.0), router peak 16.7 GiB, 51 minutes, first attempt under these constraints, on commit `ff675f0`, whose RTL and constraints are those of this revision. The other units have rows of their own below, and those without a passing layout are in the known issues | `make pnr PNR_UNITS=reg` |
| Layout of `gbf_lnk`, 64-channel build, as the row of `gbf_seq`, with the crossing bounds between `clk` and `lnk_clk` | routed, 0 violations, no negative slack | routed, 0 violations after four router iterations, setup 525.4 ps (WC) and 666.8 ps (BC), hold 37.3 ps (WC) and 14.2 ps (BC), 28,900 cells on a 102.9 um die, 158 hold buffers (145 after the clock tree, 13 after global route), 207 crossing endpoints timed against the 2941 ps bound with 2013.6 ps (WC) and 2142.3 ps (BC) of slack, router peak 10.4 GiB, 32 minutes, first attempt on this RTL, on commit `beb0b98`, whose RTL and constraints are those of this revision (syn/README.rst) | `make pnr PNR_UNITS=lnk` |
| Layout of `gbf_wgt`, 64-channel build, as the row of `gbf_seq` | routed, 0 violations, no negative slack | routed, 0 violations after seven router iterations, setup 556.7 ps (WC) and 673.2 ps (BC), hold 34.8 ps (WC) and 13.3 ps (BC), 37,716 cells and 2 macros on a 121.8 um die, 83 hold buffers (70 after the clock tree, 13 after global route), register clock latency 276.2 to 303.9 ps (WC, median 290.6), router peak 12.1 GiB, 33 minutes, first attempt under these constraints, on commit `353500d`, whose RTL of gbf_wgt is that of this revision, checked again on commit `e96458b` | `make pnr PNR_UNITS=wgt` |
| Layout of `gbf_seq`, 64-channel build, ASAP7, under the current constraints (port budgets, hold rule, port delays on the clock tree) | routed, 0 violations, no negative slack | routed, 0 violations after five router iterations, setup 218.5 ps (WC) and 510.6 ps (BC), hold 40.0 ps (WC) and 13.7 ps (BC), 38,333 cells and 2 macros on a 121.5 um die, 783 hold buffers (732 after the clock tree, 51 after global route), register clock latency 250.4 to 269.8 ps (WC, median 258.9), router peak 12.2 GiB, 37 minutes, first attempt under these constraints, on commit `2508343`, whose RTL of gbf_seq is that of this revision | `make pnr PNR_UNITS=seq` |
| Layout of `gbf_env`, 64-channel build, as the row of `gbf_seq` | routed, 0 violations, no negative slack | routed, 0 violations after seven router iterations, setup 585.3 ps (WC) and 684.3 ps (BC), hold 40.2 ps (WC) and 9.1 ps (BC), 41,400 cells and 2 macros on a 123.1 um die, 69 hold buffers (28 after the clock tree, 41 after global route), register clock latency 216.9 to 252.9 ps (WC, median 234.5), router peak 12.0 GiB, 34 minutes, first attempt under these constraints, on commit `6cadd82`, whose rtl/env and the constraints of whose ports are those of this revision, checked again with `make pnr PNR_STEP=check` on commit `2508343` | `make pnr PNR_UNITS=env` |
| Layout of `gbf_hlth`, 64-channel build, as the row of `gbf_reg` | routed, 0 violations, no negative slack | routed, 0 violations after eight router iterations, setup 287.8 ps (WC) and 626.6 ps (BC), hold 33.4 ps (WC) and 15.7 ps (BC), 46,261 cells and 43 macros on a 152.1 um die, 8158 hold buffers (8148 after the clock tree, 10 after global route), register clock latency 288.7 to 319.1 ps (WC, median 304.2), router peak 15.6 GiB, 48 minutes, first attempt under these constraints, with its own hold repair step of syn/config.mk, on commit `ed96c34`, whose constraints are those of this revision and whose RTL is that of this revision except the mask read of gbf_hlth. A layout on commit `d18c842`, with the mended mask read, did not finish. Its global route cleared its overflow in 12 extra iterations, the hold repair after it inserted 426 buffers (10 in the layout on `ed96c34`), and the incremental global route that follows that repair then ran on one thread for 102 minutes without output, until it was stopped at the end of the session, two hours into the flow (known issues) | `make pnr PNR_UNITS=hlth` |
| Layout of `gbf_cmp`, 64-channel build, as the row of `gbf_reg` | routed, 0 violations, no negative slack | routed, 0 violations after seven router iterations, setup 389.5 ps (WC) and 586.6 ps (BC), hold 39.5 ps (WC) and 12.5 ps (BC), 48,255 cells and 22 macros on a 171.1 um die, 697 hold buffers (694 after the clock tree, 3 after global route), register clock latency 312.1 to 335.5 ps (WC, median 322.5), router peak 17.2 GiB, 54 minutes, first attempt under these constraints, on commit `14f1910`, whose RTL of gbf_cmp and constraints are those of this revision | `make pnr PNR_UNITS=cmp` |
| Layout of `gbf_das`, 64-channel build, as the row of `gbf_reg`, on a 140 um die | routed, 0 violations, no negative slack | routed, 0 violations after five router iterations, setup 273.1 ps (WC, reset recovery from `rst_n`) and 670.3 ps (BC), hold 39.9 ps (WC) and 17.1 ps (BC), 43,115 cells on a 140 um die, 413 hold buffers (392 after the clock tree, 21 after global route), register clock latency 246.5 to 269.2 ps (WC, median 257.2), router peak 15.8 GiB, 84 minutes, on commit `026fd90`, whose RTL and constraints are those of this revision. Its earlier runs on a 205 um die failed: the first in global route, and the second (earlier constraints) and third (current constraints) for want of memory near 24 GB in the detailed router (syn/README.rst) | `make pnr PNR_UNITS=das` |
| Layout of `gbf_rxd`, 8x8 build (`GBF_ARRAY_ROWS=8`), as the row of `gbf_reg` | routed, 0 violations, no negative slack | routed, 0 violations after five router iterations, setup 554.6 ps (WC) and 673.9 ps (BC), hold 32.5 ps (WC) and 9.2 ps (BC), 46,369 cells and 32 macros on a 210.3 um die, 1302 hold buffers (948 after the clock tree, 354 after global route), register clock latency 359.1 to 401.2 ps (WC, median 381.5), port reference 379.4 ps (WC) and 221.3 ps (BC), router peak 20.3 GiB, 51 minutes, first attempt under these constraints, on commit `ed3aaf4`, whose RTL of gbf_rxd and constraints are those of this revision | `make pnr PNR_UNITS=rxd` (8x8 array from syn/config.mk, run then with `GBF_ARRAY_ROWS=8`) |
| Layout of `gbf_txd`, 64-channel build, as the row of `gbf_reg` | routed, 0 violations, no negative slack | routed, 0 violations after seven router iterations, setup 525.7 ps (WC) and 664.9 ps (BC), hold 44.9 ps (WC) and 12.4 ps (BC), 58,100 cells and 2 macros on a 154.3 um die, 60 hold buffers (39 after the clock tree, 21 after global route), register clock latency 300.9 to 337.2 ps (WC, median 319.4), port reference 319.9 ps (WC) and 189.3 ps (BC), router peak 18.3 GiB, 48 minutes, first attempt under these constraints, on commit `f2524f5`, whose RTL of gbf_txd and constraints are those of this revision | `make pnr PNR_UNITS=txd` |
| Window safety, focal point emission (also with a point queue that fills), retry progress and the event order and IDs of retries | proved | proved, unbounded, every task in each of ten runs at `-j2` and ten at `-j8` on two cores, on commit `e162ffe`. The slowest task took 20 s at `-j2` and 59 s at `-j8` against the 600 s limit (doc/formal.rst). The sequencer harness has gained the read hold since, and the link receiver tasks were added. Every task of the current harnesses passed in the CI run on commit `dd23986` (Status), where `make formal` took 130 s on a loaded machine | `make formal` |
| In-flight write table (at most 16 bursts, no two writes of one block in flight, every accepted chunk written exactly once or killed after an error), drain after SLVERR or DECERR, fault queue (every record queued or counted lost exactly once, in order) | proved | proved, unbounded by k-induction, drain within 70 clocks, on commit `e162ffe`, whose `cmp` and `reg` harnesses are those of this revision (doc/formal.rst). The compounding engine's one read ID and read queue are checked by assertions in simulation only | `make formal` (`cmp.table`, `cmp.chunk`, `cmp.drain`, `reg.prove`) |
| Control outputs of the synthesized 64-channel top known after each reset release, from unknown values, under traffic, with the live view against the model (Icarus) | every valid, ready, last, interrupt and response bit 0 or 1 | all 139,070 checks pass in 6714 clocks (412 register writes and 551 reads answered, 21 write and 1 read bursts, 10 volume headers, 1468 pixels, 22 frame headers, 1347 pixels of the first plane after three core resets against the model), on the netlist of `make synth-top` on commit `8576402` (above), whose RTL is that of this revision except the mask read of gbf_hlth, with the testbench of that commit (Icarus build 77 s, run 1363 s) | `make gate` |
| Top-level `siri_1x64` on the synthesized 64-channel top (flat netlist, Verilator) | every voxel, header and record | match, on the same netlist of 464,134 cells, in the same `make gate` call (flat netlist 147 s, Verilator build 994 s, run 79 s, on six cores while the other two ran simulations) | `make gate` |
| Line and branch coverage of the shipped RTL over every test, per unit and in total | 90% each | 99.0% of lines and 98.0% of branches in total in the CI run on commit `dd23986`, lowest unit gbf_cmp with 96.6% and 92.5%, with 58 tests built without coverage (doc/test_plan.rst) | `make coverage` |
| Cover points of the test plan hit | all 57 | all 57, in the same run | `make coverage` |
| Mutants killed | every row killed or waived with a reason | 52 killed, 2 waived (m21, m28), none survived or undecided, in the CI run on commit `dd23986` (two cores, baseline 413 s of it). `make mutants` judges each run by its own test results and dv/mutants/waivers.tsv, not by the status column of dv/mutants/mutants.tsv, which still holds the verdicts of the full run on commit `3692c18` (`run.sh --update` was not run since), from before m02, m07 and m11 were rewritten | `make mutants` |
| Compounding protocol, two models, with one read ID for every compounding read | no error | no error (184,022 and 90,472 states), on commit `4060123`, whose models are those of this revision | `make model` |
| Refactors of dv/equiv/proofs.list (link queue onto gbf_fifo, compounding engine split, and the named-width sweeps of the transmit delay, live view, receive delay, compounding engine, sequencer and memory writer units) | equivalent | cpd, seq (all 5214 partitions by PDR, 4107 s), cmp (229 partitions), cmp_issue (73) and cmp_mrg (68) proved with the current method, every partition by PDR and each planted change caught. lnk and the eight other sweep proofs passed with the earlier method, in which eqy's `sat` strategy ran first and twice passed a planted change, and were not run again (doc/test_plan.rst). Each proof compares the two commits that dv/equiv/proofs.list names for it | `make equiv` |

Full-size synthesis per unit (`make synth`, 1024-channel build, slow corner,
cells and area including the macros and the buffers of the repair step). The
commit column names the commit that each unit was synthesized on, and the
RTL of every unit on those commits is that of this revision (syn/README.rst,
Full-size results):

| Unit | Cells | Area (um2) | Macros | Worst setup slack (ps) | Commit |
| --- | --- | --- | --- | --- | --- |
| gbf_lnk | 482514 | 66210.4 | 0 | 641.6 | `026fd90` |
| gbf_wgt | 633733 | 90821.8 | 32 | 655.6 | `026fd90` |
| gbf_win | 558737 | 636434.5 | 2048 | 645.5 | `026fd90` |
| gbf_txd | 63153 | 9480.1 | 2 | 548.1 | `026fd90` |
| gbf_rxd | 392987 | 267108.3 | 64 | 632.2 | `026fd90` |
| gbf_das | 466490 | 66729.4 | 0 | 114.9 | `026fd90` |
| gbf_env | 44724 | 5846.2 | 2 | 656.2 | `026fd90` |
| gbf_reg | 37214 | 5074.0 | 0 | 123.9 | `026fd90` |
| gbf_seq | 39835 | 5845.5 | 2 | 349.3 | `026fd90` |
| gbf_cmp | 44759 | 11475.8 | 22 | 529.7 | `026fd90` |
| gbf_hlth | 527765 | 127883.0 | 688 | 430.5 | `d18c842` |
| gbf_scv | 64486 | 44186.0 | 132 | 639.1 | `026fd90` |

## Known issues

| Item | Reason |
| --- | --- |
| Eleven top-level tests are outside CI | `siri_32x32` runs in `make test`. `compound_32x32`, `zone_32x32` and `lines64_32x32` (4 to 8 minutes of run time each), `link_lone_request_32x32`, `link_overrate_32x32` and `link_reset_word_32x32` (not shown to add no cover point) and the size sweep at 16x16 and at window depths 256 and 1024 (`siri_16x16`, `zone_16x16`, `compound_16x16`, `siri_8x8_d256`, `siri_8x8_d1024`, whose cases repeat those of the 1x64 and 8x8 builds) run with `make test-full` to keep CI within its time. On commit `8ed2dc5`, whose RTL is the earlier RTL (Status), `make test-full` held ten tests, `siri_32x32` and `lv_swap_1x64` among them, and all of them passed (about 14 minutes of wall time on eight cores). |
| Beamformed SNR of the sparsest focal points (`model_snr_target` fails) | On 16x16 focal points with fewer than 5% of the elements included (4 to 12 of 256, first nappes with F = 2), the SNR is 52.1 dB against 63 dB. `dv/model/snr_probe.py` shows that the rounding of the weighted samples to their 18 bits limits it: with exact weighted and window samples the class reaches 81.2 dB, and every other stage alone stays above 81 dB. The class's echo before renormalization is only about 530 LSB rms, so the renormalization scales its rounding error and its signal alike. The figure depends on the scene: over seeds 1 to 14 the worst 16x16 class ranges from 39.3 to 74.0 dB. Weighted and window samples of 22 bits would reach 63.6 dB or more on every seed and still fit two words with SECDED in a 64-bit window row, but the requirements fix the weighted sample at 18 bits. Every other class keeps 78 dB or more. |
| Port FIFO overflow | A payload word that reaches a full port FIFO is dropped, and its frame is erased with a wrong-length record (doc/interface.rst). `link_overflow_1x64` sends whole frames at twice the nominal link rate, so the FIFO of the only port must drop at least 34 payload words of each (a bound that the testbench works out from the 61 core clocks of the burst), and checks the records, the link counters, `LINK_FIFO_HWM` and the volumes. `link_overrate_1x64` and `link_overrate_32x32` send one frame of every port in each event from header to trailer at twice the rate, so the trailer reaches a full FIFO, and withhold the next frame. On 32x32 every one of the 16 ports overflows at once, but that test runs only in `make test-full`. The unit tests `lnk_first_full_*` and `lnk_last_full_*` make the first entry or the close of a frame find the FIFO full. `lnk_fifo_full_*` fill the FIFO to exactly its 32 words with a stimulus timed to within about one clock. |
| Test weaknesses found while shortening CI | The 58 top-level tests built without coverage (57 now) were chosen from the per-test coverage of a full run on commit `03f319c` (`dv/coverage/contribution.py`, doc/test_plan.rst). After the cases changed, the ten kept 1x64 and 8x8 tests were run again with coverage and still hit every point of that run, but the tests without coverage were not run again with it, and `make coverage` only warns, not fails, when the RTL, the cases, the testbench, the checkers or the case generator differ from those the selection was checked on, because a new selection needs a full run with coverage. The committed selection records the RTL digest alone, so until `contribution.py --record` runs again the warning names the other four as not recorded. The sequencer's event fetch change showed the cost of this: in the CI run on commit `657b8ba` two lines of gbf_seq_rec.v (the error address of a group table error) were hit only by `tbl_dbe_group_1x64`, which was built without coverage, so that test is built with coverage again. Another RTL change can leave other points to tests without coverage, and only a full run with coverage shows it. A unit test built with coverage draws different random stimulus from the same test built without it (23 unit test logs differ, for example `scv_cleared_8x8`), so the mutant runner, which builds without coverage, exercises other stimulus than `make test`. `scv_compound_1x64` is still built without coverage and listed as checked in dv/coverage/selection.txt, although its case gained a plane under random `m_axis_tready` and a second volume after the selection was made, so a point that only this case reaches would not be counted. `tbl_dbe_fetch_1x64` corrupts one event entry of a two-event SIRI volume, so the event fetch of compound and zone volumes meets no corrupted entry in a top-level test, and no test gives the group word that a corrupted entry names a single-bit error (`seq_dbe` and the checker rule `a_no_group_after_event_dbe` cover the fetch in the unit test). Stopping the test runner with SIGINT or SIGTERM ends its builds and runs, but a SIGHUP or a SIGKILL of the runner still leaves them behind. |
| Reset faults that the reset test does not catch | Of the 20 deliberate reset faults of dv/gate/reset_faults.tsv, planted in copies of the RTL of this revision (`dv/gate/reset_faults.sh`, syn/README.rst), the reset test catches 14, among them the stale live view planes of the scan converter's issue flag (`f15`) and the link receiver's frame flag (`f06`). Every fault gets the verdict that the table expects. `f03` and `f04` (the link FIFO pointers) are caught only because the pointer stays unknown from power-up, so the test does not show a stale pointer of known value after a later reset. The other six are handled outside the reset test. `f01` and `f02` (every reset synchronizer bypassed, and the write side of the link FIFO released without waiting for the read side) change only when a release takes effect, which a simulation without delays cannot show, and the reset structure check of `make elab` fails on both. `f07` (the link unit's event flag) and `f11` (the W beat index) are proved by miters to leave the ports unchanged after any reset (`make rstfault.f07` outside CI, and `make rstfault`). The miter of `f07` checks the core domain of gbf_lnk against any output of its link FIFOs, and that the link domain stays equal rests on reading the RTL. The miters of `f14` and `f16` did not close (undecided), so narrower proofs show instead that the planted register is written before it is read after every reset, and these rest on the places that read the register, which were found by reading the RTL. The test compares only the first pixels of the first plane after each core reset with the model (1343 on seed 1), because a whole plane does not fit its clock budget, and it checks only that `LINK_DROPPED` grows over a mid-frame link release, because the specification does not say how a trailer outside a frame counts. This version of the test passes on the RTL and has not been run on a netlist (`make gate`). |
| Literals and hand-written structures left | The control units of the sequencer and the compounding engine, gbf_txd, gbf_txd_gen, gbf_rxd, gbf_rxd_ap, gbf_scv_map, gbf_scv_plane and the checker gbf_txd_chk take their widths, fields and limits from the include files. The six files of the memory writer swept last (gbf_cmp, gbf_cmp_axi, gbf_cmp_cpd_issue, gbf_cmp_in, gbf_cmp_mrg and gbf_cmp_wr) are proved equivalent to their earlier text by eqy, and mutants m02, m07 and m11 were rewritten to the same faults on the new text. Literals left by choice in the swept files: the reciprocal table values of gbf_cmp_mrg (the specification's constants), the two-clock `cpd_ready` shift and the four-event lookup ring of gbf_cmp_in, the queue size of gbf_txd (`QUEUE_AW`), the multiply split points of gbf_scv_map, its three CORDIC guard bits and the specification's 16 arctangent values, the bank select width of gbf_scv_plane, the small offsets of the gbf_rxd index widths (`GBF_Q4_W + 1`), and the state, phase and counter encodings of the sequencer. gbf_txd_isqrt, gbf_txd_tbl, gbf_rxd_ref, gbf_scv, gbf_scv_cap and gbf_scv_interp were not swept. The extra-bank accumulator of gbf_das_rec is a hand-written saturating sum without reset, so the shared counter, which has one, would change it. The memory writer's input FIFO keeps its own pointers around a RAM macro (doc/wrappers.rst). The checker of the issue gate now takes the 4 L + 64 room rule from the same include file as the design. |
| Limits of the proofs | Planted faults (doc/formal.rst) showed that `txd.order` never fills the 32-entry point queue and that `seq.prove` does not state which event is fetched after a resolved event or which ID a retry carries. `txd.order_full` (33 points) and `seq.order` now prove these and fail on those faults, and the unit tests also catch them. The base case of `txd.order_full` runs 50 clocks and reaches a generator held by its credit but not a full queue (clock 62), so the rule against writing a full queue rests on the induction, and `txd.cover_full` shows that the full queue is reachable. `seq.order` takes the abort that may end a volume early from the sequencer's own abort request, and the retry proofs assume that the fault queue takes every sequencer record at once. The lemmas of the proofs are asserted in the proofs only, not in the checkers of the unit tests. |
| Gaps found by reading | gbf_cmp_cpd ignores an error that gbf_cmp_axi flags, which cannot happen today because the header, the only write gbf_cmp_axi issues during a compound volume, starts after the compounding engine is idle. An R beat that arrives with no compounding read outstanding is taken and dropped, and only a checker assertion flags it. The `cmp.*` proofs cover gbf_cmp_axi, which has no read channel, so the one-ARID rule and the read queue of the compounding engine are checked by assertions in simulation only. Five compounding unit tests never hold two same-ID reads due out of order, so they alone would not catch a memory that breaks same-ID order (`cmp_rate` and ten others do). The bound checkers gbf_hlth_chk, gbf_reg_chk and gbf_seq_chk check their reset rules from the first clock of every reset that starts with a falling edge, and skip the first clock only of a reset that is low from time zero. |
| Link reset edges | Each reset reaches the other clock domain of the link FIFOs on an edge of that domain's clock (doc/wrappers.rst). After `lnk_rst_n` rises, the write port of the link FIFOs opens two to three `lnk_clk` edges after their read side leaves reset, which comes two to three `clk` edges after the rise. By a count of edges, a frame that starts in the first `lnk_clk` cycle after the rise pushes its first entry with one `lnk_clk` edge to spare, so it could be lost when both synchronizers resolve an edge late in the worst phase (design review C25). A simulation has not shown it: on the synchronizer models of dv/tb/cdc, which let a change within 10% of a period before an edge resolve one edge late, `lnk_rst_release_cdc_1x64` loses none of 168 such frames on four seeds, and none with a window of 30%. With a window of the whole period, which gives latencies that no synchronizer has, `lnk_rst_release_cdc_period_1x64` loses 11 (fails, listed). The two-clock layout stand-in of `make pnr-standin` uses the current `gbf_afifo`, but takes the core reset into its `lnk_clk` logic through a `gbf_rst_sync`, the earlier reset structure of the high-water mark, and the lnk unit testbench binds the reset synchronizer checkers only in its late-edge file list (dv/unit/lnk/files_cdc.f). |
| Synchronizer models and the afifo testbench (`afifo_cdc` fails) | The late-edge models of dv/tb/cdc are checked against the wrappers only with the late edge off, and the sync2, rst_sync and rst_cross testbenches have no late-edge tests, because their reference models resolve on the first edge. `afifo_cdc` fails on `wr_level 0 below the occupancy 1`. The afifo testbench fails with the same message on the plain RTL with seeds 3 and 4 (not run in `make test`), where it was traced to its model of the occupancy: with `wr_clk` stopped through a read-side reset of a full FIFO, the model takes the `wr_full` of the full FIFO for the closed port and keeps a word written on the second `wr_clk` edge after the restart, which the design discards as documented. The failure on the models was not traced. |
| Control words of another type (`lnk_ctrl_in_frame_*`, `lnk_ctrl_inner_*` and `lnk_ctrl_trailer_16x16` fail) | Inside a frame a control word of another type takes the trailer's place, as the specification states, so a damaged header after a lost trailer also costs the good frame after it (design review C27). The other failing tests expect a frame to stay open across such a word (`lnk_ctrl_inner_*`) or a trailer outside a frame to open one (`lnk_ctrl_trailer_16x16`), which the specification does not do. |
| Frame closed behind a waiting close (not tested) | A close that finds the port FIFO full waits in a register of its own and goes to the FIFO ahead of every later entry, and every entry offered while it waits is refused. A frame that opens and closes while that close still waits has no entry in the FIFO, and its close is dropped too, so the core side never sees the frame and its slot goes to its deadline or to a gap unless the next frame carries it. This needs a frame of only a few words sent while the FIFO is full, for example a lone control word that the next header closes. The core side frees one FIFO entry per clock, so a close waits through such a frame only when about three link clocks fit in one core clock, well above the 680 MHz at most that doc/interface.rst allows for `lnk_clk`. The waiting close also takes the first entry that comes free, so an entry of the next frame offered in that clock is refused, and if it carries a payload word, that frame is erased with a wrong-length record although an entry came free. This second case needs no link clock above the limit. No test covers either case. |
| AXI error at the end of a volume (`axi_abort_reads_1x64` fails) | An AXI error that comes within a few clocks of the end of the last event of a volume is followed by one more transmit request, which the design aborts with no record as part of the aborted volume, while the testbench takes it for the first event of the next volume. The specification does not say to which volume such a request belongs (design review C26). Before the test stops on this, no window double-bit record appears in its 19 aborts, but `WIN_DBE_COUNT` and `WIN_SBE_COUNT`, which it reads only at the end, are not checked. |
| Trigger wait with a slow fault queue | In a run of `seq_retry` with other random stimulus (a changed model of the issued points, not the committed test), checker rule `a_trigger_wait_ends` failed in the phase with a one-clock trigger timeout and slowly taken records, with and without the read hold. By reading the RTL, the armed state waits for record room past `TRIG_TIMEOUT` with its timer held at one, which the rule does not allow for, and a trigger during that wait starts the event, which the specification does not allow (design review C29). The formal harness assumes that every record is taken at once, so it does not cover this case either. Neither the checker nor the RTL was changed. |
| Records dropped by design | A link port or the unexpected-trigger path that finds its previous record still waiting drops the new one and counts it (`REC_LOST_LNK`, `REC_LOST_SEQ`). Window double-bit errors of several banks are merged into one record with a count. Health records beyond four waiting are counted in `HLTH_LOST`. |
| Memory writer event ends | The last event of a volume still needs its last voxel or its abort, because no later voxel can end it and there is no timer by design. In a compound volume, an event ended by a later event's voxel drops its open chunks and writes a voxels-lost record (`cmp_lost_voxel_record`). A single-pass volume writes the voxels that came and no record, so its lost voxels are seen only as unwritten bytes. A probe (not in the suite) showed that voxels lagging more than four event starts behind miss the input stage's event lookup. None of these happens while the envelope unit delivers every voxel as specified. |
| Channel health limits | A port is not checked in an event in which 64 or more of its slots below the window were erased. The health unit maps onto 43 fakeregfile 32x46 macros per port (688 at 1024 channels) with most rows unused. |
| Live view line valid bits | One valid bit is kept per line, so where the tiles of two line groups overlap, the group whose header bit changed last decides the shared lines. A volume that completes in the very clock of the previous volume's last transfer is not tested at the top level (`lv_dropped_8x8` holds TREADY low instead), because the testbench cannot time that clock. |
| Full-size synthesis is per unit | `make synth` synthesizes and times each unit of the 1024-channel build on its own, because the whole design does not fit one machine. The paths between units are timed in the whole 64-channel top (`make synth-top`), not at full size. Hold and the clock and reset networks are not timed before placement. A plain `make synth` ran whole once, on commit `026fd90`, and failed on two units (results table). After the mend, gbf_hlth and gbf_das were synthesized alone with `bash syn/synth.sh --unit`, so the plain target has not been run whole on this revision. Its `make synth-top` part passed in that run, and `make synth-top` passed again on commit `0fcf985`, whose RTL is that of this revision. On two shared cores the target took 3.5 hours (2.8 for the units and 41 minutes for `make synth-top`), and gbf_wgt alone took 112 minutes of synthesis, close to the 7200 s limit of `SYNTH_FULL_LIMIT`. |
| Layout of `gbf_hlth` on the mended mask read (not finished) | The mask read of gbf_hlth was mended for the full-size build on commit `d18c842` (a select tree in place of a chain of 32 selects), which changes the 64-channel netlist a little. `make pnr PNR_UNITS=hlth PNR_CORES=6` on that commit did not finish: Its global route cleared its overflow in 12 extra iterations, the hold repair after it inserted 426 buffers (10 in the layout on `ed96c34`), and the incremental global route that follows that repair then ran on one thread for 102 minutes without output, until it was stopped at the end of the session, two hours into the flow. Its clock tree repair had inserted 5532 hold buffers, against 8148 on `ed96c34`, so the placement differs from that layout. The passing layout of `gbf_hlth` is therefore on the RTL before the mend, and whether the incremental route would have ended, and the layout passed, is not known. |
| Layouts of `gbf_scv` and `gbf_win` missed (`make pnr` fails) | The constraints of this revision (syn/README.rst, Constraints) give the nets between units budgets that add up to one period, take every input to change 2% of its clock period after the edge and bound the crossings between `clk` and `lnk_clk`. Under them the other ten units pass `make pnr` (results table, `gbf_hlth` on the RTL before its mask read was mended), and a plain `make pnr`, which lays out every unit, fails on these two, which it runs last. The layout of a unit does not time the wire between two units, and the budgets leave it no share of the period, except the 5% that the table error flags keep for the OR gates of `gbf_top`. The detailed router holds memory in proportion to the clips of a phase, so to the die area (syn/README.rst, Router memory). A rule fitted to the passing layouts gives about 26 GB for each of these two units, more than the 23.4 GiB of this machine, and their dies are set by their macros (68 and 128 `fakeregfile_128x64`, 247.5 and 314.3 um at 40% utilization), which already fill 52% and 61% of the core. `gbf_das` passed once its die was cut from 205 to 140 um, which its cells allowed and these macros do not. Allocator settings do not help (`MALLOC_ARENA_MAX=2` gave the same peak). Neither unit has a routed layout, so their best figures are from trials. `gbf_scv` passes its clock tree trial with 1026 hold buffers, but its global route keeps overflow (2266 units after two extra iterations on the trial tree) over its macro blocks. Most of it comes from the 4352 tie cells that the flow gives the macro write masks, which are placed a median of 47.5 um from their pins. With the masks on the write enable net, as an edit of the trial database, 16 units are left, but no flow setting that was tried clears it: macro halos of 3 and 4 um in x give two and four times the overflow, rows in the macro channels stop the power grid, and skipping the tie fanout repair halves it but moves the macros and leaves one unbuffered tie net of 5392 pins. Driving the write masks from the write enable in the shared RAM wrapper is the likely fix for the overflow, but it would not bring the router under the machine's memory, and every unit with these macros would have to be laid out again after it, so the RTL was not changed. `gbf_win` has a macro halo of 4 um in x, with which its clock tree step passes (1563 hold buffers, latest macro 36.5 ps after the latest register). At a placement density of 0.30, set in syn/config.mk, a global route probe without pin access cleared its overflow in 11 extra iterations (181 units after five), while 0.25 was worse than 0.60, so 0.30 may not be a safe margin. One detailed router at a time fits the machine (`gbf_rxd` peaked at 20.3 GiB), so `make pnr` lays out the units one after another. |
| Equivalence proofs left | `lnk`, `txd_gen`, `txd`, `scv_map`, `scv_plane`, `rxd`, `txd_margin`, `cpdwrite` and `cpdengine` passed only with the earlier method, in which eqy's `sat` strategy ran first, so their partitions that `sat` proved rest on it alone. `sat` passed two planted changes (`lnk_slot_erase` and `cmp_mrg_identity_op`), and at the pace of the sequencer proof the four largest of these proofs would take about 2.7 hours of one eqy job. The sequencer and memory writer sweeps and the compounding engine split are proved with the current method (doc/test_plan.rst). A planted change that reaches only a partition without a register cannot be proved from reset, so `dv/equiv/run.sh` never counts it as found. |
| Mutants | The table holds 54 rows: m01 to m30 (m29 did not build), m31 to m54, four per unit for gbf_rxd, gbf_wgt, gbf_win, gbf_seq, gbf_hlth and gbf_scv (m37 and m38 did not build and left the table), and m55 to m57 on the close that the link receiver sends again and the first flag it keeps. m55 (an entry that arrives while a close waits is not held back), m56 (a close that lost its payload word is not judged wrong length) and m57 (a refused first entry with a payload word loses its first flag) survive the five earlier unit tests of gbf_lnk, so `lnk_first_full_1x64` and `lnk_last_full_1x64` were added to its mutant tests, which kill all three (m55 and m57 by `lnk_first_full_1x64`, m56 by `lnk_last_full_1x64`). m21 and m28 survive as waived, because both change only the value an AXI4 payload holds while its valid is low. The waiver rests on reading the code. eqy, run on gbf_cmp_axi against its mutated copy with the AXI4 payloads masked by their valid, did not prove either row: it compares the two designs from arbitrary states of the registers it matches, not from reset, and each mutant differs from the original in exactly one register's reset value, so that register's partition fails in its first step. m34, which sets the first valid flag of the aperture element walk on a pitch restart, is killed only by `rxd_pitch_16x16`, which changes the pitch in the clock in which the walk reaches its last element. Each test of a mutant runs to a cycle watchdog of twice its own baseline clocks plus 10,000, so a mutant that gives the right results in more than twice the clocks is killed too, and a kill by that watchdog can hide an earlier error message (m43 now ends on the watchdog of `seq_compound` after its first error at clock 13,227). |
