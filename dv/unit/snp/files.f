rtl/dh_pkg.sv
rtl/dh_snp.sv
rtl/dh_snp_chk.sv
dv/unit/snp/lint.vlt
dv/unit/snp/tb_snp.sv
