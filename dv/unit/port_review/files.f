rtl/dh_pkg.sv
rtl/dh_port_pkg.sv
rtl/dh_ram_1r1w.sv
rtl/dh_rst_sync.sv
rtl/dh_port_rd.sv
rtl/dh_port_wr.sv
rtl/dh_port_link.sv
rtl/dh_port_slot.sv
rtl/dh_port_pick.sv
rtl/dh_port_table.sv
rtl/dh_port_rsp.sv
rtl/dh_port.sv
rtl/dh_port_chk.sv
dv/unit/port_review/lint.vlt
dv/unit/port_review/tb_port_review.sv
