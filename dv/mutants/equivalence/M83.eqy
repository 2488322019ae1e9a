# M83, limit of the reference shift, < changed to <=

[gold]
read_slang --top bw_coherent_reference -Igold/rtl/include gold/rtl/common/bw_sum.v gold/rtl/coherent/bw_coherent_reference.v
prep -flatten -top bw_coherent_reference
memory_map

[gate]
read_slang --top bw_coherent_reference -Igate/rtl/include gate/rtl/common/bw_sum.v gate/rtl/coherent/bw_coherent_reference.v
prep -flatten -top bw_coherent_reference
memory_map

# Keep the bits of each signal in one partition
[collect bw_coherent_reference]
join *

[strategy induction]
use sby
engine smtbmc
depth 1

[strategy pdr]
use sby
engine abc pdr
