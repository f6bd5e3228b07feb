+incdir+rtl/include
rtl/imt_siso_merge.v
rtl/imt_siso_lrp.v
rtl/imt_siso_cand.v
rtl/imt_siso_ext.v
rtl/imt_siso_lane.v
