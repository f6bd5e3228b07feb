+incdir+rtl/include
rtl/macros/fakeram7_64x256.v
rtl/lib/imt_ram_sp.v
rtl/imt_out.v
dv/checkers/imt_chk_pkg.sv
dv/checkers/imt_out_checker.sv
dv/units/out/tb_out.sv
