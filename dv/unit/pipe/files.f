rtl/dh_pkg.sv
rtl/dh_arb_pkg.sv
rtl/dh_ram_1r1w.sv
rtl/dh_arb_credit.sv
rtl/dh_arb_req.sv
rtl/dh_arb_rotate.sv
rtl/dh_arb_wrr.sv
rtl/dh_arb_bank.sv
rtl/dh_arb.sv
rtl/dh_tag_plru.sv
rtl/dh_tag_decide.sv
rtl/dh_tag_bank.sv
rtl/dh_tag.sv
rtl/dh_arb_chk.sv
rtl/dh_arb_bank_chk.sv
rtl/dh_arb_req_chk.sv
rtl/dh_tag_chk.sv
dv/unit/pipe/tb_pipe.sv
