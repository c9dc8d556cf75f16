// Lint waivers
`verilator_config

// Include files declare parameters for every unit, and each module uses a few.
// Keep -match, because without it Verilator 5.052 waives only the first module that includes the file.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"
