+incdir+dv/tb
dv/tb/nk_tb_pkg.sv
dv/tb/nk_tb_axi_dram.sv
dv/tb/nk_tb_port_chk.sv
dv/tb/nk_tb_retire_mon.sv
dv/tb/nk_tb_bank_mon.sv
dv/tb/nk_tb_vlsu_mon.sv
dv/tb/nk_tb_backdoor.sv
dv/tb/nk_tb_bind.sv
dv/tb/nk_tb_top.sv
