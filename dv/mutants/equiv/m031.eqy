# Equivalence of mutant m031 with the unchanged RTL at RADIX 4. The mutated
# copy is made by make mutants in build/mutants/m031/tree.
[gold]
read_verilog -lib syn/fakeram7_blackbox.v
read_verilog -sv -I rtl/include rtl/units/sxb_csr.v rtl/units/sxb_csr_stats.v rtl/units/sxb_csr_grp.v rtl/common/sxb_ram_sp.v
chparam -set RADIX 4 sxb_csr
prep -top sxb_csr

[gate]
read_verilog -lib syn/fakeram7_blackbox.v
read_verilog -sv -I rtl/include build/mutants/m031/tree/rtl/units/sxb_csr.v rtl/units/sxb_csr_stats.v rtl/units/sxb_csr_grp.v rtl/common/sxb_ram_sp.v
chparam -set RADIX 4 sxb_csr
prep -top sxb_csr

[strategy simple]
use sat
depth 3
