rtl/coherent/bw_coherent_tracker_checker.sv
rtl/coherent/bw_coherent_slot_checker.sv
rtl/coherent/bw_coherent_checker.sv
rtl/coherent/bw_coherent_slot_proof_checker.sv
rtl/coherent/bw_coherent_detector_checker.sv
rtl/coherent/bw_coherent_reference_checker.sv
rtl/coherent/bw_coherent_cordic_checker.sv
