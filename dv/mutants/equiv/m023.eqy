# Equivalence of mutant m023 with the unchanged RTL at RADIX 4. The mutated
# copy is made by make mutants in build/mutants/m023/tree.
[gold]
read_verilog -lib syn/fakeram7_blackbox.v
read_verilog -sv -I rtl/include rtl/units/sxb_voq.v rtl/units/sxb_voq_links.v rtl/units/sxb_voq_queue.v rtl/units/sxb_voq_ecc.v rtl/units/sxb_voq_read.v rtl/units/sxb_voq_mc.v rtl/common/sxb_ram_sp.v rtl/common/sxb_secded_enc.v rtl/common/sxb_secded_dec.v
chparam -set RADIX 4 sxb_voq
prep -top sxb_voq

[gate]
read_verilog -lib syn/fakeram7_blackbox.v
read_verilog -sv -I rtl/include build/mutants/m023/tree/rtl/units/sxb_voq.v rtl/units/sxb_voq_links.v rtl/units/sxb_voq_queue.v rtl/units/sxb_voq_ecc.v rtl/units/sxb_voq_read.v rtl/units/sxb_voq_mc.v rtl/common/sxb_ram_sp.v rtl/common/sxb_secded_enc.v rtl/common/sxb_secded_dec.v
chparam -set RADIX 4 sxb_voq
prep -top sxb_voq

[strategy simple]
use sat
depth 3
