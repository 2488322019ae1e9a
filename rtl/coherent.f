+incdir+rtl/include
rtl/coherent/bw_coherent_cordic.v
rtl/coherent/bw_coherent_tracker.v
rtl/coherent/bw_coherent_product.v
rtl/coherent/bw_coherent_reference.v
rtl/coherent/bw_coherent_detector.v
rtl/coherent/bw_coherent_slot.v
rtl/coherent/bw_coherent_drain.v
rtl/coherent/bw_coherent.v
