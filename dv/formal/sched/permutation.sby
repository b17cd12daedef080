# cpu 147
[options]
mode bmc
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SXB_FV_KEYS -D SXB_FV_MATCH -D SXB_FV_PERMUTATION -D SXB_FV_FLUSH -f rtl/sxb_sched.f dv/tb/tb_sched_core.sv dv/formal/sched/sxb_sched_fv.sv --top sxb_sched_fv
prep -top sxb_sched_fv
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl ../../../rtl
dv/tb/tb_sched_core.sv ../../tb/tb_sched_core.sv
dv/formal/sched/sxb_sched_fv.sv sxb_sched_fv.sv
