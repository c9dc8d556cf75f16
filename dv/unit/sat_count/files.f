+incdir+rtl/include
rtl/common/gbf_sat_count.v
dv/unit/sat_count/tb_sat_count.sv
