+incdir+rtl/include
+incdir+rtl/null
rtl/null/bw_null_tables.v
rtl/null/bw_null_pivot.v
rtl/null/bw_null_mac.v
rtl/null/bw_null_scale.v
rtl/null/bw_null_engine.v
rtl/null/bw_null_control.v
rtl/null/bw_null_write.v
rtl/null/bw_null.v
