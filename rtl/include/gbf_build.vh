// Build parameters
`ifndef GBF_BUILD_VH
`define GBF_BUILD_VH

`ifndef GBF_ARRAY_ROWS
`define GBF_ARRAY_ROWS 32
`endif
`ifndef GBF_ARRAY_COLS
`define GBF_ARRAY_COLS 32
`endif
`ifndef GBF_WIN_DEPTH
`define GBF_WIN_DEPTH 512
`endif

// Sizes usable in port declarations
`define GBF_N_CH (`GBF_ARRAY_ROWS * `GBF_ARRAY_COLS)
`define GBF_PORTS (`GBF_N_CH / 64)
`define GBF_D_W ($clog2(`GBF_WIN_DEPTH))

`endif
