+incdir+rtl/include
+incdir+dv/crx/model
rtl/imt_crx_pilot_lane.v
rtl/imt_crx_pilot_sync.v
rtl/imt_crx_pilot_track.v
rtl/imt_crx_pilot.v
dv/checkers/imt_chk_pkg.sv
dv/crx/checkers/imt_crx_pilot_checker.sv
dv/crx/model/imt_crx_model_pkg.sv
dv/crx/units/pilot/tb_crx_pilot_model.sv
