[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I . -D GBF_ARRAY_ROWS=1 -D GBF_ARRAY_COLS=64 gbf_ram_1r1w.v gbf_ram_1r1w_macro.v gbf_sat_count.v gbf_reg_fault.v gbf_reg_fault_formal.sv --top gbf_reg_fault_formal
prep -top gbf_reg_fault_formal
# Free queue RAM data, real pointer timing
cutpoint gbf_reg_fault_formal/w:u_fault.reg_head
opt_clean

[files]
../../../rtl/include/gbf_build.vh
../../../rtl/include/gbf_params.vh
../../../rtl/include/gbf_formats.vh
../../../rtl/include/gbf_faults.vh
../../../rtl/include/gbf_regs.vh
../../../rtl/common/gbf_ram_1r1w.v
../../../rtl/common/gbf_ram_1r1w_macro.v
../../../rtl/common/gbf_sat_count.v
../../../rtl/reg/gbf_reg_fault.v
gbf_reg_fault_formal.sv
