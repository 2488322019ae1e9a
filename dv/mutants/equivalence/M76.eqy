# M76, response ID outside the channels, its register held at 0

# The harness answers only with the IDs 0 to 4 that the master issues, so
# the register that marks any other ID is 0 on both sides
[gold]
read_slang --top bw_dma_axi_harness -Igold/rtl/include gold/rtl/dma/bw_dma_axi.v gold/dv/mutants/equivalence/bw_dma_axi_harness.sv
prep -flatten -top bw_dma_axi_harness
memory_map

[gate]
read_slang --top bw_dma_axi_harness -Igate/rtl/include gate/rtl/dma/bw_dma_axi.v gate/dv/mutants/equivalence/bw_dma_axi_harness.sv
prep -flatten -top bw_dma_axi_harness
memory_map

# Match the registers and the ports only. The response ID is then no match
# point, so the partition of the register that marks it starts at the
# harness input and keeps its constraint. With the ID matched, that
# partition is not equal.
[match bw_dma_axi_harness]
gold-nomatch m_axi_bid
gold-nomatch /u_axi\.(?!.*(_reg|_reg\[\d+\]|_mem\[\d+\])$).*/

# Keep the bits of each register in one partition
[collect bw_dma_axi_harness]
join *

[strategy induction]
use sby
engine smtbmc
depth 1

[strategy pdr]
use sby
engine abc pdr
