+incdir+rtl/include
dv/unit/wgt/waivers.vlt
rtl/common/gbf_secded_enc.v
rtl/common/gbf_secded_dec.v
rtl/common/gbf_ram_1p.v
rtl/common/gbf_tbl_ram.v
rtl/wgt/gbf_wgt_port.v
rtl/wgt/gbf_wgt.v
dv/checkers/gbf_tbl_ram_checker.sv
dv/checkers/gbf_wgt_chk.sv
dv/unit/wgt/tb_wgt.sv
