+incdir+rtl/include
rtl/units/sxb_seq_pick.v
rtl/units/sxb_seq_sum.v
rtl/units/sxb_seq_col.v
rtl/units/sxb_seq_adm.v
rtl/units/sxb_seq_flush.v
rtl/units/sxb_seq.v
dv/checkers/sxb_seq_chk.sv
dv/tb/tb_seq_smoke.sv
