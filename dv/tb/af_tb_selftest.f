+incdir+dv/tb
dv/tb/af_tb_pkg.sv
dv/tb/af_tb_rx_lane.sv
dv/tb/af_tb_loopback.sv
dv/tb/af_tb_top.sv
