-f rtl/imt_top.f
