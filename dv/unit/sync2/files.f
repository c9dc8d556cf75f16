+incdir+rtl/include
rtl/common/gbf_sync2.v
dv/unit/sync2/tb_sync2.sv
