rtl/dh_pkg.sv
rtl/dh_arb_pkg.sv
rtl/dh_arb_credit.sv
rtl/dh_arb_req.sv
rtl/dh_arb_rotate.sv
rtl/dh_arb_wrr.sv
rtl/dh_arb_bank.sv
rtl/dh_arb.sv
rtl/dh_arb_chk.sv
rtl/dh_arb_bank_chk.sv
rtl/dh_arb_req_chk.sv
dv/unit/arb_snoop_line/lint.vlt
dv/unit/arb_common/tb_arb_if.sv
dv/unit/arb_common/tb_arb_harness.sv
dv/unit/arb_snoop_line/tb_arb_snoop_line.sv
