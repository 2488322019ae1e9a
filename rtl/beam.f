+incdir+rtl/include
rtl/beam/bw_beam_codebook.v
rtl/beam/bw_beam_sets.v
rtl/beam/bw_beam_loader.v
rtl/beam/bw_beam_weights.v
rtl/beam/bw_beam_slot.v
rtl/beam/bw_beam.v
