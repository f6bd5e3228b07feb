rtl/macros/fakeram7_64x256.v
