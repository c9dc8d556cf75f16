# Gabardine-BF

Gabardine-BF is a volumetric ultrasound receive beamformer for 32x32 matrix
probes, written in Verilog-2005. It takes 14-bit echoes from 16 link ports,
weights them, keeps a sliding window per channel, forms one 1024-channel focal
point per clock by delay-and-sum with steering-based delays, demodulates and
log-compresses each line, and writes volumes to external memory over AXI4.

```
 lnk_clk | clk
 PHY x16 -> gbf_lnk -> gbf_wgt -> gbf_win (banks) <- gbf_rxd <- gbf_txd
               |                     |   commit, erasure      ^
               v                     v                        |
            (gbf_hlth) --mask---> gbf_das -> gbf_env -> gbf_cmp -> AXI4 master
                                               |           |
 AXI4-Lite -> gbf_reg (tables, faults, irq)    |           v
                 gbf_seq (events, trigger, retry)      (gbf_scv) -> AXI4-Stream
```

Units in parentheses are not built yet.

## Documents

| Document | Contents |
| --- | --- |
| doc/interface.rst | Ports, registers, tables, frame format, arithmetic of the datapath, memory layout, fault records, resets |
| doc/design.rst | How the units are split and how they talk to each other |
| doc/wrappers.rst | RAM, SECDED, synchronizer and FIFO wrappers |
| doc/compounding_protocol.rst | The compounding read-modify-write protocol and its model checking |
| doc/design_review.rst | Review findings, their fixes and the tests that cover them |
| sw/gbf_regs.h | Register header for software, generated from rtl/include/gbf_regs.vh |

## Features that work today

- Link ports: header parsing, CRC-32, stripping of header and trailer on the
  link side, one asynchronous FIFO per port, the expected-slot rule, absolute
  frame deadlines, erasure of failed, missing and late slots, deskew by sample
  index, per-port counters and fault records.
- Weighting by a 16-bit apodization per element and a time-gain table, with
  rounding and saturation to 18 bits.
- The window: one SECDED-protected bank per channel of depth 256, 512 or 1024,
  an erasure map indexed by slot modulo 2D/16, window safety with overrun
  detection, and the commit pointer.
- Transmit delays computed exactly with a pipelined square root for
  diverging-wave, zone and compound origins, and the focal point issue gate.
- Steering-based receive delays for every element in every clock, with the
  quadrant-symmetric reference table prefetched 16 entries per clock into
  three row buffers, the window check and the constant f-number aperture.
- Delay-and-sum with SECDED correction, the include mask, a pipelined adder
  tree and gain renormalization by included apodization weight.
- Envelope detection by programmable I and Q FIRs along each line, log
  compression from the leading one, gain, offset and the end-of-event flush.
- The memory writer: brick placement, full 256-byte bursts, the in-flight
  write table, the volume header, SIRI, zone and compound volumes with the
  average excluding the brightest, maximum and minimum operators, and the
  abort and drain on SLVERR or DECERR.
- The sequencer: event lists, line groups, SIRI, zone and compound pass
  loops, the transmit request, trigger and event watchdogs, two retries with
  new event IDs, invalid line groups, configuration checks, and the stop on
  a table double-bit error.
- The register file: AXI4-Lite with backpressure, shadow registers with a
  commit bit, table loading with a CRC check, SECDED on every table, a
  32-entry fault queue and interrupts.

## Build and test

You need Verilator 5.052, slang, Yosys 0.69 with read_slang and Python 3.11.
The test command is:

```
make ci
```

It runs `make lint` (Verilator -Wall and slang on the 1024-channel and the
64-channel builds), `make test` (every test in dv/tests.list), `make elab`
(Yosys elaboration checks) and `make mutants` (the mutation table in
dv/mutants/). `bash .ci/run` installs NumPy and SciPy into build/pydeps and
then runs `make ci`. Other targets:

| Command | What it does |
| --- | --- |
| `make test TESTS=a,b` | Runs the named tests only |
| `make model` | Model-checks the compounding protocol with Rumur (outside CI) |
| `bash dv/mutants/draw.sh` | Draws mutant lines into dv/mutants/mutants.tsv (rows are only ever added) |

The 64-channel build is `+define+GBF_ARRAY_ROWS=1 +define+GBF_ARRAY_COLS=64`,
and the window depth is set with `GBF_WIN_DEPTH`.

