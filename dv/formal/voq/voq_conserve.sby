# cpu 346
[options]
mode bmc
depth 15

[engines]
abc bmc3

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
select -set keep c:a_conserve c:a_chain_cells c:a_queue_cells c:a_mc_packets c:a_deq_queued c:a_flush_cells c:a_flush_report c:a_flush_bound c:a_len_slot c:a_mc_deq_lane
chformal -assert -remove c:a_* c:*.a_* %u @keep %d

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
