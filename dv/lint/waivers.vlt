// Lint waivers
`verilator_config

// Include files declare parameters for every unit, and each module uses a few.
// Keep -match, because without it Verilator 5.052 waives only the first module that includes the file.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// A gbf_rst_cross takes the reset of the other clock domain on srst_n, so that it asserts on an edge of its own clock.
// Each such reset net is therefore both an asynchronous reset in its own domain and the D input of that synchronizer.
// The warning is reported where the net is declared, which is the testbench for lnk_rst_n in the top-level tests.
lint_off -rule SYNCASYNCNET -file "*rtl/common/gbf_rst_cross.v" -match "*_rst_sync.stable'"
lint_off -rule SYNCASYNCNET -file "*rtl/common/gbf_rst_sync.v" -match "*.u_core_rst_sync.stable'"
lint_off -rule SYNCASYNCNET -file "*rtl/top/gbf_top.v" -match "*'lnk_rst_n'"
lint_off -rule SYNCASYNCNET -file "*dv/tb/tb_top.sv" -match "*'tb_top.lnk_rst_n'"
