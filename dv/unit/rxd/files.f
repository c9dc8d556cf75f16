+incdir+rtl/include
+incdir+dv/unit/rxd
dv/unit/rxd/waivers.vlt
rtl/common/gbf_secded_enc.v
rtl/common/gbf_secded_dec.v
rtl/common/gbf_ram_1p.v
rtl/common/gbf_ram_1p_macro.v
rtl/common/gbf_tbl_ram.v
rtl/common/gbf_fifo.v
rtl/txd/gbf_txd_isqrt.v
rtl/txd/gbf_txd_tbl.v
rtl/txd/gbf_txd_gen.v
rtl/txd/gbf_txd.v
rtl/rxd/gbf_rxd_ref.v
rtl/rxd/gbf_rxd_ap.v
rtl/rxd/gbf_rxd.v
dv/checkers/gbf_tbl_ram_checker.sv
dv/checkers/gbf_fifo_checker.sv
dv/checkers/gbf_txd_chk.sv
dv/checkers/gbf_rxd_chk.sv
dv/unit/rxd/tb_rxd.sv
