+incdir+dv/tb
dv/tb/rfl_tb_if.sv
dv/tb/rfl_tb_port_sva.sv
dv/tb/rfl_tb_pkg.sv
dv/tb/rfl_tb_timing_probe.sv
dv/tb/rfl_tb_mark_probe.sv
dv/tb/rfl_tb_gain_probe.sv
dv/tb/rfl_tb_fir_check.sv
dv/tb/rfl_tb_top.sv
