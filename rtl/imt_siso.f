-f rtl/imt_siso_lane.f
rtl/imt_siso.v
