rtl/dh_pkg.sv
rtl/dh_port_pkg.sv
rtl/dh_ram_1r1w.sv
rtl/dh_port_rd.sv
rtl/dh_port_wr.sv
rtl/dh_port_link.sv
rtl/dh_port_slot.sv
rtl/dh_port_pick.sv
rtl/dh_port_table.sv
rtl/dh_port_rsp.sv
rtl/dh_port.sv
rtl/dh_port_chk.sv
dv/unit/port/lint.vlt
dv/unit/port/tb_port_pkg.sv
dv/unit/port/tb_port.sv
