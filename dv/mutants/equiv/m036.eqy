# Equivalence of mutant m036 with the unchanged RTL at RADIX 4. The mutated
# copy is made by make mutants in build/mutants/m036/tree.
[gold]
read_verilog -lib syn/fakeram7_blackbox.v
read_verilog -sv -I rtl/include rtl/units/sxb_csr_stats.v 
chparam -set RADIX 4 sxb_csr_stats
prep -top sxb_csr_stats

[gate]
read_verilog -lib syn/fakeram7_blackbox.v
read_verilog -sv -I rtl/include build/mutants/m036/tree/rtl/units/sxb_csr_stats.v 
chparam -set RADIX 4 sxb_csr_stats
prep -top sxb_csr_stats

[strategy simple]
use sat
depth 3
