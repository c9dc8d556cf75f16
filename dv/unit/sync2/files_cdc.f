+incdir+rtl/include
dv/tb/cdc/gbf_cdc_pkg.sv
dv/tb/cdc/gbf_sync2.sv
dv/unit/sync2/tb_sync2.sv
