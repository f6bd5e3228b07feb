dv/gate/tb_xstart.sv
