# cpu 167
[options]
mode bmc
depth 17

[engines]
abc bmc3

[script]
read_slang -I . --blackboxed-module fakeram7_64x256 -G MULTICAST=0 --top sxb_voq_fv sxb_voq_fv.sv sxb_secded_ideal.sv sxb_ram_sp.v fakeram7_64x256.sv sxb_voq_read.v sxb_voq_queue.v sxb_voq_ecc.v sxb_voq_links.v sxb_voq_mc.v sxb_voq.v
hierarchy -top sxb_voq_fv
cutpoint -blackbox
prep -top sxb_voq_fv
flatten
memory_map
opt -full
techmap
opt -fast
setundef -anyseq
select -set keep c:a_read_count c:a_read_phase c:a_deq_unicast c:a_free_pend_phase c:a_pkt_state c:a_never_used_range c:a_flush_port_off c:a_accept_enabled c:a_drain_quiet c:a_ready c:a_tile_pending c:a_no_broken c:*a_mc_idle c:a_len_slot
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
