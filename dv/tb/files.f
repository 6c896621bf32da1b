dv/tb/bdn_tb_axi_if.sv
dv/tb/bdn_tb_apb_if.sv
dv/tb/bdn_tb_reset_if.sv
dv/tb/bdn_tb_pkg.sv
dv/tb/checkers/bdn_tb_axi_check.sv
dv/tb/checkers/bdn_tb_apb_check.sv
dv/tb/checkers/bdn_tb_cover.sv
dv/tb/checkers/bdn_tb_cover_write.sv
dv/tb/checkers/bdn_tb_cover_codec.sv
dv/tb/checkers/bdn_tb_cover_fill_end.sv
dv/tb/checkers/bdn_tb_port_bind.sv
dv/tb/checkers/bdn_tb_bind.sv
dv/tb/bdn_tb_ring_flip.sv
dv/tb/bdn_tb_ring_sweep.sv
dv/tb/bdn_tb_top.sv
