// Lint waivers of the delay testbenches
`verilator_config

// With eight or more table RAM wrappers elaborated, as the 16 reference lanes
// of gbf_rxd are, the 5.052 release reports the SECDED functions of the include
// file as hiding themselves. Both names are the same declaration.
lint_off -rule VARHIDDEN -file "*rtl/include/gbf_secded.vh" -match "*"