## Measured results

Each figure was printed by the test or target named beside it. Timing comes
from synthesis alone, without placement.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Steering-based indices within one sample of the exact index beyond 2 cm (32x32, full sector) | at least 95% | 98.28% | `make test` (`model_index_target`) |
| Beamformed SNR against the double-precision sum with the same indices | at least 60 dB | 68.7 dB (1x64), 75.4 dB (16x16) | `make test` (`model_snr_target`) |
| Log output within one code | 99.9% of voxels | 100% (1x64), 99.998% (16x16) | `make test` (`model_snr_target`) |
| Beamformer busy on budgeted cycles, 128 lines and 400 nappes | at least 95% | 100% | `make test` (`busy_1x64`) |
| Window overruns in a 32-event volume with 50% AXI backpressure | none | none | `make test` (`overrun_1x64`) |
| Fault record latency (CRC, gap, index, stale ID, lost and unexpected trigger, SLVERR) | 64 clocks | 9 to 26 clocks | `make test` (`faults_1x64`, `axi_slverr_1x64`) |
| Row wait per nappe with 16 lines per group | 4 clocks | 0 clocks | `make test` (`rxd_l16_16x16`, `rxd_l16_32x32`) |
| Near-field gain error with a Hann apodization, 32x32, F = 2 | none | 0.006 dB (10.76 dB if renormalized by count) | `make test` (`das_hann_32x32`) |
| Worst setup slack of each unit, 64-channel build, ASAP7 slow corner, 3.125 ns | 0 ps or more | 990 ps (gbf_env) to 1818 ps (gbf_das) | `make synth-units` |
| Window safety, focal point emission, retry progress | proved | proved, unbounded | `make formal` |
| Compounding protocol, two models | no error | no error (256,542 and 90,472 states) | `make model` |

## Known issues

| Item | Reason |
| --- | --- |
| Channel health (gbf_hlth) not built | The health mask input of the delay-and-sum unit is tied to zero. The rule that a port's channels are not checked in an event with an erased slot is in the specification, and its test is planned. |
| Scan conversion (gbf_scv) not built | `m_axis_tvalid` is held low. The rule that invalid lines are drawn as zero is in the specification, and its test is planned. |
| No top-level test of a table double-bit error with a reload | The unit tests cover the stop, the record and the restart; the top-level test with a bit-for-bit volume after the reload is not written. |
| `make synth` (full size with macros), `make pnr` and `make coverage` do not exist yet | Timing so far is from synthesis of each unit of the 64-channel build without placement or hold checks. The 1024-channel build has been linted and elaborated but not synthesized. |
| The range check does not test the compound operator or `ENV_SHIFT` | The sequencer has no input for these two fields. |
| Compound first and middle passes accept about 0.8 voxel per clock | Each voxel reads the chunk buffer and the W beats share its read port; backpressure through `cmp_room` absorbs it, and no overrun was seen. |
| A compound volume whose last voxel never arrives does not end | The single-pass path gives up after 4,096 quiet clocks; the compounding engine has no such timeout. |
| Window double-bit records can exceed 64 clocks | Records of one focal point are queued one per clock, and a bank whose first error comes while a batch waits is recorded at its next uncorrectable read. Measured worst latency is 13 clocks. |
| Table error counts can be low | When several table copies or lanes report in the same clock, one error is counted. A corrected apodization word is written back only in a clock without a link word, which can be after the event. |
| SNR margin in the near field | On focal points with part of the aperture included, the model measures about 61 dB (1x64) and 60 dB (16x16) against the 60 dB target, because the included weight is cut to 10 bits before the reciprocal ROM. |
| Line groups of one or two lines | A single nappe can wait up to QUAD/16 + 7 - 2L clocks for its row. |
| Sequencer records | Its four-entry record buffer can drop a record, uncounted, only if unexpected triggers come in nearly every clock. |
| Window bank hold register | The fakeregfile macros turn out to have a write mask, so the hold register for the even sample is not needed; it is kept and costs area. |
| Mutants | Of the 30 drawn lines, one did not build and left the table. In the last run before this landing 26 were killed (two of them by checker assertions added for the survivors m09 and m25), and m21 and m28 survive as waived: both change only the value an AXI4 payload holds while its valid is low. `make mutants` gives the current table. |
