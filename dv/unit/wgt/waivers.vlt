// Lint waivers of the weighting testbench
`verilator_config

// gbf_tbl_ram and the SECDED decoder inside it both include the SECDED functions. Once the
// decoder is inlined, the tool reports the inner copy as hiding the outer one.
lint_off -rule VARHIDDEN -file "*rtl/include/gbf_secded.vh" -match "*"
