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

FEATURES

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

RESULTS

## Known issues

KNOWN
