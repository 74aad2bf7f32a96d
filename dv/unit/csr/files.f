rtl/dh_pkg.sv
rtl/dh_csr_counters.sv
rtl/dh_csr_flush.sv
rtl/dh_csr.sv
rtl/dh_csr_chk.sv
dv/unit/csr/tb_csr.sv
