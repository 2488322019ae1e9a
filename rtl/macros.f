rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_64x256.v
rtl/common/macros/fakeram7_2048x39.v
rtl/common/macros/fakeram7_256x32.v
