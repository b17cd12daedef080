# cpu 50
[options]
mode cover
depth 20

[engines]
smtbmc yices

[script]
read_slang -I . --blackboxed-module fakeram7_64x256 --top sxb_voq_fv sxb_voq_fv.sv sxb_secded_ideal.sv sxb_ram_sp.v fakeram7_64x256.sv sxb_voq_read.v sxb_voq_queue.v sxb_voq_ecc.v sxb_voq_links.v sxb_voq_mc.v sxb_voq.v
hierarchy -top sxb_voq_fv
cutpoint -blackbox
prep -top sxb_voq_fv
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
sxb_voq_fv.sv
sxb_secded_ideal.sv
../../../rtl/include/sxb_consts.vh
../../../rtl/include/sxb_defs.vh
../../../rtl/common/sxb_ram_sp.v
../../../dv/models/fakeram7_64x256.sv
../../../dv/models/sxb_fakeram_body.svh
../../../rtl/units/sxb_voq_read.v
../../../rtl/units/sxb_voq_queue.v
../../../rtl/units/sxb_voq_ecc.v
../../../rtl/units/sxb_voq_links.v
../../../rtl/units/sxb_voq_mc.v
../../../rtl/units/sxb_voq.v
