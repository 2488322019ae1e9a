+incdir+rtl/include
+incdir+rtl/xform
rtl/xform/bw_xform_saturate.v
rtl/xform/bw_xform_quantize.v
rtl/xform/bw_xform_butterfly.v
rtl/xform/bw_xform_delay.v
rtl/xform/bw_xform_stage.v
rtl/xform/bw_xform_twiddle.v
rtl/xform/bw_xform_rotate.v
